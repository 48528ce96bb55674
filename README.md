# Azmidi-D2D

Azmidi-D2D is a channelized die-to-die link adapter. It carries 64 packet
channels, a 512-bit AXI4 memory tunnel and a doorbell message channel over
16 lanes of 64b/67b-framed blocks, with link-level replay and degrade from 16
to 8 lanes. The D2D build joins the forwarding die of a chiplet switch to its
buffer-and-lookup die. The C2C build drives an external co-processor over
eight lanes with out-of-band flow control and no replay.

```
 s0/s1 AXI4-Stream -> tx_queue x2 -> tx_sched -> burst_pack -> retry_tx -> ctrl_stamp -> lane_map_tx -> lane_tx x16 -> PHY
                                        ^ XON/XOFF                ^ ack, requests   ^ calendar, ack, CRC24
 m0/m1 AXI4-Stream <- rx_reasm x2 <- rx_commit <- retry_rx <- rx_parse <- deskew <- lane_rx x16 <- PHY
                           |  occupancy                         | calendar
                           +-----------> fc <-------------------+
 link_mgr: bring-up, lane health, 8-lane degrade, retrain, reset epoch      regs: APB, counters, interrupt
```

## Features

- 16 lanes at 64 bits per lane per 360 MHz core cycle (368.64 Gb/s raw), one
  1024-bit beat per cycle in each direction.
- Per lane: 64b/67b framing with inversion and a running disparity bound of
  plus or minus 96, the x^58+x^39+1 scrambler, a metaframe of sync,
  scrambler-state, skip and diagnostic words with CRC32, block and metaframe
  lock with hysteresis, and skip removal tolerant of retimers.
- Deskew over up to 32 blocks, 16-lane and 8-lane maps.
- Bursts bounded by BurstMax and BurstShort with the BurstMin enhancement,
  burst and idle control words with CRC24 over 16 words per cycle at any
  position, deficit round robin over 67 channels.
- In-band calendar flow control with the reset-calendar rule and a calendar
  age limit.
- Go-back-N replay with a 256-beat replay buffer, sequence numbers and
  acknowledges in the control words, the beat's sequence number folded into
  every burst and idle word's CRC24, link beats for retry requests.
- Per-slice reassembly pools that forward each committed burst at once.
- APB registers, 22 event counters (packet counters count up to two
  packets per cycle) and an interrupt.
- C2C build (`azd_c2c_top`): the same core on 8 lanes with packet channels
  only and no replay. Flow control travels out of band on FC_CLK, FC_DATA and
  FC_SYNC at 90 MHz, two calendar entries per period with a CRC4, and a
  failed round, a missing or misplaced FC_SYNC or a reset of the receive
  domain holds every channel at XOFF until a good round arrives. Corrupted
  packets are delivered with the error flag on EOP, and a packet lost to an
  error is followed by a flagged packet on its channel.

The specification is in `doc/` (reStructuredText), starting at
`doc/index.rst`. The port and register reference is `doc/interface.rst`. The
software register header is `sw/azd_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one module per file, `rtl/include/` localparam files, `rtl/checkers/` bound SystemVerilog checkers, `rtl/d2d.f` and `rtl/c2c.f` file lists |
| `dv/` | unit benches in `dv/unit/`, the back-to-back top-level bench in `dv/tb/`, the gate-level bench in `dv/gate/`, test lists, mutant table |
| `doc/` | specification |
| `model/` | Murphi models of the retry protocol |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | C register header |
| `scripts/` | test runner and mutant runner |

## Use

The test command is `make ci`. It runs:

- `make lint`: Verilator `-Wall`, slang and Icarus `-g2005` on each shipped
  build;
- `make elab`: Yosys with slang reads each build and checks for latches,
  combinational loops, undriven and multiply driven nets;
- `make formal`: the SymbiYosys proofs of `dv/formal` (replay, the row
  pool and the ownership rules of the reassembly lists at small widths, the
  commit guard), one line per proof with its depth;
- `make mutants`: the one-line faults of `dv/mutants.tsv`, each applied to a
  copy of the design and run against the test named in its row, and the
  equivalence proof of each fault that survives;
- `make test`: every unit bench and the top-level bench of each build,
  ending with an `N passed, N failed` line. A test list line that fails as a
  listed known issue ends in a comment of the form
  `# known-issue: reason | expect: text`, where the text after `expect:` is
  part of the line that reports the expected failure. Such a run is reported
  as KNOWN and does not fail `make test` only when every failure line of its
  log holds that text, apart from the testbench's closing error total and the
  simulator's stop line, and the run stopped through the testbench or an
  assertion. Any other failure, a missing expected failure, a crash, a
  watchdog or a wall-clock time-out fails the run, and a run that passes is
  reported as passing and listed as a known issue. Every bench
  is built with line, branch and cover-point coverage, and every run writes
  its own coverage data;
