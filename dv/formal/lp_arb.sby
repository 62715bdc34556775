[tasks]
engines3
engines8

[options]
mode prove

[engines]
abc pdr

[script]
engines3: read_slang -DFORMAL -G NUM_ENGINES=3 --top spt_lp_arb_fv spt_pkg.sv spt_lp_arb.sv spt_lp_arb_props.sv spt_lp_arb_fv.sv
engines8: read_slang -DFORMAL -G NUM_ENGINES=8 --top spt_lp_arb_fv spt_pkg.sv spt_lp_arb.sv spt_lp_arb_props.sv spt_lp_arb_fv.sv
prep -top spt_lp_arb_fv

[files]
rtl/spt_pkg.sv
rtl/spt_lp_arb.sv
dv/formal/spt_lp_arb_props.sv
dv/formal/spt_lp_arb_fv.sv
