rtl/spt_pkg.sv
dv/tb/tb_smoke.sv
