// a burst already sized keeps the values it was sized with, so after each write of BURST the
// decoders accept either setting for a while, and a packet open in that time is not held to the
// sizing rule
localparam int SettingsSettleCycles = 2000;

function automatic void decoders_burst(int side, int max_words, int short_words, bit min_enable,
                                       bit forget);
  if (side == 0) begin
    dec_ab.burst_max_words = max_words;
    dec_ab.burst_short_words = short_words;
    dec_ab.burst_min_enable = min_enable;
    dec_pk_a.burst_max_words = max_words;
    dec_pk_a.burst_min_enable = min_enable;
  end else begin
    dec_ba.burst_max_words = max_words;
    dec_ba.burst_short_words = short_words;
    dec_ba.burst_min_enable = min_enable;
    dec_pk_b.burst_max_words = max_words;
    dec_pk_b.burst_min_enable = min_enable;
  end
  if (forget)
    for (int c = 0; c < AZD_CHANNELS; c++) begin
      if (side == 0) begin
        dec_ab.packet_open[c]   = 0;
        dec_pk_a.packet_open[c] = 0;
      end else begin
        dec_ba.packet_open[c]   = 0;
        dec_pk_b.packet_open[c] = 0;
      end
    end
endfunction

function automatic void decoders_split_check(bit on);
  on = on && !$test$plusargs("no_split_check");
  dec_ab.split_check = on;
  dec_ba.split_check = on;
  dec_pk_a.split_check = on;
  dec_pk_b.split_check = on;
endfunction

// BURST and BurstMin of one side, in the order that keeps every step legal
task automatic burst_write(int side, bit [31:0] burst, bit min_enable);
  if (!min_enable) reg_write(side, AZD_REG_CTRL, CtrlDefault & ~(1 << AZD_CTRL_BURST_MIN_EN));
  reg_write(side, AZD_REG_BURST, burst);
  if (min_enable) reg_write(side, AZD_REG_CTRL, CtrlDefault);
endtask

// one change of BURST and BurstMin on both sides in mid-traffic, and the settling time after it
task automatic burst_setting(int max_words, int short_words, bit min_enable);
  bit [31:0] burst;
  int old_max;
  int old_short;
  bit old_min;
  old_max = dec_ab.burst_max_words;
  old_short = dec_ab.burst_short_words;
  old_min = dec_ab.burst_min_enable;
  burst = (max_words << AZD_BURST_MAX_LO) | (short_words << AZD_BURST_SHORT_LO) |
      (AZD_BURST_MIN_DEFAULT << AZD_BURST_MIN_LO);
  $display("cycle %0d: BURST from MAX %0d SHORT %0d BurstMin %0s to MAX %0d SHORT %0d BurstMin %0s",
           cycle, old_max, old_short, old_min ? "on" : "off", max_words, short_words,
           min_enable ? "on" : "off");
  decoders_split_check(0);
  for (int s = 0; s < 2; s++)
    decoders_burst(s, old_max > max_words ? old_max : max_words,
                   old_short < short_words ? old_short : short_words, min_enable, 1);
  set_burst_bounds(old_max > max_words ? old_max : max_words);
  fork
    burst_write(0, burst, min_enable);
    burst_write(1, burst, min_enable);
  join
  repeat (SettingsSettleCycles) @(posedge clk);
  for (int s = 0; s < 2; s++) decoders_burst(s, max_words, short_words, min_enable, 1);
  set_burst_bounds(max_words);
  decoders_split_check(1);
endtask

