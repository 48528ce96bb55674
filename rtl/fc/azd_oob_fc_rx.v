module azd_oob_fc_rx (
    clk,
    rst_n,
    fc_rx_clk,
    fc_rx_rst_n,
    fc_rx_data,
    fc_rx_sync,
    ofr_cal_valid,
    ofr_cal,
    ofr_cal_fail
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
  localparam integer RES_W = ENTRIES + 3;

  input wire clk;
  input wire rst_n;
  input wire fc_rx_clk;
  input wire fc_rx_rst_n;
  input wire fc_rx_data;
  input wire fc_rx_sync;
  output wire ofr_cal_valid;
  output wire [ENTRIES-1:0] ofr_cal;
  output wire ofr_cal_fail;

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

  wire ofr_rx_rst_n;

  azd_reset_sync u_rx_reset_sync (
      .clk(fc_rx_clk),
      .rst_in_n(fc_rx_rst_n),
      .rst_out_n(ofr_rx_rst_n)
  );

  // both edges: the even entry is launched after a rising edge and taken on the falling one
  reg ofr_fall_data;
  reg ofr_fall_sync;

  always @(negedge fc_rx_clk or negedge ofr_rx_rst_n) begin
    if (!ofr_rx_rst_n) begin
      ofr_fall_data <= 1'b0;
      ofr_fall_sync <= 1'b0;
    end else begin
      ofr_fall_data <= fc_rx_data;
      ofr_fall_sync <= fc_rx_sync;
    end
  end

  reg ofr_even;
  reg ofr_odd;
  reg [1:0] ofr_sync;
  reg ofr_pair_v;

  always @(posedge fc_rx_clk or negedge ofr_rx_rst_n) begin
    if (!ofr_rx_rst_n) begin
      ofr_even <= 1'b0;
      ofr_odd <= 1'b0;
      ofr_sync <= 2'b00;
      ofr_pair_v <= 1'b0;
    end else begin
      ofr_even <= ofr_fall_data;
      ofr_odd <= fc_rx_data;
      ofr_sync <= {ofr_fall_sync, fc_rx_sync};
      ofr_pair_v <= 1'b1;
    end
  end

  // round tracking: ofr_period is the index of the pair on hand while in a round
  reg ofr_in_round;
  reg [CNT_W-1:0] ofr_period;
  reg [3:0] ofr_crc;
  reg [1:0] ofr_crc_hi;
  reg [ENTRIES-1:0] ofr_bits;

  wire ofr_sync_full = ofr_sync == 2'b11;
  wire ofr_sync_half = ofr_sync == 2'b01 || ofr_sync == 2'b10;
  wire ofr_due = ofr_period == {CNT_W{1'b0}};
  wire ofr_missing = ofr_in_round && ofr_due && !ofr_sync_full;
  wire ofr_misplaced = ofr_in_round && !ofr_due && (ofr_sync_full || ofr_sync_half);
  wire ofr_start = ofr_sync_full && (!ofr_in_round || ofr_due || ofr_misplaced);
  wire ofr_data_period = ofr_period < CRC_PERIOD;
  wire ofr_end = ofr_in_round && !ofr_misplaced && (ofr_period == LAST_PERIOD);
  wire [3:0] ofr_crc_next = crc4_step2(ofr_start ? CRC4_INIT : ofr_crc, ofr_even, ofr_odd);
  wire [ENTRIES-1:0] ofr_bits_next = {ofr_odd, ofr_even, ofr_bits[ENTRIES-1:2]};
  wire ofr_crc_ok = {ofr_crc_hi, ofr_even, ofr_odd} == ofr_crc;

  // round results go to the queue below in the period after they are found
  wire ofr_done_good = ofr_pair_v && ofr_end && ofr_crc_ok;
  wire ofr_done_fail = ofr_pair_v && ((ofr_end && !ofr_crc_ok) || ofr_missing || ofr_misplaced);

  always @(posedge fc_rx_clk or negedge ofr_rx_rst_n) begin
    if (!ofr_rx_rst_n) begin
      ofr_in_round <= 1'b0;
      ofr_period <= {CNT_W{1'b0}};
      ofr_crc <= CRC4_INIT;
      ofr_crc_hi <= 2'b00;
      ofr_bits <= {ENTRIES{1'b0}};
    end else if (ofr_pair_v) begin
      if (ofr_start) begin
        ofr_in_round <= 1'b1;
        ofr_period <= {{CNT_W - 1{1'b0}}, 1'b1};
        ofr_crc <= ofr_crc_next;
        ofr_bits <= ofr_bits_next;
      end else if (ofr_missing || ofr_misplaced) begin
        ofr_in_round <= 1'b0;
        ofr_period   <= {CNT_W{1'b0}};
      end else if (ofr_in_round) begin
        ofr_period <= ofr_end ? {CNT_W{1'b0}} : ofr_period + 1'b1;
        if (ofr_data_period) begin
          ofr_crc  <= ofr_crc_next;
          ofr_bits <= ofr_bits_next;
        end else if (ofr_period == CRC_PERIOD) begin
          ofr_crc_hi <= {ofr_even, ofr_odd};
        end
      end
    end
  end

  // results wait here while the handshake is busy, in order: failures before the newest good
  // round, that round, and failures after it
  localparam integer RES_FAIL_EARLY = ENTRIES + 2;
  localparam integer RES_GOOD = ENTRIES + 1;
  localparam integer RES_FAIL_LATE = ENTRIES;
  reg ofr_pend;
  reg ofr_pend_fail_early;
  reg ofr_pend_good;
  reg ofr_pend_fail_late;
  reg [ENTRIES-1:0] ofr_pend_cal;
  wire ofr_hs_ready;
  wire ofr_new = ofr_done_good || ofr_done_fail;
  wire ofr_hs_take = ofr_pend && ofr_hs_ready && !ofr_new;

  always @(posedge fc_rx_clk or negedge ofr_rx_rst_n) begin
    if (!ofr_rx_rst_n) begin
      ofr_pend <= 1'b0;
      ofr_pend_fail_early <= 1'b0;
      ofr_pend_good <= 1'b0;
      ofr_pend_fail_late <= 1'b0;
    end else if (ofr_done_good) begin
      ofr_pend <= 1'b1;
      ofr_pend_fail_early <= ofr_pend_fail_early || ofr_pend_fail_late;
      ofr_pend_good <= 1'b1;
      ofr_pend_fail_late <= 1'b0;
    end else if (ofr_done_fail) begin
      ofr_pend <= 1'b1;
      ofr_pend_fail_early <= ofr_pend_fail_early || !ofr_pend_good;
      ofr_pend_fail_late <= ofr_pend_fail_late || ofr_pend_good;
    end else if (ofr_hs_take) begin
      ofr_pend <= 1'b0;
      ofr_pend_fail_early <= 1'b0;
      ofr_pend_good <= 1'b0;
      ofr_pend_fail_late <= 1'b0;
    end
  end

  always @(posedge fc_rx_clk) begin
    if (ofr_done_good) ofr_pend_cal <= ofr_bits;
  end

  wire ofr_hs_valid;
  wire [RES_W-1:0] ofr_hs_data;

  azd_sync_handshake #(
      .WIDTH(RES_W)
  ) u_result_hs (
      .src_clk  (fc_rx_clk),
      .src_rst_n(ofr_rx_rst_n),
      .src_valid(ofr_hs_take),
      .src_ready(ofr_hs_ready),
      .src_data ({ofr_pend_fail_early, ofr_pend_good, ofr_pend_fail_late, ofr_pend_cal}),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_valid(ofr_hs_valid),
      .dst_data (ofr_hs_data)
  );

  // The core sees the receive domain's reset through a flop of that domain, cleared by the
  // domain's reset synchronizer, so even an assertion of fc_rx_rst_n between two core clock edges
  // holds the core's view down for at least two fc_rx_clk periods.
  reg ofr_rx_live_q;

  always @(posedge fc_rx_clk or negedge ofr_rx_rst_n) begin
    if (!ofr_rx_rst_n) ofr_rx_live_q <= 1'b0;
    else ofr_rx_live_q <= 1'b1;
  end

  wire ofr_rx_up;
  reg  ofr_rx_up_q;

  azd_sync u_rx_up_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(ofr_rx_live_q),
      .q(ofr_rx_up)
  );

  // a failure after the good round follows it by one cycle, so the core sees them in order
  reg ofr_fail_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofr_rx_up_q   <= 1'b0;
      ofr_fail_late <= 1'b0;
    end else begin
      ofr_rx_up_q   <= ofr_rx_up;
      ofr_fail_late <= ofr_hs_valid && ofr_hs_data[RES_FAIL_LATE];
    end
  end

  // results straight from the handshake's destination registers
  assign ofr_cal_valid = ofr_hs_valid && ofr_hs_data[RES_GOOD] && ofr_rx_up;
  assign ofr_cal_fail = (ofr_hs_valid && ofr_hs_data[RES_FAIL_EARLY]) || ofr_fail_late ||
      (ofr_rx_up_q && !ofr_rx_up);
  assign ofr_cal = ofr_hs_data[ENTRIES-1:0];

endmodule
