[tasks]
record
bound

[options]
record: mode prove
record: depth 3
bound: mode bmc
bound: depth 32

[engines]
record: smtbmc bitwuzla
bound: abc bmc3

[script]
read_slang -DFORMAL --top spt_lp_hold_fv spt_pkg.sv spt_ram_sp.sv spt_lp_hold.sv spt_lp_hold_props.sv spt_lp_hold_fv.sv
prep -top spt_lp_hold_fv
record: chformal -assert -remove c:u_props.a_bound
bound: chformal -assert -remove c:l_*
memory_map
opt_clean
setundef -zero -init w:u_dut.u_held.* w:u_dut.queue_q* w:u_dut.defer_rec_q w:u_dut.direct_rec_q w:u_dut.out_rec w:u_props.followed_q %u %u %u %u %u %ci1 t:$dff t:$dffe %u %i
opt -full

[files]
rtl/spt_pkg.sv
rtl/ram/spt_ram_sp.sv
rtl/spt_lp_hold.sv
dv/formal/spt_lp_hold_props.sv
dv/formal/spt_lp_hold_fv.sv
