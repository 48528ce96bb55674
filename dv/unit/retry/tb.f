-Irtl/include
rtl/common/azd_ram_1rw.v
rtl/retry/azd_retry_tx.v
rtl/retry/azd_retry_rx.v
rtl/checkers/azd_retry_tx_chk.sv
rtl/checkers/azd_retry_rx_chk.sv
dv/unit/retry/tb.sv
