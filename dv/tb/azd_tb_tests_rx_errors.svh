// FRAMING counts every block with framing bits 00 or 11 on a block-locked lane, and the words out
// of place in a beat count UNKNOWN once per beat

// framing bits of the block at one metaframe position set on the given lanes of a direction, all
// in the same row; the receiving side must count `expected` blocks and the other side none
task automatic framing_step(int direction, int lanes[$], int position, int expected, string what);
  bit [31:0] value;
  clear_both();
  edit_window(direction);
  foreach (lanes[i])
    if (direction == 0)
      phy_ab.add_edit(lanes[i], phy_ab.EditHeader, position, $urandom_range(1), 1);
    else phy_ba.add_edit(lanes[i], phy_ba.EditHeader, position, $urandom_range(1), 1);
  wait_edits(direction, 4);
  repeat (metaframe_cycles() + 400) @(posedge clk);
  $display("framing count: %s, %0d lanes of %s at position %0d from cycle %0d", what, lanes.size(),
           direction == 0 ? "a to b" : "b to a", position, cycle);
  expect_exact(1 - direction, AZD_CNT_FRAMING, expected, what);
  expect_exact(direction, AZD_CNT_FRAMING, 0, {what, ", other direction"});
  expect_exact(1 - direction, AZD_CNT_BLOCK_LOCK_LOSS, 0, what);
  expect_exact(1 - direction, AZD_CNT_MF_LOCK_LOSS, 0, what);
  if (expected > 0) expect_interrupt(1 - direction, AZD_INT_COUNTER, 1, what);
endtask

// distinct lanes of the build, `count` of them, from the lanes given
function automatic void pick_lanes(int count, int from[$], ref int lanes[$]);
  lanes.delete();
  from.shuffle();
  for (int i = 0; i < count && i < from.size(); i++) lanes.push_back(from[i]);
endfunction

// the framing words, several lanes in one row, a payload row, and a skip block damaged in its
// framing bits alone, which is removed as a skip
task automatic framing_steps_all_lanes(int direction);
  int all  [$];
  int lanes[$];
  for (int l = 0; l < Lanes; l++) all.push_back(l);
  pick_lanes(1, all, lanes);
  framing_step(direction, lanes, 0, 1, "sync word");
  pick_lanes(1, all, lanes);
  framing_step(direction, lanes, 1, 1, "scrambler-state word");
  pick_lanes(1, all, lanes);
  framing_step(direction, lanes, mf_len - 1, 1, "diagnostic word");
  pick_lanes(1, all, lanes);
  framing_step(direction, lanes, 2, 0, "skip word with its framing bits alone damaged");
  pick_lanes(5, all, lanes);
  framing_step(direction, lanes, 0, 5, "sync words of five lanes in one row");
  pick_lanes(3, all, lanes);
  framing_step(direction, lanes, 1, 3, "scrambler-state words of three lanes in one row");
  pick_lanes(Lanes, all, lanes);
  framing_step(direction, lanes, mf_len - 1, Lanes, "diagnostic words of every lane in one row");
  pick_lanes(4, all, lanes);
  framing_step(direction, lanes, payload_position(), 4, "payload words of four lanes in one row");
endtask

task automatic test_framing_count();
  int lane;
  int outside[$];
  int lanes[$];
  bit [31:0] status;
  fault_feed_low  = 1;
  fault_feed_high = 1518;
  fault_bring_up(1);
  for (int d = 0; d < 2; d++) framing_steps_all_lanes(d);

  // a lane outside the 8-lane map: one lane of a to b sticks, side b degrades, and once the lane
  // is back it keeps block lock outside the map until a requested retrain
  lane = $urandom_range(7);
  phy_ab.stick(lane, $urandom_range(1));
  wait_state(1, 1 << RxMap8Bit, 1 << RxMap8Bit, 8 * metaframe_cycles(),
             "degrade for the framing count");
  phy_ab.unstick(lane);
  wait_lane_lock(1, lane, 20 * metaframe_cycles(), "stuck lane back");
  wait_both_up(20 * metaframe_cycles(), "degraded link");
  repeat (2 * metaframe_cycles()) @(posedge clk);
  reg_read(1, AZD_REG_LINK_STATUS, status);
  if (!status[RxMap8Bit]) fail_now("side b left the 8-lane map before the framing count");
  // the map is the lowest eight healthy lanes, so lanes 9 to 15 and the repaired lane are outside
  outside.push_back(lane);
  for (int l = 9; l < Lanes; l++) outside.push_back(l);
  lanes.delete();
  lanes.push_back(lane);
  framing_step(0, lanes, 0, 1, "sync word of a lane outside the map");
  framing_step(0, lanes, payload_position(), 1, "payload word of a lane outside the map");
  pick_lanes(1, outside, lanes);
  framing_step(0, lanes, 1, 1, "scrambler-state word of a lane outside the map");
  pick_lanes(1, outside, lanes);
  framing_step(0, lanes, mf_len - 1, 1, "diagnostic word of a lane outside the map");
  pick_lanes(4, outside, lanes);
  lanes.push_back(lane == 0 ? 1 : 0);
  framing_step(0, lanes, payload_position(), 5,
               "payload words of four lanes outside the map and one inside, in one row");
  reg_read(1, AZD_REG_LINK_STATUS, status);
  if (!status[RxMap8Bit]) fail_now("side b left the 8-lane map during the framing count");

  // widen again for the drain
  reg_write(1, AZD_REG_CTRL, CtrlDefault | (1 << AZD_CTRL_RETRAIN));
  wait_both_up(80 * metaframe_cycles(), "widened after the framing count");
  fault_finish(300000);
