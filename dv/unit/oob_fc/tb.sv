`timescale 1ns / 1ps

module tb;

  localparam int N = 64;
  localparam int PERIODS = 34;

  // clocks: core at 360 MHz, the two FC clocks near 90 MHz with their own drift and phase
  logic clk = 0;
  logic fc_clk = 0;
  logic gen_clk = 0;
  real fc_half = 5.5556;
  real gen_half = 5.5556;
  real fc_ppm = 0.0;
  real gen_ppm = 0.0;

  always #1.3889 clk = ~clk;

  initial begin
    #($urandom_range(0, 5000) / 1000.0);
    forever begin
      #(fc_half * (1.0 + fc_ppm * 1.0e-6)) fc_clk = ~fc_clk;
    end
  end

  initial begin
    #($urandom_range(0, 5000) / 1000.0);
    forever begin
      #(gen_half * (1.0 + gen_ppm * 1.0e-6)) gen_clk = ~gen_clk;
    end
  end

  // slow drift of both rates
  initial forever begin
    #997;
    fc_ppm  = fc_ppm + real'($urandom_range(0, 400)) - 200.0;
    gen_ppm = gen_ppm + real'($urandom_range(0, 400)) - 200.0;
    if (fc_ppm > 3000.0 || fc_ppm < -3000.0) fc_ppm = 0.0;
    if (gen_ppm > 3000.0 || gen_ppm < -3000.0) gen_ppm = 0.0;
  end

  // resets, each released on its own clock
  logic rst_n = 0;
  logic fc_rst_n = 0;
  logic loop_rx_rst_n = 0;
  logic gen_rx_rst_n = 0;

  // transmitter looped back to one receiver
  logic [N-1:0] oft_cal = '0;
  wire fc_tx_clk;
  wire fc_tx_data;
  wire fc_tx_sync;
  wire loop_valid;
  wire [N-1:0] loop_cal;
  wire loop_fail;

  azd_oob_fc_tx u_tx (
      .rst_n(rst_n),
      .oft_cal(oft_cal),
      .fc_clk(fc_clk),
      .fc_rst_n(fc_rst_n),
      .fc_tx_clk(fc_tx_clk),
      .fc_tx_data(fc_tx_data),
      .fc_tx_sync(fc_tx_sync)
  );

  azd_oob_fc_rx u_rx_loop (
      .clk(clk),
      .rst_n(rst_n),
      .fc_rx_clk(fc_tx_clk),
      .fc_rx_rst_n(loop_rx_rst_n),
      .fc_rx_data(fc_tx_data),
      .fc_rx_sync(fc_tx_sync),
      .ofr_cal_valid(loop_valid),
      .ofr_cal(loop_cal),
      .ofr_cal_fail(loop_fail)
  );

  // bench pin generator driving a second receiver
  logic gen_data = 0;
  logic gen_sync = 0;
  wire gen_valid;
  wire [N-1:0] gen_cal;
  wire gen_fail;

  azd_oob_fc_rx u_rx_gen (
      .clk(clk),
      .rst_n(rst_n),
      .fc_rx_clk(gen_clk),
      .fc_rx_rst_n(gen_rx_rst_n),
      .fc_rx_data(gen_data),
      .fc_rx_sync(gen_sync),
      .ofr_cal_valid(gen_valid),
      .ofr_cal(gen_cal),
      .ofr_cal_fail(gen_fail)
  );

  task automatic fail(string msg);
    $fatal(1, "TEST FAILED: %s", msg);
  endtask

  // bit-serial crc4, x^4 + x + 1, initial F, entry 0 first
  function automatic logic [3:0] crc4(logic [N-1:0] cal);
    logic [3:0] c = 4'hF;
    for (int i = 0; i < N; i++) begin
      logic fb = c[3] ^ cal[i];
      c = {c[2:0], 1'b0};
      if (fb) c = c ^ 4'h3;
    end
    return c;
  endfunction

  // independent decoder of the transmitter's pins, both edges
  logic dec_even, dec_sync_even;
  int dec_period = -1;
  logic [N-1:0] dec_bits;
  logic [3:0] dec_crc;
  logic [N-1:0] dec_rounds[$];
  logic [3:0] dec_crcs[$];
  realtime dec_start_time[$];
  realtime dec_cur_start;
  int dec_errors = 0;
  realtime dec_end_time = 0;
  realtime worst_handover = 0;

  // a good round reaches the core within 3 fc_rx_clk periods and 8 core cycles of its end
  // resets hold rounds back, so the bound is checked in the loop test only
  bit check_handover = 0;

  always @(posedge clk) begin
    if (check_handover && loop_valid && dec_end_time > 0) begin
      if ($realtime - dec_end_time > worst_handover) worst_handover = $realtime - dec_end_time;
      if ($realtime - dec_end_time > 3 * 11.145 + 8 * 2.7778)
        fail($sformatf("round handed to the core %0.1f ns after its end", $realtime - dec_end_time));
    end
  end

  always @(negedge fc_tx_clk) begin
    dec_even <= fc_tx_data;
    dec_sync_even <= fc_tx_sync;
  end

  always @(posedge fc_tx_clk) begin
    if (dec_sync_even && fc_tx_sync) begin
      if (dec_period != -1 && dec_period != PERIODS) dec_errors++;
      dec_period = 0;
      dec_cur_start = $realtime;
    end else if (dec_sync_even || fc_tx_sync) begin
      if (dec_period != -1) dec_errors++;
    end
    if (dec_period >= 0 && dec_period < 32) begin
      dec_bits[2*dec_period] = dec_even;
      dec_bits[2*dec_period+1] = fc_tx_data;
    end else if (dec_period == 32) begin
      dec_crc[3:2] = {dec_even, fc_tx_data};
    end else if (dec_period == 33) begin
      dec_crc[1:0] = {dec_even, fc_tx_data};
      dec_rounds.push_back(dec_bits);
      dec_end_time = $realtime;
      dec_crcs.push_back(dec_crc);
      dec_start_time.push_back(dec_cur_start);
    end
    if (dec_period >= 0) dec_period++;
    if (dec_period > PERIODS) dec_period = -1;
  end

  // what each receiver hands to the core
  typedef struct {
    bit good;
    logic [N-1:0] cal;
    realtime at;
  } result_t;
  result_t loop_seen[$];
  result_t gen_seen[$];

  always @(posedge clk) begin
    if (loop_fail) loop_seen.push_back('{0, '0, $realtime});
    if (loop_valid) loop_seen.push_back('{1, loop_cal, $realtime});
    if (gen_fail) gen_seen.push_back('{0, '0, $realtime});
    if (gen_valid) gen_seen.push_back('{1, gen_cal, $realtime});
  end

  // pin generator: a round of entries, with faults on request
  typedef enum int {
    R_GOOD,
    R_BAD_CRC,
    R_NO_SYNC,
    R_HALF_SYNC,
    R_EXTRA_SYNC
  } round_kind_t;

  task automatic gen_round(logic [N-1:0] cal, round_kind_t kind, int where);
    logic [3:0] c = crc4(cal);
    if (kind == R_BAD_CRC) c = c ^ (4'h1 << where[1:0]);
    for (int p = 0; p < PERIODS; p++) begin
      logic e, o, se, so;
      if (p < 32) begin
        e = cal[2*p];
        o = cal[2*p+1];
      end else if (p == 32) begin
        e = c[3];
        o = c[2];
      end else begin
        e = c[1];
        o = c[0];
      end
      se = (p == 0) && (kind != R_NO_SYNC);
      so = se;
      if (kind == R_HALF_SYNC && p == where) se = 1;
      if (kind == R_EXTRA_SYNC && p == where) begin
        se = 1;
        so = 1;
      end
      @(posedge gen_clk);
      #0.5;
      gen_data = e;
      gen_sync = se;
      @(negedge gen_clk);
      #0.5;
      gen_data = o;
      gen_sync = so;
    end
  endtask

  task automatic gen_idle(int periods);
    repeat (periods) begin
      @(posedge gen_clk);
      #0.5;
      gen_data = $urandom;
      gen_sync = 0;
    end
  endtask

  // failures closer together than the crossing may arrive as one, so runs of them are compared
  // as one
  function automatic void collapse(ref result_t list[$]);
    result_t out[$];
    foreach (list[i]) if (list[i].good || out.size() == 0 || out[$].good) out.push_back(list[i]);
    list = out;
  endfunction

  task automatic expect_results(ref result_t seen[$], input result_t want[$], input string what);
    collapse(seen);
    collapse(want);
    if (seen.size() != want.size()) begin
      foreach (seen[i]) $display("  seen %0d: good %0b cal %h", i, seen[i].good, seen[i].cal);
      foreach (want[i]) $display("  want %0d: good %0b cal %h", i, want[i].good, want[i].cal);
      fail($sformatf("%s: %0d results, expected %0d", what, seen.size(), want.size()));
    end
    foreach (want[i]) begin
      if (seen[i].good != want[i].good || (want[i].good && seen[i].cal !== want[i].cal))
        fail($sformatf("%s: result %0d good %0b cal %h, expected good %0b cal %h", what, i,
                       seen[i].good, seen[i].cal, want[i].good, want[i].cal));
    end
  endtask

  function automatic logic [N-1:0] rand_cal();
    return {$urandom, $urandom};
  endfunction

  task automatic release_all();
    fork
      begin
        repeat (3) @(posedge clk);
        rst_n <= 1;
      end
      begin
        repeat (3) @(posedge fc_clk);
        fc_rst_n <= 1;
      end
      begin
        repeat (3) @(posedge fc_tx_clk);
        loop_rx_rst_n <= 1;
      end
      begin
        repeat (3) @(posedge gen_clk);
        gen_rx_rst_n <= 1;
      end
    join
  endtask

  // the worked examples of the specification, seen on the pins
  task automatic test_examples();
    logic [N-1:0] cals[3] = '{64'h0, 64'h0000_0000_FFFF_FFFF, {N{1'b1}}};
    logic [3:0] want[3] = '{4'h2, 4'h5, 4'h0};
    for (int k = 0; k < 3; k++) begin
      if (crc4(cals[k]) !== want[k]) fail($sformatf("bench crc4 of example %0d", k));
      @(posedge clk);
      oft_cal <= cals[k];
      // two whole rounds after the change reach the pins
      dec_rounds.delete();
      dec_crcs.delete();
      wait (dec_rounds.size() == 3);
      if (dec_rounds[2] !== cals[k]) fail($sformatf("example %0d entries %h", k, dec_rounds[2]));
      if (dec_crcs[2] !== want[k])
        fail($sformatf("example %0d crc4 %h, expected %h", k, dec_crcs[2], want[k]));
      wait (loop_seen.size() > 0 && loop_seen[$].good && loop_seen[$].cal === cals[k]);
    end
  endtask

  // random changes: each reaches the far core exactly, and the latency is measured
  realtime worst_latency = 0;

  task automatic test_loop();
    check_handover = 1;
    for (int k = 0; k < 40; k++) begin
      logic [N-1:0] value = rand_cal();
      realtime t0;
      repeat ($urandom_range(1, 200)) @(posedge clk);
      oft_cal <= value;
      t0 = $realtime;
      loop_seen.delete();
      wait (loop_seen.size() > 0 && loop_seen[$].cal === value);
      foreach (loop_seen[i]) if (!loop_seen[i].good) fail("loopback reported a failure");
      if (loop_seen[$].at - t0 > worst_latency) worst_latency = loop_seen[$].at - t0;
    end
    if (dec_errors != 0) fail($sformatf("%0d FC_SYNC errors on the transmitter pins", dec_errors));
    $display("loop latency, core value to far core: worst %0.1f ns, %0d core cycles",
             worst_latency, int'(worst_latency / 2.7778 + 0.999));
    $display("round end to the core: worst %0.1f ns", worst_handover);
    // the specification allows 3 fc_clk periods to the round start, a round's wait, the round
    // itself and the crossing, at the slowest drifted period
    if (worst_latency > (3 + 2 * PERIODS + 3) * 11.145 + 8 * 2.78)
      fail("loop latency beyond the specified bound");
  endtask

  // crc4 errors and FC_SYNC faults from the pin generator
  task automatic test_errors();
    result_t want[$];
    logic [N-1:0] c;
    gen_idle($urandom_range(3, 40));
    for (int k = 0; k < 24; k++) begin
      round_kind_t kind = round_kind_t'($urandom_range(0, 4));
      int where = $urandom_range(1, 33);
      c = rand_cal();
      if (k < 2) kind = R_GOOD;
      gen_round(c, kind, where);
      case (kind)
        R_GOOD: want.push_back('{1, c, 0});
        R_BAD_CRC: want.push_back('{0, '0, 0});
        // the missing sync fails, and the next round is found again
        R_NO_SYNC: want.push_back('{0, '0, 0});
        R_HALF_SYNC: want.push_back('{0, '0, 0});
        // a new round starts at the extra sync, so the true one after it is out of place too
        R_EXTRA_SYNC: begin
          want.push_back('{0, '0, 0});
          want.push_back('{0, '0, 0});
        end
        default: ;
      endcase
      // a round lost to a fault is resynchronized by the next good round
      if (kind == R_NO_SYNC || kind == R_HALF_SYNC || kind == R_EXTRA_SYNC) begin
        c = rand_cal();
        gen_round(c, R_GOOD, 0);
        if (kind == R_NO_SYNC) want.push_back('{1, c, 0});
        else want.push_back('{1, c, 0});
      end
    end
    // the last round's result crosses after it ends, and the idle pins then miss FC_SYNC
    gen_idle(2);
    repeat (80) @(posedge clk);
    want.push_back('{0, '0, 0});
    expect_results(gen_seen, want, "generator receiver");
  endtask

  // each domain reset alone in mid-traffic
  task automatic test_resets();
    logic [N-1:0] c;
    result_t want[$];
    int fails;

    // receive domain: one failure, nothing while in reset, then the first round after it
    gen_round(rand_cal(), R_GOOD, 0);
    gen_round(rand_cal(), R_GOOD, 0);
    repeat (80) @(posedge clk);
    gen_seen.delete();
    fork
      gen_round(rand_cal(), R_GOOD, 0);
      begin
        repeat ($urandom_range(2, 30)) @(posedge gen_clk);
        gen_rx_rst_n <= 0;
      end
    join
    gen_round(rand_cal(), R_GOOD, 0);
    gen_rx_rst_n <= 1;
    gen_idle($urandom_range(1, 5));
    c = rand_cal();
    gen_round(c, R_GOOD, 0);
    gen_idle(2);
    repeat (80) @(posedge clk);
    want.push_back('{0, '0, 0});
    want.push_back('{1, c, 0});
    want.push_back('{0, '0, 0});
    expect_results(gen_seen, want, "receive domain reset");

    // fc_clk domain of the transmitter: the far receiver fails once, then recovers
    c = rand_cal();
    oft_cal <= c;
    repeat (400) @(posedge clk);
    loop_seen.delete();
    repeat ($urandom_range(1, 130)) @(posedge fc_clk);
    fc_rst_n <= 0;
    repeat ($urandom_range(40, 120)) @(posedge fc_clk);
    fc_rst_n <= 1;
    @(posedge clk);
    oft_cal <= ~c;
    repeat (600) @(posedge clk);
    fails = 0;
    foreach (loop_seen[i]) if (!loop_seen[i].good) fails++;
    if (fails != 1) fail($sformatf("fc_clk reset gave %0d failures, expected 1", fails));
    if (!loop_seen[$].good || loop_seen[$].cal !== ~c) fail("no recovery after the fc_clk reset");

    // core of the transmitter: every entry XOFF while it is in reset
    c = rand_cal() | 64'h1;
    oft_cal <= c;
    repeat (600) @(posedge clk);
    rst_n <= 0;
    repeat (700) @(posedge clk);
    if (dec_rounds[$] !== '0) fail($sformatf("core in reset sent %h", dec_rounds[$]));
    // the receivers' core side shares this reset, so only the pins are judged here
    @(posedge clk);
    rst_n <= 1;
    oft_cal <= c;
    @(posedge clk);
    loop_seen.delete();
    repeat (600) @(posedge clk);
    if (dec_rounds[$] !== c) fail("first value after the core reset not sent");
    if (loop_seen.size() == 0 || !loop_seen[$].good || loop_seen[$].cal !== c)
      fail("first value after the core reset not delivered");
  endtask

  // a receive-domain reset of 800 ps, 200 ps after a core clock edge and with no fc_rx_clk edge
  // near it, counts one failure like any other
  task automatic test_short_reset();
    logic [N-1:0] c;
    result_t want[$];
    realtime start;
    for (int k = 0; k < 6; k++) begin
      gen_round(rand_cal(), R_GOOD, 0);
      repeat (80) @(posedge clk);
      gen_seen.delete();
      want.delete();
      fork
        gen_round(rand_cal(), R_GOOD, 0);
        begin
          repeat ($urandom_range(2, 30)) @(posedge gen_clk);
          @(posedge clk);
          #0.2;
          start = $realtime;
          gen_rx_rst_n = 0;
          #0.8;
          gen_rx_rst_n = 1;
          if (gen_clk_edge > start) fail("fc_rx_clk edge during the short reset");
        end
      join
      c = rand_cal();
      gen_round(c, R_GOOD, 0);
      gen_idle(2);
      repeat (80) @(posedge clk);
      want.push_back('{0, '0, 0});
      want.push_back('{1, c, 0});
      want.push_back('{0, '0, 0});
      expect_results(gen_seen, want, $sformatf("short receive domain reset %0d", k));
    end
  endtask

  realtime gen_clk_edge = 0;
  always @(gen_clk) gen_clk_edge = $realtime;

  string test;
  int seed;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "loop";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    release_all();
    repeat (400) @(posedge clk);
    case (test)
      "examples": test_examples();
      "loop": test_loop();
      "errors": test_errors();
      "resets": test_resets();
      "short_reset": test_short_reset();
      default: fail({"unknown test ", test});
    endcase
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #5ms;
    fail("time-out");
  end

endmodule
