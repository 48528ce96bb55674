-GBUILD=1
-Irtl/include
rtl/align/azd_lane_order.v
rtl/align/azd_link_mgr.v
dv/unit/link_mgr/tb.sv
rtl/checkers/azd_link_mgr_chk.sv
