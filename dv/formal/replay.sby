[tasks]
safety
halts
safety_pdr
progress
cover
cover_halts

[options]
safety: mode bmc
safety: depth 25
halts: mode bmc
halts: depth 24
safety_pdr: mode prove
progress: mode bmc
progress: depth 40
cover: mode cover
cover: depth 24
cover_halts: mode cover
cover_halts: depth 32

[engines]
safety: smtbmc bitwuzla
halts: smtbmc bitwuzla
safety_pdr: abc pdr
progress: smtbmc bitwuzla
cover: smtbmc bitwuzla
cover_halts: smtbmc bitwuzla

[script]
progress: read_slang -DFORMAL -DAZD_PROGRESS -DAZD_PROGRESS_BOUND=11 -I include -I rtl/include rtl/common/azd_ram_1rw.v rtl/retry/azd_retry_tx.v rtl/retry/azd_retry_rx.v azd_replay_env.sv azd_replay_chk.sv azd_replay_fv.sv --top azd_replay_fv
halts: read_slang -DFORMAL -DAZD_HALTS -I include -I rtl/include rtl/common/azd_ram_1rw.v rtl/retry/azd_retry_tx.v rtl/retry/azd_retry_rx.v azd_replay_env.sv azd_replay_chk.sv azd_replay_fv.sv --top azd_replay_fv
safety: read_slang -DFORMAL -I include -I rtl/include rtl/common/azd_ram_1rw.v rtl/retry/azd_retry_tx.v rtl/retry/azd_retry_rx.v azd_replay_env.sv azd_replay_chk.sv azd_replay_fv.sv --top azd_replay_fv
safety_pdr: read_slang -DFORMAL -I include -I rtl/include rtl/common/azd_ram_1rw.v rtl/retry/azd_retry_tx.v rtl/retry/azd_retry_rx.v azd_replay_env.sv azd_replay_chk.sv azd_replay_fv.sv --top azd_replay_fv
cover: read_slang -DFORMAL -I include -I rtl/include rtl/common/azd_ram_1rw.v rtl/retry/azd_retry_tx.v rtl/retry/azd_retry_rx.v azd_replay_env.sv azd_replay_chk.sv azd_replay_fv.sv --top azd_replay_fv
cover_halts: read_slang -DFORMAL -DAZD_HALTS -I include -I rtl/include rtl/common/azd_ram_1rw.v rtl/retry/azd_retry_tx.v rtl/retry/azd_retry_rx.v azd_replay_env.sv azd_replay_chk.sv azd_replay_fv.sv --top azd_replay_fv
prep -top azd_replay_fv

[files]
include/azd_defs.vh include/azd_defs.vh
rtl/include/azd_link.vh ../../rtl/include/azd_link.vh
rtl/include/azd_axi_pkt.vh ../../rtl/include/azd_axi_pkt.vh
rtl/common/azd_ram_1rw.v ../../rtl/common/azd_ram_1rw.v
rtl/retry/azd_retry_tx.v ../../rtl/retry/azd_retry_tx.v
rtl/retry/azd_retry_rx.v ../../rtl/retry/azd_retry_rx.v
azd_replay_env.sv
azd_replay_env_ports.svh
azd_replay_chk.sv
azd_replay_fv.sv
