// bursts that leave the packer of side b, followed per channel with the sizing rule, so that a test
// knows the packet and the data words left in the burst in progress
azd_pkt cut_sent[AZD_PKT_CHANNELS][$];
int cut_next[AZD_PKT_CHANNELS];
int cut_packet[AZD_PKT_CHANNELS];
int cut_done[AZD_PKT_CHANNELS];
bit cut_track = 0;
int cut_channel = -1;
int cut_left = 0;
int cut_errors = 0;
longint unsigned cut_last_beat = 0;

// the reset lands after the beat that leaves cut_target words in the burst in progress
bit cut_armed = 0;
bit cut_fire = 0;
int cut_target = 17;
int cut_target_channel = -1;
longint unsigned cut_reset_cycle = 0;

// the packer stops for the link drop of side b and resumes in the new epoch
localparam int CutGap = 200;
bit cut_halted = 0;
longint unsigned cut_halt_cycle = 0;
longint unsigned cut_resume_cycle = 0;
int cut_halt_channel = -1;
int cut_halt_left = 0;
int cut_halt_packet[AZD_PKT_CHANNELS];
int cut_halt_done[AZD_PKT_CHANNELS];
bit cut_resume_beat = 0;
bit cut_rest_dropped = 0;

function automatic void cut_fail(string what);
  cut_errors++;
  tb_error($sformatf("packer b cycle %0d: %s", cycle, what));
endfunction

function automatic int cut_burst_bytes(int left);
  int max_bytes;
  int min_bytes;
  max_bytes = 8 * AZD_BURST_MAX_DEFAULT;
  min_bytes = 8 * AZD_BURST_MIN_DEFAULT;
  if (left >= max_bytes + min_bytes) return max_bytes;
  if (left > max_bytes) return max_bytes - min_bytes;
  return left;
endfunction

function automatic void cut_send(int channel, int bytes);
  azd_pkt packet;
  packet = refm.make_packet(channel, bytes);
  cut_sent[channel].push_back(packet);
  push_packet(1, packet);
endfunction

function automatic void cut_word(bit [63:0] word, bit control);
  int channel;
  int size;
  azd_pkt packet;
  if (!control) begin
    if (cut_channel == -1) cut_fail("data word outside a burst");
    else if (cut_channel >= 0) begin
      if (cut_left == 0) cut_fail($sformatf("channel %0d burst longer than its packet allows", cut_channel));
      else cut_left--;
    end
    return;
  end

  // any control word closes the burst in progress; only the first beat of the new epoch may cut one
  if (cut_channel >= 0 && cut_left != 0) begin
    if (cut_resume_beat) cut_rest_dropped = 1;
    else cut_fail($sformatf("channel %0d burst closed with %0d data words missing", cut_channel, cut_left));
  end
  cut_channel = -1;
  if (!word[63] || !word[62]) return;
  channel = int'(word[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO]);
  if (channel >= AZD_PKT_CHANNELS) begin
    cut_channel = -2;
    return;
  end
  if (word[AZD_CW_SOP]) begin
    if (cut_packet[channel] >= 0)
      cut_fail($sformatf("channel %0d SOP inside packet %0d", channel, cut_packet[channel]));
    if (cut_next[channel] >= cut_sent[channel].size()) begin
      cut_fail($sformatf("channel %0d SOP with no packet sent", channel));
      return;
    end
    cut_packet[channel] = cut_next[channel]++;
    cut_done[channel] = 0;
  end else if (cut_packet[channel] < 0) begin
    cut_fail($sformatf("channel %0d burst without SOP outside a packet", channel));
    return;
  end
  packet = cut_sent[channel][cut_packet[channel]];
  size = cut_burst_bytes(packet.data.size() - cut_done[channel]);
  cut_done[channel] += size;
  cut_left = (size + 7) / 8;
  cut_channel = channel;
  if (cut_done[channel] >= packet.data.size()) cut_packet[channel] = -1;
endfunction

