-Irtl/include
rtl/common/azd_ram_1r1w.v
rtl/tunnel/azd_proto_txq.v
rtl/tunnel/azd_axi_req_addrq.v
rtl/tunnel/azd_axi_req_pack.v
rtl/tunnel/azd_axi_req_rsp.v
rtl/tunnel/azd_axi_req.v
rtl/checkers/azd_proto_txq_chk.sv
rtl/checkers/azd_axi_hs_chk.sv
rtl/checkers/azd_axi_req_chk.sv
dv/unit/axi_req/tb.sv
