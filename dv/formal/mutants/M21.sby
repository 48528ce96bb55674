[tasks]
d2d
c2c

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# a port of the unit that the miter leaves open is an error, not a free input of each copy
! python3 mutate.py M21 .
d2d: read_slang -Werror=unconnected-input-port -I rtl/include rtl/common/azd_ram_1r1w.v rtl/link/azd_rx_commit_scan.v rtl/link/azd_rx_commit.v azd_rx_commit_mut.v dv/formal/mutants/azd_rx_commit_miter.sv --top azd_rx_commit_miter -G BUILD=0
c2c: read_slang -Werror=unconnected-input-port -I rtl/include rtl/common/azd_ram_1r1w.v rtl/link/azd_rx_commit_scan.v rtl/link/azd_rx_commit.v azd_rx_commit_mut.v dv/formal/mutants/azd_rx_commit_miter.sv --top azd_rx_commit_miter -G BUILD=1
prep -top azd_rx_commit_miter
memory_map
# unreset registers power up equal (zero) in both copies
setundef -zero -init

[files]
dv/formal/mutants/mutate.py
dv/mutants.tsv dv/mutants.tsv
rtl/include rtl/include
rtl/common/azd_ram_1r1w.v rtl/common/azd_ram_1r1w.v
rtl/link/azd_rx_commit_scan.v rtl/link/azd_rx_commit_scan.v
rtl/link/azd_rx_commit.v rtl/link/azd_rx_commit.v
dv/formal/mutants/azd_rx_commit_miter.sv dv/formal/mutants/azd_rx_commit_miter.sv
