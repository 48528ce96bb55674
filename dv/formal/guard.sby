[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
~prove: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/common/azd_ram_1r1w.v rtl/link/azd_rx_commit_scan.v rtl/link/azd_rx_commit.v azd_commit_room_fv.sv --top azd_commit_room_fv
prep -top azd_commit_room_fv
# for the bit-level engine x constants become free values and unreset registers start at zero
prove: memory_map
prove: techmap
prove: opt -fast
prove: setundef -anyseq -undriven
prove: setundef -zero -init

[files]
rtl/include/azd_defs.vh ../../rtl/include/azd_defs.vh
rtl/include/azd_link.vh ../../rtl/include/azd_link.vh
rtl/common/azd_ram_1r1w.v ../../rtl/common/azd_ram_1r1w.v
rtl/link/azd_rx_commit_scan.v ../../rtl/link/azd_rx_commit_scan.v
rtl/link/azd_rx_commit.v ../../rtl/link/azd_rx_commit.v
azd_commit_room_fv.sv
