-Irtl/include
rtl/regs/azd_regs.v
dv/unit/regs/tb.sv
