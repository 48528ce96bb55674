module azd_axi_req (
    clk,
    rst_n,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    lm_link_up,
    lm_link_fail,
    lm_peer_reset,
    lm_epoch,
    lm_peer_epoch,
    axq_rec_bytes,
    axq_rec_end,
    axq_rec_sop,
    sch_axq_take_valid,
    sch_axq_take_bytes,
    sch_axq_take_last,
    sch_axq_rd_valid,
    sch_axq_rd_words,
    axq_rd_data,
    pb_rd_avail,
    pb_rd_data,
    pb_rd_pop,
    pb_flush,
    pb_tag,
    rq_gen
);

  // response buffer rows of 16 words
  parameter integer RSP_ROWS = 192;

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  `include "azd_link.vh"
  `include "azd_axi_pkt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ID_W = AZD_AXI_ID_W;
  localparam integer ADDR_W = AZD_AXI_ADDR_W;
  localparam integer DATA_W = AZD_AXI_DATA_W;
  localparam integer STRB_W = AZD_AXI_STRB_W;
  localparam integer LEN_W = AZD_AXI_LEN_W;
  localparam integer WORD_W = AZD_WORD_W;
  localparam integer REC_W = 12;
  localparam integer NW_W = 5;
  localparam integer SEQ_W = 7;
  localparam integer RING_W = 6;
  localparam integer OUT_W = 6;
  localparam integer RESV_W = 13;
  localparam integer REL_W = 12;
  localparam integer RSP_WORDS = RSP_ROWS * AZD_BEAT_WORDS;
  localparam integer OUT_MAX = AZD_AXI_MAX_OUTSTANDING;
  localparam integer RING_MAX = 1 << RING_W;
  localparam integer READ_FIXED = AZD_PKT_BEAT_WORDS + 1;
  localparam [RESV_W-1:0] RSP_CAP = RSP_WORDS[RESV_W-1:0];
  localparam integer OUT_ONE_I = OUT_MAX - 1;
  localparam integer OUT_TWO_I = OUT_MAX - 2;
  localparam integer RING_ONE_I = RING_MAX - 1;
  localparam integer RING_TWO_I = RING_MAX - 2;
  localparam integer AR_SPARE_I = READ_FIXED + 1;
  localparam [OUT_W-1:0] OUT_ONE = OUT_ONE_I[OUT_W-1:0];
  localparam [OUT_W-1:0] OUT_TWO = OUT_TWO_I[OUT_W-1:0];
  localparam [RING_W:0] RING_ONE = RING_ONE_I[RING_W:0];
  localparam [RING_W:0] RING_TWO = RING_TWO_I[RING_W:0];
  localparam [RESV_W:0] AR_SPARE = AR_SPARE_I[RESV_W:0];
  localparam [RESV_W-1:0] READ_FIX = READ_FIXED[RESV_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [ID_W-1:0] s_axi_awid;
  input wire [ADDR_W-1:0] s_axi_awaddr;
  input wire [LEN_W-1:0] s_axi_awlen;
  input wire [2:0] s_axi_awsize;
  input wire [1:0] s_axi_awburst;
  input wire s_axi_awlock;
  input wire [3:0] s_axi_awcache;
  input wire [2:0] s_axi_awprot;
  input wire [3:0] s_axi_awqos;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [DATA_W-1:0] s_axi_wdata;
  input wire [STRB_W-1:0] s_axi_wstrb;
  // beats are counted from AWLEN; WLAST is checked by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  output wire [ID_W-1:0] s_axi_bid;
  output wire [1:0] s_axi_bresp;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  input wire [ID_W-1:0] s_axi_arid;
  input wire [ADDR_W-1:0] s_axi_araddr;
  input wire [LEN_W-1:0] s_axi_arlen;
  input wire [2:0] s_axi_arsize;
  input wire [1:0] s_axi_arburst;
  input wire s_axi_arlock;
  input wire [3:0] s_axi_arcache;
  input wire [2:0] s_axi_arprot;
  input wire [3:0] s_axi_arqos;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  output wire [ID_W-1:0] s_axi_rid;
  output wire [DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rlast;
  input wire lm_link_up;
  input wire lm_link_fail;
  input wire lm_peer_reset;
  input wire [AZD_EPOCH_W-1:0] lm_epoch;
  input wire [AZD_EPOCH_W-1:0] lm_peer_epoch;
  output wire [REC_W-1:0] axq_rec_bytes;
  output wire axq_rec_end;
  output wire axq_rec_sop;
  input wire sch_axq_take_valid;
  input wire [REC_W-1:0] sch_axq_take_bytes;
  input wire sch_axq_take_last;
  input wire sch_axq_rd_valid;
  input wire [NW_W-1:0] sch_axq_rd_words;
  output wire [AZD_BEAT_W-1:0] axq_rd_data;
  input wire [NW_W-1:0] pb_rd_avail;
  input wire [AZD_BEAT_W-1:0] pb_rd_data;
  output wire [NW_W-1:0] pb_rd_pop;
  output wire pb_flush;
  output wire [AZD_HDR_TAG_W-1:0] pb_tag;
  output wire [AZD_HDR_GEN_W-1:0] rq_gen;

  // reset gate, no address is taken while in reset
  reg rq_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rq_run_q <= 1'b0;
    else rq_run_q <= 1'b1;
  end

  // failures: a peer reset, or LINK_FAIL, which is set in FAIL of either side
  reg rq_fail_q;
  reg [AZD_HDR_GEN_W-1:0] rq_gen_q;
  reg rq_tag_ok_q;
  reg [AZD_HDR_EPOCH_W-1:0] rq_far_epoch_q;
  wire rq_fail = lm_link_fail;
  wire rq_ev_peer = lm_peer_reset;
  wire rq_ev_fail = rq_ev_peer || (rq_fail && !rq_fail_q);
  wire [AZD_HDR_TAG_W-1:0] rq_tag = {lm_epoch, rq_gen_q};

  // the generation counts failures and skips 0, so that no request carries tag 0
  wire [AZD_HDR_GEN_W-1:0] rq_gen_inc = rq_gen_q + 1'b1;
  wire [AZD_HDR_GEN_W-1:0] rq_gen_next = (rq_gen_inc == {AZD_HDR_GEN_W{1'b0}}) ?
      {{(AZD_HDR_GEN_W - 1) {1'b0}}, 1'b1} : rq_gen_inc;

  // requests are packed only once the far epoch is known, so every header names it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_fail_q <= 1'b0;
      rq_gen_q <= {{(AZD_HDR_GEN_W - 1) {1'b0}}, 1'b1};
      rq_tag_ok_q <= 1'b0;
      rq_far_epoch_q <= {AZD_HDR_EPOCH_W{1'b0}};
    end else begin
      rq_fail_q <= rq_fail;
      if (rq_ev_fail) rq_gen_q <= rq_gen_next;
      if (lm_link_up) rq_tag_ok_q <= 1'b1;
      if ((lm_link_up && !rq_tag_ok_q) || rq_ev_peer) rq_far_epoch_q <= lm_peer_epoch;
    end
  end

  // acceptance limits, registered
  reg rq_room1_q;
  reg rq_room2_q;
  reg rq_turn_q;
  reg rq_aw_resv_ok_q;
  reg [RESV_W:0] rq_ar_limit_q;
  wire rq_awq_room;
  wire rq_arq_room;

  wire [RESV_W-1:0] rq_ar_words = {{(RESV_W - LEN_W - 3) {1'b0}}, s_axi_arlen, 3'b000} +
      {{(RESV_W - LEN_W) {1'b0}}, s_axi_arlen};
  wire rq_ar_resv_ok = !rq_ar_limit_q[RESV_W] && (rq_ar_words <= rq_ar_limit_q[RESV_W-1:0]);
  wire rq_aw_slot = rq_room2_q || (rq_room1_q && rq_turn_q);
  wire rq_ar_slot = rq_room2_q || (rq_room1_q && !rq_turn_q);

  // while the link has failed, requests need no room, as they are answered here
  assign s_axi_awready = rq_run_q && rq_awq_room && rq_aw_slot && (rq_fail || rq_aw_resv_ok_q);
  assign s_axi_arready = rq_run_q && rq_arq_room && rq_ar_slot && (rq_fail || rq_ar_resv_ok);

  wire rq_aw_hs = s_axi_awvalid && s_axi_awready;
  wire rq_ar_hs = s_axi_arvalid && s_axi_arready;
  wire rq_local = rq_fail;
  wire rq_drop = rq_local || rq_ev_fail;
  wire rq_resv = !rq_local && !rq_ev_fail;

  // reservation in the response buffer: one word per write, 1 + 9n per read of n beats; every
  // failure releases it whole, because the response buffer then drops the responses of the
  // old generation where they enter
  reg [RESV_W-1:0] rq_resv_q;
  reg [OUT_W-1:0] rq_out_q;
  reg [SEQ_W-1:0] rq_aw_cnt_q;
  wire [NW_W-1:0] rs_release;
  wire [REL_W-1:0] pk_release;
  wire [RING_W:0] rs_ring_used;
  wire rs_b_done;
  wire rs_r_done;

  wire [RESV_W-1:0] rq_resv_add = ((rq_aw_hs && rq_resv) ? {{(RESV_W - 1) {1'b0}}, 1'b1} : {RESV_W{1'b0}}) +
      ((rq_ar_hs && rq_resv) ? rq_ar_words + READ_FIX : {RESV_W{1'b0}});
  wire [RESV_W-1:0] rq_resv_d = (rq_ev_fail ? {RESV_W{1'b0}} :
      rq_resv_q - {{(RESV_W - NW_W) {1'b0}}, rs_release} - {1'b0, pk_release}) + rq_resv_add;
  wire [RESV_W-1:0] rq_free_d = RSP_CAP - rq_resv_d;
  wire [OUT_W-1:0] rq_out_d = rq_out_q + {{(OUT_W - 1) {1'b0}}, rq_aw_hs} +
      {{(OUT_W - 1) {1'b0}}, rq_ar_hs} - {{(OUT_W - 1) {1'b0}}, rs_b_done} -
      {{(OUT_W - 1) {1'b0}}, rs_r_done};
  wire [RING_W:0] rq_ring_d = rs_ring_used + {{RING_W{1'b0}}, rq_aw_hs} + {{RING_W{1'b0}}, rq_ar_hs};

  // a read is checked against the room left after a write taken in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_resv_q <= {RESV_W{1'b0}};
      rq_out_q <= {OUT_W{1'b0}};
      rq_aw_cnt_q <= {SEQ_W{1'b0}};
      rq_room1_q <= 1'b0;
      rq_room2_q <= 1'b0;
      rq_turn_q <= 1'b0;
      rq_aw_resv_ok_q <= 1'b0;
      rq_ar_limit_q <= {(RESV_W + 1) {1'b0}};
    end else begin
      rq_resv_q <= rq_resv_d;
      rq_out_q  <= rq_out_d;
      if (rq_aw_hs) rq_aw_cnt_q <= rq_aw_cnt_q + 1'b1;
      rq_room1_q <= (rq_out_d <= OUT_ONE) && (rq_ring_d <= RING_ONE);
      rq_room2_q <= (rq_out_d <= OUT_TWO) && (rq_ring_d <= RING_TWO);
      rq_turn_q <= ~rq_turn_q;
      rq_aw_resv_ok_q <= rq_free_d != {RESV_W{1'b0}};
      rq_ar_limit_q <= {1'b0, rq_free_d} - AR_SPARE;
    end
  end

  // address queues toward the packer
  wire [WORD_W-1:0] rq_aw_hdr = {
    1'b1,
    1'b0,
    s_axi_awid,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    {AZD_HDR_QOS_LO{1'b0}}
  };
  wire [WORD_W-1:0] rq_ar_hdr = {
    1'b0,
    1'b0,
    s_axi_arid,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    {AZD_HDR_QOS_LO{1'b0}}
  };

  wire aq_w_valid;
  wire [WORD_W-1:0] aq_w_hdr;
  wire [ADDR_W-1:0] aq_w_addr;
  wire aq_w_drop;
  wire aq_w_resv;
  wire aq_w_pop;
  wire aq_r_valid;
  wire [WORD_W-1:0] aq_r_hdr;
  wire [ADDR_W-1:0] aq_r_addr;
  wire aq_r_drop;
  wire aq_r_resv;
  wire aq_r_pop;

  azd_axi_req_addrq u_awq (
      .clk         (clk),
      .rst_n       (rst_n),
      .ev_fail     (rq_ev_fail),
      .ev_peer     (rq_ev_fail),
      .aq_push     (rq_aw_hs),
      .aq_push_hdr (rq_aw_hdr),
      .aq_push_addr(s_axi_awaddr),
      .aq_push_drop(rq_drop),
      .aq_push_resv(rq_resv),
      .aq_room     (rq_awq_room),
      .aq_pop      (aq_w_pop),
      .aq_valid    (aq_w_valid),
      .aq_hdr      (aq_w_hdr),
      .aq_addr     (aq_w_addr),
      .aq_drop     (aq_w_drop),
      .aq_resv     (aq_w_resv)
  );

  azd_axi_req_addrq u_arq (
      .clk         (clk),
      .rst_n       (rst_n),
      .ev_fail     (rq_ev_fail),
      .ev_peer     (rq_ev_fail),
      .aq_push     (rq_ar_hs),
      .aq_push_hdr (rq_ar_hdr),
      .aq_push_addr(s_axi_araddr),
      .aq_push_drop(rq_drop),
      .aq_push_resv(rq_resv),
      .aq_room     (rq_arq_room),
      .aq_pop      (aq_r_pop),
      .aq_valid    (aq_r_valid),
      .aq_hdr      (aq_r_hdr),
      .aq_addr     (aq_r_addr),
      .aq_drop     (aq_r_drop),
      .aq_resv     (aq_r_resv)
  );

  // request packets into the channel 64 queue
  wire pq_wr_valid;
  wire pq_wr_ready;
  wire [AZD_BEAT_W-1:0] pq_wr_data;
  wire [NW_W-1:0] pq_wr_words;
  wire pq_wr_last;
  wire [SEQ_W-1:0] pk_wr_done;

  azd_axi_req_pack u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .aq_w_valid  (aq_w_valid),
      .aq_w_hdr    (aq_w_hdr),
      .aq_w_addr   (aq_w_addr),
      .aq_w_drop   (aq_w_drop),
      .aq_w_resv   (aq_w_resv),
      .aq_w_pop    (aq_w_pop),
      .aq_r_valid  (aq_r_valid),
      .aq_r_hdr    (aq_r_hdr),
      .aq_r_addr   (aq_r_addr),
      .aq_r_drop   (aq_r_drop),
      .aq_r_resv   (aq_r_resv),
      .aq_r_pop    (aq_r_pop),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata (s_axi_wdata),
      .s_axi_wstrb (s_axi_wstrb),
      .pk_tag_ok   (rq_tag_ok_q),
      .pk_epoch    (rq_far_epoch_q),
      .pk_tag      (rq_tag),
      .ev_fail     (rq_ev_fail),
      .ev_peer     (rq_ev_fail),
      .pq_wr_valid (pq_wr_valid),
      .pq_wr_ready (pq_wr_ready),
      .pq_wr_data  (pq_wr_data),
      .pq_wr_words (pq_wr_words),
      .pq_wr_last  (pq_wr_last),
      .pk_wr_done  (pk_wr_done),
      .pk_release  (pk_release)
  );

  azd_proto_txq u_txq (
      .clk           (clk),
      .rst_n         (rst_n),
      .pq_wr_valid   (pq_wr_valid),
      .pq_wr_ready   (pq_wr_ready),
      .pq_wr_data    (pq_wr_data),
      .pq_wr_words   (pq_wr_words),
      .pq_wr_last    (pq_wr_last),
      .pq_rec_bytes  (axq_rec_bytes),
      .pq_rec_end    (axq_rec_end),
      .pq_rec_sop    (axq_rec_sop),
      .sch_take_valid(sch_axq_take_valid),
      .sch_take_bytes(sch_axq_take_bytes),
      .sch_take_last (sch_axq_take_last),
      .sch_rd_valid  (sch_axq_rd_valid),
      .sch_rd_words  (sch_axq_rd_words),
      .pq_rd_data    (axq_rd_data)
  );

  // responses, and the error walk after a failure
  azd_axi_req_rsp u_rsp (
      .clk         (clk),
      .rst_n       (rst_n),
      .acc_aw      (rq_aw_hs),
      .acc_aw_id   (s_axi_awid),
      .acc_aw_ws   (rq_aw_cnt_q),
      .acc_ar      (rq_ar_hs),
      .acc_ar_id   (s_axi_arid),
      .acc_ar_len  (s_axi_arlen),
      .ev_fail     (rq_ev_fail),
      .ev_peer     (rq_ev_fail),
      .lm_link_fail(rq_fail),
      .pk_wr_done  (pk_wr_done),
      .rs_tag      (rq_tag),
      .pb_rd_avail (pb_rd_avail),
      .pb_rd_data  (pb_rd_data),
      .pb_rd_pop   (pb_rd_pop),
      .rs_release  (rs_release),
      .rs_ring_used(rs_ring_used),
      .rs_b_done   (rs_b_done),
      .rs_r_done   (rs_r_done),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid   (s_axi_bid),
      .s_axi_bresp (s_axi_bresp),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rid   (s_axi_rid),
      .s_axi_rdata (s_axi_rdata),
      .s_axi_rresp (s_axi_rresp),
      .s_axi_rlast (s_axi_rlast)
  );

  assign pb_flush = rq_ev_fail;
  assign pb_tag = rq_tag;
  assign rq_gen = rq_gen_q;

endmodule
