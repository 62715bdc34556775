[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top spt_reg_axil_fv spt_pkg.sv spt_reg_pkg.sv spt_reg_axil.sv spt_reg_axil_props.sv spt_reg_axil_fv.sv
prep -top spt_reg_axil_fv

[files]
rtl/spt_pkg.sv
rtl/spt_reg_pkg.sv
rtl/spt_reg_axil.sv
dv/formal/spt_reg_axil_props.sv
dv/formal/spt_reg_axil_fv.sv
