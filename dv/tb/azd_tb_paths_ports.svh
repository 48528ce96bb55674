// a netlist in place of the top: only its ports are seen, so the pool, XOFF-bound, scheduler-state
// and packer checks are not run and every internal signal reads zero
localparam bit InternalConnected = 0;
assign pool_used = '{2{'{AZD_SLICES{'0}}}};
assign sched_xon = '{2{'0}};
assign pool_xoff = '{2{'0}};
assign fc_pool_off = '{2{'0}};
assign pk_valid = '{2{1'b0}};
assign pk_data = '{2{'0}};
assign pk_ctrl = '{2{'0}};
assign beat_numbered = '{2{1'b0}};
assign beat_seq = '{2{'0}};
assign commit_seq = '{2{'0}};
assign tx_acked = '{2{'0}};
assign tx_next = '{2{'0}};
assign unack_limit = '{2{'0}};
assign window_full = '{2{1'b0}};
assign rx_retry_state = '{2{'0}};
