module azd_axi_cpl_chk (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic [5:0] awid,
    input logic [47:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awlock,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic [3:0] awqos,
    input logic wvalid,
    input logic wready,
    input logic [511:0] wdata,
    input logic [63:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic [5:0] bid,
    input logic [1:0] bresp,
    input logic arvalid,
    input logic arready,
    input logic [5:0] arid,
    input logic [47:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic arlock,
    input logic [3:0] arcache,
    input logic [2:0] arprot,
    input logic [3:0] arqos,
    input logic rvalid,
    input logic rready,
    input logic [5:0] rid,
    input logic [511:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic peer_reset,
    input logic gen_new,
    input logic fence,
    input logic pend,
    input logic quiet,
    input logic [4:0] head_pop,
    input logic [15:0] head_eop,
    input logic take_hdr,
    input logic hdr_write,
    input logic take_beat,
    input logic beat_last,
    input logic pq_wr_valid,
    input logic pq_wr_ready,
    input logic [1023:0] pq_wr_data,
    input logic [4:0] pq_wr_words,
    input logic pq_wr_last,
    input logic r_pop,
    input logic r_send
);

  localparam int MaxOutstanding = 32;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // every output is low in reset, the ready outputs included
  // the first edge is left out: a simulation that starts in reset with random flop values has no
  // reset edge, so the flops clear at that clock edge
  logic reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  a_reset_idle :
  assert property (disable iff (1'b0) !rst_n && reset_seen |-> !awvalid && !wvalid && !arvalid &&
      !bready && !rready);

  // handshake stability, the memory's responses included
  azd_axi_hs_chk u_hs (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .aw({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}),
      .wvalid(wvalid),
      .wready(wready),
      .w({wdata, wstrb, wlast}),
      .bvalid(bvalid),
      .bready(bready),
      .b({bid, bresp}),
      .arvalid(arvalid),
      .arready(arready),
      .ar({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}),
      .rvalid(rvalid),
      .rready(rready),
      .r({rid, rdata, rresp, rlast})
  );

  // model of the port: accepted writes awaiting data, and transactions per ID
  int aw_beats[$];
  bit aw_held;
  int w_beat;
  int writes_open[64];
  int reads_open[64];
  int outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_beats.delete();
      aw_held <= 0;
      w_beat <= 0;
      outstanding <= 0;
      for (int i = 0; i < 64; i++) begin
        writes_open[i] <= 0;
        reads_open[i]  <= 0;
      end
    end else begin
      // an address counts from the cycle it is first presented
      if (awvalid && !aw_held) aw_beats.push_back(int'(awlen) + 1);
      aw_held <= awvalid && !awready;
      if (wvalid && wready && aw_beats.size() > 0) begin
        if (wlast) begin
          void'(aw_beats.pop_front());
          w_beat <= 0;
        end else w_beat <= w_beat + 1;
      end
      outstanding <= outstanding + int'(awvalid && awready) + int'(arvalid && arready) -
          int'(bvalid && bready) - int'(rvalid && rready && rlast);
      if (awvalid && awready) writes_open[awid] <= writes_open[awid] + 1;
      if (bvalid && bready)
        writes_open[bid] <= writes_open[bid] - 1 + int'(awvalid && awready && awid == bid);
      if (arvalid && arready) reads_open[arid] <= reads_open[arid] + 1;
      if (rvalid && rready && rlast)
        reads_open[rid] <= reads_open[rid] - 1 + int'(arvalid && arready && arid == rid);
    end
  end

  // write data follows a presented address, WLAST on beat AWLEN + 1
  a_w_after_aw :
  assert property (wvalid |-> aw_beats.size() > 0);

  a_wlast :
  assert property (wvalid && aw_beats.size() > 0 |-> wlast == (w_beat + 1 == aw_beats[0]));

  // outstanding limit
  a_outstanding :
  assert property (outstanding <= MaxOutstanding);

  // the memory answers only IDs it was given
  a_bid_known :
  assert property (bvalid && bready |-> writes_open[bid] > 0);

  a_rid_known :
  assert property (rvalid && rready |-> reads_open[rid] > 0);

  // the beat a queue write carries, decoded from the packet layout
  logic pkt_open;
  logic [5:0] pkt_id;
  wire w_go = pq_wr_valid && pq_wr_ready;
  wire [63:0] w_hdr = pq_wr_data[63:0];
  wire w_b = w_go && !pkt_open && w_hdr[63];
  wire w_r = w_go && !w_b;
  wire w_opening = !pkt_open && (pq_wr_words == 5'd10);
  wire w_hdr_led = !pkt_open;
  wire [511:0] w_data = w_hdr_led ? pq_wr_data[64+:512] : pq_wr_data[0+:512];
  wire [63:0] w_rsp = w_opening ? pq_wr_data[576+:64] : w_hdr_led ? {61'd0, w_hdr[2:0]} :
      pq_wr_data[512+:64];

  // read beats accepted and not yet sent or dropped, in m_axi order, with the lengths of the
  // reads of each ID and the beats of the head one passed so far; the checks read the model
  // before it takes the transfers of the cycle
  typedef struct packed {
    logic [5:0] id;
    logic [511:0] data;
    logic [1:0] resp;
    logic last;
  } r_beat_t;
  r_beat_t r_wait[$];
  int r_lens[64][$];
  int r_sent[64];
  r_beat_t head;
  logic next_known;
  logic next_other;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_wait.delete();
      pkt_open <= 1'b0;
      pkt_id   <= '0;
      for (int i = 0; i < 64; i++) begin
        r_lens[i].delete();
        r_sent[i] = 0;
      end
    end else begin
      head = (r_wait.size() > 0) ? r_wait[0] : '0;
      next_known = (r_wait.size() > 1) || (rvalid && rready);
      next_other = (r_wait.size() > 1) ? (r_wait[1].id != head.id) : (rid != head.id);

      // every accepted beat leaves on channel 65 exactly once, in m_axi order, unless dropped
      a_r_held : assert (r_wait.size() <= 2);
      a_r_send_pops : assert (r_send == w_r && (!r_send || r_pop));
      if (w_r) begin
        a_r_sent_once :
        assert (r_wait.size() > 0 && w_data == head.data && w_rsp[1:0] == head.resp);
        a_r_words : assert (pq_wr_words == (w_opening ? 5'd10 : 5'd9));

        // a packet holds one read, and its header names it
        if (pkt_open) begin
          a_r_pkt_id : assert (head.id == pkt_id);
        end else begin
          a_r_hdr :
          assert (w_hdr[61:56] == head.id && !w_hdr[63] && int'(w_hdr[21:14]) == r_sent[head.id] &&
                  w_opening == (w_hdr[21:14] == 8'd0) && r_lens[head.id].size() > 0 &&
                  int'(w_hdr[55:48]) == r_lens[head.id][0]);
        end

        // a packet ends at RLAST or before a beat of another ID, and END marks its last beat
        a_r_end_known : assert (head.last || next_known);
        a_r_end :
        assert (pq_wr_last == (head.last || next_other) && w_rsp[2] == pq_wr_last &&
                w_rsp[63:3] == 61'd0);
      end

      // a write response never breaks a read packet
      if (w_b) begin
        a_b_word : assert (pq_wr_words == 5'd1 && pq_wr_last);
      end

      if (arvalid && arready) r_lens[arid].push_back(int'(arlen));
      if (r_pop && r_wait.size() > 0) begin
        if (head.last) begin
          r_sent[head.id] = 0;
          if (r_lens[head.id].size() > 0) void'(r_lens[head.id].pop_front());
        end else r_sent[head.id]++;
        void'(r_wait.pop_front());
      end
      if (rvalid && rready) r_wait.push_back({rid, rdata, rresp, rlast});
      if (w_go) begin
        pkt_open <= !pq_wr_last;
        if (!pkt_open) pkt_id <= w_hdr[61:56];
      end
    end
  end

  c_r_split :
  cover property (w_r && w_hdr_led && !w_opening);

  c_r_split_reset :
  cover property (peer_reset && pkt_open);

  // the request stream parses into whole packets
  a_read_ends :
  assert property (take_hdr && !hdr_write |-> head_eop[1]);

  a_write_open :
  assert property (take_hdr && hdr_write |-> !head_eop[1]);

  a_write_ends :
  assert property (take_beat |-> head_eop[8] == beat_last);

  a_pop_words :
  assert property (head_pop == (take_hdr ? 5'd2 : take_beat ? 5'd9 : 5'd0));

  // responses are written only with room
  a_queue_room :
  assert property (pq_wr_valid |-> pq_wr_ready && !fence);

  // a fence takes nothing from the link and issues nothing in its own cycle
  a_fence_holds :
  assert property (fence |-> !take_hdr && !take_beat && head_pop == 5'd0);

  a_fence_issue :
  assert property (fence |=> !$rose(awvalid) && !$rose(arvalid));

  // while a new generation or epoch is held back nothing more of the old one is presented, and
  // it is taken only with no address and no W beat with strobes of the old one left on the port;
  // what is presented under a pending change or a fence is old, and is accepted before the change
  // is taken or never
  logic ar_held;
  logic w_held;
  logic aw_old;
  logic ar_old;
  logic w_old;
  wire  aw_new = awvalid && !aw_held;
  wire  ar_new = arvalid && !ar_held;
  wire  w_new = wvalid && !w_held;
  wire  strobes = wstrb != '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      w_held  <= 1'b0;
      aw_old  <= 1'b0;
      ar_old  <= 1'b0;
      w_old   <= 1'b0;
    end else begin
      ar_held <= arvalid && !arready;
      w_held  <= wvalid && !wready;
      aw_old  <= awvalid && !awready && (aw_old || pend || fence);
      ar_old  <= arvalid && !arready && (ar_old || pend || fence);
      w_old   <= wvalid && !wready && strobes && (w_old || pend || fence);
    end
  end

  a_pend_holds :
  assert property (pend |-> !take_hdr && !take_beat && head_pop == 5'd0);

  a_pend_issue :
  assert property (pend |=> !aw_new && !ar_new && !(w_new && strobes));

  a_quiet :
  assert property (quiet == ((!awvalid || awready) && (!arvalid || arready) &&
      (!wvalid || wready || !strobes)));

  a_gen_quiet :
  assert property (gen_new |-> !awvalid && !arvalid && !(wvalid && strobes));

  a_take_quiet :
  assert property ($fell(pend) |-> !awvalid && !arvalid && !(wvalid && strobes));

  a_old_accept :
  assert property ((awvalid && awready && aw_old) || (arvalid && arready && ar_old) ||
      (wvalid && wready && w_old) |-> pend);

  c_pend_held :
  cover property (pend && !quiet);

  c_pend_zero_beat :
  cover property (pend && wvalid && wready && !strobes);

  c_full_outstanding :
  cover property (outstanding == MaxOutstanding);

  c_peer_reset_busy :
  cover property (peer_reset && outstanding > 0);

  c_gen_new_busy :
  cover property (gen_new && outstanding > 0);

  c_gen_new_open :
  cover property (gen_new && pkt_open);

endmodule

bind azd_axi_cpl azd_axi_cpl_chk u_axi_cpl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awlock(m_axi_awlock),
    .awcache(m_axi_awcache),
    .awprot(m_axi_awprot),
    .awqos(m_axi_awqos),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .bid(m_axi_bid),
    .bresp(m_axi_bresp),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .arlock(m_axi_arlock),
    .arcache(m_axi_arcache),
    .arprot(m_axi_arprot),
    .arqos(m_axi_arqos),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rid(m_axi_rid),
    .rdata(m_axi_rdata),
    .rresp(m_axi_rresp),
    .rlast(m_axi_rlast),
    .peer_reset(lm_peer_reset),
    .gen_new(cp_gen_new),
    .fence(cp_fence),
    .pend(rr_fence_pend),
    .quiet(cpl_quiet),
    .head_pop(cp_pop),
    .head_eop(cp_head_eop),
    .take_hdr(cp_take_hdr),
    .hdr_write(cp_hdr_write),
    .take_beat(cp_take_beat),
    .beat_last(cp_beat_last),
    .pq_wr_valid(pq_wr_valid),
    .pq_wr_ready(pq_wr_ready),
    .pq_wr_data(pq_wr_data),
    .pq_wr_words(pq_wr_words),
    .pq_wr_last(pq_wr_last),
    .r_pop(rc_pop),
    .r_send(rs_r_go)
);
