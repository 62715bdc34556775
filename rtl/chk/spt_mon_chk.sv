// Lock monitor checker

module spt_mon_chk (
    input logic clk,
    input logic rst_n,

    // Decision of a dump in stage 13
    input logic decide_valid,
    input logic boc,
    input logic presence_lock,
    input logic reported,
    input logic energy_clean,
    input logic side_clean,
    input logic floor_ok,
    input logic settling,
    input logic energy_trip,
    input logic side_trip,
    input logic recovering,
    input logic carrier_lock,
    input logic carrier_armed,

    // Slip decision of a dump in stage 6
    input logic slip_valid,
    input logic slip_dump,
    input logic carrier_armed_before,

    // Answer of a dump
    input logic answer_valid,
    input logic answer_boc,
    input logic answer_code_lock,
    input logic answer_side_peak
);

  // Reported lock needs presence lock, and for sine-BOC an armed channel, both tests clean and
  // settled, C/N0 at or above the floor and no recovery
  a_lock_needs_presence :
  assert property (@(posedge clk) disable iff (!rst_n) decide_valid && reported |-> presence_lock);
  a_lock_needs_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_valid && boc && reported |-> energy_clean && side_clean && floor_ok && carrier_armed &&
      !recovering);
  a_no_lock_settling :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_valid && boc && settling |-> !reported && !energy_clean && !side_clean);

  // A settling test never trips
  a_no_trip_settling :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_valid && settling |-> !energy_trip && !side_trip);

  // A sine-BOC dump reports code lock or the side-peak flag, never both
  a_lock_or_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_valid && answer_boc && answer_code_lock |-> !answer_side_peak);

  // Carrier lock arms the channel, and only code lock keeps it armed
  a_carrier_lock_arms :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_valid && carrier_lock |-> carrier_armed);
  a_armed_needs_presence :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_valid && carrier_armed |-> presence_lock);

  // A slip is flagged only by an armed channel
  a_slip_needs_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
    slip_valid && slip_dump |-> carrier_armed_before);

endmodule
