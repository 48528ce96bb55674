// internal signals of side a: its transmit slots and its checked beat bus
logic tx_slot_a;
logic tx_slot_link_a;
logic tx_slot_hold_a;
logic checked_valid_a;
logic [AZD_BEAT_W-1:0] checked_data_a;
logic [AZD_BEAT_WORDS-1:0] checked_ctrl_a;
logic [AZD_BEAT_WORDS-1:0] checked_good_a;
logic [AZD_BEAT_WORDS-1:0] checked_bad_a;
`ifdef AZD_TB_C2C
assign tx_slot_a = 1'b0;
assign tx_slot_link_a = 1'b0;
assign tx_slot_hold_a = 1'b0;
assign checked_valid_a = 1'b0;
assign checked_data_a = '0;
assign checked_ctrl_a = '0;
assign checked_good_a = '0;
assign checked_bad_a = '0;
`else
assign tx_slot_a = side_a.u_dut.u_core.map_tx_adv;
assign tx_slot_link_a = side_a.u_dut.u_core.rt_beat_link;
assign tx_slot_hold_a = side_a.u_dut.u_core.rt_pk_hold;
assign checked_valid_a = side_a.u_dut.u_core.pc_valid;
assign checked_data_a = side_a.u_dut.u_core.pc_data;
assign checked_ctrl_a = side_a.u_dut.u_core.pc_ctrl;
assign checked_good_a = side_a.u_dut.u_core.pc_good;
assign checked_bad_a = side_a.u_dut.u_core.pc_bad;
`endif

// calendar states at side a (doc/flow_control.rst), followed on its checked beat bus. A good word
// with the reset-calendar bit carries chunk 0 and each good word after it the next chunk, its
// entries taking effect at once, and a damaged word stops the calendar until the next good word with
// the bit. A round is good when chunks 0 to 4 pass in order. With no good round for CAL_TIMEOUT
// cycles every channel but 65 must be XOFF at the scheduler, and no channel may be at XON unless the
// calendar held it at XON within the last few cycles. The slack covers the two stages from the
// checked bus to fc_xon and the comparison.
localparam int AgeSlack = 4;
bit age_check_on = 0;
bit calendar_check_on = 0;
int age_timeout = AZD_CAL_TIMEOUT_D2D;
int age_chunk = -1;
longint unsigned age_rounds = 0;
longint unsigned age_last_round = 0;
longint unsigned age_forced_cycles = 0;
longint unsigned age_first_forced = 0;
int age_reports = 0;
bit [AZD_CHANNELS-1:0] calendar_model = '0;
bit [AZD_CHANNELS-1:0] calendar_recent[AgeSlack+1];
longint unsigned calendar_checked_cycles = 0;

function automatic void age_fail(string what);
  if (age_reports < 5) check_fail(what);
  else check_errors++;
  age_reports++;
endfunction

always @(negedge clk) begin
  bit [63:0] word;
  bit [AZD_CHANNELS-1:0] allowed;
  if (!side_a.dut_active) begin
    age_chunk = -1;
    age_rounds = 0;
  end else if (checked_valid_a)
    for (int i = 0; i < AZD_BEAT_WORDS; i++) begin
      word = checked_data_a[64*i+:64];
      if (checked_bad_a[i]) age_chunk = -1;
      else if (checked_ctrl_a[i] && checked_good_a[i]) begin
        if (word[AZD_CW_RSTCAL]) age_chunk = 0;
        else if (age_chunk >= 0) age_chunk++;
        if (age_chunk >= 0)
          for (int j = 0; j < AZD_CAL_PER_WORD; j++)
          if (AZD_CAL_PER_WORD * age_chunk + j < AZD_CHANNELS)
            calendar_model[AZD_CAL_PER_WORD*age_chunk+j] = word[AZD_CW_CAL_HI-j];
        if (age_chunk == AZD_CAL_WORDS - 1) begin
          age_rounds++;
          age_last_round = cycle;
          age_chunk = -1;
        end
      end
    end
  for (int d = AgeSlack; d > 0; d--) calendar_recent[d] = calendar_recent[d-1];
  calendar_recent[0] = calendar_model;

  if (age_check_on && side_a.dut_active) begin
    if (!sched_xon[0][AZD_CH_AXI_RSP]) age_fail("side a holds channel 65 at XOFF");
    if (age_rounds > 0 && cycle - age_last_round > longint'(age_timeout + AgeSlack)) begin
      if (age_forced_cycles == 0) age_first_forced = cycle;
      age_forced_cycles++;
      for (int c = 0; c < AZD_CHANNELS; c++)
      if (c != AZD_CH_AXI_RSP && sched_xon[0][c])
        age_fail($sformatf(
                 "side a channel %0d at XON %0d cycles after the last good calendar round, CAL_TIMEOUT %0d",
                 c,
                 cycle - age_last_round,
                 age_timeout
                 ));
    end
  end

  if (calendar_check_on && side_a.dut_active && age_rounds > 0) begin
    calendar_checked_cycles++;
    allowed = '0;
    for (int d = 0; d <= AgeSlack; d++) allowed |= calendar_recent[d];
    for (int c = 0; c < AZD_CHANNELS; c++)
    if (c != AZD_CH_AXI_RSP && sched_xon[0][c] && !allowed[c])
      age_fail($sformatf("side a channel %0d at XON, the calendar from side b holds it at XOFF", c));
  end
end

// a reverse lane sticks while the far pool fills behind stalled sinks: side a must force every
// flow-controlled channel to XOFF within CAL_TIMEOUT of its last good round, and the pool of side b
// must stay within its bound
task automatic test_reverse_stuck_stall();
  bit [AZD_PKT_CHANNELS-1:0] stalled;
  bit [31:0] value;
  int level;
  int lane;
  int rows_at_stick;
  int rows_max;
  longint unsigned stuck_at;
  longint unsigned all_off_at;
  longint unsigned round_before;

  // every sink of slice 0 at side b, so the pool threshold, not the share limit, turns it XOFF
  stalled = '0;
  for (int c = 0; c < AZD_PKT_CHANNELS; c += 2) stalled[c] = 1;
  fault_feed_low = 256;
  fault_feed_high = 1518;
  fault_bring_up(0);
  reg_read(0, AZD_REG_CAL_TIMEOUT, value);
  age_timeout = int'(value[15:0]);
  age_check_on = 1;
  calendar_check_on = 1;
  reg_write(1, AZD_REG_SHARE_LIMIT, 32'h3FF);
  stall_channels(1, stalled);

  // the lane sticks while slice 0 of side b is still below its threshold, so side a holds XON
  level = 120 + $urandom_range(140);
  while (int'(pool_used[1][0]) < level) begin
    @(posedge clk);
    if (fc_pool_off[1][0]) fail_now("slice 0 of side b turned XOFF before the lane stuck");
  end
  lane = $urandom_range(Lanes - 1);
  rows_at_stick = int'(pool_used[1][0]);
  phy_ba.stick(lane, $urandom_range(1));
  stuck_at = cycle;
  $display("fault: lane %0d of b to a stuck at cycle %0d, slice 0 of side b holds %0d rows", lane,
           stuck_at, rows_at_stick);

  // every flow-controlled channel of side a off
  all_off_at = 0;
  rows_max = rows_at_stick;
  while (cycle - stuck_at < 4 * metaframe_cycles()) begin
    @(negedge clk);
    if (int'(pool_used[1][0]) > rows_max) rows_max = int'(pool_used[1][0]);
    if (all_off_at == 0 && (sched_xon[0] & ~(67'(1) << AZD_CH_AXI_RSP)) == '0) begin
      all_off_at = cycle;
      round_before = age_last_round;
    end
  end
  if (all_off_at == 0) fail_now("side a never held every flow-controlled channel at XOFF");
  if (age_forced_cycles == 0)
    fail_now("calendar rounds kept arriving at side a, so the age limit was never needed");
  $display(
      "FIGURE reverse lane stuck: side a held every channel but 65 at XOFF %0d cycles after the lane stuck and %0d cycles after its last good calendar round, CAL_TIMEOUT %0d; the age check first required it at cycle %0d and required it for %0d cycles; slice 0 of side b gained %0d rows from %0d in four metaframes, threshold %0d",
      all_off_at - stuck_at, all_off_at - round_before, age_timeout, age_first_forced,
      age_forced_cycles, rows_max - rows_at_stick, rows_at_stick, pool_xoff[1]);

  wait_state(0, 1 << RxMap8Bit, 1 << RxMap8Bit, 8 * metaframe_cycles(), "reverse lane stuck");
  wait_both_up(20 * metaframe_cycles(), "reverse lane stuck");
  repeat (4 * metaframe_cycles()) @(posedge clk);
  if (!fc_pool_off[1][0]) fail_now("slice 0 of side b is not XOFF with its sinks stalled");
  if (sched_xon[0][1] == 1'b0 && sched_xon[0][3] == 1'b0 && sched_xon[0][63] == 1'b0)
    fail_now("slice 1 did not return to XON at side a after the 8-lane map came up");
  expect_exact(0, AZD_CNT_DEGRADE, 1, "reverse lane stuck");
  expect_some(0, AZD_CNT_BLOCK_LOCK_LOSS, "reverse lane stuck");
  expect_some(0, AZD_CNT_CAL_TIMEOUT, "reverse lane stuck");
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_RETRAIN, 0, "reverse lane stuck");
    expect_exact(s, AZD_CNT_PEER_RESET, 0, "reverse lane stuck");
    expect_exact(s, AZD_CNT_POOL_GUARD, 0, "reverse lane stuck");
  end
  expect_interrupt(0, AZD_INT_DEGRADE, 1, "reverse lane stuck");
  age_check_on = 0;
  calendar_check_on = 0;
  fault_finish(300000);
endtask

// transmit slots of side a: new beats from the packer, replayed beats and link beats, followed so
// that a flip can be aimed at a word before it reaches the PHY model
localparam int AimData = 0;
localparam int AimClosing = 1;
localparam int AimHistory = 512;
localparam int AimLinkRun = 40;
bit aim_request = 0;
int aim_mode = AimData;
bit slot_known = 0;
bit slot_open = 0;
bit slot_last_new = 0;
int slot_link_run = 0;
bit [AZD_BEAT_W-1:0] slot_last_data;
bit [AZD_BEAT_WORDS-1:0] slot_last_ctrl;
bit [63:0] slot_history[AimHistory];
int slot_history_next = 0;

// the aimed word: data words still to pass before its closing word, and the remainder change
bit aim_counting = 0;
bit [23:0] aim_syndrome;
int aims_crc24 = 0;
int aims_seq_gap = 0;

// the premise of each flip, seen on the lanes of side a: the mode, lane and word aimed at
bit verify_active = 0;
bit verify_found = 0;
int verify_mode;
int verify_lane;
bit [63:0] verify_word;
int verify_links;
bit verify_restart;
int aims_qualified = 0;
int row_link_run = 0;
bit row_open = 0;

function automatic bit word_unique(bit [63:0] word);
  int ones;
  ones = $countones(word);
  if (ones < 16 || ones > 48) return 0;
  foreach (slot_history[i]) if (slot_history[i] == word) return 0;
  return 1;
endfunction

function automatic int last_ctrl(bit [AZD_BEAT_WORDS-1:0] ctrl);
  for (int i = AZD_BEAT_WORDS - 1; i >= 0; i--) if (ctrl[i]) return i;
  return -1;
endfunction

function automatic int first_ctrl(bit [AZD_BEAT_WORDS-1:0] ctrl);
  for (int i = 0; i < AZD_BEAT_WORDS; i++) if (ctrl[i]) return i;
  return -1;
endfunction

// a data word flipped at bit b changes the remainder of its closing word by the CRC of the flip
// followed by the zero difference of every later word it covers
function automatic void aim_count_word(bit closing);
  aim_syndrome = crc24_word(aim_syndrome, 64'd0);
  if (!closing) return;
  aim_counting = 0;
  if (aim_syndrome[23:AZD_SEQ_W] != '0) aims_crc24++;
  else aims_seq_gap++;
endfunction

function automatic void aim_data(int lane, bit [63:0] word);
  int position;
  position = $urandom_range(63);
  phy_ab.flip_data_word(lane, word, position);
  aim_syndrome = crc24_word(24'd0, 64'd1 << position);
  aim_counting = 1;
  for (int i = lane + 1; i < AZD_BEAT_WORDS; i++) aim_count_word(0);
  verify_mode = AimData;
  verify_lane = lane;
  verify_word = word;
  verify_found = 0;
  verify_active = 1;
  aim_request = 0;
  $display("aim: data word %h on lane %0d, bit %0d, before a link beat, cycle %0d", word, lane,
           position, cycle);
endfunction

function automatic void aim_closing(int lane);
  int position;
  position = AZD_SEQ_W + $urandom_range(23 - AZD_SEQ_W);
  phy_ab.flip_closing_word(lane, position);
  aims_crc24++;
  verify_mode = AimClosing;
  verify_lane = lane;
  verify_found = 0;
  verify_active = 1;
  aim_request = 0;
  $display("aim: closing word on lane %0d, CRC24 bit %0d, after %0d link beats, cycle %0d", lane,
           position, slot_link_run, cycle);
endfunction

// the packer beat taken at one slot leaves the retry transmitter at the next, in place of a link or
// replayed beat
bit slot_pending = 0;
bit [AZD_BEAT_W-1:0] slot_pending_data;
bit [AZD_BEAT_WORDS-1:0] slot_pending_ctrl;
int slot_conflicts = 0;
bit slot_unpushed = 0;

// data words of the last new beat join the history after the check that may aim at one of them
function automatic void history_push();
  if (!slot_unpushed) return;
  slot_unpushed = 0;
  for (int i = 0; i < AZD_BEAT_WORDS; i++)
  if (!slot_last_ctrl[i]) begin
    slot_history[slot_history_next] = slot_last_data[64*i+:64];
    slot_history_next = (slot_history_next + 1) % AimHistory;
  end
endfunction

always @(negedge clk) begin
  int trailing[$];
  int pick;
  if (!side_a.dut_active) begin
    slot_known = 0;
    slot_last_new = 0;
    slot_pending = 0;
  end else if (tx_slot_a) begin
    if (tx_slot_link_a) begin
      if (slot_pending) begin
        slot_conflicts++;
        slot_known = 0;
      end
      if (aim_request && aim_mode == AimData && slot_known && slot_last_new && slot_open) begin
        trailing.delete();
        for (int i = last_ctrl(slot_last_ctrl) + 1; i < AZD_BEAT_WORDS; i++)
        if (word_unique(slot_last_data[64*i+:64])) trailing.push_back(i);
        if (trailing.size() > 0) begin
          pick = trailing[$urandom_range(trailing.size()-1)];
          aim_data(pick, slot_last_data[64*pick+:64]);
        end
      end
      history_push();
      slot_link_run++;
      slot_last_new = 0;
    end else if (!slot_pending) begin
      // a replayed beat: its words are not followed here
      history_push();
      slot_known = 0;
      slot_last_new = 0;
      aim_counting = 0;
    end else begin
      history_push();
      if (aim_request && aim_mode == AimClosing && slot_known && slot_open &&
          slot_link_run >= AimLinkRun && slot_pending_ctrl != '0)
        aim_closing(first_ctrl(slot_pending_ctrl));
      for (int i = 0; i < AZD_BEAT_WORDS && aim_counting; i++)
      aim_count_word(slot_pending_ctrl[i]);
      if (slot_pending_ctrl != '0) begin
        slot_known = 1;
        slot_open  = last_ctrl(slot_pending_ctrl) < AZD_BEAT_WORDS - 1;
      end else slot_open = 1;
      slot_last_data = slot_pending_data;
      slot_last_ctrl = slot_pending_ctrl;
      slot_last_new = 1;
      slot_unpushed = 1;
      slot_link_run = 0;
      slot_pending = 0;
    end
    if (!tx_slot_hold_a) begin
      slot_pending = 1;
      slot_pending_data = pk_data[0];
      slot_pending_ctrl = pk_ctrl[0];
    end
  end
end

// the lanes of side a, as the transmit monitor decodes them: a flipped data word must be followed
// by a link beat other than REPLAY_START before its closing word, and a flipped closing word must
// follow a run of link beats that interrupts an open burst
always @(negedge clk) begin
  bit link;
  bit [63:0] word;
  if (row_ab_restart) begin
    row_link_run = 0;
    row_open = 0;
  end else if (row_ab_valid) begin
    link = row_ab_ctrl == '1 && row_ab_data[AZD_CW_KIND_HI:AZD_CW_KIND_LO] == AZD_CW_LINK;
    if (link) begin
      row_link_run++;
      if (row_ab_data[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO] == AZD_LTYPE_REPLAY_START) row_open = 0;
      if (verify_active && verify_found) begin
        verify_links++;
        if (row_ab_data[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO] == AZD_LTYPE_REPLAY_START)
          verify_restart = 1;
      end
    end else begin
      if (verify_active && verify_mode == AimClosing) begin
        verify_active = 0;
        if (row_link_run >= AimLinkRun && row_open && first_ctrl(row_ab_ctrl) == verify_lane)
          aims_qualified++;
        else
          check_fail($sformatf(
                     "aimed closing word on lane %0d: %0d link beats before it, burst open %0d, first control word on lane %0d",
                     verify_lane,
                     row_link_run,
                     row_open,
                     first_ctrl(
                         row_ab_ctrl
                     )
                     ));
      end
      for (int i = 0; i < AZD_BEAT_WORDS; i++) begin
        word = row_ab_data[64*i+:64];
        if (row_ab_ctrl[i]) begin
          if (verify_active && verify_found) begin
            verify_active = 0;
            if (verify_links > 0 && !verify_restart) aims_qualified++;
            else
              check_fail($sformatf(
                         "aimed data word %h: %0d link beats before its closing word, REPLAY_START %0d",
                         verify_word,
                         verify_links,
                         verify_restart
                         ));
          end
          row_open = 0;
        end else begin
          if (verify_active && verify_mode == AimData && !verify_found && i == verify_lane &&
              word == verify_word) begin
            verify_found = 1;
            verify_links = 0;
            verify_restart = 0;
          end
          row_open = 1;
        end
      end
      row_link_run = 0;
    end
  end
end

// side a with a small unacknowledged limit sends runs of IDLE link beats whenever its window is
// full, and those runs fall inside bursts; flips aimed at a data word just before such a run, or at
// the word that closes the burst after it, must lead to a replay and never to a commit of the
// damaged burst
localparam int AimUnackLimit = 32;

task automatic review_feed(int side, int first, int count, int low, int high, int depth);
  while (!feeder_stop) begin
    for (int c = first; c < first + count; c++)
    if (queued_channel(side, c) < depth) send(side, c, size_uniform(low, high));
    @(posedge clk);
  end
endtask

task automatic test_commit_link_word();
  int aims;
  bit [31:0] value;
  error_free = 0;
  phy_ab.retimer_all(1, 0, 0);
  phy_ba.retimer_all(1, 0, 0);
  phy_ab.track = 1;
  phy_ba.track = 1;
  mon_ab.mf_len = mf_len;
  mon_ba.mf_len = mf_len;
  mon_rx_b.mf_len = mf_len;
  #1;
  rst_n_a = 0;
  rst_n_b = 0;
  repeat (8) @(posedge clk);
  reset_release(0);
  reset_release(1);
  repeat (3) @(posedge clk);
  for (int s = 0; s < 2; s++) begin
    reg_write(s, AZD_REG_CTRL, CtrlDefault & ~(1 << AZD_CTRL_LINK_EN));
    reg_write(s, AZD_REG_METAFRAME, mf_len);
    if (s == 0) reg_write(s, AZD_REG_RETRY, AimUnackLimit);
    reg_write(s, AZD_REG_CTRL, CtrlDefault);
  end
  link_up(40 * mf_len + 20000);
  if (unack_limit[0] != AimUnackLimit)
    fail_now($sformatf("side a runs with RETRY.UNACK_LIMIT %0d", unack_limit[0]));
  refm.shape_check = 0;
  port_count_enable = 1;
  port_counts_clear();
  fork
    clear_all_counters(0, 1);
    clear_all_counters(1, 1);
  join
  feeder_stop = 0;
  fork
    review_feed(0, 0, 16, 200, 1518, 2);
    feed(1, 64, 1518, 0, '0, 2);
  join_none
  repeat (2 * metaframe_cycles()) @(posedge clk);
  age_check_on = 1;
  calendar_check_on = 1;

  aims = 12;
  for (int n = 0; n < aims; n++) begin
    aim_mode = n % 2 == 0 ? AimData : AimClosing;
    aim_request = 1;
    wait_aim(n);
    wait_counter(0, AZD_CNT_REPLAY, n + 1, 6000, "aimed flip");
    repeat (600 + $urandom_range(400)) @(posedge clk);
  end
  if (verify_active) fail_now("the last aimed word was not seen on the lanes");
  if (slot_conflicts != 0)
    fail_now($sformatf("%0d link beats sent while a packer beat was taken", slot_conflicts));
  if (aims_qualified != aims || phy_ab.aimed_flips != aims)
    fail_now($sformatf("%0d flips aimed, %0d applied by the PHY model, %0d seen as intended", aims,
                       phy_ab.aimed_flips, aims_qualified));
  $display(
      "aimed flips: %0d data words before a link beat and %0d closing words after one, %0d expected as CRC24 failures and %0d as sequence gaps",
      aims / 2, aims / 2, aims_crc24, aims_seq_gap);
  expect_exact(1, AZD_CNT_CRC24, aims_crc24, "aimed flips");
  expect_exact(1, AZD_CNT_SEQ_GAP, aims_seq_gap, "aimed flips");
  expect_exact(1, AZD_CNT_CRC32, aims, "aimed flips");
  expect_exact(0, AZD_CNT_REPLAY, aims, "aimed flips");
  expect_exact(1, AZD_CNT_REPLAY, 0, "aimed flips");
  expect_exact(0, AZD_CNT_CRC24, 0, "aimed flips");
  expect_exact(0, AZD_CNT_SEQ_GAP, 0, "aimed flips");
  expect_exact(0, AZD_CNT_CRC32, 0, "aimed flips");
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_FRAMING, 0, "aimed flips");
    expect_exact(s, AZD_CNT_UNKNOWN, 0, "aimed flips");
    expect_exact(s, AZD_CNT_ACK_TIMEOUT, 0, "aimed flips");
    expect_exact(s, AZD_CNT_RETRAIN, 0, "aimed flips");
  end
  expect_clean_lanes("aimed flips");
  age_check_on = 0;
  calendar_check_on = 0;
  fault_finish(300000);
endtask

task automatic wait_aim(int n);
  longint unsigned start;
  start = cycle;
  while (aim_request) begin
    if (cycle - start > 8000)
      fail_now($sformatf("aim %0d found no link beat inside a burst within 8000 cycles, %0d link beats sent while a packer beat was taken",
                         n, slot_conflicts));
    @(posedge clk);
  end
  start = cycle;
  while (verify_active) begin
    if (cycle - start > 4000)
      fail_now($sformatf("aim %0d: the aimed word and its closing word not seen on the lanes", n));
    @(posedge clk);
  end
endtask

// the reset-calendar bit of a burst or idle word from side b is flipped while stalled sinks at side b
// give its calendar XOFF entries in several chunks: side a must hold its states until the next good
// word with the bit, take no entry from the words between, and never force XOFF by age
task automatic test_lost_reset_cal_states();
  bit [AZD_PKT_CHANNELS-1:0] stalled;
  int flips;
  int mixed;
  int flips_before;
  longint unsigned start;
  fault_bring_up(1);
  age_check_on = 1;
  calendar_check_on = 1;
  flips  = 10;
  mixed  = 0;
  stalled = '0;
  for (int n = 0; n < flips; n++) begin
    // a new set of stalled sinks every few flips, so entries turn XOFF and back to XON
    if (n % 3 == 0) begin
      stalled = '0;
      for (int i = 0; i < 6; i++) stalled[$urandom_range(AZD_PKT_CHANNELS-1)] = 1;
      stall_channels(1, stalled);
      repeat (1500) @(posedge clk);
    end
    if (calendar_model[AZD_PKT_CHANNELS-1:0] != '1) mixed++;
    flips_before = phy_ba.aimed_flips;
    phy_ba.flip_reset_calendar();
    start = cycle;
    while (phy_ba.aimed_flips == flips_before) begin
      if (cycle - start > 4000)
        fail_now($sformatf("flip %0d: no word with the reset-calendar bit within 4000 cycles", n));
      @(posedge clk);
    end
    $display("flip %0d: reset-calendar bit of a word from side b flipped at cycle %0d, calendar XOFF entries %0d",
             n, cycle, AZD_PKT_CHANNELS - $countones(calendar_model[AZD_PKT_CHANNELS-1:0]));
    wait_counter(1, AZD_CNT_REPLAY, n + 1, 6000, "reset-calendar bit flipped");
    repeat (500 + $urandom_range(400)) @(posedge clk);
  end
  if (mixed < flips / 2)
    fail_now($sformatf("only %0d of %0d flips met a calendar with XOFF entries", mixed, flips));
  $display("reset-calendar flips: %0d, %0d of them with XOFF entries in the calendar, %0d cycles checked against the calendar",
           flips, mixed, calendar_checked_cycles);
  expect_exact(0, AZD_CNT_CRC24, flips, "reset-calendar bit flipped");
  expect_exact(0, AZD_CNT_CRC32, flips, "reset-calendar bit flipped");
  expect_exact(1, AZD_CNT_REPLAY, flips, "reset-calendar bit flipped");
  expect_exact(0, AZD_CNT_CAL_TIMEOUT, 0, "reset-calendar bit flipped");
  expect_exact(0, AZD_CNT_REPLAY, 0, "reset-calendar bit flipped");
  for (int s = 0; s < 2; s++) begin
    expect_exact(s, AZD_CNT_SEQ_GAP, 0, "reset-calendar bit flipped");
    expect_exact(s, AZD_CNT_FRAMING, 0, "reset-calendar bit flipped");
    expect_exact(s, AZD_CNT_UNKNOWN, 0, "reset-calendar bit flipped");
    expect_exact(s, AZD_CNT_ACK_TIMEOUT, 0, "reset-calendar bit flipped");
    expect_exact(s, AZD_CNT_RETRAIN, 0, "reset-calendar bit flipped");
  end
  expect_exact(1, AZD_CNT_CRC24, 0, "reset-calendar bit flipped");
  expect_clean_lanes("reset-calendar bit flipped");
  age_check_on = 0;
  calendar_check_on = 0;
  fault_finish(300000);
endtask

function automatic bit review_selected();
  return selected("top_reverse_stuck_stall") || selected("top_commit_link_word") ||
      selected("top_lost_reset_cal_hold");
endfunction

initial if (selected("top_reverse_stuck_stall")) test_reverse_stuck_stall();
initial if (selected("top_commit_link_word")) test_commit_link_word();
initial if (selected("top_lost_reset_cal_hold")) test_lost_reset_cal_states();
