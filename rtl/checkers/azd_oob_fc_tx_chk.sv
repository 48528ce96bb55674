module azd_oob_fc_tx_chk (
    input logic fc_clk,
    input logic oft_fc_rst_n,
    input logic oft_core_up,
    input logic [5:0] oft_period,
    input logic oft_sync,
    input logic [63:0] oft_snap,
    input logic fc_tx_data,
    input logic fc_tx_sync
);

  // rounds of 34 periods, FC_SYNC in the first only
  a_period_range :
  assert property (@(posedge fc_clk) disable iff (!oft_fc_rst_n) oft_period <= 6'd33);
  a_period_step :
  assert property (@(posedge fc_clk) disable iff (!oft_fc_rst_n)
      oft_period != 6'd33 |=> oft_period == $past(oft_period) + 6'd1);
  a_sync_first :
  assert property (@(posedge fc_clk) disable iff (!oft_fc_rst_n)
      oft_sync == (oft_period == 6'd1));

  // a core in reset offers only XOFF
  a_core_reset_off :
  assert property (@(posedge fc_clk) disable iff (!oft_fc_rst_n)
      !oft_core_up |-> oft_snap == 64'd0);

  // pins are quiet while the domain is in reset
  a_reset_quiet :
  assert property (@(posedge fc_clk) !oft_fc_rst_n |-> !fc_tx_data && !fc_tx_sync);

endmodule

bind azd_oob_fc_tx azd_oob_fc_tx_chk u_oob_fc_tx_chk (
    .fc_clk(fc_clk),
    .oft_fc_rst_n(oft_fc_rst_n),
    .oft_core_up(oft_core_up),
    .oft_period(oft_period),
    .oft_sync(oft_sync),
    .oft_snap(oft_snap),
    .fc_tx_data(fc_tx_data),
    .fc_tx_sync(fc_tx_sync)
);
