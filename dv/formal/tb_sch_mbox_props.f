rtl/spt_pkg.sv
rtl/spt_sch_mbox.sv
dv/formal/spt_sch_mbox_props.sv
dv/formal/tb_sch_mbox_props.sv
