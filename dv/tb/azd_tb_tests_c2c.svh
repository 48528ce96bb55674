`ifdef AZD_TB_C2C
if (BUILD == AZD_BUILD_C2C) begin : g_c2c_tests

  localparam real CorePeriod = 2.0 * HalfPeriod;
  localparam int RoundPeriods = AZD_OOB_CAL_ENTRIES / 2 + 2;

  // a good round or a failure reaches the scheduler within 3 far FC_CLK periods and 8 core cycles of the
  // rising edge that ends it; one more cycle covers the sampling of this bench
  int fc_bound[2];
  longint unsigned round_cycles;

  // link l carries side l's calendar to the scheduler of side 1 - l
  bit hold_enable = 0;
  bit hold_link_enable[2] = '{1, 1};
  bit link_ok[2] = '{0, 0};
  // the forced XOFF of a link that was not up ends with a good round that starts after it is up
  longint unsigned follow_from[2] = '{0, 0};
  bit hold_active[2] = '{0, 0};
  longint unsigned hold_since[2];
  longint unsigned seen_bad[2] = '{0, 0};
  longint unsigned seen_good[2] = '{0, 0};
  longint unsigned follow_at[2] = '{0, 0};
  bit [AZD_OOB_CAL_ENTRIES-1:0] follow_cal[2];
  longint unsigned hold_cycles[2] = '{0, 0};
  longint unsigned followed_rounds[2] = '{0, 0};
  longint unsigned recoveries[2] = '{0, 0};
  int oob_errors = 0;

  // sender side: a slice pool at or above its XOFF threshold for a whole handshake sends that slice XOFF
  longint unsigned above_since[2][AZD_SLICES];
  longint unsigned seen_sent[2] = '{0, 0};
  longint unsigned pool_rounds_checked = 0;

  function automatic void oob_fail(string what);
    oob_errors++;
    tb_error($sformatf("out-of-band check cycle %0d: %s", cycle, what));
  endfunction

  function automatic void set_bounds();
    real period;
    for (int l = 0; l < 2; l++) begin
      period = 11111.0 * (1.0 + real'((g_oob.oob.offset_ppm[l] < 0 ? -g_oob.oob.offset_ppm[l] :
                                        g_oob.oob.offset_ppm[l]) + g_oob.oob.drift_ppm) * 1.0e-6);
      fc_bound[l] = int'($ceil(3.0 * period / CorePeriod)) + 8 + 1;
    end
    round_cycles = longint'($ceil(real'(RoundPeriods) * 11111.0 / CorePeriod));
  endfunction

  always @(negedge clk) begin
    int s;
    if (hold_enable)
      for (int l = 0; l < 2; l++) begin
        s = 1 - l;
        if (g_oob.oob.bad_rounds[l] != seen_bad[l]) begin
          seen_bad[l] = g_oob.oob.bad_rounds[l];
          if (!hold_active[l]) hold_since[l] = g_oob.oob.last_bad_end[l];
          hold_active[l] = 1;
          follow_at[l]   = 0;
        end
        if (g_oob.oob.good_rounds[l] != seen_good[l]) begin
          seen_good[l] = g_oob.oob.good_rounds[l];
          if (hold_active[l]) recoveries[l]++;
          hold_active[l] = 0;
          follow_at[l]   = g_oob.oob.last_good_end[l] + fc_bound[l];
          follow_cal[l]  = g_oob.oob.good_cal[l];
        end
        if (!InternalConnected || !hold_link_enable[l] || !side_active(s)) continue;

        // every channel XOFF from a failure until a good round
        if (hold_active[l] && cycle >= hold_since[l] + fc_bound[l]) begin
          hold_cycles[l]++;
          if (sched_xon[s][AZD_PKT_CHANNELS-1:0] != '0)
            oob_fail($sformatf(
                     "side %0d scheduler XON %h, no good round since the failure at cycle %0d",
                     s,
                     sched_xon[s][AZD_PKT_CHANNELS-1:0],
                     hold_since[l]
                     ));
        end

        // each good round sets the scheduler states within the bound
        if (follow_at[l] != 0 && cycle >= follow_at[l]) begin
          follow_at[l] = 0;
          if (link_ok[s] && g_oob.oob.last_good_start[l] > follow_from[s]) begin
            followed_rounds[l]++;
            if (sched_xon[s][AZD_PKT_CHANNELS-1:0] != follow_cal[l])
              oob_fail($sformatf(
                       "side %0d scheduler XON %h, %0d cycles after a good round of %h",
                       s,
                       sched_xon[s][AZD_PKT_CHANNELS-1:0],
                       fc_bound[l],
                       follow_cal[l]
                       ));
          end
        end
      end

    // rounds sent after a pool has stood at its threshold for 12 fc_clk periods carry its slice XOFF
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < AZD_SLICES; p++)
      if (!side_active(side) || pool_used[side][p] < AZD_POOL_XOFF_C2C) above_since[side][p] = 0;
      else if (above_since[side][p] == 0) above_since[side][p] = cycle;
      if (InternalConnected && g_oob.oob.sent_rounds[side] != seen_sent[side]) begin
        seen_sent[side] = g_oob.oob.sent_rounds[side];
        for (int p = 0; p < AZD_SLICES; p++)
        if (above_since[side][p] != 0 && above_since[side][p] + round_cycles + 14 * 4 + 8 < cycle) begin
          pool_rounds_checked++;
          for (int c = p; c < AZD_PKT_CHANNELS; c += 2)
          if (g_oob.oob.sent_cal[side][c])
            oob_fail($sformatf(
                     "side %0d sent channel %0d XON with pool %0d at %0d rows since cycle %0d",
                     side,
                     c,
                     p,
                     pool_used[side][p],
                     above_since[side][p]
                     ));
        end
      end
    end
  end

  // start-up of every clock domain, asynchronous releases in random order

  task automatic c2c_start();
    refm.c2c = 1;
    dec_ab.c2c_fields = 1;
    dec_ba.c2c_fields = 1;
    set_bounds();
    for (int s = 0; s < 2; s++) for (int p = 0; p < AZD_SLICES; p++) above_since[s][p] = 0;
    fork
      power_on();
      begin
        #1;
        fc_rst_n_a = 0;
        fc_rst_n_b = 0;
        fc_rx_rst_n_a = 0;
        fc_rx_rst_n_b = 0;
        repeat (6) @(posedge clk);
        #(1 + $urandom_range(5000));
        fc_rst_n_a = 1;
        #(1 + $urandom_range(5000));
        fc_rx_rst_n_b = 1;
        #(1 + $urandom_range(5000));
        fc_rst_n_b = 1;
        #(1 + $urandom_range(5000));
        fc_rx_rst_n_a = 1;
      end
    join
  endtask

  // start-up failures of the out-of-band receivers are not counted against a test
  longint unsigned bad_base[2];
  function automatic void links_up();
    link_ok[0] = 1;
    link_ok[1] = 1;
    follow_from[0] = cycle;
    follow_from[1] = cycle;
  endfunction

  task automatic c2c_link_up();
    link_up(40 * mf_len + 20000);
    links_up();
    hold_enable = 1;
    repeat (3 * round_cycles) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      reg_write(s, AZD_REG_CNT_BASE + 12'(4 * AZD_CNT_OOB_CRC4), 0);
      reg_write(s, AZD_REG_CNT_BASE + 12'(4 * AZD_CNT_CAL_TIMEOUT), 0);
      bad_base[s] = g_oob.oob.bad_rounds[s];
    end
  endtask

  function automatic real c2c_capacity(int length);
    return real'(Lanes) * 64.0 / 67.0 * (real'(length - AZD_MF_FRAMING_WORDS) / real'(length)) * 8.0;
  endfunction

  function automatic string fc_conditions();
    return $sformatf("fc_clk a %0d ppm b %0d ppm, drift +/-%0d ppm", g_oob.oob.offset_ppm[0],
                     g_oob.oob.offset_ppm[1], g_oob.oob.drift_ppm);
  endfunction

  // one packet on every channel both ways, so that a packet lost near the end is followed by a flagged one
  function automatic void flush_round();
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      send(0, c, size_mixed(600));
      send(1, c, size_mixed(600));
    end
  endfunction

  task automatic c2c_drain(int max_cycles);
    longint unsigned start;
    start = cycle;
    while (pending_total() != 0) begin
      if (cycle - start > max_cycles) begin
        for (int d = 0; d < 2; d++)
        for (int c = 0; c < AZD_PKT_CHANNELS; c++)
        if (refm.expected[d][c].size() != 0 && !refm.expected[d][c][0].lossable)
          $display("waiting: dir %0d channel %0d packet %s, %0d behind it, %0d bytes of it delivered flagged",
                   d, c, refm.describe(refm.expected[d][c][0]), refm.expected[d][c].size() - 1,
                   refm.head_used[d][c]);
        dump_state();
        fail_now($sformatf(
                 "not drained within %0d cycles: queued %0d/%0d, outstanding %0d/%0d (a packet lost with no flagged packet after it stays outstanding)",
                 max_cycles, queued(0), queued(1), refm.outstanding(0), refm.outstanding(1)));
      end
      repeat (32) @(posedge clk);
    end
    repeat (500) @(posedge clk);
  endtask

  task automatic expect_counter(int side, int index, string name, bit nonzero);
    bit [31:0] value;
    counter_read(side, index, value);
    if (nonzero ? value == 0 : value != 0)
      fail_now($sformatf("side %0d counter %s reads %0d, expected %s", side, name, value,
                         nonzero ? "nonzero" : "zero"));
    $display("side %0d counter %s: %0d", side, name, value);
  endtask

  task automatic c2c_finish();
    $display(
        "out-of-band: rounds good a %0d b %0d, failed a %0d b %0d, rounds followed a %0d b %0d, XOFF-held cycles checked a %0d b %0d, recoveries a %0d b %0d, pool rounds checked %0d",
        g_oob.oob.good_rounds[0], g_oob.oob.good_rounds[1], g_oob.oob.bad_rounds[0],
        g_oob.oob.bad_rounds[1], followed_rounds[0], followed_rounds[1], hold_cycles[0],
        hold_cycles[1], recoveries[0], recoveries[1], pool_rounds_checked);
    if (g_oob.oob.sent_rounds[0] == 0 || g_oob.oob.sent_rounds[1] == 0 ||
        InternalConnected && (followed_rounds[0] == 0 || followed_rounds[1] == 0))
      fail_now("no out-of-band round was sent and followed on one of the links");
    expect_counter(0, AZD_CNT_POOL_GUARD, "POOL_GUARD", 0);
    expect_counter(1, AZD_CNT_POOL_GUARD, "POOL_GUARD", 0);
    refm.c2c_final();
    finish_test();
  endtask

  // error-free runs also see no out-of-band failure
  task automatic expect_oob_clean();
    if (g_oob.oob.bad_rounds[0] != bad_base[0] || g_oob.oob.bad_rounds[1] != bad_base[1])
      fail_now("out-of-band failures delivered in an error-free run");
    for (int s = 0; s < 2; s++) begin
      expect_counter(s, AZD_CNT_OOB_CRC4, "OOB_CRC4", 0);
      expect_counter(s, AZD_CNT_CAL_TIMEOUT, "CAL_TIMEOUT", 0);
      expect_counter(s, AZD_CNT_ERR_PKTS, "ERR_PKTS", 0);
    end
  endtask

  // a few packets per slice each way, reset values of the C2C build
  task automatic test_c2c_smoke();
    int channels[] = '{0, 1, 2, 3, 62, 63};
    c2c_start();
    reg_expect(0, AZD_REG_BUILD, 32'h1F01, (AZD_LANES_C2C << AZD_BUILD_LANES_LO) | 1, "BUILD");
    reg_expect(1, AZD_REG_POOL_THRESH, 32'h03FF_03FF,
               (AZD_POOL_XON_C2C << AZD_POOL_XON_LO) | AZD_POOL_XOFF_C2C, "POOL_THRESH");
    reg_expect(1, AZD_REG_CAL_TIMEOUT, 32'hFFFF, AZD_CAL_TIMEOUT_C2C, "CAL_TIMEOUT");
    c2c_link_up();
    for (int i = 0; i < 24; i++) begin
      send(0, channels[$urandom_range(channels.size()-1)], size_mixed(600));
      send(1, channels[$urandom_range(channels.size()-1)], size_mixed(600));
    end
    c2c_drain(20000);
    expect_oob_clean();
    c2c_finish();
  endtask

  // throughput on the 8-lane capacity with every channel at XON
  task automatic c2c_measure(string what, int low, int high, real target);
    longint unsigned start;
    longint unsigned bytes_ab;
    longint unsigned bytes_ba;
    real capacity;
    real ratio;
    int window;
    bit [AZD_PKT_CHANNELS-1:0] stalled;
    mf_len = AZD_MF_LEN_DEFAULT;
    c2c_start();
    c2c_link_up();
    window  = 6 * mf_len * 67 / 64;
    stalled = '0;
    feeder_stop = 0;
    fork
      feed(0, low, high, 0, stalled, 4);
      feed(1, low, high, 0, stalled, 4);
    join_none
    repeat (2 * mf_len) @(posedge clk);
    sink_window_clear();
    start = cycle;
    repeat (window) @(posedge clk);
    bytes_ab = sink_bytes(1);
    bytes_ba = sink_bytes(0);
    capacity = c2c_capacity(mf_len) * real'(cycle - start);
    ratio = real'(bytes_ab < bytes_ba ? bytes_ab : bytes_ba) / capacity;
    feeder_stop = 1;
    $display(
        "FIGURE C2C %s: %0.2f%% of post-64b/67b capacity of 8 lanes (a to b %0.2f%%, b to a %0.2f%%), payload bytes at egress over %0d cycles after two metaframes of load, metaframe %0d, BurstMax 256 BurstShort 64 BurstMin 64 bytes, every sink ready, %s, capacity %0.3f bytes per cycle, target %0.0f%%, measured by make %s",
        what, 100.0 * ratio, 100.0 * real'(bytes_ab) / capacity, 100.0 * real'(bytes_ba) / capacity,
        cycle - start, mf_len, fc_conditions(), c2c_capacity(mf_len), 100.0 * target, make_target);
    if (ratio < target)
      fail_now($sformatf("C2C %s: %0.2f%% below the %0.0f%% target", what, 100.0 * ratio, 100.0 * target));
    c2c_drain(400000);
    expect_oob_clean();
    c2c_finish();
  endtask

  // errors on data words, control words and CRC24 fields, both directions
  task automatic test_c2c_errors();
    bit [AZD_PKT_CHANNELS-1:0] stalled;
    bit [31:0] value;
    longint unsigned start;
    int lane;
    int kind;
    int injected[6];
    c2c_start();
    set_sinks(0, 900, 2, 100);
    set_sinks(1, 900, 2, 100);
    c2c_link_up();
    error_free = 0;
    refm.shape_check = 0;
    refm.flag_allowed[0] = 1;
    refm.flag_allowed[1] = 1;
    phy_ab.retimer_all(1, 0, 0);
    phy_ba.retimer_all(1, 0, 0);
    foreach (injected[i]) injected[i] = 0;
    stalled = '0;
    feeder_stop = 0;
    fork
      feed(0, 1, 1518, 0, stalled, 3);
      feed(1, 1, 1518, 0, stalled, 3);
    join_none
    start = cycle;
    while (cycle - start < 40 * mf_len) begin
      repeat (200 + $urandom_range(600)) @(posedge clk);
      for (int dir = 0; dir < 2; dir++) begin
        lane = $urandom_range(Lanes - 1);
        kind = $urandom_range(5);
        injected[kind]++;
        case (kind)
          // CRC24 field
          0: begin
            if (dir == 0) phy_ab.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(3), $urandom_range(23));
            else phy_ba.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(3), $urandom_range(23));
          end
          // acknowledge and channel fields
          1: begin
            if (dir == 0) phy_ab.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(3), 24 + $urandom_range(15));
            else phy_ba.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(3), 24 + $urandom_range(15));
          end
          // kind, SOP and EOP_Format
          2: begin
            if (dir == 0) phy_ab.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(3), 57 + $urandom_range(5));
            else phy_ba.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(3), 57 + $urandom_range(5));
          end
          // data words
          3, 4: begin
            if (dir == 0) phy_ab.flip_block_bit(lane, AZD_FRM_DATA, $urandom_range(7), $urandom_range(63));
            else phy_ba.flip_block_bit(lane, AZD_FRM_DATA, $urandom_range(7), $urandom_range(63));
          end
          // a burst of bit errors
          default: begin
            if (dir == 0) phy_ab.burst_error(lane, 8 + $urandom_range(32));
            else phy_ba.burst_error(lane, 8 + $urandom_range(32));
          end
        endcase
      end
    end
    repeat (2000) @(posedge clk);
    feeder_stop = 1;
    repeat (2000) @(posedge clk);
    flush_round();
    c2c_drain(300000);
    $display("C2C errors: %0d bit flips a to b, %0d b to a; CRC24 fields %0d, channel fields %0d, type fields %0d, data words %0d, bursts %0d",
             phy_ab.total_flips(), phy_ba.total_flips(), injected[0], injected[1], injected[2],
             injected[3] + injected[4], injected[5]);
    if (phy_ab.total_flips() == 0 || phy_ba.total_flips() == 0) fail_now("no errors injected");
    for (int s = 0; s < 2; s++) begin
      expect_counter(s, AZD_CNT_CRC24, "CRC24", 1);
      expect_counter(s, AZD_CNT_ERR_PKTS, "ERR_PKTS", 1);
      expect_counter(s, AZD_CNT_RETRAIN, "RETRAIN", 0);
    end
    if (refm.flagged_packets[0] == 0 || refm.flagged_packets[1] == 0)
      fail_now("no flagged packet in one direction");
    c2c_finish();
  endtask

  // the second review's case 2: a payload error in channel 5's burst, so the word that closes it and opens
  // channel 7's single-burst packet fails CRC24. The packer output runs whole beats ahead of the lanes, so
  // once the pattern shows there, a bit error is aimed at the next data block on the lane of channel 5's
  // last data word; on a link carrying nothing else that block is one of channel 5's.
  bit target_found = 0;
  bit repeat_armed = 0;
  int target_lane = -1;
  int open_channel = -1;
  int prev_ch5_word = -1;
  longint unsigned inject_cycle = 0;

  always @(negedge clk) begin
    bit [AZD_BEAT_W-1:0] beat;
    bit [AZD_BEAT_WORDS-1:0] ctrl;
    bit [63:0] word;
    int last_ch5_word;
    if (repeat_armed && side_a.dut_active && pk_valid[0] && !target_found) begin
      beat = pk_data[0];
      ctrl = pk_ctrl[0];
      last_ch5_word = -1;
      for (int i = 0; i < AZD_BEAT_WORDS && !target_found; i++) begin
        word = beat[64*i+:64];
        if (!ctrl[i]) begin
          if (open_channel == 5) last_ch5_word = i;
          continue;
        end
        if (word[63:62] == 2'b11 && word[AZD_CW_SOP] && word[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO] == 7 &&
            open_channel == 5 && (last_ch5_word >= 0 || prev_ch5_word >= 0)) begin
          target_found = 1;
          target_lane = (last_ch5_word >= 0 ? last_ch5_word : prev_ch5_word) % Lanes;
          phy_ab.flip_block_bit(target_lane, AZD_FRM_DATA, 0, 5);
          inject_cycle = cycle;
          $display("channel repeat: pattern at the packer at cycle %0d, bit error aimed at lane %0d",
                   cycle, target_lane);
        end
        if (word[63:62] == 2'b11) open_channel = int'(word[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO]);
        else if (word[63:61] == AZD_CW_IDLE) open_channel = -1;
      end
      prev_ch5_word = last_ch5_word;
    end
  end

  task automatic test_c2c_channel_repeat();
    longint unsigned start;
    int flagged_before[2];
    c2c_start();
    c2c_link_up();
    refm.shape_check = 0;
    refm.flag_allowed[0] = 1;
    set_sources(0, 0, 0, 0);
    phy_ab.retimer_all(1, 0, 0);
    repeat_armed = 1;
    start = cycle;
    while (!target_found) begin
      if (cycle - start > 200000) fail_now("channel 5 burst never closed by channel 7's burst word");
      send(0, 5, 160);
      send(0, 7, 96);
      repeat (300) @(posedge clk);
      // packets delivered before the error are not part of the case
      if (!target_found) c2c_drain(20000);
    end
    error_free = 0;
    repeat (2000) @(posedge clk);
    if (phy_ab.total_flips() != 1) fail_now($sformatf("%0d bit errors applied, expected 1", phy_ab.total_flips()));
    $display("channel repeat: bit error applied on lane %0d", target_lane);

    // the next packets of both channels: channel 7's is flagged since its first packet was lost
    flagged_before[0] = refm.flagged_on[0][5];
    flagged_before[1] = refm.flagged_on[0][7];
    send(0, 7, 200);
    send(0, 5, 200);
    send(0, 7, 300);
    send(0, 5, 300);
    c2c_drain(40000);
    $display("channel repeat: flagged packets on channel 5: %0d, channel 7: %0d, missing %0d",
             refm.flagged_on[0][5], refm.flagged_on[0][7], refm.c2c_missing[0]);
    if (refm.flagged_on[0][5] != 1)
      fail_now($sformatf("channel 5: %0d flagged packets, expected 1 (the packet whose data failed)",
                         refm.flagged_on[0][5]));
    if (refm.flagged_on[0][7] != 1 || flagged_before[1] != 0)
      fail_now($sformatf("channel 7: %0d flagged packets, expected 1 (the packet after the lost one)",
                         refm.flagged_on[0][7]));
    // channel 7's packet is lost; channel 5's counts as missing too unless its flagged packet holds all of it
    $display("channel repeat: flagged bytes %0d, empty flagged packets %0d", refm.c2c_flagged_bytes[0],
             refm.c2c_flagged_empty[0]);
    if (refm.c2c_missing[0] < 1 || refm.c2c_missing[0] > 2)
      fail_now($sformatf("%0d packets missing, expected channel 7's and at most channel 5's",
                         refm.c2c_missing[0]));
    expect_counter(1, AZD_CNT_CRC24, "CRC24", 1);
    c2c_finish();
  endtask

  // out-of-band faults with side b's sink stalled: CRC4 errors, FC_SYNC removed, far FC domain reset
  task automatic test_c2c_oob_faults();
    bit [AZD_PKT_CHANNELS-1:0] stalled;
    bit [31:0] xon0;
    bit [31:0] xon1;
    bit [31:0] count;
    longint unsigned hold_before;
    int faults[2];
    c2c_start();
    c2c_link_up();
    stalled = '0;
    stalled[2*$urandom_range(31)] = 1;
    stalled[2*$urandom_range(31)+1] = 1;
    stall_channels(1, stalled);
    feeder_stop = 0;
    fork
      feed(0, 64, 1518, 0, stalled, 4);
      feed(1, 64, 1518, 0, '0, 4);
    join_none
    repeat (4000) @(posedge clk);
    clear_error_counters(0);
    clear_error_counters(1);
    faults[0] = 0;
    faults[1] = 0;

    // CRC4 errors in entries and in the CRC bits, both links
    for (int i = 0; i < 12; i++) begin
      g_oob.oob.corrupt_round(i % 2, i < 4 ? 64 + i : -1);
      faults[i%2]++;
      repeat (3 * round_cycles + $urandom_range(round_cycles)) @(posedge clk);
    end

    // FC_SYNC removed for one round
    for (int i = 0; i < 6; i++) begin
      g_oob.oob.drop_sync(i % 2);
      faults[i%2]++;
      repeat (3 * round_cycles + $urandom_range(round_cycles)) @(posedge clk);
    end
    if (g_oob.oob.corrupted_rounds[0] + g_oob.oob.corrupted_rounds[1] != 12 ||
        g_oob.oob.dropped_syncs[0] + g_oob.oob.dropped_syncs[1] != 6)
      fail_now("the out-of-band model did not apply every fault");

    // the far FC domain of side a's traffic (side b's fc_clk) reset alone, longer than CAL_TIMEOUT
    hold_before = hold_cycles[1];
    repeat ($urandom_range(round_cycles)) @(posedge clk);
    #($urandom_range(2000));
    fc_rst_n_b = 0;
    repeat (4 * AZD_CAL_TIMEOUT_C2C) @(posedge clk);
    reg_read(0, AZD_REG_XON_STATUS0, xon0);
    reg_read(0, AZD_REG_XON_STATUS1, xon1);
    if ({xon1, xon0} != '0)
      fail_now($sformatf("side a XON_STATUS %h while side b's fc_clk domain is in reset", {xon1, xon0}));
    #($urandom_range(2000));
    fc_rst_n_b = 1;
    faults[1]++;
    repeat (4 * round_cycles) @(posedge clk);
    if (hold_cycles[1] < hold_before + 4 * AZD_CAL_TIMEOUT_C2C - 4 * round_cycles)
      fail_now($sformatf("XOFF hold checked for %0d cycles only during the far FC reset", hold_cycles[1] - hold_before));

    for (int s = 0; s < 2; s++) begin
      counter_read(s, AZD_CNT_OOB_CRC4, count);
      $display("side %0d OOB_CRC4 %0d after %0d faults on its receive link", s, count, faults[1-s]);
      if (count < faults[1-s]) fail_now($sformatf("side %0d counted %0d OOB_CRC4 for %0d faults", s, count, faults[1-s]));
    end
    if (recoveries[0] < faults[0] || recoveries[1] < faults[1])
      fail_now($sformatf("recoveries a %0d b %0d for faults %0d and %0d", recoveries[0], recoveries[1],
                         faults[0], faults[1]));
    $display("pools max rows a %0d/%0d b %0d/%0d with channels %h stalled at side b, threshold %0d, depth %0d",
             pool_max[0][0], pool_max[0][1], pool_max[1][0], pool_max[1][1], stalled,
             AZD_POOL_XOFF_C2C, AZD_POOL_ROWS);
    feeder_stop = 1;
    stall_channels(1, '0);
    c2c_drain(300000);
    c2c_finish();
  endtask

  // each clock domain's reset alone in mid-traffic, an access in the first cycle after each reset ends
  task automatic fc_reset(int side, bit receive);
    longint unsigned asserted;
    longint unsigned released;
    bit [31:0] value;
    bit slverr;
    int s;
    s = side;
    #($urandom_range(3000));
    asserted = cycle;
    if (receive) begin
      hold_link_enable[1-side] = 0;
      if (side == 0) fc_rx_rst_n_a = 0;
      else fc_rx_rst_n_b = 0;
    end else begin
      if (side == 0) fc_rst_n_a = 0;
      else fc_rst_n_b = 0;
    end
    repeat (fc_bound[1-side]) @(posedge clk);

    // a reset receive domain holds its own scheduler at XOFF, a reset transmit domain the far one
    for (int i = 0; i < 2 * AZD_CAL_TIMEOUT_C2C; i++) begin
      @(negedge clk);
      if (receive && sched_xon[s][AZD_PKT_CHANNELS-1:0] != '0)
        fail_now($sformatf("side %0d scheduler XON %h while its FC receive domain is in reset", s,
                           sched_xon[s][AZD_PKT_CHANNELS-1:0]));
    end
    #($urandom_range(3000));
    if (receive) begin
      if (side == 0) fc_rx_rst_n_a = 1;
      else fc_rx_rst_n_b = 1;
    end else begin
      if (side == 0) fc_rst_n_a = 1;
      else fc_rst_n_b = 1;
    end

    // first core cycle after the domain's reset ends: APB and ingress keep working
    if (receive) wait (side == 0 ? side_a.fc_rx_active : side_b.fc_rx_active);
    else wait (side == 0 ? side_a.fc_active : side_b.fc_active);
    @(posedge clk);
    released = cycle;
    if (side == 0) side_a.apb.access_now(0, AZD_REG_LINK_STATUS, 0, value, slverr);
    else side_b.apb.access_now(0, AZD_REG_LINK_STATUS, 0, value, slverr);
    if (slverr || value[1:0] != AZD_LSTATE_UP)
      fail_now($sformatf("side %0d APB read in the first cycle after its %s FC reset: PSLVERR %0d LINK_STATUS %h",
                         side, receive ? "receive" : "transmit", slverr, value));

    // the receive side takes no XON before a round that started after its reset
    if (receive) begin
      while (!(g_oob.oob.last_good_start[1-side] > released &&
               cycle >= g_oob.oob.last_good_end[1-side] + fc_bound[1-side])) begin
        @(negedge clk);
        if (sched_xon[s][AZD_PKT_CHANNELS-1:0] != '0 && !(g_oob.oob.last_good_start[1-side] > released))
          fail_now($sformatf("side %0d XON %h before a good round after its receive reset", s,
                             sched_xon[s][AZD_PKT_CHANNELS-1:0]));
        if (cycle - released > 6 * round_cycles)
          fail_now($sformatf("no good round reached side %0d within six rounds of its receive reset", s));
      end
      @(negedge clk);
      if (sched_xon[s][AZD_PKT_CHANNELS-1:0] != g_oob.oob.good_cal[1-side])
        fail_now($sformatf("side %0d XON %h after its receive reset, round %h", s,
                           sched_xon[s][AZD_PKT_CHANNELS-1:0], g_oob.oob.good_cal[1-side]));
      hold_link_enable[1-side] = 1;
    end
    $display("side %0d %s FC domain reset from cycle %0d, first cycle after it %0d", side,
             receive ? "receive" : "transmit", asserted, released);
    repeat (4 * round_cycles) @(posedge clk);
  endtask

  task automatic test_c2c_reset_domains();
    bit [31:0] value;
    bit [31:0] count;
    bit slverr;
    c2c_start();
    set_sinks(0, 900, 2, 50);
    set_sinks(1, 900, 2, 50);
    c2c_link_up();
    refm.shape_check = 0;
    feeder_stop = 0;
    fork
      feed(0, 1, 1600, 0, '0, 3);
      feed(1, 1, 1600, 0, '0, 3);
    join_none
    repeat (3000) @(posedge clk);

    // out-of-band domains: no data lost, no flag
    fc_reset(0, 0);
    fc_reset(0, 1);
    fc_reset(1, 0);
    fc_reset(1, 1);
    for (int s = 0; s < 2; s++) begin
      counter_read(s, AZD_CNT_OOB_CRC4, count);
      if (count < 2)
        fail_now($sformatf("side %0d OOB_CRC4 %0d after a far transmit and an own receive reset", s, count));
    end

    // core of side a: the far side handles a peer reset, the out-of-band transmitter keeps running
    error_free = 0;
    refm.open_loss_window(0);
    refm.open_loss_window(1);
    refm.flag_allowed[0] = 1;
    refm.flag_allowed[1] = 1;
    link_ok[0] = 0;
    link_ok[1] = 0;
    reset_assert(0);
    $display("side a core reset from cycle %0d", cycle);
    repeat (3 * round_cycles) @(posedge clk);
    if (g_oob.oob.sent_cal[0] != '0 || cycle - g_oob.oob.sent_end[0] > round_cycles)
      fail_now($sformatf("side a sends %h on FC_DATA with its core in reset, last round at cycle %0d",
                         g_oob.oob.sent_cal[0], g_oob.oob.sent_end[0]));
    side_a.apb.access_now(0, AZD_REG_ID, 0, value, slverr);
    if (!slverr || value != 0) fail_now($sformatf("APB read in reset: PSLVERR %0d data %h", slverr, value));
    reset_release(0);
    @(posedge clk);
    refm.close_loss_window(0);
    side_a.src0.keep_presented();
    side_a.src1.keep_presented();
    side_a.apb.access_now(0, AZD_REG_CTRL, 0, value, slverr);
    if (slverr || value != CtrlDefault)
      fail_now($sformatf("APB read in the first cycle after reset: PSLVERR %0d CTRL %h", slverr, value));
    configure_side(0);
    link_up(60 * mf_len + 30000);
    refm.close_loss_window(1);
    links_up();
    repeat (4000) @(posedge clk);
    feeder_stop = 1;
    repeat (2000) @(posedge clk);
    flush_round();
    c2c_drain(300000);
    counter_read(1, AZD_CNT_PEER_RESET, count);
    if (count != 1) fail_now($sformatf("side b counted %0d peer resets, expected 1", count));
    c2c_finish();
  endtask

  // stalled sinks: a few channels, then every channel of side b
  task automatic test_c2c_sink_stall();
    bit [AZD_PKT_CHANNELS-1:0] stalled;
    bit [31:0] xon0;
    bit [31:0] xon1;
    longint unsigned start;
    int peak;
    c2c_start();
    c2c_link_up();
    stalled = '0;
    for (int i = 0; i < 4; i++) stalled[$urandom_range(AZD_PKT_CHANNELS-1)] = 1;
    stall_channels(1, stalled);
    feeder_stop = 0;
    fork
      feed(0, 64, 1518, 0, '0, 4);
      feed(1, 64, 1518, 0, '0, 4);
    join_none
    start = cycle;
    do begin
      repeat (256) @(posedge clk);
      reg_read(0, AZD_REG_XON_STATUS0, xon0);
      reg_read(0, AZD_REG_XON_STATUS1, xon1);
      if (cycle - start > 100000)
        fail_now($sformatf("stalled channels %h never XOFF at side a (XON %h)", stalled, {xon1, xon0}));
    end while (({xon1, xon0} & stalled) != 0);
    $display("stalled channels %h XOFF at side a after %0d cycles", stalled, cycle - start);
    repeat (10 * mf_len) @(posedge clk);
    $display("pools max rows b %0d/%0d with channels %h stalled", pool_max[1][0], pool_max[1][1], stalled);

    // every sink of side b stalled: the pools stop at their threshold plus the loop
    stall_channels(1, '1);
    repeat (10 * mf_len) @(posedge clk);
    peak = pool_max[1][0] > pool_max[1][1] ? pool_max[1][0] : pool_max[1][1];
    $display(
        "FIGURE C2C pool peak with every sink of side b stalled: %0d rows against POOL_THRESH.XOFF %0d and a depth of %0d, so %0d rows past the threshold against the headroom of %0d, uniform 64 to 1518-byte packets on all channels, %s, measured by make %s",
        peak, AZD_POOL_XOFF_C2C, AZD_POOL_ROWS, peak - AZD_POOL_XOFF_C2C,
        AZD_POOL_ROWS - AZD_POOL_XOFF_C2C, fc_conditions(), make_target);
    if (peak > AZD_POOL_ROWS) fail_now("pool overflow");
    if (peak < AZD_POOL_XOFF_C2C) fail_now("pools never reached their threshold with every sink stalled");
    feeder_stop = 1;
    stall_channels(1, '0);
    c2c_drain(400000);
    expect_oob_clean();
    c2c_finish();
  endtask

  // a lane of a to b fails: retrain on the same lanes, LINK_FAIL while it stays down, back when healthy
  task automatic test_c2c_lane_fail();
    bit [31:0] value;
    bit found;
    int lane;
    longint unsigned stuck_at;
    c2c_start();
    c2c_link_up();
    reg_write(1, AZD_REG_INT_ENABLE, 1 << AZD_INT_LINK_FAIL);
    reg_write(1, AZD_REG_INT_STATUS, '1);
    refm.shape_check = 0;
    feeder_stop = 0;
    fork
      feed(0, 1, 1518, 0, '0, 3);
      feed(1, 1, 1518, 0, '0, 3);
    join_none
    repeat (3000) @(posedge clk);
    error_free = 0;
    refm.flag_allowed[0] = 1;
    refm.flag_allowed[1] = 1;
    lane = $urandom_range(Lanes - 1);
    link_ok[0] = 0;
    link_ok[1] = 0;
    phy_ab.stick(lane, $urandom_range(1));
    stuck_at = cycle;
    side_b.apb.poll(AZD_REG_LINK_STATUS, 1 << AZD_LS_LINK_FAIL, 1 << AZD_LS_LINK_FAIL, 40 * mf_len,
                    found);
    if (!found) fail_now($sformatf("side b LINK_STATUS.LINK_FAIL not set with lane %0d stuck", lane));
    $display("lane %0d stuck at cycle %0d, LINK_FAIL at cycle %0d", lane, stuck_at, cycle);
    reg_read(1, AZD_REG_INT_STATUS, value);
    if (!value[AZD_INT_LINK_FAIL]) fail_now($sformatf("INT_STATUS %h without LINK_FAIL", value));
    if (!side_b.irq) fail_now("irq low with LINK_FAIL enabled and set");
    expect_counter(1, AZD_CNT_BLOCK_LOCK_LOSS, "BLOCK_LOCK_LOSS", 1);
    expect_counter(1, AZD_CNT_RETRAIN, "RETRAIN", 1);
    reg_read(0, AZD_REG_XON_STATUS0, value);
    if (value != 0) fail_now($sformatf("side a XON_STATUS0 %h with the link down", value));

    // healthy again: the link comes back on the same eight lanes and the traffic resumes
    phy_ab.unstick(lane);
    link_up(60 * mf_len + 30000);
    reg_write(1, AZD_REG_INT_STATUS, 1 << AZD_INT_LINK_FAIL);
    reg_read(1, AZD_REG_LINK_STATUS, value);
    if (value[AZD_LS_LINK_FAIL]) fail_now("LINK_FAIL still set with the link up");
    if (side_b.irq) fail_now("irq high after LINK_FAIL was cleared");
    links_up();
    repeat (4000) @(posedge clk);
    feeder_stop = 1;
    repeat (2000) @(posedge clk);
    flush_round();
    c2c_drain(300000);
    c2c_finish();
  endtask

  // bench self-test: the model's reference transmitter through the fault paths into its own receivers
  task automatic test_c2c_selftest_oob();
    bit [AZD_OOB_CAL_ENTRIES-1:0] cal;
    longint unsigned good;
    longint unsigned bad;
    int positions[] = '{0, 1, 2, 63, 64, 65, 66, 67, -1, -1};
    internal_checks_required = 0;
    error_free = 0;
    side_a.port_checks = 0;
    side_b.port_checks = 0;
    set_bounds();
    #1;
    rst_n_a = 0;
    rst_n_b = 0;
    g_oob.oob.gen_active = 1;
    repeat (3 * round_cycles) @(posedge clk);
    for (int i = 0; i < 30; i++) begin
      cal = {$urandom, $urandom};
      g_oob.oob.gen_cal = cal;
      repeat (2 * round_cycles + 10) @(posedge clk);
      if (g_oob.oob.good_cal[0] != cal)
        fail_now($sformatf("model receiver took %h, the reference sent %h", g_oob.oob.good_cal[0], cal));
    end
    foreach (positions[i]) begin
      good = g_oob.oob.good_rounds[0];
      bad = g_oob.oob.bad_rounds[0];
      if (i % 3 == 2) g_oob.oob.drop_sync(0);
      else g_oob.oob.corrupt_round(0, positions[i]);
      repeat (3 * round_cycles) @(posedge clk);
      if (g_oob.oob.bad_rounds[0] != bad + 1 || g_oob.oob.good_rounds[0] < good + 1)
        fail_now($sformatf("fault %0d: %0d failed and %0d good rounds, expected 1 and at least 1", i,
                           g_oob.oob.bad_rounds[0] - bad, g_oob.oob.good_rounds[0] - good));
    end
    if (g_oob.oob.format_errors[0] != 0 || g_oob.oob.sent_rounds[0] < 40)
      fail_now($sformatf("model pin check: %0d format errors over %0d rounds of the reference",
                         g_oob.oob.format_errors[0], g_oob.oob.sent_rounds[0]));
    $display("self-test: %0d rounds sent, %0d good and %0d failed as delivered, %0d corrupted, %0d without FC_SYNC",
             g_oob.oob.sent_rounds[0], g_oob.oob.good_rounds[0], g_oob.oob.bad_rounds[0],
             g_oob.oob.corrupted_rounds[0], g_oob.oob.dropped_syncs[0]);
    g_oob.oob.gen_active = 0;
    finish_test();
  endtask

  // flow-control loop: slice 0 of side b fills with its sinks stalled while side a sends to slice 0
  // alone, several times so that the XOFF meets the calendar round at different points
  localparam int C2cLoopBudget = 380;

  task automatic test_c2c_fc_loop();
    bit [AZD_PKT_CHANNELS-1:0] stalled;
    bit [AZD_PKT_CHANNELS-1:0] slice0;
    longint unsigned start;
    longint unsigned xoff_at;
    longint unsigned gate_at;
    longint unsigned last_row_at;
    int rows_at_xoff;
    int rows_max;
    int loop_max = 0;
    int gate_max = 0;
    int rows_gained_max = 0;
    c2c_start();
    c2c_link_up();
    reg_write(1, AZD_REG_SHARE_LIMIT, 32'h3FF);
    slice0 = '0;
    for (int c = 0; c < AZD_PKT_CHANNELS; c += 2) slice0[c] = 1;
    feeder_stop = 0;
    fork
      feed(0, 1518, 1518, 1, '0, 4);
      feed(1, 64, 1518, 0, '0, 4);
    join_none
    for (int episode = 0; episode < 4; episode++) begin
      repeat ($urandom_range(1, 4 * RoundPeriods * 4)) @(posedge clk);
      stall_channels(1, slice0);
      start = cycle;
      while (!fc_pool_off[1][0]) begin
        @(posedge clk);
        if (cycle - start > 100000) fail_now("slice 0 of side b never turned XOFF");
      end
      xoff_at = cycle;
      rows_at_xoff = int'(pool_used[1][0]);
      while ((sched_xon[0][AZD_PKT_CHANNELS-1:0] & slice0) != '0) begin
        @(posedge clk);
        if (cycle - xoff_at > 4000) fail_now("the XOFF of slice 0 never reached side a");
      end
      gate_at = cycle;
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
      $display("loop episode %0d: pool XOFF to the last channel gated %0d cycles, to the last row %0d cycles, %0d rows gained",
               episode, gate_at - xoff_at, last_row_at - xoff_at, rows_max - rows_at_xoff);
      if (int'(gate_at - xoff_at) > gate_max) gate_max = int'(gate_at - xoff_at);
      if (int'(last_row_at - xoff_at) > loop_max) loop_max = int'(last_row_at - xoff_at);
      if (rows_max - rows_at_xoff > rows_gained_max) rows_gained_max = rows_max - rows_at_xoff;
      stall_channels(1, '0);
      start = cycle;
      while (fc_pool_off[1][0]) begin
        @(posedge clk);
        if (cycle - start > 100000) fail_now("slice 0 of side b never returned to XON");
      end
    end
    feeder_stop = 1;
    $display(
        "FIGURE C2C flow-control loop: at most %0d cycles from the pool reaching POOL_THRESH.XOFF to the last row gained and %0d cycles to the last channel gated at the far side, at most %0d rows gained against the headroom of %0d, 4 episodes, %s, measured by make %s (top_c2c_fc_loop)",
        loop_max, gate_max, rows_gained_max, AZD_POOL_ROWS - AZD_POOL_XOFF_C2C, fc_conditions(),
        make_target);
    if (loop_max > C2cLoopBudget)
      check_fail($sformatf("loop of %0d cycles exceeds the budget of %0d", loop_max, C2cLoopBudget));
    if (rows_gained_max > AZD_POOL_ROWS - AZD_POOL_XOFF_C2C)
      check_fail($sformatf("%0d rows gained past the threshold, headroom %0d", rows_gained_max,
                           AZD_POOL_ROWS - AZD_POOL_XOFF_C2C));
    c2c_drain(400000);
    expect_oob_clean();
    c2c_finish();
  endtask

  // fc_rx_rst_n of side a low for 800 ps, 200 ps after a rising edge of clk, with no edge of fc_clk or
  // fc_rx_clk from that clk edge until 1.2 ns after the assertion. Side a must count one OOB_CRC4 and
  // hold every packet channel at XOFF, from the failure bound on, until a round that began after the
  // pulse has ended, and no data may be lost
  localparam int ShortDelay = 200;
  localparam int ShortWidth = 800;
  localparam int ShortQuiet = 1200;
  localparam int EdgeMargin = 50;
  realtime fc_edge_a = 0;
  realtime fc_rx_edge_a = 0;
  realtime clk_edge = 0;
  always @(posedge fc_clk_a or negedge fc_clk_a) fc_edge_a = $realtime;
  always @(posedge fc_rx_clk_a or negedge fc_rx_clk_a) fc_rx_edge_a = $realtime;
  always @(posedge clk or negedge clk) clk_edge = $realtime;

  // the shortest half period of a side's fc_clk with its offset and the drift
  function automatic real half_min(int side);
    int ppm;
    ppm = g_oob.oob.offset_ppm[side] < 0 ? -g_oob.oob.offset_ppm[side] : g_oob.oob.offset_ppm[side];
    return 11111.0 / 2.0 * (1.0 - real'(ppm + g_oob.oob.drift_ppm) * 1.0e-6);
  endfunction

  task automatic test_c2c_fc_rx_reset_short();
    realtime edge_at;
    realtime fc_before;
    realtime rx_before;
    realtime asserted_at;
    realtime released_at;
    longint unsigned pulse_cycle;
    longint unsigned forced_at;
    longint unsigned xon_first;
    longint unsigned xon_cycles;
    longint unsigned words_at[AZD_PKT_CHANNELS];
    longint unsigned words;
    longint unsigned words_max;
    longint unsigned bad_before[2];
    bit [31:0] count;
    bit seen_low;
    int quiet;
    c2c_start();
    c2c_link_up();
    feeder_stop = 0;
    fork
      feed(0, 64, 1518, 0, '0, 3);
      feed(1, 64, 1518, 0, '0, 3);
    join_none
    repeat (3000 + $urandom_range(2 * int'(round_cycles))) @(posedge clk);
    for (int l = 0; l < 2; l++) bad_before[l] = g_oob.oob.bad_rounds[l];

    // a rising edge of clk with both FC clocks quiet over the window
    quiet = ShortDelay + ShortQuiet + 20;
    pulse_cycle = cycle;
    do begin
      @(posedge clk);
      edge_at = $realtime;
      if (cycle - pulse_cycle > 1000)
        fail_now($sformatf("no rising edge of clk with both FC clocks quiet for %0d ps in 1000 cycles (last edges %0t and %0t)",
                           quiet, fc_edge_a, fc_rx_edge_a));
    end while (!(edge_at - fc_edge_a > EdgeMargin && edge_at - fc_rx_edge_a > EdgeMargin &&
                 fc_edge_a + half_min(0) > edge_at + quiet && fc_rx_edge_a + half_min(1) > edge_at + quiet));
    fc_before = fc_edge_a;
    rx_before = fc_rx_edge_a;
    hold_link_enable[1] = 0;
    #(ShortDelay);
    pulse_cycle = cycle;
    follow_from[0] = pulse_cycle;
    fc_rx_rst_n_a = 0;
    asserted_at = $realtime;
    #1;
    seen_low = side_a.fc_rx_rst_n === 1'b0;
    #(ShortWidth - 1);
    fc_rx_rst_n_a = 1;
    released_at = $realtime;
    if (clk_edge != edge_at)
      fail_now($sformatf("a clk edge at %0t fell inside the fc_rx_rst_n pulse", clk_edge));
    #(ShortQuiet - ShortWidth);
    if (fc_edge_a != fc_before || fc_rx_edge_a != rx_before || !seen_low ||
        asserted_at - edge_at != ShortDelay || released_at - asserted_at != ShortWidth)
      fail_now($sformatf("pulse not as intended: clk edge %0t, low %0t to %0t, last fc_clk edge %0t, last fc_rx_clk edge %0t, port low %0d",
                         edge_at, asserted_at, released_at, fc_edge_a, fc_rx_edge_a, seen_low));
    $display("short reset: fc_rx_rst_n of side a low from %0t to %0t in cycle %0d, clk edge %0t, last fc_clk edge %0t, last fc_rx_clk edge %0t",
             asserted_at, released_at, pulse_cycle, edge_at, fc_before, rx_before);

    // every packet channel at XOFF from the failure bound until a round begun after the pulse ends
    forced_at = pulse_cycle + longint'(fc_bound[1]);
    xon_first = 0;
    xon_cycles = 0;
    words_max = 0;
    while (!(g_oob.oob.last_good_start[1] > pulse_cycle)) begin
      @(negedge clk);
      if (cycle - pulse_cycle > 6 * round_cycles)
        fail_now("no good round from side b reached the model within six rounds of the pulse");
      if (cycle == forced_at)
        for (int c = 0; c < AZD_PKT_CHANNELS; c++) words_at[c] = packer_words(0, c);
      if (cycle >= forced_at && sched_xon[0][AZD_PKT_CHANNELS-1:0] != '0) begin
        if (xon_first == 0) xon_first = cycle;
        xon_cycles++;
      end
    end
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      words = packer_words(0, c) - words_at[c];
      if (words > words_max) words_max = words;
      if (words > xoff_bound_words)
        tb_error($sformatf("side a channel %0d: %0d data words left the packer between cycle %0d and the good round, bound %0d",
                           c, words, forced_at, xoff_bound_words));
    end
    $display("short reset: XOFF required from cycle %0d to cycle %0d, good round begun at cycle %0d; XON seen in %0d of those cycles%0s, at most %0d data words of a channel left the packer",
             forced_at, cycle, g_oob.oob.last_good_start[1], xon_cycles,
             xon_first == 0 ? "" : $sformatf(" from cycle %0d", xon_first), words_max);
    if (xon_cycles != 0)
      tb_error($sformatf("side a scheduler at XON in %0d cycles from cycle %0d, before a good round after the fc_rx_rst_n pulse",
                         xon_cycles, xon_first));

    // the good round sets the states within the bound, then the background checks resume
    repeat (fc_bound[1]) @(posedge clk);
    @(negedge clk);
    if (sched_xon[0][AZD_PKT_CHANNELS-1:0] != g_oob.oob.good_cal[1])
      tb_error($sformatf("side a scheduler XON %h, %0d cycles after the good round %h",
                         sched_xon[0][AZD_PKT_CHANNELS-1:0], fc_bound[1], g_oob.oob.good_cal[1]));
    hold_link_enable[1] = 1;

    // one failure counted for the pulse, none elsewhere
    while (cycle - pulse_cycle < 2000) @(posedge clk);
    counter_read(0, AZD_CNT_OOB_CRC4, count);
    $display("short reset: side a OOB_CRC4 %0d at cycle %0d, 2000 cycles after the pulse", count, cycle);
    if (count != 1) tb_error($sformatf("side a OOB_CRC4 reads %0d after the fc_rx_rst_n pulse, expected 1", count));
    expect_counter(1, AZD_CNT_OOB_CRC4, "OOB_CRC4", 0);
    if (g_oob.oob.bad_rounds[0] != bad_before[0] || g_oob.oob.bad_rounds[1] != bad_before[1])
      fail_now("the out-of-band model saw a failed round, so the pulse was not the only failure");

    repeat (4000) @(posedge clk);
    feeder_stop = 1;
    repeat (2000) @(posedge clk);
    c2c_drain(300000);
    for (int s = 0; s < 2; s++) expect_counter(s, AZD_CNT_ERR_PKTS, "ERR_PKTS", 0);
    c2c_finish();
  endtask

  // test selection within the C2C build
  initial begin
    if (!(selected("selftest_oob") || selected("top_c2c_smoke") || selected("top_c2c_rate_uniform") || selected("top_c2c_rate_64") ||
          selected("top_c2c_errors") || selected("top_c2c_channel_repeat") ||
          selected("top_c2c_oob_faults") || selected("top_c2c_reset_domains") ||
          selected("top_c2c_sink_stall") || selected("top_c2c_lane_fail") ||
          selected("top_c2c_fc_loop") || selected("top_framing_count_all") || selected("top_beat_error_count") ||
          selected("top_c2c_framing_count") || selected("top_c2c_place_count") || selected("top_c2c_fc_rx_pulse") ||
          selected("top_c2c_fc_rx_short")))
      fail_now($sformatf("unknown test %s for the C2C build", test_name));
  end

  // the receive errors of the C2C build: framing bits on every kind of block, and words out of
  // place in a beat
  task automatic c2c_fault_start(int high);
    phy_ab.retimer_all(1, 0, 0);
    phy_ba.retimer_all(1, 0, 0);
    phy_ab.track = 1;
    phy_ba.track = 1;
    c2c_start();
    set_sinks(0, 900, 2, 100);
    set_sinks(1, 900, 2, 100);
    c2c_link_up();
    error_free = 0;
    refm.shape_check = 0;
    refm.flag_allowed[0] = 1;
    refm.flag_allowed[1] = 1;
    feeder_stop = 0;
    fork
      feed(0, 1, high, 0, '0, 3);
      feed(1, 1, high, 0, '0, 3);
    join_none
    repeat (2 * metaframe_cycles()) @(posedge clk);
  endtask

  task automatic c2c_fault_end();
    repeat (2000) @(posedge clk);
    feeder_stop = 1;
    repeat (2000) @(posedge clk);
    flush_round();
    c2c_drain(300000);
    c2c_finish();
  endtask

  task automatic test_c2c_framing_count();
    c2c_fault_start(1518);
    for (int d = 0; d < 2; d++) framing_steps_all_lanes(d);
    c2c_fault_end();
  endtask

  task automatic test_c2c_place_count();
    c2c_fault_start(200);
    for (int round = 0; round < 2; round++)
    for (int d = 0; d < 2; d++)
    for (int kind = phy_ab.BeatFaultThirdBurst; kind <= phy_ab.BeatFaultIdleAtEnd; kind++)
    beat_fault_step(d, kind, 0, beat_fault_name(kind));
    c2c_fault_end();
  endtask

  // fc_rx_rst_n low for 800 ps from 200 ps after a core clock edge, with no fc_rx_clk edge in that
  // time: one OOB_CRC4, and every channel XOFF until a good round that started after the receive
  // domain left reset has reached the core
  realtime fc_rx_edge[2] = '{0.0, 0.0};
  always @(fc_rx_clk_a) fc_rx_edge[0] = $realtime;
  always @(fc_rx_clk_b) fc_rx_edge[1] = $realtime;

  task automatic fc_rx_reset_pulse(int side);
    realtime start;
    longint unsigned pulsed;
    longint unsigned released;
    longint unsigned held;
    bit [31:0] count;
    int s;
    s = side;
    reg_write(side, AZD_REG_CNT_BASE + 12'(4 * AZD_CNT_OOB_CRC4), 0);
    // the forced XOFF can only be seen from channels at XON
    pulsed = cycle;
    while (sched_xon[s][AZD_PKT_CHANNELS-1:0] == '0) begin
      if (cycle - pulsed > 4 * round_cycles)
        fail_now($sformatf("side %0d has no channel at XON before the short receive reset", s));
      @(negedge clk);
    end
    hold_link_enable[1-side] = 0;
    if (side == 0) @(fc_rx_clk_a);
    else @(fc_rx_clk_b);
    @(posedge clk);
    #200;
    start = $realtime;
    if (side == 0) fc_rx_rst_n_a = 0;
    else fc_rx_rst_n_b = 0;
    #800;
    if (side == 0) fc_rx_rst_n_a = 1;
    else fc_rx_rst_n_b = 1;
    #400;
    if (fc_rx_edge[side] >= start)
      fail_now($sformatf("side %0d fc_rx_clk edge within 1.2 ns of the short reset", side));
    pulsed = cycle;
    released = 0;
    held = 0;
    repeat (8) @(posedge clk);
    forever begin
      @(negedge clk);
      if (released == 0 && (side == 0 ? side_a.fc_rx_active : side_b.fc_rx_active)) released = cycle;
      if (released != 0 && g_oob.oob.last_good_start[1-side] > released &&
          cycle >= g_oob.oob.last_good_end[1-side] + fc_bound[1-side])
        break;
      held++;
      if (sched_xon[s][AZD_PKT_CHANNELS-1:0] != '0 &&
          !(released != 0 && g_oob.oob.last_good_start[1-side] > released))
        fail_now($sformatf("side %0d scheduler XON %h %0d cycles after a short fc_rx_rst_n at cycle %0d, before a good round",
                           s, sched_xon[s][AZD_PKT_CHANNELS-1:0], cycle - pulsed, pulsed));
      if (cycle - pulsed > 6 * round_cycles)
        fail_now($sformatf("no good round reached side %0d within six rounds of a short receive reset", s));
    end
    @(negedge clk);
    if (sched_xon[s][AZD_PKT_CHANNELS-1:0] != g_oob.oob.good_cal[1-side])
      fail_now($sformatf("side %0d XON %h after a short receive reset, round %h", s,
                         sched_xon[s][AZD_PKT_CHANNELS-1:0], g_oob.oob.good_cal[1-side]));
    hold_link_enable[1-side] = 1;
    if (cycle - pulsed < 2000) repeat (2000 - int'(cycle - pulsed)) @(posedge clk);
    counter_read(side, AZD_CNT_OOB_CRC4, count);
    $display("side %0d short fc_rx_rst_n at cycle %0d: receive domain out of reset at %0d, XOFF checked for %0d cycles, OOB_CRC4 %0d",
             side, pulsed, released, held, count);
    if (count != 1)
      fail_now($sformatf("side %0d OOB_CRC4 reads %0d after a short fc_rx_rst_n, expected 1", side, count));
    repeat (2 * round_cycles) @(posedge clk);
  endtask

  task automatic test_c2c_fc_rx_pulse();
    c2c_start();
    set_sinks(0, 900, 2, 50);
    set_sinks(1, 900, 2, 50);
    c2c_link_up();
    refm.shape_check = 0;
    feeder_stop = 0;
    fork
      feed(0, 1, 1600, 0, '0, 3);
      feed(1, 1, 1600, 0, '0, 3);
    join_none
    repeat (3000) @(posedge clk);
    for (int k = 0; k < 4; k++) fc_rx_reset_pulse(k % 2);
    repeat (2000) @(posedge clk);
    feeder_stop = 1;
    repeat (2000) @(posedge clk);
    flush_round();
    c2c_drain(300000);
    c2c_finish();
  endtask

  initial if (selected("selftest_oob")) test_c2c_selftest_oob();
  initial if (selected("top_c2c_framing_count")) test_c2c_framing_count();
  initial if (selected("top_c2c_place_count")) test_c2c_place_count();
  initial if (selected("top_c2c_fc_rx_pulse")) test_c2c_fc_rx_pulse();
  initial if (selected("top_c2c_smoke")) test_c2c_smoke();
  initial if (selected("top_c2c_rate_uniform")) c2c_measure("uniform 64..1518-byte packets, all channels", 64, 1518, 0.92);
  initial if (selected("top_c2c_rate_64")) c2c_measure("64-byte packets, all channels", 64, 64, 0.85);
  initial if (selected("top_c2c_errors")) test_c2c_errors();
  initial if (selected("top_c2c_channel_repeat")) test_c2c_channel_repeat();
  initial if (selected("top_c2c_oob_faults")) test_c2c_oob_faults();
  initial if (selected("top_c2c_reset_domains")) test_c2c_reset_domains();
  initial if (selected("top_c2c_sink_stall")) test_c2c_sink_stall();
  initial if (selected("top_c2c_lane_fail")) test_c2c_lane_fail();
  initial if (selected("top_c2c_fc_loop")) test_c2c_fc_loop();
  initial if (selected("top_c2c_fc_rx_short")) test_c2c_fc_rx_reset_short();

end
`endif
