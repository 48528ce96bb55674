module azd_gearbox_rx (
    clk,
    rst_n,
    gbr_data,
    gbr_slip,
    gbr_valid,
    gbr_block,
    gbr_slipped
);
  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer ACC_W = AZD_BLOCK_W + AZD_WORD_W - 1;
  localparam integer CNT_W = 7;
  localparam integer STEP_INT = AZD_BLOCK_W - AZD_WORD_W;
  localparam [CNT_W-1:0] STEP = STEP_INT[CNT_W-1:0];
  localparam [CNT_W-1:0] WORD = AZD_WORD_W[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [AZD_WORD_W-1:0] gbr_data;
  input wire gbr_slip;
  output reg gbr_valid;
  output reg [AZD_BLOCK_W-1:0] gbr_block;
  output reg gbr_slipped;

  // oldest bit at the top; gbr_cnt_q bits are held, the rest are zero
  reg [ACC_W-1:0] gbr_buf_q;
  reg [CNT_W-1:0] gbr_cnt_q;
  reg gbr_slip_pend_q;

  wire [ACC_W-1:0] gbr_acc = gbr_buf_q | ({gbr_data, {ACC_W - AZD_WORD_W{1'b0}}} >> gbr_cnt_q);
  wire gbr_emit = gbr_cnt_q >= STEP;
  wire [ACC_W-1:0] gbr_rest = gbr_emit ? {gbr_acc[ACC_W-AZD_BLOCK_W-1:0], {AZD_BLOCK_W{1'b0}}} :
      gbr_acc;
  wire [CNT_W-1:0] gbr_cnt_rest = gbr_emit ? gbr_cnt_q - STEP : gbr_cnt_q + WORD;

  // a slip drops the oldest held bit; it waits a cycle when none is held
  wire gbr_do_slip = (gbr_slip || gbr_slip_pend_q) && (gbr_cnt_rest != {CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gbr_buf_q <= {ACC_W{1'b0}};
      gbr_cnt_q <= {CNT_W{1'b0}};
      gbr_slip_pend_q <= 1'b0;
      gbr_valid <= 1'b0;
      gbr_slipped <= 1'b0;
    end else begin
      gbr_buf_q <= gbr_do_slip ? {gbr_rest[ACC_W-2:0], 1'b0} : gbr_rest;
      gbr_cnt_q <= gbr_do_slip ? gbr_cnt_rest - 1'b1 : gbr_cnt_rest;
      gbr_slip_pend_q <= (gbr_slip || gbr_slip_pend_q) && !gbr_do_slip;
      gbr_valid <= gbr_emit;
      gbr_slipped <= gbr_do_slip;
    end
  end

  always @(posedge clk) gbr_block <= gbr_acc[ACC_W-1:ACC_W-AZD_BLOCK_W];

endmodule
