-Irtl/include
rtl/common/azd_ram_1r1w.v
rtl/tx/azd_tx_queue.v
rtl/tx/azd_tx_sched_engine.v
rtl/tx/azd_tx_sched.v
rtl/tx/azd_burst_pack_fifo.v
rtl/tx/azd_burst_pack.v
rtl/checkers/azd_tx_queue_chk.sv
rtl/checkers/azd_tx_sched_chk.sv
rtl/checkers/azd_burst_pack_chk.sv
dv/unit/tx_sched/tb.sv
