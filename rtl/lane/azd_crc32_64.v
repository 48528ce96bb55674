module azd_crc32_64 (
    crc_data,
    crc_state,
    crc_data_term,
    crc_state_term
);
  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer CRC_W = 32;
  localparam integer CRC_IDX_W = 5;

  input wire [AZD_WORD_W-1:0] crc_data;
  input wire [CRC_W-1:0] crc_state;
  output wire [CRC_W-1:0] crc_data_term;
  output wire [CRC_W-1:0] crc_state_term;

  // The next crc is crc_state_term ^ crc_data_term, so a caller can register
  // the data term a stage ahead of the state recurrence. Each output bit is
  // the parity of a constant mask of the inputs, which synthesizes to a
  // balanced xor tree where the bit-serial loop would give a chain.

  // crc bit j after 64 data bits from a zero state, as a mask of data bits
  function [AZD_WORD_W-1:0] data_mask;
    input [CRC_IDX_W-1:0] j;
    integer i;
    integer k;
    reg [CRC_W-1:0] walk;
    begin
      for (i = 0; i < AZD_WORD_W; i = i + 1) begin
        walk = {CRC_W{1'b0}};
        for (k = AZD_WORD_W - 1; k >= 0; k = k - 1) begin
          if (walk[CRC_W-1] ^ (k == i)) walk = {walk[CRC_W-2:0], 1'b0} ^ AZD_CRC32_POLY;
          else walk = {walk[CRC_W-2:0], 1'b0};
        end
        data_mask[i] = walk[j];
      end
    end
  endfunction

  // crc bit j after 64 zero bits, as a mask of state bits
  function [CRC_W-1:0] state_mask;
    input [CRC_IDX_W-1:0] j;
    integer i;
    integer k;
    reg [CRC_W-1:0] walk;
    begin
      for (i = 0; i < CRC_W; i = i + 1) begin
        walk = {CRC_W{1'b0}};
        walk[i] = 1'b1;
        for (k = 0; k < AZD_WORD_W; k = k + 1) begin
          if (walk[CRC_W-1]) walk = {walk[CRC_W-2:0], 1'b0} ^ AZD_CRC32_POLY;
          else walk = {walk[CRC_W-2:0], 1'b0};
        end
        state_mask[i] = walk[j];
      end
    end
  endfunction

  genvar j;
  generate
    for (j = 0; j < CRC_W; j = j + 1) begin : g_bit
      localparam [AZD_WORD_W-1:0] DATA_MASK = data_mask(j[CRC_IDX_W-1:0]);
      localparam [CRC_W-1:0] STATE_MASK = state_mask(j[CRC_IDX_W-1:0]);
      assign crc_data_term[j]  = ^(crc_data & DATA_MASK);
      assign crc_state_term[j] = ^(crc_state & STATE_MASK);
    end
  endgenerate

endmodule
