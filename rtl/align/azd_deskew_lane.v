module azd_deskew_lane (
    clk,
    rst_n,
    lrx_valid,
    lrx_word,
    lrx_ctrl,
    lrx_bad,
    lrx_sync,
    dsl_arm_en,
    dsl_flush,
    dsl_rd,
    dsl_armed,
    dsl_nonempty,
    dsl_overflow,
    dsl_rd_word,
    dsl_rd_ctrl,
    dsl_rd_bad,
    dsl_rd_sync
);

  `include "azd_defs.vh"

  localparam integer ADDR_W = 6;
  localparam integer PTR_W = ADDR_W + 1;
  localparam integer KIND_W = 2;
  localparam integer ENTRY_W = AZD_WORD_W + KIND_W;

  // entry kinds
  localparam [KIND_W-1:0] KIND_DATA = 2'd0;
  localparam [KIND_W-1:0] KIND_CTRL = 2'd1;
  localparam [KIND_W-1:0] KIND_BAD = 2'd2;
  localparam [KIND_W-1:0] KIND_SYNC = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire lrx_valid;
  input wire [AZD_WORD_W-1:0] lrx_word;
  input wire lrx_ctrl;
  input wire lrx_bad;
  input wire lrx_sync;
  input wire dsl_arm_en;
  input wire dsl_flush;
  input wire dsl_rd;
  output reg dsl_armed;
  output wire dsl_nonempty;
  output wire dsl_overflow;
  output wire [AZD_WORD_W-1:0] dsl_rd_word;
  output wire dsl_rd_ctrl;
  output wire dsl_rd_bad;
  output wire dsl_rd_sync;

  reg [PTR_W-1:0] dsl_wr_ptr;
  reg [PTR_W-1:0] dsl_rd_ptr;

  wire [PTR_W-1:0] dsl_used = dsl_wr_ptr - dsl_rd_ptr;
  wire dsl_full = dsl_used[PTR_W-1];
  assign dsl_nonempty = (dsl_wr_ptr != dsl_rd_ptr);

  // a lane starts writing at a sync word and then keeps every word
  wire dsl_take = lrx_valid && (dsl_armed || (dsl_arm_en && lrx_sync));
  wire dsl_accept = dsl_take && !dsl_flush;
  wire dsl_wr = dsl_accept && !dsl_full;
  assign dsl_overflow = dsl_take && dsl_full;

  wire dsl_rd_go = dsl_rd && !dsl_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsl_wr_ptr <= {PTR_W{1'b0}};
      dsl_rd_ptr <= {PTR_W{1'b0}};
      dsl_armed  <= 1'b0;
    end else if (dsl_flush) begin
      dsl_wr_ptr <= {PTR_W{1'b0}};
      dsl_rd_ptr <= {PTR_W{1'b0}};
      dsl_armed  <= 1'b0;
    end else begin
      if (dsl_wr) dsl_wr_ptr <= dsl_wr_ptr + 1'b1;
      if (dsl_rd_go) dsl_rd_ptr <= dsl_rd_ptr + 1'b1;
      if (dsl_accept) dsl_armed <= 1'b1;
    end
  end

  reg [KIND_W-1:0] dsl_wr_kind;
  always @* begin
    if (lrx_sync) dsl_wr_kind = KIND_SYNC;
    else if (lrx_bad) dsl_wr_kind = KIND_BAD;
    else if (lrx_ctrl) dsl_wr_kind = KIND_CTRL;
    else dsl_wr_kind = KIND_DATA;
  end

  // reads are issued only for entries written in an earlier cycle
  wire [ENTRY_W-1:0] dsl_rd_entry;

  azd_ram_1r1w #(
      .DEPTH (AZD_DESKEW_DEPTH),
      .WIDTH (ENTRY_W),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk    (clk),
      .wr_en  (dsl_wr),
      .wr_addr(dsl_wr_ptr[ADDR_W-1:0]),
      .wr_data({dsl_wr_kind, lrx_word}),
      .rd_en  (dsl_rd_go),
      .rd_addr(dsl_rd_ptr[ADDR_W-1:0]),
      .rd_data(dsl_rd_entry)
  );

  wire [KIND_W-1:0] dsl_rd_kind = dsl_rd_entry[ENTRY_W-1:AZD_WORD_W];
  assign dsl_rd_word = dsl_rd_entry[AZD_WORD_W-1:0];
  assign dsl_rd_ctrl = (dsl_rd_kind == KIND_CTRL);
  assign dsl_rd_bad  = (dsl_rd_kind == KIND_BAD);
  assign dsl_rd_sync = (dsl_rd_kind == KIND_SYNC);

endmodule
