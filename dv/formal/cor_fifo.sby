[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -DFORMAL -G DEPTH=4 --top spt_cor_fifo_fv spt_pkg.sv spt_cor_fifo.sv spt_cor_fifo_props.sv spt_cor_fifo_fv.sv
depth3: read_slang -DFORMAL -G DEPTH=3 --top spt_cor_fifo_fv spt_pkg.sv spt_cor_fifo.sv spt_cor_fifo_props.sv spt_cor_fifo_fv.sv
prep -top spt_cor_fifo_fv
memory_map
opt_clean
setundef -zero -init w:u_dut.entry_q* w:u_props.followed_q %u %ci1 t:$dff t:$dffe %u %i
opt -full

[files]
rtl/spt_pkg.sv
rtl/spt_cor_fifo.sv
dv/formal/spt_cor_fifo_props.sv
dv/formal/spt_cor_fifo_fv.sv
