[options]
mode prove

[engines]
abc pdr

[script]
! python3 mutate.py M04 .
read_slang -I rtl/include rtl/common/azd_sync.v rtl/lane/azd_scrambler.v rtl/lane/azd_crc32_64.v rtl/lane/azd_gearbox_rx.v rtl/lane/azd_block_lock.v rtl/lane/azd_mf_lock.v rtl/lane/azd_lane_rx.v azd_lane_rx_mut.v dv/formal/mutants/azd_lane_rx_miter.sv --top azd_lane_rx_miter
prep -top azd_lane_rx_miter
# unreset registers power up equal (zero) in both copies
setundef -zero -init

[files]
dv/formal/mutants/mutate.py
dv/mutants.tsv dv/mutants.tsv
rtl/include rtl/include
rtl/common/azd_sync.v rtl/common/azd_sync.v
rtl/lane/azd_scrambler.v rtl/lane/azd_scrambler.v
rtl/lane/azd_crc32_64.v rtl/lane/azd_crc32_64.v
rtl/lane/azd_gearbox_rx.v rtl/lane/azd_gearbox_rx.v
rtl/lane/azd_block_lock.v rtl/lane/azd_block_lock.v
rtl/lane/azd_mf_lock.v rtl/lane/azd_mf_lock.v
rtl/lane/azd_lane_rx.v rtl/lane/azd_lane_rx.v
dv/formal/mutants/azd_lane_rx_miter.sv dv/formal/mutants/azd_lane_rx_miter.sv
