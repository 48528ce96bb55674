// tunnel at link failures, at their return and across the epoch wrap

// the far side of a side in FAIL sees STATE down within this many metaframes plus FarFailPipeline cycles
localparam int FarFailDetectMetaframes = 2;

function automatic bit fence_test_selected();
  return selected("top_link_fail_return") || selected("top_one_way_fail") || selected("top_epoch_wrap") ||
      selected("top_link_fail_random") || selected("top_fence_link_damage");
endfunction

// per requester and failure: when the lanes stuck, the last cycle at which a request could still be on the
// link and execute, and the cycle the link was up again for its requests
longint unsigned fence_fail_at[2][$];
longint unsigned fence_cross_by[2][$];
longint unsigned fence_up_at[2][$];

// first cycle each side's irq was high after arming, with only LINK_FAIL enabled
bit fence_irq_armed = 0;
longint unsigned fence_irq_cycle[2] = '{'1, '1};
always @(posedge clk)
  if (fence_irq_armed) begin
    if (side_a.irq && fence_irq_cycle[0] == '1) fence_irq_cycle[0] = cycle;
    if (side_b.irq && fence_irq_cycle[1] == '1) fence_irq_cycle[1] = cycle;
  end

task automatic fence_irq_arm();
  fence_irq_armed = 0;
  fork
    begin
      reg_write(0, AZD_REG_INT_ENABLE, 1 << AZD_INT_LINK_FAIL);
      reg_write(0, AZD_REG_INT_STATUS, '1);
    end
    begin
      reg_write(1, AZD_REG_INT_ENABLE, 1 << AZD_INT_LINK_FAIL);
      reg_write(1, AZD_REG_INT_STATUS, '1);
    end
  join
  // irq follows INT_STATUS a few cycles late, so the clear is seen before the arming
  for (int i = 0; i < 64 && (side_a.irq || side_b.irq); i++) @(posedge clk);
  if (side_a.irq || side_b.irq) fail_now("irq still high after INT_STATUS was cleared");
  fence_irq_cycle[0] = '1;
  fence_irq_cycle[1] = '1;
  @(posedge clk);
  fence_irq_armed = 1;
endtask

task automatic fence_wait_link_fail(int side, longint unsigned from);
  while (fence_irq_cycle[side] == '1) begin
    if (cycle - from > 120 * mf_len + 40000) fail_now($sformatf("side %0d never raised LINK_FAIL", side));
    @(posedge clk);
  end
endtask

// random reads and writes from one requester until stopped, held while paused
bit fence_traffic_stop = 0;
bit fence_traffic_pause = 0;
int fence_write_permille[2] = '{500, 500};
task automatic fence_traffic(int side);
  azd_axi_txn t;
  while (!fence_traffic_stop) begin
    @(posedge clk);
    if (fence_traffic_pause) continue;
    if (side == 0) begin
      if (!side_a.dut_active || side_a.axi_master.in_flight >= side_a.axi_master.max_active) continue;
      t = side_a.axi_master.random_txn($urandom_range(999) < fence_write_permille[0]);
      if (t != null) side_a.axi_master.push(t);
    end else begin
      if (!side_b.dut_active || side_b.axi_master.in_flight >= side_b.axi_master.max_active) continue;
      t = side_b.axi_master.random_txn($urandom_range(999) < fence_write_permille[1]);
      if (t != null) side_b.axi_master.push(t);
    end
  end
endtask

function automatic void fence_traffic_mix(int write_permille_a, int write_permille_b);
  fence_write_permille[0] = write_permille_a;
  fence_write_permille[1] = write_permille_b;
endfunction

function automatic void fence_traffic_hold(bit pause);
  fence_traffic_pause = pause;
endfunction

function automatic void fence_traffic_end();
  fence_traffic_stop = 1;
endfunction

task automatic fence_traffic_start();
  fence_traffic_stop  = 0;
  fence_traffic_pause = 0;
  fork
    fence_traffic(0);
    fence_traffic(1);
  join_none
endtask

// the masters take every response and give every write beat at once, so that a measured time is the design's
function automatic void fence_masters_ready();
  side_a.axi_master.aw_gap_permille = 0;
  side_a.axi_master.w_gap_permille = 0;
  side_a.axi_master.bready_permille = 1000;
  side_a.axi_master.rready_permille = 1000;
  side_b.axi_master.aw_gap_permille = 0;
  side_b.axi_master.w_gap_permille = 0;
  side_b.axi_master.bready_permille = 1000;
  side_b.axi_master.rready_permille = 1000;
endfunction

function automatic void fence_memories(int ready_permille, bit hold);
  side_a.axi_slave.ready_permille = ready_permille;
  side_b.axi_slave.ready_permille = ready_permille;
  side_a.axi_slave.hold_reads = hold;
  side_b.axi_slave.hold_reads = hold;
endfunction

function automatic void fence_max_beats(int beats);
  side_a.axi_master.max_beats = beats;
  side_b.axi_master.max_beats = beats;
endfunction

// nine lanes stick in the direction into side `into`, or both ways for -1
function automatic void fence_stick(int into);
  int lanes[$];
  for (int l = 0; l < Lanes; l++) lanes.push_back(l);
  lanes.shuffle();
  for (int i = 0; i < 9; i++) begin
    if (into != 0) phy_ab.stick(lanes[i], $urandom_range(1));
    if (into != 1) phy_ba.stick(lanes[(i+5)%Lanes], $urandom_range(1));
  end
endfunction

function automatic void fence_unstick();
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.unstick(l);
    phy_ba.unstick(l);
  end
endfunction

// one failure as the fence check sees it, for tests that keep their own sequence
function automatic void fence_episode(longint unsigned fail_at, longint unsigned cross_a, longint unsigned cross_b,
                                      longint unsigned up_a, longint unsigned up_b);
  fence_fail_at[0].push_back(fail_at);
  fence_fail_at[1].push_back(fail_at);
  fence_cross_by[0].push_back(cross_a);
  fence_cross_by[1].push_back(cross_b);
  fence_up_at[0].push_back(up_a);
  fence_up_at[1].push_back(up_b);
endfunction

// the lanes return: both sides up, and the first REPLAY_START of each stream marks the link up again
task automatic fence_return();
  fence_unstick();
  link_up(120 * mf_len + 40000);
  exec_mark_link_up();
  fence_up_at[0].push_back(exec_link_up[0]);
  fence_up_at[1].push_back(exec_link_up[1]);
  refm.axi_event_end(0);
  refm.axi_event_end(1);
endtask

// first issue at the far memory, per requester, failure and kind, of a request accepted after the link was
// up again, all ones for none
function automatic longint unsigned fence_first_new(int r, int k, bit write);
  longint unsigned first;
  first = '1;
  foreach (exec_events[i])
  if (exec_events[i].dir == r && exec_events[i].beat < 0 && exec_events[i].sent.write == write &&
      exec_events[i].sent.accepted_cycle > fence_up_at[r][k] &&
      (k + 1 >= fence_fail_at[r].size() || exec_events[i].sent.accepted_cycle < fence_fail_at[r][k+1]) &&
      exec_events[i].at < first)
    first = exec_events[i].at;
  return first;
endfunction

// every request that a requester ended with SLVERR at a failure and that its far completer issued: on the
// link no later than that failure allows, and issued before the completer took the new generation. The
// completer issues requests of one kind in arrival order and issues a request accepted after the return
// only with the new generation, so a fenced request issued after the first such request of its kind was
// issued after the exchange. Its write beats follow its issue and are not judged.
function automatic void fence_exec_check();
  int issued;
  int after_up;
  int reported;
  longint unsigned first_new[int];
  issued = 0;
  after_up = 0;
  reported = 0;
  for (int r = 0; r < 2; r++)
  for (int k = 0; k < fence_up_at[r].size(); k++) begin
    first_new[4*k+2*r] = fence_first_new(r, k, 0);
    first_new[4*k+2*r+1] = fence_first_new(r, k, 1);
  end
  foreach (exec_events[i]) begin
    int r;
    int k;
    longint unsigned answered;
    longint unsigned limit;
    string key;
    r = exec_events[i].dir;
    if (exec_events[i].beat >= 0) continue;
    answered = slverr_of(r, exec_events[i].sent.tag);
    if (answered == '1) continue;
    k = -1;
    for (int j = 0; j < fence_fail_at[r].size(); j++) if (fence_fail_at[r][j] <= answered) k = j;
    if (k < 0 || k >= fence_up_at[r].size()) begin
      check_fail($sformatf("dir %0d %s answered SLVERR at cycle %0d outside every failure", r,
                           refm.axi_describe(exec_events[i].sent), answered));
      continue;
    end
    issued++;
    if (exec_events[i].at > fence_up_at[r][k]) after_up++;
    limit = first_new[4*k+2*r+int'(exec_events[i].sent.write)];
    if (exec_events[i].at > limit && reported++ < 8)
      check_fail($sformatf(
                 "dir %0d completer issued %s at cycle %0d, answered SLVERR at cycle %0d, lanes stuck at cycle %0d, link up again at cycle %0d, and a %s accepted after that issued at cycle %0d",
                 r, refm.axi_describe(exec_events[i].sent), exec_events[i].at, answered, fence_fail_at[r][k],
                 fence_up_at[r][k], exec_events[i].sent.write ? "write" : "read", limit));
    key = txn_key(exec_events[i].sent);
    if ((!tl_on_link.exists(key) || tl_on_link[key] > fence_cross_by[r][k]) && reported++ < 8)
      check_fail($sformatf(
                 "dir %0d completer issued %s at cycle %0d, answered SLVERR at cycle %0d and first on the link %s, after cycle %0d",
                 r, refm.axi_describe(exec_events[i].sent), exec_events[i].at, answered,
                 tl_on_link.exists(key) ? $sformatf("at cycle %0d", tl_on_link[key]) : "never",
                 fence_cross_by[r][k]));
  end
  $display("requests ended with SLVERR by a failure and issued by the far completer: %0d, of them issued after the link was up again: %0d",
           issued, after_up);
endfunction

function automatic int fence_accepted(int side);
  if (side == 0)
    return int'(side_a.axi_master.created) - side_a.axi_master.aw_queue.size() - side_a.axi_master.ar_queue.size();
  return int'(side_b.axi_master.created) - side_b.axi_master.aw_queue.size() - side_b.axi_master.ar_queue.size();
endfunction

// every byte of both windows read back through the tunnel
task automatic fence_read_back();
  side_a.axi_master.max_beats = 256;
  side_b.axi_master.max_beats = 256;
  for (longint unsigned offset = 0; offset < side_a.axi_master.addr_window; offset += 4096) begin
    side_a.axi_master.push(side_a.axi_master.new_txn(0, $urandom_range(63), side_a.axi_master.addr_base + offset, 64, 6, AxiIncr));
    side_b.axi_master.push(side_b.axi_master.new_txn(0, $urandom_range(63), side_b.axi_master.addr_base + offset, 64, 6, AxiIncr));
  end
  axi_wait_idle(200000);
endtask

// transactions accepted after the link returned: none may be left open
function automatic void fence_open_after(longint unsigned from);
  int open;
  open = 0;
  for (int r = 0; r < 2; r++)
  for (int i = 0; i < refm.axi_active[r].size(); i++)
  if (refm.axi_active[r][i].accepted_cycle > from) begin
    if (open < 8)
      check_fail($sformatf("dir %0d %s accepted at cycle %0d after the return never answered", r,
                           refm.axi_describe(refm.axi_active[r][i]), refm.axi_active[r][i].accepted_cycle));
    open++;
  end
endfunction

// set-up of the return test: requests accepted and not on the link, requests at the completer not issued
// to its memory, and read data returned by the memory and not on the link, for side s
function automatic int fence_req_queued(int s);
  return fence_accepted(s) - int'(tl_requests[s]);
endfunction

function automatic int fence_cpl_buffered(int s);
  if (s == 0) return int'(tl_requests[1]) - int'(side_a.axi_slave.aw_count + side_a.axi_slave.ar_count);
  return int'(tl_requests[0]) - int'(side_b.axi_slave.aw_count + side_b.axi_slave.ar_count);
endfunction

longint signed fence_rsp_base[2];
function automatic longint signed fence_rsp_words(int s);
  if (s == 0) return 9 * longint'(side_a.axi_slave.r_beats) - longint'(tl_resp_total[1]);
  return 9 * longint'(side_b.axi_slave.r_beats) - longint'(tl_resp_total[0]);
endfunction

function automatic bit fence_loaded(int s);
  return fence_req_queued(s) >= 2 && fence_cpl_buffered(s) >= 2 && fence_rsp_words(s) - fence_rsp_base[s] >= 36;
endfunction

// a failure both ways while each completer's request buffer, each channel 64 transmit queue and each
// channel 65 transmit queue hold work, under packet load on every channel. After the lanes return every
// transaction accepted is answered, each memory is exact and nothing ended with SLVERR executes late.
task automatic test_link_fail_return();
  longint unsigned start;
  longint unsigned fail_at;
  longint unsigned returned_at;
  longint unsigned created_before[2];
  bit [AZD_PKT_CHANNELS-1:0] stalled = '0;
  power_on();
  set_sources(0, 1, 1, 0);
  set_sources(1, 1, 1, 0);
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;
  exec_start();
  fork
    axi_prefill(0);
    axi_prefill(1);
  join
  axi_wait_idle(200000);
  db_stop = 0;
  fork
    db_feed();
  join_none

  // packet load on every channel gives the tunnel channels a small share, so their queues fill
  feeder_stop = 0;
  fork
    feed(0, 64, 1518, 0, stalled, 2);
    feed(1, 64, 1518, 0, stalled, 2);
  join_none
  fence_max_beats(32);
  fence_memories(20, 0);
  fence_rsp_base[0] = fence_rsp_words(0);
  fence_rsp_base[1] = fence_rsp_words(1);
  fence_traffic_start();

  // slow memories: requests wait at the completers, and read data they return waits behind the link
  start = cycle;
  while (!fence_loaded(0) || !fence_loaded(1)) begin
    if (cycle - start > 100000)
      fail_now($sformatf(
               "set-up never reached: requests queued %0d and %0d, at the completers %0d and %0d, response words %0d and %0d",
               fence_req_queued(0), fence_req_queued(1), fence_cpl_buffered(0), fence_cpl_buffered(1),
               fence_rsp_words(0) - fence_rsp_base[0], fence_rsp_words(1) - fence_rsp_base[1]));
    @(posedge clk);
  end
  repeat ($urandom_range(100)) @(posedge clk);

  fence_irq_arm();
  refm.axi_event_start(0);
  refm.axi_event_start(1);
  fail_at = cycle;
  fence_fail_at[0].push_back(fail_at);
  fence_fail_at[1].push_back(fail_at);
  fence_cross_by[0].push_back(fail_at);
  fence_cross_by[1].push_back(fail_at);
  $display(
      "nine lanes stuck each way at cycle %0d: requests accepted and not on the link %0d and %0d, at the completers and not issued %0d and %0d, read response words not on the link %0d and %0d, transactions in flight %0d and %0d",
      cycle, fence_req_queued(0), fence_req_queued(1), fence_cpl_buffered(1), fence_cpl_buffered(0),
      fence_rsp_words(1) - fence_rsp_base[1], fence_rsp_words(0) - fence_rsp_base[0], master_in_flight(0),
      master_in_flight(1));
  fence_stick(-1);
  fence_wait_link_fail(0, fail_at);
  fence_wait_link_fail(1, fail_at);
  refm.axi_event_effect(0);
  refm.axi_event_effect(1);
  exec_arm();
  $display("LINK_FAIL at side a at cycle %0d and at side b at cycle %0d", fence_irq_cycle[0], fence_irq_cycle[1]);
  fence_memories(800, 0);
  repeat (4 * metaframe_cycles()) @(posedge clk);
  fence_traffic_pause = 1;
  axi_wait_idle(100000);

  // the lanes return and the requesters go on at once
  fence_return();
  returned_at = cycle;
  fence_memories(600, 0);
  created_before[0] = side_a.axi_master.created;
  created_before[1] = side_b.axi_master.created;
  fence_traffic_pause = 0;
  start = cycle;
  while (side_a.axi_master.created < created_before[0] + 60 || side_b.axi_master.created < created_before[1] + 60) begin
    if (cycle - start > 300000) begin
      check_fail($sformatf("requests stopped being accepted after the return: %0d and %0d created",
                           side_a.axi_master.created - created_before[0], side_b.axi_master.created - created_before[1]));
      break;
    end
    @(posedge clk);
  end
  feeder_stop = 1;
  fence_traffic_stop = 1;
  axi_wait_idle(200000);
  fence_open_after(returned_at);
  fence_read_back();
  fence_open_after(returned_at);
  db_wait_delivered(200000);
  drain(200000);
  memory_idle_check(0);
  memory_idle_check(1);
  axi_memory_check();
  fence_exec_check();
  exec_summary(0);
  exec_summary(1);
  tunnel_report();
  finish_test();
endtask

// nine lanes stick in the direction into side f only, with tunnel traffic both ways. Side f enters FAIL,
// and side o raises LINK_FAIL once it sees STATE down. Every transaction open on either side when side f
// raised LINK_FAIL must end within the bound of the requester port, with BREADY and RREADY high from the
// failure on. The times are printed as a figure and judged.
task automatic test_one_way_fail();
  azd_axi_txn open_at_fail[$];
  int f;
  int o;
  int open_count[2];
  int owed[2];
  longint unsigned stuck_at;
  longint unsigned first_fail;
  longint unsigned deadline[2];
  longint unsigned last_end[2];
  longint unsigned start;
  longint unsigned returned_at;
  f = 1;
  void'($value$plusargs("fail_side=%d", f));
  o = 1 - f;
  power_on();
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;
  exec_start();
  fork
    axi_prefill(0);
    axi_prefill(1);
  join
  axi_wait_idle(200000);
  for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
    send(0, c, size_mixed(1600));
    send(1, c, size_mixed(1600));
  end
  db_stop = 0;
  fork
    db_feed();
  join_none
  fence_irq_arm();
  fence_max_beats(16);
  fence_memories(300, 0);
  fence_traffic_start();
  start = cycle;
  while (master_in_flight(0) < 8 || master_in_flight(1) < 8) begin
    if (cycle - start > 100000) fail_now("tunnel traffic never built up");
    @(posedge clk);
  end
  repeat ($urandom_range(2000)) @(posedge clk);

  fence_masters_ready();
  refm.axi_event_start(0);
  refm.axi_event_start(1);
  stuck_at = cycle;
  $display("nine lanes into side %0d stuck at cycle %0d with %0d and %0d transactions in flight", f, cycle,
           master_in_flight(0), master_in_flight(1));
  fence_stick(f);

  // side f enters FAIL and ends its transactions from the next cycle, and side o sees STATE down within
  // two metaframes and the capture pipeline; each then owes one cycle per response beat still due
  fence_wait_link_fail(f, stuck_at);
  first_fail = fence_irq_cycle[f];
  for (int r = 0; r < 2; r++) begin
    open_count[r] = 0;
    owed[r] = 0;
    for (int i = 0; i < refm.axi_active[r].size(); i++)
    if (refm.axi_active[r][i].accepted_cycle != 0 && !refm.axi_active[r][i].completed) begin
      open_at_fail.push_back(refm.axi_active[r][i]);
      open_count[r]++;
      owed[r] += beats_owed(refm.axi_active[r][i]);
    end
    last_end[r] = first_fail;
  end
  deadline[f] = first_fail + 1 + owed[f];
  deadline[o] = first_fail + FarFailDetectMetaframes * metaframe_cycles() + FarFailPipeline + 1 + owed[o];
  fork
    begin
      repeat (16) @(posedge clk);
      refm.axi_event_effect(f);
    end
    begin
      fence_wait_link_fail(o, stuck_at);
      repeat (16) @(posedge clk);
      refm.axi_event_effect(o);
    end
  join_none
  foreach (open_at_fail[i]) begin
    int r;
    r = open_at_fail[i].dir;
    while (!open_at_fail[i].completed && cycle <= deadline[r]) @(posedge clk);
    if (!open_at_fail[i].completed) begin
      dump_state();
      fail_now($sformatf(
               "side %0d: %s, open when side %0d raised LINK_FAIL at cycle %0d, still open at cycle %0d, bound %0d cycles (%0d beats owed); LINK_FAIL at side %0d %s",
               r, refm.axi_describe(open_at_fail[i]), f, first_fail, cycle, deadline[r] - first_fail, owed[r], o,
               fence_irq_cycle[o] == '1 ? "not raised" : $sformatf("at cycle %0d", fence_irq_cycle[o])));
    end
    if (open_at_fail[i].completed_cycle > last_end[r]) last_end[r] = open_at_fail[i].completed_cycle;
  end
  if (open_count[0] == 0 || open_count[1] == 0)
    check_fail($sformatf("transactions open when side %0d raised LINK_FAIL: %0d and %0d, both must have some", f,
                         open_count[0], open_count[1]));
  if (fence_irq_cycle[o] == '1 || fence_irq_cycle[o] > first_fail + FarFailDetectMetaframes * metaframe_cycles() + FarFailPipeline)
    check_fail($sformatf("side %0d raised LINK_FAIL %s, side %0d at cycle %0d", o,
                         fence_irq_cycle[o] == '1 ? "never" : $sformatf("at cycle %0d", fence_irq_cycle[o]), f, first_fail));
  $display(
      "FIGURE link failure of one receive direction, into side %0d: the far side raised LINK_FAIL %0d cycles after it; the %0d transactions open at side %0d ended %0d cycles after its LINK_FAIL (bound %0d, %0d beats owed), the %0d at side %0d ended %0d cycles after it (bound %0d, %0d beats owed, detection allowance %0d); transactions of up to 16 beats, BREADY and RREADY high, metaframe %0d, measured by make %s (top_one_way_fail)",
      f, fence_irq_cycle[o] - first_fail, open_count[f], f, last_end[f] - first_fail, deadline[f] - first_fail, owed[f],
      open_count[o], o, last_end[o] - first_fail, deadline[o] - first_fail, owed[o],
      FarFailDetectMetaframes * metaframe_cycles() + FarFailPipeline, mf_len, make_target);

  // requests of side o cross into f, which stopped receiving when the lanes stuck; those of side f cross on
  // the working direction until side f entered FAIL
  fence_fail_at[0].push_back(stuck_at);
  fence_fail_at[1].push_back(stuck_at);
  fence_cross_by[o].push_back(stuck_at);
  fence_cross_by[f].push_back(fence_irq_cycle[f]);
  exec_arm();
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  fence_memories(800, 0);
  repeat (4 * metaframe_cycles()) @(posedge clk);
  fence_traffic_pause = 1;
  axi_wait_idle(100000);

  fence_return();
  returned_at = cycle;
  fence_traffic_pause = 0;
  repeat (16 * metaframe_cycles()) @(posedge clk);
  fence_traffic_stop = 1;
  axi_wait_idle(200000);
  fence_read_back();
  fence_open_after(returned_at);
  db_wait_delivered(200000);
  drain(200000);
  memory_idle_check(0);
  memory_idle_check(1);
  axi_memory_check();
  fence_exec_check();
  exec_summary(0);
  exec_summary(1);
  tunnel_report();
  finish_test();
endtask

function automatic int own_epoch(bit [31:0] status);
  return int'(status[AZD_LS_EPOCH_LO+:AZD_EPOCH_W]);
endfunction

function automatic int peer_epoch(bit [31:0] status);
  return int'(status[AZD_LS_PEER_EPOCH_LO+:AZD_EPOCH_W]);
endfunction

// side a is reset eight times with tunnel traffic in flight both ways, and retrained once on request, so
// that its epoch runs through 7 to 0 and back to the number it started with. A read of side a with ID 3
// is held at side b's memory from the first epoch on. Once side a's epoch has that number again, a new
// read with ID 3 reaches the memory behind it and the old read is released: the new read must return its
// own data, so an old response with the same epoch number never answers a new request.
task automatic test_epoch_wrap();
  longint unsigned old_address;
  longint unsigned new_address;
  longint unsigned reset_at;
  longint unsigned start;
  azd_axi_txn old_read;
  azd_axi_txn new_read;
  bit [31:0] status_a;
  bit [31:0] status_b;
  bit [31:0] count;
  int epoch_first;
  int epoch_now;
  int epoch_expected;
  bit wrapped;
  string epoch_list;
  power_on();
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;

  // distinct known data at both addresses, outside the window of the random traffic
  old_address = side_a.axi_master.addr_base + 64'h2_0000;
  new_address = side_a.axi_master.addr_base + 64'h2_1000;
  side_a.axi_master.write(3, old_address, 4);
  side_a.axi_master.write(3, new_address, 4);
  reg_read(0, AZD_REG_LINK_STATUS, status_a);
  epoch_first = own_epoch(status_a);
  epoch_now = epoch_first;
  epoch_list = $sformatf("%0d", epoch_now);
  wrapped = 0;

  // the old read stays at side b's memory; side a only writes from here, so no other read is held there
  side_b.axi_slave.hold_reads = 1;
  old_read = side_a.axi_master.new_txn(0, 3, old_address, 4, 6, AxiIncr);
  side_a.axi_master.push(old_read);
  start = cycle;
  while (!old_read.cpl_issued) begin
    if (cycle - start > 100000) fail_now("the old read never reached side b's memory");
    @(posedge clk);
  end
  fence_write_permille[0] = 1000;
  fence_write_permille[1] = 500;
  fence_max_beats(64);
  fence_traffic_start();

  for (int k = 1; k <= 8; k++) begin
    for (int c = 0; c < AZD_PKT_CHANNELS; c += 3) begin
      send(0, c, size_mixed(1600));
      send(1, c, size_mixed(1600));
    end
    start = cycle;
    while (master_in_flight(0) < 4 || master_in_flight(1) < 4) begin
      if (cycle - start > 100000) fail_now($sformatf("reset %0d: tunnel traffic never built up", k));
      @(posedge clk);
    end
    repeat ($urandom_range(300)) @(posedge clk);

    refm.open_loss_window(0);
    refm.open_loss_window(1);
    refm.db_loss(0);
    refm.db_loss(1);
    refm.axi_event_start(1);
    reset_at = cycle;
    $display("reset %0d of side a at cycle %0d, epoch %0d, %0d and %0d transactions in flight", k, cycle,
             epoch_now, master_in_flight(0), master_in_flight(1));
    reset_assert(0);
    repeat (20) @(posedge clk);
    reset_release(0);
    repeat (3) @(posedge clk);
    refm.close_loss_window(0);
    configure_side(0);
    link_up(60 * mf_len + 30000);
    refm.close_loss_window(1);
    axi_new_epoch(1, reset_at);
    refm.axi_event_end(1);

    // the reset side adopts the epoch it last had plus one, and the far side reports it as its peer
    epoch_expected = (epoch_now + 1) % (1 << AZD_EPOCH_W);
    reg_read(0, AZD_REG_LINK_STATUS, status_a);
    reg_read(1, AZD_REG_LINK_STATUS, status_b);
    if (own_epoch(status_a) != epoch_expected)
      fail_now($sformatf("after reset %0d side a has epoch %0d, expected %0d", k, own_epoch(status_a), epoch_expected));
    if (peer_epoch(status_b) != epoch_expected)
      fail_now($sformatf("after reset %0d side b reports peer epoch %0d, expected %0d", k, peer_epoch(status_b),
                         epoch_expected));
    if (epoch_now == (1 << AZD_EPOCH_W) - 1 && epoch_expected == 0) wrapped = 1;
    epoch_now = epoch_expected;
    epoch_list = {epoch_list, $sformatf(" %0d", epoch_now)};

    // a requested retrain keeps the epoch and is no peer reset
    if (k == 4) begin
      reg_write(0, AZD_REG_CTRL, CtrlDefault | (1 << AZD_CTRL_RETRAIN));
      wait_counter(0, AZD_CNT_RETRAIN, 1, 8 * metaframe_cycles(), "requested retrain");
      link_up(60 * mf_len + 30000);
      reg_read(0, AZD_REG_LINK_STATUS, status_a);
      counter_read(1, AZD_CNT_PEER_RESET, count);
      if (own_epoch(status_a) != epoch_now)
        fail_now($sformatf("a requested retrain changed side a's epoch from %0d to %0d", epoch_now, own_epoch(status_a)));
      if (count != k) fail_now($sformatf("side b counted %0d peer resets after %0d resets and a retrain", count, k));
    end
  end
  $display("epochs of side a: %s", epoch_list);
  if (!wrapped) fail_now("the epoch of side a never went from 7 to 0");
  if (epoch_now != epoch_first) fail_now($sformatf("epoch %0d after eight resets, %0d before", epoch_now, epoch_first));
  if (old_read.completed) fail_now("the old read completed at its requester, which was reset");

  // a new read with ID 3 in the epoch of the old one, behind it at the memory
  new_read = side_a.axi_master.new_txn(0, 3, new_address, 4, 6, AxiIncr);
  side_a.axi_master.push(new_read);
  start = cycle;
  while (!new_read.cpl_issued) begin
    if (cycle - start > 100000) fail_now("the new read with ID 3 never reached side b's memory");
    @(posedge clk);
  end
  repeat (50) @(posedge clk);
  side_b.axi_slave.hold_reads = 0;
  start = cycle;
  while (!new_read.completed) begin
    if (cycle - start > 100000) fail_now("the new read with ID 3 never completed");
    @(posedge clk);
  end
  if (side_a.axi_master.slverr_cycle.exists(new_read.tag)) check_fail("the new read with ID 3 ended with SLVERR");
  $display("new read with ID 3 in epoch %0d completed at cycle %0d, the old one of that epoch released at the memory",
           epoch_now, cycle);

  // the tunnel goes on both ways
  fence_write_permille[0] = 500;
  repeat (8 * metaframe_cycles()) @(posedge clk);
  fence_traffic_stop = 1;
  axi_wait_idle(200000);
  drain(200000);
  memory_idle_check(0);
  memory_idle_check(1);
  counter_read(1, AZD_CNT_PEER_RESET, count);
  if (count != 8) check_fail($sformatf("side b counted %0d peer resets, expected 8", count));
  axi_memory_check();
  tunnel_report();
  finish_test();
endtask

// random tunnel traffic both ways beside packets and doorbells, with three link failures at random
// points: nine lanes stick both ways or into one side, for a random time, then return. Every transaction
// ends once with a response the reference model allows, OKAY data matches the reference memory, each
// memory is exact at the end, and no request ended with SLVERR executes after the link returned.
task automatic test_link_fail_random();
  bit [AZD_PKT_CHANNELS-1:0] stalled = '0;
  longint unsigned start;
  longint unsigned stuck_at;
  int into;
  power_on();
  set_sources(0, 1, 1, 800);
  set_sources(1, 1, 1, 800);
  set_sinks(0, 800, 2, 50);
  set_sinks(1, 800, 2, 50);
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;
  exec_start();
  fork
    axi_prefill(0);
    axi_prefill(1);
  join
  axi_wait_idle(200000);
  feeder_stop = 0;
  fork
    feed(0, 1, 1518, 0, stalled, 1);
    feed(1, 1, 1518, 0, stalled, 1);
  join_none
  db_stop = 0;
  fork
    db_feed();
  join_none
  fence_max_beats(64);
  fence_memories(500, 0);
  fence_traffic_start();

  for (int k = 0; k < 3; k++) begin
    repeat (2000 + $urandom_range(6000)) @(posedge clk);
    into = int'($urandom_range(2)) - 1;
    fence_irq_arm();
    refm.axi_event_start(0);
    refm.axi_event_start(1);
    stuck_at = cycle;
    $display("failure %0d: nine lanes stuck %s at cycle %0d with %0d and %0d transactions in flight", k,
             into < 0 ? "both ways" : into == 0 ? "into side a" : "into side b", cycle, master_in_flight(0),
             master_in_flight(1));
    fence_stick(into);
    if (into < 0) begin
      fence_wait_link_fail(0, stuck_at);
      fence_wait_link_fail(1, stuck_at);
      repeat (16) @(posedge clk);
      refm.axi_event_effect(0);
      refm.axi_event_effect(1);
    end else begin
      fence_wait_link_fail(into, stuck_at);
      repeat (16) @(posedge clk);
      refm.axi_event_effect(into);
      fence_wait_link_fail(1 - into, stuck_at);
      repeat (16) @(posedge clk);
      refm.axi_event_effect(1 - into);
    end
    fence_fail_at[0].push_back(stuck_at);
    fence_fail_at[1].push_back(stuck_at);
    for (int r = 0; r < 2; r++)
    if (into >= 0 && r == into) fence_cross_by[r].push_back(fence_irq_cycle[r]);
    else fence_cross_by[r].push_back(stuck_at);
    exec_arm();

    // traffic goes on during the failure, then stops so that every transaction has ended at the return
    repeat (1000 + $urandom_range(8000)) @(posedge clk);
    fence_traffic_pause = 1;
    axi_wait_idle(100000);
    fence_return();
    $display("failure %0d: link up again at cycle %0d", k, cycle);
    fence_traffic_pause = 0;
  end
  repeat (8 * metaframe_cycles()) @(posedge clk);
  fence_traffic_stop = 1;
  axi_wait_idle(200000);
  fence_read_back();
  feeder_stop = 1;
  db_wait_delivered(200000);
  drain(200000);
  memory_idle_check(0);
  memory_idle_check(1);
  axi_memory_check();
  fence_exec_check();
  tunnel_report();
  finish_test();
endtask

// a request waits in each channel 64 transmit queue, behind completers whose memories take nothing, when
// the lanes stick both ways. At the return the link words that carry the requester generation are
// damaged on every lane. With +damage=1 every IDLE link word up to the first REPLAY_START is damaged, so
// the IDLE word just before it is lost. With +damage=2 the IDLE link words and the first REPLAY_START are
// damaged while new requests are already accepted, so the replay starts again. No request ended with
// SLVERR executes after the return, and every request accepted after it is answered with exact data.
task automatic test_fence_link_damage();
  int mode;
  longint unsigned start;
  longint unsigned fail_at;
  longint unsigned returned_at;
  longint unsigned created_before[2];
  bit [15:0] mask;
  mode = 1;
  void'($value$plusargs("damage=%d", mode));
  power_on();
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;
  exec_start();
  fork
    axi_prefill(0);
    axi_prefill(1);
  join
  axi_wait_idle(200000);
  for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
    send(0, c, size_mixed(1600));
    send(1, c, size_mixed(1600));
  end
  phy_ab.track = 1;
  phy_ba.track = 1;

  // the memories take no request, so requests fill the completers and then wait in the transmit queues
  fence_memories(0, 0);
  fence_max_beats(16);
  fence_traffic_start();
  start = cycle;
  while (fence_req_queued(0) < 2 || fence_req_queued(1) < 2) begin
    if (cycle - start > 100000)
      fail_now($sformatf("requests never waited in both transmit queues: %0d and %0d", fence_req_queued(0),
                         fence_req_queued(1)));
    @(posedge clk);
  end
  fence_irq_arm();
  refm.axi_event_start(0);
  refm.axi_event_start(1);
  fail_at = cycle;
  fence_fail_at[0].push_back(fail_at);
  fence_fail_at[1].push_back(fail_at);
  fence_cross_by[0].push_back(fail_at);
  fence_cross_by[1].push_back(fail_at);
  $display("nine lanes stuck each way at cycle %0d: requests accepted and not on the link %0d and %0d, at the completers and not issued %0d and %0d",
           cycle, fence_req_queued(0), fence_req_queued(1), fence_cpl_buffered(1), fence_cpl_buffered(0));
  fence_stick(-1);
  fence_wait_link_fail(0, fail_at);
  fence_wait_link_fail(1, fail_at);
  refm.axi_event_effect(0);
  refm.axi_event_effect(1);
  exec_arm();
  $display("LINK_FAIL at side a at cycle %0d and at side b at cycle %0d", fence_irq_cycle[0], fence_irq_cycle[1]);
  fence_memories(800, 0);
  repeat (4 * metaframe_cycles()) @(posedge clk);
  fence_traffic_hold(1);
  axi_wait_idle(100000);

  // the return with the generation words damaged, and new requests from the moment both sides are up
  mask = 16'(1) << AZD_LTYPE_IDLE;
  if (mode == 2) mask |= 16'(1) << AZD_LTYPE_REPLAY_START;
  phy_ab.damage_link_words(mask, AZD_LTYPE_REPLAY_START);
  phy_ba.damage_link_words(mask, AZD_LTYPE_REPLAY_START);
  fence_unstick();
  link_up(120 * mf_len + 40000);
  refm.axi_event_end(0);
  refm.axi_event_end(1);
  returned_at = cycle;
  fence_memories(600, 0);
  created_before[0] = side_a.axi_master.created;
  created_before[1] = side_b.axi_master.created;
  fence_traffic_hold(0);
  exec_mark_link_up();
  fence_up_at[0].push_back(exec_link_up[0]);
  fence_up_at[1].push_back(exec_link_up[1]);
  $display("link words damaged at the return: %0d a to b, %0d b to a; first REPLAY_START at cycles %0d and %0d",
           phy_ab.link_words_damaged(), phy_ba.link_words_damaged(), exec_link_up[1], exec_link_up[0]);
  if (phy_ab.link_words_damaged() == 0 || phy_ba.link_words_damaged() == 0) fail_now("no link word was damaged");
  start = cycle;
  while (side_a.axi_master.created < created_before[0] + 60 || side_b.axi_master.created < created_before[1] + 60) begin
    if (cycle - start > 200000) begin
      check_fail($sformatf("requests stopped being accepted after the return: %0d and %0d created",
                           side_a.axi_master.created - created_before[0], side_b.axi_master.created - created_before[1]));
      break;
    end
    @(posedge clk);
  end
  fence_traffic_end();
  axi_wait_idle(200000);
  fence_open_after(returned_at);
  fence_read_back();
  fence_open_after(returned_at);
  drain(200000);
  memory_idle_check(0);
  memory_idle_check(1);
  axi_memory_check();
  fence_exec_check();
  exec_summary(0);
  exec_summary(1);
  tunnel_report();
  finish_test();
endtask

initial begin
  if (selected("top_fence_link_damage")) test_fence_link_damage();
  if (selected("top_link_fail_return")) test_link_fail_return();
  if (selected("top_one_way_fail")) test_one_way_fail();
  if (selected("top_epoch_wrap")) test_epoch_wrap();
  if (selected("top_link_fail_random")) test_link_fail_random();
end
