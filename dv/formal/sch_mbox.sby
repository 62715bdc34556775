[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top spt_sch_mbox_fv spt_pkg.sv spt_sch_mbox.sv spt_sch_mbox_props.sv spt_sch_mbox_fv.sv
prep -top spt_sch_mbox_fv
memory_map
opt_clean
setundef -zero -init w:u_dut.upd_* w:u_props.followed_q %u %ci1 t:$dff t:$dffe %u %i
opt -full

[files]
rtl/spt_pkg.sv
rtl/spt_sch_mbox.sv
dv/formal/spt_sch_mbox_props.sv
dv/formal/spt_sch_mbox_fv.sv
