module azd_deskew (
    clk,
    rst_n,
    lrx_valid,
    lrx_word,
    lrx_ctrl,
    lrx_bad,
    lrx_sync,
    lm_rx_map8,
    lm_rx_lanes,
    lm_dsk_en,
    dsk_valid,
    dsk_data,
    dsk_ctrl,
    dsk_bad,
    dsk_aligned,
    dsk_ev_align_loss
);

  `include "azd_defs.vh"

  parameter integer LANES = AZD_LANES_MAX;

  localparam integer CNT_W = AZD_LANE_ID_W + 1;
  localparam integer HALF_WORDS = AZD_BEAT_WORDS / 2;
  localparam integer SEL_W = (LANES > AZD_LANES_C2C) ? AZD_LANE_ID_W : AZD_LANE_ID_W - 1;

  // syncs of one metaframe reach the fifos within the skew window; 32 blocks take 34 cycles
  localparam integer HUNT_WINDOW = 40;
  localparam integer HUNT_W = 6;

  // rounds without a common sync, about two metaframes, before alignment loss is reported
  localparam integer HUNT_FAILS = 2;
  localparam integer FAIL_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] lrx_valid;
  input wire [LANES*AZD_WORD_W-1:0] lrx_word;
  input wire [LANES-1:0] lrx_ctrl;
  input wire [LANES-1:0] lrx_bad;
  input wire [LANES-1:0] lrx_sync;
  input wire lm_rx_map8;
  input wire [LANES-1:0] lm_rx_lanes;
  input wire lm_dsk_en;
  output reg dsk_valid;
  output reg [AZD_BEAT_W-1:0] dsk_data;
  output reg [AZD_BEAT_WORDS-1:0] dsk_ctrl;
  output reg [AZD_BEAT_WORDS-1:0] dsk_bad;
  output reg dsk_aligned;
  output reg dsk_ev_align_loss;

  integer i;

  // requested lane set, with the enable delayed alongside it
  wire [LANES-1:0] dsk_pend_active;
  wire [LANES*AZD_LANE_ID_W-1:0] dsk_pend_lidx_unused;
  wire [LANES*AZD_LANE_ID_W-1:0] dsk_pend_psel;
  wire dsk_pend_map8;
  wire dsk_pend_en;
  wire [CNT_W-1:0] dsk_pend_total_unused;

  azd_lane_order #(
      .LANES(LANES)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .ord_lanes   (lm_rx_lanes),
      .ord_map8    (lm_rx_map8),
      .ord_tag     (lm_dsk_en),
      .ord_active_q(dsk_pend_active),
      .ord_lidx_q  (dsk_pend_lidx_unused),
      .ord_psel_q  (dsk_pend_psel),
      .ord_map8_q  (dsk_pend_map8),
      .ord_tag_q   (dsk_pend_en),
      .ord_total_q (dsk_pend_total_unused)
  );

  // beat word sources in the requested map
  reg [AZD_BEAT_WORDS*AZD_LANE_ID_W-1:0] dsk_pend_bsel;
  always @* begin
    for (i = 0; i < AZD_BEAT_WORDS; i = i + 1) begin
      if (i < HALF_WORDS)
        dsk_pend_bsel[i*AZD_LANE_ID_W+:AZD_LANE_ID_W] = dsk_pend_psel[i*AZD_LANE_ID_W+:AZD_LANE_ID_W];
      else if (dsk_pend_map8 || (i >= LANES))
        dsk_pend_bsel[i*AZD_LANE_ID_W+:AZD_LANE_ID_W] =
            dsk_pend_psel[(i-HALF_WORDS)*AZD_LANE_ID_W+:AZD_LANE_ID_W];
      else
        dsk_pend_bsel[i*AZD_LANE_ID_W+:AZD_LANE_ID_W] = dsk_pend_psel[i*AZD_LANE_ID_W+:AZD_LANE_ID_W];
    end
  end

  // lane fifos
  reg [LANES-1:0] dsk_cur_active;
  reg [LANES-1:0] dsk_lane_flush;
  reg [LANES-1:0] dsk_lane_rd;
  wire [LANES-1:0] dsk_armed;
  wire [LANES-1:0] dsk_nonempty;
  wire [LANES-1:0] dsk_overflow;
  wire [LANES*AZD_WORD_W-1:0] dsk_rd_word;
  wire [LANES-1:0] dsk_rd_ctrl;
  wire [LANES-1:0] dsk_rd_bad;
  wire [LANES-1:0] dsk_rd_sync;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      azd_deskew_lane u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .lrx_valid   (lrx_valid[g]),
          .lrx_word    (lrx_word[g*AZD_WORD_W+:AZD_WORD_W]),
          .lrx_ctrl    (lrx_ctrl[g]),
          .lrx_bad     (lrx_bad[g]),
          .lrx_sync    (lrx_sync[g]),
          .dsl_arm_en  (dsk_cur_active[g]),
          .dsl_flush   (dsk_lane_flush[g]),
          .dsl_rd      (dsk_lane_rd[g]),
          .dsl_armed   (dsk_armed[g]),
          .dsl_nonempty(dsk_nonempty[g]),
          .dsl_overflow(dsk_overflow[g]),
          .dsl_rd_word (dsk_rd_word[g*AZD_WORD_W+:AZD_WORD_W]),
          .dsl_rd_ctrl (dsk_rd_ctrl[g]),
          .dsl_rd_bad  (dsk_rd_bad[g]),
          .dsl_rd_sync (dsk_rd_sync[g])
      );
    end
  endgenerate

  // lane set in use, frozen while aligned
  reg [AZD_BEAT_WORDS*AZD_LANE_ID_W-1:0] dsk_cur_bsel;
  reg dsk_cur_map8;
  reg dsk_cur_en;
  reg [HUNT_W-1:0] dsk_hunt_timer;
  reg dsk_row_v_s1;
  reg dsk_phase;
  reg [FAIL_W-1:0] dsk_fail_cnt;

  wire dsk_set_change = (dsk_pend_active != dsk_cur_active) || (dsk_pend_map8 != dsk_cur_map8) ||
      !dsk_pend_en;

  // alignment: every active lane holds its sync at the head within one window
  wire dsk_all_armed = (dsk_cur_active != {LANES{1'b0}}) && ((dsk_armed | ~dsk_cur_active) == {LANES{1'b1}});
  wire dsk_align_go = !dsk_aligned && dsk_cur_en && dsk_all_armed;
  wire dsk_hunting = !dsk_aligned && ((dsk_armed & dsk_cur_active) != {LANES{1'b0}});
  wire dsk_round_end = dsk_hunting && !dsk_align_go && (dsk_hunt_timer == HUNT_WINDOW[HUNT_W-1:0]);
  wire dsk_hunt_fail = dsk_round_end && dsk_cur_en && (dsk_fail_cnt == HUNT_FAILS[FAIL_W-1:0] - 1'b1);

  // row checks on the fifo outputs
  wire dsk_sync_any = ((dsk_rd_sync & dsk_cur_active) != {LANES{1'b0}});
  wire dsk_sync_all = ((dsk_rd_sync | ~dsk_cur_active) == {LANES{1'b1}});
  wire dsk_mismatch = dsk_row_v_s1 && dsk_sync_any && !dsk_sync_all;
  wire dsk_half_lost = dsk_row_v_s1 && dsk_sync_all && dsk_cur_map8 && dsk_phase;
  wire dsk_lane_ovf = dsk_aligned && ((dsk_overflow & dsk_cur_active) != {LANES{1'b0}});
  wire dsk_loss = dsk_aligned && (dsk_mismatch || dsk_half_lost || dsk_lane_ovf);
  wire dsk_leave = dsk_aligned && dsk_set_change;
  wire dsk_flush_all = dsk_round_end || dsk_loss || dsk_leave;

  // a read issued as the fifos flush is cancelled inside the lane and dropped here
  wire dsk_rd_issue = dsk_aligned && ((dsk_nonempty | ~dsk_cur_active) == {LANES{1'b1}});

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      dsk_lane_flush[i] = dsk_flush_all || !dsk_cur_active[i];
      dsk_lane_rd[i] = dsk_rd_issue && dsk_cur_active[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_cur_active <= {LANES{1'b0}};
      dsk_cur_bsel <= {(AZD_BEAT_WORDS * AZD_LANE_ID_W) {1'b0}};
      dsk_cur_map8 <= 1'b0;
      dsk_cur_en <= 1'b0;
      dsk_aligned <= 1'b0;
      dsk_hunt_timer <= {HUNT_W{1'b0}};
      dsk_row_v_s1 <= 1'b0;
      dsk_fail_cnt <= {FAIL_W{1'b0}};
      dsk_ev_align_loss <= 1'b0;
    end else begin
      if (!dsk_aligned || dsk_leave) begin
        dsk_cur_active <= dsk_pend_active;
        dsk_cur_bsel <= dsk_pend_bsel;
        dsk_cur_map8 <= dsk_pend_map8;
        dsk_cur_en <= dsk_pend_en;
      end
      if (dsk_align_go) dsk_aligned <= 1'b1;
      else if (dsk_flush_all) dsk_aligned <= 1'b0;
      if (dsk_flush_all || !dsk_hunting) dsk_hunt_timer <= {HUNT_W{1'b0}};
      else dsk_hunt_timer <= dsk_hunt_timer + 1'b1;
      dsk_row_v_s1 <= dsk_rd_issue && !dsk_flush_all;
      if (dsk_aligned || !dsk_cur_en || dsk_hunt_fail) dsk_fail_cnt <= {FAIL_W{1'b0}};
      else if (dsk_round_end) dsk_fail_cnt <= dsk_fail_cnt + 1'b1;
      dsk_ev_align_loss <= dsk_loss || dsk_hunt_fail;
    end
  end

  // rows to beats: sync rows are dropped, the 8-lane map fills words 0..7 first
  wire dsk_row_take = dsk_row_v_s1 && !dsk_sync_any && !dsk_loss;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_phase <= 1'b0;
      dsk_valid <= 1'b0;
      dsk_ctrl  <= {AZD_BEAT_WORDS{1'b0}};
      dsk_bad   <= {AZD_BEAT_WORDS{1'b0}};
    end else begin
      if (dsk_flush_all) dsk_phase <= 1'b0;
      else if (dsk_row_take && dsk_cur_map8) dsk_phase <= !dsk_phase;
      dsk_valid <= dsk_row_take && (!dsk_cur_map8 || dsk_phase);
      for (i = 0; i < AZD_BEAT_WORDS; i = i + 1) begin
        if (dsk_row_take && (!dsk_cur_map8 || (dsk_phase == (i >= HALF_WORDS)))) begin
          dsk_ctrl[i] <= dsk_rd_ctrl[dsk_cur_bsel[i*AZD_LANE_ID_W+:SEL_W]];
          dsk_bad[i]  <= dsk_rd_bad[dsk_cur_bsel[i*AZD_LANE_ID_W+:SEL_W]];
        end
      end
    end
  end

  // beat data is qualified by dsk_valid
  always @(posedge clk) begin
    for (i = 0; i < AZD_BEAT_WORDS; i = i + 1) begin
      if (dsk_row_take && (!dsk_cur_map8 || (dsk_phase == (i >= HALF_WORDS))))
        dsk_data[i*AZD_WORD_W+:AZD_WORD_W] <=
            dsk_rd_word[dsk_cur_bsel[i*AZD_LANE_ID_W+:SEL_W]*AZD_WORD_W+:AZD_WORD_W];
    end
  end

endmodule
