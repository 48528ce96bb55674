// link state of side b and the end of each packet on the egress ports of side a
logic link_up_b;
`ifdef AZD_TB_C2C
assign link_up_b = 1'b0;
`else
assign link_up_b = side_b.u_dut.u_core.lm_link_up;
`endif

// the first packet to end on one channel at side a, from the moment the watch is armed
bit end_watch_on = 0;
int end_watch_channel = 0;
bit end_watch_seen = 0;
bit end_watch_flag = 0;
longint unsigned end_watch_cycle = 0;

always @(posedge clk) begin
  bit fired;
  bit flag;
  fired = 0;
  flag  = 0;
  if (end_watch_channel % 2 == 0) begin
    fired = side_a.m0_tvalid && side_a.m0_tready && side_a.m0_tlast &&
        int'(side_a.m0_tdest) == end_watch_channel / 2;
    flag = side_a.m0_tuser;
  end else begin
    fired = side_a.m1_tvalid && side_a.m1_tready && side_a.m1_tlast &&
        int'(side_a.m1_tdest) == end_watch_channel / 2;
    flag = side_a.m1_tuser;
  end
  if (end_watch_on && !end_watch_seen && fired) begin
    end_watch_seen  = 1;
    end_watch_flag  = flag;
    end_watch_cycle = cycle;
  end
end

// side a is reset while the packer of side b is inside a burst. Side b carries the burst on into the
// new epoch, so the first numbered beat toward a starts with data and no burst open. Side a must drop
// the rest of that burst and take everything after it: traffic toward a resumes with no replay and no
// retrain, and the later bursts of the cut packet end a packet with the error flag (doc/operation.rst,
// Reset epoch).
task automatic test_peer_reset_midburst();
  bit [31:0] value;
  bit cut;
  int cut_channel;
  int cut_words;
  int attempt;
  int waited;
  longint unsigned taken_before;
  longint unsigned taken_after;
  burst_t first;
  error_free = 0;
  power_on();
  link_up(40 * mf_len + 20000);
  refm.shape_check = 0;
  feeder_stop = 0;
  fork
    feed(1, 1000, 3000, 0, '0, 2);
  join_none

  cut = 0;
  cut_channel = 0;
  cut_words = 0;
  for (attempt = 0; attempt < 4 && !cut; attempt++) begin
    repeat (1500 + $urandom_range(1500)) @(posedge clk);
    refm.open_loss_window(0);
    refm.open_loss_window(1);
    end_watch_on = 0;
    reset_assert(0);
    repeat (10) @(posedge clk);
    reset_release(0);
    @(posedge clk);
    refm.close_loss_window(0);
    end_watch_seen = 0;
    configure_side(0);

    // side b's packer is held while its link is down, and its held beat is beat 0 of the new epoch
    waited = 0;
    while (link_up_b) begin
      @(posedge clk);
      if (++waited > 5000) fail_now("side b kept its link up after the reset of side a");
    end
    repeat (4) @(posedge clk);
    cut = dec_pk_b.burst_open && !pk_ctrl[1][0];
    cut_channel = dec_pk_b.burst_channel;
    cut_words = 0;
    while (cut_words < AZD_BEAT_WORDS && !pk_ctrl[1][cut_words]) cut_words++;
    dec_pk_b.bursts.delete();
    dec_pk_b.record = 1;
    end_watch_channel = cut_channel;
    end_watch_on = cut && cut_channel < AZD_PKT_CHANNELS;
    $display("reset %0d of side a: side b's packer holds %0s (%0d data words ahead, channel %0d)",
             attempt, cut ? "a beat inside a burst" : "no beat inside a burst", cut_words,
             cut_channel);
    link_up(60 * mf_len + 30000);
    refm.close_loss_window(1);
  end
  if (!cut) fail_now("no reset of side a met side b's packer inside a burst");

  // traffic toward side a resumes after the exchange, with no replay and no retrain
  clear_both();
  taken_before = refm.delivered_packets[1] + refm.flagged_packets[1];
  repeat (20000) @(posedge clk);
  taken_after = refm.delivered_packets[1] + refm.flagged_packets[1];
  $display("packets from b taken by a in 20000 cycles after the exchange: %0d",
           taken_after - taken_before);
  counter_read(0, AZD_CNT_RETRAIN, value);
  if (value != 0) fail_now($sformatf("side a retrained %0d times after the exchange", value));
  counter_read(1, AZD_CNT_RETRAIN, value);
  if (value != 0) fail_now($sformatf("side b retrained %0d times after the exchange", value));
  // a SEQ_SYNC that reaches side b before its link is up is not taken, and the retry timeout of side
  // a repeats it as a RETRY_REQUEST, which side b counts as one replay
  counter_read(1, AZD_CNT_REPLAY, value);
  if (value > 1) fail_now($sformatf("side b replayed %0d times toward a on a clean link", value));
  if (taken_after - taken_before < 100)
    fail_now($sformatf(
             "side a took %0d packets from b in 20000 cycles after the exchange",
             taken_after - taken_before
             ));

  feeder_stop = 1;
  drain(150000);

  // the cut burst is the first burst closed at b's packer after the reset
  if (cut_channel < AZD_PKT_CHANNELS) begin
    if (dec_pk_b.bursts.size() == 0) fail_now("the cut burst never closed at side b's packer");
    first = dec_pk_b.bursts[0];
    if (int'(first.channel) != cut_channel)
      fail_now($sformatf(
               "first burst closed after the reset is on channel %0d, the cut one on %0d",
               first.channel,
               cut_channel
               ));
    if (!end_watch_seen)
      fail_now($sformatf("no packet ended on channel %0d at side a", cut_channel));
    $display("cut burst on channel %0d %0s its packet; first packet to end there at a: flag %0d",
             cut_channel, first.eop ? "ends" : "does not end", end_watch_flag);
    if (end_watch_flag != !first.eop)
      fail_now($sformatf(
               "first packet to end on channel %0d at side a has flag %0d, expected %0d",
               cut_channel,
               end_watch_flag,
               !first.eop
               ));
  end
  dec_pk_b.record = 0;
  finish_test();
endtask

// every sink of slice 0 at side a is stalled with its pool threshold above the headroom, so the pool
// fills and the commit guard refuses beats. POOL_GUARD counts, LINK_STATUS.ATTEMPTS stays 0 on both
// sides and no side retrains (doc/flow_control.rst, Commit guard).
task automatic test_guard_no_attempt();
  bit [31:0] value;
  bit [31:0] guards;
  int attempts_max[2];
  longint unsigned start;
  power_on();
  link_up(40 * mf_len + 20000);
  error_free = 0;
  reg_write(0, AZD_REG_POOL_THRESH, (480 << 16) | 500);
  side_a.sink0.ready_force = 0;
  feeder_stop = 0;
  fork
    feed(1, 1000, 1518, 1, '0, 4);
  join_none

  attempts_max = '{0, 0};
  start = cycle;
  while (cycle - start < 15000) begin
    for (int side = 0; side < 2; side++) begin
      reg_read(side, AZD_REG_LINK_STATUS, value);
      if (int'(value[AZD_LS_ATTEMPTS_LO+:4]) > attempts_max[side])
        attempts_max[side] = int'(value[AZD_LS_ATTEMPTS_LO+:4]);
    end
    repeat (16) @(posedge clk);
  end
  counter_read(0, AZD_CNT_POOL_GUARD, guards);
  $display("commit guard: POOL_GUARD %0d, pool rows %0d, most attempts seen a %0d b %0d", guards,
           pool_max[0][0], attempts_max[0], attempts_max[1]);
  if (guards == 0) fail_now("the commit guard of side a refused no beat");
  if (attempts_max[0] != 0 || attempts_max[1] != 0)
    fail_now($sformatf(
             "LINK_STATUS.ATTEMPTS reached %0d at side a and %0d at side b",
             attempts_max[0],
             attempts_max[1]
             ));
  for (int side = 0; side < 2; side++) begin
    counter_read(side, AZD_CNT_RETRAIN, value);
    if (value != 0) fail_now($sformatf("side %0d retrained %0d times", side, value));
    counter_read(side, AZD_CNT_ACK_TIMEOUT, value);
    if (value != 0) fail_now($sformatf("side %0d counted %0d acknowledge timeouts", side, value));
  end

  // the sinks run again and everything arrives
  side_a.sink0.ready_force = -1;
  feeder_stop = 1;
  drain(150000);
  finish_test();
endtask

function automatic bit recovery_selected();
  return selected("top_peer_reset_midburst") || selected("top_guard_no_attempt");
endfunction

initial if (selected("top_peer_reset_midburst")) test_peer_reset_midburst();
initial if (selected("top_guard_no_attempt")) test_guard_no_attempt();
