-Irtl/include
rtl/common/azd_ram_1r1w.v
rtl/tunnel/azd_proto_rxbuf.v
rtl/tunnel/azd_axi_cpl.v
rtl/checkers/azd_proto_rxbuf_chk.sv
rtl/checkers/azd_axi_hs_chk.sv
rtl/checkers/azd_axi_cpl_chk.sv
dv/unit/axi_cpl/tb.sv
