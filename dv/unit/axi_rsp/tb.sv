`timescale 1ns / 1ps

module tb;

  localparam int Ids = 8;
  localparam int MaxOpen = 32;
  localparam bit [2:0] OwnEpoch = 3'd1;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic acc_aw = 0;
  logic acc_ar = 0;
  logic [5:0] acc_aw_id = 0;
  logic [5:0] acc_ar_id = 0;
  logic [6:0] acc_aw_ws = 0;
  logic [7:0] acc_ar_len = 0;
  logic ev_fail = 0;
  logic ev_peer = 0;
  logic link_fail = 0;
  logic [6:0] pk_wr_done = 0;
  logic [5:0] rs_tag;
  logic [4:0] pb_rd_avail;
  logic [1023:0] pb_rd_data;
  logic [4:0] pb_rd_pop;
  logic [4:0] rs_release;
  logic [6:0] rs_ring_used;
  logic rs_b_done, rs_r_done;
  logic bvalid, bready, rvalid, rready, rlast;
  logic [5:0] bid, rid;
  logic [1:0] bresp, rresp;
  logic [511:0] rdata;

  azd_axi_req_rsp dut (
      .clk(clk),
      .rst_n(rst_n),
      .acc_aw(acc_aw),
      .acc_aw_id(acc_aw_id),
      .acc_aw_ws(acc_aw_ws),
      .acc_ar(acc_ar),
      .acc_ar_id(acc_ar_id),
      .acc_ar_len(acc_ar_len),
      .ev_fail(ev_fail),
      .ev_peer(ev_peer),
      .lm_link_fail(link_fail),
      .pk_wr_done(pk_wr_done),
      .rs_tag(rs_tag),
      .pb_rd_avail(pb_rd_avail),
      .pb_rd_data(pb_rd_data),
      .pb_rd_pop(pb_rd_pop),
      .rs_release(rs_release),
      .rs_ring_used(rs_ring_used),
      .rs_b_done(rs_b_done),
      .rs_r_done(rs_r_done),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast)
  );

  int errors;
  int cycle;
  int mode;
  int count;
  int interleave;
  int ready_permille;
  int feed_permille;

  task automatic fail(string msg);
    errors++;
    if (errors < 10) $display("TEST FAILED: [cycle %0d] %s", cycle, msg);
  endtask

  // transactions in acceptance order
  typedef struct {
    bit write;
    int id;
    int len;
    bit [5:0] tag;
    bit failed;
    int sent;
    int got;
    bit slverr_seen;
    bit cut;
    bit done;
  } txn_t;
  txn_t txns[$];
  int open_r[Ids][$];
  int open_w[Ids][$];
  int far_queue[$];
  int open_count;

  function automatic bit [511:0] beat_data(int t, int b);
    return {16{32'(t * 1000 + b)}};
  endfunction

  function automatic bit [1:0] beat_resp(int t, int b);
    return 2'((t + b) % 2);
  endfunction

  // the far completer: response words in link order, built from the link format, a read
  // split into packets wherever another ID comes between its beats
  longint unsigned words[$];
  longint unsigned reserved;
  longint unsigned released;
  int last_id;
  int open_pkt;

  function automatic longint unsigned header(int t, int offset, bit [2:0] low);
    longint unsigned h;
    h = 0;
    h[63] = txns[t].write;
    h[61:56] = 6'(txns[t].id);
    h[55:48] = txns[t].write ? 8'd0 : 8'(txns[t].len);
    h[30:28] = OwnEpoch;
    h[27:22] = txns[t].tag;
    h[21:14] = txns[t].write ? 8'd0 : 8'(offset);
    h[2:0] = low;
    return h;
  endfunction

  // one step of the far side: a write response, or one read beat of one of the heads of up to
  // interleave IDs. The last beat written is held until the next pick, since that pick
  // decides whether it ends its packet.
  longint unsigned held[$];
  int held_end;

  task automatic release_held(bit ends);
    if (held.size() == 0) return;
    if (ends) begin
      held[held_end][2] = 1;
      open_pkt = -1;
    end
    while (held.size() > 0) words.push_back(held.pop_front());
  endtask

  task automatic far_step();
    int cand[  $];
    bit seen[Ids];
    int k;
    int t;
    int b;
    for (int i = 0; i < far_queue.size() && cand.size() < interleave; i++)
      if (!seen[txns[far_queue[i]].id]) begin
        seen[txns[far_queue[i]].id] = 1;
        cand.push_back(i);
      end
    if (cand.size() == 0) return;
    k = cand[$urandom_range(cand.size()-1)];
    foreach (cand[j])
      if (txns[far_queue[cand[j]]].id == last_id && $urandom_range(99) < 50) k = cand[j];
    t = far_queue[k];
    release_held(open_pkt != t);
    if (txns[t].write) begin
      words.push_back(header(t, 0, {1'b0, 2'(t % 3)}));
      far_queue.delete(k);
      return;
    end
    b = txns[t].sent;
    txns[t].sent++;
    last_id = txns[t].id;
    if (open_pkt != t) begin
      if (b == 0) held.push_back(header(t, 0, 3'd0));
      else begin
        held_end = held.size();
        held.push_back(header(t, b, {1'b0, beat_resp(t, b)}));
      end
    end
    for (int j = 0; j < 8; j++) held.push_back(beat_data(t, b) [64*j+:64]);
    if (open_pkt == t || b == 0) begin
      held_end = held.size();
      held.push_back({62'd0, beat_resp(t, b)});
    end
    open_pkt = t;
    if (b == txns[t].len) begin
      release_held(1);
      far_queue.delete(k);
    end
  endtask

  // response buffer: filled at random up to 16 words a cycle, head of 16 words; stepped at the
  // start of the block below, so that a failure in the same cycle flushes after the step
  longint unsigned buffer[$];
  task automatic buffer_step();
    if (rst_n) begin
      if (pb_rd_pop > pb_rd_avail) fail("pop beyond the words at the head");
      for (int i = 0; i < pb_rd_pop; i++) void'(buffer.pop_front());
      released += rs_release;
      if ($urandom_range(999) < feed_permille)
        for (int i = 0; i < 16 && words.size() > 0; i++) buffer.push_back(words.pop_front());
      pb_rd_avail <= 5'(buffer.size() > 16 ? 16 : buffer.size());
      for (int i = 0; i < 16; i++) pb_rd_data[64*i+:64] <= i < buffer.size() ? buffer[i] : 64'h0;
    end else begin
      pb_rd_avail <= 0;
      pb_rd_data  <= '0;
    end
  endtask

  // once the failure is seen, the beat then on s_axi is the last one that may be live for the
  // transactions it failed, because RVALID cannot be taken back
  int fail_boundary = -1;
  bit live_left = 0;

  // s_axi: every beat answers the oldest open read of its ID
  always @(posedge clk) begin
    bit allowed;
    rready <= $urandom_range(999) < ready_permille;
    bready <= $urandom_range(999) < ready_permille;
    allowed = live_left;
    if (rst_n && rvalid && rready && fail_boundary >= 0) live_left = 0;
    if (rst_n && rvalid && rready) begin
      if (open_r[rid].size() == 0) fail($sformatf("R of ID %0d with no open read", rid));
      else begin
        int t;
        int b;
        t = open_r[rid][0];
        b = txns[t].got;
        if (rlast != (b == txns[t].len))
          fail($sformatf(
               "RLAST %0d on beat %0d of read %0d with ARLEN %0d", rlast, b, t, txns[t].len));
        if (rresp == 2'b10 && rdata == 0 && txns[t].failed) begin
          if (!txns[t].slverr_seen && b > 0) txns[t].cut = 1;
          txns[t].slverr_seen = 1;
        end else if (txns[t].slverr_seen)
          fail($sformatf("beat %0d of read %0d live after its SLVERR beats", b, t));
        else if (txns[t].failed && t < fail_boundary && !allowed)
          fail($sformatf("beat %0d of read %0d live, presented after the failure was seen", b, t));
        else if (rdata != beat_data(t, b) || rresp != beat_resp(t, b))
          fail($sformatf(
               "beat %0d of read %0d of ID %0d: data %h resp %0d", b, t, rid, rdata[31:0], rresp));
        txns[t].got++;
        if (rlast) begin
          txns[t].done = 1;
          void'(open_r[rid].pop_front());
          open_count--;
        end
      end
    end
    if (rst_n && ev_fail && fail_boundary < 0) begin
      fail_boundary = txns.size();
      live_left = rvalid && !rready;
    end
    if (rst_n && bvalid && bready) begin
      if (open_w[bid].size() == 0) fail($sformatf("B of ID %0d with no open write", bid));
      else begin
        int t;
        t = open_w[bid].pop_front();
        if (txns[t].failed ? bresp != 2'b10 && bresp != 2'(t % 3) : bresp != 2'(t % 3))
          fail($sformatf("BRESP %0d for write %0d", bresp, t));
        txns[t].done = 1;
        open_count--;
      end
    end
  end

  int writes_taken;
  int gen;

  // requests and failures are driven from one clocked block, one request per cycle
  txn_t pending[$];
  bit fail_request;
  bit fail_peer;
  bit link_clear;

  task automatic accept(bit local_only);
    txn_t t;
    t = '{
        write: $urandom_range(1),
        id: $urandom_range(Ids - 1),
        len: $urandom_range(15),
        tag: {OwnEpoch, 3'(gen)},
        failed: local_only,
        sent: 0,
        got: 0,
        slverr_seen: 0,
        cut: 0,
        done: 0
    };
    pending.push_back(t);
    open_count++;
  endtask

  always @(posedge clk) begin
    buffer_step();
    acc_aw  <= 0;
    acc_ar  <= 0;
    ev_fail <= 0;
    ev_peer <= 0;
    if (link_clear) begin
      link_fail <= 0;
      link_clear = 0;
    end
    if (rst_n && fail_request) begin
      // a failure: the generation advances, and every open transaction is answered with SLVERR
      fail_request = 0;
      foreach (txns[i]) if (!txns[i].done) txns[i].failed = 1;
      ev_fail   <= 1;
      ev_peer   <= fail_peer;
      link_fail <= !fail_peer;
      gen = gen == 7 ? 1 : gen + 1;
      rs_tag <= {OwnEpoch, 3'(gen)};
      if (fail_peer) begin
        // a new far epoch: the buffer is flushed and nothing of the old epoch arrives
        far_queue.delete();
        words.delete();
        buffer.delete();
        held.delete();
        open_pkt = -1;
        reserved = 0;
        released = 0;
      end
    end else if (rst_n && pending.size() > 0) begin
      txn_t t;
      int   n;
      t = pending.pop_front();
      t.tag = {OwnEpoch, 3'(gen)};
      n = txns.size();
      txns.push_back(t);
      if (t.write) begin
        open_w[t.id].push_back(n);
        acc_aw <= 1;
        acc_aw_id <= 6'(t.id);
        acc_aw_ws <= 7'(writes_taken);
        writes_taken++;
        if (!t.failed) reserved += 1;
      end else begin
        open_r[t.id].push_back(n);
        acc_ar <= 1;
        acc_ar_id <= 6'(t.id);
        acc_ar_len <= 8'(t.len);
        if (!t.failed) reserved += 1 + 9 * (t.len + 1);
      end
      if (!t.failed) far_queue.push_back(n);
    end
    pk_wr_done <= 7'(writes_taken);
  end

  task automatic failure(bit peer);
    while (pending.size() > 0) @(posedge clk);
    fail_peer = peer;
    fail_request = 1;
    while (fail_request) @(posedge clk);
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle == 100000) begin
      fail($sformatf("time-out with %0d transactions open", open_count));
      $finish;
    end
  end

  initial begin
    int seed;
    int fail_at;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("interleave=%d", interleave)) interleave = 4;
    if (!$value$plusargs("ready_permille=%d", ready_permille)) ready_permille = 800;
    if (!$value$plusargs("feed_permille=%d", feed_permille)) feed_permille = 700;
    errors = 0;
    cycle = 0;
    gen = 1;
    count = 400;
    open_count = 0;
    open_pkt = -1;
    last_id = -1;
    reserved = 0;
    released = 0;
    writes_taken = 0;
    fail_request = 0;
    link_clear = 0;
    rs_tag = {OwnEpoch, 3'(gen)};
    fail_at = (mode == 0) ? -1 : 150 + $urandom_range(100);
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);
    for (int i = 0; i < count; i++) begin
      while (open_count >= MaxOpen) begin
        far_step();
        @(posedge clk);
      end
      if (i == fail_at) begin
        // the failure lands with reads cut mid-way on several IDs
        failure(mode == 1);
        if (mode == 2) begin
          // requests taken while the link has failed are answered here, never sent
          repeat (5) accept(1);
          repeat (50 + $urandom_range(
              200
          )) begin
            far_step();
            @(posedge clk);
          end
          link_clear = 1;
          while (link_clear) @(posedge clk);
        end
      end
      accept(0);
      repeat ($urandom_range(
          2
      )) begin
        far_step();
        @(posedge clk);
      end
      far_step();
    end
    repeat (20000) begin
      if (far_queue.size() > 0) far_step();
      else release_held(1);
      @(posedge clk);
      if (open_count == 0 && words.size() == 0 && buffer.size() == 0) break;
    end
    repeat (20) @(posedge clk);
    foreach (txns[i]) begin
      if (!txns[i].done) fail($sformatf("transaction %0d of ID %0d never answered", i, txns[i].id));
      if (!txns[i].write && txns[i].got != txns[i].len + 1)
        fail($sformatf("read %0d returned %0d beats", i, txns[i].got));
    end
    if (buffer.size() != 0 || words.size() != 0)
      fail($sformatf("%0d response words left unread", buffer.size() + words.size()));
    if (released != reserved)
      fail($sformatf("%0d words released, %0d reserved", released, reserved));
    begin
      int cut;
      cut = 0;
      foreach (txns[i]) cut += txns[i].cut;
      $display("%0d transactions, %0d reads cut mid-way by the failure, %0d cycles", txns.size(),
               cut, cycle);
      if (mode != 0 && cut == 0) fail("no read was cut mid-way");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
