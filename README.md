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
- APB registers, 22 event counters (packet counters count up to three
  packets per cycle) and an interrupt.
- APB registers, 22 event counters and an interrupt.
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
- `make test`: every unit bench and the top-level bench of each build,
  ending with an `N passed, N failed` line.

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
| one channel of 1518-byte packets alone | 91.2% | 90% | `make test` (top_single_channel) |
| one channel of 64-byte packets alone, packets per cycle | 0.41 | 0.85 | `make test` (top_single_channel_64) |
| tunnel writes, 16-beat 512-bit INCR, packet channels idle, W beats per cycle at `s_axi` | 0.973 | 0.90 | `make test` (top_axi_rate_write) |
| tunnel reads, 16-beat 512-bit INCR, packet channels idle, R beats per cycle at `s_axi` | 0.941 | 0.90 | `make test` (top_axi_rate_read) |
| tunnel writes and reads beside full packet load on every channel (reported, not judged) | 0.024 each | none | `make test` (top_axi_rate_loaded) |
| doorbell wait under BurstMax load on all 64 packet channels, words from the message slot to its burst word | 75 | BurstMax / 8 + 48 = 80 | `make test` (top_msg_latency) |
| one channel of 1518-byte packets alone, transmit path only, gearbox pacing | 91.3% of the beats | 90% | `make test` (tx_sched/tx_single) |
| one channel of 64-byte packets alone, transmit path only | 1.00 packet per cycle | 0.85 | `make test` (tx_sched/tx_single64) |
| channel 64 alone, 1168-byte write packets, transmit path only | 14.6 data words per cycle | 9 | `make test` (tx_sched/tx_single_axi) |
| doorbell wait at the packer, 64 channels of BurstMax bursts, BurstMax 256 | 79 words | BurstMax/8 + 48 = 80 | `make test` (tx_sched/tx_msg) |

The transmit-path figures come from the `tx_sched` unit bench (queues,
scheduler and packer with the reset BurstMax, BurstShort, BurstMin and
QUANTUM), and count the data words in the beats leaving the packer.
| goodput at 1e-6 errors per bit per lane with error bursts and retimer skips, 506,056 cycles | 89.2% of error-free | 80% | `make soak` (top_soak) |
| one channel of 1518-byte packets alone | 39.8% | none | `make test` (top_single_channel) |
| D2D flow-control loop, 32 blocks of skew both ways | 172 cycles | 176 used for the thresholds | `make test` (top_fc_loop) |
| rows gained by a stalled slice after its XOFF | 157 | headroom 200 | `make test` (top_fc_loop) |

The completer alone, in the `axi_cpl` unit bench with a memory that is
always ready, presents 16-beat writes at 0.942 W beats per cycle
(cpl_write_rate) and returns 16-beat reads at 1.0 R beat per cycle
(cpl_read_rate). A write costs one cycle for its header and address, so
this is 16 of every 17 cycles.
| one channel of 1518-byte packets alone | 39.8% | none | `make test` (top_single_channel) |
| D2D flow-control loop, 32 blocks of skew both ways | 172 cycles | 176 used for the thresholds | `make test` (top_fc_loop) |
| rows gained by a stalled slice after its XOFF | 157 | headroom 200 | `make test` (top_fc_loop) |

The C2C build is measured on its own 8 lanes, 61.02 bytes per cycle with the
same configuration, with the two `fc_clk` inputs 470 and 421 ppm above 90 MHz
and drifting by up to 300 ppm (seed 1).

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| C2C, uniform 64 to 1518-byte packets, all channels at XON | 96.1% | 92% | `make test` (top_c2c_rate_uniform) |
| C2C, 64-byte packets, all channels | 88.9% | 85% | `make test` (top_c2c_rate_64) |
| C2C pool peak with every sink of one side stalled, uniform 64 to 1518 bytes | 419 of 512 rows (seed 1), 458 (seed 2, `fc_clk` -44 and -473 ppm); POOL_THRESH.XOFF 298 | no overflow | `make test` (top_c2c_sink_stall, top_c2c_sink_stall_s2) |

