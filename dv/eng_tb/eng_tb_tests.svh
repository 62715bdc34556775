// Engine tests, included in tb_engine

// One BPSK-R channel at 10.23 Mcps
int basic_slot;

task automatic test_bpsk_basic();
  basic_slot = $urandom_range(7);
  new_plan(basic_slot, 0, 1, 127, 1023, 0, 0, 0);
  meas_start(3, $urandom_range(511), rand_int(600, 2600));
  wait_quiet(0);
  start_channel(basic_slot, 2, 1);
  wait_quiet(12);
  for (int i = 0; i < 3; i++) code_read_check(basic_slot, $urandom_range(plan[basic_slot].code_len / 32));

  // A measurement sample in a block already handed over is skipped
  wait_quiet(20);
  $display("[%0d] measurement sample moved into block 20, already handed over", cycle);
  meas_start(20, $urandom_range(511), 700);
endtask

function automatic void end_bpsk_basic();
  tb_check(sb.dumps[basic_slot] >= 5, $sformatf("only %0d dumps", sb.dumps[basic_slot]));
  tb_check(sb.markers[basic_slot] >= 3, $sformatf("only %0d markers", sb.markers[basic_slot]));
endfunction

// Epochs on offsets 0 and 511, markers on dump samples
localparam int EDGE_A = 1;
localparam int EDGE_B = 6;

