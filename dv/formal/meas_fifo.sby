[tasks]
depth16
depth8

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
depth16: read_slang -DFORMAL -G FIFO_DEPTH=16 --top spt_meas_fv spt_pkg.sv spt_block_if.sv spt_meas_if.sv spt_rec_if.sv spt_ctl_if.sv spt_ram_sp.sv spt_meas.sv spt_meas_props.sv spt_meas_fv.sv
depth8: read_slang -DFORMAL -G FIFO_DEPTH=8 --top spt_meas_fv spt_pkg.sv spt_block_if.sv spt_meas_if.sv spt_rec_if.sv spt_ctl_if.sv spt_ram_sp.sv spt_meas.sv spt_meas_props.sv spt_meas_fv.sv
prep -top spt_meas_fv
memory_map
opt_clean
setundef -zero -init w:u_dut.stage_rec_q w:u_dut.outq_data_q* w:u_dut.u_fifo_ram.* w:u_props.arrival_rec_q w:u_props.followed_q w:u_props.stalled_data_q %u %u %u %u %u %ci1 t:$dff t:$dffe %u %i
opt -full

[files]
rtl/spt_pkg.sv
rtl/spt_block_if.sv
rtl/spt_meas_if.sv
rtl/spt_rec_if.sv
rtl/spt_ctl_if.sv
rtl/ram/spt_ram_sp.sv
rtl/spt_meas.sv
dv/formal/spt_meas_props.sv
dv/formal/spt_meas_fv.sv