- `make coverage`: merges the data of the last `make test` and reports line
  and branch coverage of `rtl/` against 90% and the cover points of the test
  plan. A cover point that no test hits yet is listed with its reason in
  `dv/coverage_known.txt`, reported, and does not fail the target. A file of
  `rtl/` without line points fails the target unless `dv/coverage.vlt`
  gives its reason.

`make ci` starts `make test` first and runs the other stages beside it, and
prints the test log last. In a fresh clone on an 8-core machine it took 26
minutes.

Outside CI, `make model` runs the Murphi models (needs the `rumur` package),
`make soak` runs the 500,000-cycle error soak, `make synth` synthesizes and
times a block on ASAP7, and `make pnr` takes the units listed in `PNR_UNITS`
through place and route. `make gate` and `make gate_test` simulate the
synthesized C2C top with the platform's cell models and need a
`make synth SYN_TOP=azd_c2c_top` first.

## Measured results

Figures of the reset configuration (BurstMax 256, BurstShort 64, BurstMin
64 bytes, metaframe 2048 blocks unless stated), two adapters back to back
through the lane PHY model. D2D lane capacity after 64b/67b framing is
16 lanes x 64/67 words x (L - 4)/L x 8 bytes, 122.03 bytes per cycle, and
C2C capacity is half of that, 61.02 bytes per cycle. Packet rates are
payload delivered at egress, the lower of the two directions.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| D2D, uniform 64 to 1518-byte packets, all channels at XON | 96.1% | 92% | `make test` (top_rate_uniform) |
| D2D, 64-byte packets, all channels | 88.9% | 85% | `make test` (top_rate_64) |
| D2D, 64-byte packets, one slice (reported) | 52.2% | none | `make test` (top_rate_one_slice) |
| D2D, 1518-byte packets, six sinks stalled (reported) | 96.7% | none | `make test` (top_rate_1518) |
| one channel of 1518-byte packets alone | 91.2% | 90% | `make test` (top_single_channel) |
| one channel of 64-byte packets alone, packets per cycle | 0.998 | 0.85 | `make test` (top_single_channel_64) |
| goodput at 1e-6 errors per bit per lane, 50,000-cycle windows | 89.8% of error-free | 80% | `make test` (top_error_soak) |
| goodput at 1e-6 errors per bit per lane, 506,056 cycles, error bursts and retimer skips | 89.2% of error-free | 80% | `make soak` (top_soak) |
| traffic resumed after one lane sticks, metaframe 2048 blocks | 2.27 metaframes (4,858 cycles) | 8 metaframes | `make test` (top_lane_stuck_mf2048) |
| traffic resumed after one lane sticks, metaframe 256 blocks | 3.89 metaframes (1,042 cycles) | 8 metaframes | `make test` (top_lane_stuck) |
| tunnel, one receive direction failed (metaframe 256): far side's LINK_FAIL after the failing side's, then cycles to the last transaction ended at the failing and the far side, seeds 1 and 2 | 294 and 294; 117 and 417, 182 and 432 | 638 (two metaframes and 100 cycles); the bound of doc/interface.rst, 174 and 797, 182 and 777 | `make test` (top_one_way_fail) |
| tunnel writes, 16-beat 512-bit INCR, packet channels idle, W beats per cycle | 0.980 | 0.90 | `make test` (top_axi_rate_write) |
| tunnel reads, 16-beat 512-bit INCR, packet channels idle, R beats per cycle | 1.000 | 0.90 | `make test` (top_axi_rate_read) |
| tunnel beside full packet load on every channel, W and R beats per cycle (reported) | 0.024 each | none | `make test` (top_axi_rate_loaded) |
| doorbell wait under BurstMax load on all 64 packet channels, words after the message slot takes it | 32 | one BurstMax (32 words) plus the burst's control word | `make test` (top_msg_latency) |
| rows gained by a slice after its XOFF commit, 32 blocks of skew both ways, metaframe 2048 blocks | 171 rows in 182 cycles | headroom 228 rows | `make test` (top_fc_loop_mf2048) |
| the same, metaframe 256 blocks | 168 rows in 181 cycles | headroom 228 rows | `make test` (top_fc_loop) |
| acknowledge round trip, longest error-free case (retimers four blocks late, 32 blocks of skew both ways), beats numbered, metaframe 2048 blocks | 167 | RETRY.UNACK_LIMIT 184, no cycle held by a full window | `make test` (top_ack_window_retimer_mf2048) |
| the same, metaframe 256 blocks | 167 | RETRY.UNACK_LIMIT 184, no cycle held by a full window | `make test` (top_ack_window_retimer) |
| C2C, uniform 64 to 1518-byte packets | 96.1% | 92% | `make test` (top_c2c_rate_uniform) |
| C2C, 64-byte packets | 88.9% | 85% | `make test` (top_c2c_rate_64) |
| C2C, out-of-band part of the flow-control loop, worst of 80 changes | 292 cycles | none | `make test` (oob_fc bench, oob_loop_b) |
| C2C, rows gained by a slice after its XOFF, four episodes | 149 rows in 315 cycles | headroom 197 rows | `make test` (top_c2c_fc_loop) |

