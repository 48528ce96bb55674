[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
! python3 mutate.py M04 gate keep
read_slang -I rtl/include rtl/common/azd_sync.v rtl/lane/azd_scrambler.v rtl/lane/azd_crc32_64.v rtl/lane/azd_gearbox_rx.v rtl/lane/azd_block_lock.v rtl/lane/azd_mf_lock.v rtl/lane/azd_lane_rx.v --top azd_lane_rx
prep -top azd_lane_rx
flatten
rename azd_lane_rx gold
design -stash gold
read_slang -I rtl/include rtl/common/azd_sync.v rtl/lane/azd_scrambler.v rtl/lane/azd_crc32_64.v rtl/lane/azd_gearbox_rx.v rtl/lane/azd_block_lock.v rtl/lane/azd_mf_lock.v gate/azd_lane_rx.v --top azd_lane_rx
prep -top azd_lane_rx
flatten
rename azd_lane_rx gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# every register but the faulty one becomes an output, so that the miter asserts the
# register correspondence that the induction needs; the faulty one follows its input
# one cycle after reset, which a depth of 2 covers
expose -dff -shared */w:* */w:lrx_crc_sync_s5 %d
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt_clean
# both copies start from their reset state, unreset registers at zero
sim -clock in_clk -resetn in_rst_n -rstlen 1 -n 0 -zinit -w
setundef -zero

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
