-Irtl/include
rtl/common/azd_ram_1r1w.v
rtl/rx/azd_rx_row_fifo.v
rtl/rx/azd_rx_rowpool.v
rtl/rx/azd_rx_lists.v
rtl/rx/azd_rx_egress.v
rtl/rx/azd_rx_reasm.v
rtl/checkers/azd_rx_reasm_chk.sv
rtl/checkers/azd_rx_lists_chk.sv
rtl/checkers/azd_rx_rowpool_chk.sv
dv/unit/reasm/tb.sv
