module azd_axi_req_pack (
    clk,
    rst_n,
    aq_w_valid,
    aq_w_hdr,
    aq_w_addr,
    aq_w_drop,
    aq_w_resv,
    aq_w_pop,
    aq_r_valid,
    aq_r_hdr,
    aq_r_addr,
    aq_r_drop,
    aq_r_resv,
    aq_r_pop,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    pk_tag_ok,
    pk_epoch,
    pk_tag,
    ev_fail,
    ev_peer,
    pq_wr_valid,
    pq_wr_ready,
    pq_wr_data,
    pq_wr_words,
    pq_wr_last,
    pk_wr_done,
    pk_release
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  `include "azd_axi_pkt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEN_W = AZD_AXI_LEN_W;
  localparam integer DATA_W = AZD_AXI_DATA_W;
  localparam integer STRB_W = AZD_AXI_STRB_W;
  localparam integer ADDR_W = AZD_AXI_ADDR_W;
  localparam integer WORD_W = AZD_WORD_W;
  localparam integer NW_W = 5;
  localparam integer SEQ_W = 7;
  localparam integer REL_W = 12;
  localparam integer FIRST_WORDS = AZD_PKT_REQ_WORDS + AZD_PKT_BEAT_WORDS;
  localparam integer READ_RESV = AZD_PKT_BEAT_WORDS + 1;
  localparam [NW_W-1:0] WORDS_FIRST = FIRST_WORDS[NW_W-1:0];
  localparam [NW_W-1:0] WORDS_BEAT = AZD_PKT_BEAT_WORDS[NW_W-1:0];
  localparam [NW_W-1:0] WORDS_READ = AZD_PKT_REQ_WORDS[NW_W-1:0];
  localparam [NW_W-1:0] WORDS_ONE = 5'd1;
  localparam [REL_W-1:0] REL_READ = READ_RESV[REL_W-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DATA = 2'd1;
  localparam [1:0] ST_TRUNC = 2'd2;
  localparam [1:0] ST_DROP = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire aq_w_valid;
  input wire [WORD_W-1:0] aq_w_hdr;
  input wire [ADDR_W-1:0] aq_w_addr;
  input wire aq_w_drop;
  input wire aq_w_resv;
  output wire aq_w_pop;
  input wire aq_r_valid;
  input wire [WORD_W-1:0] aq_r_hdr;
  input wire [ADDR_W-1:0] aq_r_addr;
  input wire aq_r_drop;
  input wire aq_r_resv;
  output wire aq_r_pop;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [DATA_W-1:0] s_axi_wdata;
  input wire [STRB_W-1:0] s_axi_wstrb;
  input wire pk_tag_ok;
  input wire [AZD_HDR_EPOCH_W-1:0] pk_epoch;
  input wire [AZD_HDR_TAG_W-1:0] pk_tag;
  input wire ev_fail;
  input wire ev_peer;
  output wire pq_wr_valid;
  input wire pq_wr_ready;
  output reg [AZD_BEAT_W-1:0] pq_wr_data;
  output reg [NW_W-1:0] pq_wr_words;
  output reg pq_wr_last;
  output wire [SEQ_W-1:0] pk_wr_done;
  output reg [REL_W-1:0] pk_release;

  reg [1:0] pk_state_q;
  reg [LEN_W:0] pk_left_q;
  reg pk_stale_q;
  reg pk_resv_q;
  reg pk_pref_w_q;
  reg [SEQ_W-1:0] pk_wr_done_q;

  assign pk_wr_done = pk_wr_done_q;

  // header words with the epoch and tag of this side filled in
  wire [WORD_W-1:0] pk_tag_bits = {
    {(WORD_W - AZD_HDR_EPOCH_LO - AZD_HDR_EPOCH_W) {1'b0}}, pk_epoch, pk_tag, {AZD_HDR_TAG_LO{1'b0}}
  };
  wire [WORD_W-1:0] pk_w_hdr = aq_w_hdr | pk_tag_bits;
  wire [WORD_W-1:0] pk_r_hdr = aq_r_hdr | pk_tag_bits;
  wire [LEN_W-1:0] pk_w_len = aq_w_hdr[AZD_HDR_LEN_LO+:LEN_W];
  wire [LEN_W-1:0] pk_r_len = aq_r_hdr[AZD_HDR_LEN_LO+:LEN_W];

  // one packet starts per cycle; reads and writes take turns when both can go
  wire pk_idle = pk_state_q == ST_IDLE;
  wire pk_w_can = aq_w_valid && (aq_w_drop || (pk_tag_ok && pq_wr_ready));
  wire pk_r_can = aq_r_valid && (aq_r_drop || (pk_tag_ok && pq_wr_ready));
  wire pk_pick_w = pk_idle && pk_w_can && (pk_pref_w_q || !pk_r_can);
  wire pk_pick_r = pk_idle && pk_r_can && !pk_pick_w;

  // write data is taken for the first beat of a write, for its later beats, and dropped
  // beats of a failed write
  wire pk_first_rdy = pk_pick_w && !aq_w_drop;
  wire pk_data_rdy = (pk_state_q == ST_DATA) && pq_wr_ready && !pk_stale_q && !ev_fail;
  wire pk_drop_rdy = pk_state_q == ST_DROP;
  assign s_axi_wready = pk_first_rdy || pk_data_rdy || pk_drop_rdy;
  wire pk_beat = s_axi_wvalid && s_axi_wready;
  wire pk_first = pk_beat && pk_first_rdy;
  wire pk_data = pk_beat && pk_data_rdy;
  wire pk_drop_beat = pk_beat && pk_drop_rdy;

  wire pk_w_skip = pk_pick_w && aq_w_drop;
  wire pk_r_send = pk_pick_r && !aq_r_drop;
  wire pk_r_skip = pk_pick_r && aq_r_drop;
  wire pk_trunc = (pk_state_q == ST_TRUNC) && pq_wr_ready;
  wire pk_left_one = pk_left_q == {{LEN_W{1'b0}}, 1'b1};

  assign aq_w_pop = pk_first || pk_w_skip;
  assign aq_r_pop = pk_pick_r;
  assign pq_wr_valid = pk_first || pk_data || pk_r_send || pk_trunc;

  // queue write words
  wire [WORD_W-1:0] pk_strb_word = {{(WORD_W - STRB_W) {1'b0}}, s_axi_wstrb};
  always @* begin
    pq_wr_data  = {AZD_BEAT_W{1'b0}};
    pq_wr_words = WORDS_ONE;
    pq_wr_last  = 1'b1;
    if (pk_state_q == ST_DATA) begin
      pq_wr_data[DATA_W+:WORD_W] = pk_strb_word;
      pq_wr_data[DATA_W-1:0] = s_axi_wdata;
      pq_wr_words = WORDS_BEAT;
      pq_wr_last = pk_left_one;
    end else if (pk_state_q == ST_IDLE && pk_pick_w) begin
      pq_wr_data[0+:WORD_W] = pk_w_hdr;
      pq_wr_data[WORD_W+:WORD_W] = {{(WORD_W - ADDR_W) {1'b0}}, aq_w_addr};
      pq_wr_data[2*WORD_W+:DATA_W] = s_axi_wdata;
      pq_wr_data[2*WORD_W+DATA_W+:WORD_W] = pk_strb_word;
      pq_wr_words = WORDS_FIRST;
      pq_wr_last = pk_w_len == {LEN_W{1'b0}};
    end else if (pk_state_q == ST_IDLE) begin
      pq_wr_data[0+:WORD_W] = pk_r_hdr;
      pq_wr_data[WORD_W+:WORD_W] = {{(WORD_W - ADDR_W) {1'b0}}, aq_r_addr};
      pq_wr_words = WORDS_READ;
    end
  end

  // reservations of requests that are never sent go back to the response buffer
  wire [REL_W-1:0] pk_r_need = {1'b0, pk_r_len, 3'b000} + {{(REL_W - LEN_W) {1'b0}}, pk_r_len} + REL_READ;
  always @* begin
    pk_release = {REL_W{1'b0}};
    if (!ev_peer) begin
      if (pk_r_skip && aq_r_resv) pk_release = pk_r_need;
      else if (pk_w_skip && aq_w_resv) pk_release = {{(REL_W - 1) {1'b0}}, 1'b1};
      else if (pk_trunc && pk_resv_q) pk_release = {{(REL_W - 1) {1'b0}}, 1'b1};
    end
  end

  // a write cut short by a failure ends its packet with one zero word, so the completer
  // sees a length that does not match the header, and its remaining beats are dropped
  wire pk_wr_end = (pk_first && (pk_w_len == {LEN_W{1'b0}})) || (pk_data && pk_left_one) ||
      (pk_drop_beat && pk_left_one);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_state_q <= ST_IDLE;
      pk_left_q <= {(LEN_W + 1) {1'b0}};
      pk_stale_q <= 1'b0;
      pk_resv_q <= 1'b0;
      pk_pref_w_q <= 1'b0;
      pk_wr_done_q <= {SEQ_W{1'b0}};
    end else begin
      pk_pref_w_q <= ~pk_pref_w_q;
      if (pk_wr_end) pk_wr_done_q <= pk_wr_done_q + 1'b1;
      case (pk_state_q)
        ST_IDLE: begin
          if (pk_first && (pk_w_len != {LEN_W{1'b0}})) begin
            pk_state_q <= ST_DATA;
            pk_left_q  <= {1'b0, pk_w_len};
            pk_resv_q  <= aq_w_resv;
            pk_stale_q <= 1'b0;
          end else if (pk_w_skip) begin
            pk_state_q <= ST_DROP;
            pk_left_q  <= {1'b0, pk_w_len} + 1'b1;
          end
        end
        ST_DATA: begin
          if (pk_stale_q) pk_state_q <= ST_TRUNC;
          else if (pk_data) begin
            pk_left_q <= pk_left_q - 1'b1;
            if (pk_left_one) pk_state_q <= ST_IDLE;
          end
        end
        ST_TRUNC: if (pk_trunc) pk_state_q <= ST_DROP;
        default: begin
          if (pk_drop_beat) begin
            pk_left_q <= pk_left_q - 1'b1;
            if (pk_left_one) pk_state_q <= ST_IDLE;
          end
        end
      endcase
      if (ev_fail && ((pk_state_q == ST_DATA) || pk_first)) pk_stale_q <= 1'b1;
      if (ev_peer) pk_resv_q <= 1'b0;
    end
  end

endmodule
