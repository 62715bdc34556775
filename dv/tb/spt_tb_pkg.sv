// Top-level testbench classes

package spt_tb_pkg;
  import spt_pkg::*;
  import spt_model_pkg::*;

  `include "spt_tb_synth.svh"
  `include "spt_tb_axil.svh"
  `include "spt_tb_scoreboard.svh"
  `include "spt_tb_timing.svh"
  `include "spt_tb_env.svh"
  `include "spt_tb_chan.svh"
  `include "spt_tb_test.svh"
  `include "spt_tb_tests_loop.svh"
  `include "spt_tb_tests_ctl.svh"
  `include "spt_tb_tests_timing.svh"
  `include "spt_tb_tests_host.svh"
  `include "spt_tb_tests_boc.svh"
  `include "spt_tb_tests_fe.svh"
  `include "spt_tb_tests_dyn.svh"
  `include "spt_tb_tests_rel.svh"
  `include "spt_tb_tests_integ.svh"
  `include "spt_tb_tests.svh"
endpackage
