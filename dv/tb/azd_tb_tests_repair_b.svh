// completer requests held by the far memory across a failure or reset, framing damage on every kind of
// block, and beat errors made with a matching CRC24

function automatic bit repair_b_selected();
  return selected("top_cpl_held_fail") || selected("top_cpl_held_reset") ||
      selected("top_framing_count_all") || selected("top_beat_error_count");
endfunction

// address, write data and read address handshakes at the memory of side b, each with its cycle
typedef struct {
  bit write;
  bit data;
  bit [AZD_AXI_ID_W-1:0] id;
  bit [AZD_AXI_ADDR_W-1:0] addr;
  bit [AZD_AXI_LEN_W-1:0] len;
  bit [AZD_AXI_STRB_W-1:0] strb;
  longint unsigned at;
} held_hs_t;

bit held_logging = 0;
held_hs_t held_log[$];
longint unsigned held_stall[3] = '{0, 0, 0};
longint unsigned held_stall_max[3] = '{0, 0, 0};

always @(posedge clk)
  if (held_logging && side_b.dut_active) begin
    if (side_b.m_awvalid && side_b.m_awready)
      held_log.push_back('{1, 0, side_b.m_awid, side_b.m_awaddr, side_b.m_awlen, '0, cycle});
    if (side_b.m_arvalid && side_b.m_arready)
      held_log.push_back('{0, 0, side_b.m_arid, side_b.m_araddr, side_b.m_arlen, '0, cycle});
    if (side_b.m_wvalid && side_b.m_wready) held_log.push_back('{1, 1, '0, '0, '0, side_b.m_wstrb, cycle});
    held_stall[0] = side_b.m_awvalid && !side_b.m_awready ? held_stall[0] + 1 : 0;
    held_stall[1] = side_b.m_wvalid && !side_b.m_wready ? held_stall[1] + 1 : 0;
    held_stall[2] = side_b.m_arvalid && !side_b.m_arready ? held_stall[2] + 1 : 0;
    for (int i = 0; i < 3; i++) if (held_stall[i] > held_stall_max[i]) held_stall_max[i] = held_stall[i];
  end

// after the return, the first REPLAY_START of side a names the first beat it replays. Side b acknowledges
// that beat only once it has committed it, so after its receiver accepted a REPLAY_START and its completer
// took the new generation, and the first such acknowledge on b's lanes bounds the end of the exchange.
bit held_watch = 0;
longint unsigned held_starts[$];
int held_start_seq = -1;
longint unsigned held_ack_at = '1;
int held_ack_value = -1;

