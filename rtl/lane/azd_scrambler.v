module azd_scrambler (
    scr_state,
    scr_keystream,
    scr_state_next
);
  `include "azd_defs.vh"
  `include "azd_link.vh"

  input wire [AZD_SCR_W-1:0] scr_state;
  output reg [AZD_WORD_W-1:0] scr_keystream;
  output reg [AZD_SCR_W-1:0] scr_state_next;

  // x^58 and x^39 taps
  localparam integer TAP_HI = AZD_SCR_W - 1;
  localparam integer TAP_LO = 38;

  reg [AZD_SCR_W-1:0] scr_walk;
  reg scr_bit;
  integer i;

  // word bit 63 takes the first keystream bit
  always @* begin
    scr_walk = scr_state;
    scr_keystream = {AZD_WORD_W{1'b0}};
    for (i = AZD_WORD_W - 1; i >= 0; i = i - 1) begin
      scr_bit = scr_walk[TAP_HI] ^ scr_walk[TAP_LO];
      scr_keystream[i] = scr_bit;
      scr_walk = {scr_walk[AZD_SCR_W-2:0], scr_bit};
    end
    scr_state_next = scr_walk;
  end

endmodule
