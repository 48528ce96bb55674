-Irtl/include
+define+RXBUF_TAG
rtl/common/azd_ram_1r1w.v
rtl/tunnel/azd_proto_rxbuf.v
rtl/checkers/azd_proto_rxbuf_chk.sv
dv/unit/proto_rxbuf/tb.sv
