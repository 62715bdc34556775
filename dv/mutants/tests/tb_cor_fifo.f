rtl/spt_pkg.sv
rtl/spt_cor_fifo.sv
dv/mutants/tests/tb_cor_fifo.sv
