-Irtl/include
rtl/tunnel/azd_axi_req_rsp.v
dv/unit/axi_rsp/tb.sv
