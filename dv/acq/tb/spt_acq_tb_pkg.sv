// Acquisition testbench classes

package spt_acq_tb_pkg;
  import spt_acq_pkg::*;
  import spt_acq_model_pkg::*;

  `include "spt_acq_tb_synth.svh"
  `include "spt_acq_tb_axil.svh"
  `include "spt_acq_tb_job.svh"
  `include "spt_acq_tb_scoreboard.svh"
  `include "spt_acq_tb_env.svh"
  `include "spt_acq_tb_test.svh"
  `include "spt_acq_tb_tests_regs.svh"
  `include "spt_acq_tb_tests_search.svh"
  `include "spt_acq_tb_tests_ctl.svh"
  `include "spt_acq_tb_tests_long.svh"
  `include "spt_acq_tb_tests_random.svh"

  function automatic acq_test make_test(string name, acq_env env);
    acq_test_regs regs;
    acq_test_capture capture;
    acq_test_search search;
    acq_test_ctl ctl;
    acq_test_full_4092 full;
    acq_test_random random;
    case (name)
      "regs": begin
        regs = new(env);
        return regs;
      end
      "capture": begin
        capture = new(env);
        return capture;
      end
      "search_plain", "search_padded", "search_boc", "k_limit", "doppler_bins", "peak_edges", "drift",
      "saturation", "cell_saturation", "no_detect", "full_size": begin
        search = new(env, name);
        return search;
      end
      "queue", "abort", "backpressure", "parity", "bank_swap", "reset_midjob", "throughput": begin
        ctl = new(env, name);
        return ctl;
      end
      "random": begin
        random = new(env);
        return random;
      end
      "full_4092": begin
        full = new(env);
        return full;
      end
      default: return null;
    endcase
  endfunction
endpackage
