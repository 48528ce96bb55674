// skew beyond the hunt window of 40 cycles, so that no common sync word is found
localparam int HuntMissSkew = 48;
localparam int AckTimeoutDefault = 1024;
localparam int ShortStall = 400;
localparam int LongStall = 1600;

// sequence gaps: one row replaced by the next on every lane of a direction, so that exactly one
// beat is off the receiver's count
task automatic test_seq_gap();
  int gaps[2];
  int applied;
  int direction;
  longint unsigned start;
  fault_feed_low = 1;
  fault_feed_high = 64;
  fault_bring_up(1);
  gaps = '{0, 0};
  for (int i = 0; i < 4; i++) begin
    direction = i % 2;
    applied = direction == 0 ? phy_ab.gaps_applied : phy_ba.gaps_applied;
    if (direction == 0) phy_ab.sequence_gap();
    else phy_ba.sequence_gap();
    start = cycle;
    while ((direction == 0 ? phy_ab.gaps_applied : phy_ba.gaps_applied) == applied) begin
      if (cycle - start > 200 * metaframe_cycles())
        fail_now($sformatf("no row of direction %0d suited a sequence gap within 200 metaframes",
                           direction));
      @(posedge clk);
    end
    gaps[direction]++;
    $display("fault: row %0d of %s replaced by the next row at cycle %0d",
             direction == 0 ? phy_ab.gap_position : phy_ba.gap_position,
             direction == 0 ? "a to b" : "b to a", cycle);
    repeat (3000) @(posedge clk);
    wait_both_up(20 * metaframe_cycles(), "sequence gap");
  end

  // side 1 receives a to b and side 0 receives b to a
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_SEQ_GAP, gaps[1-s], "sequence gaps");
    expect_exact(s, AZD_CNT_REPLAY, gaps[s], "sequence gaps, replays of the far receiver's requests");
    expect_exact(s, AZD_CNT_CRC24, 0, "sequence gaps");
    expect_exact(s, AZD_CNT_FRAMING, 0, "sequence gaps");
    expect_exact(s, AZD_CNT_UNKNOWN, 0, "sequence gaps");
    expect_exact(s, AZD_CNT_CRC32, 0, "sequence gaps");
    expect_exact(s, AZD_CNT_ACK_TIMEOUT, 0, "sequence gaps");
    expect_exact(s, AZD_CNT_CAL_TIMEOUT, 0, "sequence gaps");
    expect_exact(s, AZD_CNT_RETRAIN, 0, "sequence gaps");
    expect_exact(s, AZD_CNT_ALIGN_LOSS, 0, "sequence gaps");
    expect_interrupt(s, AZD_INT_COUNTER, 1, "sequence gaps");
  end
  expect_clean_lanes("sequence gaps");
  fault_finish(300000);
endtask

// every scrambled word of a direction damaged in a CRC24 bit for a number of cycles, so that no
// burst, idle or link word passes and no calendar or acknowledge arrives
task automatic stall_direction(int direction, int cycles);
  $display("fault: %s carries no good word for %0d cycles from cycle %0d",
           direction == 0 ? "a to b" : "b to a", cycles, cycle);
  for (int l = 0; l < Lanes; l++)
  if (direction == 0) phy_ab.damage[l] = 1;
  else phy_ba.damage[l] = 1;
  repeat (cycles) @(posedge clk);
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.damage[l] = 0;
    phy_ba.damage[l] = 0;
  end
endtask

// a stalled reverse direction: the receiving side's calendar age limit forces XOFF once per stall,
// and its acknowledge timer expires once in a stall longer than ACK_TIMEOUT and shorter than twice
// it; the far transmitter, whose own receiver stops committing, runs with its timer off
task automatic test_reverse_stall();
  int calendars[2];
  int acknowledges[2];
  int direction;
  int stalls[2];
  fault_feed_low = 1;
  fault_feed_high = 1518;
  fault_bring_up(1);
  phy_ab.damage_bit = 16;
  phy_ba.damage_bit = 16;
  calendars = '{0, 0};
  acknowledges = '{0, 0};
  stalls = '{0, 0};
  for (int i = 0; i < 4; i++) begin
    direction = i == 2 ? 0 : 1;
    reg_write(direction, AZD_REG_ACK_TIMEOUT, 0);
    stall_direction(direction, i == 3 ? LongStall : ShortStall);
    calendars[1-direction]++;
    if (i == 3) acknowledges[1-direction]++;
    stalls[direction]++;
    repeat (3000) @(posedge clk);
    wait_both_up(20 * metaframe_cycles(), "reverse stall");
    reg_write(direction, AZD_REG_ACK_TIMEOUT, AckTimeoutDefault);
  end
  $display("fault: %0d stalls of a to b and %0d of b to a, the last %0d cycles long", stalls[0],
           stalls[1], LongStall);
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_CAL_TIMEOUT, calendars[s], "stalled reverse direction");
    expect_exact(s, AZD_CNT_ACK_TIMEOUT, acknowledges[s], "stalled reverse direction");
    expect_some(s, AZD_CNT_CRC24, "stalled reverse direction");
    expect_some(1 - s, AZD_CNT_REPLAY, "stalled reverse direction");
    expect_exact(s, AZD_CNT_FRAMING, 0, "stalled reverse direction");
    expect_exact(s, AZD_CNT_UNKNOWN, 0, "stalled reverse direction");
    expect_exact(s, AZD_CNT_RETRAIN, 0, "stalled reverse direction");
    expect_exact(s, AZD_CNT_ALIGN_LOSS, 0, "stalled reverse direction");
    expect_interrupt(s, AZD_INT_COUNTER, 1, "stalled reverse direction");
  end
  expect_clean_lanes("stalled reverse direction");
  fault_finish(300000);
