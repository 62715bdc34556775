rtl/spt_pkg.sv
rtl/spt_reg_pkg.sv
rtl/spt_lp_pkg.sv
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
rtl/spt_mon_if.sv
rtl/ram/spt_ram_sp.sv
rtl/spt_smp.sv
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
rtl/spt_lp_add.sv
rtl/spt_lp_arb.sv
rtl/spt_lp_intake.sv
rtl/spt_lp_fetch.sv
rtl/spt_lp_cfg.sv
rtl/spt_lp_cordic.sv
rtl/spt_lp_div.sv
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
rtl/spt_lp.sv
rtl/spt_meas.sv
rtl/spt_reg_axil.sv
rtl/spt_reg_glb.sv
rtl/spt_reg_chan.sv
rtl/spt_reg_check.sv
rtl/spt_reg_cmd.sv
rtl/spt_reg.sv
rtl/spt_top.sv
