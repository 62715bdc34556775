rtl/ram/models/fakeram7_128x64.sv
rtl/ram/models/fakeram7_2048x39.sv
rtl/ram/models/fakeram7_256x32.sv
rtl/ram/models/fakeram7_256x34.sv
rtl/ram/models/fakeram7_64x256.sv
rtl/ram/models/fakeram_256x64.sv
