-Irtl/include
rtl/common/azd_ram_1r1w.v
rtl/tx/azd_tx_queue.v
rtl/tx/azd_tx_sched_engine.v
rtl/tx/azd_tx_sched.v
rtl/tx/azd_burst_pack.v
dv/unit/tx_sched/tb.sv
