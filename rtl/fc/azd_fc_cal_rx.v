module azd_fc_cal_rx (
    clk,
    rst_n,
    pc_valid,
    pc_data,
    pc_ctrl,
    pc_good,
    pc_bad,
    fc_cal_upd,
    fc_cal_val,
    fc_round
);

  // shared constants, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  `include "azd_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NWORDS = AZD_BEAT_WORDS;
  localparam integer CAL_W = AZD_CAL_PER_WORD;
  localparam integer CNT_W = 5;
  localparam integer IDX_W = CNT_W + 1;
  localparam integer CHUNK_W = 3;
  localparam integer LEVELS = 4;
  localparam [IDX_W-1:0] LAST_CHUNK = AZD_CAL_WORDS[IDX_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire pc_valid;
  input wire [AZD_BEAT_W-1:0] pc_data;
  input wire [NWORDS-1:0] pc_ctrl;
  input wire [NWORDS-1:0] pc_good;
  input wire [NWORDS-1:0] pc_bad;
  output reg [AZD_CAL_ENTRIES-1:0] fc_cal_upd;
  output reg [AZD_CAL_ENTRIES-1:0] fc_cal_val;
  output reg fc_round;

  // prefix scans over the beat, one array entry per scan level
  reg [NWORDS-1:0] cr_good;
  reg [NWORDS-1:0] cr_bad;
  reg [NWORDS-1:0] cr_reset_cal;
  reg [NWORDS*CNT_W-1:0] cr_cnt[0:LEVELS];
  reg [NWORDS-1:0] cr_has_reset[0:LEVELS];
  reg [NWORDS*CNT_W-1:0] cr_reset_cnt;
  reg [NWORDS*AZD_POS_W-1:0] cr_reset_pos[0:LEVELS];
  reg [NWORDS-1:0] cr_has_bad[0:LEVELS];
  reg [NWORDS*AZD_POS_W-1:0] cr_bad_pos[0:LEVELS];
  reg [NWORDS-1:0] cr_ok;
  reg [NWORDS*CHUNK_W-1:0] cr_chunk;
  reg [NWORDS*CAL_W-1:0] cr_cal;
  reg [IDX_W-1:0] cr_idx;
  reg cr_broken;
  reg cr_end_sync;
  reg [CHUNK_W-1:0] cr_end_last;

  // state carried between beats and the registered per-word results
  reg cr_sync;
  reg [CHUNK_W-1:0] cr_last;
  reg [NWORDS-1:0] cr_ok_q;
  reg [NWORDS*CHUNK_W-1:0] cr_chunk_q;
  reg [NWORDS*CAL_W-1:0] cr_cal_q;
  reg [NWORDS-1:0] cr_hit;
  reg [NWORDS-1:0] cr_later;

  integer i;
  integer l;
  integer k;
  integer j;

  // good words counted from the beat start, and the latest good reset word
  // and bad word at or before each position, in log2(16) levels
  always @* begin
    cr_good = {NWORDS{pc_valid}} & pc_ctrl & pc_good;
    cr_bad  = {NWORDS{pc_valid}} & pc_bad;
    for (i = 0; i < NWORDS; i = i + 1) cr_reset_cal[i] = pc_data[i*AZD_WORD_W+AZD_CW_RSTCAL];
    for (i = 0; i < NWORDS; i = i + 1) begin
      cr_cnt[0][i*CNT_W+:CNT_W] = {{(CNT_W - 1) {1'b0}}, cr_good[i]};
      cr_has_reset[0][i] = cr_good[i] & cr_reset_cal[i];
      cr_reset_pos[0][i*AZD_POS_W+:AZD_POS_W] = i[AZD_POS_W-1:0];
      cr_has_bad[0][i] = cr_bad[i];
      cr_bad_pos[0][i*AZD_POS_W+:AZD_POS_W] = i[AZD_POS_W-1:0];
    end
    for (l = 0; l < LEVELS; l = l + 1) begin
      for (i = 0; i < NWORDS; i = i + 1) begin
        cr_cnt[l+1][i*CNT_W+:CNT_W] = cr_cnt[l][i*CNT_W+:CNT_W];
        cr_has_reset[l+1][i] = cr_has_reset[l][i];
        cr_reset_pos[l+1][i*AZD_POS_W+:AZD_POS_W] = cr_reset_pos[l][i*AZD_POS_W+:AZD_POS_W];
        cr_has_bad[l+1][i] = cr_has_bad[l][i];
        cr_bad_pos[l+1][i*AZD_POS_W+:AZD_POS_W] = cr_bad_pos[l][i*AZD_POS_W+:AZD_POS_W];
        if (i >= (1 << l)) begin
          cr_cnt[l+1][i*CNT_W+:CNT_W] = cr_cnt[l][i*CNT_W+:CNT_W] +
              cr_cnt[l][(i-(1<<l))*CNT_W+:CNT_W];
          if (!cr_has_reset[l][i]) begin
            cr_has_reset[l+1][i] = cr_has_reset[l][i-(1<<l)];
            cr_reset_pos[l+1][i*AZD_POS_W+:AZD_POS_W] = cr_reset_pos[l][(i-(1<<l))*AZD_POS_W+:AZD_POS_W];
          end
          if (!cr_has_bad[l][i]) begin
            cr_has_bad[l+1][i] = cr_has_bad[l][i-(1<<l)];
            cr_bad_pos[l+1][i*AZD_POS_W+:AZD_POS_W] = cr_bad_pos[l][(i-(1<<l))*AZD_POS_W+:AZD_POS_W];
          end
        end
      end
    end
    // good words up to and including the latest reset word
    for (i = 0; i < NWORDS; i = i + 1) begin
      cr_reset_cnt[i*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      for (j = 0; j < NWORDS; j = j + 1) begin
        if (cr_reset_pos[LEVELS][i*AZD_POS_W+:AZD_POS_W] == j[AZD_POS_W-1:0])
          cr_reset_cnt[i*CNT_W+:CNT_W] = cr_reset_cnt[i*CNT_W+:CNT_W] | cr_cnt[LEVELS][j*CNT_W+:CNT_W];
      end
    end
  end

  // chunk index of each word and the state at the end of the beat
  always @* begin
    cr_ok = {NWORDS{1'b0}};
    cr_chunk = {(NWORDS * CHUNK_W) {1'b0}};
    cr_idx = {IDX_W{1'b0}};
    cr_broken = 1'b0;
    for (i = 0; i < NWORDS; i = i + 1) begin
      if (cr_has_reset[LEVELS][i]) begin
        cr_idx = {1'b0, cr_cnt[LEVELS][i*CNT_W+:CNT_W]} - {1'b0, cr_reset_cnt[i*CNT_W+:CNT_W]};
        cr_broken = cr_has_bad[LEVELS][i] &&
            (cr_bad_pos[LEVELS][i*AZD_POS_W+:AZD_POS_W] > cr_reset_pos[LEVELS][i*AZD_POS_W+:AZD_POS_W]);
      end else begin
        cr_idx = {{(IDX_W - CHUNK_W) {1'b0}}, cr_last} + {1'b0, cr_cnt[LEVELS][i*CNT_W+:CNT_W]};
        cr_broken = cr_has_bad[LEVELS][i] || !cr_sync;
      end
      cr_chunk[i*CHUNK_W+:CHUNK_W] = cr_idx[CHUNK_W-1:0];
      cr_ok[i] = cr_good[i] && !cr_broken && (cr_idx <= LAST_CHUNK);
      cr_cal[i*CAL_W+:CAL_W] = pc_data[i*AZD_WORD_W+AZD_CW_CAL_LO+:CAL_W];
    end
    cr_end_sync = !cr_broken && (cr_idx <= LAST_CHUNK);
    cr_end_last = cr_idx[CHUNK_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_sync <= 1'b0;
      cr_last <= {CHUNK_W{1'b0}};
      cr_ok_q <= {NWORDS{1'b0}};
      cr_chunk_q <= {(NWORDS * CHUNK_W) {1'b0}};
      cr_cal_q <= {(NWORDS * CAL_W) {1'b0}};
    end else begin
      if (pc_valid) begin
        cr_sync <= cr_end_sync;
        cr_last <= cr_end_last;
      end
      cr_ok_q <= cr_ok;
      cr_chunk_q <= cr_chunk;
      cr_cal_q <= cr_cal;
    end
  end

  // each chunk takes the last word of the beat that carries it, with entry
  // 16k+j of chunk k at bit 55-j of its word
  always @* begin
    fc_cal_upd = {AZD_CAL_ENTRIES{1'b0}};
    fc_cal_val = {AZD_CAL_ENTRIES{1'b0}};
    fc_round = 1'b0;
    cr_hit = {NWORDS{1'b0}};
    cr_later = {NWORDS{1'b0}};
    for (k = 0; k < AZD_CAL_WORDS; k = k + 1) begin
      for (i = 0; i < NWORDS; i = i + 1) begin
        cr_hit[i] = cr_ok_q[i] && (cr_chunk_q[i*CHUNK_W+:CHUNK_W] == k[CHUNK_W-1:0]);
      end
      for (i = 0; i < NWORDS; i = i + 1) begin
        cr_later[i] = 1'b0;
        for (j = i + 1; j < NWORDS; j = j + 1) cr_later[i] = cr_later[i] | cr_hit[j];
      end
      for (i = 0; i < NWORDS; i = i + 1) begin
        if (cr_hit[i] && !cr_later[i]) begin
          for (j = 0; j < CAL_W; j = j + 1) begin
            fc_cal_upd[k*CAL_W+j] = 1'b1;
            fc_cal_val[k*CAL_W+j] = cr_cal_q[i*CAL_W+CAL_W-1-j];
          end
        end
      end
      if (k == AZD_CAL_WORDS - 1) fc_round = |cr_hit;
    end
  end

endmodule
