module tb
  import azd_tb_pkg::*;
  import azd_ref_pkg::*;
#(
    parameter int BUILD = AZD_BUILD_D2D
);

  localparam int Lanes = BUILD == AZD_BUILD_C2C ? AZD_LANES_C2C : AZD_LANES_D2D;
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

  // out-of-band flow-control pins of the C2C build, each side's FC_CLK, FC_DATA and FC_SYNC to the other
  logic fc_rst_n_a = 1;
  logic fc_rst_n_b = 1;
  logic fc_rx_rst_n_a = 1;
  logic fc_rx_rst_n_b = 1;
  logic fc_clk_a, fc_clk_b;
  logic fc_tx_clk_a, fc_tx_data_a, fc_tx_sync_a;
  logic fc_tx_clk_b, fc_tx_data_b, fc_tx_sync_b;
  logic fc_rx_clk_a, fc_rx_data_a, fc_rx_sync_a;
  logic fc_rx_clk_b, fc_rx_data_b, fc_rx_sync_b;

  azd_tb_side #(
      .SIDE (0),
      .NAME ("a"),
      .BUILD(BUILD)
  ) side_a (
      .clk(clk),
      .rst_n(rst_n_a),
      .phy_tx_data(tx_a),
      .phy_rx_data(rx_a),
      .phy_rx_lock(lock_a),
      .fc_clk(fc_clk_a),
      .fc_rst_n(fc_rst_n_a),
      .fc_rx_rst_n(fc_rx_rst_n_a),
      .fc_tx_clk(fc_tx_clk_a),
      .fc_tx_data(fc_tx_data_a),
      .fc_tx_sync(fc_tx_sync_a),
      .fc_rx_clk(fc_rx_clk_a),
      .fc_rx_data(fc_rx_data_a),
      .fc_rx_sync(fc_rx_sync_a)
  );

  azd_tb_side #(
      .SIDE (1),
      .NAME ("b"),
      .BUILD(BUILD)
  ) side_b (
      .clk(clk),
      .rst_n(rst_n_b),
      .phy_tx_data(tx_b),
      .phy_rx_data(rx_b),
      .phy_rx_lock(lock_b),
      .fc_clk(fc_clk_b),
      .fc_rst_n(fc_rst_n_b),
      .fc_rx_rst_n(fc_rx_rst_n_b),
      .fc_tx_clk(fc_tx_clk_b),
      .fc_tx_data(fc_tx_data_b),
      .fc_tx_sync(fc_tx_sync_b),
      .fc_rx_clk(fc_rx_clk_b),
      .fc_rx_data(fc_rx_data_b),
      .fc_rx_sync(fc_rx_sync_b)
  );

  if (BUILD == AZD_BUILD_C2C) begin : g_oob
    azd_oob_model #(
        .NAME("oob")
    ) oob (
        .clk(clk),
        .fc_rst_n_a(fc_rst_n_a),
        .fc_rst_n_b(fc_rst_n_b),
        .fc_clk_a(fc_clk_a),
        .fc_clk_b(fc_clk_b),
        .tx_clk_a(fc_tx_clk_a),
        .tx_data_a(fc_tx_data_a),
        .tx_sync_a(fc_tx_sync_a),
        .tx_clk_b(fc_tx_clk_b),
        .tx_data_b(fc_tx_data_b),
        .tx_sync_b(fc_tx_sync_b),
        .rx_clk_a(fc_rx_clk_a),
        .rx_data_a(fc_rx_data_a),
        .rx_sync_a(fc_rx_sync_a),
        .rx_clk_b(fc_rx_clk_b),
        .rx_data_b(fc_rx_data_b),
        .rx_sync_b(fc_rx_sync_b)
    );
  end else begin : g_no_oob
    assign fc_clk_a = 1'b0;
    assign fc_clk_b = 1'b0;
    assign fc_rx_clk_a = 1'b0;
    assign fc_rx_data_a = 1'b0;
    assign fc_rx_sync_a = 1'b0;
    assign fc_rx_clk_b = 1'b0;
    assign fc_rx_data_b = 1'b0;
    assign fc_rx_sync_b = 1'b0;
  end

  // tests of the C2C build
  `include "azd_tb_tests_c2c.svh"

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
  logic [AZD_BEAT_W-1:0] row_ab_data, row_ba_data;
  logic [AZD_BEAT_WORDS-1:0] row_ab_ctrl, row_ba_ctrl;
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

  // diagnostic fields of the far receiver, from its lowest transmit lane that has them
  function automatic bit [AZD_DIAG_FIELDS_W-1:0] reported_fields(int side, output bit valid);
    valid = 1;
    for (int l = 0; l < Lanes; l++)
    if (side == 0 ? mon_ab.locked[l] && mon_ab.diag_fields_valid[l] : mon_ba.locked[l] && mon_ba.diag_fields_valid[l])
      return side == 0 ? mon_ab.diag_fields[l] : mon_ba.diag_fields[l];
    valid = 0;
    return '0;
  endfunction

  // each transmit monitor builds its 8-lane map from the health of the far receiver's latest map
  // request; the far side can drop the request before the map is sent, and the vector it sends
  // then is its plain lane health, which the transmitter never adopts
  bit [15:0] request_health[2] = '{16'hFFFF, 16'hFFFF};
  bit health_override = 0;
  bit [15:0] health_value;
  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      bit valid;
      bit [AZD_DIAG_FIELDS_W-1:0] fields;
      fields = reported_fields(side, valid);
      if (valid && fields[AZD_DIAG_MAP_REQ-AZD_DIAG_PEER_EPOCH_LO])
        request_health[side] = fields[AZD_DIAG_HEALTH_HI-AZD_DIAG_PEER_EPOCH_LO:AZD_DIAG_HEALTH_LO-AZD_DIAG_PEER_EPOCH_LO];
    end
    mon_ab.peer_health = health_override ? health_value : request_health[1];
    mon_ba.peer_health = request_health[0];
  end

  // receive-side view of lanes a to b, after the impairments
  logic row_rx_valid;
  logic [AZD_BEAT_W-1:0] row_rx_data;
  logic [AZD_BEAT_WORDS-1:0] row_rx_ctrl;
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
  `include "azd_tb_tests_review.svh"
  `include "azd_tb_tests_recovery.svh"
  `include "azd_tb_tests_repair_a.svh"
  `include "azd_tb_tests_settings.svh"

endmodule
