module azd_mf_lock (
    clk,
    rst_n,
    reg_mf_len,
    mfl_blk_lock,
    mfl_relock,
    mfl_valid,
    mfl_word,
    mfl_frm,
    mfl_sync,
    mfl_skip,
    mfl_scram,
    mfl_out_valid,
    mfl_out_word,
    mfl_out_frm,
    mfl_out_sync,
    mfl_out_scram,
    mfl_out_diag,
    mfl_out_scram_ok,
    mfl_out_pass,
    mfl_lock,
    mfl_ev_loss,
    mfl_ev_skip
);
  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer POS_W = AZD_MF_LEN_W - 1;
  localparam integer CNT_W = 3;

  // skip words tolerated in one metaframe before it counts as a miss
  localparam [CNT_W-1:0] SKIP_MAX = 3'd4;
  localparam integer LOCK_LAST_INT = AZD_MF_LOCK_SYNCS - 1;
  localparam integer UNLOCK_LAST_INT = AZD_MF_UNLOCK_MISSES - 1;
  localparam [CNT_W-1:0] LOCK_LAST = LOCK_LAST_INT[CNT_W-1:0];
  localparam [CNT_W-1:0] UNLOCK_LAST = UNLOCK_LAST_INT[CNT_W-1:0];
  localparam [POS_W-1:0] POS_SCRAM = AZD_MF_POS_SCRAM[POS_W-1:0];
  localparam [AZD_MF_LEN_W-1:0] LEN_MIN = AZD_MF_LEN_MIN[AZD_MF_LEN_W-1:0];
  localparam [AZD_MF_LEN_W-1:0] LEN_MAX = AZD_MF_LEN_MAX[AZD_MF_LEN_W-1:0];
  localparam [AZD_MF_LEN_W-1:0] LEN_DEFAULT = AZD_MF_LEN_DEFAULT[AZD_MF_LEN_W-1:0];
  localparam [POS_W-1:0] TWO = 2;

  input wire clk;
  input wire rst_n;
  input wire [AZD_MF_LEN_W-1:0] reg_mf_len;
  input wire mfl_blk_lock;
  input wire mfl_relock;
  input wire mfl_valid;
  input wire [AZD_WORD_W-1:0] mfl_word;
  input wire [1:0] mfl_frm;
  input wire mfl_sync;
  input wire mfl_skip;
  input wire mfl_scram;
  output reg mfl_out_valid;
  output reg [AZD_WORD_W-1:0] mfl_out_word;
  output reg [1:0] mfl_out_frm;
  output reg mfl_out_sync;
  output reg mfl_out_scram;
  output reg mfl_out_diag;
  output reg mfl_out_scram_ok;
  output reg mfl_out_pass;
  output reg mfl_lock;
  output reg mfl_ev_loss;
  output reg mfl_ev_skip;

  // slots count non-skip words from the sync slot: 0 sync, 1 scrambler
  // state, L-2 diagnostic, the rest payload

  reg mfl_track_q;
  reg [CNT_W-1:0] mfl_hits_q;
  reg [CNT_W-1:0] mfl_misses_q;
  reg [CNT_W-1:0] mfl_skips_q;
  reg mfl_over_q;
  reg [POS_W-1:0] mfl_diag_pos_q;

  // every word waits here until the next non-skip word shows whether a
  // sync slot that missed was a late sync
  reg mfl_held_q;
  reg [AZD_WORD_W-1:0] mfl_held_word_q;
  reg [1:0] mfl_held_frm_q;
  reg mfl_held_sync_q;
  reg mfl_held_scram_q;
  reg [POS_W-1:0] mfl_held_pos_q;

  wire [POS_W-1:0] mfl_len_diag = (reg_mf_len < LEN_MIN) ? LEN_MIN[POS_W-1:0] - TWO :
      (reg_mf_len > LEN_MAX) ? LEN_MAX[POS_W-1:0] - TWO : {reg_mf_len[POS_W-1:1], 1'b0} - TWO;

  wire mfl_word_in = mfl_blk_lock && mfl_valid && !mfl_skip;
  wire mfl_skip_in = mfl_blk_lock && mfl_valid && mfl_skip;
  wire mfl_held_slot0 = mfl_held_pos_q == {POS_W{1'b0}};
  wire [POS_W-1:0] mfl_pos_next = (mfl_held_pos_q == mfl_diag_pos_q) ? {POS_W{1'b0}} :
      mfl_held_pos_q + 1'b1;

  // A sync right after a sync slot that missed means one word too many arrived
  // in that metaframe, a skip word damaged in two or more bits. The sync slot
  // moves onto the sync and the word held in the missed slot is dropped.
  wire mfl_reanchor = mfl_track_q && mfl_held_q && mfl_held_slot0 && !mfl_held_sync_q && mfl_sync;

  wire mfl_emit = mfl_word_in && mfl_track_q && mfl_held_q && !mfl_reanchor;

  // A metaframe with more than SKIP_MAX skip words is one miss, counted at the
  // skip that overflows, and its sync slot then neither hits nor misses. Skips
  // are counted from one sync slot decision to the next.
  wire mfl_skip_over = mfl_skip_in && mfl_track_q && (mfl_skips_q == SKIP_MAX);
  wire mfl_hit = mfl_emit && mfl_held_slot0 && mfl_held_sync_q && !mfl_over_q;
  wire mfl_miss = (mfl_emit && mfl_held_slot0 && !mfl_held_sync_q && !mfl_over_q) || mfl_skip_over;
  wire mfl_slot_done = (mfl_emit && mfl_held_slot0) || (mfl_word_in && !mfl_track_q);

  reg mfl_track_n;
  reg mfl_lock_n;
  reg mfl_loss_n;
  reg [CNT_W-1:0] mfl_hits_n;
  reg [CNT_W-1:0] mfl_misses_n;
  reg [CNT_W-1:0] mfl_skips_n;
  reg mfl_held_n;
  reg [POS_W-1:0] mfl_pos_n;

  always @* begin
    mfl_track_n = mfl_track_q;
    mfl_lock_n = mfl_lock;
    mfl_loss_n = 1'b0;
    mfl_hits_n = mfl_hits_q;
    mfl_misses_n = mfl_misses_q;
    mfl_skips_n = mfl_skips_q;
    mfl_held_n = mfl_held_q;
    mfl_pos_n = mfl_held_pos_q;

    // hits and misses of the sync slot
    if (mfl_hit) begin
      mfl_misses_n = {CNT_W{1'b0}};
      if (!mfl_lock) begin
        if (mfl_hits_q == LOCK_LAST) mfl_lock_n = 1'b1;
        mfl_hits_n = mfl_hits_q + 1'b1;
      end
    end
    if (mfl_miss) begin
      if (!mfl_lock) begin
        mfl_track_n = 1'b0;
      end else if (mfl_misses_q == UNLOCK_LAST) begin
        mfl_lock_n  = 1'b0;
        mfl_track_n = 1'b0;
        mfl_loss_n  = 1'b1;
      end else begin
        mfl_misses_n = mfl_misses_q + 1'b1;
      end
    end

    // skip count per metaframe
    if (mfl_skip_in && mfl_track_q)
      mfl_skips_n = mfl_skip_over ? {CNT_W{1'b0}} : mfl_skips_q + 1'b1;

    // slot of the arriving word
    if (mfl_word_in) begin
      mfl_held_n = 1'b1;
      if (!mfl_track_n) begin
        mfl_held_n = mfl_sync;
        mfl_track_n = mfl_sync;
        mfl_hits_n = {CNT_W{1'b0}};
        mfl_misses_n = {CNT_W{1'b0}};
        mfl_pos_n = {POS_W{1'b0}};
      end else if (mfl_reanchor || (!mfl_lock_n && mfl_sync && mfl_pos_next != {POS_W{1'b0}})) begin
        // an unexpected sync restarts the count while acquiring
        if (!mfl_reanchor) mfl_hits_n = {CNT_W{1'b0}};
        mfl_pos_n = {POS_W{1'b0}};
      end else begin
        mfl_pos_n = mfl_pos_next;
      end
      if (mfl_slot_done) mfl_skips_n = {CNT_W{1'b0}};
    end

    if (!mfl_blk_lock) begin
      mfl_track_n = 1'b0;
      mfl_lock_n  = 1'b0;
      mfl_loss_n  = mfl_lock && !mfl_relock;
      mfl_held_n  = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mfl_track_q <= 1'b0;
      mfl_lock <= 1'b0;
      mfl_hits_q <= {CNT_W{1'b0}};
      mfl_misses_q <= {CNT_W{1'b0}};
      mfl_skips_q <= {CNT_W{1'b0}};
      mfl_over_q <= 1'b0;
      mfl_diag_pos_q <= LEN_DEFAULT[POS_W-1:0] - TWO;
      mfl_held_q <= 1'b0;
      mfl_held_frm_q <= 2'b00;
      mfl_held_sync_q <= 1'b0;
      mfl_held_scram_q <= 1'b0;
      mfl_held_pos_q <= {POS_W{1'b0}};
      mfl_out_valid <= 1'b0;
      mfl_out_frm <= 2'b00;
      mfl_out_sync <= 1'b0;
      mfl_out_scram <= 1'b0;
      mfl_out_diag <= 1'b0;
      mfl_out_scram_ok <= 1'b0;
      mfl_out_pass <= 1'b0;
      mfl_ev_loss <= 1'b0;
      mfl_ev_skip <= 1'b0;
    end else begin
      mfl_track_q <= mfl_track_n;
      mfl_lock <= mfl_lock_n;
      mfl_hits_q <= mfl_hits_n;
      mfl_misses_q <= mfl_misses_n;
      mfl_skips_q <= mfl_skips_n;
      if (mfl_skip_over) mfl_over_q <= 1'b1;
      else if (mfl_slot_done) mfl_over_q <= 1'b0;
      if (!mfl_track_q) mfl_diag_pos_q <= mfl_len_diag;
      mfl_held_q <= mfl_held_n;
      if (mfl_word_in) begin
        mfl_held_frm_q   <= mfl_frm;
        mfl_held_sync_q  <= mfl_sync;
        mfl_held_scram_q <= mfl_scram;
        mfl_held_pos_q   <= mfl_pos_n;
      end

      mfl_out_valid <= mfl_emit;
      if (mfl_emit) begin
        mfl_out_frm <= mfl_held_frm_q;
        mfl_out_sync <= mfl_held_slot0;
        mfl_out_scram <= mfl_held_pos_q == POS_SCRAM;
        mfl_out_diag <= mfl_held_pos_q == mfl_diag_pos_q;
        mfl_out_scram_ok <= mfl_held_scram_q;
        mfl_out_pass <= mfl_held_slot0 ? mfl_lock_n : mfl_lock;
      end
      mfl_ev_loss <= mfl_loss_n;
      mfl_ev_skip <= mfl_skip_in && mfl_lock;
    end
  end

  // words are qualified by their valid bits
  always @(posedge clk) begin
    if (mfl_word_in) mfl_held_word_q <= mfl_word;
    if (mfl_emit) mfl_out_word <= mfl_held_word_q;
  end

endmodule
