module azd_crc32_64 (
    crc_data,
    crc_state,
    crc_data_term,
    crc_state_term
);
  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer CRC_W = 32;

  input wire [AZD_WORD_W-1:0] crc_data;
  input wire [CRC_W-1:0] crc_state;
  output reg [CRC_W-1:0] crc_data_term;
  output reg [CRC_W-1:0] crc_state_term;

  // the next crc is crc_state_term ^ crc_data_term, so callers can register
  // the data term a stage ahead of the state recurrence
  reg [CRC_W-1:0] crc_walk;
  integer i;

  // data from a zero state, bit 63 first
  always @* begin
    crc_walk = {CRC_W{1'b0}};
    for (i = AZD_WORD_W - 1; i >= 0; i = i - 1) begin
      if (crc_walk[CRC_W-1] ^ crc_data[i]) crc_walk = {crc_walk[CRC_W-2:0], 1'b0} ^ AZD_CRC32_POLY;
      else crc_walk = {crc_walk[CRC_W-2:0], 1'b0};
    end
    crc_data_term = crc_walk;
  end

  // state over 64 zero bits
  reg [CRC_W-1:0] crc_shift;
  integer j;

  always @* begin
    crc_shift = crc_state;
    for (j = 0; j < AZD_WORD_W; j = j + 1) begin
      if (crc_shift[CRC_W-1]) crc_shift = {crc_shift[CRC_W-2:0], 1'b0} ^ AZD_CRC32_POLY;
      else crc_shift = {crc_shift[CRC_W-2:0], 1'b0};
    end
    crc_state_term = crc_shift;
  end

endmodule
