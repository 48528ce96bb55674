-Irtl/include
rtl/align/azd_lane_order.v
rtl/align/azd_lane_map_tx.v
dv/unit/lane_map_tx/tb.sv
rtl/checkers/azd_lane_map_tx_chk.sv
