module tb;

  import azd_tb_pkg::*;
  import azd_ref_pkg::*;

  localparam int Lanes = AZD_LANES_D2D;
  localparam int HalfPeriod = 1389;

  logic clk = 0;
  logic rst_n_a = 1;
  logic rst_n_b = 1;
  always #HalfPeriod clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // lanes, a to b and b to a
  logic [Lanes*64-1:0] tx_a, tx_b, rx_a, rx_b, ab_in;
  logic [Lanes-1:0] lock_a, lock_b;
  logic gen_active = 0;
  logic [Lanes*64-1:0] gen_data;
  assign ab_in = gen_active ? gen_data : tx_a;

  azd_tb_side #(
      .SIDE(0),
      .NAME("a")
  ) side_a (
      .clk(clk),
      .rst_n(rst_n_a),
      .phy_tx_data(tx_a),
      .phy_rx_data(rx_a),
      .phy_rx_lock(lock_a)
  );

  azd_tb_side #(
      .SIDE(1),
      .NAME("b")
  ) side_b (
      .clk(clk),
      .rst_n(rst_n_b),
      .phy_tx_data(tx_b),
      .phy_rx_data(rx_b),
      .phy_rx_lock(lock_b)
  );

  azd_phy_model #(
      .LANES(Lanes),
      .NAME ("phy_ab")
  ) phy_ab (
      .clk(clk),
      .tx_data(ab_in),
      .rx_data(rx_b),
      .rx_lock(lock_b)
  );

  azd_phy_model #(
      .LANES(Lanes),
      .NAME ("phy_ba")
  ) phy_ba (
      .clk(clk),
      .tx_data(tx_b),
      .rx_data(rx_a),
      .rx_lock(lock_a)
  );

  // transmit lane monitors and the link stream they decode
  logic mon_ab_active, mon_ba_active;
  logic row_ab_valid, row_ba_valid;
  logic row_ab_restart, row_ba_restart;
  logic [Lanes*64-1:0] row_ab_data, row_ba_data;
  logic [Lanes-1:0] row_ab_ctrl, row_ba_ctrl;
  assign mon_ab_active = gen_active || side_a.dut_active;
  assign mon_ba_active = side_b.dut_active;

  azd_lane_mon #(
      .LANES (Lanes),
      .STRICT(1),
      .NAME  ("tx lanes a")
  ) mon_ab (
      .clk(clk),
      .active(mon_ab_active),
      .data(ab_in),
      .row_restart(row_ab_restart),
      .row_valid(row_ab_valid),
      .row_data(row_ab_data),
      .row_ctrl(row_ab_ctrl)
  );

  azd_lane_mon #(
      .LANES (Lanes),
      .STRICT(1),
      .NAME  ("tx lanes b")
  ) mon_ba (
      .clk(clk),
      .active(mon_ba_active),
      .data(tx_b),
      .row_restart(row_ba_restart),
      .row_valid(row_ba_valid),
      .row_data(row_ba_data),
      .row_ctrl(row_ba_ctrl)
  );

  azd_beat_dec #(
      .CHECK_FIELDS(1),
      .STRICT(1),
      .DIR(0),
      .NAME("link a to b")
  ) dec_ab (
      .clk(clk),
      .restart_in(row_ab_restart),
      .valid(row_ab_valid),
      .data(row_ab_data),
      .ctrl(row_ab_ctrl)
  );

  azd_beat_dec #(
      .CHECK_FIELDS(1),
      .STRICT(1),
      .DIR(1),
      .NAME("link b to a")
  ) dec_ba (
      .clk(clk),
      .restart_in(row_ba_restart),
      .valid(row_ba_valid),
      .data(row_ba_data),
      .ctrl(row_ba_ctrl)
  );

  // each transmit monitor follows the map from the far receiver's reported health
  function automatic bit [15:0] reported_health(int side);
    for (int l = 0; l < Lanes; l++)
    if (side == 0 ? mon_ab.locked[l] && mon_ab.diag_fields_valid[l] : mon_ba.locked[l] && mon_ba.diag_fields_valid[l])
      return side == 0 ? mon_ab.diag_fields[l][25:10] : mon_ba.diag_fields[l][25:10];
    return '1;
  endfunction

  bit health_override = 0;
  bit [15:0] health_value;
  always @(posedge clk) begin
    mon_ab.peer_health = health_override ? health_value : reported_health(1);
    mon_ba.peer_health = reported_health(0);
  end

  // receive-side view of lanes a to b, after the impairments
  logic row_rx_valid;
  logic [Lanes*64-1:0] row_rx_data;
  logic [Lanes-1:0] row_rx_ctrl;
  azd_lane_mon #(
      .LANES (Lanes),
      .STRICT(0),
      .NAME  ("rx lanes b")
  ) mon_rx_b (
      .clk(clk),
      .active(1'b1),
      .data(rx_b),
      .row_restart(),
      .row_valid(row_rx_valid),
      .row_data(row_rx_data),
      .row_ctrl(row_rx_ctrl)
  );

  // reference lane transmitter for the testbench self-test
  azd_lane_gen #(
      .LANES(Lanes),
      .NAME ("lane_gen")
  ) gen (
      .clk(clk),
      .active(gen_active),
      .data(gen_data)
  );

  // stream loop for the testbench self-test
  logic loop_tvalid, loop_tready, loop_tlast;
  logic [AZD_AXIS_DATA_W-1:0] loop_tdata;
  logic [AZD_AXIS_KEEP_W-1:0] loop_tkeep;
  logic [AZD_TDEST_W-1:0] loop_tdest;
  logic [AZD_SLICE_CHANNELS-1:0] loop_ready;
  logic loop_active = 0;

  azd_axis_src #(
      .DIR  (0),
      .SLICE(0),
      .NAME ("loop.src")
  ) loop_src (
      .clk(clk),
      .dut_rst_n(loop_active),
      .tvalid(loop_tvalid),
      .tready(loop_tready),
      .tdata(loop_tdata),
      .tkeep(loop_tkeep),
      .tlast(loop_tlast),
      .tdest(loop_tdest),
      .chan_space(loop_ready)
  );

  azd_axis_sink #(
      .DIR  (0),
      .SLICE(0),
      .NAME ("loop.sink")
  ) loop_sink (
      .clk(clk),
      .dut_rst_n(loop_active),
      .tvalid(loop_tvalid && loop_active),
      .tready(loop_tready),
      .tdata(loop_tdata),
      .tkeep(loop_tkeep),
      .tlast(loop_tlast),
      .tdest(loop_tdest),
      .tuser(1'b0),
      .chan_ready(loop_ready)
  );

  `include "azd_tb_checks.svh"
  `include "azd_tb_tasks.svh"
  `include "azd_tb_tests.svh"
  `include "azd_tb_tests_link.svh"

endmodule