The C2C runs drive the two `fc_clk` inputs 470 and 421 ppm above 90 MHz with
300 ppm of drift (seed 1). The tunnel rates use a far memory that is always
ready, over three metaframes. With every packet channel loaded, channel 64
gets its DRR share of one in 66 channels (doc/link_format.rst). The
doorbell wait counts every word that leaves the packer after the message
slot takes the message, for 200 messages behind 2048-byte packets. The
`make soak` figure was measured once, on the design before its last
threshold and completer changes, with AXI and doorbell traffic, seed 1 and a
100,000-cycle error-free window of the same run, and all 164,135 packets
were delivered once, in order and unchanged.

Every top-level run checks each channel's data exactly (order, no loss, no
duplication), the pool bound, the XOFF bound of doc/flow_control.rst and the
disparity bound. Tunnel runs check every response and read beat against a
reference memory and every request issued on the far `m_axi` against the one
accepted on `s_axi`. In C2C the scoreboard requires every flagged packet to
be whole words of one packet sent on its channel, and every lost packet to be
followed by a flagged packet on its channel. The link-fault tests
(`top_block_slip` to `top_fault_mix`, doc/verification.rst) inject each
fault of the requirements under packet and tunnel traffic and compare every
counter and interrupt bit read over APB with what was injected.
`top_seq_gap`, `top_reverse_stall` and `top_align_loss` do the same for
SEQ_GAP, CAL_TIMEOUT, ACK_TIMEOUT and ALIGN_LOSS, and `top_counter_clear`
clears the packet counters with packet ends in the cycle of the clearing
write.

Synthesis of units alone on ASAP7 at the slow corner, in earlier runs with
the core clock constrained at 2,780 ps and 834 ps port delays, before
placement:

| Unit | Cells | Setup slack | Run |
| --- | --- | --- | --- |
| `azd_tx_sched` | 69,083 | +276 ps | `make synth SYN_TOP=azd_tx_sched` |
| `azd_burst_pack`, with the doorbell merge at its output | 50,458 | +677 ps | `make synth SYN_TOP=azd_burst_pack` |
| `azd_burst_pack` before the rebuild | 156,807 | +496 ps | `make synth SYN_TOP=azd_burst_pack` |
| `azd_axi_req` | 102,437 | +658 ps | `make synth SYN_TOP=azd_axi_req` |
| `azd_axi_cpl` (64 register-file macros) | 99,916 | +564 ps | `make synth SYN_TOP=azd_axi_cpl` |
| `azd_rx_reasm` | 114,304 | +1023 ps | `make synth SYN_TOP=azd_rx_reasm` |
| `azd_msg_rxbuf`, doorbell receive buffer (4 register-file macros) | 3,080 | +1217 ps | `make synth SYN_TOP=azd_msg_rxbuf` |

The other units met timing alone in earlier runs. Their place and route
results follow the synthesis of the tops.

`make synth` of a top times the synthesized netlist at 360 MHz (2,777.77
ps) and 90 MHz (11,111.11 ps) with 833 ps core port delays, before
placement and with ideal clocks: setup and recovery at the slow corner and
removal at the fast corner. Before placement `repair_design` inserts no
buffer, so each reset tree below a reset synchronizer is first built as a
balanced tree of buffers with at most 16 loads each and then sized. The
tree has no wire. The release of the core reset is therefore timed to every
unit, and the figures include recovery, removal and the paths from a reset
synchronizer through logic to data pins and outputs (such as the core reset
into `prdata` and `pslverr`). The one exception is the asynchronous pin of
each reset synchronizer stage, which the raw reset input clears. Hold is not
checked before placement. The run fails on negative setup, recovery or
removal slack and on any unclocked register pin, unconstrained endpoint,
port without a delay or clock port without a clock, each counted by
OpenSTA's `check_setup` and printed in `synth_timing.txt`.

`make synth SYN_TOP=azd_d2d_top` (commit 00da044) maps 1,538,998 cells,
584 of them RAM macros, in 362,141 µm², and passes. With 5,181 reset tree
buffers, the worst setup slack is +236 ps and the total negative slack 0
at the slow corner, recovery included. The worst recovery slack is +2,443
ps at the slow corner and the worst removal slack +110 ps at the fast
corner. Every count of `check_setup` is 0. The worst path runs from the
candidate register of a scheduler engine (`sch_cand_q`) to the record
registers of transmit queue 0. The slacks in the table are the worst over
the endpoints of each unit, setup over data pins and outputs and recovery
over asynchronous pins, each the worse of the two corners. The cells per
unit are those of an earlier run on commit 3ef4be4 (1,791,602 cells in
all), timed at 2,780 ps by the earlier script, which left out every path
from a reset synchronizer. That run also predates the current packer, whose
datapath was rebuilt afterwards to 50,458 cells alone.

