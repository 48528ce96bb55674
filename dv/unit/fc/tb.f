-Irtl/include
rtl/fc/azd_fc_cal_rx.v
rtl/fc/azd_fc.v
dv/unit/fc/tb.sv
