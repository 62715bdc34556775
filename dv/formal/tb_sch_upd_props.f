rtl/spt_pkg.sv
rtl/spt_block_if.sv
rtl/spt_meas_if.sv
rtl/spt_host_if.sv
rtl/spt_upd_if.sv
rtl/spt_slot_if.sv
rtl/ram/spt_ram_sp.sv
-f rtl/spt_models.f
rtl/spt_sch_mbox.sv
rtl/spt_sch_ctx.sv
rtl/spt_sch_code.sv
rtl/spt_sch_stream.sv
rtl/spt_sch.sv
dv/formal/spt_sch_upd_props.sv
dv/formal/tb_sch_upd_props.sv
