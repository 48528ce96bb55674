// requests of an old generation or epoch that side b's memory holds on m_axi across the exchange

function automatic bit cpl_test_selected();
  return selected("top_cpl_held_fence");
endfunction

// side b's m_axi watched from the failure on: the cycle in which its receiver completed the exchange
// (left WAIT for a REPLAY_START after it had been in WAIT), and every request handshake and W beat with
// strobes after it. Only requests from before the failure exist while the watch runs.
localparam logic [1:0] CplRxWait = 2'd2;
localparam logic [1:0] CplRxSettle = 2'd1;
bit cpl_watch = 0;
bit cpl_wait_seen = 0;
longint unsigned cpl_exchange_at = '1;
int cpl_early = 0;
int cpl_late = 0;

function automatic void cpl_late_report(string what);
  cpl_late++;
  if (cpl_late <= 8)
    check_fail($sformatf("side b's completer %s at cycle %0d, after its receiver completed the exchange at cycle %0d",
                         what, cycle, cpl_exchange_at));
endfunction

always @(posedge clk)
  if (cpl_watch) begin
    if (rx_retry_state[1] == CplRxWait) cpl_wait_seen = 1;
    else if (cpl_wait_seen && rx_retry_state[1] != CplRxSettle && cpl_exchange_at == '1) cpl_exchange_at = cycle;
    if (cpl_exchange_at == '1) begin
      cpl_early += int'(side_b.m_awvalid && side_b.m_awready) + int'(side_b.m_arvalid && side_b.m_arready);
    end else begin
      if (side_b.m_awvalid && side_b.m_awready)
        cpl_late_report($sformatf("issued a write to 0x%0h", side_b.m_awaddr));
      if (side_b.m_arvalid && side_b.m_arready)
        cpl_late_report($sformatf("issued a read of 0x%0h", side_b.m_araddr));
      if (side_b.m_wvalid && side_b.m_wready && side_b.m_wstrb != '0)
        cpl_late_report($sformatf("wrote a beat with strobes 0x%0h", side_b.m_wstrb));
    end
  end

// the largest LINK_STATUS.ATTEMPTS of each side while the exchange waits
int cpl_attempts_max[2] = '{0, 0};
task automatic cpl_poll_attempts();
  bit [31:0] value;
  for (int s = 0; s < 2; s++) begin
    reg_read(s, AZD_REG_LINK_STATUS, value);
    if (int'(value[AZD_LS_ATTEMPTS_LO+:4]) > cpl_attempts_max[s]) cpl_attempts_max[s] = int'(value[AZD_LS_ATTEMPTS_LO+:4]);
  end
  repeat (16) @(posedge clk);
endtask

// Side b's memory holds AWREADY, WREADY and ARREADY low. Side a sends six reads and writes of 1 to 4
// beats, and 200 cycles after side b presents the first of them on m_axi, side a enters FAIL for 300
// cycles (or, with +core_reset, its core is reset for 10 cycles). The memory raises its ready signals
// +hold=N cycles (500 by default) after the link is up on both sides. No request of side a from before the
// event may be issued, and no byte of it written, after side b's receiver completed the exchange. The hold
// starts no retrain and no acknowledge timeout, and LINK_STATUS.ATTEMPTS stays below 2 on both sides,
// since the return itself may cost one counted request, which a hold longer than eight retry timeouts
// would exceed if it counted.
task automatic test_cpl_held_fence();
  bit core_reset;
  bit found;
  int hold;
  azd_axi_txn t;
  longint unsigned event_at;
  longint unsigned up_at;
  longint unsigned ready_at;
  longint unsigned start;
  bit [31:0] retrain_before[2];
  bit [31:0] ack_before[2];
  bit [31:0] value;
  int lanes[$];
  core_reset = $test$plusargs("core_reset");
  hold = 500;
  void'($value$plusargs("hold=%d", hold));
  power_on();
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;
  exec_start();

  // six requests of side a, the first presented and held at side b's memory
  side_b.axi_slave.ready_permille = 0;
  for (int i = 0; i < 6; i++) begin
    t = side_a.axi_master.new_txn($urandom_range(1), $urandom_range(63), side_a.axi_master.addr_base + 4096 * i,
                                  1 + $urandom_range(3), 6, AxiIncr);
    if (t.write) side_a.axi_master.fill_write(t, 1);
    side_a.axi_master.push(t);
  end
  start = cycle;
  while (!side_b.m_awvalid && !side_b.m_arvalid) begin
    if (cycle - start > 20000) fail_now("side b never presented a request on m_axi");
    @(posedge clk);
  end
  $display("side b presents its first request at cycle %0d (%s), wvalid %0d wstrb 0x%0h", cycle,
           side_b.m_awvalid ? "write" : "read", side_b.m_wvalid, side_b.m_wstrb);
  repeat (200) @(posedge clk);

  // the event
  event_at = cycle;
  cpl_watch = 1;
  if (core_reset) begin
    refm.axi_event_start(1);
    $display("side a reset at cycle %0d", cycle);
    reset_assert(0);
    repeat (10) @(posedge clk);
    reset_release(0);
    repeat (3) @(posedge clk);
    configure_side(0);
    link_up(60 * mf_len + 30000);
    axi_new_epoch(1, event_at);
    refm.axi_event_end(1);
  end else begin
    refm.axi_event_start(0);
    refm.axi_event_start(1);
    for (int l = 0; l < Lanes; l++) lanes.push_back(l);
    lanes.shuffle();
    for (int i = 0; i < 9; i++) phy_ba.stick(lanes[i], $urandom_range(1));
    int_wait(0, AZD_INT_LINK_FAIL, 120 * mf_len + 40000, found);
    if (!found) fail_now("side a never raised LINK_FAIL");
    refm.axi_event_effect(0);
    $display("side a in FAIL by cycle %0d", cycle);
    repeat (300) @(posedge clk);
    for (int l = 0; l < Lanes; l++) phy_ba.unstick(l);
    link_up(120 * mf_len + 40000);
    refm.axi_event_effect(1);
    refm.axi_event_end(0);
    refm.axi_event_end(1);
  end
  up_at = cycle;
  for (int s = 0; s < 2; s++) begin
    counter_read(s, AZD_CNT_RETRAIN, retrain_before[s]);
    counter_read(s, AZD_CNT_ACK_TIMEOUT, ack_before[s]);
  end

  // the memory lets the held requests go
  while (cycle < up_at + longint'(hold)) cpl_poll_attempts();
  ready_at = cycle;
  side_b.axi_slave.ready_permille = 1000;
  $display("side b's memory ready again at cycle %0d, %0d cycles after the link was up on both sides", ready_at,
           ready_at - up_at);
  start = cycle;
  while (cpl_exchange_at == '1) begin
    if (cycle - start > 100000) fail_now("side b's receiver never completed the exchange");
    cpl_poll_attempts();
  end
  repeat (2000) @(posedge clk);
  cpl_watch = 0;
  $display("side b completed the exchange at cycle %0d, %0d cycles after the memory was ready again; requests issued before it %0d, handshakes of old requests after it %0d, largest ATTEMPTS %0d and %0d",
           cpl_exchange_at, longint'(cpl_exchange_at) - longint'(ready_at), cpl_early, cpl_late,
           cpl_attempts_max[0], cpl_attempts_max[1]);
  for (int s = 0; s < 2; s++) begin
    counter_read(s, AZD_CNT_RETRAIN, value);
    if (value != retrain_before[s])
      check_fail($sformatf("side %0d retrained during the hold: RETRAIN %0d, was %0d", s, value, retrain_before[s]));
    counter_read(s, AZD_CNT_ACK_TIMEOUT, value);
    if (value != ack_before[s])
      check_fail($sformatf("side %0d counted acknowledge timeouts during the hold: %0d, was %0d", s, value,
                           ack_before[s]));
    if (cpl_attempts_max[s] > 1)
      check_fail($sformatf("side %0d LINK_STATUS.ATTEMPTS reached %0d during the hold", s, cpl_attempts_max[s]));
  end

  // the tunnel works both ways afterwards
  axi_wait_idle(100000);
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  fork
    axi_random(0, 40, 500);
    axi_random(1, 40, 500);
  join
  axi_wait_idle(200000);
  fence_read_back();
  memory_idle_check(0);
  memory_idle_check(1);
  axi_memory_check();
  tunnel_report();
  finish_test();
endtask

initial if (selected("top_cpl_held_fence")) test_cpl_held_fence();
