module azd_axi_req_rsp (
    clk,
    rst_n,
    acc_aw,
    acc_aw_id,
    acc_aw_ws,
    acc_ar,
    acc_ar_id,
    acc_ar_len,
    ev_fail,
    ev_peer,
    lm_link_fail,
    pk_wr_done,
    rs_tag,
    pb_rd_avail,
    pb_rd_data,
    pb_rd_pop,
    rs_release,
    rs_ring_used,
    rs_b_done,
    rs_r_done,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  `include "azd_axi_pkt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ID_W = AZD_AXI_ID_W;
  localparam integer IDS = 1 << ID_W;
  localparam integer LEN_W = AZD_AXI_LEN_W;
  localparam integer RING = 64;
  localparam integer RING_W = 6;
  localparam integer SEQ_W = 7;
  localparam integer BEATS_W = LEN_W + 1;
  localparam integer NW_W = 5;
  localparam integer RDATA_W = AZD_AXI_DATA_W;
  localparam integer R_W = RDATA_W + ID_W + 2 + 1;
  localparam integer B_W = ID_W + 2;
  localparam [NW_W-1:0] POP_HDR = 5'd1;
  localparam [NW_W-1:0] POP_BEAT = AZD_PKT_BEAT_WORDS[NW_W-1:0];

  localparam [1:0] WK_IDLE = 2'd0;
  localparam [1:0] WK_WAIT = 2'd1;
  localparam [1:0] WK_RUN = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire acc_aw;
  input wire [ID_W-1:0] acc_aw_id;
  input wire [SEQ_W-1:0] acc_aw_ws;
  input wire acc_ar;
  input wire [ID_W-1:0] acc_ar_id;
  input wire [LEN_W-1:0] acc_ar_len;
  input wire ev_fail;
  input wire ev_peer;
  input wire lm_link_fail;
  input wire [SEQ_W-1:0] pk_wr_done;
  input wire [AZD_HDR_TAG_W-1:0] rs_tag;
  input wire [NW_W-1:0] pb_rd_avail;
  // a read beat takes at most the first ten words, so the rest of the head is not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AZD_BEAT_W-1:0] pb_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [NW_W-1:0] pb_rd_pop;
  output wire [NW_W-1:0] rs_release;
  output wire [RING_W:0] rs_ring_used;
  output wire rs_b_done;
  output wire rs_r_done;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  output wire [ID_W-1:0] s_axi_bid;
  output wire [1:0] s_axi_bresp;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  output wire [ID_W-1:0] s_axi_rid;
  output wire [RDATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rlast;

  integer i;

  // output queues, two entries each, so that no pop depends on a ready input
  reg [R_W-1:0] rq_mem_q[0:1];
  reg [LEN_W-1:0] rq_idx_q[0:1];
  reg rq_wp_q;
  reg rq_rp_q;
  reg [1:0] rq_cnt_q;
  reg [B_W-1:0] bq_mem_q[0:1];
  reg bq_wp_q;
  reg bq_rp_q;
  reg [1:0] bq_cnt_q;

  wire rq_room = rq_cnt_q != 2'd2;
  wire bq_room = bq_cnt_q != 2'd2;
  wire [R_W-1:0] rq_head = rq_mem_q[rq_rp_q];
  wire [B_W-1:0] bq_head = bq_mem_q[bq_rp_q];

  assign s_axi_rvalid = rq_cnt_q != 2'd0;
  assign s_axi_rdata = rq_head[R_W-1-:RDATA_W];
  assign s_axi_rid = rq_head[3+:ID_W];
  assign s_axi_rresp = rq_head[2:1];
  assign s_axi_rlast = rq_head[0];
  assign s_axi_bvalid = bq_cnt_q != 2'd0;
  assign s_axi_bid = bq_head[2+:ID_W];
  assign s_axi_bresp = bq_head[1:0];

  wire rs_b_hs = s_axi_bvalid & s_axi_bready;
  wire rs_r_hs = s_axi_rvalid & s_axi_rready;
  assign rs_b_done = rs_b_hs;
  assign rs_r_done = rs_r_hs & s_axi_rlast;

  // per-ID issue and completion counts, in request order within reads and within writes
  reg [SEQ_W-1:0] iss_w_q [0:IDS-1];
  reg [SEQ_W-1:0] iss_r_q [0:IDS-1];
  reg [SEQ_W-1:0] done_w_q[0:IDS-1];
  reg [SEQ_W-1:0] done_r_q[0:IDS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < IDS; i = i + 1) begin
        iss_w_q[i]  <= {SEQ_W{1'b0}};
        iss_r_q[i]  <= {SEQ_W{1'b0}};
        done_w_q[i] <= {SEQ_W{1'b0}};
        done_r_q[i] <= {SEQ_W{1'b0}};
      end
    end else begin
      if (acc_aw) iss_w_q[acc_aw_id] <= iss_w_q[acc_aw_id] + 1'b1;
      if (acc_ar) iss_r_q[acc_ar_id] <= iss_r_q[acc_ar_id] + 1'b1;
      if (rs_b_hs) done_w_q[s_axi_bid] <= done_w_q[s_axi_bid] + 1'b1;
      if (rs_r_hs && s_axi_rlast) done_r_q[s_axi_rid] <= done_r_q[s_axi_rid] + 1'b1;
    end
  end

  // acceptance-order ring of transactions, kept for the error walk
  reg ring_wr_q[0:RING-1];
  reg [ID_W-1:0] ring_id_q[0:RING-1];
  reg [SEQ_W-1:0] ring_seq_q[0:RING-1];
  reg [LEN_W-1:0] ring_len_q[0:RING-1];
  reg [SEQ_W-1:0] ring_ws_q[0:RING-1];
  reg [RING_W:0] ring_head_q;
  reg [RING_W:0] ring_tail_q;
  wire [RING_W-1:0] ring_tail_1 = ring_tail_q[RING_W-1:0] + 1'b1;
  wire [RING_W:0] ring_tail_d = ring_tail_q + {{RING_W{1'b0}}, acc_aw} + {{RING_W{1'b0}}, acc_ar};
  wire [RING_W-1:0] ring_ar_slot = acc_aw ? ring_tail_1 : ring_tail_q[RING_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < RING; i = i + 1) begin
        ring_wr_q[i]  <= 1'b0;
        ring_id_q[i]  <= {ID_W{1'b0}};
        ring_seq_q[i] <= {SEQ_W{1'b0}};
        ring_len_q[i] <= {LEN_W{1'b0}};
        ring_ws_q[i]  <= {SEQ_W{1'b0}};
      end
    end else begin
      if (acc_aw) begin
        ring_wr_q[ring_tail_q[RING_W-1:0]]  <= 1'b1;
        ring_id_q[ring_tail_q[RING_W-1:0]]  <= acc_aw_id;
        ring_seq_q[ring_tail_q[RING_W-1:0]] <= iss_w_q[acc_aw_id];
        ring_len_q[ring_tail_q[RING_W-1:0]] <= {LEN_W{1'b0}};
        ring_ws_q[ring_tail_q[RING_W-1:0]]  <= acc_aw_ws;
      end
      if (acc_ar) begin
        ring_wr_q[ring_ar_slot]  <= 1'b0;
        ring_id_q[ring_ar_slot]  <= acc_ar_id;
        ring_seq_q[ring_ar_slot] <= iss_r_q[acc_ar_id];
        ring_len_q[ring_ar_slot] <= acc_ar_len;
        ring_ws_q[ring_ar_slot]  <= {SEQ_W{1'b0}};
      end
    end
  end

  // an entry is still open while its sequence number has not been passed by the completions
  // of its ID; a completed entry lags by at most the ring size, so bit 6 of the distance decides
  function entry_open;
    input [SEQ_W-1:0] seq;
    input [SEQ_W-1:0] done;
    reg [SEQ_W-1:0] distance;
    begin
      distance   = seq - done;
      entry_open = ~distance[SEQ_W-1];
    end
  endfunction

  // error walk state
  reg [1:0] wk_state_q;
  reg [RING_W:0] wk_ptr_q;
  reg [RING_W:0] wk_end_q;

  // retire the oldest entry once it has completed
  wire [RING_W-1:0] rh = ring_head_q[RING_W-1:0];
  wire [SEQ_W-1:0] rh_done = ring_wr_q[rh] ? done_w_q[ring_id_q[rh]] : done_r_q[ring_id_q[rh]];
  wire rh_open = entry_open(ring_seq_q[rh], rh_done);
  wire rh_walk = (wk_state_q != WK_IDLE) && (ring_head_q == wk_ptr_q);
  wire ring_retire = (ring_head_q != ring_tail_q) && !rh_open && !rh_walk;
  wire [RING_W:0] ring_head_d = ring_head_q + {{RING_W{1'b0}}, ring_retire};

  assign rs_ring_used = ring_tail_q - ring_head_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q <= {(RING_W + 1) {1'b0}};
      ring_tail_q <= {(RING_W + 1) {1'b0}};
    end else begin
      ring_head_q <= ring_head_d;
      ring_tail_q <= ring_tail_d;
    end
  end

  // response parser
  localparam [0:0] PS_HDR = 1'b0;
  localparam [0:0] PS_DATA = 1'b1;
  localparam [NW_W-1:0] POP_OPEN = POP_BEAT + POP_HDR;

  reg p_state_q;
  reg [BEATS_W-1:0] p_left_q;
  reg p_live_q;
  reg p_rel_q;
  reg [ID_W-1:0] p_id_q;
  reg [1:0] p_hold_q;

  wire [AZD_WORD_W-1:0] p_hdr = pb_rd_data[AZD_WORD_W-1:0];
  wire p_hdr_write = p_hdr[AZD_HDR_WRITE];
  wire [ID_W-1:0] p_hdr_id = p_hdr[AZD_HDR_ID_LO+:ID_W];
  wire [LEN_W-1:0] p_hdr_len = p_hdr[AZD_HDR_LEN_LO+:LEN_W];
  wire [LEN_W-1:0] p_hdr_offset = p_hdr[AZD_HDR_OFFSET_LO+:AZD_HDR_OFFSET_W];
  wire [1:0] p_hdr_resp = p_hdr[AZD_HDR_RESP_LO+:2];
  wire [AZD_HDR_TAG_W-1:0] p_hdr_tag = p_hdr[AZD_HDR_TAG_LO+:AZD_HDR_TAG_W];
  // tag 0 is never sent, and a response that carries it is taken as current
  wire p_hdr_untagged = p_hdr_tag == {AZD_HDR_TAG_W{1'b0}};
  wire p_hdr_live = p_hdr_untagged || (p_hdr_tag == rs_tag);
  // responses to requests of an earlier own epoch had no reservation in this buffer
  wire p_hdr_rel = p_hdr_untagged ||
      (p_hdr_tag[AZD_HDR_GEN_W+:AZD_HDR_EPOCH_W] == rs_tag[AZD_HDR_GEN_W+:AZD_HDR_EPOCH_W]);

  // a read packet with offset 0 opens the read, and its header is taken with the first beat;
  // the header of a later packet stands in for the response word of its first beat
  wire p_at_hdr = (p_state_q == PS_HDR);
  wire p_hdr_first = (p_hdr_offset == {LEN_W{1'b0}});
  wire [NW_W-1:0] p_r_words = (p_at_hdr && p_hdr_first) ? POP_OPEN : POP_BEAT;
  wire [AZD_WORD_W-1:0] p_rsp_word = !p_at_hdr ? pb_rd_data[AZD_PKT_DATA_WORDS*AZD_WORD_W+:AZD_WORD_W] :
      p_hdr_first ? pb_rd_data[(AZD_PKT_DATA_WORDS+1)*AZD_WORD_W+:AZD_WORD_W] : p_hdr;
  wire [RDATA_W-1:0] p_beat_data = p_at_hdr ? pb_rd_data[AZD_WORD_W+:RDATA_W] : pb_rd_data[0+:RDATA_W];
  wire [1:0] p_beat_resp = p_rsp_word[AZD_RSP_RESP_LO+:2];
  wire p_beat_end = p_rsp_word[AZD_RSP_END];
  wire [BEATS_W-1:0] p_beat_left = p_at_hdr ? {1'b0, p_hdr_len} + 1'b1 - {1'b0, p_hdr_offset} : p_left_q;
  wire p_beat_rlast = (p_beat_left == {{(BEATS_W - 1) {1'b0}}, 1'b1});
  wire p_beat_live = p_at_hdr ? p_hdr_live : p_live_q;
  wire [ID_W-1:0] p_beat_id = p_at_hdr ? p_hdr_id : p_id_q;

  // live responses wait while the error walk owns the response channels
  wire p_block = ev_fail || (wk_state_q != WK_IDLE);
  wire p_go = (p_hold_q == 2'd0) && !ev_peer;
  wire p_hdr_v = p_go && p_at_hdr && (pb_rd_avail != {NW_W{1'b0}});
  wire p_beat_v = p_go && !(p_at_hdr && p_hdr_write) && (pb_rd_avail >= p_r_words);

  wire p_b_take = p_hdr_v && p_hdr_write && (!p_hdr_live || (!p_block && bq_room));
  wire p_d_take = p_beat_v && (!p_beat_live || (!p_block && rq_room));
  wire p_r_take = p_d_take && p_at_hdr;
  wire p_push_b = p_b_take && p_hdr_live;
  wire p_push_r = p_d_take && p_beat_live;

  always @* begin
    pb_rd_pop = {NW_W{1'b0}};
    if (p_b_take) pb_rd_pop = POP_HDR;
    else if (p_d_take) pb_rd_pop = p_r_words;
  end

  assign rs_release = ((p_b_take || p_r_take) ? p_hdr_rel : p_rel_q) ? pb_rd_pop : {NW_W{1'b0}};

  // a failure drops the rest of the packet being read; the error walk answers its read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_state_q <= PS_HDR;
      p_left_q <= {BEATS_W{1'b0}};
      p_live_q <= 1'b0;
      p_rel_q <= 1'b0;
      p_id_q <= {ID_W{1'b0}};
      p_hold_q <= 2'd0;
    end else begin
      if (ev_peer) p_state_q <= PS_HDR;
      else if (p_d_take) p_state_q <= (p_beat_rlast || p_beat_end) ? PS_HDR : PS_DATA;
      if (p_d_take) p_left_q <= p_beat_left - 1'b1;
      if (p_r_take) begin
        p_live_q <= p_hdr_live && !ev_fail;
        p_rel_q  <= p_hdr_rel;
        p_id_q   <= p_hdr_id;
      end else if (ev_fail) begin
        p_live_q <= 1'b0;
      end
      if (ev_peer) p_hold_q <= 2'd2;
      else if (p_hold_q != 2'd0) p_hold_q <= p_hold_q - 1'b1;
    end
  end

  // beats returned of the read at the head of each ID, for the error walk
  reg [LEN_W-1:0] r_beats_q[0:IDS-1];

  // error walk over the transactions open at a failure, and those taken while failed
  wire [RING_W-1:0] wp = wk_ptr_q[RING_W-1:0];
  wire wk_wr = ring_wr_q[wp];
  wire [ID_W-1:0] wk_id = ring_id_q[wp];
  wire [LEN_W-1:0] wk_len = ring_len_q[wp];
  wire [SEQ_W-1:0] wk_done = wk_wr ? done_w_q[wk_id] : done_r_q[wk_id];
  wire wk_open = entry_open(ring_seq_q[wp], wk_done);
  wire [SEQ_W-1:0] wk_ws_dist = ring_ws_q[wp] - pk_wr_done;
  wire wk_data_taken = wk_ws_dist[SEQ_W-1];
  wire wk_run = (wk_state_q == WK_RUN) && (wk_ptr_q != wk_end_q);
  wire wk_skip = wk_run && !wk_open;
  wire wk_push_b = wk_run && wk_open && wk_wr && wk_data_taken && bq_room;
  wire wk_push_r = wk_run && wk_open && !wk_wr && rq_room;
  wire wk_r_last = r_beats_q[wk_id] == wk_len;
  wire wk_adv = wk_skip || wk_push_b || (wk_push_r && wk_r_last);
  wire wk_drained = (rq_cnt_q == 2'd0) && (bq_cnt_q == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_state_q <= WK_IDLE;
      wk_ptr_q   <= {(RING_W + 1) {1'b0}};
      wk_end_q   <= {(RING_W + 1) {1'b0}};
    end else begin
      if (wk_adv) wk_ptr_q <= wk_ptr_q + 1'b1;
      case (wk_state_q)
        WK_WAIT: if (wk_drained) wk_state_q <= WK_RUN;
        WK_RUN:  if ((wk_ptr_q == wk_end_q) && !lm_link_fail) wk_state_q <= WK_IDLE;
        default: ;
      endcase
      if (lm_link_fail && (wk_state_q != WK_IDLE)) wk_end_q <= ring_tail_d;
      if (ev_fail) begin
        wk_end_q <= ring_tail_d;
        if (wk_state_q == WK_IDLE) begin
          wk_state_q <= WK_WAIT;
          wk_ptr_q   <= ring_head_d;
        end else if (wk_state_q == WK_RUN) begin
          wk_state_q <= WK_RUN;
        end
      end
    end
  end

  // a failure takes back the live beat queued behind the one on s_axi, which must stay, and
  // rewinds the beat count of its ID, so that the walk answers that beat with SLVERR
  wire rq_cut = ev_fail && (wk_state_q == WK_IDLE) && (rq_cnt_q == 2'd2);
  wire [ID_W-1:0] rq_tail_id = rq_mem_q[~rq_rp_q][3+:ID_W];

  // read beat and write response sources
  wire rq_push = p_push_r || wk_push_r;
  wire [ID_W-1:0] rq_in_id = p_push_r ? p_beat_id : wk_id;
  wire rq_in_last = p_push_r ? p_beat_rlast : wk_r_last;
  wire [R_W-1:0] rq_in = p_push_r ? {p_beat_data, p_beat_id, p_beat_resp, p_beat_rlast} :
      {{RDATA_W{1'b0}}, wk_id, AZD_RESP_SLVERR, wk_r_last};
  wire bq_push = p_push_b || wk_push_b;
  wire [B_W-1:0] bq_in = p_push_b ? {p_hdr_id, p_hdr_resp} : {wk_id, AZD_RESP_SLVERR};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < IDS; i = i + 1) r_beats_q[i] <= {LEN_W{1'b0}};
    end else if (rq_cut) begin
      r_beats_q[rq_tail_id] <= rq_idx_q[~rq_rp_q];
    end else if (rq_push) begin
      r_beats_q[rq_in_id] <= rq_in_last ? {LEN_W{1'b0}} : r_beats_q[rq_in_id] + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_mem_q[0] <= {R_W{1'b0}};
      rq_mem_q[1] <= {R_W{1'b0}};
      rq_idx_q[0] <= {LEN_W{1'b0}};
      rq_idx_q[1] <= {LEN_W{1'b0}};
      rq_wp_q <= 1'b0;
      rq_rp_q <= 1'b0;
      rq_cnt_q <= 2'd0;
      bq_mem_q[0] <= {B_W{1'b0}};
      bq_mem_q[1] <= {B_W{1'b0}};
      bq_wp_q <= 1'b0;
      bq_rp_q <= 1'b0;
      bq_cnt_q <= 2'd0;
    end else begin
      if (rq_push) begin
        rq_mem_q[rq_wp_q] <= rq_in;
        rq_idx_q[rq_wp_q] <= r_beats_q[rq_in_id];
      end
      if (rq_push || rq_cut) rq_wp_q <= ~rq_wp_q;
      if (rs_r_hs) rq_rp_q <= ~rq_rp_q;
      rq_cnt_q <= rq_cnt_q + {1'b0, rq_push} - {1'b0, rs_r_hs} - {1'b0, rq_cut};
      if (bq_push) begin
        bq_mem_q[bq_wp_q] <= bq_in;
        bq_wp_q <= ~bq_wp_q;
      end
      if (rs_b_hs) bq_rp_q <= ~bq_rp_q;
      bq_cnt_q <= bq_cnt_q + {1'b0, bq_push} - {1'b0, rs_b_hs};
    end
  end

endmodule
