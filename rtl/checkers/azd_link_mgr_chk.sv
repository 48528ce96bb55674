module azd_link_mgr_chk #(
    parameter int LANES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic reg_link_en,
    input logic lm_mf_tick,
    input logic lm_link_up,
    input logic lm_peer_ok,
    input logic lm_tx_map8,
    input logic [LANES-1:0] lm_tx_lanes,
    input logic lm_rx_map8,
    input logic [LANES-1:0] lm_rx_lanes,
    input logic lm_dsk_en,
    input logic lm_echo,
    input logic lm_epoch_ok,
    input logic [2:0] lm_epoch,
    input logic lm_peer_reset
);

  // the link comes up only on a good word from an aligned peer that echoes the own epoch and map
  a_link_up :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lm_link_up
  ) |-> $past(
      lm_peer_ok && lm_epoch_ok
  ));

  // maps are whole maps
  a_tx_map :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      lm_tx_lanes
  ) == (lm_tx_map8 ? 8 : LANES));
  a_rx_map :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      lm_rx_lanes
  ) == (lm_rx_map8 ? 8 : LANES));

  // the transmit map and its echo change together, right after a metaframe start
  a_tx_at_mf :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      lm_tx_lanes
  ) || !$stable(
      lm_echo
  ) |-> $past(
      lm_mf_tick
  ) || !$past(
      reg_link_en
  ));
  a_echo_follows_map :
  assert property (@(posedge clk) disable iff (!rst_n) lm_echo == lm_tx_map8 || LANES == 8);

  // the deskew set changes only while the deskew is idle
  a_rx_set_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      lm_rx_lanes
  ) || !$stable(
      lm_rx_map8
  ) |-> !$past(
      lm_dsk_en
  ));

  // the epoch is adopted once per reset
  a_epoch_once :
  assert property (@(posedge clk) disable iff (!rst_n) $past(lm_epoch_ok) |-> $stable(lm_epoch));

  a_peer_reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lm_peer_reset |=> !lm_peer_reset);

  c_degraded_up :
  cover property (@(posedge clk) disable iff (!rst_n) lm_link_up && lm_rx_map8 && LANES > 8);
  c_peer_reset :
  cover property (@(posedge clk) disable iff (!rst_n) lm_peer_reset);

endmodule

bind azd_link_mgr azd_link_mgr_chk #(
    .LANES(LANES)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .reg_link_en  (reg_link_en),
    .lm_mf_tick   (lm_mf_tick),
    .lm_link_up   (lm_link_up),
    .lm_peer_ok   (lm_peer_ok),
    .lm_tx_map8   (lm_tx_map8),
    .lm_tx_lanes  (lm_tx_lanes),
    .lm_rx_map8   (lm_rx_map8),
    .lm_rx_lanes  (lm_rx_lanes),
    .lm_dsk_en    (lm_dsk_en),
    .lm_echo      (lm_echo),
    .lm_epoch_ok  (lm_epoch_ok),
    .lm_epoch     (lm_epoch),
    .lm_peer_reset(lm_peer_reset)
);
