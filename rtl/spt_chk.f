rtl/chk/spt_sch_chk.sv
rtl/chk/spt_sch_bind.sv
rtl/chk/spt_rep_chk.sv
rtl/chk/spt_rep_bind.sv
rtl/chk/spt_cor_chk.sv
rtl/chk/spt_cor_bind.sv
rtl/chk/spt_top_chk.sv
rtl/chk/spt_meas_chk.sv
rtl/chk/spt_smp_chk.sv
rtl/chk/spt_top_bind.sv
rtl/chk/spt_lp_chk.sv
rtl/chk/spt_lp_bind.sv
rtl/chk/spt_lp_hold_chk.sv
rtl/chk/spt_lp_hold_bind.sv
rtl/chk/spt_mon_chk.sv
rtl/chk/spt_mon_bind.sv
