// counters 19 to 21 add the number of ports that report a packet end in a cycle
localparam bit PacketCountersCountEvents = 1;
localparam int StateUp = 2;
localparam int LinkStateMask = 32'h3;
localparam int RxMap8Bit = 5;
localparam int TxMap8Bit = 4;
localparam int LinkFailBit = 6;

bit [AZD_PKT_CHANNELS-1:0] fault_stalled = '0;
int fault_feed_low = 1;
int fault_feed_high = 1518;
bit tunnel_run = 0;
int tunnel_threads = 0;

// packet ends at the stream ports of each side
bit port_count_enable = 0;
longint unsigned ingress_events[2];
longint unsigned ingress_cycles[2];
longint unsigned egress_events[2];
longint unsigned egress_cycles[2];
longint unsigned flagged_events[2];
longint unsigned flagged_cycles[2];

function automatic void port_counts_clear();
  for (int s = 0; s < 2; s++) begin
    ingress_events[s] = 0;
    ingress_cycles[s] = 0;
    egress_events[s] = 0;
    egress_cycles[s] = 0;
    flagged_events[s] = 0;
    flagged_cycles[s] = 0;
  end
endfunction

function automatic void port_count(int side, int ingress, int egress, int flagged);
  ingress_events[side] += ingress;
  egress_events[side] += egress;
  flagged_events[side] += flagged;
  if (ingress > 0) ingress_cycles[side]++;
  if (egress > 0) egress_cycles[side]++;
  if (flagged > 0) flagged_cycles[side]++;
endfunction

