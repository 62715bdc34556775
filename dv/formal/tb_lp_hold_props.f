rtl/spt_pkg.sv
rtl/ram/spt_ram_sp.sv
-f rtl/spt_models.f
rtl/spt_lp_hold.sv
dv/formal/spt_lp_hold_props.sv
dv/formal/tb_lp_hold_props.sv
