-Irtl/include
rtl/common/azd_reset_sync.v
rtl/lane/azd_scrambler.v
rtl/lane/azd_crc32_64.v
rtl/lane/azd_disparity.v
rtl/lane/azd_gearbox_tx.v
rtl/lane/azd_lane_tx.v
rtl/checkers/azd_lane_tx_chk.sv
dv/unit/lane_tx/tb.sv
