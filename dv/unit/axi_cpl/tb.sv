`timescale 1ns / 1ps

module tb;

  localparam int Words = 16;
  localparam longint unsigned StaleBase = 64'h30_0000;
  localparam longint unsigned OldGenBase = 64'h28_0000;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  // commit bus
  logic cw_valid;
  logic [1023:0] cw_data;
  logic [2:0] cw_seg_v, cw_seg_first, cw_seg_sop, cw_seg_last, cw_seg_eop;
  logic [20:0] cw_seg_ch;
  logic [11:0] cw_seg_lo;
  logic [14:0] cw_seg_n;
  logic cpl_room;
  logic [13:0] cpl_req_words;
  logic peer_reset;
  logic [2:0] own_epoch;
  logic [2:0] peer_epoch;
  // far requester generation, as the retry receiver passes it on, and a new generation or epoch
  // that the receiver holds back until the completer presents nothing of the old one
  logic [2:0] far_gen;
  logic fence_pend;
  logic cpl_quiet;

  // m_axi
  logic awvalid, awready, awlock, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, arlock, rvalid, rready, rlast;
  logic [5:0] awid, bid, arid, rid;
  logic [47:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, awqos, arcache, arqos;
  logic [511:0] wdata, rdata;
  logic [63:0] wstrb;

  // response queue
  logic pq_wr_valid, pq_wr_ready, pq_wr_last;
  logic [1023:0] pq_wr_data;
  logic [4:0] pq_wr_words;

  azd_axi_cpl dut (
      .clk(clk),
      .rst_n(rst_n),
      .cw_valid(cw_valid),
      .cw_data(cw_data),
      .cw_seg_v(cw_seg_v),
      .cw_seg_ch(cw_seg_ch),
      .cw_seg_lo(cw_seg_lo),
      .cw_seg_n(cw_seg_n),
      .cw_seg_first(cw_seg_first),
      .cw_seg_sop(cw_seg_sop),
      .cw_seg_last(cw_seg_last),
      .cw_seg_eop(cw_seg_eop),
      .cw_seg_err(3'b000),
      .cw_abort(1'b0),
      .cpl_room(cpl_room),
      .cpl_req_words(cpl_req_words),
      .lm_peer_reset(peer_reset),
      .lm_epoch(own_epoch),
      .lm_peer_epoch(peer_epoch),
      .rr_far_gen(far_gen),
      .rr_fence_pend(fence_pend),
      .cpl_quiet(cpl_quiet),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock(awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awqos(awqos),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock(arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arqos(arqos),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .pq_wr_valid(pq_wr_valid),
      .pq_wr_ready(pq_wr_ready),
      .pq_wr_data(pq_wr_data),
      .pq_wr_words(pq_wr_words),
      .pq_wr_last(pq_wr_last)
  );

  int errors;
  int mode;
  int ready_permille;
  int queue_permille;
  int count;
  int interleave;

  task automatic fail(string msg);
    errors++;
    if (errors < 10) $display("TEST FAILED: [%0t] %s", $time, msg);
  endtask

  // reference: far memory of 64-byte lines, expected requests and responses
  typedef struct {
    bit write;
    int id;
    int len;
    longint unsigned addr;
    int tag;
  } req_t;

  bit [511:0] memory[longint unsigned];
  bit [511:0] ref_memory[longint unsigned];
  req_t sent[$];
  req_t aw_seen[$];
  req_t aw_pres[$];
  req_t w_done[$];
  bit aw_hold;
  req_t ar_seen[$];
  longint unsigned rsp_words[$];
  bit [511:0] w_data[$];
  bit [63:0] w_strb[$];

  function automatic bit [511:0] line(longint unsigned a);
    return memory.exists(a) ? memory[a] : {8{a}};
  endfunction

  // request packets as words, one packet per burst up to 32 words
  longint unsigned stream[$];
  bit stream_sop[$];
  bit stream_eop[$];

  // tag is the requester's epoch and generation; epoch is the EPOCH field, the completer's own
  // epoch as the requester saw it
  function automatic void add_request(bit write, int id, int len, longint unsigned addr, int tag,
                                      bit track = 1, int epoch = -1);
    longint unsigned hdr;
    req_t r;
    bit [511:0] d;
    bit [63:0] s;
    int first;
    hdr = 0;
    hdr[63] = write;
    hdr[61:56] = 6'(id);
    hdr[55:48] = 8'(len);
    hdr[47:45] = 3'd6;
    hdr[44:43] = 2'b01;
    hdr[30:28] = (epoch < 0) ? own_epoch : 3'(epoch);
    hdr[27:22] = 6'(tag);
    first = stream.size();
    stream.push_back(hdr);
    stream.push_back(addr);
    if (write)
      for (int b = 0; b <= len; b++) begin
        d = {
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        };
        s = {$urandom, $urandom};
        for (int j = 0; j < 8; j++) stream.push_back(d[64*j+:64]);
        stream.push_back(s);
        w_data.push_back(d);
        w_strb.push_back(s);
        if (track) begin
          bit [511:0] old;
          old = ref_memory.exists(addr + 64 * b) ? ref_memory[addr+64*b] : line(addr + 64 * b);
          for (int i = 0; i < 64; i++) if (s[i]) old[8*i+:8] = d[8*i+:8];
          ref_memory[addr+64*b] = old;
        end
      end
    for (int i = first; i < stream.size(); i++) begin
      stream_sop.push_back(i == first);
      stream_eop.push_back(i == stream.size() - 1);
    end
    r = '{write: write, id: id, len: len, addr: addr, tag: tag};
    sent.push_back(r);
  endfunction

  // a request the completer must refuse: meant for an earlier epoch of its own side, sent in an
  // earlier epoch of the requester side, or packed before the requester's last failure; its
  // lines lie where no live request goes
  int stale_count;
  function automatic void add_stale(int kind);
    bit write;
    int gen;
    write = $urandom_range(1);
    gen = far_gen;
    if (kind == 2) begin
      do gen = 1 + $urandom_range(6); while (gen == far_gen);
      add_request(write, $urandom_range(7), $urandom_range(20),
                  StaleBase + 64'h1000 * $urandom_range(15) + 64 * $urandom_range(7),
                  {peer_epoch, 3'(gen)}, 0);
    end else if (kind == 0)
      add_request(write, $urandom_range(7), $urandom_range(20),
                  StaleBase + 64'h1000 * $urandom_range(15) + 64 * $urandom_range(7),
                  {peer_epoch, 3'(gen)}, 0, 3'(own_epoch - 3'd1 - 3'($urandom_range(6))));
    else
      add_request(write, $urandom_range(7), $urandom_range(20),
                  StaleBase + 64'h1000 * $urandom_range(15) + 64 * $urandom_range(7),
                  {3'(peer_epoch - 3'd1 - 3'($urandom_range(6))), 3'(gen)}, 0);
    void'(sent.pop_back());
    stale_count++;
  endfunction

  // a request of the old generation, issued or not when the generation changes; untracked
  function automatic void add_old(bit write, int id, int len, longint unsigned addr, int gen);
    add_request(write, id, len, addr, {peer_epoch, 3'(gen)}, 0);
    void'(sent.pop_back());
  endfunction

  // beats: a burst word opens each burst of at most 32 words and closes the one before
  int burst_left;
  bit burst_open;
  bit burst_started;
  bit burst_sop;
  task automatic next_beat();
    int seg;
    logic [2:0] v, f, sp, l, e;
    logic [  14:0] n;
    logic [  11:0] lo;
    logic [1023:0] data;
    v = 0;
    f = 0;
    sp = 0;
    l = 0;
    e = 0;
    n = 0;
    lo = 0;
    seg = 0;
    data = '0;
    if (burst_open) begin
      f[0]  = !burst_started;
      sp[0] = burst_sop && !burst_started;
    end
    for (int pos = 0; pos < Words; pos++) begin
      if (burst_open && (burst_left == 0 || stream.size() == 0)) begin
        // control word: closes the burst, and opens the next one if a slot is left
        l[seg] = 1;
        e[seg] = (burst_left == 0) ? last_eop : 0;
        v[seg] = 1;
        burst_open = 0;
        data[64*pos+:64] = 64'hc0de;
        if (stream.size() > 0 && seg < 2) begin
          seg++;
          burst_open = 1;
          burst_left = 32;
          f[seg] = 1;
          sp[seg] = stream_sop[0];
          burst_sop = stream_sop[0];
          burst_started = 0;
          lo[4*seg+:4] = 4'((pos + 1) % 16);
        end
        continue;
      end
      if (!burst_open) begin
        if (stream.size() > 0 && seg < 2) begin
          seg++;
          burst_open = 1;
          burst_left = 32;
          f[seg] = 1;
          sp[seg] = stream_sop[0];
          burst_sop = stream_sop[0];
          burst_started = 0;
          lo[4*seg+:4] = 4'((pos + 1) % 16);
        end
        data[64*pos+:64] = 64'hc0de;
        continue;
      end
      data[64*pos+:64] = stream.pop_front();
      last_eop = stream_eop.pop_front();
      void'(stream_sop.pop_front());
      n[5*seg+:5] = n[5*seg+:5] + 1;
      v[seg] = 1;
      burst_started = 1;
      burst_left--;
      if (last_eop) burst_left = 0;
    end
    cw_seg_v <= v;
    cw_seg_first <= f;
    cw_seg_sop <= sp;
    cw_seg_last <= l;
    cw_seg_eop <= e;
    cw_seg_n <= n;
    cw_seg_lo <= lo;
    cw_seg_ch <= {7'd64, 7'd64, 7'd64};
    cw_data <= data;
  endtask
  bit   last_eop;

  // memory: random ready, write responses in order, and the reads of up to interleave IDs
  // interleaved beat by beat, each ID in order
  typedef struct {
    int id;
    int beat;
    bit last;
    bit old;
  } r_beat_t;
  req_t b_queue  [$];
  req_t r_queue  [$];
  int r_beats_sent[$];
  r_beat_t r_order[$];
  r_beat_t r_driven;
  int r_last_id;
  int   w_beat;

  // mode 5: the memory stalls until the far generation changes, and no request of the old
  // generation may be presented after the change
  bit stall;
  bit stall_reset;
  int stream_words;
  bit ar_hold;
  bit gen_check;
  int old_zero_beats;
  int old_live_beats;
  function automatic bit old_gen_addr(longint unsigned a);
    return a >= OldGenBase && a < StaleBase;
  endfunction

  function automatic int pick_read();
    int cand[$];
    bit seen[64];
    if (interleave <= 1) return 0;
    for (int i = 0; i < r_queue.size() && cand.size() < interleave; i++)
      if (!seen[r_queue[i].id]) begin
        seen[r_queue[i].id] = 1;
        cand.push_back(i);
      end
    foreach (cand[k]) if (r_queue[cand[k]].id == r_last_id && $urandom_range(999) < 400) return cand[k];
    return cand[$urandom_range(cand.size() - 1)];
  endfunction
  always @(posedge clk) begin
    if (rst_n) begin
      // write data may arrive once its address is presented, before AWREADY
      if (awvalid && !aw_hold) aw_pres.push_back('{write: 1, id: awid, len: awlen, addr: awaddr, tag: 0});
      aw_hold <= awvalid && !awready;
      ar_hold <= arvalid && !arready;
      if (gen_check && awvalid && !aw_hold && old_gen_addr(awaddr))
        fail($sformatf("write of the old generation issued after the change: %h", awaddr));
      if (gen_check && arvalid && !ar_hold && old_gen_addr(araddr))
        fail($sformatf("read of the old generation issued after the change: %h", araddr));
      if (gen_check && awvalid && awready && old_gen_addr(awaddr))
        fail($sformatf("write of the old generation accepted after the change: %h", awaddr));
      if (gen_check && arvalid && arready && old_gen_addr(araddr))
        fail($sformatf("read of the old generation accepted after the change: %h", araddr));
      if (gen_check && wvalid && wready && wstrb != 0 && aw_pres.size() > 0 && old_gen_addr(aw_pres[0].addr))
        fail($sformatf("beat of an old generation write written after the change: %h", aw_pres[0].addr));
      if ((awvalid && awaddr >= StaleBase) || (arvalid && araddr >= StaleBase))
        fail($sformatf("refused request issued: AW %0d %h, AR %0d %h", awvalid, awaddr, arvalid,
                       araddr));
      if (awvalid && awready) begin
        aw_seen.push_back('{write: 1, id: awid, len: awlen, addr: awaddr, tag: 0});
        if (awsize != 3'd6 || awburst != 2'b01) fail("AW attributes not carried");
      end
      if (arvalid && arready) begin
        ar_seen.push_back('{write: 0, id: arid, len: arlen, addr: araddr, tag: 0});
        r_queue.push_back('{write: 0, id: arid, len: arlen, addr: araddr, tag: 0});
        r_beats_sent.push_back(0);
      end
      if (wvalid && wready) begin
        req_t head;
        bit [511:0] old;
        if (aw_pres.size() == 0) fail("W before AW");
        head = aw_pres[0];
        old  = line(head.addr + 64 * w_beat);
        if (old_gen_addr(head.addr))
          if (wstrb == 0) old_zero_beats++;
          else old_live_beats++;
        for (int i = 0; i < 64; i++) if (wstrb[i]) old[8*i+:8] = wdata[8*i+:8];
        memory[head.addr+64*w_beat] = old;
        if (wlast != (w_beat == head.len)) fail("WLAST misplaced");
        if (w_beat == head.len) begin
          w_done.push_back(head);
          void'(aw_pres.pop_front());
          w_beat = 0;
        end else w_beat++;
      end
      // the response waits for both the last data beat and the address handshake
      if (w_done.size() > 0 && aw_seen.size() > 0) begin
        b_queue.push_back(w_done[0]);
        void'(w_done.pop_front());
        void'(aw_seen.pop_front());
      end
      if (bvalid && bready) bvalid <= 0;
      if ((!bvalid || bready) && b_queue.size() > 0) begin
        bvalid <= 1;
        bid <= 6'(b_queue[0].id);
        bresp <= 2'(b_queue[0].id);
        void'(b_queue.pop_front());
      end
      if (rvalid && rready && !r_driven.old) r_order.push_back(r_driven);
      if (!rvalid || rready) begin
        if (r_queue.size() > 0 && $urandom_range(999) < ready_permille) begin
          int k;
          int beat;
          k = pick_read();
          beat = r_beats_sent[k];
          rvalid <= 1;
          rid <= 6'(r_queue[k].id);
          rdata <= line(r_queue[k].addr + 64 * beat);
          rresp <= 2'(beat);
          rlast <= (beat == r_queue[k].len);
          r_driven = '{
              id: r_queue[k].id,
              beat: beat,
              last: beat == r_queue[k].len,
              old: old_gen_addr(r_queue[k].addr)
          };
          r_last_id = r_queue[k].id;
          if (beat == r_queue[k].len) begin
            r_queue.delete(k);
            r_beats_sent.delete(k);
          end else r_beats_sent[k]++;
        end else rvalid <= 0;
      end
    end else begin
      bvalid <= 0;
      rvalid <= 0;
      w_beat = 0;
    end
    awready <= !stall && $urandom_range(999) < ready_permille;
    wready <= !stall && $urandom_range(999) < ready_permille;
    arready <= !stall && $urandom_range(999) < ready_permille;
    pq_wr_ready <= $urandom_range(999) < queue_permille;
  end

  // response words as written, with the packet ends; a response is counted once its last
  // packet ends, every write of a read packet carrying one beat
  longint unsigned got[$];
  bit got_eop[$];
  int packets_seen;
  bit in_packet;
  int new_seen;
  int reset_cycle;
  int pkt_left;
  bit pkt_new;
  bit pkt_old;
  int old_gen_tag = -1;
  int further_packets;
  always @(posedge clk) begin
    if (rst_n && pq_wr_valid && pq_wr_ready) begin
      for (int i = 0; i < pq_wr_words; i++) begin
        got.push_back(pq_wr_data[64*i+:64]);
        got_eop.push_back(pq_wr_last && i == pq_wr_words - 1);
      end
      if (!in_packet) begin
        if (!pq_wr_data[63] && pq_wr_data[21:14] != 0) further_packets++;
        pkt_new  = pq_wr_data[27:22] >= 6'd32;
        pkt_old  = mode == 5 && int'(pq_wr_data[24:22]) == old_gen_tag;
        pkt_left = pq_wr_data[63] ? 1 : int'(pq_wr_data[55:48]) + 1 - int'(pq_wr_data[21:14]);
        if (!pkt_new && reset_cycle != 0 && cycle > reset_cycle + 1)
          fail($sformatf("response of the old epoch started after it: %h", pq_wr_data[63:0]));
      end
      pkt_left--;
      in_packet = !pq_wr_last;
      if (pq_wr_last && pkt_left == 0 && !pkt_old) begin
        packets_seen++;
        if (pkt_new) new_seen++;
      end
    end
  end

  // rates
  int w_beats, w_first, w_last_cycle, r_beats, r_first, r_last_cycle, cycle;
  always @(posedge clk) begin
    cycle++;
    if (cycle == 200000) begin
      fail($sformatf(
           "time-out: %0d words left to send, %0d of %0d answered",
           stream.size(),
           packets_seen,
           sent.size()
           ));
      $finish;
    end
    if (wvalid && wready) begin
      if (w_beats == 0) w_first = cycle;
      w_beats++;
      w_last_cycle = cycle;
    end
    if (rvalid && rready) begin
      if (r_beats == 0) r_first = cycle;
      r_beats++;
      r_last_cycle = cycle;
    end
  end

  // check every response packet against the request list, per direction and ID in order, and
  // the read beats against the order in which the memory returned them
  task automatic check_responses();
    req_t pending_w[$], pending_r[$];
    int r_got[$];
    longint unsigned pkt[$];
    longint unsigned hdr;
    longint unsigned rsp;
    bit [511:0] d;
    int idx;
    int pos;
    int b;
    bit ends;
    foreach (sent[i])
      if (mode == 3 && sent[i].tag < 32) continue;
      else if (sent[i].write) pending_w.push_back(sent[i]);
      else begin
        pending_r.push_back(sent[i]);
        r_got.push_back(0);
      end
    while (got.size() > 0) begin
      pkt.delete();
      do begin
        ends = got_eop.pop_front();
        pkt.push_back(got.pop_front());
      end while (!ends && got.size() > 0);
      if (!ends) begin
        fail("response packet cut short");
        return;
      end
      hdr = pkt[0];
      idx = -1;
      if (mode == 3 && hdr[27:22] < 6'd32) continue;
      // a request of the old generation that the memory took before the change is answered, and
      // the far requester drops the answer by its tag
      if (mode == 5 && int'(hdr[24:22]) == old_gen_tag) continue;
      if (hdr[63]) begin
        foreach (pending_w[i]) if (idx < 0 && pending_w[i].id == hdr[61:56]) idx = i;
        if (idx < 0) begin
          fail($sformatf("write response %h without request", hdr));
          return;
        end
        if (hdr[27:22] != 6'(pending_w[idx].tag))
          fail($sformatf(
               "write response tag: %h, ID %0d tag %0d expected",
               hdr,
               pending_w[idx].id,
               pending_w[idx].tag
               ));
        if (hdr[1:0] != 2'(pending_w[idx].id)) fail("BRESP not returned");
        if (pkt.size() != 1) fail("write response longer than one word");
        pending_w.delete(idx);
        continue;
      end
      foreach (pending_r[i]) if (idx < 0 && pending_r[i].id == hdr[61:56]) idx = i;
      if (idx < 0) begin
        fail($sformatf("read response %h without request", hdr));
        return;
      end
      if (hdr[55:48] != 8'(pending_r[idx].len)) fail("read response LEN");
      if (hdr[27:22] != 6'(pending_r[idx].tag)) fail("read response tag");
      if (int'(hdr[21:14]) != r_got[idx])
        fail($sformatf("read packet of ID %0d has OFFSET %0d after %0d beats", pending_r[idx].id,
                       hdr[21:14], r_got[idx]));
      if (hdr[21:14] == 0 && hdr[2:0] != 0) fail("opening read header carries a response");
      b   = r_got[idx];
      pos = 1;
      forever begin
        if (b > pending_r[idx].len) begin
          fail($sformatf("read packet of ID %0d runs past RLAST", pending_r[idx].id));
          break;
        end
        if (pos + ((pos == 1 && b != 0) ? 8 : 9) > pkt.size()) begin
          fail($sformatf("read packet of ID %0d ends inside a beat", pending_r[idx].id));
          break;
        end
        for (int j = 0; j < 8; j++) d[64*j+:64] = pkt[pos+j];
        if (pos == 1 && b != 0) begin
          rsp = {61'd0, hdr[2:0]};
          pos += 8;
        end else begin
          rsp = pkt[pos+8];
          pos += 9;
        end
        if (d != line(pending_r[idx].addr + 64 * b))
          fail($sformatf("read data of ID %0d beat %0d", pending_r[idx].id, b));
        if (rsp[1:0] != 2'(b % 4) || rsp[63:3] != 0)
          fail($sformatf("response word %h on beat %0d of ID %0d", rsp, b, pending_r[idx].id));
        if (rsp[2] != (pos == pkt.size()))
          fail($sformatf("END %0d on beat %0d of ID %0d, %0d words of the packet left", rsp[2], b,
                         pending_r[idx].id, pkt.size() - pos));
        if (mode != 3) begin
          if (r_order.size() == 0 || r_order[0].id != pending_r[idx].id || r_order[0].beat != b)
            fail($sformatf("beat %0d of ID %0d sent out of the order of m_axi", b,
                           pending_r[idx].id));
          else void'(r_order.pop_front());
        end
        b++;
        if (pos == pkt.size()) break;
      end
      // a packet ends at RLAST or where the memory turned to another ID
      if (mode != 3 && b <= pending_r[idx].len && r_order.size() > 0 &&
          r_order[0].id == pending_r[idx].id)
        fail($sformatf("read packet of ID %0d ends on beat %0d with the next beat its own", 
                       pending_r[idx].id, b - 1));
      r_got[idx] = b;
      if (b > pending_r[idx].len) begin
        pending_r.delete(idx);
        r_got.delete(idx);
      end
    end
    if (pending_w.size() != 0 || pending_r.size() != 0)
      fail($sformatf("%0d writes and %0d reads without response", pending_w.size(), pending_r.size()
           ));
  endtask

  longint unsigned hold[$];
  bit hold_sop[$];
  bit hold_eop[$];

  // the receiver takes the generation in a cycle in which the completer presents nothing of the old
  // one, and the completer sees it from the next cycle
  int hold_cycles;
  int take_wait;
  task automatic take_when_quiet(input logic [2:0] gen);
    take_wait = 0;
    do begin
      @(posedge clk);
      take_wait++;
    end while (!cpl_quiet && take_wait < 20000);
    if (!cpl_quiet) fail("the completer never let the old requests go");
    far_gen <= gen;
    fence_pend <= 0;
  endtask

  // the memory holds the old requests for hold_cycles after the new generation or epoch is pending
  task automatic hold_then_release();
    repeat (hold_cycles) begin
      @(posedge clk);
      if (cpl_quiet) fail("completer quiet while its memory holds requests of the old generation");
    end
    stall <= 0;
  endtask

  initial begin
    int seed;
    int reads_only;
    int old_gen;
    int new_gen;
    stall_reset = $test$plusargs("stall_reset");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("ready_permille=%d", ready_permille)) ready_permille = 1000;
    if (!$value$plusargs("queue_permille=%d", queue_permille)) queue_permille = 1000;
    if (!$value$plusargs("interleave=%d", interleave)) interleave = 1;
    if (!$value$plusargs("hold=%d", hold_cycles)) hold_cycles = 50;
    r_last_id = -1;
    errors = 0;
    packets_seen = 0;
    cycle = 0;
    w_beats = 0;
    r_beats = 0;
    burst_open = 0;
    burst_left = 0;
    cw_valid = 0;
    cw_seg_v = 0;
    peer_reset = 0;
    fence_pend = 0;
    stale_count = 0;
    stall = 0;
    gen_check = 0;
    old_zero_beats = 0;
    old_live_beats = 0;
    own_epoch = (mode == 4) ? 3'd6 : 3'd0;
    peer_epoch = (mode == 3) ? 3'd1 : 3'd3;
    far_gen = 3'(1 + $urandom_range(6));
    // the reads of mode 2 see the lines the writes leave, so the writes come first
    count = (mode == 0) ? 300 : (mode == 3) ? 150 : (mode == 4) ? 200 : (mode == 5) ? 80 : 64;
    in_packet = 0;
    new_seen = 0;
    reset_cycle = 0;
    if (mode == 5) begin
      // old generation: a write and a read issued and held by the memory, a read waiting behind
      // the read, and a write whose header is parsed while the rest of its data comes after the
      // change
      stall = 1;
      old_gen = far_gen;
      add_old(1, 7, 3, OldGenBase, old_gen);
      add_old(0, 7, 2, OldGenBase + 64'h1000, old_gen);
      add_old(0, 6, 1, OldGenBase + 64'h2000, old_gen);
      add_old(1, 7, 9, OldGenBase + 64'h3000, old_gen);
      for (int k = 0; k < 7 * 9; k++) begin
        hold.push_front(stream.pop_back());
        hold_sop.push_front(stream_sop.pop_back());
        hold_eop.push_front(stream_eop.pop_back());
      end
    end else
    for (int i = 0; i < count; i++) begin
      bit write;
      int len;
      write = (mode == 1) ? 1 : (mode == 2) ? 0 : $urandom_range(1);
      len   = (mode != 0 && mode != 4) ? 15 : $urandom_range(20);
      // reads use lines that no write touches, so their data does not depend on the order
      // in mode 3 the requests before the new epoch carry tags below 32 and are not tracked
      add_request(write, $urandom_range(7), len,
                  (write ? 64'h0 : 64'h10_0000) + 64'h1000 * $urandom_range(15
                  ) + 64 * $urandom_range(7), {peer_epoch, far_gen}, mode != 3);
      if (mode == 4 && $urandom_range(2) == 0) add_stale($urandom_range(2));
    end
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);
    if (mode == 5) begin
      while (stream.size() > 0 || burst_open) begin
        @(posedge clk);
        if (cpl_room) begin
          next_beat();
          cw_valid <= 1;
        end else begin
          cw_valid <= 0;
          cw_seg_v <= 0;
        end
      end
      @(posedge clk);
      cw_valid <= 0;
      cw_seg_v <= 0;
      repeat (60) @(posedge clk);
      if (!(awvalid && old_gen_addr(awaddr) && arvalid && old_gen_addr(araddr)))
        fail($sformatf("old generation write and read not held on m_axi before the change: AW %0d %h, AR %0d %h", awvalid, awaddr, arvalid, araddr));

      // new generation: pending until the memory has let the old requests go, then the rest of the
      // cut write, an old header replayed, and new requests
      old_gen_tag = old_gen;
      do new_gen = 1 + $urandom_range(6); while (new_gen == old_gen);
      fence_pend <= 1;
      hold_then_release();
      take_when_quiet(3'(new_gen));
      gen_check <= 1;
      while (hold.size() > 0) begin
        stream.push_back(hold.pop_front());
        stream_sop.push_back(hold_sop.pop_front());
        stream_eop.push_back(hold_eop.pop_front());
      end
      add_old(0, 7, 4, OldGenBase + 64'h4000, old_gen);
      for (int i = 0; i < count; i++) begin
        bit write;
        write = (i == 0) ? 1 : $urandom_range(1);
        add_request(write, $urandom_range(7), $urandom_range(20),
                    (write ? 64'h0 : 64'h10_0000) + 64'h1000 * $urandom_range(15
                    ) + 64 * $urandom_range(7), {peer_epoch, 3'(new_gen)});
      end
    end
    stream_words = stream.size();
    while (stream.size() > 0 || burst_open) begin
      @(posedge clk);
      peer_reset <= 0;
      if (mode == 3 && reset_cycle == 0 && (stall_reset ? stall &&
          ((awvalid && !awready) || (arvalid && !arready) || (wvalid && !wready)) :
          packets_seen >= 30)) begin
        // new far epoch: it is seen first, the pulse follows once the link has been down a
        // while, the rest of the old stream never arrives and new requests follow once the
        // receiver has taken the epoch
        cw_valid <= 0;
        cw_seg_v <= 0;
        peer_epoch <= 3'd5;
        repeat (1 + $urandom_range(30)) @(posedge clk);
        peer_reset <= 1;
        reset_cycle = cycle;
        stream.delete();
        stream_sop.delete();
        stream_eop.delete();
        burst_open = 0;
        cw_valid <= 0;
        cw_seg_v <= 0;
        for (int i = 0; i < 100; i++) begin
          bit write;
          write = $urandom_range(1);
          add_request(write, $urandom_range(7), $urandom_range(20),
                      (write ? 64'h20_0000 : 64'h10_0000) + 64'h1000 * $urandom_range(15
                      ) + 64 * $urandom_range(7), {3'd5, far_gen});
        end
        @(posedge clk);
        peer_reset <= 0;
        fence_pend <= 1;
        if (stall_reset) hold_then_release();
        take_when_quiet(far_gen);
        continue;
      end
      // with +stall_reset the memory stops taking requests and W beats once half the stream is
      // sent, and the stream waits until one is held on m_axi for the reset
      if (mode == 3 && stall_reset && reset_cycle == 0) begin
        if (2 * stream.size() < stream_words) stall <= 1;
        if (stall) begin
          cw_valid <= 0;
          cw_seg_v <= 0;
          continue;
        end
      end
      if (cpl_room) begin
        next_beat();
        cw_valid <= 1;
      end else begin
        cw_valid <= 0;
        cw_seg_v <= 0;
      end
    end
    @(posedge clk);
    cw_valid <= 0;
    cw_seg_v <= 0;
    repeat (20000) begin
      @(posedge clk);
      if (mode != 3 && packets_seen == sent.size()) break;
      if (mode == 3 && new_seen == 100 && !in_packet && aw_seen.size() == 0 &&
          r_queue.size() == 0 && b_queue.size() == 0 && !wvalid)
        break;
    end
    check_responses();
    if (mode == 3) begin
      if (reset_cycle == 0) fail("no new epoch happened");
      if (aw_seen.size() != 0 || r_queue.size() != 0 || b_queue.size() != 0)
        fail($sformatf(
             "transactions left open on m_axi: %0d writes, %0d reads, %0d B",
             aw_seen.size(),
             r_queue.size(),
             b_queue.size()
             ));
      $display("new epoch at cycle %0d, %0d responses of it", reset_cycle, new_seen);
    end
    foreach (ref_memory[a])
    if (!memory.exists(a) || memory[a] != ref_memory[a])
      fail($sformatf("line %h not as written", a));
    if (mode == 1)
      $display(
          "W beats %0d in %0d cycles, %0d per mille",
          w_beats,
          w_last_cycle - w_first + 1,
          1000 * w_beats / (w_last_cycle - w_first + 1)
      );
    if (mode == 2)
      $display(
          "R beats %0d in %0d cycles, %0d per mille",
          r_beats,
          r_last_cycle - r_first + 1,
          1000 * r_beats / (r_last_cycle - r_first + 1)
      );
    if (mode == 1 && 1000 * w_beats / (w_last_cycle - w_first + 1) < 900)
      fail("write data rate below 0.9 beats per cycle");
    if (mode == 2 && 1000 * r_beats / (r_last_cycle - r_first + 1) < 900)
      fail("read data rate below 0.9 beats per cycle");
    if (mode == 5) begin
      if (!gen_check) fail("no generation change happened");
      if (old_live_beats + old_zero_beats != 4 || old_zero_beats == 0)
        fail($sformatf("issued write of the old generation: %0d live and %0d empty beats",
                       old_live_beats, old_zero_beats));
      for (int b = 0; b <= 9; b++)
        if (memory.exists(OldGenBase + 64'h3000 + 64 * b))
          fail($sformatf("beat %0d of the cut write of the old generation written", b));
      $display("generation %0d to %0d, old write finished with %0d live and %0d empty beats",
               old_gen, new_gen, old_live_beats, old_zero_beats);
    end
    if (mode == 4) begin
      if (stale_count == 0) fail("no request to refuse");
      $display("%0d requests refused", stale_count);
    end
    $display("%0d requests answered, %0d read packets continue a read", packets_seen,
             further_packets);
    if (interleave > 1 && further_packets == 0) fail("no read was split");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