| D2D unit | Cells (3ef4be4) | Worst setup slack | Worst recovery slack |
| --- | --- | --- | --- |
| `u_msg`, doorbell unit with its buffer | 245,111 (buffer alone) | +1224 ps | +2477 ps |
| `u_axi_cpl` | 172,830 | +1142 ps | +2477 ps |
| `u_lane_tx`, 16 lanes | 127,353 | +2064 ps | +2443 ps |
| `u_lane_rx`, 16 lanes | 118,192 | +1634 ps | +2443 ps |
| `u_rx_reasm0`, `u_rx_reasm1` | 118,180 and 118,073 | +844 and +922 ps | +2477 and +2477 ps |
| `u_axi_req` | 114,967 | +466 ps | +2457 ps |
| `u_tx_sched` | 86,049 | +749 ps | +2457 ps |
| `u_rsp_buf` | 85,629 | +677 ps | +2477 ps |
| `u_rsp_txq` | 71,979 | +466 ps | +2477 ps |
| `u_tx_queue0`, `u_tx_queue1` | 71,001 and 71,001 | +236 and +236 ps | +2477 and +2477 ps |
| `u_burst_pack` | 63,934 | +646 ps | +2443 ps |
| `u_ctrl_stamp` | 62,823 | +1384 ps | +2445 ps |
| `u_rx_commit` | 61,660 | +1827 ps | +2457 ps |
| `u_rx_parse` | 57,791 | +1337 ps | +2446 ps |
| `u_deskew` | 39,779 | +1749 ps | +2472 ps |
| `u_retry_tx` | 37,022 | +1301 ps | +2446 ps |
| `u_lane_map_tx` | 36,235 | +1746 ps | +2444 ps |
| `u_regs` | 13,024 | +1031 ps | +2451 ps |
| `u_fc` | 8,646 | +1770 ps | +2457 ps |
| `u_retry_rx` | 5,480 | +1513 ps | +2457 ps |
| `u_link_mgr` | 4,127 | +1729 ps | +2445 ps |
| top, its own logic | | +575 ps | +2475 ps |
| total | 1,791,602 (1,538,998 on 00da044) | +236 ps | +2443 ps |

In the run on 3ef4be4 the doorbell buffer (`u_msg_buf`) was 16 banks of 32 x 64 bits.
Each bank was below the 4,096 bits from which the RAM wrapper uses a macro,
so the buffer was built of flip-flops and took 14% of the cells and 8% of
the area. It now holds its 512 messages in one RAM of 512 x 64 bits, four
register-file macros, and takes 3,080 cells alone, the four macros
included (`make synth SYN_TOP=azd_msg_rxbuf`). In each reassembly slice, the live-value table of `azd_rx_lists`
(2048 x 2 bits, three write ports and one read port) is 26,797 cells and
3,755 µm² when synthesized alone, 59% of the cells of `azd_rx_lists` and 23%
of the slice. It stays in flip-flops, because the wrapper's RAMs have one
write port and a table built of them would need a read before each write.

The slang front end makes a module of every instance (704 in D2D, 459 in
C2C, among them 234 and 98 RAM wrappers). Before synthesis,
`syn/share_modules.tcl` merges instances whose elaborated modules are
identical back into one module (417 of 704 in D2D, 195 of 459 in C2C), and
every module used more than once is kept whole, so that the lanes, the
deskew lanes, the slice lists and the RAM banks are optimized and mapped
once. The flow still runs
the coarse passes twice under `SYNTH_HIERARCHICAL`, once to size the modules
for `SYNTH_MINIMUM_KEEP_SIZE` and once after flattening the small ones.

| Run | Yosys wall time | Of it, mapping | Yosys peak memory | `make synth` before timing |
| --- | --- | --- | --- | --- |
| D2D, one module per instance (commit 8ecdccb) | 113 min | 67 min | 4.4 GB | not recorded |
| D2D, identical instances merged | 48 min | 33 min | 2.7 GB | 52 min, 6.2 GB peak in the netlist load |
| C2C, one module per instance (earlier design) | not recorded | 31 min | 3.3 GB | 79 min |
| C2C, identical instances merged | 39 min | 18 min | 2.2 GB | 42 min |

Every run shared the 8-core machine with other jobs, and the two runs with
merged instances got 85% (D2D) and 71% (C2C) of a core.

The mapping time goes mostly to a few large modules: about 4 minutes for
each CRC24 beat module, 8 minutes for `azd_rx_lists` and 4 minutes for the
request buffer of the completer. The timing step (`syn/timing.tcl`) took a
further 24 minutes and 7 GB for the D2D top with the earlier script. On
commit 00da044 `make synth` took 29 minutes for the D2D top and 25 minutes
for the C2C top, timing included, while other jobs ran.

