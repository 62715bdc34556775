// Test names

function automatic spt_test make_test(string name, spt_env env);
  spt_test_track track;
  spt_test_one_two one_two;
  spt_test_dump_edges edges;
  spt_test_reset rst;
  spt_test_regs regs;
  spt_test_full full;
  spt_test_record_loss loss;
  spt_test_overrun overrun;
  spt_test_tag_wrap wrap;
  spt_test_throughput throughput;
  spt_test_update_latency latency;
  spt_test_meas_on_dump meas_on_dump;
  spt_test_commit_in_slot commit_in_slot;
  spt_test_code_rewrite code_rewrite;
  spt_test_irq irq;
  spt_test_reset_random reset_random;
  spt_test_c_header c_header;
  spt_test_mon_regs mon_regs;
  spt_test_boc_track boc_track;
  spt_test_boc_side_peak side_peak;
  spt_test_boc_far_handover far_handover;
  spt_test_boc_repeat_recovery repeat_recovery;
  spt_test_jammer jammer;
  spt_test_parity_midint parity_midint;
  spt_test_epoch_edges_boc epoch_edges_boc;
  spt_test_loop_dyn loop_dyn;
  spt_test_cn0 cn0;
  spt_test_mboc mboc;
  spt_test_boc_release_overwrite release_overwrite;
  spt_test_boc_pilot_recovery pilot_recovery;
  spt_test_no_signal no_signal;
  spt_test_integ_lower integ_lower;
  int unsigned blocks;
  if (!$value$plusargs("BLOCKS=%d", blocks)) blocks = 0;
  case (name)
    "bpsk1_track": begin
      track = new(env, name, 1'b0, 1'b0, blocks != 0 ? blocks : 260);
      return track;
    end
    "bpsk10_track": begin
      track = new(env, name, 1'b1, 1'b0, blocks != 0 ? blocks : 240);
      return track;
    end
    "multipath": begin
      track = new(env, name, 1'b0, 1'b1, blocks != 0 ? blocks : 220);
      return track;
    end
    "one_two_channels": begin
      one_two = new(env, name);
      return one_two;
    end
    "dump_edges": begin
      edges = new(env, name);
      return edges;
    end
    "reset_midtraffic": begin
      rst = new(env, name);
      return rst;
    end
    "regs": begin
      regs = new(env, name);
      return regs;
    end
    "full_size": begin
      full = new(env, name, blocks != 0 ? blocks : 10);
      return full;
    end
    "record_loss": begin
      loss = new(env, name);
      return loss;
    end
    "overrun": begin
      overrun = new(env, name);
      return overrun;
    end
    "tag_wrap": begin
      wrap = new(env, name);
      return wrap;
    end
    "throughput": begin
      throughput = new(env, name, blocks != 0 ? blocks : 100);
      return throughput;
    end
    "update_latency": begin
      latency = new(env, name, blocks != 0 ? blocks : 4);
      return latency;
    end
    "meas_on_dump": begin
      meas_on_dump = new(env, name);
      return meas_on_dump;
    end
    "commit_in_slot": begin
      commit_in_slot = new(env, name);
      return commit_in_slot;
    end
    "integ_lower": begin
      integ_lower = new(env, name);
      return integ_lower;
    end
    "code_rewrite": begin
      code_rewrite = new(env, name);
      return code_rewrite;
    end
    "irq": begin
      irq = new(env, name);
      return irq;
    end
    "reset_random": begin
      reset_random = new(env, name);
      return reset_random;
    end
    "c_header": begin
      c_header = new(env, name);
      return c_header;
    end
    "mon_regs": begin
      mon_regs = new(env, name);
      return mon_regs;
    end
    "boc11_track": begin
      boc_track = new(env, name, 1, 1, 4.0e6, 63, 1, 0.1, 120, 6500, blocks != 0 ? blocks : 240);
      return boc_track;
    end
    "boc61_track": begin
      boc_track = new(env, name, 6, 1, 20.0e6, 63, 2, 1.0 / 32.0, 25, 7000, blocks != 0 ? blocks : 300);
      return boc_track;
    end
    "boc105_track": begin
      boc_track = new(env, name, 10, 5, 0.0, 255, 1, 0.05, 60, 6700, blocks != 0 ? blocks : 240);
      return boc_track;
    end
    "boc_side_peak": begin
      side_peak = new(env, name);
      return side_peak;
    end
    "boc_far_handover": begin
      far_handover = new(env, name);
      return far_handover;
    end
    "boc_release_overwrite": begin
      release_overwrite = new(env, name);
      return release_overwrite;
    end
    "boc_pilot_recovery": begin
      pilot_recovery = new(env, name);
      return pilot_recovery;
    end
    "boc_repeat_recovery": begin
      repeat_recovery = new(env, name);
      return repeat_recovery;
    end
    "jammer": begin
      jammer = new(env, name);
      return jammer;
    end
    "parity_midint": begin
      parity_midint = new(env, name);
      return parity_midint;
    end
    "epoch_edges_boc": begin
      epoch_edges_boc = new(env, name);
      return epoch_edges_boc;
    end
    "cn0_bpsk_filtered": begin
      cn0 = new(env, name, 4.0e6, 1'b0, blocks != 0 ? blocks : 4000);
      return cn0;
    end
    "cn0_bpsk_unfiltered": begin
      cn0 = new(env, name, 0.0, 1'b0, blocks != 0 ? blocks : 4000);
      return cn0;
    end
    "cn0_boc_filtered": begin
      cn0 = new(env, name, 4.0e6, 1'b1, blocks != 0 ? blocks : 4000);
      return cn0;
    end
    "cn0_boc_unfiltered": begin
      cn0 = new(env, name, 0.0, 1'b1, blocks != 0 ? blocks : 4000);
      return cn0;
    end
    "mboc_cboc": begin
      mboc = new(env, name, MBOC_CBOC, blocks != 0 ? blocks : 240);
      return mboc;
    end
    "mboc_tmboc": begin
      mboc = new(env, name, MBOC_TMBOC, blocks != 0 ? blocks : 240);
      return mboc;
    end
    "no_signal_filtered": begin
      no_signal = new(env, name, 4.0e6, blocks != 0 ? blocks : 4000);
      return no_signal;
    end
    "loop_bpsk1", "loop_bpsk10", "loop_boc11", "loop_boc61", "loop_boc105": begin
      loop_dyn = new(env, name);
      loop_dyn.short_signal(name.substr(5, name.len() - 1));
      loop_dyn.short_loops();
      loop_dyn.run_blocks = blocks != 0 ? blocks : 900;
      loop_dyn.max_cycles = longint'(loop_dyn.run_blocks + 60) * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
      return loop_dyn;
    end
    "dyn_bpsk1", "dyn_bpsk10", "dyn_boc11", "dyn_bpsk1_scaled", "dyn_bpsk10_scaled", "dyn_boc11_scaled": begin
      bit scaled;
      string kind;
      scaled = name.len() > 7 && name.substr(name.len() - 7, name.len() - 1) == "_scaled";
      kind = name.substr(4, scaled ? name.len() - 8 : name.len() - 1);
      loop_dyn = new(env, name);
      loop_dyn.dynamics_signal(kind, scaled ? 2.0 : 1.0);
      loop_dyn.dynamics_loops();
      loop_dyn.set_ramp(50.0, -50.0, scaled ? 0.128 : 0.05);
      loop_dyn.run_blocks = blocks != 0 ? blocks : (scaled ? 9600 : 7200);
      loop_dyn.max_cycles = longint'(loop_dyn.run_blocks + 200) * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
      return loop_dyn;
    end
    default: return null;
  endcase
endfunction