Figures of the C2C build with the same configuration, against the 8-lane
capacity of 61.02 bytes per cycle, with `fc_clk` of the two sides 470 and 421
ppm off 90 MHz and drifting by 300 ppm. These runs used the C2C bench with
its out-of-band pin decoder corrected, as the known issues below explain.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| uniform 64 to 1518-byte packets, all channels at XON | 96.06% | 92% | `make test` (top_c2c_rate_uniform, seed 1) |
| 64-byte packets, all channels | 88.89% | 85% | `make test` (top_c2c_rate_64, seed 1) |
| out-of-band part of the flow-control loop, worst case | 327 cycles | 380-cycle loop budget | `make test` (oob_fc bench, oob_loop_b) |
| good round end to the far core | 47.2 ns | 3 periods and 8 cycles (55.6 ns) | `make test` (oob_fc bench, oob_loop) |
| pool peak with every sink of one side stalled | 121 rows past POOL_THRESH.XOFF 298 | headroom 214 | `make test` (top_c2c_sink_stall, seed 1) |

Every top-level run checks each channel's data exactly (order, no loss, no
duplication), the pool bound, the XOFF bound and the disparity bound. The
testbench still checks the former XOFF bound of 2 x BurstMax words, not the
128 words of doc/flow_control.rst. The error soak of `make test` runs two 50,000-cycle windows,
duplication), the pool bound, the XOFF bound of 2 x BurstMax words and the
disparity bound. In C2C
the scoreboard also requires every flagged packet to be whole words of one
packet sent on its channel and every lost packet to be followed by a flagged
packet on its channel. The error soak of `make test` runs two 50,000-cycle windows,
not the 500,000 cycles of the requirement; `top_error_soak +soak=1000000`
duplication), the pool bound, the XOFF bound of 128 words of
doc/flow_control.rst and the disparity bound. Tunnel runs also check every
AXI response and read beat against a reference memory, every request issued
on the far `m_axi` against the one accepted on `s_axi`, and at the end each
completer's memory against the model. The tunnel rates use a memory that is
always ready and metaframes of 2048 blocks, over three metaframes; with
every packet channel loaded, channel 64 gets its DRR share of 1/66. The
doorbell wait counts every word that leaves the packer after the message
slot takes the message, 200 messages behind 2048-byte packets. The error
soak of `make test` runs two 50,000-cycle windows, not the 500,000 cycles of the requirement; `top_error_soak +soak=1000000`
runs the full length outside CI and was not run for this figure.

`make soak` runs the requirement's soak: 500,000 cycles (506,056 measured) at
1e-6 random errors per bit per lane in both directions, with an error burst
of 2 to 64 bits every 5,000 to 15,000 cycles and retimers adding and dropping
skip words, under packets of 64 to 1518 bytes on every channel and AXI and
doorbell traffic through the tunnel, metaframe 2048, seed 1. Goodput is
compared with a 100,000-cycle error-free window of the same run. Every one
of 164,135 packets was delivered once, in order and unchanged.

The link-fault tests (`top_block_slip` to `top_fault_mix`, listed in
doc/verification.rst) inject each fault of the requirements between the two
adapters under full packet and tunnel traffic, read each counter and
interrupt bit over APB and compare it with what was injected. The lane PHY
model edits the descrambled stream by metaframe position, so it can drop or
repeat whole rows, damage framing bits, control forms, inversion bits,
scrambler-state words and diagnostic CRC32 fields without other damage.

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

- The completer raises WVALID of a write only after its address has been
  accepted, so a memory on `m_axi` that waits for WVALID before AWREADY, as
  AXI4 allows, deadlocks. It also needs read data interleaving depth 1 from
  that memory, because a read response leaves as one link packet.
- After a peer reset, response packets of the old epoch that were already
  complete in the completer's channel 65 queue (at most its 128 words) still
  reach the reset side. Its requester drops them by their tag, but they were
  never reserved in its response buffer.
- The C2C build (`azd_c2c_top` with the out-of-band flow-control units) has
  its ports only. Lint, elaboration and tests run on the D2D build alone.
- The AXI4 tunnel (`azd_axi_req`, `azd_axi_cpl`) and the doorbell unit
  (`azd_msg`) are not built. Their ports on `azd_d2d_top` are driven idle,
  and `top_smoke_tunnel` fails for that reason.
- Every C2C top-level test fails in the tree at the first out-of-band
  round: the bench's pin decoder (`dv/tb/azd_oob_model.sv`) reads entries 0
  and 1 from the period after FC_SYNC, while the specification sends them in
  the FC_SYNC period. With the decoder corrected, top_c2c_smoke,
  top_c2c_errors (seeds 1 to 3), top_c2c_oob_faults,
  top_c2c_reset_domains, top_c2c_sink_stall and top_c2c_lane_fail pass.
