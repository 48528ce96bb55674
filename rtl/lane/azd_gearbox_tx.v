module azd_gearbox_tx (
    clk,
    rst_n,
    gbt_take,
    gbt_shift,
    gbt_block,
    gbt_data
);
  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer SHIFT_W = 6;
  localparam integer ACC_W = AZD_BLOCK_W + AZD_WORD_W - 1;
  localparam integer REM_W = ACC_W - AZD_WORD_W;
  localparam [AZD_BLOCK_W-1:0] RESET_BLOCK = {1'b0, AZD_FRM_CTRL, AZD_SKIP_WORD};

  input wire clk;
  input wire rst_n;
  input wire gbt_take;
  input wire [SHIFT_W-1:0] gbt_shift;
  input wire [AZD_BLOCK_W-1:0] gbt_block;
  output reg [AZD_WORD_W-1:0] gbt_data;

  // the head holds the next block already placed behind the residual bits it
  // will meet, so the merge cycle is only an or and a fixed shift
  reg [ACC_W-1:0] gbt_head_q;
  reg [REM_W-1:0] gbt_rem_q;

  wire [ACC_W-1:0] gbt_acc = {gbt_rem_q, {AZD_WORD_W{1'b0}}} | (gbt_take ? gbt_head_q : {ACC_W{1'b0}});
  wire [ACC_W-1:0] gbt_placed = {gbt_block, {ACC_W - AZD_BLOCK_W{1'b0}}} >> gbt_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gbt_head_q <= {RESET_BLOCK, {ACC_W - AZD_BLOCK_W{1'b0}}};
      gbt_rem_q  <= {REM_W{1'b0}};
      gbt_data   <= {AZD_WORD_W{1'b0}};
    end else begin
      gbt_data  <= gbt_acc[ACC_W-1:REM_W];
      gbt_rem_q <= gbt_acc[REM_W-1:0];
      if (gbt_take) gbt_head_q <= gbt_placed;
    end
  end

endmodule
