-Irtl/include
rtl/link/azd_crc24_beat.v
dv/unit/crc24/tb.sv
