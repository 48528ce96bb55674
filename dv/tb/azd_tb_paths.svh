// internal signals of azd_core read by the always-on checkers; Verilator resolves hierarchical names
// also in generate branches that are not built, so the other build's names are left out by the define
// that the C2C file list sets
localparam bit InternalConnected = 1;
`ifdef AZD_TB_C2C
// no retry transmitter in C2C, so the packer is never held
assign pool_used[0][0] = side_a.g_c2c.u_dut.u_core.rs_pool_used[AZD_POOL_ROW_W:0];
assign pool_used[0][1] = side_a.g_c2c.u_dut.u_core.rs_pool_used[2*AZD_POOL_ROW_W+1:AZD_POOL_ROW_W+1];
assign pool_used[1][0] = side_b.g_c2c.u_dut.u_core.rs_pool_used[AZD_POOL_ROW_W:0];
assign pool_used[1][1] = side_b.g_c2c.u_dut.u_core.rs_pool_used[2*AZD_POOL_ROW_W+1:AZD_POOL_ROW_W+1];
assign sched_xon[0] = side_a.g_c2c.u_dut.u_core.fc_xon;
assign sched_xon[1] = side_b.g_c2c.u_dut.u_core.fc_xon;
assign pk_valid[0] = side_a.g_c2c.u_dut.u_core.map_tx_adv;
assign pk_valid[1] = side_b.g_c2c.u_dut.u_core.map_tx_adv;
assign pk_data[0] = side_a.g_c2c.u_dut.u_core.pk_beat_data;
assign pk_data[1] = side_b.g_c2c.u_dut.u_core.pk_beat_data;
assign pk_ctrl[0] = side_a.g_c2c.u_dut.u_core.pk_beat_ctrl;
assign pk_ctrl[1] = side_b.g_c2c.u_dut.u_core.pk_beat_ctrl;
initial if (BUILD != AZD_BUILD_C2C) $fatal(1, "TEST FAILED: C2C paths in a bench built for D2D");
`else
assign pool_used[0][0] = side_a.g_d2d.u_dut.u_core.rs_pool_used[AZD_POOL_ROW_W:0];
assign pool_used[0][1] = side_a.g_d2d.u_dut.u_core.rs_pool_used[2*AZD_POOL_ROW_W+1:AZD_POOL_ROW_W+1];
assign pool_used[1][0] = side_b.g_d2d.u_dut.u_core.rs_pool_used[AZD_POOL_ROW_W:0];
assign pool_used[1][1] = side_b.g_d2d.u_dut.u_core.rs_pool_used[2*AZD_POOL_ROW_W+1:AZD_POOL_ROW_W+1];
assign sched_xon[0] = side_a.g_d2d.u_dut.u_core.fc_xon;
assign sched_xon[1] = side_b.g_d2d.u_dut.u_core.fc_xon;
assign pk_valid[0] = side_a.g_d2d.u_dut.u_core.map_tx_adv & ~side_a.g_d2d.u_dut.u_core.rt_pk_hold;
assign pk_valid[1] = side_b.g_d2d.u_dut.u_core.map_tx_adv & ~side_b.g_d2d.u_dut.u_core.rt_pk_hold;
assign pk_data[0] = side_a.g_d2d.u_dut.u_core.pk_beat_data;
assign pk_data[1] = side_b.g_d2d.u_dut.u_core.pk_beat_data;
assign pk_ctrl[0] = side_a.g_d2d.u_dut.u_core.pk_beat_ctrl;
assign pk_ctrl[1] = side_b.g_d2d.u_dut.u_core.pk_beat_ctrl;
initial if (BUILD != AZD_BUILD_D2D) $fatal(1, "TEST FAILED: D2D paths in a bench built for C2C");
`endif
