module azd_axi_cpl (
    clk,
    rst_n,
    cw_valid,
    cw_data,
    cw_seg_v,
    cw_seg_ch,
    cw_seg_lo,
    cw_seg_n,
    cw_seg_first,
    cw_seg_sop,
    cw_seg_last,
    cw_seg_eop,
    cw_seg_err,
    cw_abort,
    cpl_room,
    cpl_req_words,
    lm_peer_reset,
    lm_epoch,
    lm_peer_epoch,
    rr_far_gen,
    rr_fence_pend,
    cpl_quiet,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    pq_wr_valid,
    pq_wr_ready,
    pq_wr_data,
    pq_wr_words,
    pq_wr_last
);

  `include "azd_defs.vh"
  `include "azd_axi_pkt.vh"

  localparam integer SEGS = 3;
  localparam integer N_W = AZD_POS_W + 1;
  localparam integer CNT_W = 14;
  localparam integer ID_W = AZD_AXI_ID_W;
  localparam integer LEN_W = AZD_AXI_LEN_W;
  localparam integer ADDR_W = AZD_AXI_ADDR_W;
  localparam integer DATA_W = AZD_AXI_DATA_W;
  localparam integer STRB_W = AZD_AXI_STRB_W;
  localparam integer DATA_WORDS = DATA_W / AZD_WORD_W;
  localparam integer BEAT_WORDS = DATA_WORDS + 1;
  localparam integer REQ_ROWS = 512;

  // header word fields
  localparam integer HDR_WRITE = AZD_HDR_WRITE;
  localparam integer HDR_ID = AZD_HDR_ID_LO;
  localparam integer HDR_LEN = AZD_HDR_LEN_LO;
  localparam integer HDR_SIZE = AZD_HDR_SIZE_LO;
  localparam integer HDR_BURST = AZD_HDR_BURST_LO;
  localparam integer HDR_LOCK = AZD_HDR_LOCK;
  localparam integer HDR_CACHE = AZD_HDR_CACHE_LO;
  localparam integer HDR_PROT = AZD_HDR_PROT_LO;
  localparam integer HDR_QOS = AZD_HDR_QOS_LO;
  // the requester's epoch and tag, returned unchanged in the response header
  localparam integer HDR_ECHO = AZD_HDR_TAG_LO;
  localparam integer ECHO_W = AZD_HDR_EPOCH_LO + AZD_HDR_EPOCH_W - AZD_HDR_TAG_LO;
  localparam integer HDR_OFFSET = AZD_HDR_OFFSET_LO;
  localparam integer OFFSET_W = AZD_HDR_OFFSET_W;

  // request record
  localparam integer RQ_WRITE = 0;
  localparam integer RQ_ID = 1;
  localparam integer RQ_LEN = RQ_ID + ID_W;
  localparam integer RQ_SIZE = RQ_LEN + LEN_W;
  localparam integer RQ_BURST = RQ_SIZE + 3;
  localparam integer RQ_LOCK = RQ_BURST + 2;
  localparam integer RQ_CACHE = RQ_LOCK + 1;
  localparam integer RQ_PROT = RQ_CACHE + 4;
  localparam integer RQ_QOS = RQ_PROT + 3;
  localparam integer RQ_ECHO = RQ_QOS + 4;
  localparam integer RQ_ADDR = RQ_ECHO + ECHO_W;
  localparam integer RQ_W = RQ_ADDR + ADDR_W;
  localparam integer RQ_DEPTH = 4;
  localparam integer RQ_PTR_W = 2;

  // write data record
  localparam integer WF_DATA = 0;
  localparam integer WF_STRB = DATA_W;
  localparam integer WF_W = WF_STRB + STRB_W;
  localparam integer WF_DEPTH = 4;
  localparam integer WF_PTR_W = 2;

  // transactions in flight on m_axi, one list per direction and ID in issue order
  localparam integer SLOTS = AZD_AXI_MAX_OUTSTANDING;
  localparam integer SLOT_W = 5;
  localparam integer LISTS = 2 << ID_W;
  localparam integer LIST_W = ID_W + 1;
  localparam integer OUT_W = SLOT_W + 1;

  // response capture records
  localparam integer BC_W = ID_W + 2;
  localparam integer RC_W = ID_W + DATA_W + 3;

  input wire clk;
  input wire rst_n;
  input wire cw_valid;
  input wire [AZD_BEAT_W-1:0] cw_data;
  input wire [SEGS-1:0] cw_seg_v;
  input wire [SEGS*AZD_CH_W-1:0] cw_seg_ch;
  input wire [SEGS*AZD_POS_W-1:0] cw_seg_lo;
  input wire [SEGS*N_W-1:0] cw_seg_n;
  input wire [SEGS-1:0] cw_seg_first;
  input wire [SEGS-1:0] cw_seg_sop;
  input wire [SEGS-1:0] cw_seg_last;
  input wire [SEGS-1:0] cw_seg_eop;
  input wire [SEGS-1:0] cw_seg_err;
  input wire cw_abort;
  output wire cpl_room;
  output wire [CNT_W-1:0] cpl_req_words;
  input wire lm_peer_reset;
  input wire [AZD_HDR_EPOCH_W-1:0] lm_epoch;
  input wire [AZD_HDR_EPOCH_W-1:0] lm_peer_epoch;
  input wire [AZD_HDR_GEN_W-1:0] rr_far_gen;
  input wire rr_fence_pend;
  output wire cpl_quiet;
  output reg m_axi_awvalid;
  input wire m_axi_awready;
  output reg [ID_W-1:0] m_axi_awid;
  output reg [ADDR_W-1:0] m_axi_awaddr;
  output reg [LEN_W-1:0] m_axi_awlen;
  output reg [2:0] m_axi_awsize;
  output reg [1:0] m_axi_awburst;
  output reg m_axi_awlock;
  output reg [3:0] m_axi_awcache;
  output reg [2:0] m_axi_awprot;
  output reg [3:0] m_axi_awqos;
  output reg m_axi_wvalid;
  input wire m_axi_wready;
  output reg [DATA_W-1:0] m_axi_wdata;
  output reg [STRB_W-1:0] m_axi_wstrb;
  output reg m_axi_wlast;
  input wire m_axi_bvalid;
  output reg m_axi_bready;
  input wire [ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  output reg [ID_W-1:0] m_axi_arid;
  output reg [ADDR_W-1:0] m_axi_araddr;
  output reg [LEN_W-1:0] m_axi_arlen;
  output reg [2:0] m_axi_arsize;
  output reg [1:0] m_axi_arburst;
  output reg m_axi_arlock;
  output reg [3:0] m_axi_arcache;
  output reg [2:0] m_axi_arprot;
  output reg [3:0] m_axi_arqos;
  input wire m_axi_rvalid;
  output reg m_axi_rready;
  input wire [ID_W-1:0] m_axi_rid;
  input wire [DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  output reg pq_wr_valid;
  input wire pq_wr_ready;
  output reg [AZD_BEAT_W-1:0] pq_wr_data;
  output reg [N_W-1:0] pq_wr_words;
  output reg pq_wr_last;

  integer i;

  // request buffer
  wire [N_W-1:0] cp_avail;
  // the parser counts beats from the header, the end flags and the words past one data beat
  // serve the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AZD_BEAT_WORDS-1:0] cp_head_eop;
  wire [AZD_BEAT_W-1:0] cp_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N_W-1:0] cp_pop;

  azd_proto_rxbuf #(
      .CHANNEL(AZD_CH_AXI_REQ),
      .ROWS(REQ_ROWS)
  ) u_req_buf (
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
      .cw_seg_err(cw_seg_err),
      .cw_abort(cw_abort),
      .pb_room(cpl_room),
      .pb_words(cpl_req_words),
      .pb_rd_avail(cp_avail),
      .pb_rd_data(cp_head),
      .pb_rd_eop(cp_head_eop),
      .pb_rd_pop(cp_pop),
      .pb_flush(lm_peer_reset),
      .pb_tag({AZD_HDR_TAG_W{1'b0}})
  );

  // a new generation of the far requester ends every request of the old one that is not issued,
  // as a peer reset does, but the link stream goes on, so the open packet is read and dropped
  reg [AZD_HDR_GEN_W-1:0] cp_far_gen_q;
  wire cp_gen_new = (rr_far_gen != cp_far_gen_q);
  wire cp_fence = lm_peer_reset || cp_gen_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cp_far_gen_q <= {AZD_HDR_GEN_W{1'b0}};
    else cp_far_gen_q <= rr_far_gen;
  end

  // while the receiver holds a new generation or epoch back nothing more of the old one is
  // presented, and its first cycle empties the queues as a fence does; the receiver takes it only
  // once no address and no W beat with strobes is left unaccepted on m_axi
  reg  cp_pend_q;
  wire cp_cut = cp_fence || (rr_fence_pend && !cp_pend_q);
  wire cp_stop = cp_fence || rr_fence_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cp_pend_q <= 1'b0;
    else cp_pend_q <= rr_fence_pend;
  end

  assign cpl_quiet = (!m_axi_awvalid || m_axi_awready) && (!m_axi_arvalid || m_axi_arready) &&
      (!m_axi_wvalid || m_axi_wready || (m_axi_wstrb == {STRB_W{1'b0}}));

  // parser: a header and address, or one write data beat, per cycle
  reg cp_in_data;
  reg cp_drop;
  reg [LEN_W:0] cp_beats_left;
  reg [RQ_PTR_W:0] rq_count;
  reg [WF_PTR_W:0] wf_count;

  wire [AZD_WORD_W-1:0] cp_hdr = cp_head[0+:AZD_WORD_W];
  wire [ADDR_W-1:0] cp_addr = cp_head[AZD_WORD_W+:ADDR_W];
  wire cp_take_hdr = !cp_in_data && (cp_avail >= 5'd2) &&
      (rq_count < RQ_DEPTH[RQ_PTR_W:0]) && !cp_stop;
  wire cp_take_beat = cp_in_data && (cp_avail >= BEAT_WORDS[N_W-1:0]) &&
      (cp_drop || (wf_count < WF_DEPTH[WF_PTR_W:0])) &&
      !cp_stop;
  wire cp_hdr_write = cp_hdr[HDR_WRITE];

  // a request meant for an earlier epoch of this side, sent in an earlier epoch of the far side,
  // or packed before the far requester's last failure, is read and dropped with its data beats
  wire cp_hdr_stale = (cp_hdr[AZD_HDR_EPOCH_LO+:AZD_HDR_EPOCH_W] != lm_epoch) ||
      (cp_hdr[AZD_HDR_TAG_LO+AZD_HDR_GEN_W+:AZD_HDR_EPOCH_W] != lm_peer_epoch) ||
      (cp_hdr[AZD_HDR_TAG_LO+:AZD_HDR_GEN_W] != rr_far_gen);
  wire cp_push_hdr = cp_take_hdr && !cp_hdr_stale;
  wire cp_push_beat = cp_take_beat && !cp_drop;
  wire cp_beat_last = (cp_beats_left == 1);

  assign cp_pop = cp_take_hdr ? 5'd2 : (cp_take_beat ? BEAT_WORDS[N_W-1:0] : 5'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_in_data <= 1'b0;
      cp_drop <= 1'b0;
      cp_beats_left <= {LEN_W + 1{1'b0}};
    end else if (lm_peer_reset) begin
      cp_in_data <= 1'b0;
      cp_drop <= 1'b0;
      cp_beats_left <= {LEN_W + 1{1'b0}};
    end else if (cp_cut) begin
      cp_drop <= 1'b1;
    end else if (cp_take_hdr) begin
      cp_in_data <= cp_hdr_write;
      cp_drop <= cp_hdr_stale;
      cp_beats_left <= {1'b0, cp_hdr[HDR_LEN+:LEN_W]} + 1'b1;
    end else if (cp_take_beat) begin
      cp_in_data <= !cp_beat_last;
      cp_beats_left <= cp_beats_left - 1'b1;
    end
  end

  // request fifo in link order
  reg [RQ_W-1:0] rq_mem[0:RQ_DEPTH-1];
  reg [RQ_PTR_W-1:0] rq_rd;
  reg [RQ_PTR_W-1:0] rq_wr;
  reg [RQ_W-1:0] rq_new;

  always @* begin
    rq_new = {RQ_W{1'b0}};
    rq_new[RQ_WRITE] = cp_hdr[HDR_WRITE];
    rq_new[RQ_ID+:ID_W] = cp_hdr[HDR_ID+:ID_W];
    rq_new[RQ_LEN+:LEN_W] = cp_hdr[HDR_LEN+:LEN_W];
    rq_new[RQ_SIZE+:3] = cp_hdr[HDR_SIZE+:3];
    rq_new[RQ_BURST+:2] = cp_hdr[HDR_BURST+:2];
    rq_new[RQ_LOCK] = cp_hdr[HDR_LOCK];
    rq_new[RQ_CACHE+:4] = cp_hdr[HDR_CACHE+:4];
    rq_new[RQ_PROT+:3] = cp_hdr[HDR_PROT+:3];
    rq_new[RQ_QOS+:4] = cp_hdr[HDR_QOS+:4];
    rq_new[RQ_ECHO+:ECHO_W] = cp_hdr[HDR_ECHO+:ECHO_W];
    rq_new[RQ_ADDR+:ADDR_W] = cp_addr;
  end

  wire [RQ_W-1:0] rq_head = rq_mem[rq_rd];
  wire rq_head_write = rq_head[RQ_WRITE];
  reg [OUT_W-1:0] tr_count;

  // issue: the head goes to AW or AR once its register is free, within the outstanding limit
  wire is_aw_free = !m_axi_awvalid || m_axi_awready;
  wire is_ar_free = !m_axi_arvalid || m_axi_arready;
  wire is_go = (rq_count != 0) && (tr_count < SLOTS[OUT_W-1:0]) && !cp_stop &&
      (rq_head_write ? is_aw_free : is_ar_free);
  wire is_aw = is_go && rq_head_write;
  wire is_ar = is_go && !rq_head_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_rd <= {RQ_PTR_W{1'b0}};
      rq_wr <= {RQ_PTR_W{1'b0}};
      rq_count <= {RQ_PTR_W + 1{1'b0}};
    end else if (cp_cut) begin
      rq_rd <= {RQ_PTR_W{1'b0}};
      rq_wr <= {RQ_PTR_W{1'b0}};
      rq_count <= {RQ_PTR_W + 1{1'b0}};
    end else begin
      if (cp_push_hdr) rq_wr <= rq_wr + 1'b1;
      if (is_go) rq_rd <= rq_rd + 1'b1;
      rq_count <= rq_count + {{RQ_PTR_W{1'b0}}, cp_push_hdr} - {{RQ_PTR_W{1'b0}}, is_go};
    end
  end

  always @(posedge clk) begin
    if (cp_push_hdr) rq_mem[rq_wr] <= rq_new;
  end

  // address channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awid <= {ID_W{1'b0}};
      m_axi_awaddr <= {ADDR_W{1'b0}};
      m_axi_awlen <= {LEN_W{1'b0}};
      m_axi_awsize <= 3'd0;
      m_axi_awburst <= 2'd0;
      m_axi_awlock <= 1'b0;
      m_axi_awcache <= 4'd0;
      m_axi_awprot <= 3'd0;
      m_axi_awqos <= 4'd0;
      m_axi_arvalid <= 1'b0;
      m_axi_arid <= {ID_W{1'b0}};
      m_axi_araddr <= {ADDR_W{1'b0}};
      m_axi_arlen <= {LEN_W{1'b0}};
      m_axi_arsize <= 3'd0;
      m_axi_arburst <= 2'd0;
      m_axi_arlock <= 1'b0;
      m_axi_arcache <= 4'd0;
      m_axi_arprot <= 3'd0;
      m_axi_arqos <= 4'd0;
    end else begin
      if (is_aw) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awid <= rq_head[RQ_ID+:ID_W];
        m_axi_awaddr <= rq_head[RQ_ADDR+:ADDR_W];
        m_axi_awlen <= rq_head[RQ_LEN+:LEN_W];
        m_axi_awsize <= rq_head[RQ_SIZE+:3];
        m_axi_awburst <= rq_head[RQ_BURST+:2];
        m_axi_awlock <= rq_head[RQ_LOCK];
        m_axi_awcache <= rq_head[RQ_CACHE+:4];
        m_axi_awprot <= rq_head[RQ_PROT+:3];
        m_axi_awqos <= rq_head[RQ_QOS+:4];
      end else if (m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
      if (is_ar) begin
        m_axi_arvalid <= 1'b1;
        m_axi_arid <= rq_head[RQ_ID+:ID_W];
        m_axi_araddr <= rq_head[RQ_ADDR+:ADDR_W];
        m_axi_arlen <= rq_head[RQ_LEN+:LEN_W];
        m_axi_arsize <= rq_head[RQ_SIZE+:3];
        m_axi_arburst <= rq_head[RQ_BURST+:2];
        m_axi_arlock <= rq_head[RQ_LOCK];
        m_axi_arcache <= rq_head[RQ_CACHE+:4];
        m_axi_arprot <= rq_head[RQ_PROT+:3];
        m_axi_arqos <= rq_head[RQ_QOS+:4];
      end else if (m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
    end
  end

  // write data fifo
  reg [WF_W-1:0] wf_mem[0:WF_DEPTH-1];
  reg [WF_PTR_W-1:0] wf_rd;
  reg [WF_PTR_W-1:0] wf_wr;
  wire [WF_W-1:0] wf_new = {cp_head[DATA_WORDS*AZD_WORD_W+:STRB_W], cp_head[0+:DATA_W]};
  wire [WF_W-1:0] wf_head = wf_mem[wf_rd];
  wire wf_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wf_rd <= {WF_PTR_W{1'b0}};
      wf_wr <= {WF_PTR_W{1'b0}};
      wf_count <= {WF_PTR_W + 1{1'b0}};
    end else if (cp_cut) begin
      wf_rd <= {WF_PTR_W{1'b0}};
      wf_wr <= {WF_PTR_W{1'b0}};
      wf_count <= {WF_PTR_W + 1{1'b0}};
    end else begin
      if (cp_push_beat) wf_wr <= wf_wr + 1'b1;
      if (wf_pop) wf_rd <= wf_rd + 1'b1;
      wf_count <= wf_count + {{WF_PTR_W{1'b0}}, cp_push_beat} - {{WF_PTR_W{1'b0}}, wf_pop};
    end
  end

  always @(posedge clk) begin
    if (cp_push_beat) wf_mem[wf_wr] <= wf_new;
  end

  // lengths of issued writes whose data is not all sent, in issue order
  reg [LEN_W-1:0] wl_mem[0:SLOTS-1];
  reg [SLOT_W-1:0] wl_rd;
  reg [SLOT_W-1:0] wl_wr;
  reg [OUT_W-1:0] wl_count;
  reg [OUT_W-1:0] wl_zero;
  reg [LEN_W-1:0] wl_beat;

  // data of a write may leave once its address is issued, so a memory that waits for WVALID before
  // AWREADY never deadlocks; after a fence the writes already issued finish with empty strobes
  wire wl_head_len_last = (wl_beat == wl_mem[wl_rd]);
  wire wd_zero = (wl_zero != 0);
  wire wd_ready = (wl_count != 0) && (wd_zero || (wf_count != 0));
  wire wd_load = (!m_axi_wvalid || m_axi_wready) && wd_ready && !cp_cut;
  wire wd_done = wd_load && wl_head_len_last;
  assign wf_pop = wd_load && !wd_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      m_axi_wdata <= {DATA_W{1'b0}};
      m_axi_wstrb <= {STRB_W{1'b0}};
      m_axi_wlast <= 1'b0;
      wl_rd <= {SLOT_W{1'b0}};
      wl_wr <= {SLOT_W{1'b0}};
      wl_count <= {OUT_W{1'b0}};
      wl_zero <= {OUT_W{1'b0}};
      wl_beat <= {LEN_W{1'b0}};
    end else begin
      if (wd_load) begin
        m_axi_wvalid <= 1'b1;
        m_axi_wdata  <= wd_zero ? {DATA_W{1'b0}} : wf_head[WF_DATA+:DATA_W];
        m_axi_wstrb  <= wd_zero ? {STRB_W{1'b0}} : wf_head[WF_STRB+:STRB_W];
        m_axi_wlast  <= wl_head_len_last;
      end else if (m_axi_wready) begin
        m_axi_wvalid <= 1'b0;
      end

      if (is_aw) wl_wr <= wl_wr + 1'b1;
      if (wd_done) wl_rd <= wl_rd + 1'b1;
      wl_count <= wl_count + {{SLOT_W{1'b0}}, is_aw} - {{SLOT_W{1'b0}}, wd_done};
      if (wd_load) wl_beat <= wl_head_len_last ? {LEN_W{1'b0}} : wl_beat + 1'b1;
      if (cp_cut) wl_zero <= wl_count;
      else if (wd_done && wd_zero) wl_zero <= wl_zero - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (is_aw) wl_mem[wl_wr] <= rq_head[RQ_LEN+:LEN_W];
  end

  // response capture, two entries each so that the ready outputs come from flops
  reg [BC_W-1:0] bc_mem[0:1];
  reg bc_rd;
  reg bc_wr;
  reg [1:0] bc_count;
  reg [RC_W-1:0] rc_mem[0:1];
  reg rc_rd;
  reg rc_wr;
  reg [1:0] rc_count;
  wire bc_push = m_axi_bvalid && m_axi_bready;
  wire rc_push = m_axi_rvalid && m_axi_rready;
  wire bc_pop;
  wire rc_pop;
  wire [1:0] bc_count_next = bc_count + {1'b0, bc_push} - {1'b0, bc_pop};
  wire [1:0] rc_count_next = rc_count + {1'b0, rc_push} - {1'b0, rc_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_rd <= 1'b0;
      bc_wr <= 1'b0;
      bc_count <= 2'd0;
      rc_rd <= 1'b0;
      rc_wr <= 1'b0;
      rc_count <= 2'd0;
      m_axi_bready <= 1'b0;
      m_axi_rready <= 1'b0;
    end else begin
      if (bc_push) bc_wr <= !bc_wr;
      if (bc_pop) bc_rd <= !bc_rd;
      bc_count <= bc_count_next;
      if (rc_push) rc_wr <= !rc_wr;
      if (rc_pop) rc_rd <= !rc_rd;
      rc_count <= rc_count_next;
      m_axi_bready <= (bc_count_next != 2'd2);
      m_axi_rready <= (rc_count_next != 2'd2);
    end
  end

  always @(posedge clk) begin
    if (bc_push) bc_mem[bc_wr] <= {m_axi_bresp, m_axi_bid};
    if (rc_push) rc_mem[rc_wr] <= {m_axi_rlast, m_axi_rresp, m_axi_rdata, m_axi_rid};
  end

  wire [BC_W-1:0] bc_head = bc_mem[bc_rd];
  wire [RC_W-1:0] rc_head = rc_mem[rc_rd];
  wire [ID_W-1:0] bc_id = bc_head[0+:ID_W];
  wire [1:0] bc_resp = bc_head[ID_W+:2];
  wire [ID_W-1:0] rc_id = rc_head[0+:ID_W];
  wire [DATA_W-1:0] rc_data = rc_head[ID_W+:DATA_W];
  wire [1:0] rc_resp = rc_head[ID_W+DATA_W+:2];
  wire rc_last = rc_head[ID_W+DATA_W+2];

  // transaction slots and per-ID lists
  reg [SLOTS-1:0] tr_valid;
  reg [SLOTS-1:0] tr_stale;
  reg [LEN_W-1:0] tr_len[0:SLOTS-1];
  reg [ECHO_W-1:0] tr_echo[0:SLOTS-1];
  reg [OFFSET_W-1:0] tr_beat[0:SLOTS-1];
  reg [SLOT_W-1:0] tr_next[0:SLOTS-1];
  reg [LISTS-1:0] ls_busy;
  reg [SLOT_W-1:0] ls_head[0:LISTS-1];
  reg [SLOT_W-1:0] ls_tail[0:LISTS-1];

  reg [SLOT_W-1:0] tr_free;
  always @* begin
    tr_free = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) if (!tr_valid[i]) tr_free = i[SLOT_W-1:0];
  end

  wire [LIST_W-1:0] is_list = {rq_head_write, rq_head[RQ_ID+:ID_W]};
  wire [LIST_W-1:0] bl_list = {1'b1, bc_id};
  wire [LIST_W-1:0] rl_list = {1'b0, rc_id};
  wire [SLOT_W-1:0] bl_slot = ls_head[bl_list];
  wire [SLOT_W-1:0] rl_slot = ls_head[rl_list];
  wire bl_stale = tr_stale[bl_slot];
  wire rl_stale = tr_stale[rl_slot];
  wire [LEN_W-1:0] rl_len = tr_len[rl_slot];
  wire [ECHO_W-1:0] rl_echo = tr_echo[rl_slot];
  wire [ECHO_W-1:0] bl_echo = tr_echo[bl_slot];

  // responses to the transmit queue; a read packet is never broken by a write response, and
  // one already started is finished after a fence, because the queue cannot drop half a
  // packet and the far requester discards it by its tag
  reg rs_open;
  wire bc_have = (bc_count != 0);
  wire rc_have = (rc_count != 0);
  wire rs_b_want = bc_have && !bl_stale;
  wire rs_send_ok = pq_wr_ready && !cp_fence;
  wire rs_b_send = rs_b_want && rs_send_ok && !rs_open;

  // a beat waits for the next one unless it ends its read, since only the next beat's ID
  // tells whether the packet ends with it
  wire [ID_W-1:0] rc_second_id = rc_mem[!rc_rd][0+:ID_W];
  wire rc_next_v = (rc_count == 2'd2) || rc_push;
  wire [ID_W-1:0] rc_next_id = (rc_count == 2'd2) ? rc_second_id : m_axi_rid;
  wire rs_r_end = rc_last || (rc_next_id != rc_id);
  wire rs_r_known = rc_last || rc_next_v;
  wire rs_r_go = rc_have && rs_r_known && rs_send_ok && (rs_open || (!rl_stale && !rs_b_want));
  assign bc_pop = (bc_have && bl_stale) || rs_b_send;
  assign rc_pop = (rc_have && rl_stale && !rs_open) || rs_r_go;
  wire bl_done = bc_pop;
  wire rl_done = rc_pop && rc_last;

  // the header of a further packet of a read stands in for the response word of its first beat
  wire [OFFSET_W-1:0] rl_offset = tr_beat[rl_slot];
  wire rs_r_first = (rl_offset == {OFFSET_W{1'b0}});
  wire [AZD_WORD_W-1:0] rs_rsp_word = {{AZD_WORD_W - 3{1'b0}}, rs_r_end, rc_resp};
  reg [AZD_WORD_W-1:0] rs_r_hdr;

  always @* begin
    rs_r_hdr = {AZD_WORD_W{1'b0}};
    rs_r_hdr[HDR_ID+:ID_W] = rc_id;
    rs_r_hdr[HDR_LEN+:LEN_W] = rl_len;
    rs_r_hdr[HDR_ECHO+:ECHO_W] = rl_echo;
    rs_r_hdr[HDR_OFFSET+:OFFSET_W] = rl_offset;
    if (!rs_r_first) rs_r_hdr[2:0] = rs_rsp_word[2:0];
  end

  always @* begin
    pq_wr_valid = 1'b0;
    pq_wr_data  = {AZD_BEAT_W{1'b0}};
    pq_wr_words = {N_W{1'b0}};
    pq_wr_last  = 1'b0;
    if (rs_r_go) begin
      pq_wr_valid = 1'b1;
      pq_wr_last  = rs_r_end;
      if (rs_open) begin
        pq_wr_data[0+:DATA_W] = rc_data;
        pq_wr_data[DATA_W+:AZD_WORD_W] = rs_rsp_word;
        pq_wr_words = BEAT_WORDS[N_W-1:0];
      end else if (!rs_r_first) begin
        pq_wr_data[0+:AZD_WORD_W] = rs_r_hdr;
        pq_wr_data[AZD_WORD_W+:DATA_W] = rc_data;
        pq_wr_words = BEAT_WORDS[N_W-1:0];
      end else begin
        pq_wr_data[0+:AZD_WORD_W] = rs_r_hdr;
        pq_wr_data[AZD_WORD_W+:DATA_W] = rc_data;
        pq_wr_data[AZD_WORD_W+DATA_W+:AZD_WORD_W] = rs_rsp_word;
        pq_wr_words = BEAT_WORDS[N_W-1:0] + 1'b1;
      end
    end else if (rs_b_send) begin
      pq_wr_valid = 1'b1;
      pq_wr_last = 1'b1;
      pq_wr_data[HDR_WRITE] = 1'b1;
      pq_wr_data[HDR_ID+:ID_W] = bc_id;
      pq_wr_data[HDR_ECHO+:ECHO_W] = bl_echo;
      pq_wr_data[1:0] = bc_resp;
      pq_wr_words = 5'd1;
    end
  end

  // slot and list bookkeeping
  wire [SLOT_W-1:0] is_tail = ls_tail[is_list];
  wire is_after_b = bl_done && (bl_list == is_list) && (ls_tail[bl_list] == bl_slot);
  wire is_after_r = rl_done && (rl_list == is_list) && (ls_tail[rl_list] == rl_slot);
  wire is_empty = !ls_busy[is_list] || is_after_b || is_after_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_valid <= {SLOTS{1'b0}};
      tr_stale <= {SLOTS{1'b0}};
      ls_busy  <= {LISTS{1'b0}};
      tr_count <= {OUT_W{1'b0}};
      rs_open  <= 1'b0;
    end else begin
      tr_count <= tr_count + {{SLOT_W{1'b0}}, is_go} - {{SLOT_W{1'b0}}, bl_done} -
          {{SLOT_W{1'b0}}, rl_done};
      if (rs_r_go) rs_open <= !rs_r_end;
      if (cp_fence) tr_stale <= tr_valid;
      if (bl_done) begin
        tr_valid[bl_slot] <= 1'b0;
        if (ls_tail[bl_list] == bl_slot) ls_busy[bl_list] <= 1'b0;
      end
      if (rl_done) begin
        tr_valid[rl_slot] <= 1'b0;
        if (ls_tail[rl_list] == rl_slot) ls_busy[rl_list] <= 1'b0;
      end
      if (is_go) begin
        tr_valid[tr_free] <= 1'b1;
        tr_stale[tr_free] <= 1'b0;
        ls_busy[is_list]  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rs_r_go) tr_beat[rl_slot] <= rl_offset + 1'b1;
    if (bl_done && (ls_tail[bl_list] != bl_slot)) ls_head[bl_list] <= tr_next[bl_slot];
    if (rl_done && (ls_tail[rl_list] != rl_slot)) ls_head[rl_list] <= tr_next[rl_slot];
    if (is_go) begin
      tr_len[tr_free]  <= rq_head[RQ_LEN+:LEN_W];
      tr_echo[tr_free] <= rq_head[RQ_ECHO+:ECHO_W];
      tr_beat[tr_free] <= {OFFSET_W{1'b0}};
      ls_tail[is_list] <= tr_free;
      if (is_empty) ls_head[is_list] <= tr_free;
      else tr_next[is_tail] <= tr_free;
    end
  end

endmodule
