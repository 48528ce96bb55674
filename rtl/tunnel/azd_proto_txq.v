module azd_proto_txq (
    clk,
    rst_n,
    pq_wr_valid,
    pq_wr_ready,
    pq_wr_data,
    pq_wr_words,
    pq_wr_last,
    pq_rec_bytes,
    pq_rec_end,
    pq_rec_sop,
    sch_take_valid,
    sch_take_bytes,
    sch_take_last,
    sch_rd_valid,
    sch_rd_words,
    pq_rd_data
);

  parameter integer ROWS = 8;

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = AZD_BEAT_WORDS;
  localparam integer CAP = ROWS * BANKS;
  localparam integer PTR_W = $clog2(CAP);
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer CNT_W = $clog2(CAP + 1);
  localparam integer REC_W = 12;
  localparam integer RECS = 8;
  localparam integer RECN_W = 4;
  localparam integer NW_W = 5;
  localparam integer ROOM_LIMIT = CAP - BANKS;
  localparam integer ROW_LIMIT = ROWS - 1;
  localparam [CNT_W-1:0] ROOM_MAX = ROOM_LIMIT[CNT_W-1:0];
  localparam [RECN_W-1:0] RECS_N = RECS[RECN_W-1:0];
  localparam [PTR_W:0] CAP_P = CAP[PTR_W:0];
  localparam [ROW_W-1:0] ROW_LAST = ROW_LIMIT[ROW_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire pq_wr_valid;
  output wire pq_wr_ready;
  input wire [AZD_BEAT_W-1:0] pq_wr_data;
  input wire [NW_W-1:0] pq_wr_words;
  input wire pq_wr_last;
  output wire [REC_W-1:0] pq_rec_bytes;
  output wire pq_rec_end;
  output wire pq_rec_sop;
  input wire sch_take_valid;
  input wire [REC_W-1:0] sch_take_bytes;
  input wire sch_take_last;
  input wire sch_rd_valid;
  input wire [NW_W-1:0] sch_rd_words;
  output wire [AZD_BEAT_W-1:0] pq_rd_data;

  genvar gb;
  integer k;

  // reset gate, no write is taken while in reset
  reg pq_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pq_run_q <= 1'b0;
    else pq_run_q <= 1'b1;
  end

  function [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] ptr;
    input [NW_W-1:0] words;
    reg [PTR_W:0] sum;
    begin
      sum = {1'b0, ptr} + {{(PTR_W + 1 - NW_W) {1'b0}}, words};
      if (sum >= CAP_P) sum = sum - CAP_P;
      ptr_add = sum[PTR_W-1:0];
    end
  endfunction

  // accept state
  reg [CNT_W-1:0] pq_used_q;
  reg [PTR_W-1:0] pq_wr_ptr_q;
  reg [PTR_W-1:0] pq_rd_ptr_q;
  reg pq_open_q;
  reg [RECN_W-1:0] pq_alloc_q;
  reg pq_ready_q;

  assign pq_wr_ready = pq_ready_q;
  wire pq_acc = pq_wr_valid & pq_ready_q;
  wire pq_new_rec = pq_acc & ~pq_open_q;
  wire pq_pop_rec = sch_take_valid & sch_take_last;

  wire [CNT_W-1:0] pq_used_d = pq_used_q +
      {{(CNT_W - NW_W) {1'b0}}, pq_acc ? pq_wr_words : {NW_W{1'b0}}} -
      {{(CNT_W - NW_W) {1'b0}}, sch_rd_valid ? sch_rd_words : {NW_W{1'b0}}};
  wire [RECN_W-1:0] pq_alloc_d = pq_alloc_q + {{(RECN_W - 1) {1'b0}}, pq_new_rec} -
      {{(RECN_W - 1) {1'b0}}, pq_pop_rec};
  wire pq_open_d = pq_acc ? ~pq_wr_last : pq_open_q;

  // ready promises room for a full write on top of everything accepted so far
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_used_q   <= {CNT_W{1'b0}};
      pq_wr_ptr_q <= {PTR_W{1'b0}};
      pq_rd_ptr_q <= {PTR_W{1'b0}};
      pq_open_q   <= 1'b0;
      pq_alloc_q  <= {RECN_W{1'b0}};
      pq_ready_q  <= 1'b0;
    end else begin
      pq_used_q <= pq_used_d;
      if (pq_acc) pq_wr_ptr_q <= ptr_add(pq_wr_ptr_q, pq_wr_words);
      if (sch_rd_valid) pq_rd_ptr_q <= ptr_add(pq_rd_ptr_q, sch_rd_words);
      pq_open_q  <= pq_open_d;
      pq_alloc_q <= pq_alloc_d;
      pq_ready_q <= pq_run_q && (pq_used_d <= ROOM_MAX) && (pq_open_d || (pq_alloc_d < RECS_N));
    end
  end

  // write stage
  reg pq_wv_q;
  reg [NW_W-1:0] pq_wwords_q;
  reg pq_wlast_q;
  reg [PTR_W-1:0] pq_wstart_q;
  reg [AZD_BEAT_W-1:0] pq_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_wv_q <= 1'b0;
      pq_wwords_q <= {NW_W{1'b0}};
      pq_wlast_q <= 1'b0;
      pq_wstart_q <= {PTR_W{1'b0}};
    end else begin
      pq_wv_q <= pq_acc;
      if (pq_acc) begin
        pq_wwords_q <= pq_wr_words;
        pq_wlast_q  <= pq_wr_last;
        pq_wstart_q <= pq_wr_ptr_q;
      end
    end
  end

  always @(posedge clk) begin
    if (pq_acc) pq_wdata_q <= pq_wr_data;
  end

  // packet records, head first; written words join the records a cycle after acceptance
  reg [REC_W-1:0] pq_rb_q[0:RECS-1];
  reg [RECS-1:0] pq_re_q;
  reg [RECN_W-1:0] pq_rn_q;
  reg pq_started_q;
  reg [REC_W-1:0] pq_rb_d[0:RECS-1];
  reg [RECS-1:0] pq_re_d;
  reg [RECN_W-1:0] pq_rn_d;
  reg pq_started_d;
  wire [REC_W-1:0] pq_wbytes = {{(REC_W - NW_W - 3) {1'b0}}, pq_wwords_q, 3'b000};

  always @* begin
    for (k = 0; k < RECS; k = k + 1) pq_rb_d[k] = pq_rb_q[k];
    pq_re_d = pq_re_q;
    pq_rn_d = pq_rn_q;
    pq_started_d = pq_started_q;

    // scheduler takes a burst of the head packet
    if (sch_take_valid && sch_take_last) begin
      for (k = 0; k < RECS - 1; k = k + 1) pq_rb_d[k] = pq_rb_q[k+1];
      pq_rb_d[RECS-1] = {REC_W{1'b0}};
      pq_re_d = {1'b0, pq_re_q[RECS-1:1]};
      pq_rn_d = pq_rn_q - 1'b1;
      pq_started_d = 1'b0;
    end else if (sch_take_valid) begin
      pq_rb_d[0]   = pq_rb_q[0] - sch_take_bytes;
      pq_started_d = 1'b1;
    end

    // written words join the open tail or open a record
    if (pq_wv_q) begin
      if ((pq_rn_d != 0) && !pq_re_d[pq_rn_d-1]) begin
        pq_rb_d[pq_rn_d-1] = pq_rb_d[pq_rn_d-1] + pq_wbytes;
        pq_re_d[pq_rn_d-1] = pq_wlast_q;
      end else begin
        pq_rb_d[pq_rn_d[RECN_W-2:0]] = pq_wbytes;
        pq_re_d[pq_rn_d[RECN_W-2:0]] = pq_wlast_q;
        pq_rn_d = pq_rn_d + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < RECS; k = k + 1) pq_rb_q[k] <= {REC_W{1'b0}};
      pq_re_q <= {RECS{1'b0}};
      pq_rn_q <= {RECN_W{1'b0}};
      pq_started_q <= 1'b0;
    end else begin
      for (k = 0; k < RECS; k = k + 1) pq_rb_q[k] <= pq_rb_d[k];
      pq_re_q <= pq_re_d;
      pq_rn_q <= pq_rn_d;
      pq_started_q <= pq_started_d;
    end
  end

  assign pq_rec_bytes = pq_rb_q[0];
  assign pq_rec_end   = pq_re_q[0];
  assign pq_rec_sop   = ~pq_started_q;

  // word banks
  wire [ROW_W-1:0] pq_wrow = pq_wstart_q[PTR_W-1:AZD_POS_W];
  wire [AZD_POS_W-1:0] pq_woff = pq_wstart_q[AZD_POS_W-1:0];
  wire [ROW_W-1:0] pq_rrow = pq_rd_ptr_q[PTR_W-1:AZD_POS_W];
  wire [AZD_POS_W-1:0] pq_roff = pq_rd_ptr_q[AZD_POS_W-1:0];
  wire [AZD_BEAT_W-1:0] pq_bank_data;
  reg [AZD_POS_W-1:0] pq_roff_q;

  function [ROW_W-1:0] row_next;
    input [ROW_W-1:0] row;
    begin
      row_next = (row == ROW_LAST) ? {ROW_W{1'b0}} : row + 1'b1;
    end
  endfunction

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      // bank gb holds word (gb - offset) of a write, one row on when the write wrapped
      wire [AZD_POS_W-1:0] wr_idx = gb[AZD_POS_W-1:0] - pq_woff;
      wire wr_en = pq_wv_q && ({1'b0, wr_idx} < pq_wwords_q);
      wire [ROW_W-1:0] wr_row = (gb < pq_woff) ? row_next(pq_wrow) : pq_wrow;
      wire [ROW_W-1:0] rd_row = (gb < pq_roff) ? row_next(pq_rrow) : pq_rrow;

      azd_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (AZD_WORD_W),
          .ADDR_W(ROW_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_row),
          .wr_data(pq_wdata_q[wr_idx*AZD_WORD_W+:AZD_WORD_W]),
          .rd_en  (sch_rd_valid),
          .rd_addr(rd_row),
          .rd_data(pq_bank_data[gb*AZD_WORD_W+:AZD_WORD_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pq_roff_q <= {AZD_POS_W{1'b0}};
    else if (sch_rd_valid) pq_roff_q <= pq_roff;
  end

  // the scheduler takes protocol data from word 0, so the read is rotated here
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_rot
      wire [AZD_POS_W-1:0] src = gb[AZD_POS_W-1:0] + pq_roff_q;
      assign pq_rd_data[gb*AZD_WORD_W+:AZD_WORD_W] = pq_bank_data[src*AZD_WORD_W+:AZD_WORD_W];
    end
  endgenerate

endmodule
