-GLANES=8
-Irtl/include
rtl/common/azd_ram_1r1w.v
rtl/align/azd_lane_order.v
rtl/align/azd_deskew_lane.v
rtl/align/azd_deskew.v
dv/unit/deskew/tb.sv
rtl/checkers/azd_deskew_lane_chk.sv
rtl/checkers/azd_deskew_chk.sv
