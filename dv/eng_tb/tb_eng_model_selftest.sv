// Engine model self-test

module tb_eng_model_selftest;
  import spt_pkg::*;
  import spt_eng_model_pkg::*;

  int errors = 0;
  int checks = 0;

  task automatic check(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      $display("MISMATCH %s: got %0d (0x%0h), want %0d (0x%0h)", what, got, got, want, want);
      errors++;
    end
  endtask

  // Build a configuration
  function automatic eng_cfg_t make_cfg(bit boc, int m, int code_len, int epoch_len,
                                        int integ, int sec_len, longint hs);
    eng_cfg_t cfg;
    cfg = '0;
    cfg.boc = boc;
    cfg.boc_m = 4'(m);
    cfg.code_len = CODE_CHIP_W'(code_len);
    cfg.epoch_len = CODE_CHIP_W'(epoch_len);
    cfg.integ_epochs = 8'(integ);
    cfg.sec_len = SEC_LEN_W'(sec_len);
    cfg.half_spacing = 32'(hs);
    return cfg;
  endfunction

  // Print and count one test group
  task automatic group(input string name);
    $display("selftest: %s (%0d checks so far, %0d errors)", name, checks, errors);
  endtask

  initial begin
    longint yi, yq;
    bit sat;
    longint v;

    // Carrier table as printed in the specification, and the package copy
    group("carrier table");
    begin
      static int spec_cos[16] = '{7, 5, 3, 1, -1, -3, -5, -7, -7, -5, -3, -1, 1, 3, 5, 7};
      static int spec_sin[16] = '{1, 3, 5, 7, 7, 5, 3, 1, -1, -3, -5, -7, -7, -5, -3, -1};
      for (int k = 0; k < 16; k++) begin
        check($sformatf("model cos[%0d]", k), MODEL_COS[k], spec_cos[k]);
        check($sformatf("model sin[%0d]", k), MODEL_SIN[k], spec_sin[k]);
        check($sformatf("spt_pkg cos[%0d]", k), CARRIER_COS[k], spec_cos[k]);
        check($sformatf("spt_pkg sin[%0d]", k), CARRIER_SIN[k], spec_sin[k]);
      end
    end

    // Wipe-off: I=3, Q=-2 gives x = (7, -3)
    group("wipe-off");
    wipe(8'hE3, 64'h0000_0000, yi, yq);
    check("wipe k=0 yi", yi, 46);
    check("wipe k=0 yq", yq, -28);
    wipe(8'hE3, 64'h5000_0000, yi, yq);
    check("wipe k=5 yi", yi, -36);
    check("wipe k=5 yq", yq, -26);
    wipe(8'h77, 64'h0FFF_FFFF, yi, yq);
    check("wipe full scale yi", yi, 120);
    check("wipe full scale yq", yq, 90);
    wipe(8'h88, 64'hF000_0000, yi, yq);
    check("wipe k=15 yi", yi, -90);
    check("wipe k=15 yq", yq, -120);

    // Very-early offsets
    group("very-early offsets");
    check("v BPSK", model_ve_offset(1'b0, 0), 64'h8000_0000);
    check("v M=2", model_ve_offset(1'b1, 2), 64'h8000_0000);
    check("v M=4", model_ve_offset(1'b1, 4), 64'h4000_0000);
    check("v M=6", model_ve_offset(1'b1, 6), 64'h2AAA_AAAA);
    check("v M=8", model_ve_offset(1'b1, 8), 64'h2000_0000);
    check("v M=10", model_ve_offset(1'b1, 10), 64'h1999_9999);
    check("v M=12", model_ve_offset(1'b1, 12), 64'h1555_5555);

    // Saturating accumulator part
    group("saturation");
    sat = 0;
    v = sat_add((64'sd1 <<< 27) - 100, 99, sat);
    check("below top", v, (64'sd1 <<< 27) - 1);
    check("below top flag", sat, 0);
    v = sat_add((64'sd1 <<< 27) - 100, 120, sat);
    check("clamp top", v, (64'sd1 <<< 27) - 1);
    check("clamp top flag", sat, 1);
    sat = 0;
    v = sat_add(-(64'sd1 <<< 27) + 5, -120, sat);
    check("clamp bottom", v, -(64'sd1 <<< 27));
    check("clamp bottom flag", sat, 1);

    // Input power average
    group("power average");
    check("first block", power_step(1'b1, 0, 1024), 262144);
    check("second block", power_step(1'b0, 262144, 230400), 3932160);
    check("falling", power_step(1'b0, 3932160, 1024), 3702784);
    check("floor of negative step", power_step(1'b0, 262161, 1024), 262159);
    begin
      logic [7:0] block[BLOCK_SAMPLES];
      foreach (block[n]) block[n] = 8'h77;
      check("block power full scale", block_power(block), 230400);
      foreach (block[n]) block[n] = 8'h00;
      check("block power zero codes", block_power(block), 1024);
    end

    // Carrier NCO carries
    group("carrier NCO");
    begin
      spt_chan_model ch;
      ch = new(0, 0, 1'b1, 1'b1);
      ch.cfg = make_cfg(0, 0, 4, 4, 1, 0, 64'h4000_0000);
      ch.frac = 0;
      ch.rate = 0;
      ch.chip = 0;
      ch.echip = 0;
      ch.ecount = 0;
      ch.sec = 0;
      ch.boundary = 0;

      ch.phi = 64'hF000_0000;
      ch.cyc = 5;
      ch.crate = 64'h2000_0000;
      ch.advance();
      check("positive carry phi", ch.phi, 64'h1000_0000);
      check("positive carry cyc", ch.cyc, 6);

      ch.phi = 64'h1000_0000;
      ch.cyc = 6;
      ch.crate = -64'sh2000_0000;
      ch.advance();
      check("negative no-carry phi", ch.phi, 64'hF000_0000);
      check("negative no-carry cyc", ch.cyc, 5);

      ch.phi = 64'h0800_0000;
      ch.crate = -64'sh0400_0000;
      ch.advance();
      check("negative carry phi", ch.phi, 64'h0400_0000);
      check("negative carry cyc", ch.cyc, 5);

      ch.phi = 64'h1000_0000;
      ch.crate = 64'h0400_0000;
      ch.advance();
      check("positive no-carry cyc", ch.cyc, 5);

      ch.phi = 64'hFFFF_FFFF;
      ch.cyc = 64'sh7FFF_FFFF;
      ch.crate = 1;
      ch.advance();
      check("cycle count wraps", ch.cyc, -64'sh8000_0000);
    end

    // Code NCO, secondary index and epoch wraps
    group("code NCO");
    begin
      spt_chan_model ch;
      ch = new(0, 0, 1'b1, 1'b1);
      ch.cfg = make_cfg(0, 0, 4, 2, 3, 3, 64'h4000_0000);
      ch.phi = 0;
      ch.crate = 0;
      ch.cyc = 0;
      ch.chip = 3;
      ch.frac = 64'hC000_0000;
      ch.rate = 64'h4000_0000;
      ch.echip = 1;
      ch.ecount = 2;
      ch.sec = 2;
      ch.boundary = 0;
      ch.advance();
      check("chip wraps", ch.chip, 0);
      check("frac after wrap", ch.frac, 0);
      check("sec wraps at sec_len", ch.sec, 0);
      check("echip wraps", ch.echip, 0);
      check("ecount wraps", ch.ecount, 0);
      check("boundary set", ch.boundary, 1);

      // Replica sec index follows a wrap of chip + d
      begin
        longint rchip, rfrac, rsec;
        ch.rep_position(REP_L, rchip, rfrac, rsec);
        check("late chip below 0", rchip, 3);
        check("late frac", rfrac, 64'hC000_0000);
        check("late sec moved back", rsec, 2);
        ch.chip = 3;
        ch.frac = 64'hE000_0000;
        ch.sec = 2;
        ch.rep_position(REP_E, rchip, rfrac, rsec);
        check("early chip past end", rchip, 0);
        check("early frac", rfrac, 64'h2000_0000);
        check("early sec moved on", rsec, 0);
        ch.rep_position(REP_VL, rchip, rfrac, rsec);
        check("very late chip", rchip, 3);
        check("very late frac", rfrac, 64'h6000_0000);
        check("very late sec", rsec, 2);
      end

      // Epoch count steps below integ_epochs, and wraps at or past it
      begin
        int integ_of[3] = '{3, 2, 1};
        int count_of[3] = '{1, 2, 2};
        int next_of[3] = '{2, 0, 0};
        foreach (integ_of[k]) begin
          ch.cfg = make_cfg(0, 0, 4, 2, integ_of[k], 3, 64'h4000_0000);
          ch.chip = 3;
          ch.frac = 64'hC000_0000;
          ch.echip = 1;
          ch.ecount = count_of[k];
          ch.boundary = 0;
          ch.advance();
          check($sformatf("ecount %0d of %0d steps to %0d", count_of[k], integ_of[k], next_of[k]), ch.ecount,
                next_of[k]);
          check($sformatf("ecount %0d of %0d boundary", count_of[k], integ_of[k]), ch.boundary, next_of[k] == 0);
        end
      end
    end

    // Code steps of -2 to +2 chips
    group("code step");
    begin
      spt_chan_model ch;
      ch = new(0, 0, 1'b1, 1'b1);
      ch.cfg = make_cfg(0, 0, 10, 5, 1, 4, 64'h4000_0000);
      ch.chip = 9;
      ch.frac = 64'hC000_0000;
      ch.echip = 4;
      ch.ecount = 0;
      ch.sec = 3;
      ch.code_step(64'sh1_8000_0000);
      check("step +1.5 frac", ch.frac, 64'h4000_0000);
      check("step +1.5 chip", ch.chip, 1);
      check("step +1.5 echip", ch.echip, 1);
      check("step +1.5 sec", ch.sec, 0);
      check("step +1.5 ecount", ch.ecount, 0);

      ch.chip = 0;
      ch.frac = 64'h1000_0000;
      ch.echip = 0;
      ch.sec = 0;
      ch.code_step(-64'sh1_2000_0000);
      check("step -1.125 frac", ch.frac, 64'hF000_0000);
      check("step -1.125 chip", ch.chip, 8);
      check("step -1.125 echip", ch.echip, 3);
      check("step -1.125 sec", ch.sec, 3);

      ch.chip = 4;
      ch.frac = 0;
      ch.echip = 4;
      ch.sec = 1;
      ch.code_step(-64'sh2_0000_0000);
      check("step -2 chip", ch.chip, 2);
      check("step -2 frac", ch.frac, 0);
      check("step -2 echip", ch.echip, 2);
      check("step -2 sec", ch.sec, 1);

      ch.chip = 5;
      ch.frac = 64'hFFFF_FFFF;
      ch.echip = 0;
      ch.code_step(64'sh1_FFFF_FFFF);
      check("step just below +2 chip", ch.chip, 7);
      check("step just below +2 frac", ch.frac, 64'hFFFF_FFFE);
      check("step just below +2 echip", ch.echip, 2);
    end

    // BOC gates and subcarrier, M = 2, one sample at a fixed position
    group("sine-BOC gates");
    begin
      spt_chan_model ch;
      ch = new(0, 0, 1'b1, 1'b1);
      ch.cfg = make_cfg(1, 2, 4, 4, 1, 0, 64'h2000_0000);
      ch.code[0] = 32'h0000_0008;
      ch.phi = 0;
      ch.crate = 0;
      ch.cyc = 0;
      ch.chip = 0;
      ch.frac = 64'h7000_0000;
      ch.rate = 0;
      ch.echip = 0;
      ch.ecount = 0;
      ch.sec = 0;
      ch.clear_integration();
      ch.correlate(8'h00);
      check("BOC E1", ch.acc_re[CORR_E1], 0);
      check("BOC E2", ch.acc_re[CORR_E2], 8);
      check("BOC L1", ch.acc_re[CORR_L1], 8);
      check("BOC L2", ch.acc_im[CORR_L2], 0);
      check("BOC P re", ch.acc_re[CORR_P], 8);
      check("BOC P im", ch.acc_im[CORR_P], 6);
      check("BOC VE", ch.acc_re[CORR_VE], -8);
      check("BOC VL", ch.acc_im[CORR_VL], 6);
      check("BOC nsamp", ch.nsamp, 1);
    end

    // A short run through process_block: dumps, a marker, an update
    group("blocks");
    begin
      spt_eng_model eng;
      host_cmd_t cmd;
      nco_upd_t upd;
      dump_rec_t recs[$];
      logic [7:0] block[BLOCK_SAMPLES];

      eng = new(2, 1'b1, 1'b1);
      eng.write_code(5, 0, 32'h0000_0001);

      cmd = '0;
      cmd.kind = CMD_CONFIG;
      cmd.slot = 5;
      cmd.gen = 4'd3;
      cmd.cfg = make_cfg(0, 0, 4, 4, 1, 0, 64'h4000_0000);
      eng.command(cmd);

      cmd = '0;
      cmd.kind = CMD_START;
      cmd.slot = 5;
      cmd.session = 8'd7;
      cmd.start_block = 32'd10;
      cmd.init.code_rate = 32'h4000_0000;
      eng.command(cmd);

      foreach (block[n]) block[n] = 8'hFF;
      eng.process_block(32'd9, block, 1'b0, '0, 26'd1000, recs);
      check("nothing before the start block", recs.size(), 0);
      check("no samples before the start block", eng.corr_samples[5], 0);

      for (int n = 0; n < 4; n++) block[n] = 8'h00;
      eng.process_block(32'd10, block, 1'b1, {32'd10, 9'd16}, 26'd1234, recs);
      check("samples correlated in the start block", eng.corr_samples[5], 512);
      check("records in block 10", recs.size(), 32);
      check("first record is a dump", recs[0].kind, REC_DUMP);
      check("dump channel", recs[0].channel, 21);
      check("dump session", recs[0].session, 7);
      check("dump gen", recs[0].gen, 3);
      check("dump sample", recs[0].sample, {32'd10, 9'd16});
      check("dump nsamp", recs[0].nsamp, 16);
      check("dump power_ref", recs[0].power_ref, 1234);
      check("dump code rate", recs[0].code_rate, 32'h4000_0000);
      check("dump P re", $signed(recs[0].acc[CORR_P].re), -128);
      check("dump P im", $signed(recs[0].acc[CORR_P].im), -96);
      check("dump E1 re", $signed(recs[0].acc[CORR_E1].re), -96);
      check("dump E1 im", $signed(recs[0].acc[CORR_E1].im), -72);
      check("dump L1 re", $signed(recs[0].acc[CORR_L1].re), -96);
      check("dump E2 re", $signed(recs[0].acc[CORR_E2].re), 0);
      check("dump L2 im", $signed(recs[0].acc[CORR_L2].im), 0);
      check("dump VE re", $signed(recs[0].acc[CORR_VE].re), -64);
      check("dump VL im", $signed(recs[0].acc[CORR_VL].im), -48);
      check("dump sat", recs[0].sat, 0);
      check("marker after dump", recs[1].kind, REC_MARKER);
      check("marker sample", recs[1].sample, {32'd10, 9'd16});
      check("marker ccount", recs[1].corr_count, 16);
      check("marker chip", recs[1].code_chip, 0);
      check("marker frac", recs[1].code_frac, 0);
      check("marker nsamp field is 0", recs[1].nsamp, 0);
      check("second dump sample", recs[2].sample, {32'd10, 9'd32});
      check("second dump P re", $signed(recs[2].acc[CORR_P].re), -64);

      // Update named two blocks ahead, with a code step of 1.25 chips
      upd = '0;
      upd.slot = 5;
      upd.session = 8'd7;
      upd.apply_block = 32'd12;
      upd.code_rate = 32'h2000_0000;
      upd.carrier_rate = 32'sh0100_0000;
      upd.code_step = 34'sh1_4000_0000;
      eng.update(upd);
      recs.delete();
      eng.process_block(32'd11, block, 1'b0, '0, 26'd1234, recs);
      check("update kept through block 11", recs[0].code_rate, 32'h4000_0000);
      recs.delete();
      eng.process_block(32'd12, block, 1'b1, {32'd12, 9'd0}, 26'd1234, recs);
      check("dump at offset 0", recs[0].sample, {32'd12, 9'd0});
      check("dump at offset 0 reports new rate", recs[0].code_rate, 32'h2000_0000);
      check("dump at offset 0 reports new crate", recs[0].carrier_rate, 32'sh0100_0000);
      check("marker at offset 0 kind", recs[1].kind, REC_MARKER);
      check("marker chip after step", recs[1].code_chip, 1);
      check("marker frac after step", recs[1].code_frac, 32'h4000_0000);
      check("marker ccount", recs[1].corr_count, 1024);
      check("marker phi", recs[1].carrier_phase, 0);
      check("next dump after new rate", recs[2].sample, {32'd12, 9'd0} + 41'd22);

      // A late update is dropped, a stale one too
      upd.apply_block = 32'd12;
      eng.update(upd);
      recs.delete();
      eng.process_block(32'd13, block, 1'b0, '0, 26'd1234, recs);
      check("late update counted", eng.chan[5].late_updates, 1);

      // Bad parity on the word in use stops the channel at once
      eng.write_code(5, 0, 32'h0000_0001, 1'b1);
      recs.delete();
      eng.process_block(32'd14, block, 1'b0, '0, 26'd1234, recs);
      check("no record after parity", recs.size(), 0);
      check("parity event", eng.events.size(), 1);
      check("parity event slot", eng.events[0].slot, 5);
      check("parity event cause", eng.events[0].cause, CAUSE_PARITY);
      check("parity event session", eng.events[0].session, 7);
      check("channel idle", eng.running(5), 0);
      check("parity first use", eng.parity_notes[0].first_use, {32'd14, 9'd0});
    end

    $display("selftest: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end
endmodule
