// AXI4-Lite master and AXI4-Stream monitor

typedef enum int {
  AXIL_ANY_ORDER,
  AXIL_AW_FIRST,
  AXIL_W_FIRST
} axil_order_e;

localparam logic [1:0] RESP_OKAY = 2'b00;
localparam logic [1:0] RESP_SLVERR = 2'b10;
// Response of a transfer cut off by reset
localparam logic [1:0] RESP_ABORTED = 2'b11;

class acq_axil_master;
  virtual spt_acq_tb_if vif;
  semaphore write_lock;
  semaphore read_lock;
  int unsigned max_delay;
  axil_order_e order;
  int unsigned writes;
  int unsigned reads;
  // Cycle in which the last write's AW and W were both accepted
  longint unsigned last_write_cycle;

  function new(virtual spt_acq_tb_if vif);
    this.vif = vif;
    write_lock = new(1);
    read_lock = new(1);
    max_delay = 3;
    order = AXIL_ANY_ORDER;
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.awaddr <= '0;
    vif.awprot <= '0;
    vif.wvalid <= 1'b0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.bready <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr <= '0;
    vif.arprot <= '0;
    vif.rready <= 1'b0;
  endfunction

  function int unsigned delay();
    return max_delay == 0 ? 0 : $urandom_range(0, max_delay);
  endfunction

  // One write: AW and W in random order and delays, B after a random delay
  task write(logic [17:0] addr, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp);
    int unsigned aw_delay, w_delay, b_delay, cycle;
    bit aw_done, w_done, b_done, aborted;
    write_lock.get();
    aw_delay = delay();
    w_delay = delay();
    b_delay = delay();
    aw_done = 1'b0;
    w_done = 1'b0;
    b_done = 1'b0;
    aborted = 1'b0;
    cycle = 0;
    resp = RESP_ABORTED;
    while (!b_done && !aborted) begin
      if (!aw_done && cycle >= aw_delay && !(order == AXIL_W_FIRST && !w_done)) begin
        vif.awvalid <= 1'b1;
        vif.awaddr <= addr;
        vif.awprot <= 3'($urandom_range(0, 7));
      end
      if (!w_done && cycle >= w_delay && !(order == AXIL_AW_FIRST && !aw_done)) begin
        vif.wvalid <= 1'b1;
        vif.wdata <= data;
        vif.wstrb <= strb;
      end
      if (aw_done && w_done && cycle >= b_delay) vif.bready <= 1'b1;
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
        if (w_done) cycle = 0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        vif.wvalid <= 1'b0;
        if (aw_done) cycle = 0;
      end
      if (vif.bvalid && vif.bready) begin
        b_done = 1'b1;
        resp = vif.bresp;
        vif.bready <= 1'b0;
      end
    end
    if (aborted) begin
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.bready <= 1'b0;
    end
    writes++;
    write_lock.put();
  endtask

  // One read: R ready after a random delay
  task read(logic [17:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned ar_delay, r_delay, cycle;
    bit ar_done, r_done, aborted;
    read_lock.get();
    ar_delay = delay();
    r_delay = delay();
    ar_done = 1'b0;
    r_done = 1'b0;
    aborted = 1'b0;
    cycle = 0;
    resp = RESP_ABORTED;
    data = 'x;
    while (!r_done && !aborted) begin
      if (!ar_done && cycle >= ar_delay) begin
        vif.arvalid <= 1'b1;
        vif.araddr <= addr;
        vif.arprot <= 3'($urandom_range(0, 7));
      end
      if (ar_done && cycle >= r_delay) vif.rready <= 1'b1;
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (vif.arvalid && vif.arready) begin
        ar_done = 1'b1;
        vif.arvalid <= 1'b0;
        cycle = 0;
      end
      if (vif.rvalid && vif.rready) begin
        r_done = 1'b1;
        data = vif.rdata;
        resp = vif.rresp;
        vif.rready <= 1'b0;
      end
    end
    if (aborted) begin
      vif.arvalid <= 1'b0;
      vif.rready <= 1'b0;
    end
    reads++;
    read_lock.put();
  endtask
endclass

typedef logic [63:0] acq_beats_t[RECORD_BEATS];

// Stream monitor: backpressure, handshake rules and whole records
class acq_stream_mon;
  virtual spt_acq_tb_if vif;
  int unsigned ready_percent;
  // Hold tready low while set
  bit          hold;
  logic [63:0] beats[RECORD_BEATS];
  int unsigned beat_index;
  int unsigned records_seen;
  int unsigned errors;
  string       messages[$];
  bit          stalled;
  logic [63:0] stall_data;
  logic        stall_last;
  // A beat was offered and not taken since the flag was last cleared
  bit          stall_seen;
  longint unsigned cycle;
  acq_beats_t  done[$];
  longint unsigned done_cycle[$];

  function new(virtual spt_acq_tb_if vif);
    this.vif = vif;
    ready_percent = 100;
  endfunction

  function void flush();
    beat_index = 0;
    stalled = 1'b0;
    done.delete();
    done_cycle.delete();
  endfunction

  function void error(string msg);
    errors++;
    messages.push_back(msg);
    $display("[cycle %0d] ERROR stream: %s", cycle, msg);
  endfunction

  // One clock edge: check the handshake, take a beat, choose tready
  function void clock(longint unsigned now, bit reset_settled);
    cycle = now;
    if (!vif.rst_n) begin
      if (reset_settled && vif.tvalid !== 1'b0) error("tvalid high in reset");
      beat_index = 0;
      stalled = 1'b0;
      vif.tready <= 1'b0;
      return;
    end
    if (stalled && (vif.tvalid !== 1'b1 || vif.tdata !== stall_data || vif.tlast !== stall_last))
      error($sformatf("tvalid or tdata changed while stalled (beat %0d)", beat_index));
    stalled = 1'b0;
    if (vif.tvalid === 1'b1 && vif.tready !== 1'b1) begin
      stalled = 1'b1;
      stall_seen = 1'b1;
      stall_data = vif.tdata;
      stall_last = vif.tlast;
    end
    if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
      beats[beat_index] = vif.tdata;
      if ($isunknown(vif.tdata)) error($sformatf("unknown bits in beat %0d", beat_index));
      if (vif.tlast !== (beat_index == RECORD_BEATS - 1))
        error($sformatf("tlast %b on beat %0d of a record", vif.tlast, beat_index));
      if (beat_index == RECORD_BEATS - 1) begin
        acq_beats_t rec;
        foreach (rec[k]) rec[k] = beats[k];
        done.push_back(rec);
        done_cycle.push_back(now);
        records_seen++;
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end
    vif.tready <= !hold && ($urandom_range(0, 99) < ready_percent);
  endfunction
endclass
