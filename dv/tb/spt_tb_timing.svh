// Slot and update timing at the engine boundaries

typedef struct {
  int unsigned     engine;
  int unsigned     channel;
  logic [31:0]     block;
  longint unsigned cycle;
} slot_event_t;

typedef struct {
  int unsigned     engine;
  int unsigned     slot;
  logic [31:0]     apply_block;
  longint unsigned cycle;
} upd_event_t;

class spt_timing;
  int unsigned num_engines;

  // Block being timed, from the acceptance of its 512th sample
  bit              timing;
  longint unsigned handover_at;
  logic [31:0]     block;
  int unsigned     slots_expected[8];
  int unsigned     slots_seen[8];
  longint unsigned last_done[8];

  // Per engine: worst block time and the blocks timed
  longint unsigned worst[8];
  logic [31:0]     worst_block[8];
  int unsigned     worst_slots[8];
  int unsigned     blocks_timed[8];
  int unsigned     busiest[8];
  string           faults[$];

  // Slot loads and ends, for tests that place a command inside a slot
  bit          keep_events;
  slot_event_t loads[$];
  slot_event_t dones[$];

  // Updates waiting for the hand-over of their apply block
  bit          handed_any;
  logic [31:0] last_handed;
  upd_event_t  pending[$];
  longint      min_margin;
  upd_event_t  min_margin_upd;
  int unsigned updates_timed;

  function new(int unsigned num_engines);
    this.num_engines = num_engines;
    reset();
  endfunction

  function void reset();
    timing = 1'b0;
    handed_any = 1'b0;
    pending.delete();
    loads.delete();
    dones.delete();
    foreach (worst[e]) begin
      worst[e] = 0;
      worst_block[e] = '0;
      worst_slots[e] = 0;
      blocks_timed[e] = 0;
      busiest[e] = 0;
      slots_seen[e] = 0;
      slots_expected[e] = 0;
    end
    min_margin = longint'(64'h7FFF_FFFF_FFFF_FFFF);
    updates_timed = 0;
  endfunction

  // Close the timed block: slot count against the model, then the last slot end
  function void close_block();
    if (!timing) return;
    for (int e = 0; e < int'(num_engines); e++) begin
      if (slots_seen[e] != slots_expected[e])
        faults.push_back($sformatf("engine %0d block %0d: %0d slots ended, %0d channels running", e, block,
                                   slots_seen[e], slots_expected[e]));
      if (slots_expected[e] == 0 || slots_seen[e] == 0) continue;
      blocks_timed[e]++;
      if (slots_seen[e] > busiest[e]) busiest[e] = slots_seen[e];
      if (last_done[e] - handover_at > worst[e]) begin
        worst[e] = last_done[e] - handover_at;
        worst_block[e] = block;
        worst_slots[e] = slots_seen[e];
      end
    end
    timing = 1'b0;
  endfunction

  // Hand-over of a block; running gives the slots the model correlates in it
  function void handover(longint unsigned cycle, logic [31:0] tag, int unsigned running[]);
    close_block();
    timing = 1'b1;
    handover_at = cycle;
    block = tag;
    for (int e = 0; e < int'(num_engines); e++) begin
      slots_expected[e] = running[e];
      slots_seen[e] = 0;
    end

    // Margins of the updates that apply in this block
    for (int k = pending.size() - 1; k >= 0; k--) begin
      if (pending[k].apply_block == tag) begin
        longint margin;
        margin = longint'(cycle - pending[k].cycle);
        if (margin < min_margin) begin
          min_margin = margin;
          min_margin_upd = pending[k];
        end
        updates_timed++;
        pending.delete(k);
      end
    end
    handed_any = 1'b1;
    last_handed = tag;
  endfunction

  function void slot_load(int unsigned e, int unsigned channel, logic [31:0] tag, longint unsigned cycle);
    slot_event_t evt;
    if (!keep_events) return;
    evt.engine = e;
    evt.channel = channel;
    evt.block = tag;
    evt.cycle = cycle;
    loads.push_back(evt);
  endfunction

  function void slot_done(int unsigned e, int unsigned channel, longint unsigned cycle);
    slots_seen[e]++;
    last_done[e] = cycle;
    if (keep_events) begin
      slot_event_t evt;
      evt.engine = e;
      evt.channel = channel;
      evt.block = block;
      evt.cycle = cycle;
      dones.push_back(evt);
    end
  endfunction

  // An update on upd_bus; one whose apply block is already handed over is late
  function void update(int unsigned e, int unsigned slot, logic [31:0] apply, longint unsigned cycle);
    upd_event_t evt;
    evt.engine = e;
    evt.slot = slot;
    evt.apply_block = apply;
    evt.cycle = cycle;
    if (handed_any && !block_before(last_handed, apply)) begin
      faults.push_back($sformatf("engine %0d slot %0d: update for block %0d arrives after block %0d was handed over",
                                 e, slot, apply, last_handed));
      min_margin = -1;
      min_margin_upd = evt;
      return;
    end
    pending.push_back(evt);
  endfunction

  function longint unsigned worst_all();
    longint unsigned w;
    w = 0;
    for (int e = 0; e < int'(num_engines); e++) if (worst[e] > w) w = worst[e];
    return w;
  endfunction
endclass
