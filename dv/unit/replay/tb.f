-Idv/formal/include
-Idv/formal
-Irtl/include
rtl/common/azd_ram_1rw.v
rtl/retry/azd_retry_tx.v
rtl/retry/azd_retry_rx.v
dv/formal/azd_replay_env.sv
dv/formal/azd_replay_chk.sv
dv/unit/replay/tb.sv