always @(posedge clk)
  if (port_count_enable) begin
    port_count(0, int'(side_a.s0_tvalid && side_a.s0_tready && side_a.s0_tlast) +
                   int'(side_a.s1_tvalid && side_a.s1_tready && side_a.s1_tlast),
               int'(side_a.m0_tvalid && side_a.m0_tready && side_a.m0_tlast) +
                   int'(side_a.m1_tvalid && side_a.m1_tready && side_a.m1_tlast),
               int'(side_a.m0_tvalid && side_a.m0_tready && side_a.m0_tlast && side_a.m0_tuser) +
                   int'(side_a.m1_tvalid && side_a.m1_tready && side_a.m1_tlast && side_a.m1_tuser));
    port_count(1, int'(side_b.s0_tvalid && side_b.s0_tready && side_b.s0_tlast) +
                   int'(side_b.s1_tvalid && side_b.s1_tready && side_b.s1_tlast),
               int'(side_b.m0_tvalid && side_b.m0_tready && side_b.m0_tlast) +
                   int'(side_b.m1_tvalid && side_b.m1_tready && side_b.m1_tlast),
               int'(side_b.m0_tvalid && side_b.m0_tready && side_b.m0_tlast && side_b.m0_tuser) +
                   int'(side_b.m1_tvalid && side_b.m1_tready && side_b.m1_tlast && side_b.m1_tuser));
  end

// register checks

function automatic string counter_name(int index);
  case (index)
    AZD_CNT_CRC24: return "CRC24";
    AZD_CNT_FRAMING: return "FRAMING";
    AZD_CNT_UNKNOWN: return "UNKNOWN";
    AZD_CNT_SEQ_GAP: return "SEQ_GAP";
    AZD_CNT_REPLAY: return "REPLAY";
    AZD_CNT_ACK_TIMEOUT: return "ACK_TIMEOUT";
    AZD_CNT_RETRAIN: return "RETRAIN";
    AZD_CNT_POOL_GUARD: return "POOL_GUARD";
    AZD_CNT_BLOCK_LOCK_LOSS: return "BLOCK_LOCK_LOSS";
    AZD_CNT_MF_LOCK_LOSS: return "MF_LOCK_LOSS";
    AZD_CNT_SCRAM_BAD: return "SCRAM_BAD";
    AZD_CNT_CRC32: return "CRC32";
    AZD_CNT_ALIGN_LOSS: return "ALIGN_LOSS";
    AZD_CNT_PHY_LOCK_LOSS: return "PHY_LOCK_LOSS";
    AZD_CNT_CAL_TIMEOUT: return "CAL_TIMEOUT";
    AZD_CNT_PEER_RESET: return "PEER_RESET";
    AZD_CNT_DEGRADE: return "DEGRADE";
    AZD_CNT_OOB_CRC4: return "OOB_CRC4";
    AZD_CNT_SKIP_DROP: return "SKIP_DROP";
    AZD_CNT_RX_PKTS: return "RX_PKTS";
    AZD_CNT_TX_PKTS: return "TX_PKTS";
    default: return "ERR_PKTS";
  endcase
endfunction

task automatic expect_counter(int side, int index, longint unsigned low, longint unsigned high,
                              string what);
  bit [31:0] value;
  counter_read(side, index, value);
  $display("%s: side %0s %s reads %0d, expected %0d%s", what, side == 0 ? "a" : "b",
           counter_name(index), value, low, high == low ? "" :
           high > 32'hFFFF_FFFE ? " or more" : $sformatf(" to %0d", high));
  if (value < low || value > high)
    tb_error($sformatf(
             "%s: side %0d counter %s reads %0d, expected %0d to %0d (cycle %0d)",
             what,
             side,
             counter_name(
                 index
             ),
             value,
             low,
             high,
             cycle
             ));
endtask

task automatic expect_exact(int side, int index, longint unsigned count, string what);
  expect_counter(side, index, count, count, what);
endtask

task automatic expect_some(int side, int index, string what);
  expect_counter(side, index, 1, 64'hFFFF_FFFF, what);
endtask

task automatic expect_interrupt(int side, int source, bit expected, string what);
  bit [31:0] value;
  reg_read(side, AZD_REG_INT_STATUS, value);
  if (value[source] != expected)
    tb_error($sformatf(
             "%s: side %0d INT_STATUS bit %0d is %0d, expected %0d (INT_STATUS %h, cycle %0d)",
             what,
             side,
             source,
             value[source],
             expected,
             value,
             cycle
             ));
endtask

task automatic expect_status(int side, bit [11:0] address, bit [31:0] mask, bit [31:0] expected,
                             string what);
  bit [31:0] value;
  reg_read(side, address, value);
  if ((value & mask) != expected)
    tb_error($sformatf(
             "%s: side %0d register %h reads %h, expected %h under mask %h (cycle %0d)",
             what,
             side,
             address,
             value,
             expected,
             mask,
             cycle
             ));
endtask

// the packet counters 19 to 21 are cleared only with the port counts, at bring-up
task automatic clear_all_counters(int side, bit packets);
  for (int n = 0; n < AZD_COUNTERS; n++)
  if (packets || n < AZD_CNT_RX_PKTS) reg_write(side, AZD_REG_CNT_BASE + 12'(4 * n), 0);
  reg_write(side, AZD_REG_INT_STATUS, (1 << AZD_INT_SOURCES) - 1);
endtask

task automatic clear_both();
  fork
    clear_all_counters(0, 0);
    clear_all_counters(1, 0);
  join
endtask

// the error counters that a clean phase leaves at zero, on both sides
task automatic expect_clean_lanes(string what);
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_BLOCK_LOCK_LOSS, 0, what);
    expect_exact(s, AZD_CNT_MF_LOCK_LOSS, 0, what);
    expect_exact(s, AZD_CNT_SCRAM_BAD, 0, what);
    expect_exact(s, AZD_CNT_PHY_LOCK_LOSS, 0, what);
    expect_exact(s, AZD_CNT_DEGRADE, 0, what);
    expect_exact(s, AZD_CNT_POOL_GUARD, 0, what);
    expect_exact(s, AZD_CNT_PEER_RESET, 0, what);
  end
endtask

task automatic wait_state(int side, bit [31:0] mask, bit [31:0] expected, int max_cycles,
                          string what);
  bit found;
  if (side == 0) side_a.apb.poll(AZD_REG_LINK_STATUS, mask, expected, max_cycles, found);
  else side_b.apb.poll(AZD_REG_LINK_STATUS, mask, expected, max_cycles, found);
  if (!found) begin
    dump_state();
    fail_now($sformatf("%s: side %0d LINK_STATUS never matched %h under mask %h in %0d cycles",
                       what, side, expected, mask, max_cycles));
  end
endtask

task automatic wait_lane_lock(int side, int lane, int max_cycles, string what);
  bit found;
  bit [31:0] mask;
  mask = 32'h1_0001 << lane;
  if (side == 0) side_a.apb.poll(AZD_REG_LANE_LOCK, mask, mask, max_cycles, found);
  else side_b.apb.poll(AZD_REG_LANE_LOCK, mask, mask, max_cycles, found);
  if (!found)
    tb_error($sformatf("%s: side %0d lane %0d without block and metaframe lock for %0d cycles",
                       what, side, lane, max_cycles));
endtask

task automatic wait_both_up(int max_cycles, string what);
  fork
    wait_state(0, LinkStateMask, StateUp, max_cycles, what);
    wait_state(1, LinkStateMask, StateUp, max_cycles, what);
  join
endtask

task automatic wait_counter(int side, int index, longint unsigned at_least, int max_cycles,
                            string what);
  bit [31:0] value;
  longint unsigned start;
  start = cycle;
  do begin
    counter_read(side, index, value);
    if (value >= at_least) return;
    repeat (8) @(posedge clk);
  end while (cycle - start < max_cycles);
  dump_state();
  fail_now($sformatf("%s: side %0d %s stayed at %0d, below %0d, for %0d cycles", what, side,
                     counter_name(index), value, at_least, max_cycles));
endtask

function automatic int metaframe_cycles();
  return mf_len * 67 / 64 + 1;
endfunction

function automatic int payload_position();
  return 3 + $urandom_range(mf_len - 6);
endfunction

// edits are queued away from the sync words, so that every lane arms them in the same metaframe
task automatic edit_window(int direction);
  longint unsigned start;
  start = cycle;
  while (!(direction == 0 ? phy_ab.mid_metaframe(mf_len) : phy_ba.mid_metaframe(mf_len))) begin
    if (cycle - start > 2 * metaframe_cycles())
      fail_now($sformatf("PHY model of direction %0d never away from its sync words", direction));
    @(posedge clk);
  end
endtask

// wait until every queued edit of a PHY model has been applied
task automatic wait_edits(int direction, int max_metaframes);
  longint unsigned start;
  start = cycle;
  while ((direction == 0 ? phy_ab.edits_pending() : phy_ba.edits_pending()) != 0) begin
    if (cycle - start > max_metaframes * metaframe_cycles())
      fail_now($sformatf("PHY edits of direction %0d not applied within %0d metaframes",
                         direction, max_metaframes));
    @(posedge clk);
  end
endtask

// counters 19 to 21 of each side against the port events and the reference model
task automatic check_packet_counters();
  longint unsigned expected;
  for (int s = 0; s < 2; s++) begin
    if (ingress_events[s] != refm.sent_packets[s])
      tb_error($sformatf("side %0d: %0d packets ended at ingress, reference model sent %0d", s,
                         ingress_events[s], refm.sent_packets[s]));
    if (egress_events[s] != refm.delivered_packets[1-s] + refm.flagged_packets[1-s])
      tb_error($sformatf(
               "side %0d: %0d packets ended at egress, reference model delivered %0d and flagged %0d",
               s,
               egress_events[s],
               refm.delivered_packets[1-s],
               refm.flagged_packets[1-s]
               ));
    if (flagged_events[s] != refm.flagged_packets[1-s])
      tb_error($sformatf("side %0d: %0d flagged packets at egress, reference model %0d", s,
                         flagged_events[s], refm.flagged_packets[1-s]));
    expected = PacketCountersCountEvents ? egress_events[s] : egress_cycles[s];
    expect_exact(s, AZD_CNT_RX_PKTS, expected, $sformatf(
                 "packets: %0d delivered in %0d cycles", egress_events[s], egress_cycles[s]));
    expected = PacketCountersCountEvents ? ingress_events[s] : ingress_cycles[s];
    expect_exact(s, AZD_CNT_TX_PKTS, expected, $sformatf(
                 "packets: %0d accepted in %0d cycles", ingress_events[s], ingress_cycles[s]));
    expected = PacketCountersCountEvents ? flagged_events[s] : flagged_cycles[s];
    expect_exact(s, AZD_CNT_ERR_PKTS, expected, $sformatf(
                 "packets: %0d flagged in %0d cycles", flagged_events[s], flagged_cycles[s]));
  end
endtask

// a write clears a counter and W1C clears INT_STATUS; the quiet link adds no event but skip drops,
// which lanes skewed by retimers report in different cycles
task automatic check_clear();
  bit [31:0] value;
  for (int s = 0; s < 2; s++) begin
    for (int n = 0; n < AZD_COUNTERS; n++) begin
      reg_write(s, AZD_REG_CNT_BASE + 12'(4 * n), $urandom);
      counter_read(s, n, value);
      if (n == AZD_CNT_SKIP_DROP ? value > Lanes : value != 0)
        tb_error($sformatf("side %0d counter %s reads %0d after its clearing write", s,
                           counter_name(n), value));
    end
    reg_write(s, AZD_REG_INT_STATUS, (1 << AZD_INT_SOURCES) - 1);
    reg_read(s, AZD_REG_INT_STATUS, value);
    if ((value & ~(1 << AZD_INT_COUNTER)) != 0)
      tb_error($sformatf("side %0d INT_STATUS reads %h after writing ones to every bit", s, value));
  end
endtask

// traffic

// AXI writes read back and doorbells from one side while tunnel_run is set
task automatic tunnel_load(int side);
  longint unsigned address;
  int id;
  int beats;
  bit [AZD_DB_W-1:0] message;
  tunnel_threads++;
  for (int round = 0; tunnel_run; round++) begin
    address = 64'h10_0000 * (side + 1) + 64'h1000 * (round % 64);
    id = $urandom_range(63);
    beats = 1 + $urandom_range(15);
    message = {$urandom, $urandom};
    if (side == 0) begin
      side_a.axi_master.write(id, address, beats);
      side_a.axi_master.read(id, address, beats);
      side_a.doorbell.push(message);
    end else begin
      side_b.axi_master.write(id, address, beats);
      side_b.axi_master.read(id, address, beats);
      side_b.doorbell.push(message);
    end
  end
  tunnel_threads--;
endtask

task automatic tunnel_stop(int max_cycles);
  longint unsigned start;
  tunnel_run = 0;
  start = cycle;
  while (tunnel_threads != 0) begin
    if (cycle - start > max_cycles)
      fail_now($sformatf("AXI transactions not finished within %0d cycles", max_cycles));
    @(posedge clk);
  end
endtask

task automatic tunnel_check();
  repeat (2000) @(posedge clk);
  if (side_b.doorbell.received != side_a.doorbell.sent_data ||
      side_a.doorbell.received != side_b.doorbell.sent_data)
    tb_error($sformatf("doorbells: %0d and %0d sent, %0d and %0d received, not once and in order",
                       side_a.doorbell.sent, side_b.doorbell.sent, side_b.doorbell.received.size(),
                       side_a.doorbell.received.size()));
  $display("tunnel: %0d writes and %0d reads from a, %0d writes and %0d reads from b, %0d and %0d doorbells",
           side_a.axi_master.writes, side_a.axi_master.reads, side_b.axi_master.writes,
           side_b.axi_master.reads, side_a.doorbell.sent, side_b.doorbell.sent);
endtask

task automatic fault_bring_up(bit track);
  error_free = 0;
  phy_ab.retimer_all(1, 0, 0);
  phy_ba.retimer_all(1, 0, 0);
  phy_ab.track = track;
  phy_ba.track = track;
  power_on();
  link_up(40 * mf_len + 20000);
  refm.shape_check = 0;
  port_count_enable = 1;
  port_counts_clear();
  fork
    clear_all_counters(0, 1);
    clear_all_counters(1, 1);
  join
  feeder_stop = 0;
  fork
    feed(0, fault_feed_low, fault_feed_high, 0, fault_stalled, 4);
    feed(1, fault_feed_low, fault_feed_high, 0, fault_stalled, 4);
  join_none
  if (tunnel) begin
    tunnel_run = 1;
    fork
      tunnel_load(0);
      tunnel_load(1);
    join_none
  end
  repeat (2 * metaframe_cycles()) @(posedge clk);
endtask

task automatic fault_finish(int drain_cycles);
  feeder_stop = 1;
  if (tunnel) tunnel_stop(drain_cycles);
  phy_ab.set_error_rate_all(0.0);
  phy_ba.set_error_rate_all(0.0);
  stall_channels(0, '0);
  stall_channels(1, '0);
  drain(drain_cycles);
  if (tunnel) tunnel_check();
  port_count_enable = 0;
  for (int s = 0; s < 2; s++) expect_exact(s, AZD_CNT_POOL_GUARD, 0, "end of test");
  check_packet_counters();
  check_clear();
  $display("delivered bytes a to b %0d, b to a %0d, %0d cycles", refm.delivered_bytes[0],
           refm.delivered_bytes[1], cycle);
  finish_test();
endtask

// the 8-lane map of the lowest eight lanes of a health vector
function automatic bit [15:0] map8_of(bit [15:0] health);
  bit [15:0] map;
  int taken;
  map = '0;
  taken = 0;
  for (int l = 0; l < Lanes; l++)
  if (health[l] && taken < 8) begin
    map[l] = 1;
    taken++;
  end
  return map;
endfunction

function automatic int pick_lane(bit [15:0] among);
  int lane;
  if (among == '0) return -1;
  do lane = $urandom_range(Lanes - 1); while (!among[lane]);
  return lane;
endfunction

// block slips: bits dropped on a lane of a to b, a whole block dropped on a lane of b to a, and a
// whole block repeated on a lane of the 8-lane map of a to b
task automatic test_block_slip();
  bit [15:0] health;
  int lane;
  int slipped;
  int bits;
  fault_bring_up(0);

  slipped = $urandom_range(Lanes - 1);
  bits = 1 + $urandom_range(65);
  $display("fault: lane %0d of a to b slips by %0d bits at cycle %0d", slipped, bits, cycle);
  phy_ab.slip_bits(slipped, bits);
  wait_state(1, 1 << RxMap8Bit, 1 << RxMap8Bit, 8 * metaframe_cycles(), "bit slip a to b");
  wait_both_up(20 * metaframe_cycles(), "bit slip a to b");
  wait_lane_lock(1, slipped, 20 * metaframe_cycles(), "bit slip a to b");
  expect_some(1, AZD_CNT_BLOCK_LOCK_LOSS, "bit slip a to b");
  expect_exact(1, AZD_CNT_DEGRADE, 1, "bit slip a to b");
  expect_exact(1, AZD_CNT_PHY_LOCK_LOSS, 0, "bit slip a to b");
  expect_exact(1, AZD_CNT_RETRAIN, 0, "bit slip a to b");
  expect_interrupt(1, AZD_INT_DEGRADE, 1, "bit slip a to b");
  expect_exact(0, AZD_CNT_BLOCK_LOCK_LOSS, 0, "bit slip a to b, other way");

  // one word too few moves every later sync slot, so metaframe lock is lost
  clear_both();
  lane = $urandom_range(Lanes - 1);
  $display("fault: lane %0d of b to a drops 67 bits (one block) at cycle %0d", lane, cycle);
  phy_ba.slip_bits(lane, 67);
  wait_state(0, 1 << RxMap8Bit, 1 << RxMap8Bit, 10 * metaframe_cycles(), "block drop b to a");
  wait_both_up(20 * metaframe_cycles(), "block drop b to a");
  wait_lane_lock(0, lane, 20 * metaframe_cycles(), "block drop b to a");
  expect_some(0, AZD_CNT_MF_LOCK_LOSS, "block drop b to a");
  expect_exact(0, AZD_CNT_BLOCK_LOCK_LOSS, 0, "block drop b to a");
  expect_exact(0, AZD_CNT_DEGRADE, 1, "block drop b to a");
  expect_exact(0, AZD_CNT_RETRAIN, 0, "block drop b to a");
  expect_interrupt(0, AZD_INT_DEGRADE, 1, "block drop b to a");

  // one word too many is taken by the sync slot moving onto the late sync word
  clear_both();
  health = 16'hFFFF;
  health[slipped] = 0;
  lane = pick_lane(map8_of(health));
  $display("fault: lane %0d of the 8-lane map of a to b repeats 67 bits at cycle %0d", lane, cycle);
  phy_ab.repeat_bits(lane, 67);
  repeat (4 * metaframe_cycles()) @(posedge clk);
  wait_both_up(20 * metaframe_cycles(), "block repeat a to b");
  expect_exact(1, AZD_CNT_MF_LOCK_LOSS, 0, "block repeat a to b");
  expect_exact(1, AZD_CNT_BLOCK_LOCK_LOSS, 0, "block repeat a to b");
  expect_exact(1, AZD_CNT_DEGRADE, 0, "block repeat a to b");
  expect_exact(1, AZD_CNT_RETRAIN, 0, "block repeat a to b");
  expect_some(1, AZD_CNT_CRC32, "block repeat a to b");
  expect_some(0, AZD_CNT_REPLAY, "block repeat a to b");
  repeat (2 * metaframe_cycles()) @(posedge clk);
  fault_finish(300000);
endtask

// retimer skip words added anywhere in the metaframe and removed, several lanes at once
task automatic test_skip_retimer();
  int net[2][Lanes];
  int inserted;
  int deleted;
  int position;
  int lane;
  int other;
  int count;
  fault_bring_up(1);
  for (int d = 0; d < 2; d++) for (int l = 0; l < Lanes; l++) net[d][l] = 0;
  inserted = 0;
  deleted = 0;
  for (int round = 0; round < 12; round++) begin
    for (int d = 0; d < 2; d++) begin
      edit_window(d);

      // one lane loses its skip word and another gains one in the same metaframe
      lane = $urandom_range(Lanes - 1);
      other = (lane + 1 + $urandom_range(Lanes - 2)) % Lanes;
      if (net[d][lane] > -2) begin
        if (d == 0) phy_ab.add_edit(lane, phy_ab.EditSkipDelete, 0, 0, 0);
        else phy_ba.add_edit(lane, phy_ba.EditSkipDelete, 0, 0, 0);
        net[d][lane]--;
        deleted++;
      end
      if (net[d][other] < 3) begin
        position = round % 3 == 0 ? $urandom_range(2) : round % 3 == 1 ? mf_len - 1 - $urandom_range(1) :
            payload_position();
        if (d == 0) phy_ab.add_edit(other, phy_ab.EditSkipInsert, position, 0, 0);
        else phy_ba.add_edit(other, phy_ba.EditSkipInsert, position, 0, 0);
        net[d][other]++;
        inserted++;
      end

      // two or three more skips on a few lanes, at most four removals in any metaframe
      for (int k = 0; k < 3; k++) begin
        lane = $urandom_range(Lanes - 1);
        if (lane == other || net[d][lane] >= 3) continue;
        count = 1 + $urandom_range(1);
        for (int j = 0; j < count && net[d][lane] < 3; j++) begin
          if (d == 0) phy_ab.add_edit(lane, phy_ab.EditSkipInsert, payload_position(), 0, 0);
          else phy_ba.add_edit(lane, phy_ba.EditSkipInsert, payload_position(), 0, 0);
          net[d][lane]++;
          inserted++;
        end
      end
    end
    wait_edits(0, 3);
    wait_edits(1, 3);

    // pull every lane back towards no net change, again by skip words only
    if (round % 4 == 3)
      for (int d = 0; d < 2; d++) begin
        edit_window(d);
        for (int l = 0; l < Lanes; l++)
        if (net[d][l] > 0) begin
          if (d == 0) phy_ab.add_edit(l, phy_ab.EditSkipDelete, 0, 0, 0);
          else phy_ba.add_edit(l, phy_ba.EditSkipDelete, 0, 0, 0);
          net[d][l]--;
          deleted++;
        end
      end
  end
  wait_edits(0, 3);
  wait_edits(1, 3);
  $display("retimer edits: %0d skip words inserted and %0d deleted on both ways over 12 rounds",
           inserted, deleted);
  if (phy_ab.edits_applied[phy_ab.EditSkipInsert] + phy_ba.edits_applied[phy_ba.EditSkipInsert] != inserted)
    tb_error("PHY models applied fewer skip insertions than queued");
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_CRC24, 0, "skip words");
    expect_exact(s, AZD_CNT_FRAMING, 0, "skip words");
    expect_exact(s, AZD_CNT_UNKNOWN, 0, "skip words");
    expect_exact(s, AZD_CNT_CRC32, 0, "skip words");
    expect_exact(s, AZD_CNT_ALIGN_LOSS, 0, "skip words");
    expect_exact(s, AZD_CNT_REPLAY, 0, "skip words");
    expect_exact(s, AZD_CNT_SEQ_GAP, 0, "skip words");
    expect_exact(s, AZD_CNT_RETRAIN, 0, "skip words");
    expect_some(s, AZD_CNT_SKIP_DROP, "skip words");
  end
  expect_clean_lanes("skip words");
  fault_finish(300000);
endtask

// framing bits 00 and 11, unknown control forms and a flipped inversion bit, one kind per phase
task automatic framing_phase(int kind, int value, int count, string what);
  int lane;
  clear_both();
  for (int i = 0; i < count; i++)
    for (int d = 0; d < 2; d++) begin
      lane = $urandom_range(Lanes - 1);
      edit_window(d);
      if (d == 0)
        phy_ab.add_edit(lane, kind, payload_position(), kind == phy_ab.EditInversion ? value : i,
                        kind == phy_ab.EditUnknown);
      else
        phy_ba.add_edit(lane, kind, payload_position(), kind == phy_ba.EditInversion ? value : i,
                        kind == phy_ba.EditUnknown);
      wait_edits(d, 6);
      repeat (metaframe_cycles()) @(posedge clk);
    end
  wait_both_up(20 * metaframe_cycles(), what);
  repeat (2000) @(posedge clk);
  $display("fault: %0d blocks of each way with %s", count, what);
endtask

task automatic test_framing_errors();
  int count;
  fault_bring_up(1);
  count = 3 + $urandom_range(3);

  framing_phase(phy_ab.EditFraming, 0, count, "framing bits 00 and 11");
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_FRAMING, count, "framing bits 00 and 11");
    expect_exact(s, AZD_CNT_UNKNOWN, 0, "framing bits 00 and 11");
    expect_exact(s, AZD_CNT_CRC32, 0, "framing bits 00 and 11");
    expect_some(1 - s, AZD_CNT_REPLAY, "framing bits 00 and 11");
    expect_interrupt(s, AZD_INT_COUNTER, 1, "framing bits 00 and 11");
  end
  expect_clean_lanes("framing bits 00 and 11");

  framing_phase(phy_ab.EditUnknown, 0, count, "reserved EOP_Format and a good CRC24");
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_UNKNOWN, count, "unknown control form");
    expect_exact(s, AZD_CNT_FRAMING, 0, "unknown control form");
    expect_exact(s, AZD_CNT_CRC32, 0, "unknown control form");
    expect_some(1 - s, AZD_CNT_REPLAY, "unknown control form");
  end
  expect_clean_lanes("unknown control form");

  framing_phase(phy_ab.EditInversion, AZD_FRM_DATA, count, "the inversion bit of data words flipped");
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_CRC24, count, "inversion bit of data words");
    expect_exact(s, AZD_CNT_CRC32, count, "inversion bit of data words");
    expect_exact(s, AZD_CNT_FRAMING, 0, "inversion bit of data words");
    expect_some(1 - s, AZD_CNT_REPLAY, "inversion bit of data words");
  end
  expect_clean_lanes("inversion bit of data words");

  framing_phase(phy_ab.EditInversion, AZD_FRM_CTRL, count,
                "the inversion bit of control words flipped");
  for (int s = 0; s < 2; s++) begin
    expect_counter(s, AZD_CNT_UNKNOWN, 1, count, "inversion bit of control words");
    expect_exact(s, AZD_CNT_CRC32, count, "inversion bit of control words");
    expect_exact(s, AZD_CNT_FRAMING, 0, "inversion bit of control words");
    expect_some(1 - s, AZD_CNT_REPLAY, "inversion bit of control words");
  end
  expect_clean_lanes("inversion bit of control words");
  fault_finish(300000);
endtask

// scrambler-state word damaged in one to four bits: twice then good, and three times in a row
task automatic test_scrambler_bad();
  int lane;
  fault_bring_up(1);

  lane = $urandom_range(Lanes - 1);
  clear_both();
  for (int i = 0; i < 2; i++) phy_ab.add_edit(lane, phy_ab.EditScrambler, 1, 1 + $urandom_range(3), 0);
  wait_edits(0, 4);
  repeat (3 * metaframe_cycles()) @(posedge clk);
  $display("fault: two scrambler-state mismatches then a good word on lane %0d", lane);
  expect_exact(1, AZD_CNT_SCRAM_BAD, 0, "two scrambler-state mismatches");
  expect_exact(1, AZD_CNT_CRC32, 2, "two scrambler-state mismatches");
  expect_exact(1, AZD_CNT_DEGRADE, 0, "two scrambler-state mismatches");
  expect_exact(0, AZD_CNT_REPLAY, 0, "two scrambler-state mismatches");
  expect_exact(1, AZD_CNT_CRC24, 0, "two scrambler-state mismatches");
  expect_status(1, AZD_REG_LINK_STATUS, 1 << RxMap8Bit, 0, "two scrambler-state mismatches");
  expect_status(1, AZD_REG_LANE_STATUS, 32'hFFFF, 32'hFFFF, "two scrambler-state mismatches");

  lane = $urandom_range(Lanes - 1);
  clear_both();
  for (int i = 0; i < 3; i++) phy_ab.add_edit(lane, phy_ab.EditScrambler, 1, 1 + $urandom_range(3), 0);
  wait_edits(0, 5);
  $display("fault: three scrambler-state mismatches on lane %0d", lane);
  wait_state(1, 1 << RxMap8Bit, 1 << RxMap8Bit, 4 * metaframe_cycles(), "bad scrambler state");
  wait_both_up(20 * metaframe_cycles(), "bad scrambler state");
  repeat (3 * metaframe_cycles()) @(posedge clk);
  expect_exact(1, AZD_CNT_SCRAM_BAD, 1, "three scrambler-state mismatches");
  expect_exact(1, AZD_CNT_CRC32, 3, "three scrambler-state mismatches");
  expect_exact(1, AZD_CNT_DEGRADE, 1, "three scrambler-state mismatches");
  expect_exact(1, AZD_CNT_RETRAIN, 0, "three scrambler-state mismatches");
  expect_interrupt(1, AZD_INT_DEGRADE, 1, "three scrambler-state mismatches");
  expect_status(1, AZD_REG_LANE_STATUS, 32'hFFFF, 32'hFFFF,
                "lane healthy again after a good scrambler-state word");
  expect_status(0, AZD_REG_LINK_STATUS, 1 << TxMap8Bit, 1 << TxMap8Bit,
                "far transmitter on the 8-lane map");
  fault_finish(300000);
endtask

// state words four bits off the running state are not loaded, five or more are
task automatic test_scrambler_far();
  int lane;
  int bits;
  string what;
  fault_bring_up(1);

  for (int round = 0; round < 3; round++) begin
    lane = $urandom_range(Lanes - 1);
    bits = round == 0 ? 4 : round == 1 ? 5 : 6 + $urandom_range(52);
    what = $sformatf("scrambler-state word %0d bits off on lane %0d", bits, lane);
    clear_both();
    phy_ab.add_edit(lane, phy_ab.EditScrambler, 1, bits, 0);
    wait_edits(0, 3);
    repeat (4 * metaframe_cycles()) @(posedge clk);
    $display("fault: %s", what);

    // a loaded wrong state garbles the rest of that metaframe on the lane
    if (bits <= 4) begin
      expect_exact(1, AZD_CNT_CRC24, 0, what);
      expect_exact(0, AZD_CNT_REPLAY, 0, what);
    end else begin
      expect_some(1, AZD_CNT_CRC24, what);
      expect_some(0, AZD_CNT_REPLAY, what);
    end
    expect_exact(0, AZD_CNT_CRC24, 0, what);
    expect_exact(0, AZD_CNT_CRC32, 0, what);
    expect_exact(1, AZD_CNT_CRC32, 1, what);
    expect_exact(1, AZD_CNT_RETRAIN, 0, what);
    expect_clean_lanes(what);
    expect_status(1, AZD_REG_LINK_STATUS, 1 << RxMap8Bit, 0, what);
    expect_status(1, AZD_REG_LANE_STATUS, 32'hFFFF, 32'hFFFF, what);
  end
  fault_finish(300000);
endtask

// diagnostic CRC32 errors: counted, fields ignored, the map unchanged
task automatic test_crc32_errors();
  int count;
  int lane;
  fault_bring_up(1);
  count = 4 + $urandom_range(4);
  for (int i = 0; i < count; i++)
    for (int d = 0; d < 2; d++) begin
      lane = $urandom_range(Lanes - 1);
      if (d == 0) phy_ab.add_edit(lane, phy_ab.EditCrc32, 0, $urandom_range(31), 0);
      else phy_ba.add_edit(lane, phy_ba.EditCrc32, 0, $urandom_range(31), 0);
      wait_edits(d, 3);
    end
  repeat (2 * metaframe_cycles()) @(posedge clk);
  $display("fault: %0d diagnostic words with a CRC32 error each way, one lane per metaframe",
           count);
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_CRC32, count, "diagnostic CRC32 errors");
    expect_exact(s, AZD_CNT_CRC24, 0, "diagnostic CRC32 errors");
    expect_exact(s, AZD_CNT_REPLAY, 0, "diagnostic CRC32 errors");
    expect_exact(s, AZD_CNT_RETRAIN, 0, "diagnostic CRC32 errors");
    expect_status(s, AZD_REG_LANE_STATUS, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                  "lane health after CRC32 errors");
    expect_status(s, AZD_REG_LINK_STATUS, 3 << TxMap8Bit, 0, "16-lane map after CRC32 errors");
  end
  expect_clean_lanes("diagnostic CRC32 errors");

  // every lane of one row fails, so that row's fields are ignored
  clear_both();
  edit_window(0);
  for (int l = 0; l < Lanes; l++) phy_ab.add_edit(l, phy_ab.EditCrc32, 0, $urandom_range(31), 0);
  wait_edits(0, 3);
  repeat (2 * metaframe_cycles()) @(posedge clk);
  expect_counter(1, AZD_CNT_CRC32, 1, Lanes, "CRC32 error on every lane of one row");
  expect_status(1, AZD_REG_LINK_STATUS, LinkStateMask, StateUp, "CRC32 error on every lane");
  expect_clean_lanes("CRC32 error on every lane");
  fault_finish(300000);
endtask

// phy_rx_lock falls on one lane and returns, each way
task automatic test_phy_lock_drop();
  int lane;
  int length;
  fault_bring_up(0);
  for (int d = 0; d < 2; d++) begin
    clear_both();
    lane = $urandom_range(Lanes - 1);
    length = 64 + $urandom_range(1000);
    $display("fault: phy_rx_lock low for %0d cycles on lane %0d of %s at cycle %0d", length, lane,
             d == 0 ? "a to b" : "b to a", cycle);
    if (d == 0) phy_ab.drop_lock(lane, length);
    else phy_ba.drop_lock(lane, length);
    wait_state(1 - d, 1 << RxMap8Bit, 1 << RxMap8Bit, 8 * metaframe_cycles(), "phy_rx_lock drop");
    wait_both_up(20 * metaframe_cycles(), "phy_rx_lock drop");
    repeat (3 * metaframe_cycles()) @(posedge clk);
    expect_exact(1 - d, AZD_CNT_PHY_LOCK_LOSS, 1, "phy_rx_lock drop");
    expect_exact(1 - d, AZD_CNT_DEGRADE, 1, "phy_rx_lock drop");
    expect_exact(1 - d, AZD_CNT_RETRAIN, 0, "phy_rx_lock drop");
    expect_exact(d, AZD_CNT_PHY_LOCK_LOSS, 0, "phy_rx_lock drop, other way");
    expect_interrupt(1 - d, AZD_INT_DEGRADE, 1, "phy_rx_lock drop");
    wait_lane_lock(1 - d, lane, 20 * metaframe_cycles(), "phy_rx_lock drop");
  end
  fault_finish(300000);
endtask

// a lane sticks while a replay is running
task automatic test_lane_stuck_replay();
  bit [31:0] replays;
  int lane;
  int stuck;
  longint unsigned start;
  fault_bring_up(0);
  lane = $urandom_range(Lanes - 1);
  phy_ab.burst_error(lane, 8 + $urandom_range(40));
  start = cycle;
  do begin
    counter_read(0, AZD_CNT_REPLAY, replays);
    if (cycle - start > 4000) fail_now("error burst started no replay within 4000 cycles");
  end while (replays == 0);
  repeat ($urandom_range(40)) @(posedge clk);
  stuck = $urandom_range(Lanes - 1);
  $display("fault: replay started by cycle %0d, lane %0d of a to b stuck at cycle %0d", cycle,
           stuck, cycle);
  phy_ab.stick(stuck, $urandom_range(1));
  wait_state(1, 1 << RxMap8Bit, 1 << RxMap8Bit, 8 * metaframe_cycles(), "lane stuck in a replay");
  wait_both_up(20 * metaframe_cycles(), "lane stuck in a replay");
  repeat (4 * metaframe_cycles()) @(posedge clk);
  expect_exact(1, AZD_CNT_DEGRADE, 1, "lane stuck in a replay");
  expect_some(1, AZD_CNT_BLOCK_LOCK_LOSS, "lane stuck in a replay");
  expect_some(0, AZD_CNT_REPLAY, "lane stuck in a replay");
  expect_interrupt(1, AZD_INT_DEGRADE, 1, "lane stuck in a replay");
  fault_finish(300000);
endtask

// a second lane fails in the 8-lane map, then too many lanes fail and the link reports LINK_FAIL
task automatic test_second_lane_fail();
  bit [15:0] health;
  bit [15:0] map;
  int first;
  int second;
  int lane;
  fault_bring_up(0);

  first = $urandom_range(Lanes - 1);
  $display("fault: lane %0d of a to b stuck at cycle %0d", first, cycle);
  phy_ab.stick(first, 1);
  wait_state(1, 1 << RxMap8Bit, 1 << RxMap8Bit, 8 * metaframe_cycles(), "first lane");
  wait_both_up(20 * metaframe_cycles(), "first lane");
  repeat (2 * metaframe_cycles()) @(posedge clk);
  expect_exact(1, AZD_CNT_DEGRADE, 1, "first lane fails");
  expect_exact(1, AZD_CNT_RETRAIN, 0, "first lane fails");

  health = 16'hFFFF;
  health[first] = 0;
  map = map8_of(health);
  second = pick_lane(map);
  $display("fault: lane %0d of the 8-lane map %h stuck at cycle %0d", second, map, cycle);
  phy_ab.stick(second, 0);
  wait_counter(1, AZD_CNT_RETRAIN, 1, 8 * metaframe_cycles(), "second lane");
  wait_both_up(40 * metaframe_cycles(), "second lane");
  repeat (2 * metaframe_cycles()) @(posedge clk);
  expect_exact(1, AZD_CNT_RETRAIN, 1, "second lane fails in the 8-lane map");
  expect_interrupt(1, AZD_INT_RETRAIN, 1, "second lane fails in the 8-lane map");
  expect_interrupt(1, AZD_INT_LINK_FAIL, 0, "second lane fails in the 8-lane map");
  expect_status(1, AZD_REG_LINK_STATUS, 1 << RxMap8Bit, 1 << RxMap8Bit,
                "8-lane map of the healthy lanes");

  // seven more lanes leave seven healthy, with the tunnel idle so that no transaction ends in SLVERR
  if (tunnel) tunnel_stop(40000);
  health[second] = 0;
  for (int i = 0; i < 7; i++) begin
    lane = pick_lane(health);
    health[lane] = 0;
    phy_ab.stick(lane, i % 2);
  end
  $display("fault: only lanes %h of a to b healthy from cycle %0d", health, cycle);
  wait_state(1, 1 << LinkFailBit, 1 << LinkFailBit, 40 * metaframe_cycles(), "LINK_FAIL");
  expect_interrupt(1, AZD_INT_LINK_FAIL, 1, "fewer than eight healthy lanes");
  repeat (4 * metaframe_cycles()) @(posedge clk);

  // repaired lanes bring the link back
  for (int l = 0; l < Lanes; l++) phy_ab.unstick(l);
  $display("fault: every lane of a to b repaired at cycle %0d", cycle);
  wait_state(1, 1 << LinkFailBit, 0, 40 * metaframe_cycles(), "LINK_FAIL left");
  wait_both_up(60 * metaframe_cycles(), "lanes repaired");
  if (tunnel) begin
    tunnel_run = 1;
    fork
      tunnel_load(0);
      tunnel_load(1);
    join_none
  end
  fault_finish(400000);
endtask

// a failed lane repaired, then a requested retrain returns to 16 lanes without loss
task automatic test_widen_after_repair();
  int lane;
  fault_bring_up(0);
  lane = $urandom_range(Lanes - 1);
  phy_ab.stick(lane, $urandom_range(1));
  wait_state(1, 1 << RxMap8Bit, 1 << RxMap8Bit, 8 * metaframe_cycles(), "lane stuck");
  wait_both_up(20 * metaframe_cycles(), "lane stuck");
  repeat (2 * metaframe_cycles()) @(posedge clk);
  phy_ab.unstick(lane);
  $display("fault: lane %0d of a to b stuck, then repaired at cycle %0d", lane, cycle);
  repeat (6 * metaframe_cycles()) @(posedge clk);
  expect_status(1, AZD_REG_LANE_STATUS, 32'hFFFF, 32'hFFFF, "repaired lane healthy");
  expect_status(1, AZD_REG_LINK_STATUS, 1 << RxMap8Bit, 1 << RxMap8Bit,
                "no widening without a requested retrain");
  clear_both();
  reg_write(1, AZD_REG_CTRL, CtrlDefault | (1 << AZD_CTRL_RETRAIN));
  wait_state(1, 1 << RxMap8Bit, 0, 40 * metaframe_cycles(), "requested retrain");
  wait_both_up(40 * metaframe_cycles(), "requested retrain");
  wait_state(0, 1 << TxMap8Bit, 0, 10 * metaframe_cycles(), "far transmitter widens");
  expect_exact(1, AZD_CNT_RETRAIN, 1, "requested retrain");
  expect_interrupt(1, AZD_INT_RETRAIN, 1, "requested retrain");
  expect_exact(1, AZD_CNT_DEGRADE, 0, "requested retrain");
  repeat (4 * metaframe_cycles()) @(posedge clk);
  fault_finish(300000);
endtask

// every payload word of a to b damaged: eight failed attempts force a retrain, then a lane fails
// while the retrain runs
task automatic test_eight_failures();
  bit [31:0] status;
  bit [31:0] replays;
  int lane;
  fault_bring_up(1);
  clear_both();
  for (int l = 0; l < Lanes; l++) phy_ab.damage[l] = 1;
  $display("fault: every payload word of a to b damaged from cycle %0d", cycle);
  wait_counter(1, AZD_CNT_RETRAIN, 1, 40 * metaframe_cycles(), "eight failed attempts");
  for (int l = 0; l < Lanes; l++) phy_ab.damage[l] = 0;
  lane = $urandom_range(Lanes - 1);
  phy_ab.stick(lane, 1);
  $display("fault: retrain seen at cycle %0d, lane %0d stuck during it", cycle, lane);
  wait_both_up(60 * metaframe_cycles(), "retrain after eight attempts");
  repeat (4 * metaframe_cycles()) @(posedge clk);
  counter_read(0, AZD_CNT_REPLAY, replays);
  $display("side a answered %0d retry requests", replays);
  expect_exact(1, AZD_CNT_RETRAIN, 1, "eight failed attempts");
  expect_interrupt(1, AZD_INT_RETRAIN, 1, "eight failed attempts");
  expect_counter(0, AZD_CNT_REPLAY, 8, 64'hFFFF_FFFF, "eight failed attempts");
  expect_status(1, AZD_REG_LINK_STATUS, 1 << RxMap8Bit, 1 << RxMap8Bit,
                "8-lane map after a lane failed in the retrain");
  fault_finish(300000);
endtask

// skew of exactly the deskew window, held and moved to another lane across retrains
task automatic test_retrain_skew32();
  int zero_lane;
  int full_lane;
  int moved;
  zero_lane = $urandom_range(Lanes - 1);
  full_lane = (zero_lane + 1 + $urandom_range(Lanes - 2)) % Lanes;
  phy_ab.set_skew(full_lane, AZD_DESKEW_MAX_SKEW);
  phy_ba.set_skew(zero_lane, AZD_DESKEW_MAX_SKEW);
  fault_bring_up(0);
  $display("skew: %0d blocks on lane %0d a to b and lane %0d b to a", AZD_DESKEW_MAX_SKEW,
           full_lane, zero_lane);
  for (int round = 0; round < 2; round++) begin
    clear_both();
    reg_write(1, AZD_REG_CTRL, CtrlDefault | (1 << AZD_CTRL_RETRAIN));
    if (round == 1) begin
      moved = (full_lane + 1 + $urandom_range(Lanes - 2)) % Lanes;
      phy_ab.set_skew(full_lane, 0);
      phy_ab.set_skew(moved, AZD_DESKEW_MAX_SKEW);
      $display("skew: moved to lane %0d a to b during the retrain", moved);
    end
    wait_counter(1, AZD_CNT_RETRAIN, 1, 4 * metaframe_cycles(), "requested retrain");
    wait_both_up(60 * metaframe_cycles(), "retrain with skew 32");
    repeat (4 * metaframe_cycles()) @(posedge clk);
    expect_status(1, AZD_REG_LINK_STATUS, 1 << RxMap8Bit, 0, "16 lanes after a retrain at skew 32");
    expect_exact(1, AZD_CNT_DEGRADE, 0, "retrain at skew 32");
  end
  fault_finish(300000);
endtask

// whole rows lost or repeated on every lane without a bit error must each force a replay
task automatic test_row_slip();
  bit [31:0] replays_before[2];
  bit [31:0] replays_after[2];
  int position;
  int gap;
  int direction;
  int detected;
  int slips;
  string action;
  fault_bring_up(1);
  slips = 8;
  detected = 0;
  for (int i = 0; i < slips; i++) begin
    direction = i % 2;
    counter_read(direction, AZD_CNT_REPLAY, replays_before[direction]);
    position = 3 + $urandom_range(mf_len - 40);
    gap = 1 + $urandom_range(30);
    edit_window(direction);
    if (direction == 0) begin
      if (i % 4 < 2) phy_ab.row_drop(position, gap);
      else phy_ab.row_repeat(position, gap);
    end else begin
      if (i % 4 < 2) phy_ba.row_drop(position, gap);
      else phy_ba.row_repeat(position, gap);
    end
    wait_edits(direction, 3);
    repeat (3000) @(posedge clk);
    wait_both_up(20 * metaframe_cycles(), "row slip");
    counter_read(direction, AZD_CNT_REPLAY, replays_after[direction]);
    action = i % 4 < 2 ? "dropped" : "repeated";
    $display("fault: row %0d %s and row %0d made good on %s, %0d replays", position, action,
             position + gap, direction == 0 ? "a to b" : "b to a",
             replays_after[direction] - replays_before[direction]);
    if (replays_after[direction] != replays_before[direction]) detected++;
  end
  $display("row slips: %0d of %0d answered by a replay", detected, slips);
  if (detected != slips)
    tb_error($sformatf("%0d of %0d row slips forced no replay", slips - detected, slips));
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_CRC32, 0, "row slips");
    expect_exact(s, AZD_CNT_FRAMING, 0, "row slips");
  end
  expect_clean_lanes("row slips");
  fault_finish(300000);
endtask

// one sink stalled for the whole test and error bursts both ways; the other channels of its slice
// keep their throughput against the other slice of the same run
task automatic test_stalled_sink_replay();
  int stalled_channel;
  int slice;
  int lane;
  longint unsigned start;
  longint unsigned bytes[2];
  real per_channel_stalled;
  real per_channel_free;
  real ratio;
  stalled_channel = $urandom_range(AZD_PKT_CHANNELS - 1);
  slice = stalled_channel % 2;
  fault_stalled = '0;
  fault_stalled[stalled_channel] = 1;
  fault_feed_low = 64;
  fault_feed_high = 1518;
  stall_channels(1, fault_stalled);
  fault_bring_up(0);
  repeat (4 * metaframe_cycles()) @(posedge clk);
  side_b.sink0.window_bytes = 0;
  side_b.sink1.window_bytes = 0;
  start = cycle;
  while (cycle - start < 60 * metaframe_cycles()) begin
    repeat (400 + $urandom_range(800)) @(posedge clk);
    lane = $urandom_range(Lanes - 1);
    if ($urandom_range(1)) phy_ab.burst_error(lane, 8 + $urandom_range(56));
    else phy_ba.burst_error(lane, 8 + $urandom_range(56));
  end
  bytes[0] = side_b.sink0.window_bytes;
  bytes[1] = side_b.sink1.window_bytes;
  per_channel_stalled = real'(bytes[slice]) / real'(AZD_SLICE_CHANNELS - 1);
  per_channel_free = real'(bytes[1-slice]) / real'(AZD_SLICE_CHANNELS);
  ratio = per_channel_stalled / per_channel_free;
  $display(
      "FIGURE stalled sink: the 31 other channels of slice %0d carry %0.1f%% of the per-channel rate of slice %0d, channel %0d stalled at side b for the whole test, error bursts of 8 to 64 bits every 400 to 1200 cycles both ways, packets of 64 to 1518 bytes, %0d cycles, metaframe %0d, target 80%%, measured by make %s",
      slice, 100.0 * ratio, 1 - slice, stalled_channel, cycle - start, mf_len, make_target);
  if (ratio < 0.8)
    tb_error($sformatf("other channels of the stalled slice at %0.1f%% of the free slice", 100.0 * ratio));
  for (int s = 0; s < 2; s++) expect_some(s, AZD_CNT_REPLAY, "error bursts both ways");
  expect_exact(0, AZD_CNT_POOL_GUARD, 0, "stalled sink");
  expect_exact(1, AZD_CNT_POOL_GUARD, 0, "stalled sink");
  fault_finish(400000);
endtask

// random faults of every kind at random times and lanes under random traffic
localparam int MixKinds = 14;

function automatic string mix_name(int kind);
  case (kind)
    0: return "bit burst";
    1: return "framing";
    2: return "unknown form";
    3: return "inversion";
    4: return "CRC32";
    5: return "scrambler x2";
    6: return "skip insert";
    7: return "skip delete";
    8: return "row slip";
    9: return "phy lock drop";
    10: return "block slip";
    11: return "lane stuck";
    12: return "scrambler x3";
    default: return "retrain";
  endcase
endfunction

// diagnostic fields a side sends, from the lowest lane of its transmit monitor that has them
function automatic bit [AZD_DIAG_FIELDS_W-1:0] sent_fields(int side);
  for (int l = 0; l < Lanes; l++)
  if (side == 0 ? mon_ab.diag_fields_valid[l] : mon_ba.diag_fields_valid[l])
    return side == 0 ? mon_ab.diag_fields[l] : mon_ba.diag_fields[l];
  return '0;
endfunction

// the receiver of a direction parses a lane while it is up, the far side echoes its map request
// and the lane is in the map that its health field names
function automatic bit lane_parsed(int direction, int lane);
  bit [AZD_DIAG_FIELDS_W-1:0] rx_fields;
  bit [AZD_DIAG_FIELDS_W-1:0] tx_fields;
  rx_fields = sent_fields(1 - direction);
  tx_fields = sent_fields(direction);
  return rx_fields[AZD_DIAG_STATE_HI-AZD_DIAG_PEER_EPOCH_LO:AZD_DIAG_STATE_LO-AZD_DIAG_PEER_EPOCH_LO] == AZD_LSTATE_UP &&
      rx_fields[AZD_DIAG_MAP_REQ-AZD_DIAG_PEER_EPOCH_LO] == tx_fields[AZD_DIAG_MAP_ECHO-AZD_DIAG_PEER_EPOCH_LO] &&
      rx_fields[AZD_DIAG_HEALTH_LO-AZD_DIAG_PEER_EPOCH_LO+lane];
endfunction

// an unknown form that left the PHY intact counts when its lane was parsed over two metaframes
int unknown_parsed[2];
int unknown_lost[2];
task automatic watch_unknown(int direction);
  forever begin
    int lane;
    bit impaired;
    @(posedge clk);
    if (direction == 0 ? phy_ab.arrivals.size() == 0 : phy_ba.arrivals.size() == 0) continue;
    lane = direction == 0 ? phy_ab.arrivals[0].lane : phy_ba.arrivals[0].lane;
    impaired = direction == 0 ? phy_ab.arrivals[0].impaired : phy_ba.arrivals[0].impaired;
    if (direction == 0) void'(phy_ab.arrivals.pop_front());
    else void'(phy_ba.arrivals.pop_front());
    fork
      automatic int at_lane = lane;
      automatic bit parsed_at_arrival = !impaired && lane_parsed(direction, lane);
      begin
        repeat (2 * metaframe_cycles()) @(posedge clk);
        if (parsed_at_arrival && lane_parsed(direction, at_lane)) unknown_parsed[direction]++;
        else unknown_lost[direction]++;
      end
    join_none
  end
endtask

task automatic test_fault_mix();
  int counts[MixKinds];
  int kind;
  int lane;
  int direction;
  int stuck[2][Lanes];
  int stuck_total;
  longint unsigned start;
  bit [31:0] status;
  string text;
  fault_feed_low = 1;
  fault_feed_high = 1 + $urandom_range(2047);
  set_sinks(0, 700 + $urandom_range(300), $urandom_range(3), 50);
  set_sinks(1, 700 + $urandom_range(300), $urandom_range(3), 50);
  fault_bring_up(1);
  foreach (counts[k]) counts[k] = 0;
  unknown_parsed = '{0, 0};
  unknown_lost = '{0, 0};
  fork
    watch_unknown(0);
    watch_unknown(1);
  join_none
  for (int d = 0; d < 2; d++) for (int l = 0; l < Lanes; l++) stuck[d][l] = 0;
  start = cycle;
  while (cycle - start < 60 * metaframe_cycles()) begin
    repeat (200 + $urandom_range(1200)) @(posedge clk);
    direction = $urandom_range(1);
    lane = $urandom_range(Lanes - 1);
    kind = $urandom_range(MixKinds - 1);
    edit_window(direction);

    // a stuck lane is repaired after a while, so that the link keeps at least eight lanes
    stuck_total = 0;
    for (int l = 0; l < Lanes; l++) begin
      if (stuck[direction][l] > 0) begin
        stuck[direction][l]--;
        if (stuck[direction][l] == 0) begin
          if (direction == 0) phy_ab.unstick(l);
          else phy_ba.unstick(l);
        end
      end
      if (stuck[direction][l] > 0) stuck_total++;
    end
    if (kind == 11 && (stuck_total > 0 || stuck[direction][lane] > 0)) kind = 0;
    counts[kind]++;
    case (kind)
      0:
      if (direction == 0) phy_ab.burst_error(lane, 2 + $urandom_range(62));
      else phy_ba.burst_error(lane, 2 + $urandom_range(62));
      1, 2, 3, 4, 6, 7: begin
        int edit;
        edit = kind == 1 ? phy_ab.EditFraming : kind == 2 ? phy_ab.EditUnknown : kind == 3 ?
            phy_ab.EditInversion : kind == 4 ? phy_ab.EditCrc32 : kind == 6 ?
            phy_ab.EditSkipInsert : phy_ab.EditSkipDelete;
        if (direction == 0)
          phy_ab.add_edit(lane, edit, kind == 6 ? $urandom_range(mf_len - 1) : payload_position(),
                          kind == 3 ? ($urandom_range(1) ? AZD_FRM_DATA : AZD_FRM_CTRL) :
                              $urandom_range(31), kind == 2);
        else
          phy_ba.add_edit(lane, edit, kind == 6 ? $urandom_range(mf_len - 1) : payload_position(),
                          kind == 3 ? ($urandom_range(1) ? AZD_FRM_DATA : AZD_FRM_CTRL) :
                              $urandom_range(31), kind == 2);
      end
      5, 12:
      for (int i = 0; i < (kind == 5 ? 2 : 3); i++)
      if (direction == 0) phy_ab.add_edit(lane, phy_ab.EditScrambler, 1, 1 + $urandom_range(3), 0);
      else phy_ba.add_edit(lane, phy_ba.EditScrambler, 1, 1 + $urandom_range(3), 0);
      8:
      if (direction == 0) phy_ab.row_drop(3 + $urandom_range(mf_len - 40), 1 + $urandom_range(20));
      else phy_ba.row_repeat(3 + $urandom_range(mf_len - 40), 1 + $urandom_range(20));
      9:
      if (direction == 0) phy_ab.drop_lock(lane, 32 + $urandom_range(600));
      else phy_ba.drop_lock(lane, 32 + $urandom_range(600));
      10:
      if (direction == 0) phy_ab.slip_bits(lane, 1 + $urandom_range(66));
      else phy_ba.repeat_bits(lane, 1 + $urandom_range(66));
      11: begin
        stuck[direction][lane] = 2 + $urandom_range(4);
        if (direction == 0) phy_ab.stick(lane, $urandom_range(1));
        else phy_ba.stick(lane, $urandom_range(1));
      end
      default: reg_write(direction, AZD_REG_CTRL, CtrlDefault | (1 << AZD_CTRL_RETRAIN));
    endcase
  end

  // repair everything, widen again by a requested retrain and drain
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.unstick(l);
    phy_ba.unstick(l);
  end
  phy_ab.clear_edits();
  phy_ba.clear_edits();
  repeat (4 * metaframe_cycles()) @(posedge clk);
  wait_both_up(80 * metaframe_cycles(), "fault mix repaired");
  text = $sformatf("fault mix seed %0d over %0d cycles, faults drawn:", seed, cycle - start);
  for (int k = 0; k < MixKinds; k++) text = {text, $sformatf(" %s %0d,", mix_name(k), counts[k])};
  $display("%s", text);
  $display("fault mix edits applied a to b %p, b to a %p", phy_ab.edits_applied, phy_ba.edits_applied);
  for (int s = 0; s < 2; s++) begin
    reg_read(s, AZD_REG_LINK_STATUS, status);
    $display("side %0s LINK_STATUS %h after the faults", s == 0 ? "a" : "b", status);
  end

  // side 1 receives a to b and side 0 receives b to a; every receive error is counted
  if (phy_ab.edits_applied[phy_ab.EditFraming] > 0) expect_some(1, AZD_CNT_FRAMING, "fault mix");
  if (phy_ba.edits_applied[phy_ba.EditFraming] > 0) expect_some(0, AZD_CNT_FRAMING, "fault mix");
  if (phy_ab.edits_applied[phy_ab.EditCrc32] > 0) expect_some(1, AZD_CNT_CRC32, "fault mix");
  if (phy_ba.edits_applied[phy_ba.EditCrc32] > 0) expect_some(0, AZD_CNT_CRC32, "fault mix");

  // an unknown form on a stuck or unlocked lane, or outside the receive map, is never parsed
  $display("fault mix: unknown forms parsed a to b %0d, lost %0d, b to a %0d, lost %0d",
           unknown_parsed[0], unknown_lost[0], unknown_parsed[1], unknown_lost[1]);
  if (unknown_parsed[0] + unknown_lost[0] != phy_ab.edits_applied[phy_ab.EditUnknown] ||
      unknown_parsed[1] + unknown_lost[1] != phy_ba.edits_applied[phy_ba.EditUnknown])
    tb_error("fault mix: an applied unknown-form edit never left the PHY model");
  if (unknown_parsed[0] > 0) expect_some(1, AZD_CNT_UNKNOWN, "fault mix");
  if (unknown_parsed[1] > 0) expect_some(0, AZD_CNT_UNKNOWN, "fault mix");
  if (counts[0] + counts[1] + counts[2] + counts[3] + counts[8] > 0) begin
    bit [31:0] replays[2];
    counter_read(0, AZD_CNT_REPLAY, replays[0]);
    counter_read(1, AZD_CNT_REPLAY, replays[1]);
    $display("fault mix: %0d replays by a, %0d by b", replays[0], replays[1]);
    if (replays[0] + replays[1] == 0) tb_error("fault mix: beat errors injected and no replay counted");
  end
  fault_finish(400000);
endtask

// the requirement's soak: 1e-6 random errors per bit per lane with error bursts, skip insertion
// and deletion by the retimers, against an error-free window of the same run
task automatic test_soak();
  longint unsigned clean;
  longint unsigned noisy;
  longint unsigned clean_cycles;
  longint unsigned noisy_cycles;
  longint unsigned start;
  int lane;
  real ratio;
  mf_len = AZD_MF_LEN_DEFAULT;
  fault_feed_low = 64;
  fault_feed_high = 1518;
  fault_bring_up(0);
  sink_window_clear();
  start = cycle;
  repeat (soak_cycles / 5) @(posedge clk);
  clean = sink_bytes(0) + sink_bytes(1);
  clean_cycles = cycle - start;
  phy_ab.set_error_rate_all(1e-6);
  phy_ba.set_error_rate_all(1e-6);
  phy_ab.retimer_all(1, 100, 100);
  phy_ba.retimer_all(1, 100, 100);
  sink_window_clear();
  start = cycle;
  while (cycle - start < soak_cycles) begin
    repeat (5000 + $urandom_range(10000)) @(posedge clk);
    lane = $urandom_range(Lanes - 1);
    if ($urandom_range(1)) phy_ab.burst_error(lane, 2 + $urandom_range(62));
    else phy_ba.burst_error(lane, 2 + $urandom_range(62));
  end
  noisy = sink_bytes(0) + sink_bytes(1);
  noisy_cycles = cycle - start;
  phy_ab.retimer_all(1, 0, 0);
  phy_ba.retimer_all(1, 0, 0);
  ratio = (real'(noisy) / real'(noisy_cycles)) / (real'(clean) / real'(clean_cycles));
  $display(
      "FIGURE soak: goodput %0.2f%% of the error-free window, %0d cycles at 1e-6 errors per bit per lane both ways with error bursts and retimers adding and dropping skip words, %0d bit errors, error-free window %0d cycles, packets of 64 to 1518 bytes, metaframe %0d, target 80%%, measured by make %s",
      100.0 * ratio, noisy_cycles, phy_ab.total_flips() + phy_ba.total_flips(), clean_cycles,
      mf_len, make_target);
  if (ratio < 0.8) tb_error("soak goodput below 80% of the error-free window");
  fault_finish(400000);
endtask

// testbench self-test: each PHY edit as the receive monitor sees it on the reference stream
task automatic test_selftest_phy_edits();
  int crc32_before;
  int framing_before;
  int mismatch_before;
  int skips_before;
  int lane;
  internal_checks_required = 0;
  error_free = 0;
  side_a.port_checks = 0;
  side_b.port_checks = 0;
  #1;
  rst_n_a = 0;
  rst_n_b = 0;
  gen.mf_len = mf_len;
  mon_ab.mf_len = mf_len;
  mon_rx_b.mf_len = mf_len;
  dec_ab.burst_min_enable = 0;
  dec_ab.burst_short_words = 0;
  phy_ab.retimer_all(1, 0, 0);
  phy_ab.track = 1;
  gen_active = 1;
  repeat (10 * metaframe_cycles()) @(posedge clk);
  for (int l = 0; l < Lanes; l++)
    if (!mon_rx_b.mf_locked[l]) fail_now($sformatf("receive monitor lane %0d not locked", l));

  // row slips, skip words and a repaired unknown form leave every lane clean
  crc32_before = 0;
  mismatch_before = 0;
  skips_before = 0;
  for (int l = 0; l < Lanes; l++) begin
    crc32_before += mon_rx_b.crc32_errors[l] + mon_rx_b.framing_errors[l] + mon_rx_b.mf_losses[l] +
        mon_rx_b.lock_losses[l];
    mismatch_before += mon_rx_b.scrambler_mismatches[l];
    skips_before += mon_rx_b.skips[l];
  end
  edit_window(0);
  phy_ab.row_drop(10, 5);
  wait_edits(0, 3);
  edit_window(0);
  phy_ab.row_repeat(mf_len - 40, 20);
  wait_edits(0, 3);
  edit_window(0);
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.add_edit(l, phy_ab.EditSkipInsert, l % 3 == 0 ? 0 : l % 3 == 1 ? mf_len - 1 : payload_position(), 0, 0);
    phy_ab.add_edit(l, phy_ab.EditUnknown, payload_position(), l, 1);
  end
  phy_ab.add_edit(3, phy_ab.EditSkipDelete, 0, 0, 0);
  wait_edits(0, 6);
  repeat (3 * metaframe_cycles()) @(posedge clk);
  framing_before = 0;
  for (int l = 0; l < Lanes; l++)
    framing_before += mon_rx_b.crc32_errors[l] + mon_rx_b.framing_errors[l] + mon_rx_b.mf_losses[l] +
        mon_rx_b.lock_losses[l];
  if (framing_before != crc32_before)
    fail_now($sformatf("row slips, skip edits and unknown forms left %0d lane errors",
                       framing_before - crc32_before));
  for (int l = 0; l < Lanes; l++) skips_before -= mon_rx_b.skips[l];
  if (phy_ab.edits_applied[phy_ab.EditDrop] != 2 * Lanes || phy_ab.edits_applied[phy_ab.EditRepeat] != 2 * Lanes ||
      phy_ab.edits_applied[phy_ab.EditUnknown] != Lanes)
    fail_now("row slip or unknown-form edits not applied on every lane");
  $display("self-test: row slips, %0d skip words and unknown forms clean on the lanes",
           -skips_before);

  // damaging edits are each seen once on their lane
  lane = $urandom_range(Lanes - 1);
  crc32_before = mon_rx_b.crc32_errors[lane];
  framing_before = mon_rx_b.framing_errors[lane];
  mismatch_before = mon_rx_b.scrambler_mismatches[lane];
  phy_ab.add_edit(lane, phy_ab.EditCrc32, 0, 5, 0);
  wait_edits(0, 3);
  phy_ab.add_edit(lane, phy_ab.EditFraming, payload_position(), 1, 0);
  wait_edits(0, 6);
  phy_ab.add_edit(lane, phy_ab.EditInversion, payload_position(), AZD_FRM_DATA, 0);
  wait_edits(0, 6);
  repeat (2 * metaframe_cycles()) @(posedge clk);

  // the monitor reports a bad header twice, as an invalid header and as bad data framing
  if (mon_rx_b.crc32_errors[lane] - crc32_before != 2 || mon_rx_b.framing_errors[lane] - framing_before != 2)
    fail_now($sformatf(
             "lane %0d: %0d CRC32 errors (2 expected), %0d framing reports (2)",
             lane,
             mon_rx_b.crc32_errors[lane] - crc32_before,
             mon_rx_b.framing_errors[lane] - framing_before
             ));

  // the monitor loads every scrambler-state word, so it reports the damaged word and the next one
  phy_ab.add_edit(lane, phy_ab.EditScrambler, 1, 2, 0);
  wait_edits(0, 3);
  repeat (2 * metaframe_cycles()) @(posedge clk);
  if (mon_rx_b.scrambler_mismatches[lane] - mismatch_before == 0)
    fail_now($sformatf("lane %0d: damaged scrambler-state word not seen", lane));
  $display("self-test: CRC32, framing, scrambler-state and inversion edits seen on lane %0d", lane);
  gen_active = 0;
  finish_test();
endtask

function automatic bit fault_selected();
  return selected("selftest_phy_edits") || selected("top_block_slip") || selected("top_skip_retimer") ||
      selected("top_framing_errors") || selected("top_scrambler_bad") ||
      selected("top_scrambler_far") ||
      selected("top_crc32_errors") || selected("top_phy_lock_drop") ||
      selected("top_lane_stuck_replay") || selected("top_second_lane_fail") ||
      selected("top_widen_after_repair") || selected("top_eight_failures") ||
      selected("top_retrain_skew32") || selected("top_row_slip") ||
      selected("top_stalled_sink_replay") || selected("top_fault_mix") || selected("top_soak");
endfunction

initial if (selected("selftest_phy_edits")) test_selftest_phy_edits();
initial if (selected("top_block_slip")) test_block_slip();
initial if (selected("top_skip_retimer")) test_skip_retimer();
initial if (selected("top_framing_errors")) test_framing_errors();
initial if (selected("top_scrambler_bad")) test_scrambler_bad();
initial if (selected("top_scrambler_far")) test_scrambler_far();
initial if (selected("top_crc32_errors")) test_crc32_errors();
initial if (selected("top_phy_lock_drop")) test_phy_lock_drop();
initial if (selected("top_lane_stuck_replay")) test_lane_stuck_replay();
initial if (selected("top_second_lane_fail")) test_second_lane_fail();
initial if (selected("top_widen_after_repair")) test_widen_after_repair();
initial if (selected("top_eight_failures")) test_eight_failures();
initial if (selected("top_retrain_skew32")) test_retrain_skew32();
initial if (selected("top_row_slip")) test_row_slip();
initial if (selected("top_stalled_sink_replay")) test_stalled_sink_replay();
initial if (selected("top_fault_mix")) test_fault_mix();
initial if (selected("top_soak")) test_soak();
