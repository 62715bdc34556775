rtl/spt_pkg.sv
rtl/spt_lp_arb.sv
dv/formal/spt_lp_arb_props.sv
dv/formal/tb_lp_arb_props.sv
