module azd_lane_rx_chk #(
    parameter int LANE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic phy_lock,
    input logic relock,
    input logic blk_locked,
    input logic [6:0] blk_good,
    input logic blk_slip,
    input logic mf_track,
    input logic mf_locked,
    input logic valid,
    input logic sync,
    input logic blk_lock,
    input logic mf_lock,
    input logic scr_bad,
    input logic diag_valid,
    input logic ev_blk_loss,
    input logic ev_mf_loss,
    input logic ev_scr_bad,
    input logic ev_crc32,
    input logic ev_framing
);

  localparam int GoodLast = 63;

  // The core reset comes through a synchronizer that holds an unknown value
  // until its first clock edge, so nothing is checked before a reset is seen.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // lock state consistency
  a_valid_locked :
  assert property (valid |-> mf_lock)
  else $error("lane %0d: word passed without metaframe lock", LANE);

  a_sync_valid :
  assert property (sync |-> valid)
  else $error("lane %0d: sync flag without a word", LANE);

  a_mf_needs_blk :
  assert property (mf_lock |-> blk_lock)
  else $error("lane %0d: metaframe lock without block lock", LANE);

  a_scr_bad_locked :
  assert property (scr_bad |-> mf_lock)
  else $error("lane %0d: bad scrambler state without metaframe lock", LANE);

  a_mf_tracks :
  assert property (mf_locked |-> mf_track)
  else $error("lane %0d: metaframe lock while not tracking", LANE);

  a_phy_drops_lock :
  assert property (!phy_lock |=> !blk_locked)
  else $error("lane %0d: block lock kept without phy lock", LANE);

  a_lock_after_good_run :
  assert property ($rose(blk_locked) |-> $past(blk_good) == 7'(GoodLast))
  else $error("lane %0d: block lock without 64 good headers", LANE);

  a_slip_unlocked :
  assert property (blk_slip |-> !blk_locked)
  else $error("lane %0d: slip while locked", LANE);

  // commanded relock
  a_relock_drops :
  assert property (relock && phy_lock |=> !blk_locked && blk_good == '0)
  else $error("lane %0d: block lock kept after a relock", LANE);

  a_relock_quiet :
  assert property (relock && phy_lock |-> ##2 !ev_blk_loss ##1 !ev_mf_loss)
  else $error("lane %0d: relock reported as a lock loss", LANE);

  // events
  a_diag_or_crc :
  assert property (!(diag_valid && ev_crc32));

  a_blk_loss_once :
  assert property (ev_blk_loss |=> !ev_blk_loss);

  a_mf_loss_once :
  assert property (ev_mf_loss |=> !ev_mf_loss);

  a_scr_bad_event :
  assert property (ev_scr_bad |=> scr_bad || !mf_lock);

  // a framing error counts only for a block taken under block lock
  a_framing_locked :
  assert property (ev_framing |-> $past(blk_locked, 2))
  else $error("lane %0d: framing error counted without block lock", LANE);

endmodule

bind azd_lane_rx azd_lane_rx_chk #(
    .LANE(LANE)
) u_lane_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phy_lock(lrx_phy_lock),
    .relock(lm_relock),
    .blk_locked(lrx_blk_locked),
    .blk_good(u_block_lock.blk_good_q),
    .blk_slip(lrx_slip),
    .mf_track(u_mf_lock.mfl_track_q),
    .mf_locked(lrx_mf_locked),
    .valid(lrx_valid),
    .sync(lrx_sync),
    .blk_lock(lrx_blk_lock),
    .mf_lock(lrx_mf_lock),
    .scr_bad(lrx_scr_bad),
    .diag_valid(lrx_diag_valid),
    .ev_blk_loss(lrx_ev_blk_loss),
    .ev_mf_loss(lrx_ev_mf_loss),
    .ev_scr_bad(lrx_ev_scr_bad),
    .ev_crc32(lrx_ev_crc32),
    .ev_framing(lrx_ev_framing)
);
