`timescale 1ns / 1ps

module tb;

  localparam int NW = 16;
  localparam int NCAL = 80;
  localparam int NCH = 67;
  localparam int RSP = 65;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic link_up;
  logic [9:0] pool_xoff, pool_xon;
  logic [9:0] share;
  logic [11:0] proto_xoff, proto_xon;
  logic [ 15:0] cal_tmo;
  logic [ 19:0] pool_used;
  logic [639:0] ch_rows;
  logic [11:0] req_words, msg_words;
  logic pc_valid;
  logic [1023:0] pc_data;
  logic [15:0] pc_ctrl, pc_good, pc_bad;
  logic ofr_valid, ofr_fail;
  logic [63:0] ofr_cal;
  logic [79:0] tx_cal[2];
  logic [66:0] xon[2];
  logic ev_tmo[2];

  for (genvar b = 0; b < 2; b++) begin : g_dut
    azd_fc #(
        .BUILD(b)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .lm_link_up(link_up),
        .reg_pool_xoff(pool_xoff),
        .reg_pool_xon(pool_xon),
        .reg_share_limit(share),
        .reg_proto_xoff(proto_xoff),
        .reg_proto_xon(proto_xon),
        .reg_cal_timeout(cal_tmo),
        .rs_pool_used(pool_used),
        .rs_ch_rows(ch_rows),
        .cpl_req_words(req_words),
        .msg_rx_words(msg_words),
        .pc_valid(pc_valid),
        .pc_data(pc_data),
        .pc_ctrl(pc_ctrl),
        .pc_good(pc_good),
        .pc_bad(pc_bad),
        .ofr_cal_valid(ofr_valid),
        .ofr_cal(ofr_cal),
        .ofr_cal_fail(ofr_fail),
        .fc_tx_cal(tx_cal[b]),
        .fc_xon(xon[b]),
        .fc_ev_cal_timeout(ev_tmo[b])
    );
  end

  int checks = 0;
  int tmo_events [2] = '{0, 0};
  always @(posedge clk) if (rst_n) for (int b = 0; b < 2; b++) tmo_events[b] += ev_tmo[b];

  task automatic fail(string msg);
    $fatal(1, "TEST FAILED: %s", msg);
  endtask

  // transmit calendar model
  bit m_pool_off[2] = '{0, 0};
  bit m_req_off = 0, m_msg_off = 0;

  task automatic check_tx();
    logic [79:0] e;
    for (int s = 0; s < 2; s++) begin
      if (pool_used[10*s+:10] >= pool_xoff) m_pool_off[s] = 1;
      else if (pool_used[10*s+:10] < pool_xon) m_pool_off[s] = 0;
    end
    if (req_words >= proto_xoff) m_req_off = 1;
    else if (req_words < proto_xon) m_req_off = 0;
    if (msg_words >= 212) m_msg_off = 1;
    else if (msg_words < 160) m_msg_off = 0;
    for (int b = 0; b < 2; b++) begin
      e = 0;
      for (int c = 0; c < 64; c++)
      e[c] = !m_pool_off[c%2] && (ch_rows[320*(c%2)+10*(c/2)+:10] <= share);
      if (b == 0) begin
        e[64] = !m_req_off;
        e[65] = 1;
        e[66] = !m_msg_off;
      end
      checks++;
      if (tx_cal[b] !== e)
        fail($sformatf("build %0d transmit calendar %020x, expected %020x", b, tx_cal[b], e));
    end
  endtask

  task automatic run_tx();
    repeat (400) begin
      @(negedge clk);
      pool_xoff = $urandom_range(100, 400);
      pool_xon = pool_xoff - $urandom_range(0, 80);
      share = $urandom_range(0, 1023);
      proto_xoff = $urandom_range(100, 3000);
      proto_xon = proto_xoff - $urandom_range(0, 90);
      for (int s = 0; s < 2; s++) pool_used[10*s+:10] = $urandom_range(0, 512);
      for (int c = 0; c < 64; c++)
      ch_rows[10*c+:10] = ($urandom_range(0, 3) == 0) ? share + $urandom_range(0, 1) : $urandom;
      req_words = $urandom_range(0, 3100);
      msg_words = $urandom_range(0, 300);
      repeat (3) @(negedge clk);
      check_tx();
    end
  endtask

  // far side: calendar chunks walk over control words in stream order
  logic [79:0] far_cal;
  int far_chunk = 0;

  // reference receiver
  logic [79:0] m_cal = '0;
  bit m_sync = 0;
  int m_last = 0;
  int m_rounds = 0;

  task automatic model_word(bit good, bit bad, logic [63:0] w);
    int k;
    if (bad) begin
      m_sync = 0;
      return;
    end
    if (!good) return;
    if (w[56]) begin
      k = 0;
      m_sync = 1;
    end else if (m_sync) begin
      k = m_last + 1;
      if (k > 4) m_sync = 0;
    end
    if (!m_sync) return;
    for (int j = 0; j < 16; j++) m_cal[16*k+j] = w[55-j];
    if (k == 4) m_rounds++;
    m_last = k;
  endtask

  task automatic send_beat(int ctrl_pct, int bad_pct, bit drop_reset, int bad_chunk = -1);
    logic [63:0] w;
    @(negedge clk);
    pc_valid = 1;
    pc_ctrl  = 0;
    pc_good  = 0;
    pc_bad   = 0;
    for (int i = 0; i < NW; i++) begin
      w = {$urandom, $urandom};
      if ($urandom_range(0, 99) < ctrl_pct) begin
        w[63] = 1;
        w[56] = (far_chunk == 0);
        for (int j = 0; j < 16; j++) w[55-j] = far_cal[16*far_chunk+j];
        pc_ctrl[i] = 1;
        if (($urandom_range(
                0, 99
            ) < bad_pct) || (drop_reset && far_chunk == 0) || (far_chunk == bad_chunk))
          pc_bad[i] = 1;
        else pc_good[i] = 1;
        far_chunk = (far_chunk + 1) % 5;
      end else if ($urandom_range(0, 99) < bad_pct / 4) begin
        pc_bad[i] = 1;
      end
      pc_data[64*i+:64] = w;
      model_word(pc_good[i], pc_bad[i], w);
    end
  endtask

  task automatic quiet(int n);
    @(negedge clk);
    pc_valid = 0;
    pc_good  = 0;
    pc_bad   = 0;
    pc_ctrl  = 0;
    repeat (n) @(negedge clk);
  endtask

  task automatic check_rx(string what);
    logic [66:0] e = m_cal[66:0];
    e[RSP] = 1;
    checks++;
    if (xon[0] !== e) fail($sformatf("%s: xon %017x, expected %017x", what, xon[0], e));
  endtask

  task automatic run_rx();
    int ev0;
    cal_tmo = 16'd2000;
    // normal rounds, changing states, words lost now and then
    for (int t = 0; t < 300; t++) begin
      if ($urandom_range(0, 3) == 0) far_cal = {13'd0, $urandom, $urandom, 3'($urandom)};
      repeat ($urandom_range(1, 6)) send_beat($urandom_range(5, 100), (t % 3 == 0) ? 10 : 0, 0);
      send_beat(100, 0, 0);
      send_beat(100, 0, 0);
      quiet(8);
      if (m_rounds == 0) continue;
      check_rx("rounds");
    end

    // latency: a beat in cycle t shows in fc_xon in cycle t+2
    for (int t = 0; t < 10; t++) begin
      logic [66:0] xon_old;
      far_cal = {13'd0, $urandom, $urandom, 3'($urandom)};
      while (far_chunk != 0) send_beat(10, 0, 0);
      quiet(8);
      xon_old = xon[0];
      send_beat(100, 0, 0);
      @(negedge clk);
      pc_valid = 0;
      pc_good  = 0;
      pc_bad   = 0;
      pc_ctrl  = 0;
      checks++;
      if (xon[0] !== xon_old) fail("calendar taken before its second cycle");
      @(negedge clk);
      check_rx("two cycles after the beat");
    end

    // a lost reset-calendar bit: later chunks are ignored until the next good reset
    far_cal = '1;
    far_cal[79:67] = 0;
    repeat (4) send_beat(100, 0, 0);
    quiet(8);
    check_rx("all on");
    while (far_chunk != 0) send_beat(10, 0, 0);
    far_cal = '0;
    send_beat(40, 0, 1);
    quiet(8);
    check_rx("reset word lost");
    if (xon[0][20] !== 1) fail("states changed after a lost reset word");
    repeat (3) send_beat(100, 0, 0);
    quiet(8);
    check_rx("after the next reset");

    // a lost word in mid-round: the rest of that round is ignored
    for (int t = 0; t < 20; t++) begin
      far_cal = {13'd0, $urandom, $urandom, 3'($urandom)};
      repeat (3) send_beat(100, 0, 0);
      while (far_chunk != 0) send_beat(10, 0, 0);
      quiet(8);
      check_rx("before a lost word");
      far_cal = {13'd0, $urandom, $urandom, 3'($urandom)};
      send_beat(30, 0, 0, $urandom_range(1, 3));
      while (far_chunk != 0) send_beat(30, 0, 0, -1);
      quiet(8);
      check_rx("lost word in mid-round");
    end

    // calendar age: no round for longer than the timeout turns every channel off but 65
    far_cal = '1;
    far_cal[79:67] = 0;
    repeat (4) send_beat(100, 0, 0);
    cal_tmo = 16'd50;
    ev0 = tmo_events[0];
    quiet(80);
    checks++;
    if (xon[0] !== (67'd1 << RSP)) fail($sformatf("stale calendar still on: %017x", xon[0]));
    if (tmo_events[0] != ev0 + 1) fail("calendar timeout not counted once");
    repeat (3) send_beat(100, 0, 0);
    quiet(6);
    check_rx("fresh again");

    // link down
    link_up = 0;
    quiet(4);
    checks++;
    if (xon[0] !== (67'd1 << RSP)) fail("link down still on");
    link_up = 1;
    repeat (3) send_beat(100, 0, 0);
    quiet(6);
    check_rx("link up again");
  endtask

  // c2c: out-of-band calendars, a failed one holds everything off
  task automatic run_oob();
    logic [63:0] c;
    cal_tmo = 16'd300;
    for (int t = 0; t < 60; t++) begin
      c = {$urandom, $urandom};
      @(negedge clk);
      ofr_valid = 1;
      ofr_cal   = c;
      @(negedge clk);
      ofr_valid = 0;
      repeat (4) @(negedge clk);
      checks++;
      if (xon[1] !== {3'b000, c}) fail($sformatf("oob calendar %016x, expected %016x", xon[1], c));
      if ($urandom_range(0, 3) == 0) begin
        ofr_fail = 1;
        @(negedge clk);
        ofr_fail = 0;
        repeat (20) @(negedge clk);
        checks++;
        if (xon[1] !== '0) fail("failed oob calendar did not hold channels off");
      end
    end
    repeat (320) @(negedge clk);
    checks++;
    if (xon[1] !== '0 || tmo_events[1] == 0) fail("oob calendar age");
  endtask

  // reset in mid-traffic: everything off until a new complete round
  task automatic run_reset();
    cal_tmo = 16'd2000;
    far_cal = '1;
    far_cal[79:67] = 0;
    repeat (4) send_beat(100, 0, 0);
    send_beat(50, 0, 0);
    rst_n  = 0;
    m_cal  = '0;
    m_sync = 0;
    @(negedge clk);
    checks++;
    if (xon[0] !== (67'd1 << RSP) || xon[1] !== '0 || tx_cal[0] !== '0 || tx_cal[1] !== '0)
      fail("outputs in reset");
    quiet(2);
    rst_n = 1;
    checks++;
    if (xon[0] !== (67'd1 << RSP) || xon[1] !== '0) fail("first cycle after reset");
    quiet(4);
    checks++;
    if (xon[0] !== (67'd1 << RSP)) fail("xon before a round after reset");
    repeat (3) send_beat(100, 0, 0);
    quiet(6);
    check_rx("round after reset");
  endtask

  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    link_up = 1;
    pool_xoff = 184;
    pool_xon = 120;
    share = 24;
    proto_xoff = 384;
    proto_xon = 256;
    cal_tmo = 64;
    pool_used = 0;
    ch_rows = 0;
    req_words = 0;
    msg_words = 0;
    pc_valid = 0;
    pc_data = 0;
    pc_ctrl = 0;
    pc_good = 0;
    pc_bad = 0;
    ofr_valid = 0;
    ofr_fail = 0;
    ofr_cal = 0;
    far_cal = 0;
    repeat (3) @(posedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);
    if (xon[0] !== (67'd1 << RSP) || xon[1] !== '0) fail("xon after reset");
    fork
      begin
        run_tx();
        run_rx();
        run_oob();
        run_reset();
      end
      begin
        repeat (500000) @(posedge clk);
        fail("watchdog");
      end
    join_any
    $display("checks %0d rounds %0d", checks, m_rounds);
    $display("TEST PASSED");
    $finish;
  end

endmodule
