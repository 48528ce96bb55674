module azd_fc (
    clk,
    rst_n,
    lm_link_up,
    reg_pool_xoff,
    reg_pool_xon,
    reg_share_limit,
    reg_proto_xoff,
    reg_proto_xon,
    reg_cal_timeout,
    rs_pool_used,
    rs_ch_rows,
    cpl_req_words,
    msg_rx_words,
    pc_valid,
    pc_data,
    pc_ctrl,
    pc_good,
    pc_bad,
    ofr_cal_valid,
    ofr_cal,
    ofr_cal_fail,
    fc_tx_cal,
    fc_xon,
    fc_ev_cal_timeout
);

  parameter integer BUILD = 0;

  // shared constants, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  `include "azd_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POOL_W = AZD_POOL_ROW_W + 1;
  localparam integer CHR_W = AZD_POOL_ROW_W + 1;
  localparam integer PROTO_W = 12;
  localparam integer TMO_W = 16;
  // the doorbell buffer thresholds are fixed, they hold for every unacknowledged limit
  localparam [PROTO_W-1:0] MSG_XOFF = AZD_MSG_XOFF[PROTO_W-1:0];
  localparam [PROTO_W-1:0] MSG_XON = AZD_MSG_XON[PROTO_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire lm_link_up;
  input wire [POOL_W-1:0] reg_pool_xoff;
  input wire [POOL_W-1:0] reg_pool_xon;
  input wire [CHR_W-1:0] reg_share_limit;
  input wire [PROTO_W-1:0] reg_proto_xoff;
  input wire [PROTO_W-1:0] reg_proto_xon;
  input wire [TMO_W-1:0] reg_cal_timeout;
  input wire [AZD_SLICES*POOL_W-1:0] rs_pool_used;
  input wire [AZD_SLICES*AZD_SLICE_CHANNELS*CHR_W-1:0] rs_ch_rows;
  input wire [PROTO_W-1:0] cpl_req_words;
  input wire [PROTO_W-1:0] msg_rx_words;
  input wire pc_valid;
  input wire [AZD_BEAT_W-1:0] pc_data;
  input wire [AZD_BEAT_WORDS-1:0] pc_ctrl;
  input wire [AZD_BEAT_WORDS-1:0] pc_good;
  input wire [AZD_BEAT_WORDS-1:0] pc_bad;
  input wire ofr_cal_valid;
  input wire [AZD_OOB_CAL_ENTRIES-1:0] ofr_cal;
  input wire ofr_cal_fail;
  output reg [AZD_CAL_ENTRIES-1:0] fc_tx_cal;
  output wire [AZD_CHANNELS-1:0] fc_xon;
  output reg fc_ev_cal_timeout;

  // local buffer states
  reg [AZD_SLICES-1:0] fc_pool_off;
  reg [AZD_SLICES-1:0] fc_pool_off_nxt;
  reg [AZD_PKT_CHANNELS-1:0] fc_share_nxt;
  reg fc_req_off;
  reg fc_msg_off;
  reg fc_req_off_nxt;
  reg fc_msg_off_nxt;
  reg [AZD_CAL_ENTRIES-1:0] fc_cal_nxt;

  // received calendar
  reg [AZD_CAL_ENTRIES-1:0] fc_rx_cal;
  reg [TMO_W-1:0] fc_age;
  reg fc_forced;
  wire fc_round_done;
  wire fc_lost;
  wire fc_force_set;
  wire [AZD_CAL_ENTRIES-1:0] fc_cal_upd;
  wire [AZD_CAL_ENTRIES-1:0] fc_cal_val;
  wire [AZD_CHANNELS-1:0] fc_exempt;

  integer c;

  // hysteresis on the pools and protocol buffers, plain share limit per channel
  always @* begin
    for (c = 0; c < AZD_SLICES; c = c + 1) begin
      if (rs_pool_used[c*POOL_W+:POOL_W] >= reg_pool_xoff) fc_pool_off_nxt[c] = 1'b1;
      else if (rs_pool_used[c*POOL_W+:POOL_W] < reg_pool_xon) fc_pool_off_nxt[c] = 1'b0;
      else fc_pool_off_nxt[c] = fc_pool_off[c];
    end
    for (c = 0; c < AZD_PKT_CHANNELS; c = c + 1) begin
      fc_share_nxt[c] = rs_ch_rows[((c%AZD_SLICES)*AZD_SLICE_CHANNELS+c/AZD_SLICES)*CHR_W+:CHR_W] >
          reg_share_limit;
    end
    if (cpl_req_words >= reg_proto_xoff) fc_req_off_nxt = 1'b1;
    else if (cpl_req_words < reg_proto_xon) fc_req_off_nxt = 1'b0;
    else fc_req_off_nxt = fc_req_off;
    if (msg_rx_words >= MSG_XOFF) fc_msg_off_nxt = 1'b1;
    else if (msg_rx_words < MSG_XON) fc_msg_off_nxt = 1'b0;
    else fc_msg_off_nxt = fc_msg_off;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_pool_off <= {AZD_SLICES{1'b0}};
      fc_req_off  <= 1'b0;
      fc_msg_off  <= 1'b0;
    end else begin
      fc_pool_off <= fc_pool_off_nxt;
      fc_req_off  <= fc_req_off_nxt;
      fc_msg_off  <= fc_msg_off_nxt;
    end
  end

  // transmit calendar from the states as they are registered, the response channel always
  // advertising room
  always @* begin
    fc_cal_nxt = {AZD_CAL_ENTRIES{1'b0}};
    for (c = 0; c < AZD_PKT_CHANNELS; c = c + 1) begin
      fc_cal_nxt[c] = ~fc_pool_off_nxt[c%AZD_SLICES] & ~fc_share_nxt[c];
    end
    if (BUILD == AZD_BUILD_D2D) begin
      fc_cal_nxt[AZD_CH_AXI_REQ] = ~fc_req_off_nxt;
      fc_cal_nxt[AZD_CH_AXI_RSP] = 1'b1;
      fc_cal_nxt[AZD_CH_MSG] = ~fc_msg_off_nxt;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fc_tx_cal <= {AZD_CAL_ENTRIES{1'b0}};
    else fc_tx_cal <= fc_cal_nxt;
  end

  generate
    if (BUILD == AZD_BUILD_D2D) begin : g_inband
      // d2d: calendar chunks from the checked beat bus
      azd_fc_cal_rx fc_cal_rx (
          .clk       (clk),
          .rst_n     (rst_n),
          .pc_valid  (pc_valid),
          .pc_data   (pc_data),
          .pc_ctrl   (pc_ctrl),
          .pc_good   (pc_good),
          .pc_bad    (pc_bad),
          .fc_cal_upd(fc_cal_upd),
          .fc_cal_val(fc_cal_val),
          .fc_round  (fc_round_done)
      );
      assign fc_lost = 1'b0;
      assign fc_exempt = {
        {(AZD_CHANNELS - AZD_CH_AXI_RSP - 1) {1'b0}}, 1'b1, {AZD_CH_AXI_RSP{1'b0}}
      };
      // the out-of-band inputs are not used in this build
      /* verilator lint_off UNUSEDSIGNAL */
      wire fc_unused_oob = ofr_cal_valid | (|ofr_cal) | ofr_cal_fail;
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_oob
      // c2c: whole calendars from the out-of-band receiver
      assign fc_cal_upd = {
        {(AZD_CAL_ENTRIES - AZD_OOB_CAL_ENTRIES) {1'b0}}, {AZD_OOB_CAL_ENTRIES{ofr_cal_valid}}
      };
      assign fc_cal_val = {{(AZD_CAL_ENTRIES - AZD_OOB_CAL_ENTRIES) {1'b0}}, ofr_cal};
      assign fc_round_done = ofr_cal_valid;
      // a failure handed over together with a good round is older than that round
      assign fc_lost = ofr_cal_fail && !ofr_cal_valid;
      assign fc_exempt = {AZD_CHANNELS{1'b0}};
      // the checked beat bus carries no calendar in this build
      /* verilator lint_off UNUSEDSIGNAL */
      wire fc_unused_pc = pc_valid | (|pc_data) | (|pc_ctrl) | (|pc_good) | (|pc_bad);
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // calendar age: forced off from reset, after the age limit, while the own
  // receiver is not aligned or after a failed out-of-band calendar, until the
  // next complete good round
  assign fc_force_set = !lm_link_up || fc_lost || (!fc_round_done && (fc_age >= reg_cal_timeout));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_rx_cal <= {AZD_CAL_ENTRIES{1'b0}};
      fc_age <= {TMO_W{1'b0}};
      fc_forced <= 1'b1;
      fc_ev_cal_timeout <= 1'b0;
    end else begin
      fc_rx_cal <= (fc_rx_cal & ~fc_cal_upd) | (fc_cal_val & fc_cal_upd);
      if (fc_round_done) fc_age <= {TMO_W{1'b0}};
      else if (fc_age != {TMO_W{1'b1}}) fc_age <= fc_age + 1'b1;
      if (fc_force_set) fc_forced <= 1'b1;
      else if (fc_round_done) fc_forced <= 1'b0;
      fc_ev_cal_timeout <= !fc_forced && fc_force_set;
    end
  end

  // xon toward the scheduler
  assign fc_xon = (fc_rx_cal[AZD_CHANNELS-1:0] & {AZD_CHANNELS{~fc_forced}}) | fc_exempt;

endmodule
