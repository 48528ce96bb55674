-Irtl/include
rtl/common/azd_ram_1r1w.v
rtl/link/azd_crc24_beat.v
rtl/link/azd_ctrl_stamp.v
rtl/link/azd_rx_parse.v
rtl/link/azd_rx_commit_scan.v
rtl/link/azd_rx_commit.v
rtl/checkers/azd_crc24_beat_chk.sv
rtl/checkers/azd_ctrl_stamp_chk.sv
rtl/checkers/azd_rx_parse_chk.sv
rtl/checkers/azd_rx_commit_chk.sv
dv/unit/parse/tb.sv
