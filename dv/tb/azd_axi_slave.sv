module azd_axi_slave
  import azd_tb_pkg::*;
  import azd_ref_pkg::*;
#(
    parameter int DIR = 0,
    parameter string NAME = "axi_slave"
) (
    input logic clk,
    input logic dut_rst_n,
    input logic awvalid,
    output logic awready,
    input logic [AZD_AXI_ID_W-1:0] awid,
    input logic [AZD_AXI_ADDR_W-1:0] awaddr,
    input logic [AZD_AXI_LEN_W-1:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awlock,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic [3:0] awqos,
    input logic wvalid,
    output logic wready,
    input logic [AZD_AXI_DATA_W-1:0] wdata,
    input logic [AZD_AXI_STRB_W-1:0] wstrb,
    input logic wlast,
    output logic bvalid,
    input logic bready,
    output logic [AZD_AXI_ID_W-1:0] bid,
    output logic [1:0] bresp,
    input logic arvalid,
    output logic arready,
    input logic [AZD_AXI_ID_W-1:0] arid,
    input logic [AZD_AXI_ADDR_W-1:0] araddr,
    input logic [AZD_AXI_LEN_W-1:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic arlock,
    input logic [3:0] arcache,
    input logic [2:0] arprot,
    input logic [3:0] arqos,
    output logic rvalid,
    input logic rready,
    output logic [AZD_AXI_ID_W-1:0] rid,
    output logic [AZD_AXI_DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast
);

  // ready and valid rates per mille, response order across IDs, reads held back
  int ready_permille;
  int bvalid_permille;
  int rvalid_permille;
  bit reorder;
  bit hold_reads;

  // read data interleaving: up to interleave_depth reads of different IDs return beats in a random
  // pattern, each beat staying with the read of the previous one at interleave_stay_permille
  int interleave_depth;
  int interleave_stay_permille;
  int depth_now;
  longint unsigned interleaved_beats;
  int active_max;

  // issue log for the tests that check what a completer executed and when
  typedef struct {
    azd_axi_txn sent;
    int beat;
    bit [AZD_AXI_DATA_W-1:0] data;
    bit [AZD_AXI_STRB_W-1:0] strb;
    longint unsigned cycle;
  } issue_t;
  bit log_issues;
  bit log_read_order;
  bit [AZD_AXI_ID_W:0] read_order[$];
  issue_t issue_log[$];

  bit [7:0] memory[longint unsigned];

  // requests as issued here, each paired with the transaction its requester sent
  typedef struct {
    azd_axi_txn seen;
    azd_axi_txn sent;
  } request_t;
  request_t writes_open[$];
  request_t reads_active[$];
  int active_beat[$];
  int presented;
  int last_id;

  // requests and write beats wait for the falling edge to be checked, so that a requester model that
  // registers a request at the same rising edge is seen first
  typedef struct {
    azd_axi_txn seen;
    int beat;
    bit [AZD_AXI_DATA_W-1:0] data;
    bit [AZD_AXI_STRB_W-1:0] strb;
    bit last;
  } check_t;
  check_t to_check[$];
  azd_axi_txn w_matched[$];
  int w_beat;
  azd_axi_txn b_queue[$];

  longint unsigned cycle;
  longint unsigned writes;
  longint unsigned reads;
  longint unsigned aw_count;
  longint unsigned ar_count;
  longint unsigned r_beats;
  longint unsigned b_count;
  longint unsigned rlast_count;
  int errors;

  // requests held stalled, for the stability check
  bit aw_stalled;
  bit w_stalled;
  bit ar_stalled;
  bit [AZD_AXI_ID_W+AZD_AXI_ADDR_W+AZD_AXI_LEN_W+18:0] aw_held;
  bit [AZD_AXI_DATA_W+AZD_AXI_STRB_W:0] w_held;
  bit [AZD_AXI_ID_W+AZD_AXI_ADDR_W+AZD_AXI_LEN_W+18:0] ar_held;

  initial begin
    ready_permille = 1000;
    bvalid_permille = 1000;
    rvalid_permille = 1000;
    reorder = 0;
    hold_reads = 0;
    interleave_depth = 1;
    void'($value$plusargs("axi_interleave=%d", interleave_depth));
    if (interleave_depth < 1) interleave_depth = 1;
    interleave_stay_permille = 300;
    depth_now = interleave_depth;
    interleaved_beats = 0;
    active_max = 0;
    log_issues = 0;
    log_read_order = 0;
    w_beat = 0;
    presented = -1;
    last_id = -1;
    cycle = 0;
    writes = 0;
    reads = 0;
    aw_count = 0;
    ar_count = 0;
    r_beats = 0;
    b_count = 0;
    rlast_count = 0;
    errors = 0;
    aw_stalled = 0;
    w_stalled = 0;
    ar_stalled = 0;
    awready = 0;
    wready = 0;
    bvalid = 0;
    bid = '0;
    bresp = '0;
    arready = 0;
    rvalid = 0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 0;
  end

  function automatic void fail(string what);
    errors++;
    tb_error($sformatf("%s cycle %0d: %s", NAME, cycle, what));
  endfunction

  function automatic azd_axi_txn observed(
      bit write, bit [AZD_AXI_ID_W-1:0] id, bit [AZD_AXI_ADDR_W-1:0] addr,
      bit [AZD_AXI_LEN_W-1:0] len, bit [2:0] size, bit [1:0] burst, bit lock, bit [3:0] cache,
      bit [2:0] prot, bit [3:0] qos);
    azd_axi_txn t;
    t = new();
    t.dir = DIR;
    t.write = write;
    t.id = id;
    t.addr = addr;
    t.beats = int'(len) + 1;
    t.size = size;
    t.burst = burst;
    t.lock = lock;
    t.cache = cache;
    t.prot = prot;
    t.qos = qos;
    if (burst == 2'b11) fail($sformatf("reserved burst type on %s", write ? "AW" : "AR"));
    if (burst == AxiWrap && !(t.beats inside {2, 4, 8, 16}))
      fail($sformatf("wrapping burst of %0d beats", t.beats));
    return t;
  endfunction

  // a beat of the read in progress from the memory; lanes outside the beat carry zero
  function automatic bit [AZD_AXI_DATA_W-1:0] read_beat(azd_axi_txn t, int n);
    bit [AZD_AXI_DATA_W-1:0] value;
    longint unsigned base;
    int lo;
    int hi;
    value = '0;
    if (axi_memory_resp(t) inside {AxiDecErr, AxiSlvErr}) return value;
    axi_beat_lanes(t, n, base, lo, hi);
    for (int i = lo; i <= hi; i++) value[8*i+:8] = memory.exists(base + i) ? memory[base+i] : 8'h00;
    return value;
  endfunction

  function automatic void write_beat(azd_axi_txn t, int n, bit [AZD_AXI_DATA_W-1:0] data,
                                     bit [AZD_AXI_STRB_W-1:0] strb);
    longint unsigned base;
    int lo;
    int hi;
    axi_beat_lanes(t, n, base, lo, hi);
    for (int i = 0; i < AZD_AXI_STRB_W; i++)
    if (strb[i]) begin
      if (i < lo || i > hi) begin
        fail($sformatf("write beat %0d strobes byte lane %0d outside lanes %0d to %0d", n, i, lo, hi
             ));
        break;
      end
      if (!(axi_memory_resp(t) inside {AxiDecErr, AxiSlvErr})) memory[base+i] = data[8*i+:8];
    end
  endfunction

  // the next response to send: the oldest, or with reordering any whose ID no older one shares
  function automatic int pick_next(ref azd_axi_txn list[$]);
    int choice;
    bit clash;
    if (!reorder || list.size() < 2) return 0;
    choice = $urandom_range(list.size() - 1);
    for (int i = choice; i > 0; i--) begin
      clash = 0;
      for (int k = 0; k < i; k++) if (list[k].id == list[i].id) clash = 1;
      if (!clash) return i;
    end
    return 0;
  endfunction

  azd_axi_txn r_pending[$];
  request_t r_pairs[$];
  bit [AZD_AXI_DATA_W+AZD_AXI_STRB_W:0] w_buffer[$];

  // the next read to start: none of an ID already returning data, and none behind an older read of its ID
  function automatic int pick_read();
    int first;
    bit usable;
    if (r_pending.size() == 0) return -1;
    first = reorder ? $urandom_range(r_pending.size() - 1) : 0;
    for (int step = 0; step < r_pending.size(); step++) begin
      int i;
      i = (first + step) % r_pending.size();
      usable = 1;
      foreach (reads_active[k]) if (reads_active[k].seen.id == r_pending[i].id) usable = 0;
      for (int k = 0; k < i; k++) if (r_pending[k].id == r_pending[i].id) usable = 0;
      if (usable) return i;
      if (!reorder) return -1;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    request_t request;
    azd_axi_txn t;
    int index;
    bit [AZD_AXI_DATA_W-1:0] beat_data;
    bit [AZD_AXI_STRB_W-1:0] beat_strb;
    bit beat_last;
    cycle++;
    if (!dut_rst_n) begin
      writes_open.delete();
      w_buffer.delete();
      to_check.delete();
      w_matched.delete();
      b_count = aw_count;
      rlast_count = ar_count;
      b_queue.delete();
      r_pending.delete();
      r_pairs.delete();
      reads_active.delete();
      active_beat.delete();
      presented = -1;
      w_beat = 0;
      bvalid  <= 0;
      rvalid  <= 0;
      awready <= 0;
      wready  <= 0;
      arready <= 0;
      aw_stalled = 0;
      w_stalled  = 0;
      ar_stalled = 0;
    end else begin

      // handshake stability of the completer's requests
      if (aw_stalled && (!awvalid || {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos} != aw_held))
        fail("AW changed while AWVALID was high and AWREADY low");
      if (w_stalled && (!wvalid || {wdata, wstrb, wlast} != w_held))
        fail("W changed while WVALID was high and WREADY low");
      if (ar_stalled && (!arvalid || {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos} != ar_held))
        fail("AR changed while ARVALID was high and ARREADY low");
      aw_stalled = awvalid && !awready;
      w_stalled = wvalid && !wready;
      ar_stalled = arvalid && !arready;
      aw_held = {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos};
      w_held = {wdata, wstrb, wlast};
      ar_held = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos};

      // write address
      if (awvalid && awready) begin
        request.seen =
            observed(1, awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos);
        writes_open.push_back(request);
        to_check.push_back('{request.seen, -1, '0, '0, 0});
        aw_count++;
      end

      // write data, which may arrive ahead of its address
      if (wvalid && wready) w_buffer.push_back({wdata, wstrb, wlast});
      while (writes_open.size() > 0 && w_buffer.size() > 0) begin
        request = writes_open[0];
        {beat_data, beat_strb, beat_last} = w_buffer.pop_front();
        write_beat(request.seen, w_beat, beat_data, beat_strb);
        to_check.push_back('{request.seen, w_beat, beat_data, beat_strb, beat_last});
        w_beat++;
        if (w_beat == request.seen.beats) begin
          b_queue.push_back(request.seen);
          void'(writes_open.pop_front());
          w_beat = 0;
          writes++;
        end
      end

      // write response
      if (bvalid && bready) bvalid <= 0;
      if (!(bvalid && !bready)) begin
        if (b_queue.size() > 0 && $urandom_range(999) < bvalid_permille) begin
          index = pick_next(b_queue);
          t = b_queue[index];
          b_queue.delete(index);
          bvalid <= 1;
          bid <= t.id;
          bresp <= axi_memory_resp(t);
        end else bvalid <= 0;
      end

      // read address
      if (arvalid && arready) begin
        request.seen =
            observed(0, arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos);
        r_pending.push_back(request.seen);
        to_check.push_back('{request.seen, -1, '0, '0, 0});
        r_pairs.push_back(request);
        ar_count++;
      end

      // read data, beats from the memory as it is when they are sent
      if (rvalid && rready) begin
        r_beats++;
        if (log_read_order) read_order.push_back({rlast, rid});
        if (rlast) begin
          reads_active.delete(presented);
          active_beat.delete(presented);
          reads++;
          if (reads_active.size() == 0) depth_now = 1 + $urandom_range(interleave_depth - 1);
        end
      end
      if (!(rvalid && !rready)) begin
        while (reads_active.size() < depth_now && !hold_reads) begin
          index = pick_read();
          if (index < 0) break;
          reads_active.push_back(r_pairs[index]);
          active_beat.push_back(0);
          r_pending.delete(index);
          r_pairs.delete(index);
        end
        if (reads_active.size() > active_max) active_max = reads_active.size();
        if (reads_active.size() > 0 && $urandom_range(999) < rvalid_permille) begin
          if (!(rvalid && presented >= 0 && presented < reads_active.size() &&
                reads_active[presented].seen.id == last_id &&
                $urandom_range(
                  999
              ) < interleave_stay_permille))
            presented = $urandom_range(reads_active.size() - 1);
          t = reads_active[presented].seen;
          if (rvalid && last_id >= 0 && t.id != last_id && active_beat[presented] > 0)
            interleaved_beats++;
          rvalid <= 1;
          rid <= t.id;
          rdata <= read_beat(t, active_beat[presented]);
          rresp <= axi_memory_resp(t);
          rlast <= active_beat[presented] == t.beats - 1;
          last_id = t.id;
          active_beat[presented]++;
        end else rvalid <= 0;
      end
      // the completer keeps at most 32 requests outstanding
      if (bvalid && bready) b_count++;
      if (rvalid && rready && rlast) rlast_count++;
      if (aw_count + ar_count - b_count - rlast_count > AZD_AXI_MAX_OUTSTANDING)
        fail(
            $sformatf(
            "%0d requests outstanding at the completer", aw_count + ar_count - b_count - rlast_count
            ));
      awready <= $urandom_range(999) < ready_permille;
      wready  <= $urandom_range(999) < ready_permille;
      arready <= $urandom_range(999) < ready_permille;
    end
  end

  always @(negedge clk) begin
    check_t entry;
    azd_axi_txn sent;
    while (to_check.size() > 0) begin
      entry = to_check.pop_front();
      if (entry.beat < 0) begin
        sent = refm.cpl_request(DIR, entry.seen, cycle);
        if (entry.seen.write) w_matched.push_back(sent);
        if (log_issues && sent != null) issue_log.push_back('{sent, -1, '0, '0, cycle});
      end else begin
        sent = w_matched[0];
        if (log_issues && sent != null)
          issue_log.push_back('{sent, entry.beat, entry.data, entry.strb, cycle});
        if (sent != null)
          refm.cpl_write_beat(sent, entry.beat, entry.data, entry.strb, entry.last, cycle);
        else if (entry.last != (entry.beat == entry.seen.beats - 1))
          fail($sformatf("WLAST %0d on beat %0d of %0d", entry.last, entry.beat, entry.seen.beats));
        if (entry.beat == entry.seen.beats - 1) void'(w_matched.pop_front());
      end
    end
  end

endmodule