endtask

// a lane skewed past the hunt window during a requested retrain: the deskew unit finds no common
// sync word, counts one alignment loss and retrains, and the link returns once the skew is gone
task automatic test_align_loss();
  int lane;
  fault_bring_up(0);
  lane = $urandom_range(Lanes - 1);
  clear_both();
  reg_write(1, AZD_REG_CTRL, CtrlDefault | (1 << AZD_CTRL_RETRAIN));
  phy_ab.set_skew(lane, HuntMissSkew);
  $display("fault: retrain requested at side b, lane %0d of a to b skewed by %0d blocks at cycle %0d",
           lane, HuntMissSkew, cycle);
  wait_counter(1, AZD_CNT_ALIGN_LOSS, 1, 40 * metaframe_cycles(), "skew past the hunt window");
  phy_ab.set_skew(lane, 0);
  $display("fault: alignment loss seen and the skew removed at cycle %0d", cycle);
  wait_both_up(80 * metaframe_cycles(), "skew removed");
  repeat (4 * metaframe_cycles()) @(posedge clk);
  expect_exact(1, AZD_CNT_ALIGN_LOSS, 1, "skew past the hunt window");
  expect_exact(1, AZD_CNT_RETRAIN, 2, "requested retrain and the retrain of the alignment loss");
  expect_exact(1, AZD_CNT_DEGRADE, 0, "skew past the hunt window");
  expect_interrupt(1, AZD_INT_RETRAIN, 1, "skew past the hunt window");
  expect_interrupt(1, AZD_INT_COUNTER, 1, "skew past the hunt window");
  expect_status(1, AZD_REG_LINK_STATUS, 1 << RxMap8Bit, 0, "16 lanes after the skew is removed");
  expect_exact(0, AZD_CNT_ALIGN_LOSS, 0, "skew past the hunt window, other way");
  expect_exact(0, AZD_CNT_RETRAIN, 0, "skew past the hunt window, other way");
  fault_finish(300000);
endtask

// counters 19 and 20 cleared with packet ends in the cycle of the clearing write
bit clear_watch[2] = '{0, 0};
bit clear_started[2] = '{0, 0};
int clear_index[2];
int clear_at_write[2];
longint unsigned clear_cycle[2];
longint unsigned clear_events[2];
bit [1:0] release_ports = '0;
bit release_armed = 0;

function automatic int port_events(int side, int index);
  if (index == AZD_CNT_RX_PKTS)
    return side == 0 ? int'(side_a.m0_tvalid && side_a.m0_tready && side_a.m0_tlast) +
        int'(side_a.m1_tvalid && side_a.m1_tready && side_a.m1_tlast) :
        int'(side_b.m0_tvalid && side_b.m0_tready && side_b.m0_tlast) +
        int'(side_b.m1_tvalid && side_b.m1_tready && side_b.m1_tlast);
  return side == 0 ? int'(side_a.s0_tvalid && side_a.s0_tready && side_a.s0_tlast) +
      int'(side_a.s1_tvalid && side_a.s1_tready && side_a.s1_tlast) :
      int'(side_b.s0_tvalid && side_b.s0_tready && side_b.s0_tlast) +
      int'(side_b.s1_tvalid && side_b.s1_tready && side_b.s1_tlast);
endfunction

function automatic bit write_sampled(int side, int index);
  bit [11:0] address;
  address = AZD_REG_CNT_BASE + 12'(4 * index);
  return side == 0 ? side_a.psel && side_a.penable && side_a.pwrite && side_a.paddr == address :
      side_b.psel && side_b.penable && side_b.pwrite && side_b.paddr == address;
endfunction

// events of the watched port kind from the cycle that samples the clearing write on
always @(posedge clk)
  for (int s = 0; s < 2; s++) begin
    if (clear_watch[s] && write_sampled(s, clear_index[s])) begin
      clear_watch[s] = 0;
      clear_started[s] = 1;
      clear_cycle[s] = cycle;
      clear_at_write[s] = port_events(s, clear_index[s]);
      clear_events[s] = 0;
    end
    if (clear_started[s]) clear_events[s] += port_events(s, clear_index[s]);
  end

