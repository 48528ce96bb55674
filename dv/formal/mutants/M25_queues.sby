[options]
# the queues offer no packet record during reset or in the first cycle after it
mode bmc
depth 4

[engines]
abc bmc3

[script]
! python3 mutate.py M25 gate keep
read_slang -I rtl/include rtl/common/azd_ram_1r1w.v rtl/tx/azd_tx_sched_engine.v rtl/tx/azd_tx_sched.v --top azd_tx_sched
prep -top azd_tx_sched
rename azd_tx_sched gold
design -stash gold
read_slang -I rtl/include rtl/common/azd_ram_1r1w.v gate/azd_tx_sched_engine.v rtl/tx/azd_tx_sched.v --top azd_tx_sched
prep -top azd_tx_sched
rename azd_tx_sched gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
read_verilog -sv -formal dv/formal/mutants/azd_tx_sched_queue_env.sv
hierarchy -top azd_tx_sched_queue_env
proc
chformal -lower
flatten
memory_map
opt_clean
# both copies start from their reset state, unreset registers at zero
sim -clock clk -resetn rst_n -rstlen 1 -n 0 -zinit -w
setundef -zero -init
# an index past the end reads zero in both copies, because the AIGER model takes no x
techmap t:$shiftx
setundef -undriven -anyseq
setundef -zero

[files]
dv/formal/mutants/azd_tx_sched_queue_env.sv dv/formal/mutants/azd_tx_sched_queue_env.sv
dv/formal/mutants/mutate.py
dv/mutants.tsv dv/mutants.tsv
rtl/include rtl/include
rtl/common/azd_ram_1r1w.v rtl/common/azd_ram_1r1w.v
rtl/tx/azd_tx_sched_engine.v rtl/tx/azd_tx_sched_engine.v
rtl/tx/azd_tx_sched.v rtl/tx/azd_tx_sched.v