// BURST.MAX lowered from 32 to 24 and 16 words and raised again under 2000 to 4000-byte packets
// (mode max), or BURST.SHORT raised from 8 to 17..32 words with BurstMin off under 1 to 300-byte
// packets and doorbells (mode short); each channel's data exact, every checker on
task automatic test_burst_change(string mode);
  int low;
  int high;
  longint unsigned start;
  power_on();
  link_up(40 * mf_len + 20000);
  low = mode == "max" ? 2000 : 1;
  high = mode == "max" ? 4000 : 300;
  feeder_stop = 0;
  fork
    feed(0, low, high, 0, '0, 4);
    feed(1, low, high, 0, '0, 4);
  join_none

  // doorbells throughout, so that messages are merged around every change of BurstShort
  if (mode == "short")
    fork
      while (!feeder_stop) begin
        repeat (8 + $urandom_range(40)) @(posedge clk);
        side_a.doorbell.push({$urandom, $urandom});
        side_b.doorbell.push({$urandom, $urandom});
      end
    join_none
  repeat (2 * mf_len) @(posedge clk);

  if (mode == "max") begin
    burst_setting(24, 8, 1);
    burst_setting(16, 8, 1);
    burst_setting(32, 8, 1);
    burst_setting(16, 8, 1);
  end else begin
    burst_setting(32, 17 + $urandom_range(15), 0);
    burst_setting(32, 32, 0);
    burst_setting(32, 8, 1);
    burst_setting(32, 17 + $urandom_range(15), 0);
  end
  repeat (2 * mf_len) @(posedge clk);
  feeder_stop = 1;

  start = cycle;
  while (side_a.doorbell.to_send.size() + side_b.doorbell.to_send.size() != 0 ||
         refm.db_expected[0].size() + refm.db_expected[1].size() != 0) begin
    if (cycle - start > 200000)
      fail_now($sformatf(
               "doorbells not delivered: %0d and %0d waiting",
               refm.db_expected[0].size(),
               refm.db_expected[1].size()
               ));
    repeat (32) @(posedge clk);
  end
  drain(300000);
  finish_test();
endtask

// RETRY.UNACK_LIMIT lowered on side a while at least 120 beats are unacknowledged, and taken up by
// clearing CTRL.LINK_EN for 50 cycles. Once the beats outstanding fall to the new limit they must
// stay within it. The limit is then raised again the same way and the traffic drains.
task automatic test_unack_limit_change();
  int limit;
  int in_force;
  int outstanding;
  int most;
  bit [31:0] value;
  longint unsigned start;
  if (!$value$plusargs("unack_new=%d", limit)) limit = 8;
  in_force = limit < 8 ? 8 : limit;
  // the deskew window full both ways gives the longest round trip
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.set_skew(l, l == 3 ? AZD_DESKEW_MAX_SKEW : 0);
    phy_ba.set_skew(l, l == 11 ? AZD_DESKEW_MAX_SKEW : 0);
  end
  power_on();
  link_up(40 * mf_len + 20000);
  feeder_stop = 0;
  fork
    feed(0, 1518, 1518, 0, '0, 4);
    feed(1, 1518, 1518, 0, '0, 4);
  join_none

  start = cycle;
  do begin
    @(posedge clk);
    outstanding = int'(AZD_SEQ_W'(tx_next[0] - tx_acked[0]));
    if (cycle - start > 20000) fail_now("side a never had 120 beats unacknowledged");
  end while (outstanding < 120);
  $display("cycle %0d: %0d beats unacknowledged at side a, RETRY %0d, CTRL.LINK_EN cleared", cycle,
           outstanding, limit);
  error_free = 0;
  reg_write(0, AZD_REG_RETRY, limit);
  reg_write(0, AZD_REG_CTRL, CtrlDefault & ~(1 << AZD_CTRL_LINK_EN));
  repeat (50) @(posedge clk);
  reg_write(0, AZD_REG_CTRL, CtrlDefault);
  reg_read(0, AZD_REG_RETRY, value);
  if (value[7:0] != 8'(limit))
    fail_now($sformatf("RETRY reads %0d after a write of %0d", value, limit));
  link_up(40 * mf_len + 20000);
  if (unack_limit[0] != 8'(limit))
    fail_now($sformatf("side a uses RETRY.UNACK_LIMIT %0d, %0d written", unack_limit[0], limit));

  // the window holds the new limit from the first cycle the count falls to it
  start = cycle;
  do begin
    @(posedge clk);
    outstanding = int'(AZD_SEQ_W'(tx_next[0] - tx_acked[0]));
    if (cycle - start > 40000)
      fail_now($sformatf("side a still has %0d beats unacknowledged", outstanding));
  end while (outstanding > in_force);
  most = 0;
  repeat (20000) begin
    @(posedge clk);
    outstanding = int'(AZD_SEQ_W'(tx_next[0] - tx_acked[0]));
    if (outstanding > most) most = outstanding;
  end
  $display("side a at RETRY.UNACK_LIMIT %0d: at most %0d beats unacknowledged over 20000 cycles",
           limit, most);
  if (most > in_force)
    check_fail($sformatf("%0d beats unacknowledged with a limit of %0d", most, in_force));
  if (most == 0) check_fail("side a numbered no beat at the new limit");

  reg_write(0, AZD_REG_RETRY, AZD_UNACK_LIMIT_DEFAULT);
  reg_write(0, AZD_REG_CTRL, CtrlDefault & ~(1 << AZD_CTRL_LINK_EN));
  repeat (50) @(posedge clk);
  reg_write(0, AZD_REG_CTRL, CtrlDefault);
  link_up(40 * mf_len + 20000);
  repeat (mf_len) @(posedge clk);
  feeder_stop = 1;
  drain(300000);
  finish_test();
endtask

function automatic bit settings_selected();
  return selected("top_unack_limit_change") || selected("top_burst_max_change") ||
      selected("top_burst_short_change");
endfunction

initial if (selected("top_unack_limit_change")) test_unack_limit_change();
initial if (selected("top_burst_max_change")) test_burst_change("max");
initial if (selected("top_burst_short_change")) test_burst_change("short");
