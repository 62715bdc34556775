+define+SPT_C_HEADER
-f dv/tb/tb_top.f
dv/tb/spt_c_header_test.c