`make synth SYN_TOP=azd_c2c_top` (commit 00da044) maps 876,740 cells, 464
of them RAM macros, in 237,995 µm², and passes. With 3,662 reset tree
buffers, the worst setup slack is +372 ps and the total negative slack 0 at
the slow corner, recovery included. The worst recovery slack is +2,465 ps
at the slow corner and the worst removal slack +38 ps at the fast corner.
Every count of `check_setup` is 0. The worst path runs from the candidate
register of a scheduler engine (`sch_cand_q`) to the record registers of
transmit queue 0. The out-of-band outputs FC_DATA and FC_SYNC keep 1,153 ps
of setup slack against the launch window, and the worst crossing between
the core and an out-of-band clock, the handshake acknowledge into its
synchronizer, keeps 2,561 ps of its one-period maximum delay. The cells per
unit in the table below are those of the run on commit 3ef4be4 (893,127
cells in all), and the slacks those of the run on 00da044, setup over data
pins and outputs and recovery over asynchronous pins, each the worse of the
two corners.

| C2C unit | Cells (3ef4be4) | Worst setup slack | Worst recovery slack |
| --- | --- | --- | --- |
| `u_rx_reasm0`, `u_rx_reasm1` | 121,239 and 120,983 | +895 and +849 ps | +2495 and +2498 ps |
| `u_tx_sched` | 85,343 | +736 ps | +2476 ps |
| `u_tx_queue0`, `u_tx_queue1` | 71,553 and 71,553 | +372 and +372 ps | +2498 and +2498 ps |
| `u_rx_commit` | 65,948 | +1615 ps | +2479 ps |
| `u_burst_pack` | 64,429 | +628 ps | +2465 ps |
| `u_lane_tx`, 8 lanes | 64,309 | +1948 ps | +2465 ps |
| `u_ctrl_stamp` | 61,887 | +1031 ps | +2465 ps |
| `u_lane_rx`, 8 lanes | 58,800 | +1536 ps | +2465 ps |
| `u_rx_parse` | 57,361 | +1384 ps | +2465 ps |
| `u_lane_map_tx` | 17,828 | +2410 ps | +2473 ps |
| `u_regs` | 13,065 | +1075 ps | +2472 ps |
| `u_deskew` | 11,929 | +1933 ps | +2495 ps |
| `u_fc`, `u_oob_fc_rx`, `u_oob_fc_tx`, `u_link_mgr`, top | 6,865 | +568 ps | +2472 ps |
| total | 893,127 (876,740 on 00da044) | +372 ps | +2465 ps |

### Place and route

`make pnr` takes each unit alone through the OpenROAD flow, from the same
`syn/config.mk` and SDC as synthesis, at 360 MHz (2,777.77 ps) and 90 MHz
(11,111.11 ps) for the out-of-band clocks. `syn/signoff.tcl` passes a unit
when every net is routed, the router reports no DRC violation, no setup or
hold slack is negative at the slow (WC) or fast (BC) corner, recovery and
removal included, and OpenSTA's `check_setup` finds no unclocked register
pin, unconstrained endpoint, port without a delay, generated clock without
a source, combinational loop or register pin with two clocks, and every
clock port has its clock. Each count is printed in `pnr_signoff.txt`, and a
check that cannot run fails the unit. The reset of a unit is one of its
ports with the core port delays, and the release of the core reset across
units is timed in the synthesis of the tops. A unit above
40,000 cells is laid out at a reduced size set by a parameter in
`syn/config.mk`, or as its sub-units. A `PNR_UNITS` entry of the form
`unit:size` selects such a configuration (for example `azd_fc:c2c`), and its
results go to the flow variant `pnr_size`. The lanes of both builds share one
module, and so do the two transmit queues and the two reassembly slices, so
each is laid out once. Cells exclude fill, decap and tap cells, and the area
is the core area of the floorplan. Every row is a run on commit 00da044
that passed every check of `syn/signoff.tcl`.

| Unit | Parameters | Cells | Core area | WC setup | WC hold | BC setup | BC hold | Run |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `azd_lane_tx`, every lane of both builds | `LANE` 0 | 7,622 | 2,500 µm² | +1211 ps | +42 ps | +1575 ps | +27 ps | `make pnr PNR_UNITS=azd_lane_tx` |
| `azd_lane_rx`, every lane of both builds | `LANE` 0 | 6,276 | 2,220 µm² | +1395 ps | +24 ps | +1683 ps | +27 ps | `make pnr PNR_UNITS=azd_lane_rx` |
| `azd_retry_rx` | D2D | 6,625 | 1,850 µm² | +743 ps | +39 ps | +988 ps | +38 ps | `make pnr PNR_UNITS=azd_retry_rx` |
| `azd_link_mgr` | D2D, 16 lanes | 2,925 | 707 µm² | +1283 ps | +35 ps | +1645 ps | +28 ps | `make pnr PNR_UNITS=azd_link_mgr` |
| `azd_oob_fc_tx` | C2C only | 843 | 281 µm² | +875 ps | +36 ps | +1107 ps | +5 ps | `make pnr PNR_UNITS=azd_oob_fc_tx` |
| `azd_oob_fc_rx` | C2C only | 1,179 | 448 µm² | +1766 ps | +4 ps | +1863 ps | +17 ps | `make pnr PNR_UNITS=azd_oob_fc_rx` |
| `azd_rx_commit_scan`, sub-unit of `azd_rx_commit` | C2C and D2D | 8,326 | 3,043 µm² | +1069 ps | +16 ps | +1567 ps | +21 ps | `make pnr PNR_UNITS=azd_rx_commit_scan` |
| `azd_regs` | D2D | 14,222 | 3,873 µm² | +246 ps | +49 ps | +665 ps | +39 ps | `make pnr PNR_UNITS=azd_regs` |

