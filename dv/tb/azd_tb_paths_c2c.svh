// internal signals of azd_core in the C2C build; there is no retry transmitter, so the packer is never held
localparam bit InternalConnected = 1;
assign pool_used[0][0] = side_a.u_dut.u_core.rs_pool_used[AZD_POOL_ROW_W:0];
assign pool_used[0][1] = side_a.u_dut.u_core.rs_pool_used[2*AZD_POOL_ROW_W+1:AZD_POOL_ROW_W+1];
assign pool_used[1][0] = side_b.u_dut.u_core.rs_pool_used[AZD_POOL_ROW_W:0];
assign pool_used[1][1] = side_b.u_dut.u_core.rs_pool_used[2*AZD_POOL_ROW_W+1:AZD_POOL_ROW_W+1];
assign sched_xon[0] = side_a.u_dut.u_core.fc_xon;
assign sched_xon[1] = side_b.u_dut.u_core.fc_xon;
assign pool_xoff[0] = side_a.u_dut.u_core.reg_pool_xoff;
assign pool_xoff[1] = side_b.u_dut.u_core.reg_pool_xoff;
assign fc_pool_off[0] = side_a.u_dut.u_core.u_fc.fc_pool_off;
assign fc_pool_off[1] = side_b.u_dut.u_core.u_fc.fc_pool_off;
assign pk_valid[0] = side_a.u_dut.u_core.map_tx_adv;
assign pk_valid[1] = side_b.u_dut.u_core.map_tx_adv;
assign pk_data[0] = side_a.u_dut.u_core.pk_beat_data;
assign pk_data[1] = side_b.u_dut.u_core.pk_beat_data;
assign pk_ctrl[0] = side_a.u_dut.u_core.pk_beat_ctrl;
assign pk_ctrl[1] = side_b.u_dut.u_core.pk_beat_ctrl;

// the link measurement signals; C2C has no numbering or acknowledge, so those stay zero
assign beat_numbered = '{2{1'b0}};
assign beat_seq = '{2{'0}};
assign commit_seq = '{2{'0}};
assign tx_acked = '{2{'0}};
assign tx_next = '{2{'0}};
assign unack_limit = '{2{'0}};
assign window_full = '{2{1'b0}};
assign rx_retry_state = '{2{'0}};
