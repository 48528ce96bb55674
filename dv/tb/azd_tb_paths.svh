// internal signals of azd_core read by the always-on checkers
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
assign pk_valid[0] = side_a.u_dut.u_core.map_tx_adv & ~side_a.u_dut.u_core.rt_pk_hold;
assign pk_valid[1] = side_b.u_dut.u_core.map_tx_adv & ~side_b.u_dut.u_core.rt_pk_hold;
assign pk_data[0] = side_a.u_dut.u_core.pk_beat_data;
assign pk_data[1] = side_b.u_dut.u_core.pk_beat_data;
assign pk_ctrl[0] = side_a.u_dut.u_core.pk_beat_ctrl;
assign pk_ctrl[1] = side_b.u_dut.u_core.pk_beat_ctrl;

// flow-control loop and retry window, read by the link measurement tests
assign beat_numbered[0] = side_a.u_dut.u_core.map_tx_adv & ~side_a.u_dut.u_core.rt_beat_link;
assign beat_numbered[1] = side_b.u_dut.u_core.map_tx_adv & ~side_b.u_dut.u_core.rt_beat_link;
assign beat_seq[0] = side_a.u_dut.u_core.rt_beat_seq;
assign beat_seq[1] = side_b.u_dut.u_core.rt_beat_seq;
assign commit_seq[0] = side_a.u_dut.u_core.cm_commit_seq;
assign commit_seq[1] = side_b.u_dut.u_core.cm_commit_seq;
assign tx_acked[0] = side_a.u_dut.u_core.g_retry.u_retry_tx.rt_ack;
assign tx_acked[1] = side_b.u_dut.u_core.g_retry.u_retry_tx.rt_ack;
assign tx_next[0] = side_a.u_dut.u_core.g_retry.u_retry_tx.rt_ns;
assign tx_next[1] = side_b.u_dut.u_core.g_retry.u_retry_tx.rt_ns;
assign unack_limit[0] = side_a.u_dut.u_core.reg_unack_limit;
assign unack_limit[1] = side_b.u_dut.u_core.reg_unack_limit;

// window stall, taken from the retry transmitter's own plan: the link is up and synced, no link beat,
// REPLAY_START or replayed beat is planned, and the next new beat would exceed the limit
assign window_full[0] = side_a.u_dut.u_core.g_retry.u_retry_tx.lm_link_up && side_a.u_dut.u_core.g_retry.u_retry_tx.rt_synced_nx &&
    !side_a.u_dut.u_core.g_retry.u_retry_tx.rt_link_pend_nx && !side_a.u_dut.u_core.g_retry.u_retry_tx.rt_start_pend_nx && !side_a.u_dut.u_core.g_retry.u_retry_tx.rt_replay_nx &&
    AZD_SEQ_W'(side_a.u_dut.u_core.g_retry.u_retry_tx.rt_ns_next - side_a.u_dut.u_core.g_retry.u_retry_tx.rt_ack_new) >= side_a.u_dut.u_core.g_retry.u_retry_tx.rt_limit;
assign window_full[1] = side_b.u_dut.u_core.g_retry.u_retry_tx.lm_link_up && side_b.u_dut.u_core.g_retry.u_retry_tx.rt_synced_nx &&
    !side_b.u_dut.u_core.g_retry.u_retry_tx.rt_link_pend_nx && !side_b.u_dut.u_core.g_retry.u_retry_tx.rt_start_pend_nx && !side_b.u_dut.u_core.g_retry.u_retry_tx.rt_replay_nx &&
    AZD_SEQ_W'(side_b.u_dut.u_core.g_retry.u_retry_tx.rt_ns_next - side_b.u_dut.u_core.g_retry.u_retry_tx.rt_ack_new) >= side_b.u_dut.u_core.g_retry.u_retry_tx.rt_limit;

// retry receiver state, read by the completer hold test
assign rx_retry_state[0] = side_a.u_dut.u_core.g_retry.u_retry_rx.rr_state;
assign rx_retry_state[1] = side_b.u_dut.u_core.g_retry.u_retry_rx.rr_state;
