+incdir+dv/lp_tb
+incdir+dv/lp_tb/pullin
rtl/spt_pkg.sv
rtl/spt_lp_pkg.sv
rtl/spt_dump_if.sv
rtl/spt_upd_if.sv
rtl/spt_lpcfg_if.sv
rtl/spt_stat_if.sv
rtl/spt_rec_if.sv
rtl/spt_mon_if.sv
rtl/ram/spt_ram_sp.sv
rtl/ram/models/fakeram7_128x64.sv
rtl/ram/models/fakeram7_2048x39.sv
rtl/ram/models/fakeram7_256x32.sv
rtl/ram/models/fakeram7_256x34.sv
rtl/ram/models/fakeram7_64x256.sv
rtl/ram/models/fakeram_256x64.sv
rtl/spt_lp.sv
rtl/spt_lp_add.sv
rtl/spt_lp_arb.sv
rtl/spt_lp_intake.sv
rtl/spt_lp_cfg.sv
rtl/spt_lp_cordic.sv
rtl/spt_lp_div.sv
rtl/spt_lp_fetch.sv
rtl/spt_lp_filt.sv
rtl/spt_lp_square.sv
rtl/spt_lp_vec.sv
rtl/spt_lp_pcf.sv
rtl/spt_lp_hold.sv
rtl/spt_lp_lock.sv
rtl/spt_lp_retire.sv
rtl/spt_mon_pcf.sv
rtl/spt_mon_rec.sv
rtl/spt_mon_floor.sv
rtl/spt_mon.sv
rtl/chk/spt_lp_chk.sv
rtl/chk/spt_lp_bind.sv
rtl/chk/spt_lp_hold_chk.sv
rtl/chk/spt_lp_hold_bind.sv
dv/model/spt_lp_model_pkg.sv
dv/lp_tb/spt_lp_tb_pkg.sv
dv/lp_tb/spt_lp_boc_pkg.sv
dv/lp_tb/tb_lp.sv
