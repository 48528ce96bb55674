[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -Werror=unconnected-input-port -I include rtl/common/azd_ram_1r1w.v rtl/rx/azd_rx_row_fifo.v rtl/rx/azd_rx_rowpool.v azd_rowpool_fv.sv --top azd_rowpool_fv
prep -top azd_rowpool_fv
# the queue rams and unreset registers start at zero
memory_map
setundef -zero -init

[files]
include/azd_defs.vh include/azd_defs.vh
rtl/common/azd_ram_1r1w.v ../../rtl/common/azd_ram_1r1w.v
rtl/rx/azd_rx_row_fifo.v ../../rtl/rx/azd_rx_row_fifo.v
rtl/rx/azd_rx_rowpool.v ../../rtl/rx/azd_rx_rowpool.v
azd_rowpool_fv.sv
