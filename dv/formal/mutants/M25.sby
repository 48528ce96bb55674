[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
# a port of the unit that the miter leaves open is an error, not a free input of each copy
! python3 mutate.py M25 .
read_slang -Werror=unconnected-input-port -I rtl/include rtl/tx/azd_tx_sched_engine.v azd_tx_sched_engine_mut.v dv/formal/mutants/azd_tx_sched_engine_miter.sv --top azd_tx_sched_engine_miter
prep -top azd_tx_sched_engine_miter
# an index past the end of a slot vector reads zero in both copies
techmap t:$shiftx
setundef -zero

[files]
dv/formal/mutants/mutate.py
dv/mutants.tsv dv/mutants.tsv
rtl/include rtl/include
rtl/tx/azd_tx_sched_engine.v rtl/tx/azd_tx_sched_engine.v
dv/formal/mutants/azd_tx_sched_engine_miter.sv dv/formal/mutants/azd_tx_sched_engine_miter.sv