The units below have not been run through the flow, for lack of machine
time in this release, which went to the units above. Their cells are
those of the C2C synthesis (commit c16b176) where the unit is part of C2C,
and of the D2D synthesis (commit 3ef4be4) otherwise.

| Unit | Parameters | Cells after synthesis | Run |
| --- | --- | --- | --- |
| `azd_fc` | D2D | 8,646 | `make pnr PNR_UNITS=azd_fc` |
| `azd_deskew` | 8 lanes (16 lanes: 39,779 cells) | 10,379 and 8 deskew lanes of 147 | `make pnr PNR_UNITS=azd_deskew` |
| `azd_lane_map_tx` | 16 lanes | 36,235 | `make pnr PNR_UNITS=azd_lane_map_tx` |
| `azd_retry_tx` | D2D | 37,022 | `make pnr PNR_UNITS=azd_retry_tx` |
| `azd_link_mgr` | C2C, 8 lanes | 1,293 | `make pnr PNR_UNITS=azd_link_mgr:c2c` |
| `azd_fc` | C2C | 3,617 | `make pnr PNR_UNITS=azd_fc:c2c` |
| `azd_regs` | C2C | 13,065 | `make pnr PNR_UNITS=azd_regs:c2c` |
| `azd_rx_egress`, sub-unit of `azd_rx_reasm` | | 14,978 | `make pnr PNR_UNITS=azd_rx_egress` |
| `azd_lane_map_tx` | C2C, 8 lanes | 17,453 | `make pnr PNR_UNITS=azd_lane_map_tx:c2c` |
| `azd_ram_1r1w`, hold buffer of `azd_rx_commit` (two per commit stage) | 8 x 512 bits | 24,233 | `make pnr PNR_UNITS=azd_ram_1r1w:hold` |
| `azd_rx_rowpool`, sub-unit of `azd_rx_reasm` | | 36,320 and its row FIFOs of 309 | `make pnr PNR_UNITS=azd_rx_rowpool` |
| `azd_tx_sched_engine`, both engines of `azd_tx_sched` | | 39,328 | `make pnr PNR_UNITS=azd_tx_sched_engine` |
| `azd_msg_rxbuf`, doorbell receive buffer | 512 x 64 bits in four register-file macros | 3,080 | `make pnr PNR_UNITS=azd_msg_rxbuf` |

The following units have no configuration yet that brings them below 40,000
cells, because they have no size parameter and no sub-unit of them is small
enough. Their datapath width is the 16-word beat, which is a constant of
`rtl/include/azd_defs.vh`.

| Unit | Cells after synthesis | Reason |
| --- | --- | --- |
| `azd_tx_queue` | 61,295 and 16 bank wrappers of 644 | no sub-unit, no size parameter |
| `azd_burst_pack` | 48,311 and two FIFOs of 991 | the datapath is in the unit itself |
| `azd_crc24_beat` of `azd_ctrl_stamp` and of `azd_rx_parse` | 52,121 and 52,431 | configured (`azd_crc24_beat:stamp`, `azd_crc24_beat:parse`), above 40,000 cells |
| `azd_rx_lists` | 43,948 | the live-value table alone is 26,797 cells |
| `azd_axi_req`, `azd_axi_cpl` | 114,967 and 172,830 (D2D) | sub-unit sizes not measured |
| `azd_proto_rxbuf` of the AXI responses | 85,629 (D2D) | its 192 rows are already in RAM macros |
| `azd_proto_txq` of the AXI responses | 71,979 (D2D) | sub-unit sizes not measured |

The own logic of `azd_tx_sched`, `azd_ctrl_stamp`, `azd_rx_parse`,
`azd_rx_commit` and `azd_rx_reasm` (between 4,420 and 10,036 cells each,
outside their sub-units) and of the tops is not laid out alone.

### Gate-level simulation

The gate-level checks use the C2C top. `make synth SYN_TOP=azd_c2c_top` on
the RTL of commit c16b176 maps 874,251 cells, 464 of them register-file
macros, in 237,634 µm². The D2D top (1,791,602 cells) is twice that size and
is not simulated at gate level, because the C2C netlist alone already needs
10 GB and 19 minutes to compile in Icarus on the shared 24 GB machine of
these runs (figures below).

Both targets read the flow's netlist
(`build/syn/results/asap7/azd_c2c_top/base/1_2_yosys.v`), the platform's RVT
cell models and `empty.v`, and the RAM macro models of `syn/models`. A
missing netlist or cell model fails the target.

