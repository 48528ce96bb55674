# one model class per adapter, compiled file by file
dv/tb/azd_tb.vlt
--output-groups 0
-Irtl/include
-Idv/tb
-f rtl/d2d.f
# modules of the other build, found by name, so that the bench elaborates either build
-y rtl/align
-y rtl/common
-y rtl/fc
-y rtl/lane
-y rtl/link
-y rtl/regs
-y rtl/retry
-y rtl/rx
-y rtl/top
-y rtl/tx
rtl/checkers/azd_deskew_chk.sv
rtl/checkers/azd_deskew_lane_chk.sv
rtl/checkers/azd_lane_map_tx_chk.sv
rtl/checkers/azd_lane_rx_chk.sv
rtl/checkers/azd_lane_tx_chk.sv
rtl/checkers/azd_link_mgr_chk.sv
rtl/checkers/azd_rx_lists_chk.sv
rtl/checkers/azd_rx_reasm_chk.sv
rtl/checkers/azd_rx_rowpool_chk.sv
rtl/checkers/azd_proto_txq_chk.sv
rtl/checkers/azd_axi_hs_chk.sv
rtl/checkers/azd_axi_req_chk.sv
rtl/checkers/azd_proto_rxbuf_chk.sv
rtl/checkers/azd_axi_cpl_chk.sv
rtl/checkers/azd_msg_rxbuf_chk.sv
rtl/checkers/azd_msg_chk.sv
# checkers of the link-layer units, bound to every instance
-f dv/tb/azd_tb_bind.f
rtl/checkers/azd_retry_tx_chk.sv
rtl/checkers/azd_retry_rx_chk.sv
dv/tb/azd_tb_pkg.sv
dv/tb/azd_ref_pkg.sv
dv/tb/azd_phy_model.sv
dv/tb/azd_lane_mon.sv
dv/tb/azd_lane_gen.sv
dv/tb/azd_beat_dec.sv
dv/tb/azd_axis_src.sv
dv/tb/azd_axis_sink.sv
dv/tb/azd_apb_master.sv
dv/tb/azd_axi_master.sv
dv/tb/azd_axi_slave.sv
dv/tb/azd_db_model.sv
dv/tb/azd_oob_model.sv
dv/tb/azd_tb_side.sv
dv/tb/tb.sv
dv/tb/azd_tb_cover.sv
