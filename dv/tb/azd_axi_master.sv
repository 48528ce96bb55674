module azd_axi_master
  import azd_tb_pkg::*;
  import azd_ref_pkg::*;
#(
    parameter int DIR = 0,
    parameter string NAME = "axi_master"
) (
    input logic clk,
    input logic dut_rst_n,
    output logic awvalid,
    input logic awready,
    output logic [AZD_AXI_ID_W-1:0] awid,
    output logic [AZD_AXI_ADDR_W-1:0] awaddr,
    output logic [AZD_AXI_LEN_W-1:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic awlock,
    output logic [3:0] awcache,
    output logic [2:0] awprot,
    output logic [3:0] awqos,
    output logic wvalid,
    input logic wready,
    output logic [AZD_AXI_DATA_W-1:0] wdata,
    output logic [AZD_AXI_STRB_W-1:0] wstrb,
    output logic wlast,
    input logic bvalid,
    output logic bready,
    input logic [AZD_AXI_ID_W-1:0] bid,
    input logic [1:0] bresp,
    output logic arvalid,
    input logic arready,
    output logic [AZD_AXI_ID_W-1:0] arid,
    output logic [AZD_AXI_ADDR_W-1:0] araddr,
    output logic [AZD_AXI_LEN_W-1:0] arlen,
    output logic [2:0] arsize,
    output logic [1:0] arburst,
    output logic arlock,
    output logic [3:0] arcache,
    output logic [2:0] arprot,
    output logic [3:0] arqos,
    input logic rvalid,
    output logic rready,
    input logic [AZD_AXI_ID_W-1:0] rid,
    input logic [AZD_AXI_DATA_W-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast
);

  localparam int Ids = 1 << AZD_AXI_ID_W;

  // backpressure and gaps, per mille of cycles
  int aw_gap_permille;
  int w_gap_permille;
  int ar_gap_permille;
  int bready_permille;
  int rready_permille;

  // random traffic: address window, lengths and the share of each kind
  longint unsigned addr_base;
  longint unsigned addr_window;
  int max_beats;
  int narrow_permille;
  int lock_permille;
  int decerr_permille;
  int id_range;
  int max_active;

  // transactions waiting for their address handshake, write data in issue order, and those awaiting
  // responses per ID
  azd_axi_txn aw_queue[$];
  azd_axi_txn ar_queue[$];
  azd_axi_txn w_queue[$];
  azd_axi_txn b_wait[Ids][$];
  azd_axi_txn r_wait[Ids][$];
  int w_beat;
  int in_flight;

  longint unsigned cycle;
  longint unsigned writes;
  longint unsigned reads;
  longint unsigned w_beats;
  longint unsigned r_beats;
  longint unsigned created;
  longint unsigned accepted_writes;
  int errors;

  // cycle of the first SLVERR of each transaction that its memory would not have answered with SLVERR,
  // and the writes answered, for the tests that follow what the far completer executed
  longint unsigned slverr_cycle[int unsigned];
  int slverr_beat[int unsigned];

  // SLVERR responses of a failure leave in acceptance order, and no other beat comes between the SLVERR
  // beats of one read
  longint unsigned slverr_read_order;
  longint unsigned slverr_write_order;
  int slverr_read_open;
  bit log_writes;
  bit log_read_order;
  bit [AZD_AXI_ID_W:0] read_order[$];
  azd_axi_txn writes_done[$];

  // b and r as last seen stalled, for the stability check
  bit b_stalled;
  bit r_stalled;
  bit [AZD_AXI_ID_W+1:0] b_held;
  bit [AZD_AXI_ID_W+AZD_AXI_DATA_W+3:0] r_held;

  initial begin
    aw_gap_permille = 0;
    w_gap_permille = 0;
    ar_gap_permille = 0;
    bready_permille = 1000;
    rready_permille = 1000;
    addr_base = 64'h0000_1000_0000 * (DIR + 1);
    addr_window = 64'h1_0000;
    max_beats = 256;
    narrow_permille = 300;
    lock_permille = 50;
    decerr_permille = 40;
    id_range = Ids;
    max_active = 48;
    log_writes = 0;
    log_read_order = 0;
    w_beat = 0;
    in_flight = 0;
    cycle = 0;
    writes = 0;
    reads = 0;
    w_beats = 0;
    r_beats = 0;
    created = 0;
    accepted_writes = 0;
    slverr_read_order = 0;
    slverr_write_order = 0;
    slverr_read_open = -1;
    errors = 0;
    b_stalled = 0;
    r_stalled = 0;
    awvalid = 0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    awlock = 0;
    awcache = '0;
    awprot = '0;
    awqos = '0;
    wvalid = 0;
    wdata = '0;
    wstrb = '0;
    wlast = 0;
    bready = 0;
    arvalid = 0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
    arlock = 0;
    arcache = '0;
    arprot = '0;
    arqos = '0;
    rready = 0;
  end

  function automatic void fail(string what);
    errors++;
    tb_error($sformatf("%s cycle %0d: %s", NAME, cycle, what));
  endfunction

  // data and strobes of a write: random bytes, strobes inside each beat's lanes, all or random
  function automatic void fill_write(azd_axi_txn t, bit full_strobes);
    longint unsigned base;
    int lo;
    int hi;
    bit [AZD_AXI_DATA_W-1:0] value;
    bit [AZD_AXI_STRB_W-1:0] mask;
    bit [31:0] bits;
    t.data.delete();
    t.strb.delete();
    for (int n = 0; n < t.beats; n++) begin
      for (int k = 0; k < AZD_AXI_DATA_W / 32; k++) value[32*k+:32] = $urandom;
      axi_beat_lanes(t, n, base, lo, hi);
      mask = '0;
      bits = $urandom;
      for (int i = lo; i <= hi; i++) begin
        if (i % 32 == 0) bits = $urandom;
        mask[i] = full_strobes || bits[i%32];
      end
      t.data.push_back(value);
      t.strb.push_back(mask);
    end
  endfunction

  function automatic azd_axi_txn new_txn(bit write, int id, longint unsigned address, int beats,
                                         int size, bit [1:0] burst);
    azd_axi_txn t;
    t = new();
    t.dir = DIR;
    t.write = write;
    t.id = AZD_AXI_ID_W'(id);
    t.addr = AZD_AXI_ADDR_W'(address);
    t.beats = beats;
    t.size = 3'(size);
    t.burst = burst;
    return t;
  endfunction

  // queued for issue; the address handshake registers it with the completer's expectations
  function automatic void push(azd_axi_txn t);
    refm.axi_register(t);
    created++;
    in_flight++;
    if (t.write) begin
      aw_queue.push_back(t);
      w_queue.push_back(t);
    end else ar_queue.push_back(t);
  endfunction

  // a legal random transaction inside the window that touches no byte of a write in flight, and for a write
  // no byte of any transaction in flight
  function automatic azd_axi_txn random_txn(bit write);
    azd_axi_txn t;
    int size;
    int beats;
    int pick;
    bit [1:0] burst;
    longint unsigned bytes;
    longint unsigned address;
    longint unsigned first;
    longint unsigned last;
    bit clash;
    for (int attempt = 0; attempt < 20; attempt++) begin
      size  = $urandom_range(999) < narrow_permille ? $urandom_range(5) : 6;
      bytes = longint'(1) << size;
      pick  = $urandom_range(9);
      burst = pick < 2 ? AxiFixed : pick < 4 ? AxiWrap : AxiIncr;
      case (burst)
        AxiFixed: beats = 1 + $urandom_range(15);
        AxiWrap:  beats = 2 << $urandom_range(3);
        default: begin
          pick = $urandom_range(9);
          beats = pick < 5 ? 1 + $urandom_range(15) :
              pick < 8 ? 1 + $urandom_range(63) : 1 + $urandom_range(max_beats - 1);
        end
      endcase
      if (beats > max_beats) beats = max_beats;
      address = addr_base + longint'($urandom_range(int'(addr_window - 1)));
      if (burst == AxiWrap) address = (address / bytes) * bytes;

      // exclusive: at most 16 beats, a power of two of at most 128 bytes, aligned to its size
      t = new_txn(write, $urandom_range(id_range - 1), address, beats, size, burst);
      t.lock = $urandom_range(999) < lock_permille && burst != AxiFixed;
      if (t.lock) begin
        size = $urandom_range(1) ? 6 : $urandom_range(5);
        bytes = longint'(1) << size;
        t.size = 3'(size);
        t.beats = 1 << $urandom_range(3);
        while (bytes * t.beats > 128) t.beats = t.beats / 2;
        if (t.beats == 0) t.beats = 1;
        if (t.burst == AxiWrap && t.beats < 2) t.burst = AxiIncr;
        t.addr = AZD_AXI_ADDR_W'((address / (bytes * t.beats)) * (bytes * t.beats));
      end
      t.cache = 4'($urandom);
      t.prot  = 3'($urandom);
      t.qos   = 4'($urandom);
      if ($urandom_range(999) < decerr_permille)
        t.addr[AZD_AXI_ADDR_W-1-:8] = $urandom_range(1) ? AxiDecErrRegion : AxiSlvErrRegion;

      // an incrementing burst stays inside its 4 KB page
      if (t.burst == AxiIncr) begin
        axi_span(t, first, last);
        if ((first >> 12) != ((last - 1) >> 12)) continue;
      end
      clash = 0;
      foreach (refm.axi_active[DIR][i])
      if ((write || refm.axi_active[DIR][i].write) && axi_overlap(t, refm.axi_active[DIR][i])) begin
        clash = 1;
        break;
      end
      if (clash) continue;
      if (write) fill_write(t, $urandom_range(3) == 0);
      return t;
    end
    return null;
  endfunction

  // random reads and writes, kept at most max_active in flight, until count are done
  task automatic run_random(int count, int write_permille);
    azd_axi_txn t;
    int issued;
    issued = 0;
    while (issued < count) begin
      @(posedge clk);
      if (!dut_rst_n || in_flight >= max_active) continue;
      t = random_txn($urandom_range(999) < write_permille);
      if (t == null) continue;
      push(t);
      issued++;
    end
  endtask

  task automatic wait_idle(int max_cycles);
    longint unsigned start;
    start = cycle;
    while (in_flight != 0) begin
      if (cycle - start > max_cycles) begin
        fail($sformatf("%0d transactions still in flight after %0d cycles", in_flight, max_cycles));
        return;
      end
      @(posedge clk);
    end
  endtask

  // full-width incrementing bursts of random data, waiting for the response
  task automatic write(input int id, input longint unsigned address, input int beats);
    azd_axi_txn t;
    t = new_txn(1, id, address, beats, 6, AxiIncr);
    fill_write(t, 1);
    push(t);
    while (!t.completed && !t.abandoned) @(posedge clk);
  endtask

  task automatic read(input int id, input longint unsigned address, input int beats);
    azd_axi_txn t;
    t = new_txn(0, id, address, beats, 6, AxiIncr);
    push(t);
    while (!t.completed && !t.abandoned) @(posedge clk);
  endtask

  // the core's reset ends every transaction of this port; the model forgets them
  function automatic void abandon_all();
    refm.axi_requester_reset(DIR);
    aw_queue.delete();
    ar_queue.delete();
    w_queue.delete();
    for (int i = 0; i < Ids; i++) begin
      b_wait[i].delete();
      r_wait[i].delete();
    end
    w_beat = 0;
    in_flight = 0;
    slverr_read_open = -1;
  endfunction

  function automatic int accepted_open();
    int total;
    total = 0;
    for (int i = 0; i < Ids; i++) total += b_wait[i].size() + r_wait[i].size();
    return total;
  endfunction

  function automatic void present_aw(azd_axi_txn t);
    awvalid <= 1;
    awid <= t.id;
    awaddr <= t.addr;
    awlen <= AZD_AXI_LEN_W'(t.beats - 1);
    awsize <= t.size;
    awburst <= t.burst;
    awlock <= t.lock;
    awcache <= t.cache;
    awprot <= t.prot;
    awqos <= t.qos;
  endfunction

  function automatic void present_ar(azd_axi_txn t);
    arvalid <= 1;
    arid <= t.id;
    araddr <= t.addr;
    arlen <= AZD_AXI_LEN_W'(t.beats - 1);
    arsize <= t.size;
    arburst <= t.burst;
    arlock <= t.lock;
    arcache <= t.cache;
    arprot <= t.prot;
    arqos <= t.qos;
  endfunction

  bit was_active = 0;
  always @(posedge clk) begin
    azd_axi_txn t;
    cycle++;
    if (!dut_rst_n) begin
      if (was_active) abandon_all();
      was_active = 0;
      awvalid <= 0;
      wvalid  <= 0;
      arvalid <= 0;
      bready  <= 0;
      rready  <= 0;
      b_stalled = 0;
      r_stalled = 0;
    end else begin
      was_active = 1;

      // at most 32 transactions accepted and not yet answered
      if ((awvalid && awready) || (arvalid && arready)) begin
        if (accepted_open() + (awvalid && awready) + (arvalid && arready) > AZD_AXI_MAX_OUTSTANDING)
          fail($sformatf("request accepted with %0d transactions outstanding", accepted_open()));
      end

      // write address
      if (awvalid && awready) begin
        t = aw_queue.pop_front();
        refm.axi_accepted(t, cycle);
        accepted_writes++;
        b_wait[t.id].push_back(t);
      end
      if (!(awvalid && !awready)) begin
        if (aw_queue.size() > 0 && $urandom_range(999) >= aw_gap_permille) present_aw(aw_queue[0]);
        else awvalid <= 0;
      end

      // write data, which may run ahead of its address
      if (wvalid && wready) begin
        w_queue[0].w_sent++;
        w_beats++;
        w_beat++;
        if (w_beat == w_queue[0].beats) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (!(wvalid && !wready)) begin
        if (w_queue.size() > 0 && $urandom_range(999) >= w_gap_permille) begin
          wvalid <= 1;
          wdata  <= w_queue[0].data[w_beat];
          wstrb  <= w_queue[0].strb[w_beat];
          wlast  <= w_beat == w_queue[0].beats - 1;
        end else wvalid <= 0;
      end

      // write response
      if (b_stalled && (!bvalid || {bid, bresp} != b_held))
        fail("B changed while BVALID was high and BREADY low");
      b_stalled = bvalid && !bready;
      b_held = {bid, bresp};
      if (bvalid && bready) begin
        if (b_wait[bid].size() == 0)
          fail($sformatf("BID %0d with no write of that ID outstanding", bid));
        else begin
          t = b_wait[bid].pop_front();
          if (bresp == AxiSlvErr && axi_memory_resp(t) != AxiSlvErr) begin
            slverr_cycle[t.tag] = cycle;
            if (t.accepted_cycle < slverr_write_order)
              fail(
                  $sformatf(
                  "SLVERR for write tag %0d id %0d after one for a write accepted later", t.tag, bid
                  ));
            slverr_write_order = t.accepted_cycle;
          end
          refm.axi_write_response(t, bresp, cycle);
          if (log_writes) writes_done.push_back(t);
          writes++;
          in_flight--;
        end
      end
      bready <= $urandom_range(999) < bready_permille;

      // read address
      if (arvalid && arready) begin
        t = ar_queue.pop_front();
        refm.axi_accepted(t, cycle);
        r_wait[t.id].push_back(t);
      end
      if (!(arvalid && !arready)) begin
        if (ar_queue.size() > 0 && $urandom_range(999) >= ar_gap_permille) present_ar(ar_queue[0]);
        else arvalid <= 0;
      end

      // read data
      if (r_stalled && (!rvalid || {rid, rdata, rresp, rlast} != r_held))
        fail("R changed while RVALID was high and RREADY low");
      r_stalled = rvalid && !rready;
      r_held = {rid, rdata, rresp, rlast};
      if (rvalid && rready) begin
        r_beats++;
        if (log_read_order) read_order.push_back({rlast, rid});
        if (r_wait[rid].size() == 0)
          fail($sformatf("RID %0d with no read of that ID outstanding", rid));
        else begin
          t = r_wait[rid][0];

          // once a read has taken an SLVERR its memory would not give, its remaining beats are SLVERR fill
          if (rresp != AxiSlvErr && slverr_cycle.exists(t.tag))
            fail($sformatf(
                 "RRESP %0d on beat %0d of read tag %0d id %0d after SLVERR on an earlier beat",
                 rresp,
                 t.done_beats,
                 t.tag,
                 rid
                 ));
          if (slverr_read_open >= 0 && slverr_read_open != int'(t.tag))
            fail($sformatf(
                 "beat of read tag %0d id %0d inside the SLVERR beats of read tag %0d",
                 t.tag,
                 rid,
                 slverr_read_open
                 ));
          if (rresp == AxiSlvErr && axi_memory_resp(
                  t
              ) != AxiSlvErr && !slverr_cycle.exists(
                  t.tag
              )) begin
            slverr_cycle[t.tag] = cycle;
            slverr_beat[t.tag]  = t.done_beats;
            if (t.accepted_cycle < slverr_read_order)
              fail($sformatf(
                   "SLVERR for read tag %0d id %0d after one for a read accepted later", t.tag, rid
                   ));
            slverr_read_order = t.accepted_cycle;
          end
          slverr_read_open = slverr_cycle.exists(t.tag) && !rlast ? int'(t.tag) : -1;
          refm.axi_read_beat(t, rdata, rresp, rlast, cycle);
          if (t.completed) begin
            void'(r_wait[rid].pop_front());
            reads++;
            in_flight--;
          end
        end
      end
      rready <= $urandom_range(999) < rready_permille;
    end
  end

endmodule
