rtl/spt_pkg.sv
rtl/spt_cor_fifo.sv
dv/formal/spt_cor_fifo_props.sv
dv/formal/tb_cor_fifo_props.sv
