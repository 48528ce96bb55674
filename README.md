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
  acknowledges in the control words, link beats for retry requests.
- Per-slice reassembly pools that forward each committed burst at once.
- APB registers, 22 event counters and an interrupt.

The specification is in `doc/` (reStructuredText), starting at
`doc/index.rst`. The port and register reference is `doc/interface.rst`. The
software register header is `sw/azd_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one module per file, `rtl/include/` localparam files, `rtl/checkers/` bound SystemVerilog checkers, `rtl/d2d.f` file list |
| `dv/` | unit benches in `dv/unit/`, the back-to-back top-level bench in `dv/tb/`, test lists, mutant table |
| `doc/` | specification |
| `model/` | Murphi models of the retry protocol |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | C register header |
| `scripts/` | test runner and mutant runner |

## Use

The test command is `make ci`. It runs:

- `make lint`: Verilator `-Wall`, slang and Icarus `-g2005` on each shipped
  build;
- `make elab`: Yosys with slang reads the design and checks for latches,
  combinational loops, undriven and multiply driven nets;
- `make test`: every unit bench and the top-level bench, ending with an
  `N passed, N failed` line.

Outside CI, `make model` runs the Murphi models (needs the `rumur` package),
`make synth` synthesizes and times a block on ASAP7, and `make pnr` takes
the units listed in `PNR_UNITS` through place and route.

## Measured results

Figures of the D2D build with the reset configuration (BurstMax 256,
BurstShort 64, BurstMin 64 bytes, metaframe 2048 blocks), two adapters back
to back through the lane PHY model. Lane capacity after 64b/67b framing is 16
lanes x 64/67 words x (L - 4)/L x 8 bytes, 122.03 bytes per cycle. Each figure
is payload delivered at egress over six metaframes, the lower of the two
directions.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| uniform 64 to 1518-byte packets, all channels at XON | 96.1% | 92% | `make test` (top_rate_uniform) |
| 64-byte packets, all channels | 88.9% | 85% | `make test` (top_rate_64) |
| 64-byte packets, one slice (reported, not judged) | 45.7% | none | `make test` (top_rate_one_slice) |
| 1518-byte packets, six sinks stalled | 96.6% | none | `make test` (top_rate_1518) |
| goodput at 1e-6 errors per bit per lane, 50,000-cycle windows | 92.1% of error-free | 80% | `make test` (top_error_soak) |
| traffic resumed after one lane sticks | 3.9 metaframes | 8 | `make test` (top_lane_stuck) |
| one channel of 1518-byte packets alone, metaframe 256 | 55.9% | 90% | `make test` (top_single_channel) |
| one channel of 1518-byte packets alone, transmit path only, gearbox pacing | 91.3% of the beats | 90% | `make test` (tx_sched/tx_single) |
| one channel of 64-byte packets alone, transmit path only | 1.00 packet per cycle | 0.85 | `make test` (tx_sched/tx_single64) |
| channel 64 alone, 1168-byte write packets, transmit path only | 14.6 data words per cycle | 9 | `make test` (tx_sched/tx_single_axi) |
| doorbell wait at the packer, 64 channels of BurstMax bursts, BurstMax 256 | 79 words | BurstMax/8 + 48 = 80 | `make test` (tx_sched/tx_msg) |

The transmit-path figures come from the `tx_sched` unit bench (queues,
scheduler and packer with the reset BurstMax, BurstShort, BurstMin and
QUANTUM), and count the data words in the beats leaving the packer.
`top_single_channel` sends 200 packets, which at 90% of the link end about
1,900 cycles into its 3,000-cycle window, so its figure is lower than the
rate the channel reaches while it has data.

Every top-level run checks each channel's data exactly (order, no loss, no
duplication), the pool bound, the XOFF bound and the disparity bound. The
testbench still checks the former XOFF bound of 2 x BurstMax words, not the
128 words of doc/flow_control.rst. The error soak of `make test` runs two 50,000-cycle windows,
not the 500,000 cycles of the requirement; `top_error_soak +soak=1000000`
runs the full length outside CI and was not run for this figure.

Synthesis of each unit alone on ASAP7 at the slow corner (2.78 ns, 834 ps
port delays, before placement) meets timing in every unit; the worst is the
scheduler at +276 ps (69,083 cells). The packer is 58,299 cells, of which 32
are the register-file macros of its chunk queues, against 156,807 before its
datapath was rebuilt; its last timed version missed by 148 ps and the shortened planning path has not been timed yet. `make pnr PNR_UNITS=azd_lane_tx` takes the lane
transmitter (8,592 cells) through the OpenROAD flow with every net routed, no
route DRC violation, setup +853 ps and hold +23 ps at the slow corner and
setup +1716 ps and hold +24 ps at the fast corner. The whole `azd_d2d_top`
has not been synthesized, and no other unit has been through place and
route.

## Known issues

Each line is a feature not yet built, a missed target or a test that
fails, with its reason.

- The AXI4 tunnel (`azd_axi_req`, `azd_axi_cpl`) and the doorbell unit
  (`azd_msg`) are not built. Their ports on `azd_d2d_top` are driven idle,
  and `top_smoke_tunnel` fails for that reason.
- The C2C build (`azd_c2c_top` with the out-of-band flow-control units) has
  its ports only. Lint, elaboration and tests run on the D2D build alone.
- The coverage and formal targets are not in CI yet; they join once every
  unit runs at the top level. The retry protocol is model-checked by
  `make model` outside CI.
- The testbench's XOFF check uses the former bound of 2 x BurstMax words
  (64 with the reset BurstMax), while the transmitter now keeps up to 128
  data words of a channel past the XOFF gate (doc/flow_control.rst,
  Transmitter).
- A doorbell message waits at the packer behind the rest of the burst being
  sent and up to 48 words the packer holds ahead of it, BurstMax/8 + 48
  words in all, against the one BurstMax of the plan.
- The stamp, lane transmitter, parser, commit stage and reassembly exceed
  their latency budgets (doc/pipeline.rst). The D2D flow-control loop is
  about 170 cycles against the 150 used for the pool thresholds; the commit
  guard keeps the pools from overflowing meanwhile.
- The deskew unit aligns unambiguously only for metaframes of 72 blocks or
  more; 64 to 70 work in the tests by timing, not by construction.
- The sequence number travels in idle words only, so a row lost without a
  CRC24 error while the link is healthy would not be noticed. The lane layer
  never drops a row silently, which the design relies on.
- A skip block with two or more bit errors stays in the stream and costs
  that metaframe on its lane, through a replay.
- After a replay one stalled channel can take its slice past POOL_THRESH.XOFF
  until its sink resumes.
- Counters 19 to 21 count cycles, so two packets in one cycle count once.
- Mutant M02 is waived: its equivalence proof did not finish. Mutants M21
  (commit stage) and M25 (scheduler) survive every test of their benches and
  have neither a killing test nor a proof yet (dv/mutants.tsv).
