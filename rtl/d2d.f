rtl/common/azd_ram_1rw.v
rtl/common/azd_ram_1r1w.v
rtl/common/azd_sync.v
rtl/common/azd_reset_sync.v
rtl/lane/azd_scrambler.v
rtl/lane/azd_crc32_64.v
rtl/lane/azd_disparity.v
rtl/lane/azd_gearbox_tx.v
rtl/lane/azd_gearbox_rx.v
rtl/lane/azd_block_lock.v
rtl/lane/azd_mf_lock.v
rtl/lane/azd_lane_tx.v
rtl/lane/azd_lane_rx.v
rtl/align/azd_lane_order.v
rtl/align/azd_lane_map_tx.v
rtl/align/azd_deskew_lane.v
rtl/align/azd_deskew.v
rtl/align/azd_link_mgr.v
rtl/tx/azd_tx_queue.v
rtl/tx/azd_tx_sched_engine.v
rtl/tx/azd_tx_sched.v
rtl/tx/azd_burst_pack_fifo.v
rtl/tx/azd_burst_pack.v
rtl/tunnel/azd_proto_txq.v
rtl/tunnel/azd_axi_req_addrq.v
rtl/tunnel/azd_axi_req_pack.v
rtl/tunnel/azd_axi_req_rsp.v
rtl/tunnel/azd_axi_req.v
rtl/retry/azd_retry_tx.v
rtl/retry/azd_retry_rx.v
rtl/link/azd_crc24_beat.v
rtl/link/azd_ctrl_stamp.v
rtl/link/azd_rx_parse.v
rtl/link/azd_rx_commit_scan.v
rtl/link/azd_rx_commit.v
rtl/rx/azd_rx_row_fifo.v
rtl/rx/azd_rx_rowpool.v
rtl/rx/azd_rx_lists.v
rtl/rx/azd_rx_egress.v
rtl/rx/azd_rx_reasm.v
rtl/tunnel/azd_proto_rxbuf.v
rtl/tunnel/azd_axi_cpl.v
rtl/tunnel/azd_msg_rxbuf.v
rtl/tunnel/azd_msg.v
rtl/fc/azd_fc_cal_rx.v
rtl/fc/azd_fc.v
rtl/regs/azd_regs.v
rtl/top/azd_core.v
rtl/top/azd_d2d_top.v