always @(negedge clk)
  if (held_watch) begin
    bit [63:0] word;
    if (row_ab_valid && row_ab_ctrl == '1 && row_ab_data[AZD_CW_KIND_HI:AZD_CW_KIND_LO] == AZD_CW_LINK &&
        row_ab_data[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO] == AZD_LTYPE_REPLAY_START) begin
      held_starts.push_back(cycle);
      if (held_start_seq < 0) held_start_seq = int'(row_ab_data[AZD_CW_SEQ_HI:AZD_CW_SEQ_LO]);
    end
    if (row_ba_valid && held_start_seq >= 0 && held_ack_at == '1)
      for (int i = 0; i < AZD_BEAT_WORDS; i++) begin
        word = row_ba_data[64*i+:64];
        if (row_ba_ctrl[i] && word[AZD_CW_KIND_HI:AZD_CW_KIND_LO] inside {AZD_CW_BURST, AZD_CW_BURST_SOP, AZD_CW_IDLE} &&
            (int'(word[AZD_CW_ACK_HI:AZD_CW_ACK_LO]) - held_start_seq + 256) % 256 inside {[1 : 128]} &&
            held_ack_at == '1) begin
          held_ack_at = cycle;
          held_ack_value = int'(word[AZD_CW_ACK_HI:AZD_CW_ACK_LO]);
        end
      end
  end

function automatic bit held_same(azd_axi_txn t, held_hs_t h);
  return h.write == t.write && h.id == t.id && h.addr == t.addr && int'(h.len) == t.beats - 1;
endfunction

// the memory of side b takes nothing while six requests of side a wait on m_axi and behind it. Side a
// fails 200 cycles after b presents the first (nine lanes into it stick, so it enters FAIL, or its core is
// reset) and returns 300 cycles later. The memory takes requests again 500 cycles after the exchange has
// completed, or, if it has not completed by then, 4000 cycles after both sides are up or 20000 cycles
// after the return, so that an exchange that waits for the memory is not held up. No request of the old
// generation or epoch is issued and no byte of one is written after the exchange, each executes at most
// once, AXI4 stability holds on m_axi, and new requests work.
localparam int HeldRequests = 6;
localparam int HeldAfterExchange = 500;
localparam int HeldFallback = 4000;
localparam int HeldReturnLimit = 20000;

task automatic test_cpl_held(bit reset);
  azd_axi_txn old[HeldRequests];
  azd_axi_txn fresh[$];
  bit [7:0] prior[longint unsigned];
  longint unsigned old_base;
  longint unsigned new_base;
  longint unsigned start;
  longint unsigned presented_at;
  longint unsigned fail_at;
  longint unsigned effect_at;
  longint unsigned return_at;
  longint unsigned up_at;
  longint unsigned ready_at;
  bit [31:0] status_a;
  bit [31:0] status_b;
  bit found;
  bit first_write;
  bit presented_write;
  int lanes[$];
  int count;
  int issued[HeldRequests];
  bit wrote_early[HeldRequests];
  held_hs_t aw_list[$];
  int aw_index;
  int w_beat;
  string text;

  power_on();
  link_up(40 * mf_len + 20000);
  error_free = 0;
  refm.shape_check = 0;
  fence_masters_ready();
  exec_start();

  // known data wherever the six requests go, written while the memory takes everything
  old_base = side_a.axi_master.addr_base + 64'h4_0000;
  new_base = side_a.axi_master.addr_base + 64'h5_0000;
  for (int k = 0; k < HeldRequests; k++) side_a.axi_master.write($urandom_range(63), old_base + 64'h1000 * k, 4);
  for (int k = 0; k < HeldRequests; k++)
  for (int i = 0; i < 4 * AxiBusBytes; i++)
  prior[old_base+64'h1000*k+i] = side_b.axi_slave.memory.exists(old_base + 64'h1000 * k + i) ?
      side_b.axi_slave.memory[old_base+64'h1000*k+i] : 8'h00;

  // six requests of 1 to 4 beats with IDs below 32, the first a write on odd seeds and a read on even ones,
  // both kinds present; later requests use IDs from 32 up
  side_b.axi_slave.ready_permille = 0;
  repeat (4) @(posedge clk);
  held_logging = 1;
  first_write = seed % 2 == 1;
  for (int k = 0; k < HeldRequests; k++) begin
    bit write;
    write = k == 0 ? first_write : k == 1 ? !first_write : $urandom_range(1);
    old[k] = side_a.axi_master.new_txn(write, $urandom_range(31), old_base + 64'h1000 * k, 1 + $urandom_range(3), 6,
                                       AxiIncr);
    old[k].cache = 4'($urandom);
    old[k].prot = 3'($urandom);
    old[k].qos = 4'($urandom);
    if (write) side_a.axi_master.fill_write(old[k], $urandom_range(1));
    side_a.axi_master.push(old[k]);
    if (k == 0) begin
      start = cycle;
      while (!(side_b.m_awvalid && side_b.m_wvalid) && !side_b.m_arvalid) begin
        if (cycle - start > 20000) fail_now("side b never presented the first request on m_axi");
        @(posedge clk);
      end
      presented_at = cycle;
      presented_write = side_b.m_awvalid;
      if (side_b.m_awvalid && !(side_b.m_awaddr == old[0].addr && old[0].write) ||
          side_b.m_arvalid && !(side_b.m_araddr == old[0].addr && !old[0].write))
        fail_now("the request presented first on m_axi is not the first one sent");
    end
  end
  $display("side b presents %s on m_axi at cycle %0d", refm.axi_describe(old[0]), presented_at);
  while (cycle < presented_at + 200) @(posedge clk);
  for (int k = 0; k < HeldRequests; k++)
  if (old[k].accepted_cycle == 0) fail_now($sformatf("request %0d not accepted on s_axi before the failure", k));
  if (!(presented_write ? side_b.m_awvalid && side_b.m_wvalid : side_b.m_arvalid))
    fail_now("the first request is no longer presented on m_axi 200 cycles after it was");

  // the failure, and the return 300 cycles after it took effect
  reg_write(0, AZD_REG_INT_STATUS, '1);
  refm.axi_event_start(0);
  refm.axi_event_start(1);
  fail_at = cycle;
  if (reset) begin
    refm.db_loss(0);
    refm.db_loss(1);
    reset_assert(0);
    effect_at = cycle;
    repeat (300) @(posedge clk);
    return_at = cycle;
    held_watch = 1;
    reset_release(0);
    repeat (3) @(posedge clk);
    configure_side(0);
  end else begin
    for (int l = 0; l < Lanes; l++) lanes.push_back(l);
    lanes.shuffle();
    for (int i = 0; i < 9; i++) phy_ba.stick(lanes[i], $urandom_range(1));
    int_wait(0, AZD_INT_LINK_FAIL, 120 * mf_len + 40000, found);
    if (!found) fail_now("side a never raised LINK_FAIL");
    effect_at = cycle;
    refm.axi_event_effect(0);
    start = cycle;
    while (side_a.axi_master.in_flight != 0) begin
      if (cycle - start > 20000)
        fail_now($sformatf("side a's requester left %0d of the six open after LINK_FAIL", side_a.axi_master.in_flight));
      @(posedge clk);
    end
    for (int k = 0; k < HeldRequests; k++)
    if (!side_a.axi_master.slverr_cycle.exists(old[k].tag))
      fail_now($sformatf("side a's requester ended %s without SLVERR", refm.axi_describe(old[k])));
    while (cycle < effect_at + 300) @(posedge clk);
    return_at = cycle;
    held_watch = 1;
    for (int l = 0; l < Lanes; l++) phy_ba.unstick(l);
  end
  if (reset) $display("side a in reset from cycle %0d to cycle %0d", fail_at, return_at);
  else $display("lanes into side a stuck at cycle %0d, its LINK_FAIL at cycle %0d, lanes back at cycle %0d", fail_at,
                effect_at, return_at);

  // the memory takes requests again 500 cycles after the exchange, or after the fallback
  up_at = '1;
  forever begin
    if (held_ack_at != '1 && cycle >= held_ack_at + HeldAfterExchange) break;
    if (up_at != '1 && cycle >= up_at + HeldFallback) break;
    if (cycle - return_at > HeldReturnLimit) break;
    if (up_at == '1) begin
      reg_read(0, AZD_REG_LINK_STATUS, status_a);
      reg_read(1, AZD_REG_LINK_STATUS, status_b);
      if ((status_a & StateMask) == AZD_LSTATE_UP && (status_b & StateMask) == AZD_LSTATE_UP) up_at = cycle;
    end
    repeat (4) @(posedge clk);
  end
  ready_at = cycle;
  side_b.axi_slave.ready_permille = 1000;
  $display("both sides up at cycle %0d, REPLAY_START of side a at cycles %p, side b acknowledged %0d past it at cycle %0d, the memory takes requests from cycle %0d",
           up_at, held_starts, held_ack_value, held_ack_at, ready_at);
  wait_link_up(0, 120 * mf_len + 40000);
  wait_link_up(1, 120 * mf_len + 40000);
  start = cycle;
  while (held_ack_at == '1) begin
    if (cycle - start > 40000) fail_now("the exchange never completed: side b never acknowledged a replayed beat");
    @(posedge clk);
  end
  if (reset) axi_new_epoch(1, fail_at);
  refm.axi_event_end(0);
  refm.axi_event_end(1);
  repeat (2000) @(posedge clk);

  // new requests after the return, and the old addresses read back
  for (int k = 0; k < 8; k++) begin
    azd_axi_txn t;
    t = side_a.axi_master.new_txn(k % 2 == 0, 32 + $urandom_range(31), new_base + 64'h1000 * k, 1 + $urandom_range(3), 6,
                                  AxiIncr);
    if (t.write) side_a.axi_master.fill_write(t, 1);
    side_a.axi_master.push(t);
    fresh.push_back(t);
  end
  axi_wait_idle(100000);
  for (int k = 0; k < 8; k += 2) begin
    azd_axi_txn t;
    t = side_a.axi_master.new_txn(0, 32 + $urandom_range(31), new_base + 64'h1000 * k, 4, 6, AxiIncr);
    side_a.axi_master.push(t);
    fresh.push_back(t);
  end
  for (int k = 0; k < HeldRequests; k++) side_a.axi_master.read(32 + $urandom_range(31), old_base + 64'h1000 * k, 4);
  axi_wait_idle(100000);
  repeat (200) @(posedge clk);
  held_logging = 0;
  foreach (fresh[i])
  if (!fresh[i].completed || side_a.axi_master.slverr_cycle.exists(fresh[i].tag))
    check_fail($sformatf("%s accepted after the return did not complete normally", refm.axi_describe(fresh[i])));

  // every handshake of an old request at the memory, and the write beats after each write address
  foreach (issued[k]) begin
    issued[k] = 0;
    wrote_early[k] = 0;
  end
  foreach (held_log[i]) if (!held_log[i].data) aw_list.push_back(held_log[i]);
  foreach (held_log[i]) begin
    if (held_log[i].data) continue;
    for (int k = 0; k < HeldRequests; k++)
    if (held_same(old[k], held_log[i])) begin
      issued[k]++;
      if (held_log[i].at >= held_ack_at)
        check_fail($sformatf(
                   "side b's memory took %s of side a at cycle %0d, after the exchange (side b acknowledged beat %0d past REPLAY_START %0d at cycle %0d, side a failed at cycle %0d)",
                   refm.axi_describe(old[k]), held_log[i].at, held_ack_value, held_start_seq, held_ack_at,
                   effect_at));
    end
  end
  foreach (issued[k])
  if (issued[k] > 1) check_fail($sformatf("%s executed %0d times", refm.axi_describe(old[k]), issued[k]));
  aw_index = 0;
  w_beat = 0;
  foreach (held_log[i]) begin
    if (!held_log[i].data) continue;
    while (aw_index < aw_list.size() && !aw_list[aw_index].write) aw_index++;
    if (aw_index >= aw_list.size()) begin
      // a beat whose address has not been taken yet belongs to the next write address
      break;
    end
    for (int k = 0; k < HeldRequests; k++)
    if (held_same(old[k], aw_list[aw_index]) && held_log[i].strb != '0) begin
      if (held_log[i].at < held_ack_at) wrote_early[k] = 1;
      else
        check_fail($sformatf("side b's memory took write beat %0d of %s at cycle %0d with WSTRB %h, after the exchange at cycle %0d",
                             w_beat, refm.axi_describe(old[k]), held_log[i].at, held_log[i].strb, held_ack_at));
    end
    w_beat++;
    if (w_beat > int'(aw_list[aw_index].len)) begin
      w_beat = 0;
      aw_index++;
    end
  end

  // the bytes of every old request as they were before it, unless the memory took a beat of it before the
  // exchange
  count = 0;
  foreach (prior[address])
  if (!wrote_early[(address-old_base)/64'h1000] &&
      (side_b.axi_slave.memory.exists(address) ? side_b.axi_slave.memory[address] : 8'h00) != prior[address]) begin
    if (count < 4)
      check_fail($sformatf("byte %h of side b's memory holds %h, %h before the old requests", address,
                           side_b.axi_slave.memory[address], prior[address]));
    count++;
  end
  if (count > 0) $display("%0d bytes of the old requests' addresses changed", count);
  text = "";
  foreach (issued[k]) text = {text, $sformatf(" %0d", issued[k])};
  $display("old requests taken by the memory:%s; longest stall on m_axi AW %0d W %0d AR %0d cycles",
           text, held_stall_max[0], held_stall_max[1], held_stall_max[2]);
  if (held_stall_max[presented_write ? 0 : 2] < 200)
    check_fail("the first request was held on m_axi for less than 200 cycles");
  memory_idle_check(1);
  axi_memory_check();
  tunnel_report();
  finish_test();
endtask

// framing 00 or 11 on one block of one lane: FRAMING counts one per block, and one for blocks of two lanes
// whose framing bits reach the receiver in the same cycle
function automatic string block_name(int kind);
  if (kind == phy_ab.BlockSync) return "sync";
  if (kind == phy_ab.BlockScrambler) return "scrambler-state";
  if (kind == phy_ab.BlockDiag) return "diagnostic";
  return "payload";
endfunction

// the payload as sent, descrambled for scrambled words
function automatic bit block_matches(int kind, bit [63:0] payload);
  if (kind == phy_ab.BlockSync) return payload == AZD_SYNC_WORD;
  if (kind == phy_ab.BlockScrambler) return payload[AZD_FTYPE_HI:AZD_FTYPE_LO] == AZD_FTYPE_SCRAM;
  if (kind == phy_ab.BlockDiag) return payload[AZD_FTYPE_HI:AZD_FTYPE_LO] == AZD_FTYPE_DIAG;
  return payload[AZD_FTYPE_HI:AZD_FTYPE_LO] != AZD_FTYPE_DIAG;
endfunction

int framing_events = 0;
int framing_blocks = 0;

task automatic framing_event(int direction, int lane_list[$], int kind, bit ones, string where);
  int rx;
  int first_hit;
  int position;
  bit [31:0] count_start;
  bit [31:0] count_end;
  longint unsigned first_out;
  string text;
  rx = 1 - direction;
  position = payload_position();
  edit_window(direction);
  counter_read(rx, AZD_CNT_FRAMING, count_start);
  first_hit = direction == 0 ? phy_ab.framing_hits.size() : phy_ba.framing_hits.size();
  foreach (lane_list[i])
  if (direction == 0) phy_ab.add_edit(lane_list[i], phy_ab.EditBlockFraming, position, 2 * kind + int'(ones), 0);
  else phy_ba.add_edit(lane_list[i], phy_ba.EditBlockFraming, position, 2 * kind + int'(ones), 0);
  wait_edits(direction, 4);
  repeat (2 * metaframe_cycles()) @(posedge clk);
  counter_read(rx, AZD_CNT_FRAMING, count_end);

  // the damage landed on the intended kind of block of each lane, together when there are two
  text = "";
  for (int i = 0; i < lane_list.size(); i++) begin
    int lane;
    int hit_kind;
    int hit_position;
    bit [63:0] payload;
    longint unsigned out_cycle;
    if (first_hit + i >= (direction == 0 ? phy_ab.framing_hits.size() : phy_ba.framing_hits.size()))
      fail_now($sformatf("%s: framing damage on lane %0d never applied", where, lane_list[i]));
    if (direction == 0) phy_ab.framing_hit(first_hit + i, lane, hit_kind, hit_position, payload, out_cycle);
    else phy_ba.framing_hit(first_hit + i, lane, hit_kind, hit_position, payload, out_cycle);
    if (lane != lane_list[i] || hit_kind != kind || !block_matches(kind, payload))
      fail_now($sformatf("%s: damage meant for lane %0d landed on a %s block of lane %0d holding %h", where,
                         lane_list[i], block_name(hit_kind), lane, payload));
    if (i == 0) first_out = out_cycle;
    else if (out_cycle != first_out)
      fail_now($sformatf("%s: the damaged blocks left the PHY model in cycles %0d and %0d", where, first_out,
                         out_cycle));
    text = {text, $sformatf(" lane %0d position %0d cycle %0d", lane, hit_position, out_cycle)};
  end
  framing_events++;
  framing_blocks += lane_list.size();
  $display("framing: %s, %s block with framing %s,%s, side %s FRAMING %0d to %0d", where, block_name(kind),
           ones ? "11" : "00", text, rx == 0 ? "a" : "b", count_start, count_end);
  // FRAMING counts blocks, so two lanes damaged in one row count two
  if (count_end - count_start != lane_list.size())
    check_fail($sformatf("%s: FRAMING of side %0d rose by %0d for framing %s on the %s block of lanes %p, expected %0d",
                         where, rx, count_end - count_start, ones ? "11" : "00", block_name(kind), lane_list,
                         lane_list.size()));
endtask

// the three framing word kinds with both values on lanes of the receive map, then blocks of two lanes in
// one row
task automatic framing_map_phase();
  int lanes[$];
  int first;
  int second;
  for (int i = 0; i < 6; i++) begin
    lanes.delete();
    lanes.push_back($urandom_range(Lanes - 1));
    framing_event(i % 2, lanes, i % 3, i / 3, "lane of the map");
  end
  lanes.delete();
  lanes.push_back($urandom_range(Lanes - 1));
  framing_event(0, lanes, phy_ab.BlockPayload, $urandom_range(1), "lane of the map");
  for (int kind = 0; kind < phy_ab.BlockKinds; kind++) begin
    first = $urandom_range(Lanes - 1);
    do second = $urandom_range(Lanes - 1); while (second == first);
    lanes.delete();
    lanes.push_back(first < second ? first : second);
    lanes.push_back(first < second ? second : first);
    framing_event(kind % 2, lanes, kind, $urandom_range(1), "two lanes of the map in one row");
  end
endtask

task automatic expect_delta(int side, int index, bit [31:0] base, string what);
  bit [31:0] value;
  counter_read(side, index, value);
  if (value != base)
    check_fail($sformatf("%s: side %0d %s moved from %0d to %0d", what, side, counter_name(index), base, value));
endtask

task automatic test_framing_count_all();
  bit [31:0] base[2][5];
  int lock_counters[5] = '{AZD_CNT_BLOCK_LOCK_LOSS, AZD_CNT_MF_LOCK_LOSS, AZD_CNT_SCRAM_BAD, AZD_CNT_RETRAIN,
                           AZD_CNT_DEGRADE};
`ifdef AZD_TB_C2C
  phy_ab.retimer_all(1, 0, 0);
  phy_ba.retimer_all(1, 0, 0);
  phy_ab.track = 1;
  phy_ba.track = 1;
  g_c2c_tests.c2c_start();
  g_c2c_tests.c2c_link_up();
  error_free = 0;
  refm.shape_check = 0;
  refm.flag_allowed[0] = 1;
  refm.flag_allowed[1] = 1;
  feeder_stop = 0;
  fork
    feed(0, 1, 1518, 0, '0, 3);
    feed(1, 1, 1518, 0, '0, 3);
  join_none
  repeat (2 * metaframe_cycles()) @(posedge clk);
`else
  fault_bring_up(1);
`endif
  for (int s = 0; s < 2; s++) foreach (lock_counters[i]) counter_read(s, lock_counters[i], base[s][i]);
  framing_map_phase();
  for (int s = 0; s < 2; s++)
  foreach (lock_counters[i]) expect_delta(s, lock_counters[i], base[s][i], "framing damage on lanes of the map");

`ifndef AZD_TB_C2C
  // a lane of a to b sticks and returns, so that side b receives on the 8-lane map of the lowest eight
  // healthy lanes, and the returned lane and the lanes above the map keep block lock outside it
  begin
    int stuck;
    bit [15:0] health;
    bit [15:0] outside;
    int lanes[$];
    int pick;
    int other;
    stuck = $urandom_range(7);
    phy_ab.stick(stuck, $urandom_range(1));
    wait_state(1, 1 << RxMap8Bit, 1 << RxMap8Bit, 8 * metaframe_cycles(), "lane stuck for the degrade");
    wait_both_up(20 * metaframe_cycles(), "lane stuck for the degrade");
    phy_ab.unstick(stuck);
    wait_lane_lock(1, stuck, 20 * metaframe_cycles(), "stuck lane returned");
    repeat (4 * metaframe_cycles()) @(posedge clk);
    health = 16'hFFFF;
    health[stuck] = 0;
    outside = ~map8_of(health);
    expect_status(1, AZD_REG_LINK_STATUS, 1 << RxMap8Bit, 1 << RxMap8Bit, "8-lane map after the degrade");
    expect_status(1, AZD_REG_LANE_LOCK, {16'h0, outside}, {16'h0, outside}, "block lock of the lanes outside the map");
    $display("framing: side b receives on lanes %h, lanes %h outside the map keep block lock", ~outside, outside);
    for (int s = 0; s < 2; s++) foreach (lock_counters[i]) counter_read(s, lock_counters[i], base[s][i]);
    for (int kind = 0; kind < phy_ab.BlockKinds; kind++)
    for (int ones = 0; ones < 2; ones++) begin
      lanes.delete();
      lanes.push_back(pick_lane(outside));
      framing_event(0, lanes, kind, ones, "lane outside the map");
    end
    pick = pick_lane(outside);
    do other = pick_lane(outside); while (other == pick);
    lanes.delete();
    lanes.push_back(pick < other ? pick : other);
    lanes.push_back(pick < other ? other : pick);
    framing_event(0, lanes, $urandom_range(phy_ab.BlockKinds - 1), $urandom_range(1), "two lanes outside the map in one row");
    for (int s = 0; s < 2; s++)
    foreach (lock_counters[i])
    expect_delta(s, lock_counters[i], base[s][i], "framing damage on lanes outside the map");
  end
`endif
  $display("framing: %0d events, %0d damaged blocks", framing_events, framing_blocks);
`ifdef AZD_TB_C2C
  repeat (2000) @(posedge clk);
  feeder_stop = 1;
  repeat (2000) @(posedge clk);
  g_c2c_tests.flush_round();
  g_c2c_tests.c2c_drain(300000);
  g_c2c_tests.c2c_finish();
`else
  fault_finish(300000);
`endif
endtask

// a beat error with every CRC24 good: exactly one receive error counter counts it, and the data is
// handled as the build requires (D2D replay, C2C flags)
function automatic string beat_edit_name(int mode);
  if (mode == phy_ab.BeatEditBurstToIdle) return "burst word made an idle word, its data after an idle word";
  return "idle word after two burst words made a third burst word";
endfunction

task automatic beat_error_event(int direction, int mode);
  int rx;
  int changed;
  int first;
  bit [31:0] count_start[$];
  bit [31:0] count_end[$];
  bit [31:0] replay_before;
  bit [31:0] replay_after;
  bit [31:0] value;
  int counters[$];
  longint unsigned start;
  int lane;
  int position;
  int bursts_before;
  bit [63:0] word_before;
  bit [63:0] word_after;
  longint unsigned edit_cycle;
  string text;
  rx = 1 - direction;

  // the receive error counters of the receiving side, and any counter added after ERR_PKTS
  counters.push_back(AZD_CNT_CRC24);
  counters.push_back(AZD_CNT_FRAMING);
  counters.push_back(AZD_CNT_UNKNOWN);
  if (BUILD == AZD_BUILD_D2D) counters.push_back(AZD_CNT_SEQ_GAP);
  for (int n = AZD_CNT_ERR_PKTS + 1; n < AZD_COUNTERS; n++) counters.push_back(n);
  foreach (counters[i]) begin
    counter_read(rx, counters[i], value);
    count_start.push_back(value);
  end
  counter_read(direction, AZD_CNT_REPLAY, replay_before);

  first = direction == 0 ? phy_ab.beat_edits_done.size() : phy_ba.beat_edits_done.size();
  if (direction == 0) phy_ab.beat_edit(mode, $urandom_range(AZD_PKT_CHANNELS - 1));
  else phy_ba.beat_edit(mode, $urandom_range(AZD_PKT_CHANNELS - 1));
  start = cycle;
  while ((direction == 0 ? phy_ab.beat_edits_done.size() : phy_ba.beat_edits_done.size()) == first) begin
    if (cycle - start > 20 * metaframe_cycles())
      fail_now($sformatf("no beat for the edit '%s' within 20 metaframes", beat_edit_name(mode)));
    @(posedge clk);
  end
  if (direction == 0)
    phy_ab.beat_edit_done(first, lane, position, bursts_before, word_before, word_after, edit_cycle);
  else phy_ba.beat_edit_done(first, lane, position, bursts_before, word_before, word_after, edit_cycle);
  if (mode == phy_ab.BeatEditThirdBurst &&
      (bursts_before != 2 || word_before[AZD_CW_KIND_HI:AZD_CW_KIND_LO] != AZD_CW_IDLE ||
       word_after[AZD_CW_KIND_HI:AZD_CW_KIND_LO] != AZD_CW_BURST))
    fail_now($sformatf("third burst edit landed on %h after %0d burst words", word_before, bursts_before));
  if (mode == phy_ab.BeatEditBurstToIdle &&
      (!(word_before[AZD_CW_KIND_HI:AZD_CW_KIND_LO] inside {AZD_CW_BURST, AZD_CW_BURST_SOP}) ||
       word_after[AZD_CW_KIND_HI:AZD_CW_KIND_LO] != AZD_CW_IDLE))
    fail_now($sformatf("burst to idle edit landed on %h", word_before));
  if ((crc24_word(AZD_CRC24_INIT, crc_field_zero(word_after)) ^ crc24_word(AZD_CRC24_INIT, crc_field_zero(word_before))) !=
      (word_after[AZD_CW_CRC_HI:AZD_CW_CRC_LO] ^ word_before[AZD_CW_CRC_HI:AZD_CW_CRC_LO]))
    fail_now($sformatf("the CRC24 of %h was not carried over to %h", word_before, word_after));
  repeat (4 * metaframe_cycles()) @(posedge clk);
  wait_both_up(20 * metaframe_cycles(), beat_edit_name(mode));
  repeat (metaframe_cycles()) @(posedge clk);

  changed = 0;
  text = "";
  foreach (counters[i]) begin
    counter_read(rx, counters[i], value);
    count_end.push_back(value);
    if (value != count_start[i]) begin
      changed++;
      text = {text, $sformatf(" %s %0d to %0d", counter_name(counters[i]), count_start[i], value)};
    end
  end
  counter_read(direction, AZD_CNT_REPLAY, replay_after);
  $display("beat error: %s, lane %0d position %0d cycle %0d, %h made %h; side %s counters:%s%s",
           beat_edit_name(mode), lane, position, edit_cycle, word_before, word_after, rx == 0 ? "a" : "b",
           text == "" ? " none moved" : text,
           BUILD == AZD_BUILD_D2D ? $sformatf(", REPLAY of side %s %0d to %0d", direction == 0 ? "a" : "b",
                                              replay_before, replay_after) : "");
  if (changed != 1)
    check_fail($sformatf("%s: %0d receive error counters of side %0d moved (%s), expected exactly one by one",
                         beat_edit_name(mode), changed, rx, text == "" ? "none" : text));
  foreach (counters[i])
  if (count_end[i] - count_start[i] > 1)
    check_fail($sformatf("%s: side %0d %s rose by %0d", beat_edit_name(mode), rx, counter_name(counters[i]),
                         count_end[i] - count_start[i]));
  if (BUILD == AZD_BUILD_D2D && replay_after == replay_before)
    check_fail($sformatf("%s: no replay", beat_edit_name(mode)));
endtask

task automatic test_beat_error_count();
  int events;
  events = 3;
`ifdef AZD_TB_C2C
  phy_ab.retimer_all(1, 0, 0);
  phy_ba.retimer_all(1, 0, 0);
  phy_ab.track = 1;
  phy_ba.track = 1;
  g_c2c_tests.c2c_start();
  g_c2c_tests.c2c_link_up();
  error_free = 0;
  refm.shape_check = 0;
  refm.flag_allowed[0] = 1;
  refm.flag_allowed[1] = 1;
  feeder_stop = 0;
  fork
    feed(0, 1, 64, 0, '0, 3);
    feed(1, 1, 64, 0, '0, 3);
  join_none
  repeat (2 * metaframe_cycles()) @(posedge clk);
  for (int k = 0; k < events; k++) beat_error_event(k % 2, phy_ab.BeatEditBurstToIdle);
`else
  fault_feed_low = 1;
  fault_feed_high = 64;
  fault_bring_up(1);
`endif
  for (int k = 0; k < events; k++) beat_error_event(k % 2, phy_ab.BeatEditThirdBurst);
`ifdef AZD_TB_C2C
  repeat (2000) @(posedge clk);
  feeder_stop = 1;
  repeat (2000) @(posedge clk);
  g_c2c_tests.flush_round();
  g_c2c_tests.c2c_drain(300000);
  g_c2c_tests.c2c_finish();
`else
  fault_finish(300000);
`endif
endtask

initial if (selected("top_cpl_held_fail")) test_cpl_held(0);
initial if (selected("top_cpl_held_reset")) test_cpl_held(1);
initial if (selected("top_framing_count_all")) test_framing_count_all();
initial if (selected("top_beat_error_count")) test_beat_error_count();
