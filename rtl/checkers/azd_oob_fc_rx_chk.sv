module azd_oob_fc_rx_chk (
    input logic fc_rx_clk,
    input logic ofr_rx_rst_n,
    input logic clk,
    input logic rst_n,
    input logic ofr_in_round,
    input logic [5:0] ofr_period,
    input logic ofr_done_good,
    input logic ofr_done_fail,
    input logic ofr_pend,
    input logic ofr_pend_fail_early,
    input logic ofr_pend_good,
    input logic ofr_pend_fail_late,
    input logic ofr_hs_take,
    input logic ofr_rx_up,
    input logic ofr_cal_valid
);

  a_period_range :
  assert property (@(posedge fc_rx_clk) disable iff (!ofr_rx_rst_n) ofr_period <= 6'd33);
  a_search_zero :
  assert property (@(posedge fc_rx_clk) disable iff (!ofr_rx_rst_n)
      !ofr_in_round |-> ofr_period == 6'd0);

  // a round ends good or failed, never both
  a_one_result :
  assert property (@(posedge fc_rx_clk) disable iff (!ofr_rx_rst_n)
      !(ofr_done_good && ofr_done_fail));

  // a failure waits until the handshake takes it, and one after a good round stays after it
  wire pend_fail = ofr_pend_fail_early || ofr_pend_fail_late;
  a_fail_kept :
  assert property (@(posedge fc_rx_clk) disable iff (!ofr_rx_rst_n)
      pend_fail && !ofr_hs_take |=> ofr_pend_fail_early || ofr_pend_fail_late);
  a_fail_pending :
  assert property (@(posedge fc_rx_clk) disable iff (!ofr_rx_rst_n)
      pend_fail || ofr_pend_good |-> ofr_pend);
  a_late_needs_good :
  assert property (@(posedge fc_rx_clk) disable iff (!ofr_rx_rst_n) ofr_pend_fail_late |-> ofr_pend_good);

  // no calendar reaches the core while the receive domain is seen in reset
  a_no_cal_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ofr_cal_valid |-> ofr_rx_up);

endmodule

bind azd_oob_fc_rx azd_oob_fc_rx_chk u_oob_fc_rx_chk (
    .fc_rx_clk(fc_rx_clk),
    .ofr_rx_rst_n(ofr_rx_rst_n),
    .clk(clk),
    .rst_n(rst_n),
    .ofr_in_round(ofr_in_round),
    .ofr_period(ofr_period),
    .ofr_done_good(ofr_done_good),
    .ofr_done_fail(ofr_done_fail),
    .ofr_pend(ofr_pend),
    .ofr_pend_fail_early(ofr_pend_fail_early),
    .ofr_pend_good(ofr_pend_good),
    .ofr_pend_fail_late(ofr_pend_fail_late),
    .ofr_hs_take(ofr_hs_take),
    .ofr_rx_up(ofr_rx_up),
    .ofr_cal_valid(ofr_cal_valid)
);
