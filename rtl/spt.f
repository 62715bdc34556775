rtl/spt_pkg.sv
rtl/spt_block_if.sv
rtl/spt_dump_if.sv
rtl/spt_host_if.sv
rtl/spt_lpcfg_if.sv
rtl/spt_meas_if.sv
rtl/spt_rec_if.sv
rtl/spt_slot_if.sv
rtl/spt_stat_if.sv
rtl/spt_upd_if.sv
rtl/ram/spt_ram_sp.sv
