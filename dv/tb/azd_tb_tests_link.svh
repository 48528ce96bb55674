// flow-control loop as built and the pool headroom derived from it (doc/flow_control.rst), in
// beats; a beat takes at most one row of a slice pool
localparam int LoopCycles = 188;
localparam int LoopHeld = 12;
localparam int LoopCalendarLag = 20;
localparam int LoopCalendarLoss = 12;

// C2C: 189 beats in the loop as built plus 8 held past the gate
localparam int C2cHeadroomRows = 197;

function automatic int headroom_rows(int unack);
  int window;
  if (BUILD == AZD_BUILD_C2C) return C2cHeadroomRows;
  window = (unack < 8 ? 8 : unack) + LoopCalendarLag;
  return LoopHeld + LoopCalendarLoss + (window > LoopCycles ? window : LoopCycles);
endfunction

// pool bound: rows held never above the XOFF threshold plus the headroom
int pool_over_max[2];
initial for (int s = 0; s < 2; s++) pool_over_max[s] = -512;
always @(negedge clk) begin
  int over;
  if (InternalConnected)
    for (int s = 0; s < 2; s++) begin
      if (!side_active(s)) continue;
      for (int p = 0; p < AZD_SLICES; p++) begin
        over = int'(pool_used[s][p]) - int'(pool_xoff[s]);
        if (over > pool_over_max[s]) pool_over_max[s] = over;
        if (over > headroom_rows(int'(unack_limit[s])))
          check_fail($sformatf(
                     "side %0d pool %0d holds %0d rows, XOFF threshold %0d plus headroom %0d",
                     s,
                     p,
                     pool_used[s][p],
                     pool_xoff[s],
                     headroom_rows(
                         int'(unack_limit[s])
                     )
                     ));
      end
    end
end

// beat timing, side s numbering and the far side committing: first send of each number, its
// commit at the far side and its acknowledge back at side s
longint unsigned loop_sent_at[2][256];
longint unsigned loop_commit_at[2][256];
bit loop_sent_valid[2][256];
bit loop_commit_valid[2][256];
int loop_forward_max[2];
int loop_return_max[2];
int loop_return_min[2];
int loop_unacked_max[2];
logic [AZD_SEQ_W-1:0] loop_commit_q[2];
logic [AZD_SEQ_W-1:0] loop_acked_q[2];
bit loop_timing_on = 0;

initial
  for (int s = 0; s < 2; s++) begin
    loop_forward_max[s] = 0;
    loop_return_max[s]  = 0;
    loop_return_min[s]  = 1 << 30;
    loop_unacked_max[s] = 0;
  end

always @(posedge clk) begin
  if (loop_timing_on)
    for (int s = 0; s < 2; s++) begin
      int f;
      f = 1 - s;
      if (beat_numbered[s] && !loop_sent_valid[s][beat_seq[s]] &&
          beat_seq[s] == AZD_SEQ_W'(tx_next[s] - 1'b1)) begin
        loop_sent_at[s][beat_seq[s]] = cycle;
        loop_sent_valid[s][beat_seq[s]] = 1;
      end
      for (logic [AZD_SEQ_W-1:0] n = loop_commit_q[f]; n != commit_seq[f]; n++) begin
        if (loop_sent_valid[s][n]) begin
          int forward;
          forward = int'(cycle - loop_sent_at[s][n]);
          if (forward > loop_forward_max[s]) loop_forward_max[s] = forward;
          loop_commit_at[s][n] = cycle;
          loop_commit_valid[s][n] = 1;
        end
      end
      for (logic [AZD_SEQ_W-1:0] n = loop_acked_q[s]; n != tx_acked[s]; n++) begin
        if (loop_commit_valid[s][n]) begin
          int back;
          back = int'(cycle - loop_commit_at[s][n]);
          if (back > loop_return_max[s]) loop_return_max[s] = back;
          if (back < loop_return_min[s]) loop_return_min[s] = back;
        end
        loop_sent_valid[s][n]   = 0;
        loop_commit_valid[s][n] = 0;
      end
      if (int'(AZD_SEQ_W'(tx_next[s] - tx_acked[s])) > loop_unacked_max[s])
        loop_unacked_max[s] = int'(AZD_SEQ_W'(tx_next[s] - tx_acked[s]));
      loop_commit_q[f] = commit_seq[f];
      loop_acked_q[s]  = tx_acked[s];
    end
