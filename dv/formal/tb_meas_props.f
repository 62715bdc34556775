rtl/spt_pkg.sv
rtl/spt_block_if.sv
rtl/spt_meas_if.sv
rtl/spt_rec_if.sv
rtl/spt_ctl_if.sv
rtl/ram/spt_ram_sp.sv
-f rtl/spt_models.f
rtl/spt_meas.sv
rtl/chk/spt_meas_chk.sv
dv/formal/spt_meas_props.sv
dv/formal/tb_meas_props.sv
