// AXI4-Lite master and AXI4-Stream sink

typedef enum int {
  AXIL_ANY_ORDER,
  AXIL_AW_FIRST,
  AXIL_W_FIRST
} axil_order_e;

// Response of a transfer cut off by reset
localparam logic [1:0] RESP_ABORTED = 2'bxx;

class spt_axil_master;
  virtual spt_tb_if vif;
  semaphore write_lock;
  semaphore read_lock;
  int unsigned max_delay;
  axil_order_e order;
  int unsigned writes;
  int unsigned reads;

  function new(virtual spt_tb_if vif);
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

  // One write; AW and W in random order and delays, then B after a random delay
  task write(logic [19:0] addr, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp);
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
      // drive this cycle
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

  // One read; R ready after a random delay
  task read(logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp);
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

// Stream sink with random backpressure; hands whole records to a callback
class spt_stream_sink;
  virtual spt_tb_if vif;
  int unsigned ready_percent;
  logic [63:0] beats[REC_BEATS];
  int unsigned beat_index;
  int unsigned beats_seen;
  int unsigned records_seen;
  int unsigned errors;
  bit          stalled;
  logic [63:0] stall_data;
  logic        stall_last;
  rec_beats_t  done[$];

  function new(virtual spt_tb_if vif);
    this.vif = vif;
    ready_percent = 70;
    beat_index = 0;
  endfunction

  function void flush();
    beat_index = 0;
    stalled = 1'b0;
  endfunction

  // One clock edge: check the handshake rules, take a beat, choose tready
  function void clock();
    if (!vif.rst_n) begin
      flush();
      vif.tready <= ($urandom_range(0, 99) < ready_percent);
      return;
    end
    if (stalled) begin
      if (!vif.tvalid || vif.tdata !== stall_data || vif.tlast !== stall_last) begin
        $error("stream: tvalid or tdata changed while stalled (beat %0d)", beat_index);
        errors++;
      end
    end
    stalled = 1'b0;
    if (vif.tvalid && !vif.tready) begin
      stalled = 1'b1;
      stall_data = vif.tdata;
      stall_last = vif.tlast;
    end
    if (vif.tvalid && vif.tready) begin
      beats_seen++;
      beats[beat_index] = vif.tdata;
      if (vif.tlast !== (beat_index == REC_BEATS - 1)) begin
        $error("stream: tlast %b on beat %0d of a record", vif.tlast, beat_index);
        errors++;
      end
      if (vif.tlast || beat_index == REC_BEATS - 1) begin
        rec_beats_t rec;
        for (int k = 0; k < REC_BEATS; k++) rec[k] = beats[k];
        if (beat_index == REC_BEATS - 1) begin
          done.push_back(rec);
          records_seen++;
        end
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end
    vif.tready <= ($urandom_range(0, 99) < ready_percent);
  endfunction
endclass