always @(posedge clk) begin
  if (cut_track && pk_valid[1] && side_b.dut_active) begin
    // a long pause after the reset of side a is the link drop of side b; its state then is the cut
    if (cut_reset_cycle != 0 && !cut_halted && cycle - cut_last_beat > CutGap) begin
      cut_halted = 1;
      cut_halt_cycle = cut_last_beat;
      cut_resume_cycle = cycle;
      cut_halt_channel = cut_channel;
      cut_halt_left = cut_left;
      for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
        cut_halt_packet[c] = cut_packet[c];
        cut_halt_done[c] = cut_done[c];
      end
      cut_resume_beat = 1;
    end
    for (int i = 0; i < AZD_BEAT_WORDS; i++) cut_word(pk_data[1][64*i+:64], pk_ctrl[1][i]);
    cut_resume_beat = 0;
    cut_last_beat = cycle;
    if (cut_armed && cut_channel >= 0 && cut_left == cut_target) begin
      cut_armed = 0;
      cut_fire = 1;
      cut_target_channel = cut_channel;
    end
  end
end

// the reset of side a lands in the cycle after that beat
bit cut_dec_restarted = 0;
always @(negedge clk) begin
  if (cut_fire) begin
    cut_fire = 0;
    rst_n_a = 0;
    mon_ab.request_restart();
    cut_reset_cycle = cycle;
  end

  // the packer decoder of side b forgets its bursts in the pause, since the new epoch may cut one
  if (cut_reset_cycle != 0 && !cut_dec_restarted && cycle - cut_last_beat > CutGap / 2) begin
    cut_dec_restarted = 1;
    dec_pk_b.restart();
  end
end

task automatic cut_feed(int depth);
  while (!feeder_stop) begin
    if (queued(1) < depth) cut_send($urandom_range(AZD_PKT_CHANNELS - 1), size_uniform(1000, 3000));
    @(posedge clk);
  end
endtask

// a register write in the first cycles after the reset of side a
task automatic repair_write_now(bit [11:0] address, bit [31:0] value);
  bit [31:0] rdata;
  bit slverr;
  side_a.apb.access_now(1, address, value, rdata, slverr);
  if (slverr) fail_now($sformatf("side a PSLVERR on the write of %h to %h after its reset", value, address));
endtask