endtask

// one beat fault of a kind on a direction; the receiving side counts UNKNOWN once
task automatic beat_fault_step(int direction, int kind, bit numbered, string what);
  int applied;
  longint unsigned start;
  clear_both();
  applied = direction == 0 ? phy_ab.beat_faults_applied : phy_ba.beat_faults_applied;
  if (direction == 0) phy_ab.beat_fault(kind, numbered);
  else phy_ba.beat_fault(kind, numbered);
  start = cycle;
  while ((direction == 0 ? phy_ab.beat_faults_applied : phy_ba.beat_faults_applied) == applied) begin
    if (cycle - start > 100 * metaframe_cycles())
      fail_now($sformatf(
               "no row of %s suited the beat fault '%s' within 100 metaframes",
               direction == 0 ? "a to b" : "b to a",
               what
               ));
    @(posedge clk);
  end
  $display("beat error count: %s on %s at row %0d, cycle %0d", what,
           direction == 0 ? "a to b" : "b to a",
           direction == 0 ? phy_ab.beat_fault_position : phy_ba.beat_fault_position, cycle);
  repeat (3000) @(posedge clk);
  expect_exact(1 - direction, AZD_CNT_UNKNOWN, 1, what);
  expect_exact(1 - direction, AZD_CNT_CRC24, 0, what);
  expect_exact(1 - direction, AZD_CNT_FRAMING, 0, what);
  expect_exact(1 - direction, AZD_CNT_SEQ_GAP, 0, what);
  expect_exact(direction, AZD_CNT_UNKNOWN, 0, {what, ", other direction"});
  expect_interrupt(1 - direction, AZD_INT_COUNTER, 1, what);
endtask

function automatic string beat_fault_name(int kind);
  case (kind)
    phy_ab.BeatFaultThirdBurst:
    return "an idle word after the second burst word turned into a burst word";
    phy_ab.BeatFaultIdleData:
    return "a burst word followed by data in its beat turned into an idle word";
    default: return "a burst word that ends its beat turned into an idle word";
  endcase
endfunction

// each kind of beat fault twice each way; short packets give beats with two burst words and idle
// padding
task automatic test_place_count(int first_kind, int last_kind);
  fault_feed_low  = 1;
  fault_feed_high = 200;
  fault_bring_up(1);
  for (int round = 0; round < 2; round++)
    for (int d = 0; d < 2; d++)
      for (int kind = first_kind; kind <= last_kind; kind++) begin
        beat_fault_step(d, kind, 1, beat_fault_name(kind));
        expect_some(d, AZD_CNT_REPLAY, beat_fault_name(kind));
        expect_exact(1 - d, AZD_CNT_RETRAIN, 0, beat_fault_name(kind));
      end
  expect_clean_lanes("beat errors");
  fault_finish(300000);
endtask

function automatic bit rx_errors_selected();
  return selected("top_framing_count") || selected("top_place_count") ||
      selected("top_place_at_end");
endfunction

initial if (selected("top_framing_count")) test_framing_count();
initial
  if (selected("top_place_count"))
    test_place_count(phy_ab.BeatFaultThirdBurst, phy_ab.BeatFaultIdleData);
initial
  if (selected("top_place_at_end"))
    test_place_count(phy_ab.BeatFaultIdleAtEnd, phy_ab.BeatFaultIdleAtEnd);
