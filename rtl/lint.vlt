`verilator_config
// Lint waivers of Sampit-BB, read by "make lint" (a Verilator config file).
// One waiver a line, each with a comment giving its reason. Keep them narrow:
// name the rule and the file, and a line or signal (-match) where you can.

// spt_pkg holds constants shared with testbenches and firmware (register map,
// record flags); the RTL is not expected to read all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/spt_pkg.sv"
