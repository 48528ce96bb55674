int seed = 1;
string test_name = "smoke";
int mf_len = 256;
int burst_max_words = AZD_BURST_MAX_DEFAULT;
bit error_free = 1;
// a netlist has no internal signals, so its runs state the checks they leave out instead
bit internal_checks_required = InternalConnected;
bit tunnel = 0;
string make_target = "test";
bit feeder_stop = 0;
bit random_skew = 0;
int soak_cycles = 100000;

localparam int CtrlDefault = (1 << AZD_CTRL_LINK_EN) | (1 << AZD_CTRL_BURST_MIN_EN);
localparam int StateMask = 32'h3;
localparam bit [11:0] StatusRegisters[8] = '{
    AZD_REG_LINK_STATUS,
    AZD_REG_LANE_STATUS,
    AZD_REG_LANE_LOCK,
    AZD_REG_POOL_STATUS,
    AZD_REG_XON_STATUS0,
    AZD_REG_XON_STATUS1,
    AZD_REG_XON_STATUS2,
    AZD_REG_INT_STATUS
};
localparam int ErrorCounters[16] = '{
    AZD_CNT_CRC24,
    AZD_CNT_FRAMING,
    AZD_CNT_UNKNOWN,
    AZD_CNT_SEQ_GAP,
    AZD_CNT_REPLAY,
    AZD_CNT_ACK_TIMEOUT,
    AZD_CNT_RETRAIN,
    AZD_CNT_POOL_GUARD,
    AZD_CNT_BLOCK_LOCK_LOSS,
    AZD_CNT_MF_LOCK_LOSS,
    AZD_CNT_SCRAM_BAD,
    AZD_CNT_CRC32,
    AZD_CNT_ALIGN_LOSS,
    AZD_CNT_PHY_LOCK_LOSS,
    AZD_CNT_PEER_RESET,
    AZD_CNT_DEGRADE
};

function automatic void fail_now(string what);
  $display("TEST FAILED: %s", what);
  $fatal(1, "TEST FAILED: %s", what);
endfunction

// registers

task automatic reg_write(int side, bit [11:0] address, bit [31:0] value);
  if (side == 0) side_a.apb.write(address, value);
  else side_b.apb.write(address, value);
endtask

task automatic reg_read(int side, bit [11:0] address, output bit [31:0] value);
  if (side == 0) side_a.apb.read(address, value);
  else side_b.apb.read(address, value);
endtask

task automatic reg_expect(int side, bit [11:0] address, bit [31:0] mask, bit [31:0] expected,
                          string what);
  bit [31:0] value;
  reg_read(side, address, value);
  if ((value & mask) != expected)
    fail_now($sformatf(
             "side %0d %s: register %h reads %h, expected %h under mask %h",
             side,
             what,
             address,
             value,
             expected,
             mask
             ));
endtask