- top_c2c_rate_uniform and top_c2c_rate_64 reach their figures but fail a
  bench check at link-up: a good round handed over while the link was still
  down is expected to lift the forced XOFF, whereas the specification lifts
  it with the next good round after link-up, up to 136 cycles later.
- top_c2c_channel_repeat fails because its injection forces the stamp
  output past the stamp's next beat, so the lanes send one beat's data with
  the next beat's control mask.
- In C2C every receive error closes every open packet on every channel, so
  under interleaved long packets one error flags about as many packets as
  there are channels with a packet open (top_c2c_errors flags about 1,300
  packets for 27 injected errors).
- The C2C flow-control loop as built is 412 cycles against its budget of
  380, because the handshake of the pool states into `fc_clk` adds up to 12
  periods. POOL_THRESH.XOFF follows the loop as built (298).
- The pool peak of top_c2c_sink_stall is the same with POOL_THRESH.XOFF at
  314 and 298, so the run is likely bounded by its sources rather than by the
  loop; the C2C threshold rests on the measured out-of-band part and the
  pipeline figures.
- The C2C constraints put the three clocks in asynchronous groups. The
  handshake data buses between them carry no maximum-delay constraint of
  their own, and the C2C top has not been synthesized or timed.
- The coverage and formal targets are not in CI yet; they join once every
  unit runs at the top level. The retry protocol is model-checked by
  `make model` outside CI.
- A doorbell message waits at the packer behind the rest of the burst being
  sent and up to 48 words the packer holds ahead of it, BurstMax/8 + 48
  words in all (75 measured by top_msg_latency), against the one BurstMax
  of the requirement.
- One channel of 64-byte packets alone delivers 0.41 packets per cycle
  against the 0.85 target (top_single_channel_64). The source always offers
  the next packet, and the ingress port takes them at the same 0.41 per
  cycle.
- About 50 cycles after nine lanes stick in each direction, a transmitter
  sends a channel 64 or 65 burst control word whose CRC24 does not match the
  data before it (top_link_fail_axi_2, and seeds 3 to 5 run by hand; seed 1
  passes). The tunnel's SLVERR handling and its recovery after the link
  returns pass in the same runs.
- The stamp, lane transmitter, parser, commit stage and reassembly exceed
  their latency budgets (doc/pipeline.rst). The thresholds are derived from
  the measured loop instead. The acknowledge round trip at full skew is 158
  beats against the unacknowledged limit of 160.
- More than one reverse-direction error inside one flow-control loop can
  delay the calendar beyond the headroom; the commit guard covers that case
  with a replay (doc/flow_control.rst).
- A skip block with two or more bit errors stays in the stream and costs
  that metaframe on its lane, through a replay.
- After a replay one stalled channel can take its slice past POOL_THRESH.XOFF
  until its sink resumes.
- Counters 19 to 21 count cycles, so two packets in one cycle count once.
- Mutant M02 is waived: its equivalence proof did not finish. Mutants M21
  (commit stage) and M25 (scheduler) survive every test of their benches and
  have neither a killing test nor a proof yet (dv/mutants.tsv).
- The packer is 162,000 cells in standalone synthesis.
- Mutants M21 (commit stage) and M25 (scheduler) survive every test of their
  benches and have neither a killing test nor a proof yet (dv/mutants.tsv).
  M21 sets the tail bits of an entry whose segments are all invalid, and
  M25 starts the scheduler in a visit of slot 0 that ends in the first
  cycle after reset. Neither has a proof.
- Around a retrain (requested, forced by eight failed attempts, or after a
  lane of an 8-lane map fails), a transmitter sends burst or idle words
  whose CRC24 does not match the accumulation of doc/link_format.rst over
  the words sent before them. The far receiver takes them as CRC24 errors
  and replays, so no data is lost, but the transmit monitors flag them.
  `top_second_lane_fail`, `top_widen_after_repair`, `top_eight_failures`,
  `top_retrain_skew32` and the `top_fault_mix` seeds that meet a retrain
  fail for this reason alone.
- Counter saturation at all ones cannot be reached from the ports in a
  top-level simulation, and the count of an event in the cycle of a
  clearing write is not checked at the top level.
