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
  localparam integer CHUNK_W = 3;
  localparam [CHUNK_W-1:0] LAST_CHUNK = AZD_CAL_WORDS[CHUNK_W-1:0] - 1'b1;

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

  // stage 1: control word fields
  reg [NWORDS-1:0] cr_good_s1;
  reg [NWORDS-1:0] cr_bad_s1;
  reg [NWORDS-1:0] cr_rst_s1;
  reg [NWORDS*CAL_W-1:0] cr_cal_s1;

  // stage 2: per position, what the beat alone says
  reg [NWORDS-1:0] cr_good_s2;
  reg [NWORDS-1:0] cr_hasrst_s2;
  reg [NWORDS-1:0] cr_lbad_s2;
  reg [NWORDS*CNT_W-1:0] cr_cnt_s2;
  reg [NWORDS*CAL_W-1:0] cr_cal_s2;
  reg [NWORDS-1:0] cr_hasrst;
  reg [NWORDS-1:0] cr_lbad;
  reg [NWORDS*CNT_W-1:0] cr_cnt;
  reg cr_h;
  reg cr_b;
  reg [CNT_W-1:0] cr_n;

  // stage 3: chunk index with the state carried between beats
  reg cr_sync;
  reg [CHUNK_W-1:0] cr_last;
  reg [NWORDS-1:0] cr_ok_s3;
  reg [NWORDS*CHUNK_W-1:0] cr_chunk_s3;
  reg [NWORDS*CAL_W-1:0] cr_cal_s3;
  reg [NWORDS-1:0] cr_ok;
  reg [NWORDS*CHUNK_W-1:0] cr_chunk;
  reg [CNT_W+1:0] cr_idx;
  reg cr_end_sync;
  reg [CHUNK_W-1:0] cr_end_last;

  // stage 4: last occurrence of each chunk
  reg [AZD_CAL_ENTRIES-1:0] cr_upd;
  reg [AZD_CAL_ENTRIES-1:0] cr_val;
  reg cr_round;

  integer i;
  integer j;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_good_s1 <= {NWORDS{1'b0}};
      cr_bad_s1  <= {NWORDS{1'b0}};
      cr_rst_s1  <= {NWORDS{1'b0}};
      cr_cal_s1  <= {(NWORDS * CAL_W) {1'b0}};
    end else begin
      cr_good_s1 <= {NWORDS{pc_valid}} & pc_ctrl & pc_good;
      cr_bad_s1  <= {NWORDS{pc_valid}} & pc_bad;
      for (i = 0; i < NWORDS; i = i + 1) begin
        cr_rst_s1[i] <= pc_data[i*AZD_WORD_W+AZD_CW_RSTCAL];
        cr_cal_s1[i*CAL_W+:CAL_W] <= pc_data[i*AZD_WORD_W+AZD_CW_CAL_LO+:CAL_W];
      end
    end
  end

  // good words since the last good reset-calendar word (or the beat start),
  // and whether a bad word lies in that span
  always @* begin
    cr_hasrst = {NWORDS{1'b0}};
    cr_lbad = {NWORDS{1'b0}};
    cr_cnt = {(NWORDS * CNT_W) {1'b0}};
    for (i = 0; i < NWORDS; i = i + 1) begin
      cr_h = 1'b0;
      cr_b = 1'b0;
      cr_n = {CNT_W{1'b0}};
      for (j = 0; j <= i; j = j + 1) begin
        if (cr_good_s1[j] && cr_rst_s1[j]) begin
          cr_h = 1'b1;
          cr_b = 1'b0;
          cr_n = {{(CNT_W - 1) {1'b0}}, 1'b1};
        end else begin
          if (cr_bad_s1[j]) cr_b = 1'b1;
          if (cr_good_s1[j]) cr_n = cr_n + 1'b1;
        end
      end
      cr_hasrst[i] = cr_h;
      cr_lbad[i] = cr_b;
      cr_cnt[i*CNT_W+:CNT_W] = cr_n;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_good_s2 <= {NWORDS{1'b0}};
      cr_hasrst_s2 <= {NWORDS{1'b0}};
      cr_lbad_s2 <= {NWORDS{1'b0}};
      cr_cnt_s2 <= {(NWORDS * CNT_W) {1'b0}};
      cr_cal_s2 <= {(NWORDS * CAL_W) {1'b0}};
    end else begin
      cr_good_s2 <= cr_good_s1;
      cr_hasrst_s2 <= cr_hasrst;
      cr_lbad_s2 <= cr_lbad;
      cr_cnt_s2 <= cr_cnt;
      cr_cal_s2 <= cr_cal_s1;
    end
  end

  // a word is usable while the chain from a good reset word is unbroken and
  // the round has not run past its last chunk
  always @* begin
    cr_ok = {NWORDS{1'b0}};
    cr_chunk = {(NWORDS * CHUNK_W) {1'b0}};
    cr_idx = {(CNT_W + 2) {1'b0}};
    for (i = 0; i < NWORDS; i = i + 1) begin
      if (cr_hasrst_s2[i]) cr_idx = {2'b00, cr_cnt_s2[i*CNT_W+:CNT_W]} - 1'b1;
      else cr_idx = {{(CNT_W - 1) {1'b0}}, cr_last} + {2'b00, cr_cnt_s2[i*CNT_W+:CNT_W]};
      cr_chunk[i*CHUNK_W+:CHUNK_W] = cr_idx[CHUNK_W-1:0];
      cr_ok[i] = cr_good_s2[i] && !cr_lbad_s2[i] && (cr_hasrst_s2[i] || cr_sync) &&
          (cr_idx <= {{(CNT_W + 2 - CHUNK_W) {1'b0}}, LAST_CHUNK});
    end
    if (cr_hasrst_s2[NWORDS-1]) begin
      cr_idx = {2'b00, cr_cnt_s2[(NWORDS-1)*CNT_W+:CNT_W]} - 1'b1;
      cr_end_sync = !cr_lbad_s2[NWORDS-1];
    end else begin
      cr_idx = {{(CNT_W - 1) {1'b0}}, cr_last} + {2'b00, cr_cnt_s2[(NWORDS-1)*CNT_W+:CNT_W]};
      cr_end_sync = cr_sync && !cr_lbad_s2[NWORDS-1];
    end
    cr_end_sync = cr_end_sync && (cr_idx <= {{(CNT_W + 2 - CHUNK_W) {1'b0}}, LAST_CHUNK});
    cr_end_last = cr_idx[CHUNK_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_sync <= 1'b0;
      cr_last <= {CHUNK_W{1'b0}};
      cr_ok_s3 <= {NWORDS{1'b0}};
      cr_chunk_s3 <= {(NWORDS * CHUNK_W) {1'b0}};
      cr_cal_s3 <= {(NWORDS * CAL_W) {1'b0}};
    end else begin
      cr_sync <= cr_end_sync;
      cr_last <= cr_end_last;
      cr_ok_s3 <= cr_ok;
      cr_chunk_s3 <= cr_chunk;
      cr_cal_s3 <= cr_cal_s2;
    end
  end

  // entry 16k+j of chunk k sits at bit 55-j of its word
  always @* begin
    cr_upd   = {AZD_CAL_ENTRIES{1'b0}};
    cr_val   = {AZD_CAL_ENTRIES{1'b0}};
    cr_round = 1'b0;
    for (i = 0; i < NWORDS; i = i + 1) begin
      if (cr_ok_s3[i]) begin
        for (k = 0; k < AZD_CAL_WORDS; k = k + 1) begin
          if (cr_chunk_s3[i*CHUNK_W+:CHUNK_W] == k[CHUNK_W-1:0]) begin
            for (j = 0; j < CAL_W; j = j + 1) begin
              cr_upd[k*CAL_W+j] = 1'b1;
              cr_val[k*CAL_W+j] = cr_cal_s3[i*CAL_W+CAL_W-1-j];
            end
          end
        end
        if (cr_chunk_s3[i*CHUNK_W+:CHUNK_W] == LAST_CHUNK) cr_round = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_cal_upd <= {AZD_CAL_ENTRIES{1'b0}};
      fc_cal_val <= {AZD_CAL_ENTRIES{1'b0}};
      fc_round   <= 1'b0;
    end else begin
      fc_cal_upd <= cr_upd;
      fc_cal_val <= cr_val;
      fc_round   <= cr_round;
    end
  end

endmodule