| Target | Simulator | What is checked |
| --- | --- | --- |
| `make gate` | Icarus | `dv/gate/azd_gate_tb.v`: one adapter with its lanes and out-of-band pins looped back, every flip-flop unknown at the start, the core and both out-of-band resets asserted for 8 `fc_clk` periods and released. From the second edge of its clock after the release until the end of the run (600 core cycles), every control output must be known on every cycle: `s0_axis_tready`, `s1_axis_tready`, `s0_chan_space`, `s1_chan_space`, `m0_axis_tvalid`, `m1_axis_tvalid`, and `tkeep`, `tlast`, `tdest` and `tuser` while valid, `pready`, `pslverr`, `irq`, every bit of `phy_tx_data`, and `fc_tx_clk`, `fc_tx_data`, `fc_tx_sync`. The ID and BUILD registers are then read over APB and compared with doc/interface.rst. |
| `make gate_test` | Verilator | `top_c2c_smoke` (or `GATE_TEST`) of the C2C list with the netlist as both adapters, through the bench variant `dv/tb/tb_c2c_gate.f`. The variant sees only the ports of the top, so the exact per-channel scoreboard, the reset-value and APB checks run, and the pool bound, XOFF bound, scheduler-state and packer checks, which read internal signals, are not run and the log says so. |

The bench of `make gate` passes on the RTL in Icarus (`dv/gate/azd_gate_tb.v`
with `rtl/c2c.f`), and fails with 604 errors when `irq` is forced unknown.
The port-only bench passes `top_c2c_smoke` on the RTL (24 packets each way,
all delivered exactly, about 5,400 cycles).

`make gate` on the netlist of commit c16b176 passed. From the second clock
edge after the release of each reset, no control output was unknown in 608
core cycles and 150 `fc_clk` cycles, and ID and BUILD read back as
specified. Icarus took 19 minutes and 10.1 GB to compile the netlist and 16
minutes and 4 GB to simulate it, on a machine shared with other jobs.

`make gate_test` has not completed on the netlist. Verilator stopped with an
allocation failure at a 9 GB memory limit two minutes into its front end, and
an earlier attempt without the limit had reached 3.5 GB after 14 minutes
without leaving the front end. The compile of two netlist adapters does not
fit beside other jobs on a 24 GB machine, so the netlist has not yet passed a
top-level test with its data checked.

## Known issues

Each line is a feature not yet built, a missed target, a test that fails or
a weakness, with its reason. A failing test is listed for the one failure
named in its test list line, and any other failure of its run fails
`make test`.

- `top_fence_idle_lost` and `top_fence_replay_restart`, the two cases of the
  fence model, stop on a testbench fault: the link-word damage of the PHY
  model acts only on its retimer path, which the test does not enable, so no
  link word is damaged. Enabling that path before link-up stops the link
  from coming up in these tests, which has not been analysed.
- `top_counter_clear` expects RX_PKTS, cleared under random traffic, to
  count the packet ends from the clearing write's cycle on. RX_PKTS also
  keeps a packet end of the cycle before the write (doc/interface.rst,
  Counters), which the test does not allow for. Seeds 3 and 5 have one
  packet end in that cycle and fail with RX_PKTS one over; seeds 1, 2, 4 and
  6 to 8 have none and pass. `make test` runs seed 1. No test clears a
  packet counter with a packet end held to the cycle before the write.
- The tunnel requester generation has seven values, so a request or a
  response that stayed in a replay buffer across seven failures, with no
  exchange completed between any two of them, would be taken as current.
  No test reaches that case.
- Coverage in `make ci` on the present tree is 99.5% of lines and 98.9% of
  branches over every unit and top-level bench, and 139 of 140 cover
  points. The one cover point not hit, a degrade that ends within 1,024
  cycles of a replay's start, is listed with its reason in
  `dv/coverage_known.txt`. The C2C error recovery rules have no cover item
  (doc/verification.rst).
- `top_epoch_wrap` passes on the present tree. It stopped before this
  release on a write response of an earlier epoch taken as current after
  eight resets, and which change ended that has not been traced.
- The replay proofs of `make formal` are bounded (24 to 40 cycles), with
  the stamp, parser and commit stage replaced by stand-ins, no peer reset and
  no repeated rows. A retrain or freeze is checked only when it comes early
  in the trace. No unbounded attempt closed: abc pdr ran out of its time
  without a result at the proof widths and at the smallest ones (a 2-word
  beat, a 3-bit sequence number), and a k-induction without strengthening
  invariants fails at once from an unreachable state. The row pool is
  proved unbounded at eight rows. The list ownership rules of `azd_rx_lists`
  are proved unbounded at 2 channels and 8 list entries only, because the
  induction did not finish within minutes at 16 entries or 4 channels. At
  full size the bound checker checks them in simulation.
- A side that reaches UP before the far side sends its SEQ_SYNC while the
  far transmitter still ignores requests. It is repeated as a RETRY_REQUEST
  after RETRY_TIMEOUT (512 cycles), which costs one replay, one attempt and
  512 cycles without traffic after every bring-up that ends this way.