end

// slice 0 of side b fills with every sink stalled until the pool turns XOFF, then the loop from that
// commit to the last row it gains is timed; the retry round trip is timed over the whole run
task automatic test_fc_loop();
  bit [AZD_PKT_CHANNELS-1:0] stalled;
  longint unsigned start;
  longint unsigned xoff_at;
  longint unsigned gate_at;
  longint unsigned gate_first;
  longint unsigned last_row_at;
  bit [AZD_PKT_CHANNELS-1:0] waiting;
  int last_channel;
  int rows_at_xoff;
  int rows_max;
  int held;
  // the loop is longest with the deskew window full in both directions
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.set_skew(l, l == 3 ? AZD_DESKEW_MAX_SKEW : 0);
    phy_ba.set_skew(l, l == 11 ? AZD_DESKEW_MAX_SKEW : 0);
  end
  power_on();
  link_up(40 * mf_len + 20000);
  loop_commit_q[0] = commit_seq[0];
  loop_commit_q[1] = commit_seq[1];
  loop_acked_q[0] = tx_acked[0];
  loop_acked_q[1] = tx_acked[1];
  loop_timing_on = 1;
  reg_write(1, AZD_REG_SHARE_LIMIT, 32'h3FF);

  // side a sends to slice 0 alone, so every beat takes a row there; side b loads both slices
  stalled = '0;
  for (int c = 0; c < AZD_PKT_CHANNELS; c += 2) stalled[c] = 1;
  stall_channels(1, stalled);
  feeder_stop = 0;
  fork
    feed(0, 1518, 1518, 1, '0, 4);
    feed(1, 64, 1518, 0, '0, 4);
  join_none

  start = cycle;
  while (!fc_pool_off[1][0]) begin
    @(posedge clk);
    if (cycle - start > 100000) fail_now("slice 0 of side b never turned XOFF");
  end
  xoff_at = cycle;
  rows_at_xoff = int'(pool_used[1][0]);

  // every channel of the slice, as a late calendar chunk gates its channels up to a round later
  waiting = '0;
  for (int c = 0; c < AZD_PKT_CHANNELS; c += 2) waiting[c] = 1;
  gate_first = 0;
  gate_at = 0;
  last_channel = 0;
  while (waiting != '0) begin
    for (int c = 0; c < AZD_PKT_CHANNELS; c += 2) begin
      if (waiting[c] && !sched_xon[0][c]) begin
        waiting[c] = 0;
        if (gate_first == 0) gate_first = cycle;
        gate_at = cycle;
        last_channel = c;
      end
    end
    if (waiting != '0) @(posedge clk);
    if (cycle - xoff_at > 2000) fail_now("the XOFF of slice 0 never reached side a");
  end
  rows_max = rows_at_xoff;
  last_row_at = xoff_at;
  repeat (3000) begin
    @(posedge clk);
    if (int'(pool_used[1][0]) > rows_max) begin
      rows_max = int'(pool_used[1][0]);
      last_row_at = cycle;
    end
  end
  if (!fc_pool_off[1][0]) fail_now("slice 0 of side b left XOFF with its sinks stalled");
  feeder_stop = 1;

  held = int'(last_row_at - gate_at) - loop_forward_max[0];
  $display(
      "FIGURE D2D flow-control loop: %0d cycles from the commit at the XOFF threshold to the last row gained, %0d rows gained, measured by make %s (top_fc_loop)",
      last_row_at - xoff_at, rows_max - rows_at_xoff, make_target);
  $display(
      "FIGURE calendar path of slice 0, commit to the far scheduler's XOFF: first channel %0d cycles, last channel %0d (channel %0d)",
      gate_first - xoff_at, gate_at - xoff_at, last_channel);
  $display(
      "FIGURE calendar path, commit to the far scheduler's XOFF: %0d cycles; beat numbered to committed at the far side: at most %0d cycles; commit to acknowledge back: %0d to %0d cycles; most beats unacknowledged: %0d of %0d; gate to last row beyond the forward path: %0d cycles",
      gate_at - xoff_at, loop_forward_max[0], loop_return_min[0], loop_return_max[0],
      loop_unacked_max[0], unack_limit[0], held);
  $display("FIGURE derived headroom with RETRY.UNACK_LIMIT %0d: %0d rows, POOL_THRESH.XOFF %0d",
           unack_limit[1], headroom_rows(int'(unack_limit[1])), pool_xoff[1]);
  if (int'(gate_at - xoff_at) + loop_forward_max[0] > LoopCycles)
    check_fail($sformatf(
               "loop of %0d cycles exceeds the %0d of the headroom",
               int'(gate_at - xoff_at) + loop_forward_max[0],
               LoopCycles
               ));
  if (int'(gate_at - xoff_at) - loop_return_min[0] > LoopCalendarLag)
    check_fail($sformatf(
               "calendar lags the acknowledge by %0d cycles, the headroom allows %0d",
               int'(gate_at - xoff_at) - loop_return_min[0],
               LoopCalendarLag
               ));

  stall_channels(1, '0);
  drain(400000);
  finish_test();
endtask

initial if (selected("top_fc_loop")) test_fc_loop();

// acknowledge round trip of every new beat, from its first send to its acknowledge taken by the
// transmitter, in cycles and in beats numbered meanwhile, and the cycles in which a full window
// holds the transmitter
longint unsigned ack_sent_at[2][256];
longint unsigned ack_sent_count[2][256];
bit ack_sent_valid[2][256];
longint unsigned ack_numbered[2];
int ack_round_cycles[2];
int ack_round_beats[2];
int ack_unacked_max[2];
int ack_window_stalls[2];
longint unsigned ack_window_first[2];
logic [AZD_SEQ_W-1:0] ack_acked_q[2];
bit ack_timing_on = 0;

always @(posedge clk) begin
  if (ack_timing_on)
    for (int s = 0; s < 2; s++) begin
      if (beat_numbered[s] && beat_seq[s] == AZD_SEQ_W'(tx_next[s] - 1'b1) &&
          !ack_sent_valid[s][beat_seq[s]]) begin
        ack_sent_at[s][beat_seq[s]] = cycle;
        ack_sent_count[s][beat_seq[s]] = ack_numbered[s];
        ack_sent_valid[s][beat_seq[s]] = 1;
        ack_numbered[s]++;
      end
      for (logic [AZD_SEQ_W-1:0] n = ack_acked_q[s]; n != tx_acked[s]; n++) begin
        if (ack_sent_valid[s][n]) begin
          if (int'(cycle - ack_sent_at[s][n]) > ack_round_cycles[s])
            ack_round_cycles[s] = int'(cycle - ack_sent_at[s][n]);
          if (int'(ack_numbered[s] - ack_sent_count[s][n]) > ack_round_beats[s])
            ack_round_beats[s] = int'(ack_numbered[s] - ack_sent_count[s][n]);
        end
        ack_sent_valid[s][n] = 0;
      end
      ack_acked_q[s] = tx_acked[s];
      if (int'(AZD_SEQ_W'(tx_next[s] - tx_acked[s])) > ack_unacked_max[s])
        ack_unacked_max[s] = int'(AZD_SEQ_W'(tx_next[s] - tx_acked[s]));
      if (window_full[s]) begin
        if (ack_window_stalls[s] == 0) ack_window_first[s] = cycle;
        ack_window_stalls[s]++;
      end
    end
end

// both sides send long bursts on every channel with 32 blocks of skew both ways; +map8 runs both
// directions on the 8-lane map, +retimer adds skip words on every lane up to the model's four
// blocks, +reverse puts random errors on the b-to-a lanes so that side b replays while side a is
// measured, and +unack sets RETRY.UNACK_LIMIT before link-up
task automatic test_ack_window();
  bit map8;
  bit retimer;
  bit reverse;
  int unack;
  int low;
  int high;
  int window;
  int skew_ba;
  bit [31:0] count;
  bit [31:0] replays[2];
  longint unsigned start;
  string setup;
  map8 = $test$plusargs("map8");
  retimer = $test$plusargs("retimer");
  reverse = $test$plusargs("reverse");
  if (!$value$plusargs("ack_low=%d", low)) low = 1518;
  if (!$value$plusargs("ack_high=%d", high)) high = 1518;
  if (!$value$plusargs("ack_cycles=%d", window)) window = 40000;

  // the skewed lanes stay in the lowest eight, which the 8-lane map keeps
  skew_ba = map8 ? 5 : 11;
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.set_skew(l, l == 3 ? AZD_DESKEW_MAX_SKEW : 0);
    phy_ba.set_skew(l, l == skew_ba ? AZD_DESKEW_MAX_SKEW : 0);
  end
  if (map8) begin
    error_free = 0;
    phy_ab.stick(12, 0);
    phy_ba.stick(14, 1);
  end
  if (retimer) begin
    phy_ab.retimer_all(1, 1000, 0);
    phy_ba.retimer_all(1, 1000, 0);
  end
  if (reverse) error_free = 0;
  power_on();
  if ($value$plusargs("unack=%d", unack))
    for (int s = 0; s < 2; s++) begin
      reg_write(s, AZD_REG_CTRL, CtrlDefault & ~(1 << AZD_CTRL_LINK_EN));
      reg_write(s, AZD_REG_RETRY, 32'(unack));
      reg_write(s, AZD_REG_CTRL, CtrlDefault);
    end
  link_up(60 * mf_len + 20000);
  if (map8)
    for (int s = 0; s < 2; s++) begin
      reg_read(s, AZD_REG_LINK_STATUS, count);
      if (!count[5]) fail_now($sformatf("side %0d does not receive on the 8-lane map", s));
    end
  for (int s = 0; s < 2; s++) counter_read(s, AZD_CNT_REPLAY, replays[s]);

  feeder_stop = 0;
  fork
    feed(0, low, high, 0, '0, 4);
    feed(1, low, high, 0, '0, 4);
  join_none

  // the retimers reach their four blocks within four metaframes of the link coming up
  repeat (4 * mf_len) @(posedge clk);
  if (reverse) phy_ba.set_error_rate_all(2e-6);
  for (int s = 0; s < 2; s++) begin
    for (int n = 0; n < 256; n++) ack_sent_valid[s][n] = 0;
    ack_numbered[s] = 0;
    ack_round_cycles[s] = 0;
    ack_round_beats[s] = 0;
    ack_unacked_max[s] = 0;
    ack_window_stalls[s] = 0;
    ack_acked_q[s] = tx_acked[s];
  end
  ack_timing_on = 1;
  start = cycle;
  repeat (window) @(posedge clk);
  ack_timing_on = 0;
  phy_ba.set_error_rate_all(0.0);
  feeder_stop = 1;

  setup = map8 ? "8-lane map" : "16-lane map";
  if (retimer) setup = {setup, ", retimers four blocks long"};
  if (reverse) setup = {setup, ", random errors b to a"};
  for (int s = 0; s < 2; s++)
    $display(
        "FIGURE acknowledge round trip of side %s: at most %0d cycles and %0d beats numbered from a beat's first send to its acknowledge, at most %0d beats unacknowledged, %0d cycles held by a full window of %0d, %0d beats numbered in %0d cycles, %s, measured by make %s (%s)",
        s == 0 ? "a" : "b", ack_round_cycles[s], ack_round_beats[s], ack_unacked_max[s],
        ack_window_stalls[s], unack_limit[s], ack_numbered[s], cycle - start, setup, make_target,
        test_name);
  if (reverse && phy_ba.total_flips() == 0) fail_now("no errors injected b to a");
  for (int s = 0; s < 2; s++) begin
    if (ack_numbered[s] < 64'(window / 4))
      fail_now($sformatf("side %0d numbered only %0d beats", s, ack_numbered[s]));
    counter_read(s, AZD_CNT_REPLAY, count);
    // side b replays when its own lanes carry errors
    if (reverse && s == 1) continue;
    if (count != replays[s])
      fail_now($sformatf("side %0d replayed %0d times on an error-free link", s, count - replays[s]));
    if (ack_window_stalls[s] != 0 && !reverse)
      check_fail($sformatf(
                 "side %0d held by a full window of %0d beats for %0d cycles from cycle %0d on an error-free link",
                 s,
                 unack_limit[s],
                 ack_window_stalls[s],
                 ack_window_first[s]
                 ));
  end

  drain(400000);
  finish_test();
endtask

initial if (selected("top_ack_window")) test_ack_window();

// packet counters 19 to 21 against the reference model, with packets ending on both ports of a side
// in one cycle
longint unsigned both_ports_rx[2];
longint unsigned both_ports_tx[2];
always @(posedge clk) begin
  if (side_a.m0_tvalid && side_a.m0_tready && side_a.m0_tlast && side_a.m1_tvalid &&
      side_a.m1_tready && side_a.m1_tlast)
    both_ports_rx[0]++;
  if (side_b.m0_tvalid && side_b.m0_tready && side_b.m0_tlast && side_b.m1_tvalid &&
      side_b.m1_tready && side_b.m1_tlast)
    both_ports_rx[1]++;
  if (side_a.s0_tvalid && side_a.s0_tready && side_a.s0_tlast && side_a.s1_tvalid &&
      side_a.s1_tready && side_a.s1_tlast)
    both_ports_tx[0]++;
  if (side_b.s0_tvalid && side_b.s0_tready && side_b.s0_tlast && side_b.s1_tvalid &&
      side_b.s1_tready && side_b.s1_tlast)
    both_ports_tx[1]++;
end

task automatic test_pkt_counters();
  bit [31:0] value;
  longint unsigned expected;
  power_on();
  link_up(40 * mf_len + 20000);
  for (int s = 0; s < 2; s++) begin
    both_ports_rx[s] = 0;
    both_ports_tx[s] = 0;
    for (int n = AZD_CNT_RX_PKTS; n <= AZD_CNT_ERR_PKTS; n++)
      reg_write(s, AZD_REG_CNT_BASE + 12'(4 * n), 0);
  end
  for (int round = 0; round < 30; round++)
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      send(0, c, round < 20 ? 64 : size_uniform(1, 300));
      send(1, c, round < 20 ? 64 : size_uniform(1, 300));
    end
  drain(200000);
  for (int s = 0; s < 2; s++) begin
    $display("side %0d: packets ending on both egress ports in one cycle %0d, on both ingress ports %0d",
             s, both_ports_rx[s], both_ports_tx[s]);
    if (both_ports_rx[s] == 0 || both_ports_tx[s] == 0)
      fail_now($sformatf("side %0d never had two packets in one cycle", s));
    counter_read(s, AZD_CNT_RX_PKTS, value);
    expected = refm.delivered_packets[1-s] + refm.flagged_packets[1-s];
    if (value != 32'(expected))
      check_fail($sformatf("side %0d RX_PKTS reads %0d, the model delivered %0d", s, value, expected));
    counter_read(s, AZD_CNT_TX_PKTS, value);
    if (value != 32'(refm.sent_packets[s]))
      check_fail($sformatf(
                 "side %0d TX_PKTS reads %0d, the model sent %0d", s, value, refm.sent_packets[s]));
    counter_read(s, AZD_CNT_ERR_PKTS, value);
    if (value != 32'(refm.flagged_packets[1-s]))
      check_fail($sformatf(
                 "side %0d ERR_PKTS reads %0d, the model flagged %0d",
                 s,
                 value,
                 refm.flagged_packets[1-s]
                 ));
  end
  finish_test();
endtask

initial if (selected("top_pkt_counters")) test_pkt_counters();
