// tunnel, doorbell and single-channel tests

int axi_count = 300;

// testbench self-test: an AXI master straight into a slave, and a doorbell model into another through a
// one-message register, all checked by the reference model
logic loop_axi_active = 0;
logic la_awvalid, la_awready, la_wvalid, la_wready, la_wlast, la_bvalid, la_bready;
logic la_arvalid, la_arready, la_rvalid, la_rready, la_rlast;
logic [AZD_AXI_ID_W-1:0] la_awid, la_bid, la_arid, la_rid;
logic [AZD_AXI_ADDR_W-1:0] la_awaddr, la_araddr;
logic [AZD_AXI_LEN_W-1:0] la_awlen, la_arlen;
logic [2:0] la_awsize, la_arsize, la_awprot, la_arprot;
logic [1:0] la_awburst, la_arburst, la_bresp, la_rresp;
logic la_awlock, la_arlock;
logic [3:0] la_awcache, la_arcache, la_awqos, la_arqos;
logic [AZD_AXI_DATA_W-1:0] la_wdata, la_rdata;
logic [AZD_AXI_STRB_W-1:0] la_wstrb;

azd_axi_master #(
    .DIR (0),
    .NAME("loop.axi_master")
) loop_axi_master (
    .clk(clk),
    .dut_rst_n(loop_axi_active),
    .awvalid(la_awvalid),
    .awready(la_awready),
    .awid(la_awid),
    .awaddr(la_awaddr),
    .awlen(la_awlen),
    .awsize(la_awsize),
    .awburst(la_awburst),
    .awlock(la_awlock),
    .awcache(la_awcache),
    .awprot(la_awprot),
    .awqos(la_awqos),
    .wvalid(la_wvalid),
    .wready(la_wready),
    .wdata(la_wdata),
    .wstrb(la_wstrb),
    .wlast(la_wlast),
    .bvalid(la_bvalid),
    .bready(la_bready),
    .bid(la_bid),
    .bresp(la_bresp),
    .arvalid(la_arvalid),
    .arready(la_arready),
    .arid(la_arid),
    .araddr(la_araddr),
    .arlen(la_arlen),
    .arsize(la_arsize),
    .arburst(la_arburst),
    .arlock(la_arlock),
    .arcache(la_arcache),
    .arprot(la_arprot),
    .arqos(la_arqos),
    .rvalid(la_rvalid),
    .rready(la_rready),
    .rid(la_rid),
    .rdata(la_rdata),
    .rresp(la_rresp),
    .rlast(la_rlast)
);

azd_axi_slave #(
    .DIR (0),
    .NAME("loop.axi_slave")
) loop_axi_slave (
    .clk(clk),
    .dut_rst_n(loop_axi_active),
    .awvalid(la_awvalid),
    .awready(la_awready),
    .awid(la_awid),
    .awaddr(la_awaddr),
    .awlen(la_awlen),
    .awsize(la_awsize),
    .awburst(la_awburst),
    .awlock(la_awlock),
    .awcache(la_awcache),
    .awprot(la_awprot),
    .awqos(la_awqos),
    .wvalid(la_wvalid),
    .wready(la_wready),
    .wdata(la_wdata),
    .wstrb(la_wstrb),
    .wlast(la_wlast),
    .bvalid(la_bvalid),
    .bready(la_bready),
    .bid(la_bid),
    .bresp(la_bresp),
    .arvalid(la_arvalid),
    .arready(la_arready),
    .arid(la_arid),
    .araddr(la_araddr),
    .arlen(la_arlen),
    .arsize(la_arsize),
    .arburst(la_arburst),
    .arlock(la_arlock),
    .arcache(la_arcache),
    .arprot(la_arprot),
    .arqos(la_arqos),
    .rvalid(la_rvalid),
    .rready(la_rready),
    .rid(la_rid),
    .rdata(la_rdata),
    .rresp(la_rresp),
    .rlast(la_rlast)
);

logic ld_tx_valid, ld_tx_ready, ld_rx_valid, ld_rx_ready, ld_back_ready, ld_back_valid;
logic [AZD_DB_W-1:0] ld_tx_data, ld_rx_data, ld_back_data;
logic [AZD_DB_W-1:0] ld_register;
logic ld_full = 0;
assign ld_tx_ready = loop_axi_active && !ld_full;
assign ld_rx_valid = ld_full;
assign ld_rx_data = ld_register;
always @(posedge clk)
  if (ld_tx_valid && ld_tx_ready) begin
    ld_register <= ld_tx_data;
    ld_full <= 1;
  end else if (ld_rx_valid && ld_rx_ready) ld_full <= 0;