// Integration of exactly 1,024 samples: 273 chips at 273 * 2^22
function automatic void edge_plan(int slot, longint position);
  eng_chan_plan p;
  p = plan[slot];
  p.boc = 0;
  p.m = 0;
  p.code_len = 273;
  p.epoch_len = 91;
  p.integ_epochs = 3;
  p.sec_len = 0;
  p.half_spacing = rand_int(64'h1000_0000, 64'h7000_0000);
  p.rate = 273 * (64'sd1 <<< 22);
  p.crate = rand_int(-400000, 400000);
  p.phi = $urandom;
  p.cyc = 0;
  p.chip = position >>> 32;
  p.frac = position & 64'hFFFF_FFFF;
  p.echip = p.chip % 91;
  p.ecount = p.chip / 91;
  p.sec = 0;
  p.amp = 0.7;
  sig.add(p);
endfunction

task automatic test_epoch_edges();
  // Channel A dumps on offset 511 of odd blocks, B on offset 0 of even ones
  edge_plan(EDGE_A, 273 * (64'sd1 <<< 22));
  edge_plan(EDGE_B, 0);
  new_plan(3, 0, 1, 127, 1023, 0, 0, 0);
  rate_span = 0;
  step_pct = 0;
  meas_start(3, 511, 2048);
  wait_quiet(0);
  start_channel(EDGE_A, 2, 1);
  start_channel(EDGE_B, 2, 1);
  start_channel(3, 2, 1);

  // Markers on B's epochs from block 22 on, and on the start sample of slot 0
  wait_quiet(20);
  meas_start(22, 0, 1024);
  wait_quiet(22);
  new_plan(0, 0, 1, 127, 1023, 0, 0, 0);
  start_channel(0, 24, 1);
endtask

function automatic void end_epoch_edges();
  tb_check(sb.dumps_at_last >= 8, $sformatf("%0d dumps on offset 511", sb.dumps_at_last));
  tb_check(sb.dumps_at_first >= 8, $sformatf("%0d dumps on offset 0", sb.dumps_at_first));
  tb_check(sb.markers_on_dump >= 8, $sformatf("%0d markers on a dump sample", sb.markers_on_dump));
  tb_check(sb.got_log[0].size() > 0 && sb.got_log[0][0].kind == REC_MARKER &&
           sb.got_log[0][0].sample == {tag0 + 32'd24, 9'd0} && sb.got_log[0][0].corr_count == 0,
           "slot 0: no marker with ccount 0 on its start sample");
  $display("edges: %0d dumps on offset 0, %0d on offset 511, %0d markers on dump samples",
           sb.dumps_at_first, sb.dumps_at_last, sb.markers_on_dump);
endfunction

// Host code-RAM traffic while slots run: rewrite idle slot 7, read running slot 2
task automatic host_traffic(int first, int last);
  int writes;
  writes = 0;
  wait (handovers > first);
  while (handovers <= last) begin
    int word;
    word = $urandom_range(CODE_WORDS - 1);
    plan[7].code[word] = $urandom;
    code_write(7, word, plan[7].code[word], 1'b0);
    writes++;
    if ($urandom_range(7) == 0) code_read_check(2, $urandom_range(plan[2].code_len / 32));
    repeat ($urandom_range(30)) @(negedge clk);
  end
  $display("[%0d] host traffic: %0d writes to idle slot 7 in blocks %0d to %0d", cycle, writes, first, last);
  tb_check(writes > 100, $sformatf("only %0d host writes", writes));
endtask

// One channel alone, then two, a STOP and a restart
task automatic test_one_and_two();
  new_plan(2, 0, 1, 127, 1023, 0, 0, 0);
  new_plan(3, 0, 1, 127, 1023, 0, 0, 0);
  new_plan(6, 1, 1, 127, 1023, 0, 0, 0);
  meas_start(3, $urandom_range(511), rand_int(600, 1200));
  wait_quiet(0);
  start_channel(2, 2, 1);
  host_traffic(4, 7);
  wait_quiet(8);
  start_channel(3, 10, 1);
  wait_quiet(18);
  stop_channel(2);
  wait_quiet(20);
  start_channel(6, 22, 1);
  wait_quiet(26);
  redraw_state(3);
  start_channel(3, 28, 0);
endtask

function automatic void end_one_and_two();
  foreach (sb.dumps[s]) begin
    if (s == 2 || s == 3 || s == 6) begin
      tb_check(sb.dumps[s] >= 3, $sformatf("slot %0d: %0d dumps", s, sb.dumps[s]));
      tb_check(sb.markers[s] >= 3, $sformatf("slot %0d: %0d markers", s, sb.markers[s]));
    end
  end
  tb_check(model_samples[2] == 17 * BLOCK_SAMPLES,
           $sformatf("slot 2 correlated %0d samples in the model", model_samples[2]));
  $display("one and two: model correlated %0d, %0d, %0d samples in slots 2, 3, 6", model_samples[2],
           model_samples[3], model_samples[6]);
endfunction

// All eight slots
task automatic test_eight_channels();
  for (int s = 0; s < CHANNELS_PER_ENGINE; s++) begin
    bit fast;
    fast = (s != 3 && s != 6);
    if (s == 2 || s == 5) new_plan(s, 1, fast, 127, fast ? 1023 : 200, 1, 100, 0);
    else new_plan(s, 1, fast, 127, fast ? 1023 : 200, 0, 0, 0);
  end
  meas_start(3, $urandom_range(511), rand_int(900, 1500));
  wait_quiet(0);
  for (int s = 0; s < CHANNELS_PER_ENGINE; s++) start_channel(s, 2, 1);
endtask

function automatic void end_eight_channels();
  foreach (sb.dumps[s]) tb_check(sb.dumps[s] >= 1, $sformatf("slot %0d: no dump", s));
  $display("eight channels: latest record %0d cycles after its hand-over", sb.max_latency);
endfunction

// Updates with rate changes and code steps
task automatic test_update_apply();
  int slots[4] = '{0, 2, 5, 7};
  foreach (slots[i]) new_plan(slots[i], i == 1, i != 3, 127, i != 3 ? 1023 : 160, 1, 64, 1);
  rate_span = 200000;
  crate_span = 500000;
  step_pct = 60;
  meas_start(3, $urandom_range(511), rand_int(700, 1300));
  wait_quiet(0);
  foreach (slots[i]) start_channel(slots[i], 2, 1);

  // Updates of a stale and of a future session, into an empty mailbox
  stale_into_empty(2, -1, 20);
  stale_into_empty(5, 1, 27);
endtask

// A valid update waiting in the mailbox must not meet a stale one
task automatic stale_into_empty(int slot, int offset, int first_block);
  for (int bi = first_block; bi < num_blocks - 4; bi++) begin
    bit busy;
    wait_quiet(bi);
    busy = model.chan[slot].upd_valid;
    foreach (tickets[i]) if (int'(tickets[i].upd.slot) == slot) busy = 1'b1;
    if (!busy) begin
      $display("[%0d] stale update for slot %0d, session %0d, naming block %0d", cycle, slot,
               session[slot] + SESSION_W'(offset), bi + 2);
      make_stale(slot, session[slot] + SESSION_W'(offset), bi + 2);
      return;
    end
  end
  tb_fail($sformatf("no empty mailbox for a stale update of slot %0d", slot));
endtask

function automatic void end_update_apply();
  tb_check(upd_sent >= 20, $sformatf("only %0d updates sent", upd_sent));
  tb_check(steps_sent >= 8, $sformatf("only %0d code steps sent", steps_sent));
  tb_check(stale_sent == 2, $sformatf("%0d stale updates sent", stale_sent));
  $display("update apply: %0d updates, %0d with a code step, %0d stale", upd_sent, steps_sent, stale_sent);
endfunction

// Generation switches
localparam int CFG_A = 0;
localparam int CFG_B = 4;
localparam int CFG_C = 7;
int         switch_load[CHANNELS_PER_ENGINE];
logic [3:0] switch_old[CHANNELS_PER_ENGINE];
logic [3:0] switch_new[CHANNELS_PER_ENGINE];
real        switch_len[CHANNELS_PER_ENGINE];
int         inslot_block;

// Commit a longer integration and a new spacing; load is the next context load
task automatic commit_change(int slot, int load);
  eng_cfg_t cfg;
  cfg = plan[slot].cfg();
  plan[slot].integ_epochs = plan[slot].integ_epochs + 1 + $urandom_range(plan[slot].integ_epochs / 2);
  while (plan[slot].integ_epochs > cfg.integ_epochs + 1 &&
         plan[slot].integ_epochs * plan[slot].epoch_samples() > 3500.0)
    plan[slot].integ_epochs--;
  if (plan[slot].integ_epochs > 255) plan[slot].integ_epochs = 255;
  plan[slot].half_spacing = rand_int(64'h0800_0000, 64'h7FFF_FFFF);
  switch_old[slot] = gen[slot];
  switch_new[slot] = gen[slot] + 1;
  switch_load[slot] = load;
  switch_len[slot] = plan[slot].integ_epochs * plan[slot].epoch_samples();
  config_channel(slot, plan[slot].cfg());
endtask

task automatic test_config_switch();
  real drift;

  // A's dumps must move through the block, so its integration is not near whole blocks
  new_plan(CFG_A, 0, 1, 127, 1023, 0, 0, 0);
  for (int tries = 0; tries < 100; tries++) begin
    drift = plan[CFG_A].integ_epochs * plan[CFG_A].epoch_samples() / BLOCK_SAMPLES;
    drift = drift - $floor(drift);
    if (drift > 0.15 && drift < 0.85) break;
    plan[CFG_A].draw(0, 1, 127, 1023, 0, 0, 0);
  end
  new_plan(CFG_B, 0, 1, 127, 1023, 0, 0, 0);
  new_plan(CFG_C, 1, 1, 127, 1023, 0, 0, 0);
  rate_span = 300;
  crate_span = 20000;
  meas_start(3, $urandom_range(511), rand_int(700, 1300));
  wait_quiet(0);
  start_channel(CFG_A, 2, 1);
  start_channel(CFG_B, 2, 1);

  // B: commit in the quiet part of block 8, taken at the load of block 9
  wait_quiet(8);
  commit_change(CFG_B, 9);

  // A: commit inside A's own slot, before a dump later in that slot
  inslot_block = -1;
  for (int bi = 10; bi < num_blocks - 24 && inslot_block < 0; bi++) begin
    wait (handovers > bi);
    foreach (block_recs[i]) begin
      if (int'(block_recs[i].channel) % CHANNELS_PER_ENGINE == CFG_A && block_recs[i].kind == REC_DUMP &&
          block_recs[i].sample[OFFSET_W-1:0] >= 260)
        inslot_block = bi;
    end
    if (inslot_block >= 0) begin
      while (cycle < handover_at[bi] + 200) @(negedge clk);
      $display("[%0d] commit inside slot %0d of block %0d, before its dump", cycle, CFG_A, bi);
      commit_change(CFG_A, bi + 1);
    end
  end
  tb_check(inslot_block >= 0, "no block with a late dump of channel A for the in-slot commit");

  // C: two commits before its start block, the second one counts
  wait_quiet(num_blocks - 24);
  config_channel(CFG_C, plan[CFG_C].cfg());
  start_channel(CFG_C, num_blocks - 21, 0);
  wait_quiet(num_blocks - 23);
  commit_change(CFG_C, num_blocks - 21);
endtask

// Dumps up to the first epoch after the load keep the old generation
function automatic void check_switch(int slot);
  int after;
  after = 0;
  for (int i = 0; i < sb.got_log[slot].size(); i++) begin
    dump_rec_t r;
    int block;
    logic [GEN_W-1:0] want;
    r = sb.got_log[slot][i];
    if (r.kind != REC_DUMP || r.session != session[slot]) continue;
    block = sb.block_of(r.sample);
    if (block < switch_load[slot]) begin
      want = switch_old[slot];
    end else begin
      after++;
      want = (after == 1 && slot != CFG_C) ? switch_old[slot] : switch_new[slot];
      if (after == 2)
        tb_check(r.nsamp > 0.97 * switch_len[slot] && r.nsamp < 1.03 * switch_len[slot],
                 $sformatf("slot %0d dump in block %0d: nsamp %0d, new integration %0.0f samples", slot,
                           block, r.nsamp, switch_len[slot]));
    end
    tb_check(r.gen == want, $sformatf("slot %0d dump in block %0d: gen %0d, want %0d (load of block %0d)",
                                      slot, block, r.gen, want, switch_load[slot]));
  end
  tb_check(after >= 3, $sformatf("slot %0d: %0d dumps after the switch", slot, after));
  $display("config switch: slot %0d, %0d dumps after the load of block %0d, new integration %0.0f samples",
           slot, after, switch_load[slot], switch_len[slot]);
endfunction

function automatic void end_config_switch();
  check_switch(CFG_A);
  check_switch(CFG_B);
  check_switch(CFG_C);
endfunction

// Parity error on a code word of a running channel
localparam int PAR_VICTIM = 2;
int par_word;
int par_sec_word;
int par_stop_block;

task automatic test_parity();
  longint chip, distance;
  int words;
  new_plan(1, 0, 1, 127, 1023, 33, 400, 0);
  new_plan(PAR_VICTIM, 0, 1, 127, 1023, 0, 0, 0);
  new_plan(5, 1, 1, 127, 1023, 0, 0, 0);
  meas_start(3, $urandom_range(511), rand_int(700, 1300));
  wait_quiet(0);
  start_channel(1, 2, 1);
  start_channel(PAR_VICTIM, 2, 1);
  start_channel(5, 2, 1);

  // Poison a word two or more words ahead of the prompt
  wait_quiet(10);
  chip = model.chan[PAR_VICTIM].chip;
  words = (plan[PAR_VICTIM].code_len + 31) / 32;
  par_word = -1;
  for (int k = 2; k < words && par_word < 0; k++) begin
    int w;
    w = int'((chip / 32 + k) % words);
    distance = (longint'(w) * 32 - chip + plan[PAR_VICTIM].code_len) % plan[PAR_VICTIM].code_len;
    if (distance >= 32 && (chip - (longint'(w) * 32 + 31) + plan[PAR_VICTIM].code_len) % plan[PAR_VICTIM].code_len >= 2)
      par_word = w;
  end
  if (par_word < 0) par_word = int'((chip / 32 + 2) % words);
  parity_from = {tag0 + 32'd11, 9'd0};
  $display("[%0d] slot %0d at chip %0d: code word %0d written with bad parity", cycle, PAR_VICTIM, chip, par_word);
  code_write(PAR_VICTIM, par_word, model.chan[PAR_VICTIM].code[par_word], 1'b1);

  // Wait for the model's stop, then read, repair and restart
  par_stop_block = -1;
  for (int bi = 11; bi < num_blocks - 10 && par_stop_block < 0; bi++) begin
    wait (handovers > bi);
    if (!model.running(PAR_VICTIM)) par_stop_block = bi;
  end
  tb_check(par_stop_block >= 0, "the model never stopped the victim channel");
  if (par_stop_block < 0) return;
  wait_quiet(par_stop_block);
  code_read_check(PAR_VICTIM, par_word);
  code_write(PAR_VICTIM, par_word, model.chan[PAR_VICTIM].code[par_word], 1'b0);
  code_read_check(PAR_VICTIM, par_word);
  redraw_state(PAR_VICTIM);
  start_channel(PAR_VICTIM, par_stop_block + 2, 0);

  // Then a secondary-code word of slot 1, the one its prompt uses
  if (SECONDARY_ENABLE == 0 || plan[1].sec_len == 0) return;
  wait_quiet(par_stop_block + 6);
  par_sec_word = SEC_BASE_WORD + int'(model.chan[1].sec >> 5);
  parity_from = {tag0 + 32'(par_stop_block + 7), 9'd0};
  $display("[%0d] slot 1 at secondary index %0d: word %0d written with bad parity", cycle, model.chan[1].sec,
           par_sec_word);
  code_write(1, par_sec_word, model.chan[1].code[par_sec_word], 1'b1);
endtask

function automatic void end_parity();
  int want;
  want = (SECONDARY_ENABLE != 0 && plan[1].sec_len != 0) ? 2 : 1;
  tb_check(sb.events_matched == want, $sformatf("%0d events matched, want %0d parity stops", sb.events_matched, want));
  tb_check(sb.dumps[5] >= 5, $sformatf("slot 5 made only %0d dumps", sb.dumps[5]));
  $display("parity: word %0d, stop in block %0d", par_word, par_stop_block);
endfunction

// Blocks faster than the engine
task automatic test_overrun();
  for (int s = 0; s < CHANNELS_PER_ENGINE; s++) new_plan(s, 1, 1, 127, 1023, 0, 0, 0);
  for (int bi = 10; bi <= 12; bi++) gap_of_block[bi] = FAST_GAP;
  for (int bi = 22; bi <= 25; bi++) gap_of_block[bi] = FAST_GAP;
  bp_enable = 1'b0;
  meas_start(3, $urandom_range(511), rand_int(700, 1300));
  wait_quiet(0);
  for (int s = 0; s < CHANNELS_PER_ENGINE; s++) start_channel(s, 2, 1);

  // Restart three channels once the input is back to its rate; three slots
  // fit in the 2,048 cycles of a fast block, so blocks 22 to 25 must not overrun
  wait_quiet(14);
  redraw_state(0);
  start_channel(0, 16, 0);
  redraw_state(5);
  start_channel(5, 16, 0);
  redraw_state(7);
  start_channel(7, 16, 0);
endtask

function automatic void end_overrun();
  tb_check(sb.events_matched == CHANNELS_PER_ENGINE,
           $sformatf("%0d overrun events matched, want %0d", sb.events_matched, CHANNELS_PER_ENGINE));
  tb_check(sb.overrun_block == 9, $sformatf("overrun seen after block %0d", sb.overrun_block));
  foreach (session[s]) begin
    int restarted;
    if (s != 0 && s != 5 && s != 7) continue;
    restarted = 0;
    for (int i = 0; i < sb.got_log[s].size(); i++)
      if (sb.got_log[s][i].kind == REC_DUMP && sb.got_log[s][i].session == session[s]) restarted++;
    tb_check(restarted >= 3, $sformatf("slot %0d: %0d dumps after the restart", s, restarted));
  end
endfunction

// Secondary codes across code-period boundaries, with code steps
int sec_values[int];

task automatic test_secondary();
  new_plan(0, 0, 1, 7, 31, 1, 50, 1);
  new_plan(3, 0, 1, 127, 255, 100, 2048, 1);
  if (plan[3].sec_len > 0) plan[3].sec = plan[3].sec_len - 1;
  new_plan(6, 1, 1, 31, 63, 3, 20, 1);
  plan[6].boc = 1;
  plan[6].m = 2 * int'(rand_int(1, 6));
  plan[6].half_spacing = rand_int(64'h0400_0000, 64'h1000_0000);
  rate_span = 3000;
  crate_span = 50000;
  step_pct = 60;
  meas_start(3, $urandom_range(511), rand_int(520, 900));
  wait_quiet(0);
  start_channel(0, 2, 1);
  start_channel(3, 2, 1);
  start_channel(6, 2, 1);

  // A second measurement period, so markers do not keep meeting one secondary index
  wait_quiet(18);
  meas_start(20, $urandom_range(511), rand_int(520, 900));
endtask

function automatic void end_secondary();
  int distinct[3];
  int slots[3] = '{0, 3, 6};
  foreach (slots[i]) begin
    int seen[int];
    seen.delete();
    for (int j = 0; j < sb.got_log[slots[i]].size(); j++)
      if (sb.got_log[slots[i]][j].kind == REC_MARKER) seen[int'(sb.got_log[slots[i]][j].sec_index)] = 1;
    distinct[i] = seen.num();
  end
  if (SECONDARY_ENABLE != 0) begin
    tb_check(distinct[0] >= 2 || plan[0].sec_len < 2, $sformatf("slot 0: %0d secondary indices", distinct[0]));
    tb_check(distinct[1] >= 2, $sformatf("slot 3: %0d secondary indices", distinct[1]));
    tb_check(distinct[2] >= 2, $sformatf("slot 6: %0d secondary indices", distinct[2]));
  end
  tb_check(steps_sent >= 5, $sformatf("only %0d code steps", steps_sent));
  $display("secondary: sec_len %0d, %0d, %0d; %0d, %0d, %0d indices in markers; %0d code steps",
           plan[0].sec_len, plan[3].sec_len, plan[6].sec_len, distinct[0], distinct[1], distinct[2], steps_sent);
endfunction

// Full-scale input over an integration past the saturation bound
localparam int SAT_UP = 2;
localparam int SAT_DOWN = 5;
localparam longint SAT_RATE = 114420613;
localparam longint SAT_CHIPS = 3 * 10230;
localparam longint SAT_SAMPLES = ((SAT_CHIPS <<< 32) + SAT_RATE - 1) / SAT_RATE;

function automatic void prepare_saturation();
  for (int w = 0; w < ALL_CODE_WORDS; w++) begin
    plan[SAT_UP].code[w] = '0;
    plan[SAT_DOWN].code[w] = '1;
  end
  sig.constant_byte = 8'h77;
endfunction

// 10,230 chips at 1.023 Mcps, three epochs of four left at the handover
function automatic void saturation_plan(int slot);
  eng_chan_plan p;
  p = plan[slot];
  p.boc = 0;
  p.m = 0;
  p.code_len = 10230;
  p.epoch_len = 10230;
  p.integ_epochs = 4;
  p.sec_len = 0;
  p.half_spacing = 64'h4000_0000;
  p.rate = SAT_RATE;
  p.crate = 0;
  p.phi = 0;
  p.cyc = 0;
  p.chip = 0;
  p.frac = 0;
  p.echip = 0;
  p.ecount = 1;
  p.sec = 0;
endfunction

task automatic test_saturation();
  saturation_plan(SAT_UP);
  saturation_plan(SAT_DOWN);
  upd_enable = 1'b0;
  meas_start(40, 0, 100 * BLOCK_SAMPLES);
  wait_quiet(0);
  start_channel(SAT_UP, 2, 1);
  start_channel(SAT_DOWN, 2, 1);
endtask

function automatic void end_saturation();
  int slots[2] = '{SAT_UP, SAT_DOWN};
  foreach (slots[k]) begin
    int s;
    bit found;
    s = slots[k];
    found = 0;
    for (int i = 0; i < sb.got_log[s].size(); i++) begin
      dump_rec_t r;
      longint sign;
      r = sb.got_log[s][i];
      if (r.kind != REC_DUMP || found) continue;
      found = 1;
      sign = (s == SAT_UP) ? 1 : -1;
      tb_check(r.nsamp == SAT_SAMPLES, $sformatf("slot %0d: nsamp %0d, want %0d", s, r.nsamp, SAT_SAMPLES));
      foreach (r.acc[j]) begin
        longint re_want, im_want;
        bit sat_want;
        if (j == CORR_E2 || j == CORR_L2 || (VEVL_ENABLE == 0 && (j == CORR_VE || j == CORR_VL))) begin
          re_want = 0;
          im_want = 0;
          sat_want = 0;
        end else begin
          re_want = (sign > 0) ? (64'sd1 <<< 27) - 1 : -(64'sd1 <<< 27);
          im_want = sign * 90 * SAT_SAMPLES;
          sat_want = 1;
        end
        tb_check($signed(r.acc[j].re) == re_want && $signed(r.acc[j].im) == im_want && r.sat[j] == sat_want,
                 $sformatf("slot %0d acc %0d: %0d/%0d sat %b, want %0d/%0d sat %b", s, j, $signed(r.acc[j].re),
                           $signed(r.acc[j].im), r.sat[j], re_want, im_want, sat_want));
      end
      $display("saturation: slot %0d dump after %0d samples, P %0d/%0d, flags %b", s, r.nsamp,
               $signed(r.acc[CORR_P].re), $signed(r.acc[CORR_P].im), r.sat);
    end
    tb_check(found, $sformatf("slot %0d: no dump", s));
  end
endfunction

// Mailboxes written a few cycles before the hand-over that reads them
localparam int LATE_A = 0;
localparam int LATE_B = 1;
localparam int LATE_C = 4;

// Wait until n cycles before block bi is handed over (normal input rate)
task automatic wait_before(int bi, int n);
  wait (handovers >= bi);
  while (cycle < handover_at[bi - 1] + BLOCK_CYCLES - n - 1) @(negedge clk);
endtask

task automatic test_late_mailbox();
  new_plan(LATE_A, 0, 1, 127, 1023, 0, 0, 0);
  new_plan(LATE_B, 0, 1, 127, 1023, 0, 0, 0);
  new_plan(LATE_C, 1, 1, 127, 1023, 0, 0, 0);
  jit_pct = 70;
  meas_start(3, $urandom_range(511), rand_int(600, 1200));
  wait_quiet(0);
  start_channel(LATE_A, 2, 1);
  start_channel(LATE_B, 2, 1);

  // START for the next block, sent at the end of the block before
  wait_before(5, 3);
  start_channel(LATE_C, 6, 1);

  // Commit for slot 0, taken at the load of block 12
  wait_before(12, 2);
  $display("[%0d] commit for slot %0d just before block 12 is handed over", cycle, LATE_A);
  commit_change(LATE_A, 12);

  // STOP for slot 1, effective at the load of block 20
  wait_before(20, 2);
  stop_channel(LATE_B);
endtask

function automatic void end_late_mailbox();
  check_switch(LATE_A);
  tb_check(jit_sent >= 5, $sformatf("only %0d updates just before their hand-over", jit_sent));
  tb_check(sb.dumps[LATE_C] >= 3, "slot 4 did not run");
  tb_check(model_samples[LATE_B] == 18 * BLOCK_SAMPLES,
           $sformatf("slot 1 correlated %0d samples in the model", model_samples[LATE_B]));
  for (int i = 0; i < sb.got_log[LATE_B].size(); i++)
    tb_check(sb.block_of(sb.got_log[LATE_B][i].sample) < 20,
             $sformatf("slot 1 record in block %0d after its STOP", sb.block_of(sb.got_log[LATE_B][i].sample)));
  $display("late mailbox: %0d updates just in time", jit_sent);
endfunction

// Fault injection: parity error in the channel-state RAM. The engine has no
// port that corrupts its state RAM, so the test flips one bit of the victim's
// stored context through the hierarchy, after the slot has written it back
// and before the prefetch of the next block reads it.
localparam int CTX_VICTIM = 4;
localparam int CTX_SLOT_WORDS = 4;
localparam int CTX_RAM_W = 256;
localparam int CTX_WORDS = ($bits(chan_ctx_t) + CTX_RAM_W - 2) / (CTX_RAM_W - 1);
int ctx_slots[4] = '{1, 2, CTX_VICTIM, 6};
int ctx_stop_block;
int ctx_addr;
int ctx_bit;
bit ctx_armed;
int ctx_reads;
int ctx_writes;

// Count accesses to the corrupted word
always @(posedge clk) begin
  if (ctx_armed && u_dut.u_sch.u_ctx.ram_en === 1'b1 && int'(u_dut.u_sch.u_ctx.ram_addr) == ctx_addr) begin
    if (u_dut.u_sch.u_ctx.ram_we === 1'b1) ctx_writes++;
    else ctx_reads++;
  end
end

// Invert one bit of a stored state-RAM word
function automatic void ctx_flip(int addr, int bit_index);
  u_dut.u_sch.u_ctx.u_ram.g_macros.g_row[0].g_col[0].g_m.u_macro.mem[addr][bit_index] =
      ~u_dut.u_sch.u_ctx.u_ram.g_macros.g_row[0].g_col[0].g_m.u_macro.mem[addr][bit_index];
endfunction

task automatic test_ctx_parity();
  ctx_armed = 1'b0;
  ctx_reads = 0;
  ctx_writes = 0;
  new_plan(1, 0, 1, 127, 1023, 33, 400, 0);
  new_plan(2, 1, 1, 127, 1023, 0, 0, 0);
  new_plan(CTX_VICTIM, 0, 1, 127, 1023, 0, 0, 0);
  new_plan(6, 1, 1, 127, 1023, 0, 0, 0);
  meas_start(3, $urandom_range(511), rand_int(700, 1300));
  wait_quiet(0);
  foreach (ctx_slots[i]) start_channel(ctx_slots[i], 2, 1);

  // Pick a block edge inside one of the victim's integrations
  ctx_stop_block = -1;
  for (int bi = 10; bi < num_blocks - 10 && ctx_stop_block < 0; bi++) begin
    wait_quiet(bi);
    if (model.running(CTX_VICTIM) && model.chan[CTX_VICTIM].nsamp > 0 && !model.chan[CTX_VICTIM].boundary)
      ctx_stop_block = bi + 1;
  end
  tb_check(ctx_stop_block >= 0, "no block edge inside an integration of the victim");
  if (ctx_stop_block < 0) return;

  // The victim's context must be at rest in the RAM, not yet prefetched
  tb_check(u_dut.u_sch.u_ctx.wb_busy === 1'b0 && u_dut.u_sch.u_ctx.rd_busy === 1'b0 &&
           !(u_dut.u_sch.u_ctx.prefetch_valid === 1'b1 && int'(u_dut.u_sch.u_ctx.prefetch_slot) == CTX_VICTIM),
           "victim context not at rest in the state RAM at the injection");

  // Corrupt the stored word and tell the model
  ctx_addr = CTX_VICTIM * CTX_SLOT_WORDS + $urandom_range(CTX_WORDS - 1);
  ctx_bit = $urandom_range(CTX_RAM_W - 1);
  $display("[%0d] fault injection: slot %0d state RAM address %0d bit %0d inverted, %0d samples into its integration, stop due at the load of block %0d",
           cycle, CTX_VICTIM, ctx_addr, ctx_bit, model.chan[CTX_VICTIM].nsamp, ctx_stop_block);
  ctx_flip(ctx_addr, ctx_bit);
  ctx_armed = 1'b1;
  model.state_parity(CTX_VICTIM);

  // Report the stop
  wait_quiet(ctx_stop_block);
  tb_check(!model.running(CTX_VICTIM), "the model did not stop the victim channel");
  $display("[%0d] after block %0d: %0d reads and %0d writes of the corrupted word, %0d events matched",
           cycle, ctx_stop_block, ctx_reads, ctx_writes, sb.events_matched);
endtask

function automatic void end_ctx_parity();
  int early_dumps, late_records;
  tb_check(ctx_reads == 1, $sformatf("corrupted word read %0d times, want once", ctx_reads));
  tb_check(ctx_writes == 0, $sformatf("corrupted word written %0d times before its read", ctx_writes));
  tb_check(sb.events_matched == 1, $sformatf("%0d events matched, want one parity stop", sb.events_matched));

  // Nothing from the victim from the corrupted load on
  early_dumps = 0;
  late_records = 0;
  for (int i = 0; i < sb.got_log[CTX_VICTIM].size(); i++) begin
    if (sb.block_of(sb.got_log[CTX_VICTIM][i].sample) < ctx_stop_block) begin
      if (sb.got_log[CTX_VICTIM][i].kind == REC_DUMP) early_dumps++;
    end else begin
      late_records++;
    end
  end
  tb_check(early_dumps >= 1, $sformatf("slot %0d: %0d dumps before the stop", CTX_VICTIM, early_dumps));
  tb_check(late_records == 0, $sformatf("slot %0d: %0d records from block %0d on", CTX_VICTIM, late_records, ctx_stop_block));

  // The other channels run on
  foreach (ctx_slots[k]) begin
    int s, dumps, markers;
    s = ctx_slots[k];
    if (s == CTX_VICTIM) continue;
    dumps = 0;
    markers = 0;
    for (int i = 0; i < sb.got_log[s].size(); i++) begin
      if (sb.block_of(sb.got_log[s][i].sample) < ctx_stop_block) continue;
      if (sb.got_log[s][i].kind == REC_DUMP) dumps++;
      else markers++;
    end
    tb_check(dumps >= 5 && markers >= 3,
             $sformatf("slot %0d: %0d dumps and %0d markers after the stop", s, dumps, markers));
    $display("ctx parity: slot %0d, %0d dumps and %0d markers after the stop, all compared", s, dumps, markers);
  end
  $display("ctx parity: slot %0d stopped at block %0d, %0d dumps before it, address %0d bit %0d",
           CTX_VICTIM, ctx_stop_block, early_dumps, ctx_addr, ctx_bit);
endfunction
