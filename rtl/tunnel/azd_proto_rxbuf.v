module azd_proto_rxbuf (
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
    pb_room,
    pb_words,
    pb_rd_avail,
    pb_rd_data,
    pb_rd_eop,
    pb_rd_pop,
    pb_flush,
    pb_tag
);

  `include "azd_defs.vh"
  `include "azd_axi_pkt.vh"

  parameter integer CHANNEL = AZD_CH_AXI_REQ;
  parameter integer ROWS = 512;
  // 1: a packet whose header tag is not 0 and differs from pb_tag (epoch and generation of the
  // requester) is dropped before it takes room
  parameter integer TAG_CHECK = 0;

  localparam integer WORDS = AZD_BEAT_WORDS;
  localparam integer SEGS = 3;
  localparam integer N_W = AZD_POS_W + 1;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer CAP = ROWS * WORDS;
  localparam integer CNT_W = 14;
  // room is advertised for the beat emitted in this cycle and the one still on its way
  localparam integer ROOM_WORDS = 2 * WORDS;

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
  // the error flag closes the packet like an eop, the consumer checks lengths itself
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SEGS-1:0] cw_seg_err;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cw_abort;
  output reg pb_room;
  output reg [CNT_W-1:0] pb_words;
  output reg [N_W-1:0] pb_rd_avail;
  output reg [AZD_BEAT_W-1:0] pb_rd_data;
  output reg [WORDS-1:0] pb_rd_eop;
  input wire [N_W-1:0] pb_rd_pop;
  input wire pb_flush;
  input wire [AZD_HDR_TAG_W-1:0] pb_tag;

  // write pointer, fetch pointer, head position
  reg [ROW_W-1:0] pb_wr_row;
  reg [AZD_POS_W-1:0] pb_wr_bank;
  reg [ROW_W-1:0] pb_fe_row;
  reg [AZD_POS_W-1:0] pb_fe_bank;
  reg [AZD_POS_W-1:0] pb_rd_bank;
  reg [CNT_W-1:0] pb_ready_words;
  reg [N_W-1:0] pb_pre_words;
  reg pb_open;
  reg pb_undecided;
  integer k;
  integer b;

  // segments of this channel, in stream order
  reg [SEGS-1:0] wr_take;
  reg [N_W-1:0] wr_n[0:SEGS-1];
  reg [N_W-1:0] wr_off[0:SEGS-1];
  reg [AZD_POS_W-1:0] wr_rot[0:SEGS-1];
  reg [SEGS-1:0] wr_eop_seg;
  reg wr_open;
  reg wr_match;
  reg [N_W-1:0] wr_words;
  reg wr_tail_open;
  reg [AZD_HDR_TAG_W-1:0] wr_hdr_tag;
  reg wr_stale;

  always @* begin
    wr_open = pb_open;
    wr_words = {N_W{1'b0}};
    wr_tail_open = 1'b0;
    for (k = 0; k < SEGS; k = k + 1) begin
      wr_match = cw_valid && cw_seg_v[k] && (cw_seg_ch[k*AZD_CH_W+:AZD_CH_W] == CHANNEL[AZD_CH_W-1:0]);

      // stale packets never open, so their later bursts are dropped as orphans too
      wr_hdr_tag = cw_data[cw_seg_lo[k*AZD_POS_W+:AZD_POS_W]*AZD_WORD_W+AZD_HDR_TAG_LO+:AZD_HDR_TAG_W];
      wr_stale = (TAG_CHECK != 0) && (cw_seg_n[k*N_W+:N_W] != {N_W{1'b0}}) &&
          (wr_hdr_tag != {AZD_HDR_TAG_W{1'b0}}) && (wr_hdr_tag != pb_tag);

      wr_take[k] = wr_match && ((cw_seg_first[k] && cw_seg_sop[k] && !wr_stale) || wr_open);
      if (wr_take[k]) wr_open = !cw_seg_eop[k];
      wr_n[k] = wr_take[k] ? cw_seg_n[k*N_W+:N_W] : {N_W{1'b0}};
      wr_off[k] = wr_words;
      wr_rot[k] = cw_seg_lo[k*AZD_POS_W+:AZD_POS_W] - wr_off[k][AZD_POS_W-1:0] - pb_wr_bank;
      wr_eop_seg[k] = wr_take[k] && cw_seg_last[k] && cw_seg_eop[k] && (wr_n[k] != 0);
      if (wr_take[k] && (wr_n[k] != 0)) wr_tail_open = !cw_seg_last[k];
      wr_words = wr_words + wr_n[k];
    end
    if (cw_abort) wr_open = 1'b0;
  end

  // the last word of a burst still open stays unreadable until its close says whether it ends
  // the packet; a close without words then sets the end flag of that word
  wire wr_resolve = pb_undecided && (wr_take[0] || cw_abort);
  wire wr_resolve_eop = pb_undecided && ((wr_take[0] && (wr_n[0] == 0) && cw_seg_eop[0]) || cw_abort);
  wire wr_undecided = wr_tail_open && !cw_abort;
  wire [N_W-1:0] wr_decided = wr_words + {{N_W - 1{1'b0}}, wr_resolve} -
      {{N_W - 1{1'b0}}, wr_undecided};

  // beat rotated once per segment so that each bank finds its word at its own index
  reg [AZD_BEAT_W-1:0] wr_rotated[0:SEGS-1];
  reg [AZD_POS_W-1:0] wr_pos;
  always @* begin
    for (k = 0; k < SEGS; k = k + 1) begin
      for (b = 0; b < WORDS; b = b + 1) begin
        wr_pos = b[AZD_POS_W-1:0] + wr_rot[k];
        wr_rotated[k][b*AZD_WORD_W+:AZD_WORD_W] = cw_data[wr_pos*AZD_WORD_W+:AZD_WORD_W];
      end
    end
  end

  // bank writes
  reg [WORDS-1:0] bk_wr_en;
  reg [WORDS*ROW_W-1:0] bk_wr_row;
  reg [AZD_BEAT_W-1:0] bk_wr_data;
  reg [WORDS-1:0] bk_eop_en;
  reg [WORDS-1:0] bk_eop_bit;
  reg [AZD_POS_W-1:0] bk_rel;
  reg [N_W-1:0] bk_rel_n;
  reg [ROW_W-1:0] bk_row_next;
  reg [ROW_W-1:0] bk_row_prev;
  wire [AZD_POS_W-1:0] bk_last_bank = pb_wr_bank - 1'b1;

  always @* begin
    bk_row_next = (pb_wr_row == ROWS[ROW_W-1:0] - 1'b1) ? {ROW_W{1'b0}} : pb_wr_row + 1'b1;
    bk_row_prev = (pb_wr_row == {ROW_W{1'b0}}) ? ROWS[ROW_W-1:0] - 1'b1 : pb_wr_row - 1'b1;
    for (b = 0; b < WORDS; b = b + 1) begin
      bk_rel = b[AZD_POS_W-1:0] - pb_wr_bank;
      bk_rel_n = {1'b0, bk_rel};
      bk_wr_en[b] = !pb_flush && (bk_rel_n < wr_words);
      bk_wr_row[b*ROW_W+:ROW_W] = (b[AZD_POS_W-1:0] < pb_wr_bank) ? bk_row_next : pb_wr_row;
      bk_wr_data[b*AZD_WORD_W+:AZD_WORD_W] = wr_rotated[0][b*AZD_WORD_W+:AZD_WORD_W];
      bk_eop_bit[b] = 1'b0;
      for (k = 1; k < SEGS; k = k + 1) begin
        if (bk_rel_n >= wr_off[k] && wr_n[k] != 0)
          bk_wr_data[b*AZD_WORD_W+:AZD_WORD_W] = wr_rotated[k][b*AZD_WORD_W+:AZD_WORD_W];
      end
      for (k = 0; k < SEGS; k = k + 1) begin
        if (wr_eop_seg[k] && (bk_rel_n == wr_off[k] + wr_n[k] - 1'b1)) bk_eop_bit[b] = 1'b1;
      end
      bk_eop_en[b] = bk_wr_en[b];
      if (wr_resolve_eop && !pb_flush && (b[AZD_POS_W-1:0] == bk_last_bank)) begin
        bk_eop_en[b] = 1'b1;
        bk_eop_bit[b] = 1'b1;
        bk_wr_row[b*ROW_W+:ROW_W] = (pb_wr_bank == {AZD_POS_W{1'b0}}) ? bk_row_prev : pb_wr_row;
      end
    end
  end

  // head refill from the prefetch window, then the window from the banks
  wire [N_W-1:0] rd_keep = pb_rd_avail - pb_rd_pop;
  wire [N_W-1:0] rd_space = WORDS[N_W-1:0] - rd_keep;
  wire [N_W-1:0] rd_move = (pb_pre_words < rd_space) ? pb_pre_words : rd_space;
  wire [N_W-1:0] rd_pre_left = pb_pre_words - rd_move;
  wire [N_W-1:0] rd_pre_space = WORDS[N_W-1:0] - rd_pre_left;
  wire [N_W-1:0] rd_fetch = (pb_ready_words < {{CNT_W - N_W{1'b0}}, rd_pre_space}) ?
      pb_ready_words[N_W-1:0] : rd_pre_space;
  wire [AZD_POS_W-1:0] rd_bank_next = pb_rd_bank + pb_rd_pop[AZD_POS_W-1:0];
  wire [N_W-1:0] rd_fetch_end = {1'b0, pb_fe_bank} + rd_fetch;

  reg [WORDS-1:0] bk_rd_en;
  reg [WORDS*ROW_W-1:0] bk_rd_row;
  reg [AZD_POS_W-1:0] rd_rel;
  reg [ROW_W-1:0] rd_row_next;

  always @* begin
    rd_row_next = (pb_fe_row == ROWS[ROW_W-1:0] - 1'b1) ? {ROW_W{1'b0}} : pb_fe_row + 1'b1;
    for (b = 0; b < WORDS; b = b + 1) begin
      rd_rel = b[AZD_POS_W-1:0] - pb_fe_bank;
      bk_rd_en[b] = !pb_flush && ({1'b0, rd_rel} < rd_fetch);
      bk_rd_row[b*ROW_W+:ROW_W] = (b[AZD_POS_W-1:0] < pb_fe_bank) ? rd_row_next : pb_fe_row;
    end
  end

  // banks
  wire [AZD_BEAT_W-1:0] bk_rd_data;
  wire [WORDS-1:0] bk_rd_eop;
  genvar g;
  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_bank
      azd_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (AZD_WORD_W),
          .ADDR_W(ROW_W)
      ) u_data (
          .clk(clk),
          .wr_en(bk_wr_en[g]),
          .wr_addr(bk_wr_row[g*ROW_W+:ROW_W]),
          .wr_data(bk_wr_data[g*AZD_WORD_W+:AZD_WORD_W]),
          .rd_en(bk_rd_en[g]),
          .rd_addr(bk_rd_row[g*ROW_W+:ROW_W]),
          .rd_data(bk_rd_data[g*AZD_WORD_W+:AZD_WORD_W])
      );

      // end flags live apart so that a late close can set one without rewriting its word
      azd_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (1),
          .ADDR_W(ROW_W)
      ) u_eop (
          .clk(clk),
          .wr_en(bk_eop_en[g]),
          .wr_addr(bk_wr_row[g*ROW_W+:ROW_W]),
          .wr_data(bk_eop_bit[g]),
          .rd_en(bk_rd_en[g]),
          .rd_addr(bk_rd_row[g*ROW_W+:ROW_W]),
          .rd_data(bk_rd_eop[g])
      );
    end
  endgenerate

  // next head: kept words shifted down, then words of the window in address order
  reg [AZD_BEAT_W-1:0] hd_data;
  reg [WORDS-1:0] hd_eop;
  reg [AZD_POS_W-1:0] hd_src;

  always @* begin
    for (b = 0; b < WORDS; b = b + 1) begin
      hd_src = b[AZD_POS_W-1:0] + pb_rd_pop[AZD_POS_W-1:0];
      if (b[N_W-1:0] < rd_keep) begin
        hd_data[b*AZD_WORD_W+:AZD_WORD_W] = pb_rd_data[hd_src*AZD_WORD_W+:AZD_WORD_W];
        hd_eop[b] = pb_rd_eop[hd_src];
      end else begin
        hd_src = rd_bank_next + b[AZD_POS_W-1:0];
        hd_data[b*AZD_WORD_W+:AZD_WORD_W] = bk_rd_data[hd_src*AZD_WORD_W+:AZD_WORD_W];
        hd_eop[b] = bk_rd_eop[hd_src];
      end
    end
  end

  // occupancy
  wire [CNT_W-1:0] wr_words_ext = {{CNT_W - N_W{1'b0}}, wr_words};
  wire [CNT_W-1:0] pb_words_next = pb_words + wr_words_ext - {{CNT_W - N_W{1'b0}}, pb_rd_pop};
  wire [N_W:0] wr_bank_sum = {2'b00, pb_wr_bank} + {1'b0, wr_words};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_room <= 1'b0;
      pb_words <= {CNT_W{1'b0}};
      pb_rd_avail <= {N_W{1'b0}};
      pb_rd_eop <= {WORDS{1'b0}};
      pb_wr_row <= {ROW_W{1'b0}};
      pb_wr_bank <= {AZD_POS_W{1'b0}};
      pb_fe_row <= {ROW_W{1'b0}};
      pb_fe_bank <= {AZD_POS_W{1'b0}};
      pb_rd_bank <= {AZD_POS_W{1'b0}};
      pb_ready_words <= {CNT_W{1'b0}};
      pb_pre_words <= {N_W{1'b0}};
      pb_open <= 1'b0;
      pb_undecided <= 1'b0;
    end else if (pb_flush) begin
      pb_room <= 1'b1;
      pb_words <= {CNT_W{1'b0}};
      pb_rd_avail <= {N_W{1'b0}};
      pb_rd_eop <= {WORDS{1'b0}};
      pb_wr_row <= {ROW_W{1'b0}};
      pb_wr_bank <= {AZD_POS_W{1'b0}};
      pb_fe_row <= {ROW_W{1'b0}};
      pb_fe_bank <= {AZD_POS_W{1'b0}};
      pb_rd_bank <= {AZD_POS_W{1'b0}};
      pb_ready_words <= {CNT_W{1'b0}};
      pb_pre_words <= {N_W{1'b0}};
      pb_open <= 1'b0;
      pb_undecided <= 1'b0;
    end else begin
      pb_words <= pb_words_next;
      pb_room  <= (pb_words_next <= CAP[CNT_W-1:0] - ROOM_WORDS[CNT_W-1:0]);
      pb_open  <= wr_open;
      if (wr_resolve) pb_undecided <= 1'b0;
      if (wr_words != 0) pb_undecided <= wr_undecided;

      pb_wr_bank <= wr_bank_sum[AZD_POS_W-1:0];
      if (wr_bank_sum[AZD_POS_W]) pb_wr_row <= bk_row_next;

      pb_ready_words <= pb_ready_words + {{CNT_W - N_W{1'b0}}, wr_decided} -
          {{CNT_W - N_W{1'b0}}, rd_fetch};
      pb_fe_bank <= rd_fetch_end[AZD_POS_W-1:0];
      if (rd_fetch_end[AZD_POS_W]) pb_fe_row <= rd_row_next;
      pb_pre_words <= rd_pre_left + rd_fetch;

      pb_rd_avail <= rd_keep + rd_move;
      pb_rd_bank <= rd_bank_next;
      pb_rd_eop <= hd_eop;
    end
  end

  always @(posedge clk) begin
    pb_rd_data <= hd_data;
  end

endmodule
