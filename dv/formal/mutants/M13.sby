[tasks]
stream
strict

[options]
mode prove

[engines]
abc pdr

[script]
! python3 mutate.py M13 .
stream: read_slang -I rtl/include rtl/common/azd_ram_1r1w.v rtl/rx/azd_rx_egress.v azd_rx_egress_mut.v dv/formal/mutants/azd_rx_egress_miter.sv --top azd_rx_egress_miter
strict: read_slang -G STRICT=1 -I rtl/include rtl/common/azd_ram_1r1w.v rtl/rx/azd_rx_egress.v azd_rx_egress_mut.v dv/formal/mutants/azd_rx_egress_miter.sv --top azd_rx_egress_miter
prep -top azd_rx_egress_miter
# memories and unreset registers power up equal (zero) in both copies
memory_map
setundef -zero -init

[files]
dv/formal/mutants/mutate.py
dv/mutants.tsv dv/mutants.tsv
rtl/include rtl/include
rtl/common/azd_ram_1r1w.v rtl/common/azd_ram_1r1w.v
rtl/rx/azd_rx_egress.v rtl/rx/azd_rx_egress.v
dv/formal/mutants/azd_rx_egress_miter.sv dv/formal/mutants/azd_rx_egress_miter.sv
