rtl/spt_pkg.sv
rtl/spt_block_if.sv
rtl/ram/spt_ram_sp.sv
-f rtl/spt_models.f
rtl/spt_smp_buf.sv
dv/mutants/tests/tb_smp_buf.sv
