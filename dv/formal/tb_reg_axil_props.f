rtl/spt_pkg.sv
rtl/spt_reg_pkg.sv
rtl/spt_reg_axil.sv
dv/formal/spt_reg_axil_props.sv
dv/formal/tb_reg_axil_props.sv
