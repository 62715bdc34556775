rtl/ram/spt_ram_sp.sv
-f rtl/spt_models.f
dv/ram_tb/tb_ram.sv
