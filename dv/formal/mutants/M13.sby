[tasks]
stream
strict

[options]
stream: mode prove
stream: depth 1
# the keep mask of the first transfer after reset differs while tvalid is low
strict: mode bmc
strict: depth 12
strict: expect fail

[engines]
smtbmc bitwuzla

[script]
# a port of the unit that the miter leaves open is an error, not a free input of each copy
! python3 mutate.py M13 .
stream: read_slang -Werror=unconnected-input-port -I rtl/include dv/formal/mutants/azd_ram_1r1w_free.sv rtl/rx/azd_rx_egress.v azd_rx_egress_mut.v dv/formal/mutants/azd_rx_egress_miter.sv --top azd_rx_egress_miter
strict: read_slang -G STRICT=1 -Werror=unconnected-input-port -I rtl/include dv/formal/mutants/azd_ram_1r1w_free.sv rtl/rx/azd_rx_egress.v azd_rx_egress_mut.v dv/formal/mutants/azd_rx_egress_miter.sv --top azd_rx_egress_miter
prep -top azd_rx_egress_miter
# unreset registers power up equal (zero) in both copies, and the ram's read value is free
setundef -zero -init
setundef -undriven -anyseq

[files]
dv/formal/mutants/mutate.py
dv/mutants.tsv dv/mutants.tsv
rtl/include rtl/include
dv/formal/mutants/azd_ram_1r1w_free.sv dv/formal/mutants/azd_ram_1r1w_free.sv
rtl/rx/azd_rx_egress.v rtl/rx/azd_rx_egress.v
dv/formal/mutants/azd_rx_egress_miter.sv dv/formal/mutants/azd_rx_egress_miter.sv
