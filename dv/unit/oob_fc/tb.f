-Irtl/include
rtl/common/azd_sync.v
rtl/common/azd_reset_sync.v
rtl/common/azd_sync_handshake.v
rtl/common/azd_clk_fwd.v
rtl/fc/azd_oob_fc_tx.v
rtl/fc/azd_oob_fc_rx.v
rtl/checkers/azd_sync_chk.sv
rtl/checkers/azd_sync_handshake_chk.sv
rtl/checkers/azd_oob_fc_tx_chk.sv
rtl/checkers/azd_oob_fc_rx_chk.sv
dv/unit/oob_fc/tb.sv
