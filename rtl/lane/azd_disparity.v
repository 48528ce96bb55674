module azd_disparity (
    clk,
    rst_n,
    dsp_adv,
    dsp_block_in,
    dsp_block_out,
    dsp_rd
);
  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer BYTES = AZD_WORD_W / 8;
  localparam integer BYTE_CNT_W = 4;
  localparam integer ONES_W = 7;
  localparam integer FRAMED_W = AZD_BLOCK_W - 1;

  // a block with framing 01 or 10 and p payload ones has disparity 2p - 65
  localparam integer DISP_OFFSET_INT = AZD_BLOCK_W - 2;
  localparam integer ONES_BALANCE_INT = (AZD_BLOCK_W - 3) / 2;
  localparam [AZD_DISP_W-1:0] DISP_OFFSET = DISP_OFFSET_INT[AZD_DISP_W-1:0];
  localparam [ONES_W-1:0] ONES_BALANCE = ONES_BALANCE_INT[ONES_W-1:0];

  // every stage leaves reset holding a skip block, of 32 payload ones and
  // disparity -1, and two of them are already past the decision
  localparam [AZD_BLOCK_W-1:0] RESET_BLOCK = {1'b0, AZD_FRM_CTRL, AZD_SKIP_WORD};
  localparam [AZD_DISP_W-1:0] RESET_RD = -2;
  localparam [AZD_DISP_W-1:0] RESET_DISP = -1;
  localparam [BYTE_CNT_W-1:0] RESET_BYTE_ONES = 4'd4;

  input wire clk;
  input wire rst_n;
  input wire dsp_adv;
  input wire [FRAMED_W-1:0] dsp_block_in;
  output reg [AZD_BLOCK_W-1:0] dsp_block_out;
  output reg [AZD_DISP_W-1:0] dsp_rd;

  reg [FRAMED_W-1:0] dsp_block_s1;
  reg [BYTES*BYTE_CNT_W-1:0] dsp_byte_ones_s1;
  reg [FRAMED_W-1:0] dsp_block_s2;
  reg [AZD_DISP_W-1:0] dsp_disp_s2;
  reg dsp_disp_pos_s2;

  // byte popcounts
  reg [BYTES*BYTE_CNT_W-1:0] dsp_byte_ones;
  integer b;
  integer k;

  always @* begin
    dsp_byte_ones = {BYTES * BYTE_CNT_W{1'b0}};
    for (b = 0; b < BYTES; b = b + 1) begin
      for (k = 0; k < 8; k = k + 1) begin
        dsp_byte_ones[b*BYTE_CNT_W+:BYTE_CNT_W] = dsp_byte_ones[b*BYTE_CNT_W+:BYTE_CNT_W] +
            {{BYTE_CNT_W - 1{1'b0}}, dsp_block_in[8*b+k]};
      end
    end
  end

  // payload popcount as a tree of byte counts
  localparam [ONES_W-BYTE_CNT_W-1:0] PAD = {ONES_W - BYTE_CNT_W{1'b0}};

  wire [ONES_W-1:0] dsp_pair0 = {PAD, dsp_byte_ones_s1[0+:BYTE_CNT_W]} +
      {PAD, dsp_byte_ones_s1[4+:BYTE_CNT_W]};
  wire [ONES_W-1:0] dsp_pair1 = {PAD, dsp_byte_ones_s1[8+:BYTE_CNT_W]} +
      {PAD, dsp_byte_ones_s1[12+:BYTE_CNT_W]};
  wire [ONES_W-1:0] dsp_pair2 = {PAD, dsp_byte_ones_s1[16+:BYTE_CNT_W]} +
      {PAD, dsp_byte_ones_s1[20+:BYTE_CNT_W]};
  wire [ONES_W-1:0] dsp_pair3 = {PAD, dsp_byte_ones_s1[24+:BYTE_CNT_W]} +
      {PAD, dsp_byte_ones_s1[28+:BYTE_CNT_W]};
  wire [ONES_W-1:0] dsp_ones = (dsp_pair0 + dsp_pair1) + (dsp_pair2 + dsp_pair3);
  wire [AZD_DISP_W-1:0] dsp_disp = {1'b0, dsp_ones, 1'b0} - DISP_OFFSET;

  // inversion when the block would push the running disparity further out
  wire dsp_rd_neg = dsp_rd[AZD_DISP_W-1];
  wire dsp_rd_pos = !dsp_rd_neg && (dsp_rd != {AZD_DISP_W{1'b0}});
  wire dsp_invert = (dsp_rd_pos && dsp_disp_pos_s2) || (dsp_rd_neg && !dsp_disp_pos_s2);
  wire [AZD_DISP_W-1:0] dsp_disp_sent = dsp_invert ? -dsp_disp_s2 : dsp_disp_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_block_s1 <= RESET_BLOCK[FRAMED_W-1:0];
      dsp_byte_ones_s1 <= {BYTES{RESET_BYTE_ONES}};
      dsp_block_s2 <= RESET_BLOCK[FRAMED_W-1:0];
      dsp_disp_s2 <= RESET_DISP;
      dsp_disp_pos_s2 <= 1'b0;
      dsp_block_out <= RESET_BLOCK;
      dsp_rd <= RESET_RD;
    end else if (dsp_adv) begin
      dsp_block_s1 <= dsp_block_in;
      dsp_byte_ones_s1 <= dsp_byte_ones;
      dsp_block_s2 <= dsp_block_s1;
      dsp_disp_s2 <= dsp_disp;
      dsp_disp_pos_s2 <= dsp_ones > ONES_BALANCE;
      dsp_block_out <= {
        dsp_invert,
        dsp_block_s2[FRAMED_W-1:AZD_WORD_W],
        dsp_block_s2[AZD_WORD_W-1:0] ^ {AZD_WORD_W{dsp_invert}}
      };
      dsp_rd <= dsp_rd + dsp_disp_sent;
    end
  end

endmodule
