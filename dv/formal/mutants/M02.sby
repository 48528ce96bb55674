[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# a port of the unit that the miter leaves open is an error, not a free input of each copy
! python3 mutate.py M02 .
read_slang -Werror=unconnected-input-port -I rtl/include rtl/lane/azd_scrambler.v rtl/lane/azd_crc32_64.v rtl/lane/azd_disparity.v rtl/lane/azd_gearbox_tx.v rtl/lane/azd_lane_tx.v azd_lane_tx_mut.v dv/formal/mutants/azd_lane_tx_miter.sv --top azd_lane_tx_miter
prep -top azd_lane_tx_miter
# unreset registers power up equal (zero) in both copies
setundef -zero -init

[files]
dv/formal/mutants/mutate.py
dv/mutants.tsv dv/mutants.tsv
rtl/include rtl/include
rtl/lane/azd_scrambler.v rtl/lane/azd_scrambler.v
rtl/lane/azd_crc32_64.v rtl/lane/azd_crc32_64.v
rtl/lane/azd_disparity.v rtl/lane/azd_disparity.v
rtl/lane/azd_gearbox_tx.v rtl/lane/azd_gearbox_tx.v
rtl/lane/azd_lane_tx.v rtl/lane/azd_lane_tx.v
dv/formal/mutants/azd_lane_tx_miter.sv dv/formal/mutants/azd_lane_tx_miter.sv