azd_db_model #(
    .DIR (0),
    .NAME("loop.db_tx")
) loop_db_tx (
    .clk(clk),
    .dut_rst_n(loop_axi_active),
    .tx_valid(ld_tx_valid),
    .tx_ready(ld_tx_ready),
    .tx_data(ld_tx_data),
    .rx_valid(1'b0),
    .rx_ready(ld_back_ready),
    .rx_data(ld_back_data)
);

azd_db_model #(
    .DIR (1),
    .NAME("loop.db_rx")
) loop_db_rx (
    .clk(clk),
    .dut_rst_n(loop_axi_active),
    .tx_valid(ld_back_valid),
    .tx_ready(1'b0),
    .tx_data(ld_back_data),
    .rx_valid(ld_rx_valid),
    .rx_ready(ld_rx_ready),
    .rx_data(ld_rx_data)
);

task automatic test_selftest_axi();
  azd_axi_txn t;
  azd_axi_txn seen;
  int errors_before;
  internal_checks_required = 0;
  error_free = 0;
  side_a.port_checks = 0;
  side_b.port_checks = 0;
  #1;
  rst_n_a = 0;
  rst_n_b = 0;
  loop_axi_master.aw_gap_permille = 300;
  loop_axi_master.w_gap_permille = 300;
  loop_axi_master.ar_gap_permille = 300;
  loop_axi_master.bready_permille = 600;
  loop_axi_master.rready_permille = 600;
  loop_axi_slave.ready_permille = 600;
  loop_axi_slave.bvalid_permille = 600;
  loop_axi_slave.rvalid_permille = 600;
  loop_axi_slave.reorder = 1;
  loop_axi_master.max_active = AZD_AXI_MAX_OUTSTANDING;
  loop_db_rx.ready_permille = 400;
  loop_db_tx.gap_permille = 300;
  loop_axi_active = 1;
  for (int i = 0; i < 300; i++) loop_db_tx.push({$urandom, $urandom});
  loop_axi_master.run_random(axi_count, 500);
  loop_axi_master.wait_idle(100000);
  while (refm.db_expected[0].size() != 0 || loop_db_tx.to_send.size() != 0) @(posedge clk);
  refm.axi_memory_check(0, loop_axi_slave.memory);
  $display("self-test: %0d writes and %0d reads through the AXI loop, %0d EXOKAY, %0d DECERR",
           loop_axi_master.writes, loop_axi_master.reads, refm.axi_exokay[0], refm.axi_decerr[0]);
  if (loop_axi_master.writes + loop_axi_master.reads != axi_count || refm.axi_exokay[0] == 0 ||
      refm.axi_decerr[0] == 0)
    fail_now("AXI loop did not complete every transaction with every response kind");

  // the model rejects wrong read data, a wrong response, a duplicate at the completer, SLVERR without an
  // event and a doorbell out of order
  refm.max_reports = 0;
  errors_before = refm.errors;
  t = loop_axi_master.new_txn(0, 9, loop_axi_master.addr_base, 2, 6, AxiIncr);
  refm.axi_register(t);
  refm.axi_accepted(t, cycle);
  refm.axi_read_beat(t, ~'0, AxiOkay, 0, cycle);
  if (refm.errors != errors_before + 1) fail_now("model missed wrong read data");
  refm.axi_read_beat(t, '0, AxiSlvErr, 1, cycle);
  if (refm.errors != errors_before + 2) fail_now("model missed SLVERR without an event");
  t = loop_axi_master.new_txn(1, 9, loop_axi_master.addr_base, 1, 6, AxiIncr);
  loop_axi_master.fill_write(t, 1);
  refm.axi_register(t);
  refm.axi_accepted(t, cycle);
  seen = loop_axi_master.new_txn(1, 9, loop_axi_master.addr_base, 1, 6, AxiIncr);
  void'(refm.cpl_request(0, seen, cycle));
  void'(refm.cpl_request(0, seen, cycle));
  if (refm.errors != errors_before + 3) fail_now("model missed a write issued twice");
  t.w_sent = 1;
  refm.axi_write_response(t, AxiExOkay, cycle);
  if (refm.errors != errors_before + 4) fail_now("model missed a wrong write response");
  refm.db_send(0, 64'h1, cycle);
  refm.db_send(0, 64'h2, cycle);
  refm.db_deliver(0, 64'h2, cycle);
  refm.db_deliver(0, 64'h1, cycle);
  if (refm.errors < errors_before + 5) fail_now("model missed doorbells out of order");
  t = loop_axi_master.new_txn(0, 9, loop_axi_master.addr_base, 1, 6, AxiIncr);
  refm.axi_register(t);
  refm.axi_accepted(t, cycle);
  refm.axi_event_start(0);
  refm.axi_read_beat(t, '0, AxiSlvErr, 1, cycle);
  refm.axi_event_end(0);
  refm.db_expected[0].delete();
  if (refm.errors < errors_before + 5 || refm.cpl_reads[0].size() != 2)
    fail_now("model refused SLVERR after an event");
  refm.cpl_reads[0].delete();
  refm.errors = errors_before;
  refm.max_reports = 20;
  loop_axi_active = 0;
  finish_test();
endtask

function automatic bit axi_test_selected();
  return selected("selftest_axi") || selected("top_axi_random") || selected("top_xoff_axi") || selected("top_peer_reset_axi") ||
      selected("top_link_fail_axi") || selected("top_msg_order") || selected("top_msg_latency") ||
      selected("top_axi_rate_write") || selected("top_axi_rate_read") || selected("top_axi_rate_loaded") ||
      selected("top_single_channel_64") || selected("top_axi_read_interleave") || selected("top_link_fail_inflight") ||
      selected("top_peer_reset_resp") || selected("top_interleave_reset") || selected("top_link_fail_exec") ||
      selected("top_far_fail_axi");
endfunction

// random gaps and ready rates on all five channels of both AXI ports and on the doorbells
function automatic void axi_backpressure(int side, int permille);
  if (side == 0) begin
    side_a.axi_master.aw_gap_permille = permille / 2;
    side_a.axi_master.w_gap_permille = permille / 2;
    side_a.axi_master.ar_gap_permille = permille / 2;
    side_a.axi_master.bready_permille = 1000 - permille;
    side_a.axi_master.rready_permille = 1000 - permille;
    side_a.axi_slave.ready_permille = 1000 - permille;
    side_a.axi_slave.bvalid_permille = 1000 - permille;
    side_a.axi_slave.rvalid_permille = 1000 - permille;
    side_a.axi_slave.reorder = permille > 0;
  end else begin
    side_b.axi_master.aw_gap_permille = permille / 2;
    side_b.axi_master.w_gap_permille = permille / 2;
    side_b.axi_master.ar_gap_permille = permille / 2;
    side_b.axi_master.bready_permille = 1000 - permille;
    side_b.axi_master.rready_permille = 1000 - permille;
    side_b.axi_slave.ready_permille = 1000 - permille;
    side_b.axi_slave.bvalid_permille = 1000 - permille;
    side_b.axi_slave.rvalid_permille = 1000 - permille;
    side_b.axi_slave.reorder = permille > 0;
  end
endfunction

task automatic axi_random(int side, int count, int write_permille);
  if (side == 0) side_a.axi_master.run_random(count, write_permille);
  else side_b.axi_master.run_random(count, write_permille);
endtask

task automatic axi_wait_idle(int max_cycles);
  fork
    side_a.axi_master.wait_idle(max_cycles);
    side_b.axi_master.wait_idle(max_cycles);
  join
endtask

// each completer's memory against what its far requester wrote
function automatic void axi_memory_check();
  refm.axi_memory_check(0, side_b.axi_slave.memory);
  refm.axi_memory_check(1, side_a.axi_slave.memory);
endfunction

// after a peer reset seen by requester dir, taken as in effect once the link is up again: a transaction
// accepted after the event began may have been accepted in the new epoch, so SLVERR is allowed and not
// required, and one not yet accepted belongs to the new epoch and completes normally
function automatic void axi_new_epoch(int dir, longint unsigned event_at);
  refm.axi_event_effect(dir);
  foreach (refm.axi_active[dir][i])
  if (refm.axi_active[dir][i].accepted_cycle == 0) begin
    refm.axi_active[dir][i].slverr_allowed = 0;
    refm.axi_active[dir][i].slverr_required = 0;
    refm.axi_active[dir][i].lossable = 0;
  end else if (refm.axi_active[dir][i].accepted_cycle > event_at)
    refm.axi_active[dir][i].slverr_required = 0;
endfunction

task automatic int_wait(int side, int bit_index, int max_cycles, output bit found);
  bit [31:0] value;
  longint unsigned start;
  start = cycle;
  found = 0;
  while (cycle - start < max_cycles) begin
    reg_read(side, AZD_REG_INT_STATUS, value);
    if (value[bit_index]) begin
      found = 1;
      return;
    end
    repeat (16) @(posedge clk);
  end
endtask

function automatic int master_in_flight(int side);
  return side == 0 ? side_a.axi_master.in_flight : side_b.axi_master.in_flight;
endfunction

// read data leaves each requester beat for beat in the order its far memory returned it
function automatic void read_order_start();
  side_a.axi_master.log_read_order = 1;
  side_b.axi_master.log_read_order = 1;
  side_a.axi_slave.log_read_order = 1;
  side_b.axi_slave.log_read_order = 1;
endfunction

function automatic void read_order_check();
  for (int r = 0; r < 2; r++) begin
    int beats;
    beats = r == 0 ? side_b.axi_slave.read_order.size() : side_a.axi_slave.read_order.size();
    if (beats != (r == 0 ? side_a.axi_master.read_order.size() : side_b.axi_master.read_order.size()))
      check_fail($sformatf("requester %0d returned %0d read beats, its far memory %0d", r,
                           r == 0 ? side_a.axi_master.read_order.size() : side_b.axi_master.read_order.size(), beats));
    for (int i = 0; i < beats; i++) begin
      bit [AZD_AXI_ID_W:0] memory_beat;
      bit [AZD_AXI_ID_W:0] port_beat;
      memory_beat = r == 0 ? side_b.axi_slave.read_order[i] : side_a.axi_slave.read_order[i];
      if (i >= (r == 0 ? side_a.axi_master.read_order.size() : side_b.axi_master.read_order.size())) break;
      port_beat = r == 0 ? side_a.axi_master.read_order[i] : side_b.axi_master.read_order[i];
      if (memory_beat != port_beat) begin
        check_fail($sformatf("requester %0d read beat %0d has ID %0d RLAST %0d, its far memory returned ID %0d RLAST %0d",
                             r, i, port_beat[AZD_AXI_ID_W-1:0], port_beat[AZD_AXI_ID_W],
                             memory_beat[AZD_AXI_ID_W-1:0], memory_beat[AZD_AXI_ID_W]));
        break;
      end
    end
    $display("requester %0d: %0d read beats in the order of its far memory", r, beats);
  end
endfunction

// random reads and writes both ways with backpressure everywhere, beside packet traffic on every channel
task automatic test_axi_random();
  bit [AZD_PKT_CHANNELS-1:0] stalled = '0;
  power_on();
  set_sources(0, 1, 1, 800);
  set_sources(1, 1, 1, 800);
  set_sinks(0, 800, 2, 50);
  set_sinks(1, 800, 2, 50);
  axi_backpressure(0, 300);
  axi_backpressure(1, 300);
  link_up(40 * mf_len + 20000);
  feeder_stop = 0;
  fork
    feed(0, 1, 1518, 0, stalled, 2);
    feed(1, 1, 1518, 0, stalled, 2);
  join_none
  read_order_start();
  fork
    axi_random(0, axi_count, 500);
    axi_random(1, axi_count, 500);
  join
  axi_wait_idle(200000);
  feeder_stop = 1;
  drain(200000);
  axi_memory_check();
  read_order_check();
  finish_test();
endtask

// every packet channel held at XOFF by stalled sinks while AXI reads and writes run both ways
task automatic test_xoff_axi();
  bit [31:0] xon0;
  bit [31:0] xon1;
  bit [31:0] xon2;
  longint unsigned start;
  bit all_off;
  power_on();
  link_up(40 * mf_len + 20000);
  stall_channels(0, '1);
  stall_channels(1, '1);
  for (int round = 0; round < 6; round++)
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      send(0, c, 1518);
      send(1, c, 1518);
    end

  // both schedulers see every packet channel at XOFF
  start = cycle;
  do begin
    repeat (64) @(posedge clk);
    all_off = 1;
    for (int side = 0; side < 2; side++) begin
      reg_read(side, AZD_REG_XON_STATUS0, xon0);
      reg_read(side, AZD_REG_XON_STATUS1, xon1);
      if ({xon1, xon0} != '0) all_off = 0;
    end
    if (cycle - start > 100000)
      fail_now($sformatf("packet channels not all at XOFF (side b XON %h)", {xon1, xon0}));
  end while (!all_off);
  $display("every packet channel at XOFF on both sides after %0d cycles", cycle - start);

  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  fork
    axi_random(0, axi_count, 500);
    axi_random(1, axi_count, 500);
  join
  axi_wait_idle(200000);
  for (int side = 0; side < 2; side++) begin
    reg_read(side, AZD_REG_XON_STATUS0, xon0);
    reg_read(side, AZD_REG_XON_STATUS1, xon1);
    reg_read(side, AZD_REG_XON_STATUS2, xon2);
    if ({xon1, xon0} != '0)
      fail_now($sformatf("side %0d: packet channels left XOFF while the sinks were stalled", side));
    if (!xon2[AZD_CH_AXI_RSP-AZD_CH_AXI_REQ])
      fail_now($sformatf("side %0d: channel 65 at XOFF", side));
  end
  $display("%0d AXI transactions each way completed with every packet channel at XOFF", axi_count);
  stall_channels(0, '0);
  stall_channels(1, '0);
  drain(200000);
  axi_memory_check();
  finish_test();
endtask

// side a is reset while its read with ID 3 has been issued by the far completer and is held there; the new
// read with ID 3 must return its own data and never the old response
task automatic test_peer_reset_axi();
  longint unsigned old_address;
  longint unsigned new_address;
  longint unsigned b_address;
  longint unsigned issued;
  azd_axi_txn old_read;
  azd_axi_txn new_read;
  azd_axi_txn b_read;
  bit [31:0] count;
  bit found;
  longint unsigned reset_at;
  power_on();
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;

  // distinct known data at both addresses, and at the address of side b's read
  old_address = side_a.axi_master.addr_base + 64'h2_0000;
  new_address = side_a.axi_master.addr_base + 64'h2_1000;
  b_address = side_b.axi_master.addr_base + 64'h2_0000;
  side_a.axi_master.write(3, old_address, 4);
  side_a.axi_master.write(3, new_address, 4);
  side_b.axi_master.write(5, b_address, 4);
  for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
    send(0, c, size_mixed(1600));
    send(1, c, size_mixed(1600));
  end

  // random traffic both ways, then the reads held at both completers
  fork
    axi_random(0, 60, 700);
    axi_random(1, 60, 700);
  join_none
  repeat (400) @(posedge clk);
  side_b.axi_slave.hold_reads = 1;
  side_a.axi_slave.hold_reads = 1;
  issued = side_b.axi_slave.ar_count;
  old_read = side_a.axi_master.new_txn(0, 3, old_address, 4, 6, AxiIncr);
  side_a.axi_master.push(old_read);
  b_read = side_b.axi_master.new_txn(0, 5, b_address, 4, 6, AxiIncr);
  side_b.axi_master.push(b_read);
  while (!old_read.cpl_issued || !b_read.cpl_issued) begin
    if (cycle > 200000) fail_now("held reads never issued at the completers");
    @(posedge clk);
  end
  repeat (50 + $urandom_range(200)) @(posedge clk);

  // reset of side a with traffic in flight both ways
  refm.open_loss_window(0);
  refm.open_loss_window(1);
  refm.db_loss(0);
  refm.db_loss(1);
  refm.axi_event_start(1);
  b_read.slverr_required = 1;
  $display("side a reset at cycle %0d with %0d and %0d transactions in flight", cycle,
           master_in_flight(0), master_in_flight(1));
  reset_at = cycle;
  reset_assert(0);
  repeat (20) @(posedge clk);
  side_a.axi_slave.hold_reads = 0;
  reset_release(0);
  repeat (3) @(posedge clk);
  refm.close_loss_window(0);
  configure_side(0);
  link_up(60 * mf_len + 30000);
  refm.close_loss_window(1);
  axi_new_epoch(1, reset_at);
  refm.axi_event_end(1);

  // the new read with ID 3 reaches side b behind the held old one, which is then released
  issued = side_b.axi_slave.ar_count;
  new_read = side_a.axi_master.new_txn(0, 3, new_address, 4, 6, AxiIncr);
  side_a.axi_master.push(new_read);
  while (!new_read.cpl_issued) begin
    if (cycle > 400000) fail_now("new read with ID 3 never issued at the completer");
    @(posedge clk);
  end
  side_b.axi_slave.hold_reads = 0;
  while (!new_read.completed) begin
    if (cycle > 400000) fail_now("new read with ID 3 never completed");
    @(posedge clk);
  end
  if (!b_read.completed) fail_now("side b's read held at the reset completer never completed");
  $display("new read with ID 3 completed at cycle %0d", cycle);

  // the tunnel works both ways afterwards
  fork
    axi_random(0, 60, 500);
    axi_random(1, 60, 500);
  join
  axi_wait_idle(200000);
  drain(200000);
  counter_read(1, AZD_CNT_PEER_RESET, count);
  if (count != 1) fail_now($sformatf("side b counted %0d peer resets, expected 1", count));
  axi_memory_check();
  finish_test();
endtask

// fewer than eight healthy lanes both ways: outstanding and new transactions end with SLVERR, and the tunnel
// works again once the lanes return
task automatic test_link_fail_axi();
  int lanes[$];
  bit found[2];
  bit generating;
  power_on();
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;
  for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
    send(0, c, size_mixed(1600));
    send(1, c, size_mixed(1600));
  end
  fork
    axi_random(0, 40, 500);
    axi_random(1, 40, 500);
  join_none
  repeat (300 + $urandom_range(300)) @(posedge clk);

  // nine lanes stick in each direction
  for (int l = 0; l < Lanes; l++) lanes.push_back(l);
  lanes.shuffle();
  refm.axi_event_start(0);
  refm.axi_event_start(1);
  $display("nine lanes stuck each way at cycle %0d with %0d and %0d transactions in flight", cycle,
           master_in_flight(0), master_in_flight(1));
  for (int i = 0; i < 9; i++) begin
    phy_ab.stick(lanes[i], $urandom_range(1));
    phy_ba.stick(lanes[(i+5)%Lanes], $urandom_range(1));
  end
  for (int side = 0; side < 2; side++) begin
    int_wait(side, AZD_INT_LINK_FAIL, 120 * mf_len + 40000, found[side]);
    if (!found[side]) fail_now($sformatf("side %0d never raised LINK_FAIL", side));
    refm.axi_event_effect(side);
  end
  $display("LINK_FAIL on both sides at cycle %0d", cycle);

  // new transactions while the link has failed are answered without being sent
  fork
    axi_random(0, 30, 500);
    axi_random(1, 30, 500);
  join
  axi_wait_idle(20000);

  for (int l = 0; l < Lanes; l++) begin
    phy_ab.unstick(l);
    phy_ba.unstick(l);
  end
  link_up(120 * mf_len + 40000);
  refm.axi_event_end(0);
  refm.axi_event_end(1);
  fork
    axi_random(0, 60, 500);
    axi_random(1, 60, 500);
  join
  axi_wait_idle(200000);
  drain(200000);
  axi_memory_check();
  finish_test();
endtask

// doorbells both ways, with random db_rx_ready and a stretch with side b's db_rx_ready low long enough to
// take channel 66 to XOFF at side a's scheduler
task automatic test_msg_order();
  bit [31:0] xon2;
  bit found_xoff;
  int per_side;
  longint unsigned start;
  per_side = axi_count;
  power_on();
  side_a.doorbell.ready_permille = 300;
  side_b.doorbell.ready_permille = 300;
  side_a.doorbell.gap_permille = 300;
  side_b.doorbell.gap_permille = 300;
  link_up(40 * mf_len + 20000);
  for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
    send(0, c, size_mixed(1600));
    send(1, c, size_mixed(1600));
  end
  for (int i = 0; i < per_side; i++) begin
    side_a.doorbell.push({$urandom, $urandom});
    side_b.doorbell.push({$urandom, $urandom});
  end
  repeat (2000) @(posedge clk);

  // side b stops taking messages until side a sees channel 66 at XOFF
  side_b.doorbell.hold_rx = 1;
  for (int i = 0; i < 600; i++) side_a.doorbell.push({$urandom, $urandom});
  found_xoff = 0;
  start = cycle;
  while (!found_xoff && cycle - start < 60000) begin
    repeat (32) @(posedge clk);
    reg_read(0, AZD_REG_XON_STATUS2, xon2);
    found_xoff = !xon2[AZD_CH_MSG-AZD_CH_AXI_REQ];
  end
  if (!found_xoff) fail_now("channel 66 never at XOFF with side b's db_rx_ready held low");
  $display("channel 66 at XOFF at side a %0d cycles after db_rx_ready was held low, %0d messages accepted",
           cycle - start, side_a.doorbell.sent);
  repeat (3000) @(posedge clk);
  side_b.doorbell.hold_rx = 0;

  start = cycle;
  while (side_a.doorbell.to_send.size() + side_b.doorbell.to_send.size() != 0 ||
         refm.db_expected[0].size() + refm.db_expected[1].size() != 0) begin
    if (cycle - start > 200000)
      fail_now($sformatf("doorbells not delivered: %0d and %0d waiting", refm.db_expected[0].size(),
                         refm.db_expected[1].size()));
    repeat (32) @(posedge clk);
  end
  drain(100000);
  finish_test();
endtask

// doorbell latency: idle, then behind full BurstMax load on all 64 packet channels. A message is timed from
// the cycle db_tx accepts it to the packer beat that carries its burst word, and its wait is the number of
// words that leave the packer after the packer's message slot takes it and ahead of that burst word
int msg_fixed_words = 1;
bit msg_watch = 0;
bit msg_accepted = 0;
bit msg_taken = 0;
longint unsigned pk_words_out = 0;
longint unsigned msg_accept_cycle;
longint unsigned msg_take_words;
longint unsigned msg_latency_max;
longint unsigned msg_latency_min;
longint unsigned msg_words_max;
longint unsigned msg_samples;

always @(negedge clk) begin
  bit [63:0] word;
  bit [2:0] kind;
  if (msg_watch && pk_valid[0] && side_a.dut_active) begin
    for (int i = 0; i < AZD_BEAT_WORDS; i++) begin
      word = pk_data[0][64*i+:64];
      kind = word[AZD_CW_KIND_HI:AZD_CW_KIND_LO];
      if (pk_ctrl[0][i] && (kind == AZD_CW_BURST || kind == AZD_CW_BURST_SOP) &&
          word[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO] == AZD_CH_MSG && msg_taken) begin
        msg_taken = 0;
        msg_accepted = 0;
        if (cycle - msg_accept_cycle > msg_latency_max) msg_latency_max = cycle - msg_accept_cycle;
        if (cycle - msg_accept_cycle < msg_latency_min) msg_latency_min = cycle - msg_accept_cycle;
        if (pk_words_out + i - msg_take_words > msg_words_max)
          msg_words_max = pk_words_out + i - msg_take_words;
        msg_samples++;
      end
    end
    pk_words_out += AZD_BEAT_WORDS;
  end
  if (msg_watch && side_a.db_tx_valid && side_a.db_tx_ready && side_a.dut_active) begin
    msg_accepted = 1;
    msg_accept_cycle = cycle;
  end
  if (msg_watch && msg_accepted && !msg_taken && side_a.u_dut.u_core.mg_tx_valid &&
      side_a.u_dut.u_core.pk_mg_ready) begin
    msg_taken = 1;
    msg_take_words = pk_words_out;
  end
end

// one message at a time from side a, at random spacing
task automatic msg_probe(int samples);
  longint unsigned target;
  longint unsigned start;
  msg_latency_max = 0;
  msg_latency_min = '1;
  msg_words_max = 0;
  msg_samples = 0;
  msg_watch = 1;
  for (int i = 0; i < samples; i++) begin
    repeat (50 + $urandom_range(150)) @(posedge clk);
    target = msg_samples + 1;
    start = cycle;
    side_a.doorbell.push({$urandom, $urandom});
    while (msg_samples < target) begin
      if (cycle - start > 5000) fail_now("doorbell never left the packer");
      @(posedge clk);
    end
  end
  msg_watch = 0;
endtask

task automatic test_msg_latency();
  bit [AZD_PKT_CHANNELS-1:0] stalled = '0;
  int bound_words;
  mf_len = AZD_MF_LEN_DEFAULT;
  power_on();
  link_up(40 * mf_len + 20000);

  msg_probe(40);
  $display(
      "FIGURE doorbell latency, packet channels idle: %0d to %0d cycles from db_tx accepted to the packer beat of its burst word, at most %0d words ahead of it after the slot took it, %0d messages, metaframe %0d, measured by make %s",
      msg_latency_min, msg_latency_max, msg_words_max, msg_samples, mf_len, make_target);

  // every packet channel of side a backlogged with packets that split into BurstMax bursts
  feeder_stop = 0;
  fork
    feed(0, 2048, 2048, 0, stalled, 4);
  join_none
  repeat (2 * mf_len) @(posedge clk);
  msg_probe(200);
  bound_words = burst_max_words + msg_fixed_words;
  $display(
      "FIGURE doorbell latency under BurstMax load on all 64 packet channels: %0d to %0d cycles, at most %0d words left the packer between the message slot taking a message and its burst word (bound one BurstMax of BurstMax/8 words plus %0d control word, %0d words), %0d messages, 2048-byte packets, metaframe %0d, measured by make %s",
      msg_latency_min, msg_latency_max, msg_words_max, msg_fixed_words, bound_words, msg_samples, mf_len, make_target);
  if (msg_words_max > bound_words)
    fail_now($sformatf("a doorbell waited behind %0d packet data words, bound %0d", msg_words_max,
                       bound_words));
  feeder_stop = 1;
  drain(400000);
  finish_test();
endtask

// tunnel rate: 16-beat full-width incrementing bursts back to back, packet channels idle unless loaded
task automatic axi_stream(int side, bit write, longint unsigned base, int window_bytes, ref bit stop);
  azd_axi_txn t;
  longint unsigned offset;
  offset = 0;
  while (!stop) begin
    @(posedge clk);
    while ((side == 0 ? side_a.axi_master.in_flight : side_b.axi_master.in_flight) < 64) begin
      if (side == 0) begin
        t = side_a.axi_master.new_txn(write, $urandom_range(63), base + offset, 16, 6, AxiIncr);
        if (write) side_a.axi_master.fill_write(t, 1);
        side_a.axi_master.push(t);
      end else begin
        t = side_b.axi_master.new_txn(write, $urandom_range(63), base + offset, 16, 6, AxiIncr);
        if (write) side_b.axi_master.fill_write(t, 1);
        side_b.axi_master.push(t);
      end
      offset = (offset + 1024) % window_bytes;
    end
  end
endtask

bit stream_stop = 0;

task automatic axi_rate(string what, bit loaded);
  longint unsigned start;
  longint unsigned w_start;
  longint unsigned r_start;
  longint unsigned window;
  real w_rate;
  real r_rate;
  string condition;
  string judged;
  bit [AZD_PKT_CHANNELS-1:0] stalled = '0;
  mf_len = AZD_MF_LEN_DEFAULT;
  power_on();
  link_up(40 * mf_len + 20000);
  window = 3 * mf_len * 67 / 64;

  // read data comes from a region the requester wrote first
  if (what != "write") begin
    stream_stop = 0;
    fork
      axi_stream(1, 1, side_b.axi_master.addr_base, 65536, stream_stop);
    join_none
    while (side_b.axi_master.writes < 80) @(posedge clk);
    stream_stop = 1;
    axi_wait_idle(50000);
  end
  if (loaded) begin
    feeder_stop = 0;
    fork
      feed(0, 64, 1518, 0, stalled, 4);
      feed(1, 64, 1518, 0, stalled, 4);
    join_none
  end
  stream_stop = 0;
  fork
    if (what != "read") axi_stream(0, 1, side_a.axi_master.addr_base, 65536, stream_stop);
    if (what != "write") axi_stream(1, 0, side_b.axi_master.addr_base, 65536, stream_stop);
  join_none
  repeat (mf_len) @(posedge clk);
  start = cycle;
  w_start = side_a.axi_master.w_beats;
  r_start = side_b.axi_master.r_beats;
  repeat (window) @(posedge clk);
  w_rate = real'(side_a.axi_master.w_beats - w_start) / real'(cycle - start);
  r_rate = real'(side_b.axi_master.r_beats - r_start) / real'(cycle - start);
  stream_stop = 1;
  feeder_stop = 1;
  if (loaded) begin
    condition = " with every packet channel at full load (uniform 64..1518-byte packets)";
    judged = ", reported only";
  end else begin
    condition = ", packet channels idle";
    judged = ", target 90%";
  end
  if (what != "read")
    $display(
        "FIGURE tunnel write rate%s: %0.2f%% of one W beat per cycle at s_axi (16-beat 512-bit INCR writes back to back, completer memory always ready), %0d cycles, metaframe %0d%s, measured by make %s",
        condition, 100.0 * w_rate, cycle - start, mf_len, judged, make_target);
  if (what != "write")
    $display(
        "FIGURE tunnel read rate%s: %0.2f%% of one R beat per cycle at s_axi (16-beat 512-bit INCR reads back to back, completer memory always ready), %0d cycles, metaframe %0d%s, measured by make %s",
        condition, 100.0 * r_rate, cycle - start, mf_len, judged, make_target);
  if (!loaded && what != "read" && w_rate < 0.9)
    fail_now($sformatf("write rate %0.2f%% below the 90%% target", 100.0 * w_rate));
  if (!loaded && what != "write" && r_rate < 0.9)
    fail_now($sformatf("read rate %0.2f%% below the 90%% target", 100.0 * r_rate));
  axi_wait_idle(100000);
  drain(400000);
  axi_memory_check();
  finish_test();
endtask

// one channel alone, judged: 1518-byte packets against the post-64b/67b capacity, 64-byte packets against
// one ingress port's rate of one packet per cycle
task automatic test_one_channel(int bytes, real target);
  int channel;
  longint unsigned start;
  longint unsigned delivered;
  longint unsigned packets;
  longint unsigned ingress;
  real ratio;
  mf_len = AZD_MF_LEN_DEFAULT;
  power_on();
  channel = $urandom_range(AZD_PKT_CHANNELS - 1);
  set_sources(0, 0, 0, 0);
  link_up(40 * mf_len + 20000);
  feeder_stop = 0;
  fork
    while (!feeder_stop) begin
      while (queued_channel(0, channel) < 16) send(0, channel, bytes);
      @(posedge clk);
    end
  join_none
  for (int i = 0; i < 20; i++) send(1, channel, size_mixed(2048));
  repeat (mf_len) @(posedge clk);
  sink_window_clear();
  packets = side_b.sink0.packets + side_b.sink1.packets;
  ingress = side_a.src0.packets_done + side_a.src1.packets_done;
  start = cycle;
  repeat (3 * mf_len * 67 / 64) @(posedge clk);
  delivered = sink_bytes(1);
  packets = side_b.sink0.packets + side_b.sink1.packets - packets;
  ingress = side_a.src0.packets_done + side_a.src1.packets_done - ingress;
  feeder_stop = 1;
  if (bytes >= 1024) begin
    ratio = real'(delivered) / (capacity_bytes_per_cycle(mf_len) * real'(cycle - start));
    $display(
        "FIGURE one channel of %0d-byte packets alone: %0.2f%% of post-64b/67b lane capacity, channel %0d, %0d cycles, metaframe %0d, target %0.0f%%, measured by make %s",
        bytes, 100.0 * ratio, channel, cycle - start, mf_len, 100.0 * target, make_target);
  end else begin
    ratio = real'(packets) / real'(cycle - start);
    $display(
        "FIGURE one channel of %0d-byte packets alone: %0.2f%% of one packet per cycle (one ingress port), %0.2f%% of post-64b/67b lane capacity, ingress took %0.2f packets per cycle, channel %0d, %0d cycles, metaframe %0d, target %0.0f%%, measured by make %s",
        bytes, 100.0 * ratio,
        100.0 * real'(delivered) / (capacity_bytes_per_cycle(mf_len) * real'(cycle - start)),
        real'(ingress) / real'(cycle - start), channel, cycle - start, mf_len, 100.0 * target, make_target);
  end
  if (ratio < target)
    fail_now($sformatf("one channel of %0d-byte packets: %0.2f%% below the %0.0f%% target", bytes,
                       100.0 * ratio, 100.0 * target));
  drain(100000);
  finish_test();
endtask

// tunnel packets as the link carries them, from the first sending of each numbered beat. Each side's
// stream holds the requests of its own requester on channel 64 and the responses for the far requester on
// channel 65. A requester stores only responses that carry its current tag, and the tag of a request
// names the response words reserved for it, so per tag the response words sent never exceed the response
// words of the requests sent. Responses of an ended epoch are dropped at the response buffer input and
// are only counted.
localparam int TunnelHdrWrite = 63;
localparam int TunnelHdrLenLo = 48;
localparam int TunnelHdrTagLo = 22;
localparam int TunnelHdrOffsetLo = 14;
localparam int TunnelEnd = 2;
localparam int TunnelTags = 64;

// per requester: response words its requests called for and response words it was sent, per tag
int unsigned tl_req_words[2][TunnelTags];
int unsigned tl_resp_words[2][TunnelTags];
bit tl_tag_seen[2][TunnelTags];
bit tl_retired[2][TunnelTags];
int tl_current_tag[2];
longint unsigned tl_requests[2];
bit [63:0] tl_req_header[2];
int tl_req_position[2];
longint unsigned tl_on_link[string];
longint unsigned tl_write_requests[2];
longint unsigned tl_last_write_cycle[2];
longint unsigned tl_responses[2];
longint unsigned tl_resp_total[2];
longint unsigned tl_late_words[2];

// per stream: epoch pair in the diagnostic words, numbering, open burst, packet position
bit [5:0] tl_epochs[2];
longint unsigned tl_up_cycle[2];
bit tl_up_armed[2];
bit tl_wait[2] = '{1, 1};
int tl_next_new[2];
int tl_seq[2];
bit tl_burst_open[2];
int tl_burst_channel[2];
int tl_req_left[2];
int tl_resp_left[2];
int tl_resp_beat[2];
bit tl_resp_has_word[2];
bit tl_resp_end[2];
int tl_resp_tag[2];
bit tl_resp_flagged[2];
bit tl_req_synced[2];
bit tl_resp_synced[2];
longint unsigned tl_orphan_words[2];
bit tl_both_active_q = 0;

// a new epoch (a reset, or a side entering FAIL) retires every tag sent so far, and the stream of a side
// that restarts its numbers waits for the REPLAY_START that opens the new numbering
function automatic void tunnel_epoch_end(int s);
  for (int r = 0; r < 2; r++)
  for (int t = 0; t < TunnelTags; t++) if (tl_tag_seen[r][t]) tl_retired[r][t] = 1;
  tl_wait[s] = 1;
endfunction

// own and peer epoch that side s sends, from its lowest locked lane
function automatic bit [5:0] sent_epochs(int s);
  for (int l = 0; l < Lanes; l++)
  if (s == 0 ? mon_ab.locked[l] && mon_ab.diag_fields_valid[l] : mon_ba.locked[l] && mon_ba.diag_fields_valid[l])
    return s == 0 ? mon_ab.diag_fields[l][5:0] : mon_ba.diag_fields[l][5:0];
  return tl_epochs[s];
endfunction

function automatic void tunnel_stream_restart(int s);
  tl_req_synced[s] = 0;
  tl_resp_synced[s] = 0;
  tl_burst_open[s] = 0;
  tl_req_left[s] = 0;
  tl_resp_left[s] = 0;
  tl_resp_flagged[s] = 0;
endfunction

// a request as its header and address word show it on the link
function automatic string request_key(int s, bit [63:0] header, bit [63:0] address);
  return $sformatf("%0d %0d %0d %0d %h", s, header[TunnelHdrWrite], header[61:56], header[TunnelHdrLenLo+:8],
                   address[47:0]);
endfunction

function automatic string txn_key(azd_axi_txn t);
  return $sformatf("%0d %0d %0d %0d %h", t.dir, t.write, t.id, t.beats - 1, t.addr);
endfunction

function automatic void tunnel_data_word(int s, bit [63:0] word);
  int r;
  int tag;
  int beats;
  if (!tl_burst_open[s]) return;

  // a new numbering can open with the rest of a packet of the ended epoch, which is skipped up to the next SOP
  if (tl_burst_channel[s] == AZD_CH_AXI_REQ && !tl_req_synced[s] ||
      tl_burst_channel[s] == AZD_CH_AXI_RSP && !tl_resp_synced[s]) begin
    tl_orphan_words[s]++;
    return;
  end
  if (tl_burst_channel[s] == AZD_CH_AXI_REQ) begin
    if (tl_req_left[s] == 0) begin
      tag = int'(word[TunnelHdrTagLo+:6]);
      beats = int'(word[TunnelHdrLenLo+:8]) + 1;
      tl_req_left[s] = word[TunnelHdrWrite] ? 1 + 9 * beats : 1;
      if (tl_retired[s][tag]) begin
        tl_retired[s][tag] = 0;
        tl_req_words[s][tag] = 0;
        tl_resp_words[s][tag] = 0;
      end
      tl_req_words[s][tag] += word[TunnelHdrWrite] ? 1 : 1 + 9 * beats;
      tl_tag_seen[s][tag] = 1;
      tl_current_tag[s] = tag;
      tl_requests[s]++;
      tl_req_header[s] = word;
      tl_req_position[s] = 0;
      if (word[TunnelHdrWrite]) begin
        tl_write_requests[s]++;
        tl_last_write_cycle[s] = cycle;
      end
    end else begin
      tl_req_left[s]--;
      tl_req_position[s]++;
      if (tl_req_position[s] == 1 && !tl_on_link.exists(request_key(s, tl_req_header[s], word)))
        tl_on_link[request_key(s, tl_req_header[s], word)] = cycle;
    end
  end else if (tl_burst_channel[s] == AZD_CH_AXI_RSP) begin

    // a read response packet ends with the beat whose END is set; the header of a packet with OFFSET above 0
    // carries END for its first beat, which then has no response word
    r = 1 - s;
    if (tl_resp_left[s] == 0) begin
      tl_resp_tag[s] = int'(word[TunnelHdrTagLo+:6]);
      tl_resp_flagged[s] = 0;
      tl_responses[r]++;
      if (!word[TunnelHdrWrite]) begin
        tl_resp_left[s] = 1;
        tl_resp_has_word[s] = word[TunnelHdrOffsetLo+:8] == 0;
        tl_resp_beat[s] = tl_resp_has_word[s] ? 9 : 8;
        tl_resp_end[s] = word[TunnelEnd];
      end
    end else begin
      tl_resp_beat[s]--;
      if (tl_resp_beat[s] == 0) begin
        if (tl_resp_has_word[s] ? word[TunnelEnd] : tl_resp_end[s]) tl_resp_left[s] = 0;
        else begin
          tl_resp_beat[s] = 9;
          tl_resp_has_word[s] = 1;
        end
      end
    end
    tag = tl_resp_tag[s];
    tl_resp_words[r][tag]++;
    tl_resp_total[r]++;
    if (tl_retired[r][tag]) tl_late_words[r]++;
    else if (tag != 0 && tl_resp_words[r][tag] > tl_req_words[r][tag] && !tl_resp_flagged[s]) begin
      check_fail($sformatf(
                 "requester %0d is sent %0d response words with tag %h, its requests reserved %0d",
                 r, tl_resp_words[r][tag], tag, tl_req_words[r][tag]));
      tl_resp_flagged[s] = 1;
    end
  end
endfunction

function automatic void tunnel_beat(int s, bit [AZD_BEAT_W-1:0] data, bit [AZD_BEAT_WORDS-1:0] ctrl);
  bit [63:0] word;
  bit [2:0] kind;
  bit fresh;
  if (ctrl == '1 && data[AZD_CW_KIND_HI:AZD_CW_KIND_LO] == AZD_CW_LINK) begin
    if (data[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO] == AZD_LTYPE_REPLAY_START) begin
      tl_seq[s] = int'(data[AZD_CW_SEQ_HI:AZD_CW_SEQ_LO]);
      if (tl_up_armed[s] && tl_both_active_q) begin
        tl_up_armed[s] = 0;
        tl_up_cycle[s] = cycle;
      end
      if (tl_wait[s] && tl_both_active_q) begin
        tl_wait[s] = 0;
        tl_next_new[s] = tl_seq[s];
        tunnel_stream_restart(s);
      end
    end
    return;
  end
  if (tl_wait[s]) return;
  fresh = tl_seq[s] == tl_next_new[s];
  tl_seq[s] = (tl_seq[s] + 1) % 256;
  if (!fresh) return;
  tl_next_new[s] = tl_seq[s];
  for (int i = 0; i < AZD_BEAT_WORDS; i++) begin
    word = data[64*i+:64];
    if (ctrl[i]) begin
      kind = word[AZD_CW_KIND_HI:AZD_CW_KIND_LO];
      if (kind == AZD_CW_BURST || kind == AZD_CW_BURST_SOP) begin
        tl_burst_open[s] = 1;
        tl_burst_channel[s] = int'(word[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO]);
        if (kind == AZD_CW_BURST_SOP && tl_burst_channel[s] == AZD_CH_AXI_RSP && tl_resp_synced[s] &&
            tl_resp_left[s] != 0)
          check_fail($sformatf("stream %0d: a channel 65 packet starts before the last one ended", s));
        if (kind == AZD_CW_BURST_SOP && tl_burst_channel[s] == AZD_CH_AXI_RSP) begin
          tl_resp_synced[s] = 1;
          tl_resp_left[s] = 0;
        end
        if (kind == AZD_CW_BURST_SOP && tl_burst_channel[s] == AZD_CH_AXI_REQ) begin
          tl_req_synced[s] = 1;
          tl_req_left[s] = 0;
        end
      end else tl_burst_open[s] = 0;
    end else tunnel_data_word(s, word);
  end
endfunction

always @(negedge clk) begin
  bit both;
  bit [5:0] epochs;
  both = side_a.dut_active && side_b.dut_active;
  if (!both && tl_both_active_q) begin
    tunnel_epoch_end(0);
    tunnel_epoch_end(1);
  end
  tl_both_active_q = both;
  for (int s = 0; s < 2; s++) begin
    epochs = sent_epochs(s);
    if (epochs != tl_epochs[s]) tunnel_epoch_end(s);
    tl_epochs[s] = epochs;
  end
  if (row_ab_restart) tl_wait[0] = 1;
  if (row_ba_restart) tl_wait[1] = 1;
  if (row_ab_valid) tunnel_beat(0, row_ab_data, row_ab_ctrl);
  if (row_ba_valid) tunnel_beat(1, row_ba_data, row_ba_ctrl);
end

function automatic void tunnel_report();
  for (int r = 0; r < 2; r++)
  $display(
      "tunnel link view, requester %0d: %0d requests sent, %0d responses (%0d words) sent back, %0d words with the tag of an ended epoch, %0d words of packets cut by a new epoch",
      r, tl_requests[r], tl_responses[r], tl_resp_total[r], tl_late_words[r], tl_orphan_words[r] + tl_orphan_words[1-r]);
endfunction

// what each completer executed of the requests its requester answered with SLVERR. Such a request may be
// issued, and a write may write its first beats as sent, only if the completer had received it before the
// event, and never ahead of a request received later, which the completer order check of the reference
// model covers. Each such write leaves the far memory exactly as the completer wrote it, which is unchanged
// in the regions the memory answers with DECERR or SLVERR. Writes in flight
// never overlap another transaction in flight, so the reference memory takes the written beats of an
// answered write once it is answered, and those that follow as they are written.
bit exec_check = 0;
longint unsigned exec_link_up[2] = '{'1, '1};
bit exec_resolved[int unsigned];
typedef struct {
  int dir;
  azd_axi_txn sent;
  int beat;
  longint unsigned at;
} exec_event_t;
exec_event_t exec_events[$];
typedef struct {
  bit [AZD_AXI_DATA_W-1:0] data;
  bit [AZD_AXI_STRB_W-1:0] strb;
  int beat;
} exec_beat_t;
exec_beat_t exec_beats[int unsigned][$];
longint unsigned exec_after_slverr[2];
longint unsigned exec_slverr_writes[2];
longint unsigned exec_slverr_applied[2];

// cycle of the SLVERR that requester dir gave a transaction, all ones for none
function automatic longint unsigned slverr_of(int dir, int unsigned tag);
  if (dir == 0) return side_a.axi_master.slverr_cycle.exists(tag) ? side_a.axi_master.slverr_cycle[tag] : '1;
  return side_b.axi_master.slverr_cycle.exists(tag) ? side_b.axi_master.slverr_cycle[tag] : '1;
endfunction

function automatic void exec_issue(int dir, azd_axi_txn sent, int beat, bit [AZD_AXI_DATA_W-1:0] data,
                                   bit [AZD_AXI_STRB_W-1:0] strb, longint unsigned at);
  longint unsigned answered;
  longint unsigned base;
  int lo;
  int hi;
  answered = slverr_of(dir, sent.tag);
  if (beat < 0 || strb == '0) begin
    if (beat < 0) exec_events.push_back('{dir, sent, beat, at});
    return;
  end
  exec_events.push_back('{dir, sent, beat, at});
  if (exec_resolved.exists(sent.tag)) begin
    if (answered != '1 && !(axi_memory_resp(sent) inside {AxiDecErr, AxiSlvErr})) begin
      axi_beat_lanes(sent, beat, base, lo, hi);
      for (int i = lo; i <= hi; i++) if (strb[i]) refm.far_memory[dir][base+i] = data[8*i+:8];
    end
  end else exec_beats[sent.tag].push_back('{data, strb, beat});
endfunction

function automatic void exec_resolve(int dir, azd_axi_txn t);
  longint unsigned base;
  int lo;
  int hi;
  if (slverr_of(dir, t.tag) != '1) begin
    exec_slverr_writes[dir]++;
    if (exec_beats.exists(t.tag) && !(axi_memory_resp(t) inside {AxiDecErr, AxiSlvErr})) begin
      exec_slverr_applied[dir]++;
      foreach (exec_beats[t.tag][k]) begin
        axi_beat_lanes(t, exec_beats[t.tag][k].beat, base, lo, hi);
        for (int i = lo; i <= hi; i++)
        if (exec_beats[t.tag][k].strb[i]) refm.far_memory[dir][base+i] = exec_beats[t.tag][k].data[8*i+:8];
      end
    end
  end
  for (int n = 0; n < t.beats; n++) begin
    axi_beat_lanes(t, n, base, lo, hi);
    for (int i = lo; i <= hi; i++) if (refm.far_unknown[dir].exists(base + i)) refm.far_unknown[dir].delete(base + i);
  end
  exec_beats.delete(t.tag);
  exec_resolved[t.tag] = 1;
endfunction

always @(negedge clk)
  if (exec_check) begin
    while (side_b.axi_slave.issue_log.size() > 0 && side_b.axi_slave.issue_log[0].cycle < cycle) begin
      exec_issue(0, side_b.axi_slave.issue_log[0].sent, side_b.axi_slave.issue_log[0].beat,
                 side_b.axi_slave.issue_log[0].data, side_b.axi_slave.issue_log[0].strb,
                 side_b.axi_slave.issue_log[0].cycle);
      void'(side_b.axi_slave.issue_log.pop_front());
    end
    while (side_a.axi_slave.issue_log.size() > 0 && side_a.axi_slave.issue_log[0].cycle < cycle) begin
      exec_issue(1, side_a.axi_slave.issue_log[0].sent, side_a.axi_slave.issue_log[0].beat,
                 side_a.axi_slave.issue_log[0].data, side_a.axi_slave.issue_log[0].strb,
                 side_a.axi_slave.issue_log[0].cycle);
      void'(side_a.axi_slave.issue_log.pop_front());
    end
    while (side_a.axi_master.writes_done.size() > 0 && side_a.axi_master.writes_done[0].completed_cycle + 2 < cycle)
      exec_resolve(0, side_a.axi_master.writes_done.pop_front());
    while (side_b.axi_master.writes_done.size() > 0 && side_b.axi_master.writes_done[0].completed_cycle + 2 < cycle)
      exec_resolve(1, side_b.axi_master.writes_done.pop_front());
  end

// a request ended with SLVERR by a link failure that had not been sent on the link before the failure was in
// the transmit queue, and it must never be issued
function automatic void exec_unsent_check(longint unsigned fail_a, longint unsigned fail_b);
  int checked;
  checked = 0;
  foreach (exec_events[i])
  if (exec_events[i].beat < 0 && slverr_of(exec_events[i].dir, exec_events[i].sent.tag) != '1) begin
    longint unsigned fail_at;
    fail_at = exec_events[i].dir == 0 ? fail_a : fail_b;
    checked++;
    if (!tl_on_link.exists(txn_key(exec_events[i].sent)) || tl_on_link[txn_key(exec_events[i].sent)] > fail_at)
      check_fail($sformatf("dir %0d completer issued %s at cycle %0d, answered SLVERR at cycle %0d and first sent on the link %s",
                           exec_events[i].dir, refm.axi_describe(exec_events[i].sent), exec_events[i].at,
                           slverr_of(exec_events[i].dir, exec_events[i].sent.tag),
                           tl_on_link.exists(txn_key(exec_events[i].sent)) ?
                           $sformatf("at cycle %0d, after the failure at cycle %0d", tl_on_link[txn_key(exec_events[i].sent)], fail_at) :
                           "never"));
  end
  $display("requests ended with SLVERR by the failure and issued by a completer: %0d, each sent on the link before the failure", checked);
endfunction

// requests answered SLVERR before the link was up again and issued, or written with data, after it; the
// link is up again no later than the first REPLAY_START of the completer side after the event. A peer
// reset forbids them. After a link failure only a request the completer received before the failure may
// still be issued, so a test that lets the far memories drain before the link returns forbids them too.
function automatic void exec_final(bit allowed);
  longint unsigned answered;
  foreach (exec_events[i]) begin
    answered = slverr_of(exec_events[i].dir, exec_events[i].sent.tag);
    if (answered != '1 && answered < exec_link_up[exec_events[i].dir] &&
        exec_events[i].at > exec_link_up[exec_events[i].dir]) begin
      exec_after_slverr[exec_events[i].dir]++;
      if (!allowed)
        check_fail($sformatf(
                 "dir %0d completer %s %s at cycle %0d, answered SLVERR at cycle %0d, link up again by cycle %0d",
                 exec_events[i].dir, exec_events[i].beat < 0 ? "issued" :
                 $sformatf("wrote beat %0d of", exec_events[i].beat), refm.axi_describe(exec_events[i].sent),
                 exec_events[i].at, answered, exec_link_up[exec_events[i].dir]));
    end
  end
endfunction

// armed while the link is down, the first REPLAY_START of each stream shows the link up again for the
// requests of the other side
function automatic void exec_arm();
  tl_up_armed[0] = 1;
  tl_up_armed[1] = 1;
endfunction

task automatic exec_mark_link_up();
  longint unsigned start;
  start = cycle;
  while (tl_up_armed[0] || tl_up_armed[1]) begin
    if (cycle - start > 100000) fail_now("no REPLAY_START on both streams after the link came up");
    @(posedge clk);
  end
  exec_link_up[0] = tl_up_cycle[1];
  exec_link_up[1] = tl_up_cycle[0];
endtask

function automatic void exec_start();
  exec_check = 1;
  side_a.axi_slave.log_issues = 1;
  side_b.axi_slave.log_issues = 1;
  side_a.axi_master.log_writes = 1;
  side_b.axi_master.log_writes = 1;
endfunction

// the window of each requester filled with known data by full-width writes
task automatic axi_prefill(int side);
  azd_axi_txn t;
  longint unsigned base;
  longint unsigned window;
  base = side == 0 ? side_a.axi_master.addr_base : side_b.axi_master.addr_base;
  window = side == 0 ? side_a.axi_master.addr_window : side_b.axi_master.addr_window;
  for (longint unsigned offset = 0; offset < window; offset += 1024) begin
    if (side == 0) begin
      while (side_a.axi_master.in_flight >= 16) @(posedge clk);
      t = side_a.axi_master.new_txn(1, $urandom_range(63), base + offset, 16, 6, AxiIncr);
      side_a.axi_master.fill_write(t, 1);
      side_a.axi_master.push(t);
    end else begin
      while (side_b.axi_master.in_flight >= 16) @(posedge clk);
      t = side_b.axi_master.new_txn(1, $urandom_range(63), base + offset, 16, 6, AxiIncr);
      side_b.axi_master.fill_write(t, 1);
      side_b.axi_master.push(t);
    end
  end
endtask

// read data of different IDs interleaved by both completer memories at a random depth and pattern, beside
// writes and packet traffic; every R beat and B is checked against the reference memory and same-ID order
task automatic test_axi_read_interleave();
  bit [AZD_PKT_CHANNELS-1:0] stalled = '0;
  int depth;
  depth = 1;
  void'($value$plusargs("axi_interleave=%d", depth));
  if (depth < 2) fail_now("read interleaving needs +axi_interleave=N with N of 2 or more");
  power_on();
  set_sources(0, 1, 1, 800);
  set_sources(1, 1, 1, 800);
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  side_a.axi_slave.interleave_stay_permille = $urandom_range(600);
  side_b.axi_slave.interleave_stay_permille = $urandom_range(600);
  side_a.axi_slave.hold_reads = 1;
  side_b.axi_slave.hold_reads = 1;
  link_up(40 * mf_len + 20000);
  fork
    axi_prefill(0);
    axi_prefill(1);
  join
  axi_wait_idle(200000);
  side_a.axi_slave.hold_reads = 0;
  side_b.axi_slave.hold_reads = 0;
  feeder_stop = 0;
  fork
    feed(0, 1, 1518, 0, stalled, 1);
    feed(1, 1, 1518, 0, stalled, 1);
  join_none

  // reads are held at the memories in stretches so that several of different IDs start together
  read_order_start();
  fork
    axi_random(0, axi_count, 350);
    axi_random(1, axi_count, 350);
    begin
      while (side_a.axi_master.created + side_b.axi_master.created < 2 * axi_count) begin
        side_a.axi_slave.hold_reads = 1;
        side_b.axi_slave.hold_reads = 1;
        repeat (50 + $urandom_range(400)) @(posedge clk);
        side_a.axi_slave.hold_reads = 0;
        side_b.axi_slave.hold_reads = 0;
        repeat (200 + $urandom_range(800)) @(posedge clk);
      end
      side_a.axi_slave.hold_reads = 0;
      side_b.axi_slave.hold_reads = 0;
    end
  join
  axi_wait_idle(400000);
  feeder_stop = 1;
  drain(200000);
  axi_memory_check();
  $display(
      "read interleaving up to depth %0d: completer a returned %0d beats out of turn (at most %0d reads open), completer b %0d (at most %0d)",
      depth, side_a.axi_slave.interleaved_beats, side_a.axi_slave.active_max,
      side_b.axi_slave.interleaved_beats, side_b.axi_slave.active_max);
  if (side_a.axi_slave.interleaved_beats == 0 || side_b.axi_slave.interleaved_beats == 0)
    fail_now("a completer memory never interleaved read data");
  read_order_check();
  tunnel_report();
  finish_test();
endtask

// long writes and reads in flight both ways when nine lanes stick in each direction, then the lanes return:
// every response is one the specification allows for that request, a request answered with SLVERR is
// executed at most once and ahead of every later request, no packet is lost, and each far memory holds
// exactly the writes the completer executed
task automatic test_link_fail_inflight();
  int lanes[$];
  bit found;
  longint unsigned start;
  longint unsigned fail_at;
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

  // slow far memories keep requests queued at the completers and in the request channel
  side_a.axi_slave.ready_permille = 150;
  side_b.axi_slave.ready_permille = 150;
  side_a.axi_master.max_beats = 64;
  side_b.axi_master.max_beats = 64;
  fork
    axi_random(0, 60, 600);
    axi_random(1, 60, 600);
  join_none
  start = cycle;
  while (master_in_flight(0) < 12 || master_in_flight(1) < 12 || side_a.axi_slave.aw_count + side_a.axi_slave.ar_count < 4 ||
         side_b.axi_slave.aw_count + side_b.axi_slave.ar_count < 4) begin
    if (cycle - start > 100000) fail_now("tunnel traffic never built up");
    @(posedge clk);
  end
  repeat ($urandom_range(400)) @(posedge clk);

  // nine lanes stick in each direction; the failure keeps the epochs, so no packet may be lost
  for (int l = 0; l < Lanes; l++) lanes.push_back(l);
  lanes.shuffle();
  refm.axi_event_start(0);
  refm.axi_event_start(1);
  fail_at = cycle;
  $display("nine lanes stuck each way at cycle %0d with %0d and %0d transactions in flight", cycle,
           master_in_flight(0), master_in_flight(1));
  for (int i = 0; i < 9; i++) begin
    phy_ab.stick(lanes[i], $urandom_range(1));
    phy_ba.stick(lanes[(i+3)%Lanes], $urandom_range(1));
  end
  for (int side = 0; side < 2; side++) begin
    int_wait(side, AZD_INT_LINK_FAIL, 120 * mf_len + 40000, found);
    if (!found) fail_now($sformatf("side %0d never raised LINK_FAIL", side));
  end
  refm.axi_event_effect(0);
  refm.axi_event_effect(1);
  exec_arm();
  $display("LINK_FAIL on both sides at cycle %0d", cycle);
  side_a.axi_slave.ready_permille = 800;
  side_b.axi_slave.ready_permille = 800;

  // every transaction still open ends with SLVERR, and new ones are answered without being sent
  axi_wait_idle(100000);
  fork
    axi_random(0, 30, 500);
    axi_random(1, 30, 500);
  join
  axi_wait_idle(50000);

  // the lanes return
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.unstick(l);
    phy_ba.unstick(l);
  end
  link_up(120 * mf_len + 40000);
  exec_mark_link_up();
  refm.axi_event_end(0);
  refm.axi_event_end(1);
  repeat (6 * mf_len) @(posedge clk);
  fork
    axi_random(0, 60, 500);
    axi_random(1, 60, 500);
  join
  axi_wait_idle(200000);

  // every byte of both windows read back through the tunnel and compared with the reference memory
  side_a.axi_master.max_beats = 256;
  side_b.axi_master.max_beats = 256;
  for (longint unsigned offset = 0; offset < side_a.axi_master.addr_window; offset += 4096) begin
    side_a.axi_master.push(side_a.axi_master.new_txn(0, $urandom_range(63), side_a.axi_master.addr_base + offset, 64, 6, AxiIncr));
    side_b.axi_master.push(side_b.axi_master.new_txn(0, $urandom_range(63), side_b.axi_master.addr_base + offset, 64, 6, AxiIncr));
  end
  axi_wait_idle(200000);
  drain(200000);
  axi_memory_check();
  exec_final(1);
  exec_unsent_check(fail_at, fail_at);
  $display(
      "link up again for requests of a at cycle %0d and of b at cycle %0d; requests answered SLVERR and executed after that: %0d and %0d; writes answered SLVERR: %0d and %0d, of which written in part or whole: %0d and %0d",
      exec_link_up[0], exec_link_up[1], exec_after_slverr[0], exec_after_slverr[1], exec_slverr_writes[0],
      exec_slverr_writes[1], exec_slverr_applied[0], exec_slverr_applied[1]);
  if (exec_slverr_writes[0] + exec_slverr_writes[1] == 0) fail_now("no write was answered with SLVERR");
  tunnel_report();
  finish_test();
endtask

// side a is reset while long reads are in flight both ways and the requesters take read data slowly, so that
// responses wait in both response buffers and at both completers; afterwards side a reads again with the
// same IDs at addresses holding other data
task automatic test_peer_reset_resp();
  azd_axi_txn t;
  longint unsigned fail_at;
  bit [31:0] count;
  int ids[$];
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

  // long reads in the lower half of each window: 64 full-width beats, or 256 beats of 16 bytes
  side_a.axi_master.rready_permille = 30;
  side_b.axi_master.rready_permille = 30;
  for (int i = 0; i < 12; i++) ids.push_back(i);
  foreach (ids[i]) begin
    bit narrow;
    longint unsigned offset;
    narrow = $urandom_range(3) == 0;
    offset = 4096 * $urandom_range(7);
    side_a.axi_master.push(side_a.axi_master.new_txn(0, ids[i], side_a.axi_master.addr_base + offset,
                                                     narrow ? 256 : 64, narrow ? 4 : 6, AxiIncr));
    side_b.axi_master.push(side_b.axi_master.new_txn(0, ids[i], side_b.axi_master.addr_base + offset,
                                                     narrow ? 256 : 64, narrow ? 4 : 6, AxiIncr));
  end
  while (side_a.axi_master.r_beats < 20 || side_b.axi_master.r_beats < 20) begin
    if (cycle > 400000) fail_now("long reads never returned data");
    @(posedge clk);
  end
  repeat ($urandom_range(300)) @(posedge clk);

  // reset of side a with responses in flight both ways
  refm.open_loss_window(0);
  refm.open_loss_window(1);
  refm.db_loss(0);
  refm.db_loss(1);
  refm.axi_event_start(1);
  $display("side a reset at cycle %0d with %0d and %0d transactions in flight, %0d and %0d R beats taken", cycle,
           master_in_flight(0), master_in_flight(1), side_a.axi_master.r_beats, side_b.axi_master.r_beats);
  fail_at = cycle;
  reset_assert(0);
  exec_arm();
  repeat (20) @(posedge clk);
  reset_release(0);
  repeat (3) @(posedge clk);
  refm.close_loss_window(0);
  configure_side(0);

  // the new requester of side a asks again with the same IDs, in the upper half, while it is still slow to
  // take read data
  foreach (ids[i]) begin
    longint unsigned offset;
    offset = side_a.axi_master.addr_window / 2 + 4096 * $urandom_range(7);
    side_a.axi_master.push(side_a.axi_master.new_txn(0, ids[i], side_a.axi_master.addr_base + offset, 64, 6, AxiIncr));
  end
  link_up(60 * mf_len + 30000);
  exec_mark_link_up();
  refm.close_loss_window(1);
  axi_new_epoch(1, fail_at);
  refm.axi_event_end(1);
  foreach (ids[i]) begin
    longint unsigned offset;
    offset = side_b.axi_master.addr_window / 2 + 4096 * $urandom_range(7);
    side_b.axi_master.push(side_b.axi_master.new_txn(0, ids[i], side_b.axi_master.addr_base + offset, 64, 6, AxiIncr));
  end
  repeat (4 * mf_len) @(posedge clk);
  side_a.axi_master.rready_permille = 800;
  side_b.axi_master.rready_permille = 800;
  axi_wait_idle(200000);

  // the tunnel works both ways afterwards
  fork
    axi_random(0, 60, 500);
    axi_random(1, 60, 500);
  join
  axi_wait_idle(200000);
  drain(200000);
  counter_read(1, AZD_CNT_PEER_RESET, count);
  if (count != 1) fail_now($sformatf("side b counted %0d peer resets, expected 1", count));
  axi_memory_check();
  exec_final(0);
  tunnel_report();
  finish_test();
endtask

// reads of side r still open at its requester with some beats returned
function automatic int partial_reads(int r);
  int count;
  count = 0;
  foreach (refm.axi_active[r][i])
  if (!refm.axi_active[r][i].write && refm.axi_active[r][i].done_beats > 0 && !refm.axi_active[r][i].completed)
    count++;
  return count;
endfunction

// reads that the memory of side s has started and not finished
function automatic int memory_open_reads(int s);
  int count;
  count = 0;
  if (s == 0) begin
    foreach (side_a.axi_slave.active_beat[i]) if (side_a.axi_slave.active_beat[i] > 0) count++;
  end else begin
    foreach (side_b.axi_slave.active_beat[i]) if (side_b.axi_slave.active_beat[i] > 0) count++;
  end
  return count;
endfunction

// a completer finishes on m_axi every request it issued, so its memory ends with nothing open
function automatic void memory_idle_check(int s);
  int open;
  if (s == 0)
    open = side_a.axi_slave.writes_open.size() + side_a.axi_slave.b_queue.size() +
        side_a.axi_slave.r_pending.size() + side_a.axi_slave.reads_active.size();
  else
    open = side_b.axi_slave.writes_open.size() + side_b.axi_slave.b_queue.size() +
        side_b.axi_slave.r_pending.size() + side_b.axi_slave.reads_active.size();
  if (open != 0) check_fail($sformatf("memory of side %0d still holds %0d requests the completer issued", s, open));
endfunction

function automatic int slverr_fill_beat(int r, azd_axi_txn t);
  if (r == 0) return side_a.axi_master.slverr_beat.exists(t.tag) ? side_a.axi_master.slverr_beat[t.tag] : -1;
  return side_b.axi_master.slverr_beat.exists(t.tag) ? side_b.axi_master.slverr_beat[t.tag] : -1;
endfunction

// long reads of sixteen IDs from requester r, interleaved by the far memory, are cut by a reset of the far
// side while several are half returned at the memory and at least one at the requester. The requester
// takes no read data from before the reset until the link is up again, so each read must keep exactly
// the beats it had returned, and the beat then presented on s_axi, which RVALID holds, and complete with
// SLVERR fill, per ID. The surviving completer finishes on m_axi the interleaved reads it issued for the
// reset requester.
task automatic test_interleave_reset();
  azd_axi_txn reads[$];
  azd_axi_txn presented;
  bit presented_last;
  int done_at_reset[$];
  int depth;
  int reset_side;
  int r;
  int cut;
  int filled;
  longint unsigned start;
  longint unsigned fail_at;
  bit [31:0] count;
  depth = 1;
  reset_side = 1;
  void'($value$plusargs("axi_interleave=%d", depth));
  void'($value$plusargs("reset_side=%d", reset_side));
  if (depth < 2) fail_now("read interleaving needs +axi_interleave=N with N of 2 or more");
  r = 1 - reset_side;
  power_on();
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  side_a.axi_slave.interleave_stay_permille = $urandom_range(400);
  side_b.axi_slave.interleave_stay_permille = $urandom_range(400);
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;
  fork
    axi_prefill(0);
    axi_prefill(1);
  join
  axi_wait_idle(200000);
  for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
    send(0, c, size_mixed(1600));
    send(1, c, size_mixed(1600));
  end
  for (int i = 0; i < 40; i++) begin
    side_a.doorbell.push({$urandom, $urandom});
    side_b.doorbell.push({$urandom, $urandom});
  end

  // the far memory holds the reads until all are there, then returns them slowly and interleaved
  if (reset_side == 1) begin
    side_b.axi_slave.hold_reads = 1;
    side_b.axi_slave.rvalid_permille = 300;
    side_a.axi_master.rready_permille = 150;
  end else begin
    side_a.axi_slave.hold_reads = 1;
    side_a.axi_slave.rvalid_permille = 300;
    side_b.axi_master.rready_permille = 150;
  end
  for (int id = 0; id < 8; id++) begin
    longint unsigned base;
    base = r == 0 ? side_b.axi_master.addr_base : side_a.axi_master.addr_base;
    if (r == 0) side_b.axi_master.push(side_b.axi_master.new_txn(0, 32 + id, base + 4096 * id, 32 + $urandom_range(32), 6, AxiIncr));
    else side_a.axi_master.push(side_a.axi_master.new_txn(0, 32 + id, base + 4096 * id, 32 + $urandom_range(32), 6, AxiIncr));
  end
  for (int id = 0; id < 16; id++) begin
    azd_axi_txn t;
    longint unsigned base;
    base = r == 0 ? side_a.axi_master.addr_base : side_b.axi_master.addr_base;
    if (r == 0) begin
      t = side_a.axi_master.new_txn(0, id, base + 4096 * (id % 16), 16 + $urandom_range(48), 6, AxiIncr);
      side_a.axi_master.push(t);
    end else begin
      t = side_b.axi_master.new_txn(0, id, base + 4096 * (id % 16), 16 + $urandom_range(48), 6, AxiIncr);
      side_b.axi_master.push(t);
    end
    reads.push_back(t);
  end
  // the requester may hold some back for want of response buffer room
  start = cycle;
  while ((reset_side == 1 ? side_b.axi_slave.r_pending.size() : side_a.axi_slave.r_pending.size()) < 16 &&
         cycle - start < 5000)
    @(posedge clk);
  if ((reset_side == 1 ? side_b.axi_slave.r_pending.size() : side_a.axi_slave.r_pending.size()) < 3)
    fail_now("fewer than three reads reached the far memory");
  side_a.axi_slave.hold_reads = 0;
  side_b.axi_slave.hold_reads = 0;
  start = cycle;
  while (memory_open_reads(reset_side) < 2 || partial_reads(r) < 1) begin
    if (cycle - start > 200000)
      fail_now($sformatf("never %0d reads half returned at the far memory and one at the requester",
                         2));
    @(posedge clk);
  end

  // reset of the far side in the middle of interleaved bursts, with the requester taking no more read data
  if (r == 0) side_a.axi_master.rready_permille = 0;
  else side_b.axi_master.rready_permille = 0;
  repeat (2) @(posedge clk);
  start = cycle;
  while (!(r == 0 ? side_a.axi_master.rvalid : side_b.axi_master.rvalid)) begin
    if (cycle - start > 20000) fail_now("no read beat presented on s_axi before the reset");
    @(posedge clk);
  end
  if (r == 0) begin
    presented = side_a.axi_master.r_wait[side_a.axi_master.rid][0];
    presented_last = side_a.axi_master.rlast;
  end else begin
    presented = side_b.axi_master.r_wait[side_b.axi_master.rid][0];
    presented_last = side_b.axi_master.rlast;
  end

  // beats each read keeps: -2 for a read not open, -1 for one that the presented beat completes
  foreach (reads[i]) begin
    int kept;
    kept = reads[i].completed || reads[i].accepted_cycle == 0 ? -2 : reads[i].done_beats;
    if (reads[i] == presented) kept = presented_last ? -1 : kept + 1;
    done_at_reset.push_back(kept);
  end
  $display("side %0d reset at cycle %0d with %0d reads open at its memory, %0d interleaved beats so far, %0d reads half returned at requester %0d",
           reset_side, cycle, memory_open_reads(reset_side),
           reset_side == 1 ? side_b.axi_slave.interleaved_beats : side_a.axi_slave.interleaved_beats,
           partial_reads(r), r);
  refm.open_loss_window(0);
  refm.open_loss_window(1);
  refm.db_loss(0);
  refm.db_loss(1);
  refm.axi_event_start(r);
  fail_at = cycle;
  reset_assert(reset_side);
  repeat (20) @(posedge clk);
  reset_release(reset_side);
  repeat (3) @(posedge clk);
  refm.close_loss_window(reset_side);
  configure_side(reset_side);
  side_a.axi_slave.rvalid_permille = 800;
  side_b.axi_slave.rvalid_permille = 800;
  link_up(60 * mf_len + 30000);
  refm.close_loss_window(r);
  axi_new_epoch(r, fail_at);
  refm.axi_event_presented(presented);
  refm.axi_event_end(r);
  repeat (200) @(posedge clk);
  side_a.axi_master.rready_permille = 800;
  side_b.axi_master.rready_permille = 800;
  axi_wait_idle(200000);

  // every read open at the reset returned no further data beat, and the rest of it is SLVERR fill
  cut = 0;
  filled = 0;
  foreach (reads[i]) begin
    int fill;
    if (done_at_reset[i] == -2) continue;
    fill = slverr_fill_beat(r, reads[i]);
    if (fill != done_at_reset[i])
      check_fail($sformatf(
                 "read id %0d of %0d beats, %0d returned at the reset: SLVERR fill from beat %0d, expected from beat %0d",
                 reads[i].id, reads[i].beats, done_at_reset[i], fill, done_at_reset[i]));
    if (done_at_reset[i] < 0) continue;
    filled++;
    if (done_at_reset[i] > 0) cut++;
  end
  $display("reads open at the reset: %0d, of which %0d had returned data beats before their SLVERR fill",
           filled, cut);
  if (cut == 0) check_fail("no read had returned data beats at the reset");

  // the tunnel works both ways afterwards
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  fork
    axi_random(0, 60, 500);
    axi_random(1, 60, 500);
  join
  axi_wait_idle(200000);
  drain(200000);
  memory_idle_check(0);
  memory_idle_check(1);
  counter_read(r, AZD_CNT_PEER_RESET, count);
  if (count != 1) check_fail($sformatf("side %0d counted %0d peer resets, expected 1", r, count));
  axi_memory_check();
  tunnel_report();
  finish_test();
endtask

// doorbells both ways at random intervals until stopped
bit db_stop = 0;
task automatic db_feed();
  side_a.doorbell.ready_permille = 700;
  side_b.doorbell.ready_permille = 700;
  while (!db_stop) begin
    repeat (20 + $urandom_range(300)) @(posedge clk);
    if (db_stop) break;
    side_a.doorbell.push({$urandom, $urandom});
    side_b.doorbell.push({$urandom, $urandom});
  end
endtask

// every doorbell accepted is delivered once and in order
task automatic db_wait_delivered(int max_cycles);
  longint unsigned start;
  db_stop = 1;
  start = cycle;
  while (side_a.doorbell.to_send.size() != 0 || side_b.doorbell.to_send.size() != 0 ||
         refm.db_expected[0].size() != 0 || refm.db_expected[1].size() != 0) begin
    if (cycle - start > max_cycles) begin
      check_fail($sformatf("doorbells not delivered after %0d cycles: %0d and %0d", max_cycles,
                           refm.db_expected[0].size(), refm.db_expected[1].size()));
      return;
    end
    @(posedge clk);
  end
  $display("doorbells delivered: %0d and %0d", refm.db_delivered[0], refm.db_delivered[1]);
endtask

// what became of the transactions requester r ended with SLVERR because of the failure: issued by the far
// completer before the link was up again, after it, or never
function automatic void exec_summary(int r);
  longint unsigned answered;
  int early;
  int late;
  int total;
  bit issued[int unsigned];
  early = 0;
  late = 0;
  total = r == 0 ? side_a.axi_master.slverr_cycle.size() : side_b.axi_master.slverr_cycle.size();
  foreach (exec_events[i])
  if (exec_events[i].dir == r && !issued.exists(exec_events[i].sent.tag)) begin
    answered = slverr_of(r, exec_events[i].sent.tag);
    if (answered == '1) continue;
    issued[exec_events[i].sent.tag] = 1;
    if (exec_events[i].at > exec_link_up[r]) late++;
    else early++;
  end
  $display(
      "requester %0d: %0d transactions ended with SLVERR by the failure, the far completer executed %0d before the link was up again (cycle %0d) and %0d after, %0d never",
      r, total, early, exec_link_up[r], late, total - early - late);
endfunction

// true once requester r has a write accepted and not yet on the link and has just sent a write on the link,
// so that a failure finds writes in its transmit queue and in its replay buffer
function automatic bit writes_queued_and_sent(int r);
  longint unsigned accepted;
  accepted = r == 0 ? side_a.axi_master.accepted_writes : side_b.axi_master.accepted_writes;
  return accepted > tl_write_requests[r] && cycle - tl_last_write_cycle[r] < 48;
endfunction

// long writes both ways into slow far memories, so that writes wait in the transmit queues and travel in
// the replay buffers, when nine lanes stick in each direction at a time that varies with the seed. Every
// transaction ended with SLVERR by the failure is followed at the far memory. One that had not been sent
// on the link before the failure never executes, and none executes once the far completer has taken the
// new generation. The random traffic runs until the set-up is reached, and stops before the lanes return.
task automatic test_link_fail_exec();
  int lanes[$];
  bit found;
  longint unsigned start;
  longint unsigned queued[2];
  longint unsigned unissued[2];
  longint unsigned fail_at;
  longint unsigned setup_cycles[2];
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

  side_a.axi_slave.ready_permille = 200;
  side_b.axi_slave.ready_permille = 200;
  side_a.axi_master.max_beats = 64;
  side_b.axi_master.max_beats = 64;
  fence_traffic_mix(800, 800);
  fence_traffic_start();
  start = cycle;
  while (master_in_flight(0) < 8 || master_in_flight(1) < 8) begin
    if (cycle - start > 100000) fail_now("tunnel traffic never built up");
    @(posedge clk);
  end
  repeat ($urandom_range(4000)) @(posedge clk);
  start = cycle;
  setup_cycles[0] = 0;
  setup_cycles[1] = 0;
  while (!writes_queued_and_sent(0) || !writes_queued_and_sent(1)) begin
    if (writes_queued_and_sent(0)) setup_cycles[0]++;
    if (writes_queued_and_sent(1)) setup_cycles[1]++;
    if (cycle - start > 100000)
      fail_now($sformatf("never a write queued and a write just sent on both sides, cycles with it on side a %0d, on side b %0d",
                         setup_cycles[0], setup_cycles[1]));
    @(posedge clk);
  end

  // nine lanes stick in each direction
  for (int l = 0; l < Lanes; l++) lanes.push_back(l);
  lanes.shuffle();
  queued[0] = side_a.axi_master.accepted_writes - tl_write_requests[0];
  queued[1] = side_b.axi_master.accepted_writes - tl_write_requests[1];
  unissued[0] = tl_requests[0] - side_b.axi_slave.aw_count - side_b.axi_slave.ar_count;
  unissued[1] = tl_requests[1] - side_a.axi_slave.aw_count - side_a.axi_slave.ar_count;
  refm.axi_event_start(0);
  refm.axi_event_start(1);
  fail_at = cycle;
  $display(
      "nine lanes stuck each way at cycle %0d: writes accepted and not on the link %0d and %0d, requests on the link and not issued %0d and %0d",
      cycle, queued[0], queued[1], unissued[0], unissued[1]);
  for (int i = 0; i < 9; i++) begin
    phy_ab.stick(lanes[i], $urandom_range(1));
    phy_ba.stick(lanes[(i+4)%Lanes], $urandom_range(1));
  end
  for (int side = 0; side < 2; side++) begin
    int_wait(side, AZD_INT_LINK_FAIL, 120 * mf_len + 40000, found);
    if (!found) fail_now($sformatf("side %0d never raised LINK_FAIL", side));
  end
  refm.axi_event_effect(0);
  refm.axi_event_effect(1);
  exec_arm();
  $display("LINK_FAIL on both sides at cycle %0d", cycle);
  side_a.axi_slave.ready_permille = 800;
  side_b.axi_slave.ready_permille = 800;
  repeat (4 * metaframe_cycles()) @(posedge clk);
  fence_traffic_hold(1);
  axi_wait_idle(100000);
  fork
    axi_random(0, 30, 500);
    axi_random(1, 30, 500);
  join
  axi_wait_idle(50000);

  // the lanes return
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.unstick(l);
    phy_ba.unstick(l);
  end
  link_up(120 * mf_len + 40000);
  exec_mark_link_up();
  fence_episode(fail_at, fail_at, fail_at, exec_link_up[0], exec_link_up[1]);
  refm.axi_event_end(0);
  refm.axi_event_end(1);
  repeat (6 * mf_len) @(posedge clk);
  fork
    axi_random(0, 60, 500);
    axi_random(1, 60, 500);
  join
  axi_wait_idle(200000);

  // every byte of both windows read back through the tunnel
  side_a.axi_master.max_beats = 256;
  side_b.axi_master.max_beats = 256;
  for (longint unsigned offset = 0; offset < side_a.axi_master.addr_window; offset += 4096) begin
    side_a.axi_master.push(side_a.axi_master.new_txn(0, $urandom_range(63), side_a.axi_master.addr_base + offset, 64, 6, AxiIncr));
    side_b.axi_master.push(side_b.axi_master.new_txn(0, $urandom_range(63), side_b.axi_master.addr_base + offset, 64, 6, AxiIncr));
  end
  axi_wait_idle(200000);
  db_wait_delivered(200000);
  drain(200000);
  memory_idle_check(0);
  memory_idle_check(1);
  fence_traffic_end();
  axi_memory_check();
  fence_exec_check();
  exec_summary(0);
  exec_summary(1);
  if (exec_slverr_writes[0] + exec_slverr_writes[1] == 0) check_fail("no write was ended with SLVERR by the failure");
  tunnel_report();
  finish_test();
endtask

// first cycle in which each side's irq was high while armed
bit irq_armed = 0;
longint unsigned irq_cycle[2] = '{'1, '1};
always @(posedge clk)
  if (irq_armed) begin
    if (side_a.irq && irq_cycle[0] == '1) irq_cycle[0] = cycle;
    if (side_b.irq && irq_cycle[1] == '1) irq_cycle[1] = cycle;
  end

// response beats that requester r still owes to transaction t on s_axi, one per cycle at best
function automatic int beats_owed(azd_axi_txn t);
  return t.write ? 1 + t.beats - t.w_sent : t.beats - t.done_beats;
endfunction

// nine lanes stick in the direction into side f only, so that only f's receiver is left with fewer than
// eight healthy lanes. Side f enters FAIL and sends STATE down, and the other side o sees the failure at
// the next diagnostic word, one metaframe later at most, raises LINK_FAIL, ends its outstanding
// transactions with SLVERR and answers new ones with SLVERR. Each response beat o owes then leaves within
// one cycle of the previous one, with the master always ready, plus a pipeline allowance. Doorbells are
// neither lost nor duplicated, a request ended with SLVERR that had not been sent on the link before the
// failure never executes, and once the lanes heal the tunnel carries exact traffic both ways.
localparam int FarFailPipeline = 100;

task automatic test_far_fail_axi();
  azd_axi_txn open_at_fail[$];
  int lanes[$];
  int f;
  int o;
  int owed;
  longint unsigned last_end;
  longint unsigned start;
  longint unsigned detect_bound;
  longint unsigned bound;
  bit [31:0] value;
  longint unsigned stuck_at;
  longint unsigned created_before[2];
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
  reg_write(0, AZD_REG_INT_ENABLE, 1 << AZD_INT_LINK_FAIL);
  reg_write(1, AZD_REG_INT_ENABLE, 1 << AZD_INT_LINK_FAIL);
  irq_armed = 1;

  side_a.axi_slave.ready_permille = 300;
  side_b.axi_slave.ready_permille = 300;
  side_a.axi_master.max_beats = 64;
  side_b.axi_master.max_beats = 64;
  created_before[0] = side_a.axi_master.created;
  created_before[1] = side_b.axi_master.created;
  fork
    axi_random(0, 300, 600);
    axi_random(1, 300, 600);
  join_none
  start = cycle;
  while (master_in_flight(0) < 8 || master_in_flight(1) < 8) begin
    if (cycle - start > 100000) fail_now("tunnel traffic never built up");
    @(posedge clk);
  end
  repeat ($urandom_range(2000)) @(posedge clk);

  // nine lanes into side f stick
  for (int l = 0; l < Lanes; l++) lanes.push_back(l);
  lanes.shuffle();
  refm.axi_event_start(0);
  refm.axi_event_start(1);
  stuck_at = cycle;
  $display("nine lanes into side %0d stuck at cycle %0d with %0d and %0d transactions in flight", f, cycle,
           master_in_flight(0), master_in_flight(1));
  for (int i = 0; i < 9; i++)
  if (f == 1) phy_ab.stick(lanes[i], $urandom_range(1));
  else phy_ba.stick(lanes[i], $urandom_range(1));
  start = cycle;
  while (irq_cycle[f] == '1) begin
    if (cycle - start > 120 * mf_len + 40000) fail_now($sformatf("side %0d never raised LINK_FAIL", f));
    @(posedge clk);
  end
  repeat (16) @(posedge clk);
  refm.axi_event_effect(f);

  // the other side sees the failure at the next diagnostic word from side f
  detect_bound = irq_cycle[f] + (2 * mf_len * 67) / 64 + FarFailPipeline;
  while (irq_cycle[o] == '1 && cycle <= detect_bound) @(posedge clk);
  if (irq_cycle[o] == '1 || irq_cycle[o] > detect_bound)
    fail_now($sformatf("side %0d raised no LINK_FAIL by cycle %0d, side %0d raised it at cycle %0d", o,
                       detect_bound, f, irq_cycle[f]));
  $display("LINK_FAIL at side %0d at cycle %0d and at side %0d at cycle %0d", f, irq_cycle[f], o, irq_cycle[o]);

  // it then ends what it has outstanding, taking write data and responses at once
  if (o == 0) begin
    side_a.axi_master.aw_gap_permille = 0;
    side_a.axi_master.w_gap_permille = 0;
    side_a.axi_master.bready_permille = 1000;
    side_a.axi_master.rready_permille = 1000;
  end else begin
    side_b.axi_master.aw_gap_permille = 0;
    side_b.axi_master.w_gap_permille = 0;
    side_b.axi_master.bready_permille = 1000;
    side_b.axi_master.rready_permille = 1000;
  end
  owed = 0;
  foreach (refm.axi_active[o][i])
  if (refm.axi_active[o][i].accepted_cycle != 0 && !refm.axi_active[o][i].completed) begin
    open_at_fail.push_back(refm.axi_active[o][i]);
    owed += beats_owed(refm.axi_active[o][i]);
  end
  bound = cycle + owed + FarFailPipeline;
  repeat (16) @(posedge clk);
  refm.axi_event_effect(o);
  last_end = cycle;
  foreach (open_at_fail[i]) begin
    while (!open_at_fail[i].completed && cycle <= bound) @(posedge clk);
    if (!open_at_fail[i].completed) begin
      check_fail($sformatf("side %0d: %s still open at cycle %0d, %0d cycles after its LINK_FAIL", o,
                           refm.axi_describe(open_at_fail[i]), cycle, cycle - irq_cycle[o]));
      break;
    end
    if (open_at_fail[i].completed_cycle > last_end) last_end = open_at_fail[i].completed_cycle;
  end
  if (open_at_fail.size() == 0) check_fail($sformatf("side %0d had no transaction open at its LINK_FAIL", o));
  $display("side %0d ended its %0d open transactions (%0d beats owed) %0d cycles after its LINK_FAIL, bound %0d",
           o, open_at_fail.size(), owed, last_end - irq_cycle[o], bound - irq_cycle[o]);
  reg_read(o, AZD_REG_LINK_STATUS, value);
  if (!value[AZD_LS_LINK_FAIL]) check_fail($sformatf("side %0d LINK_STATUS.LINK_FAIL clear while side %0d is in FAIL", o, f));
  exec_arm();
  axi_backpressure(0, 200);
  axi_backpressure(1, 200);
  side_a.axi_slave.ready_permille = 800;
  side_b.axi_slave.ready_permille = 800;
  // the random traffic goes on while the failure lasts, so that new transactions are answered with SLVERR
  // without being sent
  start = cycle;
  while (side_a.axi_master.created < created_before[0] + 300 || side_b.axi_master.created < created_before[1] + 300) begin
    if (cycle - start > 200000) fail_now("random traffic never finished during the failure");
    @(posedge clk);
  end
  axi_wait_idle(100000);

  // the lanes heal
  for (int l = 0; l < Lanes; l++) begin
    phy_ab.unstick(l);
    phy_ba.unstick(l);
  end
  link_up(120 * mf_len + 40000);
  exec_mark_link_up();
  refm.axi_event_end(0);
  refm.axi_event_end(1);
  reg_read(o, AZD_REG_LINK_STATUS, value);
  if (value[AZD_LS_LINK_FAIL]) check_fail($sformatf("side %0d LINK_STATUS.LINK_FAIL set with the link up", o));
  repeat (6 * mf_len) @(posedge clk);
  fork
    axi_random(0, 60, 500);
    axi_random(1, 60, 500);
  join
  axi_wait_idle(200000);
  side_a.axi_master.max_beats = 256;
  side_b.axi_master.max_beats = 256;
  for (longint unsigned offset = 0; offset < side_a.axi_master.addr_window; offset += 4096) begin
    side_a.axi_master.push(side_a.axi_master.new_txn(0, $urandom_range(63), side_a.axi_master.addr_base + offset, 64, 6, AxiIncr));
    side_b.axi_master.push(side_b.axi_master.new_txn(0, $urandom_range(63), side_b.axi_master.addr_base + offset, 64, 6, AxiIncr));
  end
  axi_wait_idle(200000);
  db_wait_delivered(200000);
  drain(200000);
  memory_idle_check(0);
  memory_idle_check(1);
  axi_memory_check();
  exec_final(1);
  exec_unsent_check(o == 0 ? stuck_at : irq_cycle[f], o == 1 ? stuck_at : irq_cycle[f]);
  exec_summary(0);
  exec_summary(1);
  tunnel_report();
  finish_test();
endtask

initial begin
  void'($value$plusargs("axi_count=%d", axi_count));
  if (selected("selftest_axi")) test_selftest_axi();
  if (selected("top_axi_random")) test_axi_random();
  if (selected("top_xoff_axi")) test_xoff_axi();
  if (selected("top_peer_reset_axi")) test_peer_reset_axi();
  if (selected("top_link_fail_axi")) test_link_fail_axi();
  if (selected("top_msg_order")) test_msg_order();
  if (selected("top_msg_latency")) test_msg_latency();
  if (selected("top_axi_rate_write")) axi_rate("write", 0);
  if (selected("top_axi_rate_read")) axi_rate("read", 0);
  if (selected("top_axi_rate_loaded")) axi_rate("both", 1);
  if (selected("top_single_channel")) test_one_channel(1518, 0.90);
  if (selected("top_single_channel_64")) test_one_channel(64, 0.85);
  if (selected("top_axi_read_interleave")) test_axi_read_interleave();
  if (selected("top_link_fail_inflight")) test_link_fail_inflight();
  if (selected("top_peer_reset_resp")) test_peer_reset_resp();
  if (selected("top_interleave_reset")) test_interleave_reset();
  if (selected("top_link_fail_exec")) test_link_fail_exec();
  if (selected("top_far_fail_axi")) test_far_fail_axi();
end