task automatic counter_read(int side, int index, output bit [31:0] value);
  reg_read(side, AZD_REG_CNT_BASE + 12'(4 * index), value);
endtask

task automatic clear_error_counters(int side);
  foreach (ErrorCounters[i]) reg_write(side, AZD_REG_CNT_BASE + 12'(4 * ErrorCounters[i]), 0);
endtask

task automatic expect_error_counters_zero(int side);
  bit [31:0] value;
  foreach (ErrorCounters[i]) begin
    counter_read(side, ErrorCounters[i], value);
    if (value != 0)
      fail_now(
          $sformatf(
          "side %0d counter %0d reads %0d in an error-free run", side, ErrorCounters[i], value));
  end
endtask

// resets

task automatic reset_assert(int side);
  @(negedge clk);
  if (side == 0) begin
    rst_n_a = 0;
    mon_ab.request_restart();
  end else begin
    rst_n_b = 0;
    mon_ba.request_restart();
  end
endtask

task automatic reset_release(int side);
  @(posedge clk);
  if (side == 0) rst_n_a <= 1;
  else rst_n_b <= 1;
endtask

task automatic configure_side(int side);
  if (mf_len != AZD_MF_LEN_DEFAULT) begin
    reg_write(side, AZD_REG_CTRL, CtrlDefault & ~(1 << AZD_CTRL_LINK_EN));
    reg_write(side, AZD_REG_METAFRAME, mf_len);
    reg_write(side, AZD_REG_CTRL, CtrlDefault);
  end
endtask

task automatic power_on();
  mon_ab.mf_len   = mf_len;
  mon_ba.mf_len   = mf_len;
  mon_rx_b.mf_len = mf_len;
  // reset asserted asynchronously just after time zero, as at power-on
  #1;
  rst_n_a = 0;
  rst_n_b = 0;
  repeat (8) @(posedge clk);
  reset_release(0);
  reset_release(1);
  repeat (3) @(posedge clk);
  fork
    configure_side(0);
    configure_side(1);
  join
endtask

task automatic wait_link_up(int side, int max_cycles);
  bit found;
  if (side == 0)
    side_a.apb.poll(AZD_REG_LINK_STATUS, StateMask, AZD_LSTATE_UP, max_cycles, found);
  else side_b.apb.poll(AZD_REG_LINK_STATUS, StateMask, AZD_LSTATE_UP, max_cycles, found);
  if (!found) fail_now($sformatf("side %0d link not up within %0d cycles", side, max_cycles));
endtask

task automatic link_up(int max_cycles);
  longint unsigned start;
  start = cycle;
  fork
    wait_link_up(0, max_cycles);
    wait_link_up(1, max_cycles);
  join
  $display("link up at cycle %0d (%0d cycles)", cycle, cycle - start);
  refm.shape_check = error_free;
  if (error_free)
    fork
      clear_error_counters(0);
      clear_error_counters(1);
    join
endtask

// burst bounds of the checkers follow the configured BurstMax
function automatic void set_burst_bounds(int max_words);
  dec_pk_a.burst_max_words = max_words;
  dec_pk_b.burst_max_words = max_words;
  burst_max_words = max_words;
endfunction

// traffic

function automatic void push_packet(int side, azd_pkt packet);
  case ({
    side[0], packet.channel[0]
  })
    2'b00:   side_a.src0.push(packet);
    2'b01:   side_a.src1.push(packet);
    2'b10:   side_b.src0.push(packet);
    default: side_b.src1.push(packet);
  endcase
endfunction

function automatic void send(int side, int channel, int bytes);
  push_packet(side, refm.make_packet(channel, bytes));
endfunction

function automatic int queued_channel(int side, int channel);
  case ({
    side[0], channel[0]
  })
    2'b00:   return side_a.src0.queued_channel(channel / 2);
    2'b01:   return side_a.src1.queued_channel(channel / 2);
    2'b10:   return side_b.src0.queued_channel(channel / 2);
    default: return side_b.src1.queued_channel(channel / 2);
  endcase
endfunction

function automatic int queued(int side);
  return side == 0 ? side_a.src0.queued() + side_a.src1.queued() : side_b.src0.queued() + side_b.src1.queued();
endfunction

// keeps every channel of a side's sources supplied, stalled channels with a few packets only
task automatic feed(int side, int low, int high, bit one_slice,
                    bit [AZD_PKT_CHANNELS-1:0] stalled, int depth);
  int channel;
  int waiting;
  while (!feeder_stop) begin
    for (int c = 0; c < AZD_PKT_CHANNELS; c++) begin
      if (one_slice && c % 2 == 1) continue;
      waiting = queued_channel(side, c);
      if (waiting < (stalled[c] ? 2 : depth)) send(side, c, size_uniform(low, high));
    end
    @(posedge clk);
  end
endtask

// sizes around word, transfer and burst boundaries, and some long packets
function automatic int size_mixed(int limit);
  int pick;
  int size;
  pick = $urandom_range(9);
  case (pick)
    0: size = 1 + $urandom_range(15);
    1: size = 56 + $urandom_range(16);
    2: size = 120 + $urandom_range(16);
    3: size = 248 + $urandom_range(16);
    4: size = 312 + $urandom_range(16);
    5: size = 505 + $urandom_range(16);
    default: size = 1 + $urandom_range(limit - 1);
  endcase
  return size > limit ? limit : size;
endfunction

function automatic int size_uniform(int low, int high);
  return low + $urandom_range(high - low);
endfunction

function automatic void set_sources(int side, bit interleave, bit random_sizes, int gap_permille);
  if (side == 0) begin
    side_a.src0.interleave   = interleave;
    side_a.src1.interleave   = interleave;
    side_a.src0.random_sizes = random_sizes;
    side_a.src1.random_sizes = random_sizes;
    side_a.src0.gap_permille = gap_permille;
    side_a.src1.gap_permille = gap_permille;
  end else begin
    side_b.src0.interleave   = interleave;
    side_b.src1.interleave   = interleave;
    side_b.src0.random_sizes = random_sizes;
    side_b.src1.random_sizes = random_sizes;
    side_b.src0.gap_permille = gap_permille;
    side_b.src1.gap_permille = gap_permille;
  end
endfunction

function automatic void set_sinks(int side, int ready_permille, int off_permille,
                                  int on_permille);
  if (side == 0) begin
    side_a.sink0.ready_permille = ready_permille;
    side_a.sink1.ready_permille = ready_permille;
    side_a.sink0.chan_off_permille = off_permille;
    side_a.sink1.chan_off_permille = off_permille;
    side_a.sink0.chan_on_permille = on_permille;
    side_a.sink1.chan_on_permille = on_permille;
  end else begin
    side_b.sink0.ready_permille = ready_permille;
    side_b.sink1.ready_permille = ready_permille;
    side_b.sink0.chan_off_permille = off_permille;
    side_b.sink1.chan_off_permille = off_permille;
    side_b.sink0.chan_on_permille = on_permille;
    side_b.sink1.chan_on_permille = on_permille;
  end
endfunction

// stall by global channel number on the sinks of one side
function automatic void stall_channels(int side, bit [AZD_PKT_CHANNELS-1:0] channels);
  bit [AZD_SLICE_CHANNELS-1:0] even;
  bit [AZD_SLICE_CHANNELS-1:0] odd;
  for (int i = 0; i < AZD_SLICE_CHANNELS; i++) begin
    even[i] = channels[2*i];
    odd[i]  = channels[2*i+1];
  end
  if (side == 0) begin
    side_a.sink0.stall_mask = even;
    side_a.sink1.stall_mask = odd;
  end else begin
    side_b.sink0.stall_mask = even;
    side_b.sink1.stall_mask = odd;
  end
endfunction

function automatic longint unsigned sink_bytes(int side);
  return side == 0 ? side_a.sink0.window_bytes + side_a.sink1.window_bytes :
  side_b.sink0.window_bytes + side_b.sink1.window_bytes;
endfunction

function automatic void sink_window_clear();
  side_a.sink0.window_bytes = 0;
  side_a.sink1.window_bytes = 0;
  side_b.sink0.window_bytes = 0;
  side_b.sink1.window_bytes = 0;
endfunction

function automatic int outstanding_total();
  return refm.outstanding(0) + refm.outstanding(1);
endfunction

// registers of both sides, printed when a test fails to finish its traffic
task automatic dump_state();
  bit [31:0] value;
  for (int side = 0; side < 2; side++) begin
    string text;
    text = $sformatf("side %0d:", side);
    foreach (StatusRegisters[i]) begin
      reg_read(side, StatusRegisters[i], value);
      text = {text, $sformatf(" %h=%h", StatusRegisters[i], value)};
    end
    for (int n = 0; n < AZD_COUNTERS; n++) begin
      counter_read(side, n, value);
      if (value != 0) text = {text, $sformatf(" cnt%0d=%0d", n, value)};
    end
    $display("%s", text);
  end
endtask

function automatic int pending_total();
  return queued(0) + queued(1) + outstanding_total();
endfunction

task automatic drain(int max_cycles);
  longint unsigned start;
  string text;
  start = cycle;
  while (pending_total() != 0) begin
    if (cycle - start > max_cycles) begin
      text = $sformatf(
          "queued %0d/%0d, outstanding %0d/%0d",
          queued(
              0
          ),
          queued(
              1
          ),
          refm.outstanding(
              0
          ),
          refm.outstanding(
              1
          )
      );
      dump_state();
      fail_now($sformatf("not drained within %0d cycles: %s", max_cycles, text));
    end
    repeat (32) @(posedge clk);
  end
  repeat (200) @(posedge clk);
endtask

// 16 lanes x 64/67 words per cycle x (L - 4)/L payload words x 8 bytes
function automatic real capacity_bytes_per_cycle(int length);
  return 16.0 * 64.0 / 67.0 * (real'(length - AZD_MF_FRAMING_WORDS) / real'(length)) * 8.0;
endfunction

function automatic int total_errors();
  int total;
  total = refm.errors + check_errors + mon_ab.errors + mon_ba.errors + dec_ab.errors + dec_ba.errors;
  total += dec_pk_a.errors + dec_pk_b.errors + tb_errors;
  total += side_a.src0.errors + side_a.src1.errors + side_a.sink0.errors + side_a.sink1.errors;
  total += side_b.src0.errors + side_b.src1.errors + side_b.sink0.errors + side_b.sink1.errors;
  total += side_a.apb.errors + side_b.apb.errors + side_a.reset_errors + side_b.reset_errors;
  total += side_a.x_errors + side_b.x_errors;
  total += side_a.axi_master.errors + side_b.axi_master.errors + side_a.axi_slave.errors + side_b.axi_slave.errors;
  total += side_a.doorbell.errors + side_b.doorbell.errors;
  return total;
endfunction

task automatic finish_test();
  int total;
  refm.final_check();
  refm.report();
  $display("link a to b: %0d beats, %0d link beats, %0d data words, %0d control words",
           dec_ab.beats, dec_ab.link_beats, dec_ab.data_words, dec_ab.control_words);
  $display("link b to a: %0d beats, %0d link beats, %0d data words, %0d control words",
           dec_ba.beats, dec_ba.link_beats, dec_ba.data_words, dec_ba.control_words);
  if (InternalConnected)
    $display(
        "pools max rows a %0d/%0d b %0d/%0d, XOFF events a %0d b %0d, most words after XOFF a %0d b %0d",
        pool_max[0][0],
        pool_max[0][1],
        pool_max[1][0],
        pool_max[1][1],
        xoff_events[0],
        xoff_events[1],
        xoff_max_words[0],
        xoff_max_words[1]
    );
  else if (internal_checks_required) begin
    check_errors++;
    $display(
        "TEST FAILED: pool overflow and XOFF-bound checkers are not connected to the design");
  end else
    $display(
        "not run, the design shows only its ports: pool bound, XOFF bound, scheduler states, packer beats");
  if (error_free && !gen_active) begin
    expect_error_counters_zero(0);
    expect_error_counters_zero(1);
  end
  total = total_errors();
  if (total != 0) begin
    $display("TEST FAILED: %0d errors", total);
    $fatal(1, "TEST FAILED");
  end
  $display("TEST PASSED");
  $finish;
endtask