- While a completer presents an old request that its memory holds, the link
  direction toward it carries nothing (doc/retry.rst, Completer hold). With
  RETRY_TIMEOUT 0 a hold longer than eight acknowledge timeouts retrains the
  far transmitter. A SEQ_SYNC sent when the hold ends can cross a
  REPLAY_START already in flight and cost one attempt. The rule that the
  completer starts no address while a new generation is pending matters
  only when an address register is free in that cycle, and no test builds
  that case, so a fault that drops the rule passes every test.
- `top_one_way_fail_2` fails: a write that was open when the failing side
  raised LINK_FAIL is still open 344 cycles later, against the bound of 163
  cycles that the requester port gives for its 162 owed beats. The same
  seed passed on the same RTL with the testbench before this release's new
  tests, whose random draws differ. Seed 1 passes, but prints a time of 176 cycles to its last ended transaction
  beside a bound of 174. Whether the test or the requester is at fault has
  not been traced.
- Two threads that read registers through one side's APB master at once
  were seen to read LINK_STATUS as 0 about every 24 cycles. The cause, in the
  APB master model or elsewhere, has not been traced, and tests that fork
  reads on one side have not been checked for it.
- In Verilator 5.052 a block of the form `always @(sig) x = $realtime;`
  inside a generate block did not run in a small reproduction. The
  testbench's other level-sensitive blocks inside generate blocks (such as
  `g_fc_checks` in `dv/tb/azd_tb_side.sv`) have not been checked for it.
- The beat-error injection of the PHY model (third burst word, burst word
  made idle) needs zero skew and the full map, so those errors are not
  tested in the 8-lane map.
- The settings-change tests accept either the old or the new BURST setting
  for 2,000 cycles after each write, and the scheduler checker compares
  bursts with the engine's own BurstMax input, so a wrong BurstMax upstream
  of the engine is caught only by the testbench's split check.
- The bring-up bound with dead lanes (doc/operation.rst) holds only when
  every live lane has block lock by the end of the 16-metaframe wait.
  Block lock has no hard time limit, because the slip search depends on the
  data.
- The live-value table of `azd_rx_lists` (2048 x 2 bits with three write
  ports) is built of flip-flops, 26,797 cells per slice.
- The reset RETRY.UNACK_LIMIT of 184 leaves 17 beats over the longest
  acknowledge round trip measured (167 beats with retimers four blocks late,
  at metaframes of 2048 and 256 blocks, `top_ack_window_retimer_mf2048` and
  `top_ack_window_retimer`). The larger window raised the D2D headroom to
  228 rows, so at SHARE_LIMIT 24 a slice now keeps flowing with two stalled
  channels rather than three (doc/flow_control.rst).
- In C2C every receive error closes every open packet on every channel, so
  under interleaved long packets one error flags about as many packets as
  there are channels with a packet open (about 1,300 flagged packets for 27
  errors in `top_c2c_errors`).
- More than one reverse-direction error inside one flow-control loop can
  delay the calendar beyond the headroom, and the commit guard covers that
  case with a replay (doc/flow_control.rst).
- A skip block with two or more bit errors stays in the stream and costs
  that metaframe on its lane, through a replay.
- Place and route has passed on commit 00da044 for `azd_lane_tx`,
  `azd_lane_rx`, `azd_retry_rx`, `azd_link_mgr`, `azd_oob_fc_tx`,
  `azd_oob_fc_rx`, `azd_rx_commit_scan` and `azd_regs` (D2D) only. The
  other units are listed as not run in the place and route tables, and
  `azd_tx_queue`, `azd_burst_pack`, `azd_crc24_beat`, `azd_rx_lists` and the
  AXI tunnel units have no configuration below 40,000 cells yet, because
  their size is set by the 16-word beat, which no parameter reduces.
- The out-of-band pin budget allows only 50 ps of board skew. The receiver
  samples each bit on the edge that launches the next one, so the
  transmitter has to hold its data behind FC_CLK by the whole skew and
  margin, and nothing in the design delays it. The layout of
  `azd_oob_fc_tx` meets its launch minimum of 125 ps with 5 ps of hold slack
  at the fast corner, with its pins placed together and hold repaired to a
  20 ps margin, and does not meet the 350 ps that a board skew of 250 ps
  would need. The receiver keeps 4 ps of hold slack at the slow corner at
  its input minimum of 50 ps.
- The release of the core reset is timed at the tops with reset trees
  built before placement, without wire, so the recovery and removal
  figures of the tops leave out the wire delay of the placed trees. The
  tops are not placed, and their hold is not checked.
- The D2D top is not simulated at gate level because of its size
  (1,791,602 cells). The gate-level runs of the C2C top are described under
  Gate-level simulation.
- The synthesized C2C netlist has not passed a top-level test with its data
  checked, because `make gate_test` needs more memory in Verilator than the
  shared 24 GB machine of the runs had free (Gate-level simulation).
- The port-only bench used on the netlist does not run the pool bound, XOFF
  bound, scheduler-state and packer checks, which read internal signals.
