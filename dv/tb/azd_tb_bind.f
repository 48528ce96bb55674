rtl/checkers/azd_tx_queue_chk.sv
rtl/checkers/azd_tx_sched_chk.sv
rtl/checkers/azd_burst_pack_chk.sv
rtl/checkers/azd_ctrl_stamp_chk.sv
rtl/checkers/azd_crc24_beat_chk.sv
rtl/checkers/azd_rx_parse_chk.sv
rtl/checkers/azd_rx_commit_chk.sv
rtl/checkers/azd_sync_chk.sv
