rtl/ram/spt_ram_sp.sv
-f rtl/spt_models.f
dv/formal/spt_ram_sp_props.sv
dv/formal/tb_ram_sp_props.sv