// side a is reset while the packer of side b is inside a burst. Side b flushes at the new epoch; the
// rest of its cut burst never reaches side a, the later bursts of each packet it had started arrive
// without SOP and form exactly one flagged packet, and every packet it had not started arrives whole
task automatic test_reset_midburst();
  int fragments;
  int matched;
  int index;
  bit found;
  bit [31:0] value;
  bit [31:0] retrain_a;
  bit [31:0] retrain_b;
  longint unsigned up_at;
  longint unsigned delivered;
  azd_pkt packet;
  azd_pkt expected[$];
  void'($value$plusargs("cut_words=%d", cut_target));
  if (cut_target < 1 || cut_target > AZD_BURST_MAX_DEFAULT)
    fail_now($sformatf("+cut_words=%0d outside 1 to %0d", cut_target, AZD_BURST_MAX_DEFAULT));
  for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
    cut_next[c] = 0;
    cut_packet[c] = -1;
    cut_done[c] = 0;
  end
  if (mf_len != 256) fail_now($sformatf("the test needs a metaframe of 256 blocks, not %0d", mf_len));
  power_on();
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;
  refm.log_flagged = 1;
  cut_track = 1;
  feeder_stop = 0;
  fork
    cut_feed(32);
  join_none
  repeat (2 * metaframe_cycles() + $urandom_range(500)) @(posedge clk);

  cut_armed = 1;
  index = 0;
  while (cut_reset_cycle == 0) begin
    if (index++ > 5000)
      fail_now($sformatf("no beat of side b's packer left %0d words in a burst within 5000 cycles",
                         cut_target));
    @(posedge clk);
  end
  $display("reset: side a reset at cycle %0d, side b's packer inside a burst of channel %0d with %0d data words to send",
           cut_reset_cycle, cut_target_channel, cut_target);
  repeat (10) @(posedge clk);
  reset_release(0);

  // software on side a in its first cycles after reset
  @(posedge clk);
  repair_write_now(AZD_REG_CTRL, CtrlDefault & ~(1 << AZD_CTRL_LINK_EN));
  repair_write_now(AZD_REG_METAFRAME, mf_len);
  repair_write_now(AZD_REG_CTRL, CtrlDefault);

  index = 0;
  while (!cut_halted) begin
    if (index++ > 40 * metaframe_cycles()) fail_now("side b's packer never paused for the link drop");
    @(posedge clk);
  end
  if (cut_halt_channel < 0 || cut_halt_left == 0)
    fail_now($sformatf("side b's packer paused at cycle %0d outside a burst, so no burst was cut",
                       cut_halt_cycle));
  $display("reset: side b's packer paused at cycle %0d with %0d data words of a channel %0d burst to send, resumed at cycle %0d",
           cut_halt_cycle, cut_halt_left, cut_halt_channel, cut_resume_cycle);

  // what side a may lose: packets started by the packer before the pause
  fragments = 0;
  for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
    for (int k = 0; k < cut_next[c] && k < cut_sent[c].size(); k++) cut_sent[c][k].lossable = 1;
    if (cut_halt_packet[c] >= 0) begin
      packet = new(0, c);
      for (int i = cut_halt_done[c]; i < cut_sent[c][cut_halt_packet[c]].data.size(); i++)
        packet.data.push_back(cut_sent[c][cut_halt_packet[c]].data[i]);
      expected.push_back(packet);
      fragments++;
    end
  end
  $display("reset: %0d packets in progress at the pause, each expected as one flagged packet of its later bursts",
           fragments);

  wait_both_up(60 * metaframe_cycles() + 30000, "after the reset of side a");
  up_at = cycle;
  delivered = side_a.sink0.packets + side_a.sink1.packets;
  while (side_a.sink0.packets + side_a.sink1.packets < delivered + 4) begin
    if (cycle - up_at > 30000) begin
      counter_read(0, AZD_CNT_RETRAIN, retrain_a);
      counter_read(1, AZD_CNT_RETRAIN, retrain_b);
      reg_read(0, AZD_REG_LINK_STATUS, value);
      dump_state();
      fail_now($sformatf("%0d packets reached side a in 30000 cycles after the exchange, RETRAIN a %0d b %0d, side a LINK_STATUS %h",
                         side_a.sink0.packets + side_a.sink1.packets - delivered, retrain_a,
                         retrain_b, value));
    end
    @(posedge clk);
  end
  $display("reset: traffic to side a resumed %0d cycles after both sides were up", cycle - up_at);
  repeat (4 * metaframe_cycles()) @(posedge clk);
  feeder_stop = 1;
  drain(200000);

  // every flagged packet is the rest of a packet in progress at the pause
  matched = 0;
  for (int i = 0; i < refm.flagged_log[1].size(); i++) begin
    packet = refm.flagged_log[1][i];
    found = 0;
    foreach (expected[k])
    if (!found && expected[k] != null && expected[k].channel == packet.channel &&
        refm.same(expected[k], packet)) begin
      found = 1;
      expected[k] = null;
      matched++;
    end
    if (!found)
      tb_error($sformatf("flagged packet of %0d bytes on channel %0d is not the later bursts of a packet cut by the reset",
                         packet.data.size(), packet.channel));
  end
  foreach (expected[k])
  if (expected[k] != null)
    tb_error($sformatf("channel %0d: the last %0d bytes of a packet in progress at the pause never arrived flagged",
                       expected[k].channel, expected[k].data.size()));
  $display("reset: %0d of %0d flagged packets as expected, the cut burst's rest %0s by side b", matched,
           fragments, cut_rest_dropped ? "dropped" : "sent");

  counter_read(0, AZD_CNT_RETRAIN, retrain_a);
  counter_read(1, AZD_CNT_RETRAIN, retrain_b);
  $display("reset: RETRAIN a %0d b %0d", retrain_a, retrain_b);
  if (retrain_a != 0) tb_error($sformatf("reset side retrained %0d times, expected 0", retrain_a));
  if (retrain_b > 1) tb_error($sformatf("surviving side retrained %0d times, expected at most 1", retrain_b));
  expect_exact(1, AZD_CNT_PEER_RESET, 1, "reset in a burst");
  expect_exact(0, AZD_CNT_PEER_RESET, 0, "reset in a burst");
  expect_status(0, AZD_REG_LINK_STATUS, 32'h700, 32'h200, "reset in a burst, epoch of side a");
  if (cut_errors != 0) tb_error($sformatf("%0d packer beats of side b did not follow the sizing rule", cut_errors));
  finish_test();
