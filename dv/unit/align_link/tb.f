-Irtl/include
rtl/common/azd_ram_1r1w.v
rtl/align/azd_lane_order.v
rtl/align/azd_lane_map_tx.v
rtl/align/azd_deskew_lane.v
rtl/align/azd_deskew.v
rtl/align/azd_link_mgr.v
rtl/checkers/azd_lane_map_tx_chk.sv
rtl/checkers/azd_deskew_lane_chk.sv
rtl/checkers/azd_deskew_chk.sv
rtl/checkers/azd_link_mgr_chk.sv
dv/unit/align_link/tb.sv
