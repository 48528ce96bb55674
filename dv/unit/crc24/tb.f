-Irtl/include
rtl/link/azd_crc24_beat.v
rtl/checkers/azd_crc24_beat_chk.sv
dv/unit/crc24/tb.sv
