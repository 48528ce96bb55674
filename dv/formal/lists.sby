[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -Werror=unconnected-input-port -I include rtl/common/azd_ram_1r1w.v rtl/rx/azd_rx_lists.v azd_rx_lists_fv.sv --top azd_rx_lists_fv
prep -top azd_rx_lists_fv
# the link and descriptor rams start at zero
memory_map
setundef -zero -init

[files]
include/azd_defs.vh lists_include/azd_defs.vh
rtl/common/azd_ram_1r1w.v ../../rtl/common/azd_ram_1r1w.v
rtl/rx/azd_rx_lists.v ../../rtl/rx/azd_rx_lists.v
azd_rx_lists_fv.sv
