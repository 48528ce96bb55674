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
    input logic [4:0] head_pop,
    input logic [15:0] head_eop,
    input logic take_hdr,
    input logic hdr_write,
    input logic take_beat,
    input logic beat_last,
    input logic pq_wr_valid,
    input logic pq_wr_ready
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
  int read_busy;
  int read_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_beats.delete();
      aw_held <= 0;
      w_beat <= 0;
      outstanding <= 0;
      read_busy <= 0;
      read_id <= 0;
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
      if (rvalid && rready) begin
        read_busy <= !rlast;
        read_id   <= rid;
      end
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

  // the memory answers only IDs it was given and returns one read at a time
  a_bid_known :
  assert property (bvalid && bready |-> writes_open[bid] > 0);

  a_rid_known :
  assert property (rvalid && rready |-> reads_open[rid] > 0);

  a_r_no_interleave :
  assert property (rvalid && read_busy != 0 |-> rid == read_id);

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
  assert property (pq_wr_valid |-> pq_wr_ready && !peer_reset);

  c_full_outstanding :
  cover property (outstanding == MaxOutstanding);

  c_peer_reset_busy :
  cover property (peer_reset && outstanding > 0);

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
    .head_pop(cp_pop),
    .head_eop(cp_head_eop),
    .take_hdr(cp_take_hdr),
    .hdr_write(cp_hdr_write),
    .take_beat(cp_take_beat),
    .beat_last(cp_beat_last),
    .pq_wr_valid(pq_wr_valid),
    .pq_wr_ready(pq_wr_ready)
);
