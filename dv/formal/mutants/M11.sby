[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# a port of the unit that the miter leaves open is an error, not a free input of each copy
! python3 mutate.py M11 .
read_slang -Werror=unconnected-input-port -I rtl/include rtl/align/azd_lane_order.v rtl/align/azd_link_mgr.v azd_link_mgr_mut.v dv/formal/mutants/azd_link_mgr_miter.sv --top azd_link_mgr_miter
prep -top azd_link_mgr_miter
# unreset registers power up equal (zero) in both copies
setundef -zero -init

[files]
dv/formal/mutants/mutate.py
dv/mutants.tsv dv/mutants.tsv
rtl/include rtl/include
rtl/align/azd_lane_order.v rtl/align/azd_lane_order.v
rtl/align/azd_link_mgr.v rtl/align/azd_link_mgr.v
dv/formal/mutants/azd_link_mgr_miter.sv dv/formal/mutants/azd_link_mgr_miter.sv