// the held egress ports of side b take one transfer in the access phase of the armed write
always @(negedge clk)
  if (release_armed && side_b.psel && !side_b.penable && side_b.pwrite) begin
    side_b.sink0.ready_force = release_ports[0] ? 1 : 0;
    side_b.sink1.ready_force = release_ports[1] ? 1 : 0;
    release_armed = 0;
    @(negedge clk);
    side_b.sink0.ready_force = 0;
    side_b.sink1.ready_force = 0;
  end

// hold a port of side b until its held transfer is the last of a packet, one transfer at a time
task automatic hold_on_last(int port);
  longint unsigned start;
  start = cycle;
  forever begin
    @(negedge clk);
    if (port == 0 ? side_b.m0_tvalid && side_b.m0_tlast && !side_b.m0_tready :
        side_b.m1_tvalid && side_b.m1_tlast && !side_b.m1_tready)
      break;
    if (cycle - start > 20000) fail_now($sformatf("egress port m%0d of side b ended no packet", port));
    if (port == 0 ? side_b.m0_tvalid && !side_b.m0_tready : side_b.m1_tvalid && !side_b.m1_tready) begin
      if (port == 0) side_b.sink0.ready_force = 1;
      else side_b.sink1.ready_force = 1;
      @(negedge clk);
      if (port == 0) side_b.sink0.ready_force = 0;
      else side_b.sink1.ready_force = 0;
    end
  end
endtask

task automatic clear_in_event(bit [1:0] ports);
  bit [31:0] value;
  fork
    hold_on_last(0);
    hold_on_last(1);
  join
  repeat (40) @(posedge clk);
  release_ports = ports;
  release_armed = 1;
  clear_index[1] = AZD_CNT_RX_PKTS;
  clear_watch[1] = 1;
  reg_write(1, AZD_REG_CNT_BASE + 12'(4 * AZD_CNT_RX_PKTS), $urandom);
  repeat (40) @(posedge clk);
  clear_started[1] = 0;
  if (clear_at_write[1] != $countones(ports) || clear_events[1] != $countones(ports))
    fail_now($sformatf("set-up: %0d packet ends in the cycle of the clearing write and %0d after it, %0d intended",
                       clear_at_write[1], clear_events[1] - clear_at_write[1], $countones(ports)));
  counter_read(1, AZD_CNT_RX_PKTS, value);
  $display("clear: RX_PKTS of side b cleared at cycle %0d with %0d packet ends in that cycle, reads %0d",
           clear_cycle[1], clear_at_write[1], value);
  if (value != $countones(ports))
    tb_error($sformatf("RX_PKTS reads %0d after a clearing write with %0d packet ends in its cycle",
                       value, $countones(ports)));
endtask

task automatic test_counter_clear();
  bit [31:0] value;
  fault_bring_up(0);

  // egress held, then one and then two packet ends in the cycle of the write
  side_b.sink0.ready_force = 0;
  side_b.sink1.ready_force = 0;
  clear_in_event(2'b01);
  clear_in_event(2'b10);
  clear_in_event(2'b11);
  side_b.sink0.ready_force = -1;
  side_b.sink1.ready_force = -1;

  // cleared while packets end at random, counted on from the write's cycle
  repeat (2000) @(posedge clk);
  clear_index[1] = AZD_CNT_RX_PKTS;
  clear_index[0] = AZD_CNT_TX_PKTS;
  fork
    begin
      clear_watch[1] = 1;
      reg_write(1, AZD_REG_CNT_BASE + 12'(4 * AZD_CNT_RX_PKTS), 0);
    end
    begin
      clear_watch[0] = 1;
      reg_write(0, AZD_REG_CNT_BASE + 12'(4 * AZD_CNT_TX_PKTS), 0);
    end
  join
  repeat (4 * metaframe_cycles()) @(posedge clk);
  feeder_stop = 1;
  if (tunnel) tunnel_stop(300000);
  drain(300000);
  if (tunnel) tunnel_check();
  clear_started = '{0, 0};
  $display("clear: RX_PKTS of side b at cycle %0d with %0d packet ends in that cycle, TX_PKTS of side a at cycle %0d with %0d",
           clear_cycle[1], clear_at_write[1], clear_cycle[0], clear_at_write[0]);
  expect_exact(1, AZD_CNT_RX_PKTS, clear_events[1], "packet ends from the clearing write's cycle on");
  expect_exact(0, AZD_CNT_TX_PKTS, clear_events[0], "packet ends from the clearing write's cycle on");
  for (int s = 0; s < 2; s++) expect_exact(s, AZD_CNT_POOL_GUARD, 0, "end of test");
  port_count_enable = 0;
  check_clear();
  finish_test();
endtask

function automatic bit counters_selected();
  return selected("top_seq_gap") || selected("top_reverse_stall") || selected("top_align_loss") ||
      selected("top_counter_clear");
endfunction

initial if (selected("top_seq_gap")) test_seq_gap();
initial if (selected("top_reverse_stall")) test_reverse_stall();
initial if (selected("top_align_loss")) test_align_loss();
initial if (selected("top_counter_clear")) test_counter_clear();
