[tasks]
flops
macro64
macro512

[options]
mode prove

[engines]
abc pdr

[script]
flops: read_slang -DFORMAL -G WIDTH=8 -G DEPTH=16 -G LANES=8 --top spt_ram_sp_fv spt_ram_sp.sv spt_ram_sp_props.sv spt_ram_sp_fv.sv
macro64: read_slang -DFORMAL -G WIDTH=72 -G DEPTH=64 -G LANES=4 --top spt_ram_sp_fv spt_ram_sp.sv fakeram7_64x256.sv fakeram_256x64.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_2048x39.sv spt_ram_sp_props.sv spt_ram_sp_fv.sv
macro512: read_slang -DFORMAL -G WIDTH=64 -G DEPTH=512 -G LANES=4 --top spt_ram_sp_fv spt_ram_sp.sv fakeram7_64x256.sv fakeram_256x64.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_2048x39.sv spt_ram_sp_props.sv spt_ram_sp_fv.sv
prep -top spt_ram_sp_fv
memory_map
opt_clean
setundef -zero -init w:u_dut.* w:u_props.data_q w:u_props.rdata_q %u %u %ci1 t:$dff t:$dffe %u %i
opt -full

[files]
rtl/ram/spt_ram_sp.sv
rtl/ram/models/fakeram7_64x256.sv
rtl/ram/models/fakeram_256x64.sv
rtl/ram/models/fakeram7_128x64.sv
rtl/ram/models/fakeram7_256x32.sv
rtl/ram/models/fakeram7_256x34.sv
rtl/ram/models/fakeram7_2048x39.sv
dv/formal/spt_ram_sp_props.sv
dv/formal/spt_ram_sp_fv.sv
