// requester unit bench: a behavioural scheduler drains the request queue into a far
// completer model, whose responses come back through a model of the response buffer
module tb;

  bit clk = 0;
  always #1 clk = ~clk;
  logic rst_n = 0;

  localparam int RspWords = 3072;
  localparam int ReadBurst = 16;

  // test selection
  string test_name;
  int seed;
  int n_txn;
  bit rate_test;
  int fail_mode;  // 0 none, 1 peer reset, 2 link failure, 3 own reset, 4 far side in FAIL

  // ports
  logic awvalid = 0, awready;
  logic [5:0] awid = 0;
  logic [47:0] awaddr = 0;
  logic [7:0] awlen = 0;
  logic [2:0] awsize = 0;
  logic [1:0] awburst = 0;
  logic awlock = 0;
  logic [3:0] awcache = 0;
  logic [2:0] awprot = 0;
  logic [3:0] awqos = 0;
  logic wvalid = 0, wready;
  logic [511:0] wdata = 0;
  logic [63:0] wstrb = 0;
  logic wlast = 0;
  logic bvalid, bready = 0;
  logic [5:0] bid;
  logic [1:0] bresp;
  logic arvalid = 0, arready;
  logic [5:0] arid = 0;
  logic [47:0] araddr = 0;
  logic [7:0] arlen = 0;
  logic [2:0] arsize = 0;
  logic [1:0] arburst = 0;
  logic arlock = 0;
  logic [3:0] arcache = 0;
  logic [2:0] arprot = 0;
  logic [3:0] arqos = 0;
  logic rvalid, rready = 0;
  logic [5:0] rid;
  logic [511:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic link_up = 0, link_fail = 0, peer_reset = 0;
  logic [2:0] own_epoch = 1, far_epoch = 1;
  // the own epoch as the far side last saw it, which its completer requires in the tag
  logic [2:0] far_seen_own = 1;
  logic [11:0] rec_bytes;
  logic rec_end, rec_sop;
  logic take_valid = 0;
  logic [11:0] take_bytes = 0;
  logic take_last = 0;
  logic rd_valid = 0;
  logic [4:0] rd_words = 0;
  logic [1023:0] rd_data;
  logic [4:0] pb_avail = 0;
  logic [1023:0] pb_data = 0;
  logic [4:0] pb_pop;
  logic pb_flush;
  logic [5:0] pb_tag;
  logic [2:0] rq_gen;
  // far link state as reported in its diagnostic words: UP, or DOWN while it is in FAIL, which the
  // link manager reports as LINK_FAIL
  logic [1:0] peer_state = 2'd2;
  wire far_down = peer_state == 2'd0;

  azd_axi_req dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awid(awid),
      .s_axi_awaddr(awaddr),
      .s_axi_awlen(awlen),
      .s_axi_awsize(awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock(awlock),
      .s_axi_awcache(awcache),
      .s_axi_awprot(awprot),
      .s_axi_awqos(awqos),
      .s_axi_wvalid(wvalid),
      .s_axi_wready(wready),
      .s_axi_wdata(wdata),
      .s_axi_wstrb(wstrb),
      .s_axi_wlast(wlast),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock(arlock),
      .s_axi_arcache(arcache),
      .s_axi_arprot(arprot),
      .s_axi_arqos(arqos),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast),
      .lm_link_up(link_up),
      .lm_link_fail(link_fail || far_down),
      .lm_peer_reset(peer_reset),
      .lm_epoch(own_epoch),
      .lm_peer_epoch(far_epoch),
      .axq_rec_bytes(rec_bytes),
      .axq_rec_end(rec_end),
      .axq_rec_sop(rec_sop),
      .sch_axq_take_valid(take_valid),
      .sch_axq_take_bytes(take_bytes),
      .sch_axq_take_last(take_last),
      .sch_axq_rd_valid(rd_valid),
      .sch_axq_rd_words(rd_words),
      .axq_rd_data(rd_data),
      .pb_rd_avail(pb_avail),
      .pb_rd_data(pb_data),
      .pb_rd_pop(pb_pop),
      .pb_flush(pb_flush),
      .pb_tag(pb_tag),
      .rq_gen(rq_gen)
  );

  task automatic fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "TEST FAILED");
  endtask

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // transactions, numbered in address bits 47:32 so the far side can name them
  typedef struct {
    bit write;
    bit [5:0] id;
    bit [47:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit lock;
    bit [3:0] cache;
    bit [2:0] prot;
    bit [3:0] qos;
    bit [511:0] data[$];
    bit [63:0] strb[$];
    bit failed;  // open at a failure, or taken while the link had failed
    bit local_only;  // taken while the link had failed, must never be sent
    bit answered;  // its response has been seen on s_axi
    bit executed;  // the far side has executed it
    bit far_done;  // the far side has produced its response
    bit [1:0] far_resp[$];
    bit [511:0] far_data[$];
    int beats_seen;
    bit saw_error;
  } txn_t;

  txn_t txns[int];
  int next_txn = 1;
  int open_w[64][$];
  int open_r[64][$];
  int plan_w[$];
  int plan_r[$];
  int w_order[$];
  int done_count = 0;
  int slverr_count = 0;
  int executed_after_slverr = 0;

  function automatic bit [47:0] make_addr(int n, bit [2:0] size, bit [1:0] burst);
    bit [47:0] a;
    a = {16'(n), 32'($urandom)};
    if (burst == 2'b10) a = a & ~((48'd1 << size) - 1);
    return a;
  endfunction

  function automatic int new_txn(bit write);
    txn_t t;
    int   n;
    n = next_txn++;
    t.write = write;
    t.id = rate_test ? 6'($urandom_range(15)) : 6'($urandom_range(7));
    t.burst = rate_test ? 2'b01 : 2'($urandom_range(2));
    t.size = rate_test ? 3'd6 : 3'($urandom_range(6));
    case ($urandom_range(
        9
    ))
      0: t.len = 8'($urandom_range(255));
      1, 2: t.len = 8'd15;
      default: t.len = 8'($urandom_range(7));
    endcase
    if (rate_test) t.len = 8'(ReadBurst - 1);
    if (t.burst == 2'b10) begin
      int wl[4] = '{1, 3, 7, 15};
      t.len = 8'(wl[$urandom_range(3)]);
    end
    t.addr  = make_addr(n, t.size, t.burst);
    t.lock  = !rate_test && ($urandom_range(9) == 0);
    t.cache = 4'($urandom);
    t.prot  = 3'($urandom);
    t.qos   = 4'($urandom);
    if (write)
      for (int b = 0; b <= t.len; b++) begin
        t.data.push_back({16{$urandom}});
        t.strb.push_back(rate_test ? '1 : {$urandom, $urandom});
      end
    txns[n] = t;
    return n;
  endfunction

  // --- local master ---------------------------------------------------------------------
  int aw_cur = 0, ar_cur = 0;
  int w_cur = 0, w_beat = 0;
  int ready_pct = 100;
  int issue_writes = 0, issue_reads = 0;
  int w_beats_seen = 0, r_beats_seen = 0;
  bit master_on = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 0;
      arvalid <= 0;
      wvalid  <= 0;
      bready  <= 0;
      rready  <= 0;
      aw_cur = 0;
      ar_cur = 0;
      w_cur  = 0;
      w_beat = 0;
      for (int i = 0; i < 64; i++) begin
        open_w[i].delete();
        open_r[i].delete();
      end
      w_order.delete();
    end else begin
      // address write
      if (awvalid && awready) begin
        txn_t t;
        t = txns[aw_cur];
        if (link_fail || far_down) begin
          txns[aw_cur].failed = 1;
          txns[aw_cur].local_only = 1;
        end
        open_w[t.id].push_back(aw_cur);
        aw_cur = 0;
      end
      if (!awvalid || awready) begin
        if (master_on && issue_writes > 0 && $urandom_range(99) < (rate_test ? 100 : 70)) begin
          aw_cur = new_txn(1);
          issue_writes--;
          w_order.push_back(aw_cur);
          awvalid <= 1;
          awid <= txns[aw_cur].id;
          awaddr <= txns[aw_cur].addr;
          awlen <= txns[aw_cur].len;
          awsize <= txns[aw_cur].size;
          awburst <= txns[aw_cur].burst;
          awlock <= txns[aw_cur].lock;
          awcache <= txns[aw_cur].cache;
          awprot <= txns[aw_cur].prot;
          awqos <= txns[aw_cur].qos;
        end else awvalid <= 0;
      end

      // write data in address order
      if (wvalid && wready) begin
        w_beats_seen++;
        w_beat++;
        if (w_beat > txns[w_cur].len) begin
          w_cur  = 0;
          w_beat = 0;
        end
      end
      if (!wvalid || wready) begin
        if (w_cur == 0 && w_order.size() != 0) w_cur = w_order.pop_front();
        if (w_cur != 0 && $urandom_range(99) < (rate_test ? 100 : 80)) begin
          wvalid <= 1;
          wdata  <= txns[w_cur].data[w_beat];
          wstrb  <= txns[w_cur].strb[w_beat];
          wlast  <= w_beat == txns[w_cur].len;
        end else wvalid <= 0;
      end

      // address read
      if (arvalid && arready) begin
        if (link_fail || far_down) begin
          txns[ar_cur].failed = 1;
          txns[ar_cur].local_only = 1;
        end
        open_r[txns[ar_cur].id].push_back(ar_cur);
        ar_cur = 0;
      end
      if (!arvalid || arready) begin
        if (master_on && issue_reads > 0 && $urandom_range(99) < (rate_test ? 100 : 70)) begin
          ar_cur = new_txn(0);
          issue_reads--;
          arvalid <= 1;
          arid <= txns[ar_cur].id;
          araddr <= txns[ar_cur].addr;
          arlen <= txns[ar_cur].len;
          arsize <= txns[ar_cur].size;
          arburst <= txns[ar_cur].burst;
          arlock <= txns[ar_cur].lock;
          arcache <= txns[ar_cur].cache;
          arprot <= txns[ar_cur].prot;
          arqos <= txns[ar_cur].qos;
        end else arvalid <= 0;
      end

      // write responses: real far response, or SLVERR for a failed write
      if (bvalid && bready) begin
        int n;
        if (open_w[bid].size() == 0) fail($sformatf("B for ID %0d with no open write", bid));
        n = open_w[bid].pop_front();
        if (txns[n].far_done && !txns[n].local_only && bresp == txns[n].far_resp[0]) begin
        end else if (txns[n].failed && bresp == 2'b10) slverr_count++;
        else
          fail($sformatf(
               "txn %0d write ID %0d BRESP %0d, far %0d done %0d failed %0d",
               n,
               bid,
               bresp,
               txns[n].far_done ? txns[n].far_resp[0] : 2'd3,
               txns[n].far_done,
               txns[n].failed
               ));
        txns[n].answered = 1;
        done_count++;
      end
      bready <= $urandom_range(99) < ready_pct;

      // read beats: real beats, then SLVERR with zero data once a failure cut in
      if (rvalid && rready) begin
        int n;
        int b;
        r_beats_seen++;
        if (open_r[rid].size() == 0) fail($sformatf("R for ID %0d with no open read", rid));
        n = open_r[rid][0];
        b = txns[n].beats_seen;
        if (!txns[n].saw_error && txns[n].far_done && !txns[n].local_only &&
            rresp == txns[n].far_resp[b] && rdata == txns[n].far_data[b]) begin
        end else if (txns[n].failed && rresp == 2'b10 && rdata == '0) begin
          txns[n].saw_error = 1;
        end else
          fail($sformatf(
               "txn %0d read ID %0d beat %0d RRESP %0d data mismatch, failed %0d",
               n,
               rid,
               b,
               rresp,
               txns[n].failed
               ));
        if (rlast != (b == txns[n].len)) fail($sformatf("RLAST on beat %0d of txn %0d", b, n));
        txns[n].beats_seen++;
        if (rlast) begin
          void'(open_r[rid].pop_front());
          if (txns[n].saw_error) slverr_count++;
          txns[n].answered = 1;
          done_count++;
        end
      end
      rready <= $urandom_range(99) < ready_pct;
    end
  end

  // --- scheduler model ------------------------------------------------------------------
  // it sizes from the records of the previous cycle and holds the queue out for one cycle
  // after each take, as the scheduler does; reads follow the takes, up to 16 words a cycle
  int take_hold = 0;
  int rd_pend[$];
  bit rd_v_d = 0;
  int rd_n_d = 0;
  bit [63:0] link_words[$];
  int pkt_len[$];
  int cur_pkt = 0;
  int sched_pct = 100;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_valid <= 0;
      rd_valid   <= 0;
      rd_v_d = 0;
      rd_pend.delete();
      cur_pkt = 0;
      // a partly sent packet of the reset side is dropped whole by the far commit stage
      link_words.delete();
      pkt_len.delete();
    end else begin
      if (rd_v_d) for (int i = 0; i < rd_n_d; i++) link_words.push_back(rd_data[64*i+:64]);
      rd_v_d = rd_valid;
      rd_n_d = rd_words;

      if (take_valid) begin
        rd_pend.push_back(take_bytes / 8);
        cur_pkt += take_bytes / 8;
        if (take_last) begin
          pkt_len.push_back(cur_pkt);
          cur_pkt = 0;
        end
      end

      take_valid <= 0;
      if (take_valid) take_hold = 1;
      else if (take_hold > 0) take_hold--;
      else if (link_up && rec_bytes != 0 && $urandom_range(99) < sched_pct) begin
        if (rec_end && rec_bytes <= 256) begin
          take_valid <= 1;
          take_bytes <= rec_bytes;
          take_last  <= 1;
        end else if (rec_bytes >= 256) begin
          take_valid <= 1;
          take_bytes <= 256;
          take_last  <= rec_end && rec_bytes == 256;
        end
      end

      rd_valid <= 0;
      if (rd_pend.size() != 0 && link_up) begin
        int n;
        n = rd_pend[0] > 16 ? 16 : rd_pend[0];
        rd_valid <= 1;
        rd_words <= 5'(n);
        rd_pend[0] -= n;
        if (rd_pend[0] == 0) void'(rd_pend.pop_front());
      end
    end
  end

  // --- far completer model ----------------------------------------------------------------
  typedef struct {
    int n;
    bit write;
    longint due;
    bit [63:0] tag;
  } pend_t;
  pend_t far_pend[$];
  bit [63:0] rsp_words[$];
  bit rsp_first[$];
  int far_latency = 30;
  int far_exec = 0;
  int far_refused = 0;
  // requester generation as the far completer learns it in the exchange at each link-up
  logic [2:0] far_gen = 0;
  logic link_up_q = 0;

  function automatic void far_respond(int n, bit [63:0] hdr);
    pend_t p;
    p.n = n;
    p.write = txns[n].write;
    p.due = cycle + far_latency + (rate_test ? 0 : $urandom_range(60));
    p.tag = hdr & (64'h3f << 22);
    far_pend.push_back(p);
  endfunction

  task automatic far_packet(int words);
    bit [63:0] hdr;
    bit [63:0] addr;
    int n;
    bit write;
    hdr = link_words.pop_front();
    addr = link_words.pop_front();
    write = hdr[63];
    n = int'(addr[47:32]);
    if (!txns.exists(n)) fail($sformatf("request for unknown txn %0d", n));
    if (hdr[30:28] != far_epoch || hdr[27:25] != far_seen_own || hdr[24:22] != far_gen) begin
      far_refused++;
      for (int i = 2; i < words; i++) void'(link_words.pop_front());
      return;
    end
    if (txns[n].local_only) fail($sformatf("txn %0d taken while failed was sent", n));
    if (txns[n].answered && txns[n].failed) executed_after_slverr++;
    if (write != txns[n].write || hdr[61:56] != txns[n].id || hdr[55:48] != txns[n].len ||
        hdr[47:45] != txns[n].size || hdr[44:43] != txns[n].burst || hdr[42] != txns[n].lock ||
        hdr[41:38] != txns[n].cache || hdr[37:35] != txns[n].prot || hdr[34:31] != txns[n].qos ||
        addr[47:0] != txns[n].addr)
      fail($sformatf("txn %0d fields differ at the far side: %h %h", n, hdr, addr));
    if (write) begin
      if (words != 2 + 9 * (txns[n].len + 1))
        fail($sformatf("txn %0d write packet of %0d words", n, words));
      for (int b = 0; b <= txns[n].len; b++) begin
        bit [511:0] d;
        bit [ 63:0] s;
        for (int i = 0; i < 8; i++) d[64*i+:64] = link_words.pop_front();
        s = link_words.pop_front();
        if (s != 0 || !txns[n].failed)
          if (d != txns[n].data[b] || s != txns[n].strb[b])
            fail($sformatf("txn %0d beat %0d data differs at the far side", n, b));
      end
    end else if (words != 2) fail($sformatf("txn %0d read packet of %0d words", n, words));
    txns[n].executed = 1;
    far_exec++;
    far_respond(n, hdr);
  endtask

  always @(posedge clk) begin
    link_up_q <= link_up;
    if (link_up && !link_up_q) far_gen = rq_gen;

    // requests arrive while the link is up
    while (link_up && pkt_len.size() != 0 && link_words.size() >= pkt_len[0]) begin
      far_packet(pkt_len.pop_front());
    end

    // responses in any order across IDs, in order within an ID and type
    if (far_pend.size() != 0 && link_up && rsp_words.size() < 64) begin
      int k;
      k = rate_test ? 0 : $urandom_range(far_pend.size() - 1);
      for (int j = 0; j < k; j++)
      if (far_pend[j].write == far_pend[k].write && txns[far_pend[j].n].id == txns[far_pend[k].n].id) begin
        k = j;
        break;
      end
      if (far_pend[k].due <= cycle) begin
        pend_t p;
        int n;
        bit [1:0] resp;
        p = far_pend[k];
        far_pend.delete(k);
        n = p.n;
        resp = txns[n].lock ? 2'b01 : ($urandom_range(19) == 0 ? 2'b10 : 2'b00);
        if (rate_test) resp = 2'b00;
        if (p.write) begin
          rsp_words.push_back(64'(1) << 63 | 64'(txns[n].id) << 56 | p.tag | 64'(resp));
          rsp_first.push_back(1);
          txns[n].far_resp.push_back(resp);
        end else begin
          rsp_words.push_back(64'(txns[n].id) << 56 | 64'(txns[n].len) << 48 | p.tag);
          rsp_first.push_back(1);
          for (int b = 0; b <= txns[n].len; b++) begin
            bit [511:0] d;
            bit [  1:0] r;
            d = {16{$urandom}};
            r = (resp == 2'b00 && $urandom_range(29) == 0) ? 2'b10 : resp;
            for (int i = 0; i < 8; i++) begin
              rsp_words.push_back(d[64*i+:64]);
              rsp_first.push_back(0);
            end
            rsp_words.push_back(64'(r));
            rsp_first.push_back(0);
            txns[n].far_data.push_back(d);
            txns[n].far_resp.push_back(r);
          end
        end
        txns[n].far_done = 1;
      end
    end
  end

  // --- response buffer model --------------------------------------------------------------
  // a packet whose header tag is not 0 and is not the requester's present tag is dropped at entry
  bit [63:0] buf_words[$];
  int buf_max = 0;
  int entry_stale = 0;
  bit entry_drop = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      // the rest of a packet partly taken before the reset has no SOP and is not kept
      buf_words.delete();
      pb_avail <= 0;
      while (rsp_words.size() != 0 && !rsp_first[0]) begin
        void'(rsp_words.pop_front());
        void'(rsp_first.pop_front());
      end
    end else begin
      for (int i = 0; i < pb_pop; i++) void'(buf_words.pop_front());
      if (pb_flush) buf_words.delete();
      for (int i = 0; i < 16 && rsp_words.size() != 0 && link_up; i++) begin
        if (rsp_first[0]) begin
          entry_drop = rsp_words[0][27:22] != 0 && rsp_words[0][27:22] != pb_tag;
          if (entry_drop) entry_stale++;
        end
        if (!entry_drop) buf_words.push_back(rsp_words[0]);
        void'(rsp_words.pop_front());
        void'(rsp_first.pop_front());
      end
      if (buf_words.size() > buf_max) buf_max = buf_words.size();
      if (buf_words.size() > RspWords) fail("response buffer overflow");
      pb_avail <= 5'(buf_words.size() > 16 ? 16 : buf_words.size());
      for (int i = 0; i < 16; i++) pb_data[64*i+:64] <= i < buf_words.size() ? buf_words[i] : 64'h0;
    end
  end

  // responses dropped by the requester as stale
  int stale_seen = 0;
  always @(posedge clk)
    if (rst_n && (dut.u_rsp.p_b_take || dut.u_rsp.p_r_take) && !dut.u_rsp.p_hdr_live)
      stale_seen++;

  // failure paths reached
  int pad_writes = 0;
  int walk_b = 0;
  int walk_r = 0;
  always @(posedge clk)
    if (rst_n) begin
      pad_writes += int'(dut.u_pack.pk_pad);
      walk_b += int'(dut.u_rsp.wk_push_b);
      walk_r += int'(dut.u_rsp.wk_push_r);
    end

  // --- failures -----------------------------------------------------------------------------
  function automatic void mark_open_failed();
    for (int i = 0; i < 64; i++) begin
      foreach (open_w[i][j]) txns[open_w[i][j]].failed = 1;
      foreach (open_r[i][j]) txns[open_r[i][j]].failed = 1;
    end
    if (awvalid) txns[aw_cur].failed = 1;
    if (arvalid) txns[ar_cur].failed = 1;
  endfunction

  task automatic peer_reset_event();
    @(posedge clk);
    link_up <= 0;
    repeat (200) @(posedge clk);
    // the far side loses its state and takes a new epoch
    far_pend.delete();
    rsp_words.delete();
    rsp_first.delete();
    far_epoch <= far_epoch + 1;
    @(posedge clk);
    peer_reset <= 1;
    mark_open_failed();
    @(posedge clk);
    peer_reset <= 0;
    repeat (50) @(posedge clk);
    link_up <= 1;
  endtask

  task automatic link_fail_event();
    // far responses still pending return with the old generation after the link does
    do @(posedge clk); while (far_pend.size() < 3);
    link_up   <= 0;
    link_fail <= 1;
    mark_open_failed();
    repeat (1500) @(posedge clk);
    link_fail <= 0;
    repeat (100) @(posedge clk);
    link_up <= 1;
  endtask

  task automatic far_fail_event();
    do @(posedge clk); while (far_pend.size() < 3);
    link_up <= 0;
    repeat (300) @(posedge clk);
    peer_state <= 2'd0;
    mark_open_failed();
    repeat (1500) @(posedge clk);
    peer_state <= 2'd3;
    repeat (200) @(posedge clk);
    peer_state <= 2'd2;
    link_up <= 1;
  endtask

  task automatic own_reset_event();
    // the far side keeps its pending responses, which arrive after the reset with the old tag
    do @(posedge clk); while (far_pend.size() < 3);
    $display("own reset at cycle %0d, %0d far responses pending", cycle, far_pend.size());
    master_on <= 0;
    link_up   <= 0;
    rst_n     <= 0;
    repeat (20) @(posedge clk);
    own_epoch <= own_epoch + 1;
    rst_n <= 1;
    repeat (100) @(posedge clk);
    far_seen_own <= own_epoch;
    link_up   <= 1;
    master_on <= 1;
  endtask

  // --- run ----------------------------------------------------------------------------------
  task automatic wait_idle(int limit);
    int open;
    for (int c = 0; c < limit; c++) begin
      @(posedge clk);
      open = 0;
      for (int i = 0; i < 64; i++) open += open_w[i].size() + open_r[i].size();
      if (issue_writes == 0 && issue_reads == 0 && open == 0 && !awvalid && !arvalid && w_cur == 0 &&
          w_order.size() == 0)
        return;
    end
    fail("transactions still open at the time limit");
  endtask

  task automatic measure_rate();
    longint c0;
    int w0, r0;
    real w_rate, r_rate;
    // writes alone, then reads alone, 16-beat full-width INCR
    issue_writes = 400;
    repeat (300) @(posedge clk);
    c0 = cycle;
    w0 = w_beats_seen;
    repeat (4000) @(posedge clk);
    w_rate = real'(w_beats_seen - w0) / real'(cycle - c0);
    wait_idle(40000);
    issue_reads = 400;
    repeat (600) @(posedge clk);
    c0 = cycle;
    r0 = r_beats_seen;
    repeat (4000) @(posedge clk);
    r_rate = real'(r_beats_seen - r0) / real'(cycle - c0);
    wait_idle(40000);
    $display("rate: W beats per cycle %0.3f, R beats per cycle %0.3f", w_rate, r_rate);
    if (w_rate < 0.9) fail($sformatf("write rate %0.3f below 0.9", w_rate));
    if (r_rate < 0.9) fail($sformatf("read rate %0.3f below 0.9", r_rate));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("txns=%d", n_txn)) n_txn = 600;
    rate_test = $test$plusargs("rate");
    if (!$value$plusargs("fail=%d", fail_mode)) fail_mode = 0;
    if ($test$plusargs("slow")) ready_pct = 60;
    if ($test$plusargs("slowsched")) sched_pct = 40;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (5) @(posedge clk);
    master_on <= 1;
    // requests taken before the first link-up wait
    issue_writes = 4;
    issue_reads  = 4;
    repeat (200) @(posedge clk);
    link_up <= 1;
    wait_idle(200000);
    if (rate_test) measure_rate();
    else begin
      issue_writes = n_txn / 2;
      issue_reads  = n_txn / 2;
      if (fail_mode != 0) begin
        repeat (1500 + $urandom_range(1000)) @(posedge clk);
        case (fail_mode)
          1: peer_reset_event();
          2: link_fail_event();
          4: far_fail_event();
          default: own_reset_event();
        endcase
        issue_writes += 60;
        issue_reads += 60;
      end
      wait_idle(400000);
    end
    repeat (300) @(posedge clk);
    if (fail_mode != 3 && executed_after_slverr != 0)
      fail($sformatf("%0d requests executed after their SLVERR", executed_after_slverr));
    if (dut.rq_resv_q != 0) fail($sformatf("reservation %0d left at the end", dut.rq_resv_q));
    if (dut.rq_out_q != 0)
      fail($sformatf("%0d transactions counted open at the end", dut.rq_out_q));
    $display(
        "txns %0d done %0d slverr %0d far executed %0d refused %0d late after slverr %0d stale %0d buffer max %0d",
        next_txn - 1, done_count, slverr_count, far_exec, far_refused, executed_after_slverr,
        stale_seen, buf_max);
    $display("failure paths: pad writes %0d, walk B %0d, walk R beats %0d", pad_writes, walk_b, walk_r);
    $display("responses dropped at entry %0d", entry_stale);
    if (fail_mode >= 2 && stale_seen + entry_stale == 0) fail("no stale response reached the requester");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #4000000;
    fail("watchdog");
  end

endmodule
