module azd_oob_fc_tx (
    rst_n,
    oft_cal,
    fc_clk,
    fc_rst_n,
    fc_tx_clk,
    fc_tx_data,
    fc_tx_sync
);

  `include "azd_defs.vh"

  localparam integer ENTRIES = AZD_OOB_CAL_ENTRIES;
  localparam integer PERIODS = ENTRIES / 2 + 2;
  localparam integer CNT_W = 6;
  localparam integer LAST_I = PERIODS - 1;
  localparam integer CRC_I = ENTRIES / 2;
  localparam [CNT_W-1:0] LAST_PERIOD = LAST_I[CNT_W-1:0];
  localparam [CNT_W-1:0] CRC_PERIOD = CRC_I[CNT_W-1:0];
  localparam [3:0] CRC4_INIT = 4'hF;

  input wire rst_n;
  input wire [ENTRIES-1:0] oft_cal;
  input wire fc_clk;
  input wire fc_rst_n;
  output wire fc_tx_clk;
  output wire fc_tx_data;
  output wire fc_tx_sync;

  // two crc4 steps of x^4 + x + 1, the first bit in first
  function automatic [3:0] crc4_step2;
    input [3:0] crc;
    input first;
    input second;
    reg [3:0] c;
    reg feedback;
    begin
      c = crc;
      feedback = c[3] ^ first;
      c = {c[2:0], 1'b0} ^ {2'b00, feedback, feedback};
      feedback = c[3] ^ second;
      c = {c[2:0], 1'b0} ^ {2'b00, feedback, feedback};
      crc4_step2 = c;
    end
  endfunction

  // resets
  wire oft_fc_rst_n;
  wire oft_core_up;

  azd_reset_sync u_fc_reset_sync (
      .clk(fc_clk),
      .rst_in_n(fc_rst_n),
      .rst_out_n(oft_fc_rst_n)
  );

  // the core's reset seen from fc_clk, so a core in reset sends every channel off
  azd_sync u_core_up_sync (
      .clk(fc_clk),
      .rst_n(oft_fc_rst_n),
      .d(rst_n),
      .q(oft_core_up)
  );

  // core states into fc_clk
  // Each state passes its own synchronizer rather than a handshake that holds a new snapshot back
  // for up to 12 fc_clk periods. The states are independent XON bits and the CRC4 covers the bits
  // as sent, so a skew of one period between two of them is harmless. oft_cal must come straight
  // from core flip-flops (the calendar register of azd_fc), so that no glitch is sampled.
  wire [ENTRIES-1:0] oft_cal_fc;

  azd_sync #(
      .WIDTH(ENTRIES)
  ) u_cal_sync (
      .clk(fc_clk),
      .rst_n(oft_fc_rst_n),
      .d(oft_cal),
      .q(oft_cal_fc)
  );

  wire [ENTRIES-1:0] oft_snap = oft_cal_fc & {ENTRIES{oft_core_up}};

  // round: entries 2k and 2k + 1 in period k, then the crc4 in periods 32 and 33
  reg [CNT_W-1:0] oft_period;
  reg [ENTRIES-1:0] oft_round;
  reg [3:0] oft_crc;
  wire oft_start = (oft_period == {CNT_W{1'b0}});
  wire [ENTRIES-1:0] oft_bits = oft_start ? oft_snap : oft_round;
  wire oft_in_crc = (oft_period >= CRC_PERIOD);
  wire [3:0] oft_crc_now = oft_start ? CRC4_INIT : oft_crc;
  wire oft_crc_high = (oft_period == CRC_PERIOD);
  wire oft_even_d = oft_in_crc ? (oft_crc_high ? oft_crc[3] : oft_crc[1]) : oft_bits[0];
  wire oft_odd_d = oft_in_crc ? (oft_crc_high ? oft_crc[2] : oft_crc[0]) : oft_bits[1];

  always @(posedge fc_clk or negedge oft_fc_rst_n) begin
    if (!oft_fc_rst_n) begin
      oft_period <= {CNT_W{1'b0}};
      oft_round <= {ENTRIES{1'b0}};
      oft_crc <= CRC4_INIT;
    end else begin
      oft_period <= (oft_period == LAST_PERIOD) ? {CNT_W{1'b0}} : oft_period + 1'b1;
      if (oft_in_crc) begin
        oft_round <= oft_bits;
      end else begin
        oft_round <= {2'b00, oft_bits[ENTRIES-1:2]};
        oft_crc   <= crc4_step2(oft_crc_now, oft_bits[0], oft_bits[1]);
      end
    end
  end

  // double data rate output: the rising-edge flop launches the even bit of the period it opens and
  // the falling-edge flop the odd one; each holds the xor with the other, so the output needs no
  // clock multiplexer
  reg oft_rise_data;
  reg oft_rise_sync;
  reg oft_odd;
  reg oft_sync;
  reg oft_fall_data;
  reg oft_fall_sync;

  always @(posedge fc_clk or negedge oft_fc_rst_n) begin
    if (!oft_fc_rst_n) begin
      oft_rise_data <= 1'b0;
      oft_rise_sync <= 1'b0;
      oft_odd <= 1'b0;
      oft_sync <= 1'b0;
    end else begin
      oft_rise_data <= oft_even_d ^ oft_fall_data;
      oft_rise_sync <= oft_start ^ oft_fall_sync;
      oft_odd <= oft_odd_d;
      oft_sync <= oft_start;
    end
  end

  always @(negedge fc_clk or negedge oft_fc_rst_n) begin
    if (!oft_fc_rst_n) begin
      oft_fall_data <= 1'b0;
      oft_fall_sync <= 1'b0;
    end else begin
      oft_fall_data <= oft_odd ^ oft_rise_data;
      oft_fall_sync <= oft_sync ^ oft_rise_sync;
    end
  end

  assign fc_tx_data = oft_rise_data ^ oft_fall_data;
  assign fc_tx_sync = oft_rise_sync ^ oft_fall_sync;

  azd_clk_fwd u_clk_fwd (
      .clk_in (fc_clk),
      .clk_out(fc_tx_clk)
  );

endmodule
