// Update application checker of the scheduler

module spt_sch_upd_props
  import spt_pkg::*;
#(
    parameter int unsigned SLOTS = CHANNELS_PER_ENGINE
) (
    input logic clk,
    input logic rst_n,

    // updates from the loop processor
    input logic     upd_valid,
    input nco_upd_t upd,

    // context load decision, a slot taken in this cycle
    input logic              take,
    input logic [SLOT_W-1:0] take_slot,

    // context load as it leaves the scheduler, a cycle after the take
    input logic                          load,
    input logic        [     SLOT_W-1:0] load_slot,
    input logic        [BLOCK_TAG_W-1:0] load_block,
    input logic        [  SESSION_W-1:0] load_session,
    input logic                          load_upd_valid,
    input logic        [           31:0] load_code_rate,
    input logic signed [           31:0] load_carrier_rate,
    input logic signed [           33:0] load_code_step
);

  // Mailbox model, one update a slot, a cycle behind the scheduler
  logic                  write_q;
  nco_upd_t              write_upd_q;
  logic                  take_q;
  logic     [SLOT_W-1:0] take_slot_q;
  logic     [ SLOTS-1:0] full_q;
  nco_upd_t              box_q       [SLOTS];
  logic     [ SLOTS-1:0] full_next;

  logic                  loaded_full;
  nco_upd_t              loaded;
  logic                  match;
  logic                  at_block;
  logic                  ahead;
  logic                  late;
  logic                  load_ok;
  logic                  apply_ok;
  logic                  hold_ok;
  logic                  late_ok;
  logic                  rates_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      take_q  <= 1'b0;
    end else begin
      write_q <= upd_valid;
      take_q  <= take;
    end
    write_upd_q <= upd;
    take_slot_q <= take_slot;
  end

  // Judge the update a load finds against the loaded context
  assign loaded_full = (32'(load_slot) < SLOTS) && full_q[load_slot];
  assign loaded = box_q[load_slot];
  assign match = loaded_full && (loaded.session == load_session);
  assign at_block = loaded.apply_block == load_block;
  // Tags 2^31 apart are each before the other, and the update then counts as late
  assign late = block_before(loaded.apply_block, load_block);
  assign ahead = block_before(load_block, loaded.apply_block) && !late;
  assign rates_ok = (load_code_rate == loaded.code_rate)
                 && (load_carrier_rate == loaded.carrier_rate)
                 && (load_code_step == loaded.code_step);

  // Take the slot of the last take, a stopping take drops its update; then write
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      full_next[s] = full_q[s];
      if (take_q && (take_slot_q == SLOT_W'(s))) begin
        full_next[s] = load && match && ahead;
      end
      if (write_q && (write_upd_q.slot == SLOT_W'(s))) full_next[s] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q <= '0;
    end else begin
      full_q <= full_next;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (write_q && (write_upd_q.slot == SLOT_W'(s))) box_q[s] <= write_upd_q;
    end
  end

  assign load_ok  = take_q && (load_slot == take_slot_q);
  assign apply_ok = load_upd_valid && rates_ok;
  assign hold_ok  = !load_upd_valid;
  assign late_ok  = !load_upd_valid || rates_ok;

`ifdef FORMAL
  // A load is the take of the cycle before
  a_load :
  assert property (@(posedge clk) !rst_n || !load || load_ok);

  // An update of the context's session is applied at its block
  a_apply :
  assert property (@(posedge clk) !rst_n || !(load && match && at_block) || apply_ok);

  // Nothing else is applied: no update, another session, a later block, or one taken before
  a_hold :
  assert property (@(posedge clk) !rst_n || !load || (match && !ahead) || hold_ok);

  // An update found after its block leaves, and if applied it is applied as written
  a_late :
  assert property (@(posedge clk) !rst_n || !(load && match && late) || late_ok);
`else
  int unsigned loads = 0;
  int unsigned applied = 0;
  int unsigned dropped = 0;
  int unsigned kept = 0;

  // Count what was checked
  always @(posedge clk) begin
    if (rst_n && load) begin
      loads <= loads + 1;
      if (match && at_block) applied <= applied + 1;
      if (loaded_full && !match) dropped <= dropped + 1;
      if (match && ahead) kept <= kept + 1;
    end
  end

  a_load :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> load_ok);
  a_apply :
  assert property (@(posedge clk) disable iff (!rst_n) load && match && at_block |-> apply_ok);
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) load && !(match && !ahead) |-> hold_ok);
  a_late :
  assert property (@(posedge clk) disable iff (!rst_n) load && match && late |-> late_ok);
`endif

endmodule