endtask

// commit guard refusals at side b, whose slice 0 sinks hold TREADY low while side a sends to slice
// 0: POOL_GUARD counts, the attempt count of side b never moves and side b never retrains. The guard
// acts with XOFF 500 (+guard_case=thresh), or at the reset thresholds when every calendar round from
// side b fails CRC24 for 12,000 cycles from a pool level below the XOFF threshold on
// (+guard_case=calendar). Side a then holds its last states for CAL_TIMEOUT, which the test list
// raises so that the pool can reach the guard
localparam int GuardXoff = 500;
localparam int GuardXon = 480;
localparam int GuardStall = 12000;
localparam int GuardRefusals = 9;
localparam int GuardDamageRows = 250;

// one thread reads the registers of both sides while the guard acts
bit guard_watch = 0;
bit guard_watching = 0;
bit [31:0] guard_refusals = 0;
int guard_attempts_max[2] = '{0, 0};
longint unsigned guard_attempts_first[2] = '{0, 0};
int guard_attempts_last[2] = '{0, 0};
int guard_exhausted[2] = '{0, 0};
longint unsigned guard_samples = 0;

task automatic guard_watch_registers();
  bit [31:0] value;
  guard_watching = 1;
  while (guard_watch) begin
    for (int s = 0; s < 2; s++) begin
      reg_read(s, AZD_REG_LINK_STATUS, value);
      if (int'(value[19:16]) > guard_attempts_max[s]) guard_attempts_max[s] = int'(value[19:16]);
      if (value[19:16] != 0 && guard_attempts_first[s] == 0) guard_attempts_first[s] = cycle;
      if (int'(value[19:16]) >= AZD_RETRY_ATTEMPTS_MAX && guard_attempts_last[s] < AZD_RETRY_ATTEMPTS_MAX)
        guard_exhausted[s]++;
      guard_attempts_last[s] = int'(value[19:16]);
    end
    counter_read(1, AZD_CNT_POOL_GUARD, guard_refusals);
    guard_samples++;
  end
  guard_watching = 0;
endtask

task automatic guard_watch_stop();
  guard_watch = 0;
  while (guard_watching) @(posedge clk);
endtask

task automatic test_guard_refusals();
  bit calendar_case;
  bit [31:0] value;
  int level;
  int cal_timeout;
  longint unsigned start;
  string kind;
  kind = "";
  void'($value$plusargs("guard_case=%s", kind));
  if (kind != "thresh" && kind != "calendar")
    fail_now($sformatf("+guard_case=%s, expected thresh or calendar", kind));
  calendar_case = kind == "calendar";
  cal_timeout = -1;
  void'($value$plusargs("cal_timeout=%d", cal_timeout));
  error_free = 0;
  if (calendar_case) begin
    phy_ba.retimer_all(1, 0, 0);
    phy_ba.track = 1;
  end
  power_on();
  link_up(40 * mf_len + 20000);
  refm.shape_check = 0;
  fork
    clear_all_counters(0, 1);
    clear_all_counters(1, 1);
  join
  if (!calendar_case)
    reg_write(1, AZD_REG_POOL_THRESH, (GuardXon << AZD_POOL_XON_LO) | (GuardXoff << AZD_POOL_XOFF_LO));
  if (cal_timeout >= 0) reg_write(0, AZD_REG_CAL_TIMEOUT, cal_timeout);
  reg_read(0, AZD_REG_CAL_TIMEOUT, value);
  age_timeout = int'(value[15:0]);
  reg_read(1, AZD_REG_POOL_THRESH, value);
  $display("guard: side b POOL_THRESH %h, side a CAL_TIMEOUT %0d, %0s", value, age_timeout,
           calendar_case ? "calendar rounds from side b damaged" : "no damage");
  side_b.sink0.ready_force = 0;
  feeder_stop = 0;
  fork
    feed(0, 1000, 1518, 1, '0, 4);
  join_none

  // side b also sends at random, so that the replays of side a do not meet a damaged word first
  // every time in lockstep with the calendar rounds
  if (calendar_case) begin
    age_check_on = 1;
    calendar_check_on = 1;
    fork
      cut_feed(16);
    join_none
  end
  guard_watch = 1;
  fork
    guard_watch_registers();
  join_none

  start = cycle;
  if (calendar_case) begin
    while (int'(pool_used[1][0]) < GuardDamageRows) begin
      if (fc_pool_off[1][0]) fail_now("slice 0 of side b turned XOFF before the calendar damage");
      if (cycle - start > 40000) fail_now("slice 0 of side b never filled");
      @(negedge clk);
    end
    level = int'(pool_used[1][0]);
    phy_ba.cal_damage = 1;
    $display("guard: every calendar round from side b damaged from cycle %0d, slice 0 holds %0d rows", cycle, level);
    repeat (GuardStall) @(posedge clk);
    phy_ba.cal_damage = 0;
    if (phy_ba.cal_damaged == 0) fail_now("no calendar word was damaged");
    $display("guard: %0d calendar words damaged", phy_ba.cal_damaged);
  end else begin
    while (guard_refusals == 0) begin
      if (cycle - start > 40000) fail_now("POOL_GUARD of side b stayed 0 for 40000 cycles");
      @(posedge clk);
    end
    $display("guard: first refusal by cycle %0d", cycle);
    repeat (GuardStall) @(posedge clk);
  end
  guard_watch_stop();
  counter_read(1, AZD_CNT_POOL_GUARD, guard_refusals);
  $display("guard: POOL_GUARD %0d at side b after %0d cycles of stalled sinks, slice 0 held %0d rows at most",
           guard_refusals, cycle - start, pool_max[1][0]);
  if (guard_refusals < GuardRefusals)
    fail_now($sformatf("the commit guard refused %0d beats, fewer than the %0d the test needs",
                       guard_refusals, GuardRefusals));
  expect_exact(1, AZD_CNT_RETRAIN, 0, "guard refusals");

  // sinks back: everything arrives once, in order and unchanged
  side_b.sink0.ready_force = -1;
  age_check_on = 0;
  calendar_check_on = 0;
  guard_watch = 1;
  fork
    guard_watch_registers();
  join_none
  feeder_stop = 1;
  drain(200000);
  guard_watch_stop();
  $display("guard: LINK_STATUS.ATTEMPTS at most %0d at side a and %0d at side b over %0d samples%0s",
           guard_attempts_max[0], guard_attempts_max[1], guard_samples,
           guard_attempts_first[1] == 0 ? "" : $sformatf(", side b first nonzero at cycle %0d",
           guard_attempts_first[1]));
  if (guard_attempts_max[1] != 0)
    tb_error($sformatf("side b LINK_STATUS.ATTEMPTS reached %0d with commit guard refusals only",
                       guard_attempts_max[1]));
  if (!calendar_case && guard_attempts_max[0] != 0)
    tb_error($sformatf("side a LINK_STATUS.ATTEMPTS reached %0d on a clean link", guard_attempts_max[0]));

  // the damaged words fail in side a's own receive direction, where eight attempts without
  // progress retrain it as they should; any other retrain fails the test
  expect_counter(0, AZD_CNT_RETRAIN, 0, guard_exhausted[0], $sformatf(
                 "end of test, %0d times eight attempts at side a", guard_exhausted[0]));
  expect_exact(1, AZD_CNT_RETRAIN, 0, "end of test");
  expect_some(1, AZD_CNT_POOL_GUARD, "end of test");
  expect_exact(0, AZD_CNT_POOL_GUARD, 0, "end of test");
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_FRAMING, 0, "end of test");
    expect_exact(s, AZD_CNT_UNKNOWN, 0, "end of test");
    expect_exact(s, AZD_CNT_PEER_RESET, 0, "end of test");
  end
  expect_exact(1, AZD_CNT_CRC24, 0, "end of test");
  expect_exact(1, AZD_CNT_SEQ_GAP, 0, "end of test");
  if (calendar_case) expect_some(0, AZD_CNT_CRC24, "end of test");
  else expect_exact(0, AZD_CNT_CRC24, 0, "end of test");
  finish_test();
endtask

function automatic bit repair_a_selected();
  return selected("top_reset_midburst") || selected("top_guard_refusals");
endfunction

initial if (selected("top_reset_midburst")) test_reset_midburst();
initial if (selected("top_guard_refusals")) test_guard_refusals();
