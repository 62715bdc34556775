rtl/chk/spt_sch_chk.sv
rtl/chk/spt_sch_bind.sv
rtl/chk/spt_top_chk.sv
rtl/chk/spt_meas_chk.sv
rtl/chk/spt_top_bind.sv
rtl/chk/spt_lp_chk.sv
rtl/chk/spt_lp_bind.sv
