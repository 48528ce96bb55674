// testbench self-test: reference lane stream through the PHY model into the monitors
task automatic test_selftest_phy();
  bit [57:0] state;
  bit [63:0] key;
  bit [23:0] crc24;
  bit [31:0] crc32;
  int base_lane;
  int stuck_lane;
  int index;
  int matched;
  longint expected;
  longint difference;
  longint period;

  // known answers from a separate implementation of the link format's definitions
  crc24 = crc24_word(AZD_CRC24_INIT, 64'h0123456789ABCDEF);
  crc24 = crc24_word(crc24, 64'hFEDCBA9876543210);
  crc24 = crc24_word(crc24, 64'h8000000000000000);
  crc32 = crc32_word(AZD_CRC32_INIT, 64'h0123456789ABCDEF);
  crc32 = crc32_word(crc32, 64'hFEDCBA9876543210);
  crc32 = crc32_word(crc32, 64'h8000000000000000);
  state = lane_seed(3);
  key   = scramble_word(64'd0, state);
  if (crc24 != 24'hD3CEC8 || crc32 != 32'h69495E0E || key != 64'h897173D3EB9FF705 ||
  state != 58'h17173D3EB9FF705)
    fail_now($sformatf(
             "known answers: crc24 %h crc32 %h key %h state %h", crc24, crc32, key, state));

  // worked examples of the link format
  state = lane_seed(0);
  key   = scramble_word(64'd0, state);
  if (key != 64'h8A7173D3EB99F705 || state != 58'h27173D3EB99F705)
    fail_now("lane 0 keystream example");
  state = lane_seed(15);
  key   = scramble_word(64'd0, state);
  if (key != 64'h857173D3EB87F706 || state != 58'h17173D3EB87F706)
    fail_now("lane 15 keystream example");
  crc24 = crc24_word(AZD_CRC24_INIT, 64'h0706050403020100);
  crc24 = crc24_word(crc24, 64'h0F0E0D0C0B0A0908);
  crc24 = crc24_word(crc24, 64'h91FFFF0503000000);
  if (crc24 != 24'hBF391E) fail_now($sformatf("CRC24 example 1 gives %h", crc24));
  if (crc24_word(AZD_CRC24_INIT, 64'hA600002A07000000) != 24'h596A4D) fail_now("CRC24 example 2");
  if ((crc24_word(AZD_CRC24_INIT, 64'hE1FFFF0312000000) ^ 24'hA7) != 24'hE826A5)
    fail_now("CRC24 example 3");
  if (crc24_word(AZD_CRC24_INIT, 64'h8000000000000000) != 24'h29C245)
    fail_now("idle word of unused lanes");
  crc32 = crc32_word(AZD_CRC32_INIT, AZD_SYNC_WORD);
  crc32 = crc32_word(crc32, 64'h28DEAD5EED123457);
  for (int i = 0; i < 60; i++) crc32 = crc32_word(crc32, 64'd0);
  crc32 = crc32_word(crc32, 64'h67FFFE0900000000);
  if (crc32 != 32'hE914BCE9) fail_now($sformatf("CRC32 example gives %h", crc32));

  // skew from 0 to exactly 32 blocks and a retimer on every lane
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
  dec_ab.record = 1;
  dec_ab.burst_min_enable = 0;
  dec_ab.burst_short_words = 0;
  base_lane = $urandom_range(Lanes - 1);
  for (int l = 0; l < Lanes; l++)
    phy_ab.set_skew(l, l == base_lane ? 0 : (l == (base_lane + 5) % Lanes ? 32 : $urandom_range(32
                    )));
  gen_active = 1;
  repeat (12 * mf_len) @(posedge clk);
  period = mf_len * 67 / 64;
  for (int l = 0; l < Lanes; l++) begin
    if (!mon_rx_b.mf_locked[l]) fail_now($sformatf("receive monitor lane %0d not locked", l));
    difference = longint'(mon_rx_b.sync_cycle[l]) - longint'(mon_rx_b.sync_cycle[base_lane]);
    if (difference < -2) difference += period;
    if (difference > period - 2) difference -= period;
    expected = 67 * phy_ab.skew_blocks[l];
    if (64 * difference + 128 < expected || 64 * difference > expected + 128)
      fail_now($sformatf("lane %0d skew %0d bits seen, %0d set", l, 64 * difference, expected));
  end
  if (dec_ab.bursts.size() < 100)
    fail_now($sformatf("only %0d bursts decoded", dec_ab.bursts.size()));
  index = -1;
  for (int i = 0; i + 2 < gen.bursts.size() && index < 0; i++)
    if (gen.bursts[i].channel == dec_ab.bursts[0].channel && gen.bursts[i].words == dec_ab.bursts[0].words &&
    gen.bursts[i].channel == dec_ab.bursts[0].channel && gen.bursts[i+1].channel == dec_ab.bursts[1].channel &&
    gen.bursts[i+1].words == dec_ab.bursts[1].words && gen.bursts[i+2].words == dec_ab.bursts[2].words)
      index = i;
  if (index < 0) fail_now("decoded bursts not found in the generated stream");
  matched = 0;
  foreach (dec_ab.bursts[i]) begin
    if (index + i >= gen.bursts.size()) break;
    if (dec_ab.bursts[i].channel != gen.bursts[index+i].channel || dec_ab.bursts[i].sop != gen.bursts[index+i].sop ||
    dec_ab.bursts[i].eop != gen.bursts[index+i].eop || dec_ab.bursts[i].bytes != gen.bursts[index+i].bytes)
      fail_now($sformatf(
               "burst %0d decoded as channel %0d %0d bytes, generated channel %0d %0d bytes",
               i,
               dec_ab.bursts[i].channel,
               dec_ab.bursts[i].bytes,
               gen.bursts[index+i].channel,
               gen.bursts[index+i].bytes
               ));
    matched++;
  end
  $display("self-test: %0d bursts matched, %0d beats", matched, gen.beats);

  // 8-lane map on a health vector with holes, then back to 16 lanes
  health_value = 16'hF5BD;
  health_override = 1;
  gen.map_lanes = 16'h05BD;
  gen.map8_request = 1;
  dec_ab.bursts.delete();
  repeat (4 * mf_len) @(posedge clk);
  gen.map8_request = 0;
  repeat (3 * mf_len) @(posedge clk);
  if (mon_ab.map_changes != 2)
    fail_now($sformatf("transmit monitor made %0d map changes, expected 2", mon_ab.map_changes));
  if (dec_ab.bursts.size() < 50)
    fail_now($sformatf("only %0d bursts decoded across the map change", dec_ab.bursts.size()));
  health_override = 0;

  // retimer: skip words inserted and deleted, the receive monitor keeps lock and CRC32
  phy_ab.retimer_all(1, 300, 300);
  repeat (16 * mf_len) @(posedge clk);
  for (int l = 0; l < Lanes; l++) begin
    if (phy_ab.rt_inserted[l] + phy_ab.rt_deleted[l] == 0)
      fail_now($sformatf("retimer idle on lane %0d", l));
    if (mon_rx_b.crc32_errors[l] != 0 || mon_rx_b.lock_losses[l] != 0 || !mon_rx_b.mf_locked[l])
      fail_now($sformatf(
               "receive monitor lane %0d: %0d CRC32 errors, %0d lock losses after retiming",
               l,
               mon_rx_b.crc32_errors[l],
               mon_rx_b.lock_losses[l]
               ));
  end

  // impairments are seen by the receive monitor
  phy_ab.burst_error(2, 40);
  stuck_lane = 7;
  repeat (2 * mf_len) @(posedge clk);
  if (mon_rx_b.crc32_errors[2] + mon_rx_b.lock_losses[2] + mon_rx_b.mf_losses[2] + mon_rx_b.framing_errors[2] +
  mon_rx_b.scrambler_mismatches[2] == 0)
    fail_now("burst error on lane 2 not seen");
  phy_ab.stick(stuck_lane, 1);
  repeat (mf_len) @(posedge clk);
  if (mon_rx_b.locked[stuck_lane]) fail_now("stuck lane still locked");
  phy_ab.unstick(stuck_lane);
  phy_ab.set_error_rate(4, 1e-2);
  repeat (512) @(posedge clk);
  if (phy_ab.flips[4] < 200 || phy_ab.flips[4] > 500)
    fail_now($sformatf("random errors: %0d flips on lane 4", phy_ab.flips[4]));
  phy_ab.set_error_rate(4, 0.0);
  if (mon_ab.errors != 0 || dec_ab.errors != 0)
    fail_now("transmit monitor reported errors on the reference stream");
  gen_active = 0;
  finish_test();
endtask

// testbench self-test: every format fault of the reference stream is caught by the transmit monitors
task automatic test_selftest_faults();
  int reports_before;
  internal_checks_required = 0;
  error_free = 0;
  side_a.port_checks = 0;
  side_b.port_checks = 0;
  #1;
  rst_n_a = 0;
  rst_n_b = 0;
  gen.mf_len = mf_len;
  mon_ab.mf_len = mf_len;
  mon_ab.quiet = 1;
  dec_ab.quiet = 1;
  dec_ab.burst_min_enable = 0;
  dec_ab.burst_short_words = 0;
  gen_active = 1;
  repeat (8 * mf_len) @(posedge clk);
  if (mon_ab.errors + dec_ab.errors != 0 || dec_ab.beats == 0)
    fail_now("reference stream not clean");
  for (int fault = 1; fault <= 6; fault++) begin
    reports_before = mon_ab.errors + dec_ab.errors;
    gen.fault = fault;
    repeat (3 * mf_len) @(posedge clk);
    gen.fault = 0;
    repeat (2) @(posedge clk);
    if (mon_ab.errors + dec_ab.errors == reports_before)
      fail_now($sformatf("format fault %0d not caught", fault));
    $display("self-test: format fault %0d caught, %0d reports", fault,
             mon_ab.errors + dec_ab.errors - reports_before);
    mon_ab.request_restart();
    repeat (6 * mf_len) @(posedge clk);
  end
  mon_ab.errors = 0;
  dec_ab.errors = 0;
  gen_active = 0;
  finish_test();
endtask

// testbench self-test: stream source into sink through the scoreboard
task automatic test_selftest_axis();
  internal_checks_required = 0;
  error_free = 0;
  side_a.port_checks = 0;
  side_b.port_checks = 0;
  #1;
  rst_n_a = 0;
  rst_n_b = 0;
  loop_src.check_space = 0;
  loop_src.random_sizes = 1;
  loop_src.gap_permille = 200;
  loop_sink.ready_permille = 600;
  loop_sink.chan_off_permille = 20;
  loop_sink.chan_on_permille = 100;
  loop_active = 1;
  for (int i = 0; i < 400; i++)
    loop_src.push(refm.make_packet(2 * $urandom_range(31), size_mixed(2000)));
  while (loop_src.queued() != 0 || refm.outstanding(
      0
  ) != 0) begin
    if (cycle > 100000) fail_now("loop not drained");
    @(posedge clk);
  end
  if (refm.delivered_packets[0] != 400)
    fail_now($sformatf("%0d packets delivered", refm.delivered_packets[0]));

  // the scoreboard rejects a changed byte, a duplicate, a missing packet and a stray error flag, and accepts
  // loss or a flagged part of a packet only inside a loss window
  begin
    azd_pkt packet[6];
    azd_pkt copy;
    int errors_before;
    refm.max_reports = 0;
    errors_before = refm.errors;
    for (int i = 0; i < 6; i++) packet[i] = refm.make_packet(4, 40 + 60 * i);
    copy = new(0, 4);

    refm.send(1, packet[0], cycle);
    copy.data = packet[0].data;
    copy.data[20] ^= 8'h01;
    refm.deliver(1, 4, copy, 0, cycle);
    if (refm.errors != errors_before + 1) fail_now("scoreboard missed a changed byte");

    refm.send(1, packet[1], cycle);
    copy.data = packet[1].data;
    refm.deliver(1, 4, copy, 0, cycle);
    refm.deliver(1, 4, copy, 0, cycle);
    if (refm.errors != errors_before + 2) fail_now("scoreboard missed a duplicate");

    refm.send(1, packet[2], cycle);
    refm.send(1, packet[3], cycle);
    copy.data = packet[3].data;
    refm.deliver(1, 4, copy, 0, cycle);
    refm.deliver(1, 4, copy, 0, cycle);
    if (refm.errors != errors_before + 3) fail_now("scoreboard missed a lost packet");

    refm.send(1, packet[4], cycle);
    copy.data = packet[4].data[0:15];
    refm.deliver(1, 4, copy, 1, cycle);
    if (refm.errors != errors_before + 4) fail_now("scoreboard missed a stray error flag");

    refm.send(1, packet[5], cycle);
    refm.send(1, refm.make_packet(4, 200), cycle);
    refm.open_loss_window(1);
    copy.data = refm.expected[1][4][1].data[64:199];
    refm.deliver(1, 4, copy, 1, cycle);
    if (refm.errors != errors_before + 4 || refm.outstanding(1) != 0)
      fail_now("scoreboard refused a lost packet and a flagged part inside a loss window");
    refm.close_loss_window(1);
    refm.errors = errors_before;
    refm.max_reports = 20;
    refm.lost_packets[1] = 0;
  end
  loop_active = 0;
  finish_test();
endtask

// a few packets per slice each way
task automatic test_smoke();
  int channels[] = '{0, 1, 2, 3, 62, 63};
  power_on();
  link_up(40 * mf_len + 20000);
  for (int i = 0; i < 24; i++) begin
    send(0, channels[$urandom_range(channels.size()-1)], size_mixed(600));
    send(1, channels[$urandom_range(channels.size()-1)], size_mixed(600));
  end
  if (tunnel) tunnel_traffic(1);
  drain(20000);
  finish_test();
endtask

// axi writes and reads through the tunnel and doorbells, both ways
task automatic tunnel_traffic(int rounds);
  bit [AZD_DB_W-1:0] message;
  fork
    for (int i = 0; i < rounds; i++) begin
      side_a.axi_master.write($urandom_range(63), 64'h1000 * (i + 1), 1 + $urandom_range(3));
      side_a.axi_master.read($urandom_range(63), 64'h1000 * (i + 1), 1 + $urandom_range(3));
    end
    for (int i = 0; i < rounds; i++) begin
      side_b.axi_master.write($urandom_range(63), 64'h2000 * (i + 1), 1 + $urandom_range(3));
      side_b.axi_master.read($urandom_range(63), 64'h2000 * (i + 1), 1 + $urandom_range(3));
    end
  join
  for (int i = 0; i < rounds; i++) begin
    message = {$urandom, $urandom};
    side_a.doorbell.push(message);
    message = {$urandom, $urandom};
    side_b.doorbell.push(message);
  end
  repeat (2000) @(posedge clk);
  if (side_a.doorbell.sent != rounds || side_b.doorbell.sent != rounds)
    fail_now("doorbells not accepted");
  if (side_b.doorbell.received != side_a.doorbell.sent_data || side_a.doorbell.received != side_b.doorbell.sent_data)
    fail_now("doorbells not delivered once and in order");
endtask

// every channel, sizes 1 to 2048, random ingress interleaving, gaps, TREADY and chan_ready
task automatic test_all_channels();
  power_on();
  set_sources(0, 1, 1, 200);
  set_sources(1, 1, 1, 200);
  set_sinks(0, 700, 5, 50);
  set_sinks(1, 700, 5, 50);
  link_up(40 * mf_len + 20000);
  for (int round = 0; round < 4; round++)
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      send(0, c, size_mixed(2048));
      send(1, c, size_mixed(2048));
    end
  drain(150000);
  finish_test();
endtask

// burst sizing seen on the lanes, one packet per channel, with BurstMin and then without
function automatic void burst_split(int bytes, int max_bytes, int min_bytes, bit min_enable,
                                    ref int sizes[$]);
  int left;
  left = bytes;
  while (left > 0)
  if (min_enable && left >= max_bytes + min_bytes) begin
    sizes.push_back(max_bytes);
    left -= max_bytes;
  end else if (min_enable && left > max_bytes) begin
    sizes.push_back(max_bytes - min_bytes);
    left -= max_bytes - min_bytes;
  end else if (!min_enable && left > max_bytes) begin
    sizes.push_back(max_bytes);
    left -= max_bytes;
  end else begin
    sizes.push_back(left);
    left = 0;
  end
endfunction

task automatic split_round(bit min_enable, int first_channel);
  int lengths[] = '{513, 600, 300, 320, 257, 256, 65, 1518, 64, 1};
  int expected[$];
  int seen[$];
  int channel;
  dec_ab.bursts.delete();
  dec_ab.burst_min_enable   = min_enable;
  dec_pk_a.burst_min_enable = min_enable;
  foreach (lengths[i]) send(0, first_channel + 2 * i, lengths[i]);
  drain(20000);
  foreach (lengths[i]) begin
    channel = first_channel + 2 * i;
    expected.delete();
    seen.delete();
    burst_split(lengths[i], 256, 64, min_enable, expected);
    foreach (dec_ab.bursts[b])
    if (dec_ab.bursts[b].channel == channel) begin
      seen.push_back(dec_ab.bursts[b].bytes);
      if (dec_ab.bursts[b].sop != (seen.size() == 1) || dec_ab.bursts[b].eop != (seen.size() == expected.size()))
        fail_now($sformatf(
                 "%0d-byte packet: burst %0d SOP %0d EOP %0d",
                 lengths[i],
                 seen.size(),
                 dec_ab.bursts[b].sop,
                 dec_ab.bursts[b].eop
                 ));
    end
    if (seen != expected)
      fail_now($sformatf(
               "%0d-byte packet split %p on the lanes, expected %p (BurstMin %0d)",
               lengths[i],
               seen,
               expected,
               min_enable
               ));
    $display("%0d-byte packet split %p on the lanes (BurstMin %0d)", lengths[i], seen,
             min_enable);
  end
endtask

task automatic test_burst_split();
  power_on();
  reg_write(0, AZD_REG_BURST,
            (32 << AZD_BURST_MAX_LO) | (8 << AZD_BURST_SHORT_LO) | (8 << AZD_BURST_MIN_LO));
  reg_write(0, AZD_REG_CTRL, CtrlDefault);
  link_up(40 * mf_len + 20000);
  dec_ab.record = 1;
  split_round(1, 1);
  reg_write(0, AZD_REG_CTRL, CtrlDefault & ~(1 << AZD_CTRL_BURST_MIN_EN));
  repeat (16) @(posedge clk);
  split_round(0, 20);
  finish_test();
endtask

// sinks stall two channels until they reach XOFF at the far scheduler; release drains everything
task automatic test_sink_xoff();
  bit [AZD_PKT_CHANNELS-1:0] stalled;
  bit [31:0] xon0;
  bit [31:0] xon1;
  bit [63:0] xon;
  longint unsigned start;
  power_on();
  link_up(40 * mf_len + 20000);
  stalled = '0;
  stalled[2*$urandom_range(31)] = 1;
  stalled[2*$urandom_range(31)+1] = 1;
  stall_channels(1, stalled);
  for (int round = 0; round < 12; round++)
    for (int c = 0; c < AZD_PKT_CHANNELS; c++)
      if (stalled[c] || round < 3) send(0, c, size_uniform(64, 1518));
  for (int c = 0; c < AZD_PKT_CHANNELS; c++) send(1, c, size_uniform(64, 1518));

  start = cycle;
  do begin
    repeat (64) @(posedge clk);
    reg_read(0, AZD_REG_XON_STATUS0, xon0);
    reg_read(0, AZD_REG_XON_STATUS1, xon1);
    xon = {xon1, xon0};
    if (cycle - start > 60000)
      fail_now($sformatf("stalled channels never XOFF at the transmitter (XON %h)", xon));
  end while ((xon & stalled) != 0);
  $display("stalled channels XOFF at the far scheduler after %0d cycles", cycle - start);
  repeat (4000) @(posedge clk);
  stall_channels(1, '0);
  drain(200000);
  finish_test();
endtask

// skew of exactly 32 blocks on one lane, or random skew up to 32 on every lane
task automatic test_skew32();
  int zero_lane;
  int full_lane;
  zero_lane = $urandom_range(Lanes - 1);
  full_lane = (zero_lane + 1 + $urandom_range(Lanes - 2)) % Lanes;
  for (int l = 0; l < Lanes; l++) begin
    if (random_skew) begin
      phy_ab.set_skew(l,
                      l == zero_lane ? 0 : l == full_lane ? AZD_DESKEW_MAX_SKEW : $urandom_range(
                      AZD_DESKEW_MAX_SKEW));
      phy_ba.set_skew(l,
                      l == full_lane ? 0 : l == zero_lane ? AZD_DESKEW_MAX_SKEW : $urandom_range(
                      AZD_DESKEW_MAX_SKEW));
    end else begin
      phy_ab.set_skew(l, l == full_lane ? AZD_DESKEW_MAX_SKEW : 0);
      phy_ba.set_skew(l, l == zero_lane ? AZD_DESKEW_MAX_SKEW : 0);
    end
  end
  power_on();
  set_sinks(0, 800, 2, 50);
  set_sinks(1, 800, 2, 50);
  link_up(40 * mf_len + 20000);
  for (int round = 0; round < 2; round++)
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      send(0, c, size_mixed(1600));
      send(1, c, size_mixed(1600));
    end
  drain(100000);
  finish_test();
endtask

// retimers add and drop skip words on every lane
task automatic test_skip();
  bit [31:0] drops;
  int changes;
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.set_skew(l, $urandom_range(24));
    phy_ba.set_skew(l, $urandom_range(24));
  end
  phy_ab.retimer_all(1, 250, 250);
  phy_ba.retimer_all(1, 250, 250);
  power_on();
  link_up(40 * mf_len + 20000);
  for (int round = 0; round < 4; round++)
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      send(0, c, size_mixed(1600));
      send(1, c, size_mixed(1600));
    end
  drain(150000);
  changes = 0;
  for (int l = 0; l < Lanes; l++)
    changes += phy_ab.rt_inserted[l] + phy_ab.rt_deleted[l] + phy_ba.rt_inserted[l] + phy_ba.rt_deleted[l];
  if (changes < 4 * Lanes) fail_now($sformatf("only %0d skip insertions and deletions", changes));
  counter_read(1, AZD_CNT_SKIP_DROP, drops);
  if (drops == 0) fail_now("SKIP_DROP counter is zero with retimers on");
  $display("retimers: %0d skip words inserted or deleted", changes);
  finish_test();
endtask

// random initial state (run with +verilator+rand+reset+2) and a random legal configuration
task automatic test_random_init();
  int max_words;
  int short_words;
  int min_words;
  bit min_enable;
  int quantum;
  max_words = 8 * (1 + $urandom_range(3));
  short_words = 8 + $urandom_range(max_words - 8);
  min_enable = short_words <= max_words / 2 && $urandom_range(3) != 0;
  min_words = min_enable ?
      4 * ((short_words + 3) / 4 + $urandom_range((max_words / 2 - short_words) / 4)) : 8;
  if (min_enable && (min_words < short_words || min_words > max_words / 2))
    min_words = 4 * ((short_words + 3) / 4);
  if (min_words > max_words / 2) min_enable = 0;
  mf_len = 2 * (32 + $urandom_range(224));
  power_on();
  fork
    for (int side = 0; side < 2; side++) begin
      reg_write(side, AZD_REG_BURST,
                (max_words << AZD_BURST_MAX_LO) | (short_words << AZD_BURST_SHORT_LO) |
            (min_words << AZD_BURST_MIN_LO));
      reg_write(side, AZD_REG_CTRL,
                (1 << AZD_CTRL_LINK_EN) | (min_enable << AZD_CTRL_BURST_MIN_EN));
      for (int c = 0; c < AZD_CHANNELS; c++) begin
        quantum = 1 + $urandom_range(4094);
        reg_write(side, AZD_REG_QUANTUM_BASE + 12'(4 * c), quantum);
      end
    end
  join
  dec_ab.burst_max_words = max_words;
  dec_ab.burst_short_words = short_words;
  dec_ab.burst_min_words = min_words;
  dec_ab.burst_min_enable = min_enable;
  dec_ba.burst_max_words = max_words;
  dec_ba.burst_short_words = short_words;
  dec_ba.burst_min_words = min_words;
  dec_ba.burst_min_enable = min_enable;
  dec_pk_a.burst_min_words = min_words;
  dec_pk_a.burst_min_enable = min_enable;
  dec_pk_b.burst_min_words = min_words;
  dec_pk_b.burst_min_enable = min_enable;
  set_burst_bounds(max_words);
  $display(
      "configuration: metaframe %0d, BurstMax %0d BurstShort %0d BurstMin %0d words, BurstMin %0s",
      mf_len, max_words, short_words, min_words, min_enable ? "on" : "off");
  set_sources(0, 1, 1, 100);
  set_sources(1, 1, 1, 100);
  set_sinks(0, 800, 3, 50);
  set_sinks(1, 800, 3, 50);
  link_up(40 * mf_len + 20000);
  for (int round = 0; round < 3; round++)
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      send(0, c, size_mixed(2048));
      send(1, c, size_mixed(2048));
    end
  drain(150000);
  finish_test();
endtask

// reset of side a in mid-traffic, with accesses at the end of the reset
task automatic test_reset_side();
  bit [31:0] value;
  bit slverr;
  bit [31:0] count;
  power_on();
  set_sinks(0, 900, 2, 50);
  set_sinks(1, 900, 2, 50);
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;
  for (int round = 0; round < 6; round++)
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      send(0, c, size_mixed(1600));
      send(1, c, size_mixed(1600));
    end
  repeat (1500 + $urandom_range(500)) @(posedge clk);

  // everything sent so far either way may be lost or arrive flagged
  refm.open_loss_window(0);
  refm.open_loss_window(1);
  reset_assert(0);
  repeat (10) @(posedge clk);

  // an access in reset ends with PSLVERR, has no effect and reads 0
  side_a.apb.access_now(0, AZD_REG_ID, 0, value, slverr);
  if (!slverr || value != 0)
    fail_now($sformatf("APB read in reset: PSLVERR %0d data %h", slverr, value));
  repeat (10) @(posedge clk);
  reset_release(0);

  // access phase in the first cycle after reset: served with reset values
  @(posedge clk);
  refm.close_loss_window(0);
  side_a.src0.keep_presented();
  side_a.src1.keep_presented();
  side_a.apb.access_now(0, AZD_REG_CTRL, 0, value, slverr);
  if (slverr || value != CtrlDefault)
    fail_now($sformatf(
             "APB read in the first cycle after reset: PSLVERR %0d CTRL %h", slverr, value));
  configure_side(0);
  link_up(60 * mf_len + 30000);
  refm.close_loss_window(1);
  for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
    send(0, c, size_mixed(1600));
    send(1, c, size_mixed(1600));
  end
  drain(150000);
  counter_read(1, AZD_CNT_PEER_RESET, count);
  if (count != 1)
    fail_now($sformatf("surviving side counted %0d peer resets, expected 1", count));
  counter_read(0, AZD_CNT_PEER_RESET, count);
  if (count != 0) fail_now($sformatf("reset side counted %0d peer resets, expected 0", count));
  reg_read(1, AZD_REG_INT_STATUS, value);
  if (!value[AZD_INT_PEER_RESET])
    fail_now("PEER_RESET interrupt status not set on the surviving side");
  reg_read(0, AZD_REG_LINK_STATUS, value);
  if (value[10:8] != 2)
    fail_now($sformatf("reset side adopted epoch %0d, expected 2", value[10:8]));
  finish_test();
endtask

// three bursts closed in one beat: packets of 64, 8 and 8 bytes on many channels
task automatic test_three_commits();
  power_on();
  link_up(40 * mf_len + 20000);
  for (int round = 0; round < 6; round++)
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      send(0, c, 64);
      send(0, c, 8);
      send(0, c, 8);
      send(1, c, 64);
      send(1, c, 8);
      send(1, c, 8);
    end
  drain(100000);
  finish_test();
endtask

// throughput at full load, measured on a steady window of delivered payload bytes;
// stalled channels, when asked for, are released at the end and everything drains
task automatic measure(string what, int low, int high, bit one_slice, real target, int stalls);
  longint unsigned start;
  longint unsigned bytes_ab;
  longint unsigned bytes_ba;
  real capacity;
  real ratio;
  int window;
  int channel;
  bit [AZD_PKT_CHANNELS-1:0] stalled;
  mf_len = AZD_MF_LEN_DEFAULT;
  power_on();
  link_up(40 * mf_len + 20000);
  window  = 6 * mf_len * 67 / 64;
  stalled = '0;
  for (int i = 0; i < stalls; i++) stalled[$urandom_range(AZD_PKT_CHANNELS-1)] = 1;
  stall_channels(0, stalled);
  stall_channels(1, stalled);
  feeder_stop = 0;
  fork
    feed(0, low, high, one_slice, stalled, 4);
    feed(1, low, high, one_slice, stalled, 4);
  join_none
  repeat (2 * mf_len) @(posedge clk);
  sink_window_clear();
  start = cycle;
  repeat (window) @(posedge clk);
  bytes_ab = sink_bytes(1);
  bytes_ba = sink_bytes(0);
  capacity = capacity_bytes_per_cycle(mf_len) * real'(cycle - start);
  ratio = real'(bytes_ab < bytes_ba ? bytes_ab : bytes_ba) / capacity;
  feeder_stop = 1;
  $display(
      "FIGURE %s: %0.2f%% of post-64b/67b lane capacity (a to b %0.2f%%, b to a %0.2f%%), %0d cycles, metaframe %0d, capacity %0.3f bytes per cycle%s, measured by make %s",
      what, 100.0 * ratio, 100.0 * real'(bytes_ab) / capacity, 100.0 * real'(bytes_ba) / capacity,
      cycle - start, mf_len, capacity_bytes_per_cycle(mf_len), target > 0.0 ? $sformatf
      (", target %0.0f%%", 100.0 * target) : ", reported only", make_target);
  if (target > 0.0 && ratio < target)
    fail_now($sformatf("%s: %0.2f%% below the %0.0f%% target", what, 100.0 * ratio, 100.0 * target
             ));
  stall_channels(0, '0);
  stall_channels(1, '0);
  drain(400000);
  finish_test();
endtask

// 1e-6 random errors per bit per lane both ways; goodput against an error-free window of the same run
task automatic test_error_soak();
  longint unsigned clean;
  longint unsigned noisy;
  int window;
  int channel;
  bit [AZD_PKT_CHANNELS-1:0] stalled = 0;
  mf_len = AZD_MF_LEN_DEFAULT;
  error_free = 0;
  power_on();
  link_up(40 * mf_len + 20000);
  window = soak_cycles / 2;
  feeder_stop = 0;
  fork
    feed(0, 64, 1518, 0, stalled, 4);
    feed(1, 64, 1518, 0, stalled, 4);
  join_none
  repeat (mf_len) @(posedge clk);
  sink_window_clear();
  repeat (window) @(posedge clk);
  clean = sink_bytes(0) + sink_bytes(1);
  phy_ab.set_error_rate_all(1e-6);
  phy_ba.set_error_rate_all(1e-6);
  sink_window_clear();
  repeat (window) @(posedge clk);
  noisy = sink_bytes(0) + sink_bytes(1);
  feeder_stop = 1;
  phy_ab.set_error_rate_all(0.0);
  phy_ba.set_error_rate_all(0.0);
  $display(
      "FIGURE error soak: goodput %0.2f%% of the error-free window over %0d cycles, %0d bit errors injected, target 80%%, measured by make %s",
      100.0 * real'(noisy) / real'(clean), window, phy_ab.total_flips() + phy_ba.total_flips(),
      make_target);
  if (real'(noisy) < 0.8 * real'(clean))
    fail_now("goodput under errors below 80% of the error-free run");
  drain(400000);
  finish_test();
endtask

// one lane sticks in mid-traffic; traffic resumes on the 8-lane map within eight metaframes
task automatic test_lane_stuck();
  longint unsigned stuck_at;
  longint unsigned delivered_before;
  int lane;
  int channel;
  bit [AZD_PKT_CHANNELS-1:0] stalled = 0;
  bit [31:0] status;
  error_free = 0;
  power_on();
  link_up(40 * mf_len + 20000);
  feeder_stop = 0;
  fork
    feed(0, 1, 1518, 0, stalled, 4);
    feed(1, 1, 1518, 0, stalled, 4);
  join_none
  repeat (4 * mf_len) @(posedge clk);
  lane = $urandom_range(Lanes - 1);
  phy_ab.stick(lane, $urandom_range(1));
  stuck_at = cycle;
  repeat (64) @(posedge clk);
  delivered_before = side_b.sink0.bytes + side_b.sink1.bytes;

  // resumed once side b receives on the 8-lane map and deliveries grow by a few bursts
  status = 0;
  while (side_b.sink0.bytes + side_b.sink1.bytes < delivered_before + 4096 || !status[5]) begin
    if (cycle - stuck_at > 8 * mf_len * 67 / 64)
      fail_now($sformatf(
               "traffic not resumed on the 8-lane map within eight metaframes of lane %0d sticking",
               lane
               ));
    reg_read(1, AZD_REG_LINK_STATUS, status);
  end
  $display(
      "FIGURE lane stuck: traffic resumed %0d cycles (%0.2f metaframes) after lane %0d stuck, target 8, measured by make %s",
      cycle - stuck_at, real'(cycle - stuck_at) / (real'(mf_len) * 67.0 / 64.0), lane,
      make_target);
  feeder_stop = 1;
  drain(200000);
  finish_test();
endtask

// errors under traffic that the link must repair by replay without loss or duplication
//   field:     single bits aimed at CRC24 and sequence or channel fields of control words, both ways
//   reset_cal: the reset-calendar bit of control words, both ways
//   reverse:   random errors on the b to a lanes only, so acknowledges to side a are lost
//   payload:   random errors both ways on data words and control words alike
//   threshold: a stalled sink holds side b's pool near its threshold while error bursts hit a to b
task automatic test_repair(string mode);
  bit [AZD_PKT_CHANNELS-1:0] stalled;
  bit [31:0] count;
  int channel;
  int lane;
  longint unsigned start;
  error_free = 0;
  power_on();
  link_up(40 * mf_len + 20000);
  stalled = '0;
  if (mode == "threshold") begin
    stalled[2*$urandom_range(31)] = 1;
    stall_channels(1, stalled);
  end
  feeder_stop = 0;
  fork
    feed(0, 1, 1518, 0, stalled, 4);
    feed(1, 1, 1518, 0, stalled, 4);
  join_none
  start = cycle;
  if (mode == "field" || mode == "reset_cal") begin
    phy_ab.retimer_all(1, 0, 0);
    phy_ba.retimer_all(1, 0, 0);
  end
  if (mode == "reverse") phy_ba.set_error_rate_all(2e-6);
  if (mode == "payload") begin
    phy_ab.set_error_rate_all(2e-6);
    phy_ba.set_error_rate_all(2e-6);
  end
  while (cycle - start < 60 * mf_len) begin
    repeat (300 + $urandom_range(600)) @(posedge clk);
    lane = $urandom_range(Lanes - 1);
    case (mode)
      "field": begin
        if ($urandom_range(1))
          phy_ab.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(3), $urandom_range(23));
        else phy_ab.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(3), 32 + $urandom_range(7));
        if ($urandom_range(1))
          phy_ba.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(3), $urandom_range(23));
      end
      "reset_cal": begin
        phy_ab.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(4), AZD_CW_RSTCAL);
        phy_ba.flip_block_bit(lane, AZD_FRM_CTRL, $urandom_range(4), AZD_CW_RSTCAL);
      end
      "threshold": phy_ab.burst_error(lane, 8 + $urandom_range(56));
      default: ;
    endcase
  end
  feeder_stop = 1;
  phy_ab.set_error_rate_all(0.0);
  phy_ba.set_error_rate_all(0.0);
  stall_channels(1, '0);
  drain(300000);
  counter_read(mode == "reverse" ? 0 : 1, AZD_CNT_REPLAY, count);
  $display("%s errors: %0d bit flips a to b, %0d b to a, %0d replay cycles counted", mode,
           phy_ab.total_flips(), phy_ba.total_flips(), count);
  if (phy_ab.total_flips() + phy_ba.total_flips() == 0) fail_now("no errors injected");
  counter_read(1, AZD_CNT_POOL_GUARD, count);
  if (count != 0) fail_now($sformatf("POOL_GUARD counted %0d", count));
  finish_test();
endtask

`include "azd_tb_tests_fault.svh"
`include "azd_tb_tests_counters.svh"
`include "azd_tb_tests_rx_errors.svh"

// each test runs from its own initial block, which keeps the generated code of one test apart from the others
function automatic bit selected(string name);
  string chosen;
  chosen = "top_smoke";
  void'($value$plusargs("test=%s", chosen));
  return chosen == name;
endfunction

initial begin
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("test=%s", test_name));
  void'($value$plusargs("mf_len=%d", mf_len));
  void'($value$plusargs("timeout=%d", watchdog_cycles));
  void'($value$plusargs("soak=%d", soak_cycles));
  void'($value$plusargs("make_target=%s", make_target));
  tunnel = $test$plusargs("tunnel");
  random_skew = $test$plusargs("random_skew");
  void'($urandom(seed));
  refm = new();
  $display("test %s seed %0d metaframe %0d", test_name, seed, mf_len);
  if (BUILD == AZD_BUILD_D2D && !(selected(
          "selftest_phy"
      ) || selected(
          "selftest_faults"
      ) || selected(
          "selftest_axis"
      ) || selected(
          "top_smoke"
      ) || selected(
          "top_all_channels"
      ) || selected(
          "top_burst_split"
      ) || selected(
          "top_single_channel"
      ) || selected(
          "top_sink_xoff"
      ) || selected(
          "top_skew32"
      ) || selected(
          "top_skip"
      ) || selected(
          "top_random_init"
      ) || selected(
          "top_reset_side"
      ) || selected(
          "top_three_commits"
      ) || selected(
          "top_rate_1518"
      ) || selected(
          "top_rate_uniform"
      ) || selected(
          "top_rate_uniform_stalled"
      ) || selected(
          "top_rate_64"
      ) || selected(
          "top_rate_one_slice"
      ) || selected(
          "top_error_soak"
      ) || selected(
          "top_lane_stuck"
      ) || selected(
          "top_field_errors"
      ) || selected(
          "top_lost_reset_cal"
      ) || selected(
          "top_reverse_errors"
      ) || selected(
          "top_replay_payload"
      ) || selected(
          "top_threshold_errors"
      ) || selected(
          "top_fc_loop"
      ) || selected(
          "top_pkt_counters"
      ) || selected(
          "top_ack_window"
      ) || axi_test_selected() || fault_selected() || counters_selected() || rx_errors_selected() ||
          review_selected() || fence_test_selected() || recovery_selected() ||
          cpl_test_selected() || settings_selected() || repair_b_selected() ||
          repair_a_selected()))
    fail_now($sformatf("unknown test %s", test_name));
end

initial if (selected("selftest_phy")) test_selftest_phy();
initial if (selected("selftest_faults")) test_selftest_faults();
initial if (selected("selftest_axis")) test_selftest_axis();
initial if (selected("top_smoke")) test_smoke();
initial if (selected("top_all_channels")) test_all_channels();
initial if (selected("top_burst_split")) test_burst_split();
initial if (selected("top_sink_xoff")) test_sink_xoff();
initial if (selected("top_skew32")) test_skew32();
initial if (selected("top_skip")) test_skip();
initial if (selected("top_random_init")) test_random_init();
initial if (selected("top_reset_side")) test_reset_side();
initial if (selected("top_three_commits")) test_three_commits();
initial if (selected("top_error_soak")) test_error_soak();
initial if (selected("top_lane_stuck")) test_lane_stuck();
initial if (selected("top_field_errors")) test_repair("field");
initial if (selected("top_lost_reset_cal")) test_repair("reset_cal");
initial if (selected("top_reverse_errors")) test_repair("reverse");
initial if (selected("top_replay_payload")) test_repair("payload");
initial if (selected("top_threshold_errors")) test_repair("threshold");

// throughput runs share one body
initial begin
  string what;
  int low;
  int high;
  bit one_slice;
  real target;
  int stalls;
  what = "";
  if (selected("top_rate_1518")) begin
    what = "1518-byte packets, all channels, 6 sinks stalled";
    low = 1518;
    high = 1518;
    one_slice = 0;
    target = 0.0;
    stalls = 6;
  end
  if (selected("top_rate_uniform")) begin
    what = "uniform 64..1518-byte packets, all channels";
    low = 64;
    high = 1518;
    one_slice = 0;
    target = 0.92;
    stalls = 0;
  end
  if (selected("top_rate_uniform_stalled")) begin
    what = "uniform 64..1518-byte packets, all channels, 6 sinks stalled";
    low = 64;
    high = 1518;
    one_slice = 0;
    target = 0.0;
    stalls = 6;
  end
  if (selected("top_rate_64")) begin
    what = "64-byte packets, all channels";
    low = 64;
    high = 64;
    one_slice = 0;
    target = 0.85;
    stalls = 0;
  end
  if (selected("top_rate_one_slice")) begin
    what = "64-byte packets, even channels only";
    low = 64;
    high = 64;
    one_slice = 1;
    target = 0.0;
    stalls = 0;
  end
  if (what != "") measure(what, low, high, one_slice, target, stalls);
end

`include "azd_tb_tests_axi.svh"
`include "azd_tb_tests_fence.svh"
`include "azd_tb_tests_cpl.svh"
`include "azd_tb_tests_repair_b.svh"
