[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top spt_sch_upd_fv spt_pkg.sv spt_block_if.sv spt_meas_if.sv spt_host_if.sv spt_upd_if.sv spt_slot_if.sv spt_ram_sp_free.sv spt_sch_mbox.sv spt_sch_ctx.sv spt_sch_code.sv spt_sch_stream.sv spt_sch.sv spt_sch_upd_props.sv spt_sch_upd_fv.sv
prep -top spt_sch_upd_fv
setundef -undriven -anyseq w:u_dut.u_ctx.u_ram.rdata w:u_dut.u_code.u_ram.rdata
memory_map
opt_clean
setundef -zero -init w:u_dut.u_mbox.upd_* w:u_props.box_q w:u_props.write_upd_q %u %u %ci1 t:$dff t:$dffe %u %i
opt -full

[files]
rtl/spt_pkg.sv
rtl/spt_block_if.sv
rtl/spt_meas_if.sv
rtl/spt_host_if.sv
rtl/spt_upd_if.sv
rtl/spt_slot_if.sv
dv/formal/spt_ram_sp_free.sv
rtl/spt_sch_mbox.sv
rtl/spt_sch_ctx.sv
rtl/spt_sch_code.sv
rtl/spt_sch_stream.sv
rtl/spt_sch.sv
dv/formal/spt_sch_upd_props.sv
dv/formal/spt_sch_upd_fv.sv
