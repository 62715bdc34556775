rtl/spt_pkg.sv
rtl/spt_reg_pkg.sv
rtl/spt_block_if.sv
rtl/spt_meas_if.sv
rtl/spt_host_if.sv
rtl/spt_dump_if.sv
rtl/spt_upd_if.sv
rtl/spt_lpcfg_if.sv
rtl/spt_stat_if.sv
rtl/spt_rec_if.sv
rtl/spt_slot_if.sv
rtl/spt_corr_if.sv
rtl/spt_ctl_if.sv
rtl/ram/spt_ram_sp.sv
rtl/ram/models/fakeram7_128x64.sv
rtl/ram/models/fakeram7_2048x39.sv
rtl/ram/models/fakeram7_256x32.sv
rtl/ram/models/fakeram7_256x34.sv
rtl/ram/models/fakeram7_64x256.sv
rtl/ram/models/fakeram_256x64.sv
rtl/spt_smp_buf.sv
rtl/spt_sch_mbox.sv
rtl/spt_sch_ctx.sv
rtl/spt_sch_code.sv
rtl/spt_sch_stream.sv
rtl/spt_sch.sv
rtl/spt_rep_ring.sv
rtl/spt_rep_feed.sv
rtl/spt_rep_gate.sv
rtl/spt_rep.sv
rtl/spt_cor_acc.sv
rtl/spt_cor_fifo.sv
rtl/spt_cor.sv
rtl/spt_engine.sv
rtl/chk/spt_sch_chk.sv
rtl/chk/spt_sch_bind.sv
rtl/chk/spt_rep_chk.sv
rtl/chk/spt_rep_bind.sv
rtl/chk/spt_cor_chk.sv
rtl/chk/spt_cor_bind.sv
+incdir+dv/eng_tb
dv/model/spt_eng_model_pkg.sv
dv/eng_tb/eng_tb_pkg.sv
dv/eng_tb/tb_engine.sv
