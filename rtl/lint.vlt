`verilator_config
// Lint waivers of Sampit-BB, read by "make lint" (a Verilator config file).
// One waiver a line, each with a comment giving its reason. Keep them narrow:
// name the rule and the file, and a line or signal (-match) where you can.

// spt_pkg holds constants shared with testbenches and firmware (register map,
// record flags); the RTL is not expected to read all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/spt_pkg.sv"

// Interfaces take clk and rst_n for the checkers and for later clocked
// members; none of their signals is clocked today.
lint_off -rule UNUSEDSIGNAL -file "*rtl/spt_*_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/spt_*_if.sv" -match "*'rst_n'*"

// The scheduler only passes the secondary-code option on to the datapath.
lint_off -rule UNUSEDPARAM -file "*rtl/spt_sch.sv" -match "*SECONDARY_ENABLE*"

// The acquisition engine's package holds constants shared with testbenches and
// firmware (register map, record types, causes).
lint_off -rule UNUSEDPARAM -file "*rtl/acq/spt_acq_pkg.sv"

// The acquisition engine's interfaces take clk and rst_n for the checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/spt_acq_*_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/spt_acq_*_if.sv" -match "*'rst_n'*"

// ABORT is the command's name in the specification and the register header.
lint_off -rule SYMRSVDWORD -file "*rtl/acq/spt_acq_job_if.sv" -match "*abort*"
