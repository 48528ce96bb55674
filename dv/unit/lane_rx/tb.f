-Irtl/include
rtl/common/azd_sync.v
rtl/lane/azd_scrambler.v
rtl/lane/azd_crc32_64.v
rtl/lane/azd_disparity.v
rtl/lane/azd_gearbox_tx.v
rtl/lane/azd_lane_tx.v
rtl/lane/azd_gearbox_rx.v
rtl/lane/azd_block_lock.v
rtl/lane/azd_mf_lock.v
rtl/lane/azd_lane_rx.v
rtl/checkers/azd_lane_tx_chk.sv
rtl/checkers/azd_lane_rx_chk.sv
dv/unit/lane_rx/tb.sv
