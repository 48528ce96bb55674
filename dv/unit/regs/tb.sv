`timescale 1ns / 1ps

module tb;

  localparam int NCNT = 22;
  localparam int NINT = 7;
  localparam int NCH = 67;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic [1:0] psel;
  logic penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata [2];
  logic pready[2], pslverr[2], irq[2];
  logic [NCNT-1:0] cnt_ev;
  logic [5:0] cnt_pkt;
  // FRAMING adds one block per lane, up to 16 in a cycle, on top of its event bit
  logic [4:0] cnt_framing;
  logic [NCNT*5-1:0] cnt_inc;

  always_comb begin
    for (int c = 0; c < NCNT; c++)
    cnt_inc[5*c+:5] = c < 19 ? 5'(cnt_ev[c]) : 5'(cnt_pkt[2*(c-19)+:2]);
    cnt_inc[5+:5] = 5'(cnt_ev[1]) + cnt_framing;
  end
  logic [NINT-1:0] int_ev;
  logic [15:0] health, rx_lanes, blk_lock, mf_lock;
  logic [19:0] pool_used;
  logic [66:0] xon;

  // configuration outputs
  logic link_en[2], retrain[2], bmin_en[2];
  logic [5:0] bmax[2], bshort[2], bmin[2];
  logic [13:0] mf_len[2];
  logic [ 7:0] unack [2];
  logic [15:0] retry_tmo[2], ack_tmo[2], cal_tmo[2];
  logic [9:0] pool_xoff[2], pool_xon[2];
  logic [9:0] share[2];
  logic [11:0] proto_xoff[2], proto_xon[2];
  logic [NCH*12-1:0] quantum[2];

  for (genvar b = 0; b < 2; b++) begin : g_dut
    azd_regs #(
        .BUILD(b)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .psel(psel[b]),
        .penable(penable),
        .pwrite(pwrite),
        .paddr(paddr),
        .pwdata(pwdata),
        .prdata(prdata[b]),
        .pready(pready[b]),
        .pslverr(pslverr[b]),
        .irq(irq[b]),
        .reg_link_en(link_en[b]),
        .reg_retrain(retrain[b]),
        .reg_burst_min_en(bmin_en[b]),
        .reg_burst_max(bmax[b]),
        .reg_burst_short(bshort[b]),
        .reg_burst_min(bmin[b]),
        .reg_mf_len(mf_len[b]),
        .reg_unack_limit(unack[b]),
        .reg_retry_timeout(retry_tmo[b]),
        .reg_ack_timeout(ack_tmo[b]),
        .reg_pool_xoff(pool_xoff[b]),
        .reg_pool_xon(pool_xon[b]),
        .reg_share_limit(share[b]),
        .reg_proto_xoff(proto_xoff[b]),
        .reg_proto_xon(proto_xon[b]),
        .reg_cal_timeout(cal_tmo[b]),
        .reg_quantum(quantum[b]),
        .lm_link_state(2'd2),
        .lm_peer_state(2'd1),
        .lm_link_fail(1'b1),
        .lm_tx_map8(1'b0),
        .lm_rx_map8(1'b1),
        .lm_epoch(3'd5),
        .lm_peer_epoch(3'd2),
        .rt_attempts(4'd9),
        .lm_lane_health(health),
        .lm_peer_health(rx_lanes),
        .lrx_blk_lock(blk_lock),
        .lrx_mf_lock(mf_lock),
        .rs_pool_used(pool_used),
        .fc_xon(xon),
        .cnt_inc(cnt_inc),
        .int_ev(int_ev)
    );
  end

  int checks = 0;

  task automatic fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "TEST FAILED: %s", msg);
  endtask

  task automatic apb(int b, bit wr, logic [11:0] a, logic [31:0] wd, output logic [31:0] rd,
                     output logic err);
    @(negedge clk);
    psel = 0;
    psel[b] = 1;
    penable = 0;
    pwrite = wr;
    paddr = a;
    pwdata = wd;
    @(negedge clk);
    penable = 1;
    @(posedge clk);
    if (!pready[b]) fail("pready low");
    rd  = prdata[b];
    err = pslverr[b];
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic rd_exp(int b, logic [11:0] a, logic [31:0] exp, string what);
    logic [31:0] rd;
    logic err;
    apb(b, 0, a, 0, rd, err);
    checks++;
    if (err) fail($sformatf("build %0d %s: pslverr on read of %03x", b, what, a));
    if (rd !== exp) fail($sformatf("build %0d %s: read %08x, expected %08x", b, what, rd, exp));
  endtask

  task automatic wr(int b, logic [11:0] a, logic [31:0] d);
    logic [31:0] rd;
    logic err;
    apb(b, 1, a, d, rd, err);
    if (err) fail($sformatf("build %0d: pslverr on write of %03x", b, a));
  endtask

  task automatic expect_err(int b, bit w, logic [11:0] a);
    logic [31:0] rd;
    logic err;
    apb(b, w, a, 32'hFFFF_FFFF, rd, err);
    checks++;
    if (!err) fail($sformatf("build %0d: no pslverr at %03x", b, a));
  endtask

  // the values the register description gives
  function automatic logic [31:0] reset_of(int b, logic [11:0] a);
    case (a)
      12'h000: return 32'h415A_4432;
      12'h004: return b ? 32'h0000_0801 : 32'h0000_1000;
      12'h008: return 32'h0000_0005;
      12'h00C: return 32'h0008_0820;
      12'h010: return 32'h0000_0800;
      12'h014: return 32'h0000_00B8;
      12'h018: return 32'h0000_0200;
      12'h01C: return 32'h0000_0400;
      12'h020: return b ? 32'h0100_013B : 32'h0100_011C;
      12'h024: return 32'h0000_0018;
      12'h028: return b ? 32'h0 : 32'h0E00_0FE0;
      12'h02C: return b ? 32'h0000_0120 : 32'h0000_0040;
      12'h060: return 32'h0;
      12'h064: return 32'h0;
      default: return 32'hX;
    endcase
  endfunction

  task automatic run_build(int b);
    logic [11:0] cfg[] = '{
        12'h008,
        12'h00C,
        12'h010,
        12'h014,
        12'h018,
        12'h01C,
        12'h020,
        12'h024,
        12'h028,
        12'h02C
    };
    logic [31:0] mask[] = '{
        32'h5,
        32'h3F3F3F,
        32'h3FFF,
        32'hFF,
        32'hFFFF,
        32'hFFFF,
        32'h3FF03FF,
        32'h3FF,
        32'hFFF0FFF,
        32'hFFFF
    };
    logic [31:0] v, e;
    int nq = 67;
    logic [31:0] short_len[] = '{0, 2, 64, 70, 71, 32'h0000_4046, 32'h0001_0000};

    // reset values
    foreach (cfg[i]) rd_exp(b, cfg[i], reset_of(b, cfg[i]), "reset");
    rd_exp(b, 12'h000, reset_of(b, 12'h000), "id");
    rd_exp(b, 12'h004, reset_of(b, 12'h004), "build");
    rd_exp(b, 12'h060, 0, "int status reset");
    rd_exp(b, 12'h064, 0, "int enable reset");
    for (int q = 0; q < nq; q++) rd_exp(b, 12'h400 + 4 * q, 32'h100, "quantum reset");
    for (int c = 0; c < NCNT; c++) rd_exp(b, 12'h100 + 4 * c, 0, "counter reset");
    if (link_en[b] !== 1 || bmax[b] !== 32 || bshort[b] !== 8 || bmin[b] !== 8 || mf_len[b] !== 2048)
      fail("configuration outputs after reset");

    // read back of random values inside the legal ranges
    repeat (20) begin
      foreach (cfg[i]) begin
        v = $urandom;
        if (cfg[i] == 12'h010) v = 72 + $urandom_range(0, 16383 - 72);
        wr(b, cfg[i], v);
        v &= mask[i];
        rd_exp(b, cfg[i], v, "read back");
      end
    end

    // metaframe lengths below 72 are refused and leave the field as it was
    wr(b, 12'h010, 32'h0000_0048);
    foreach (short_len[k]) begin
      logic [31:0] rd;
      logic err;
      apb(b, 1, 12'h010, short_len[k], rd, err);
      checks++;
      if (!err) fail($sformatf("build %0d: no pslverr for metaframe length %0d", b, short_len[k]));
      rd_exp(b, 12'h010, 32'h0000_0048, "metaframe length after a refused write");
    end
    wr(b, 12'h010, 32'h0000_0049);
    rd_exp(b, 12'h010, 32'h0000_0049, "metaframe length 72 with bit 0 set");

    // outputs follow the registers
    wr(b, 12'h00C, 32'h0010_0C28);
    wr(b, 12'h020, 32'h0055_0123);
    wr(b, 12'h024, 32'h0000_0ABC);
    wr(b, 12'h02C, 32'h0000_1234);
    wr(b, 12'h008, 32'h0000_0005);
    wr(b, 12'h010, 32'h0000_0400);
    wr(b, 12'h014, 32'h0000_0033);
    if (mf_len[b] === 14'h400 || unack[b] === 8'h33)
      fail("metaframe length taken while the link is enabled");
    wr(b, 12'h008, 32'h0000_0004);
    @(negedge clk);
    if (mf_len[b] !== 14'h400 || unack[b] !== 8'h33)
      fail("metaframe length not taken with the link disabled");
    wr(b, 12'h008, 32'h0000_0005);
    wr(b, 12'h010, 32'h0000_0800);
    @(negedge clk);
    if (mf_len[b] !== 14'h400) fail("metaframe length changed while the link is enabled");
    if (bmax[b] !== 6'h28 || bshort[b] !== 6'h0C || bmin[b] !== 6'h10) fail("burst outputs");
    if (pool_xoff[b] !== 10'h123 || pool_xon[b] !== 10'h055) fail("pool threshold outputs");
    if (share[b] !== 10'h2BC || cal_tmo[b] !== 16'h1234) fail("threshold outputs");
    wr(b, 12'h018, 32'h0000_0321);
    wr(b, 12'h01C, 32'h0000_0654);
    wr(b, 12'h028, 32'h0222_0333);
    if (retry_tmo[b] !== 16'h321 || ack_tmo[b] !== 16'h654 || proto_xoff[b] !== 12'h333 ||
        proto_xon[b] !== 12'h222)
      fail("retry and protocol outputs");

    // control pulse
    fork
      wr(b, 12'h008, 32'h0000_0002);
      begin
        int seen = 0;
        repeat (6) begin
          @(posedge clk);
          seen += retrain[b];
        end
        if (seen != 1) fail("retrain pulse");
      end
    join
    rd_exp(b, 12'h008, 32'h0, "retrain reads zero, link disabled");
    if (link_en[b] !== 0) fail("link enable output");
    fork
      wr(b, 12'h008, 32'h0000_0003);
      begin
        repeat (6) begin
          @(posedge clk);
          if (retrain[b]) fail("retrain pulse while the link was disabled");
        end
      end
    join
    wr(b, 12'h008, 32'h0000_0005);

    // quantum table
    for (int q = 0; q < nq; q++) wr(b, 12'h400 + 4 * q, q * 37 + 5);
    for (int q = 0; q < nq; q++) begin
      rd_exp(b, 12'h400 + 4 * q, (q * 37 + 5) & 12'hFFF, "quantum");
      if (quantum[b][q*12+:12] !== ((q * 37 + 5) & 12'hFFF)) fail("quantum output");
    end

    // status
    health = 16'hBEEF;
    rx_lanes = 16'h00FF;
    blk_lock = 16'h1234;
    mf_lock = 16'h5678;
    pool_used = {10'd300, 10'd17};
    xon = {3'b101, 32'hCAFE_F00D, 32'h1357_9BDF};
    rd_exp(b, 12'h040, 32'h0009_2566, "link status");
    rd_exp(b, 12'h044, 32'h00FF_BEEF, "lane status");
    rd_exp(b, 12'h048, 32'h5678_1234, "lane lock");
    rd_exp(b, 12'h04C, {6'd0, 10'd300, 6'd0, 10'd17}, "pool status");
    rd_exp(b, 12'h050, 32'h1357_9BDF, "xon 0");
    rd_exp(b, 12'h054, 32'hCAFE_F00D, "xon 1");
    rd_exp(b, 12'h058, 32'h5, "xon 2");

    // unmapped and build-only addresses
    expect_err(b, 0, 12'h030);
    expect_err(b, 1, 12'h03C);
    expect_err(b, 0, 12'h00A);
    expect_err(b, 0, 12'h100 + 4 * NCNT);
    expect_err(b, 1, 12'h400 + 4 * nq);
    expect_err(b, 0, 12'hFFC);
    expect_err(b, 1, 12'h040 + 12'h01C);
    expect_err(b, 0, 12'h0FC);
  endtask

  // counters: each counts event cycles, saturates, clears on any write
  task automatic run_counters();
    int n[NCNT];
    logic [31:0] rd;
    logic err;
    for (int c = 0; c < NCNT; c++) begin
      wr(0, 12'h100 + 4 * c, $urandom);
      wr(1, 12'h100 + 4 * c, 0);
      n[c] = 0;
    end
    for (int t = 0; t < 300; t++) begin
      @(negedge clk);
      cnt_ev  = $urandom;
      cnt_pkt = $urandom;
      cnt_framing = 5'($urandom_range(16));
      for (int c = 0; c < 19; c++) n[c] += cnt_ev[c];
      for (int c = 19; c < NCNT; c++) n[c] += cnt_pkt[2*(c-19)+:2];
      n[1] += cnt_framing;
    end
    @(negedge clk);
    cnt_ev  = 0;
    cnt_pkt = 0;
    cnt_framing = 0;
    for (int c = 0; c < NCNT; c++) begin
      rd_exp(0, 12'h100 + 4 * c, n[c], $sformatf("counter %0d", c));
      rd_exp(1, 12'h100 + 4 * c, n[c], $sformatf("counter %0d", c));
    end

    // an event in the cycle of the clearing write is kept
    @(negedge clk);
    psel = 2'b01;
    penable = 0;
    pwrite = 1;
    paddr = 12'h100 + 4 * 3;
    pwdata = 0;
    @(negedge clk);
    penable = 1;
    cnt_ev  = 1 << 3;
    @(negedge clk);
    psel = 0;
    penable = 0;
    cnt_ev = 0;
    rd_exp(0, 12'h10C, 1, "event during clear");

    // three packets in the cycle of the clearing write of a packet counter
    @(negedge clk);
    psel = 2'b01;
    penable = 0;
    pwrite = 1;
    paddr = 12'h100 + 4 * 20;
    pwdata = 0;
    @(negedge clk);
    penable = 1;
    cnt_pkt = 6'b00_11_00;
    @(negedge clk);
    psel = 0;
    penable = 0;
    cnt_pkt = 0;
    rd_exp(0, 12'h150, 3, "packets during clear");

    // a packet counter saturates when three packets cross its limit
    g_dut[0].dut.reg_cnt[21] = 32'hFFFF_FFFE;
    @(negedge clk);
    cnt_pkt = 6'b11_00_00;
    @(negedge clk);
    cnt_pkt = 0;
    rd_exp(0, 12'h154, 32'hFFFF_FFFF, "packet counter saturated");
    g_dut[0].dut.reg_cnt[19] = 32'h0000_0010;
    @(negedge clk);
    cnt_pkt = 6'b00_00_10;
    @(negedge clk);
    cnt_pkt = 6'b00_00_11;
    @(negedge clk);
    cnt_pkt = 0;
    rd_exp(0, 12'h14C, 32'h0000_0015, "two and three packets in one cycle");

    // saturation
    g_dut[0].dut.reg_cnt[5] = 32'hFFFF_FFFD;
    repeat (5) begin
      @(negedge clk);
      cnt_ev = 1 << 5;
    end
    @(negedge clk);
    cnt_ev = 0;
    rd_exp(0, 12'h114, 32'hFFFF_FFFF, "saturated");
    wr(0, 12'h114, 32'h1234);
    rd_exp(0, 12'h114, 0, "cleared");

    // error counters 0 to 18 raise the counter interrupt, packet counters do not
    wr(0, 12'h064, 1 << 6);
    rd_exp(0, 12'h060, 32'h40, "counter interrupt after error events");
    wr(0, 12'h060, 32'h7F);
    rd_exp(0, 12'h060, 0, "interrupt cleared");
    repeat (2) @(negedge clk);
    if (irq[0]) fail("irq after clear");
    for (int c = 19; c < NCNT; c++) begin
      @(negedge clk);
      cnt_pkt = 6'b11 << 2 * (c - 19);
    end
    @(negedge clk);
    cnt_pkt = 0;
    rd_exp(0, 12'h060, 0, "packet counters raise no interrupt");
    for (int c = 0; c < 19; c++) begin
      @(negedge clk);
      cnt_ev = 1 << c;
      @(negedge clk);
      cnt_ev = 0;
      rd_exp(0, 12'h060, 32'h40, $sformatf("counter %0d interrupt", c));
      repeat (2) @(negedge clk);
      if (!irq[0]) fail("irq for a counted error");
      wr(0, 12'h060, 32'h40);
    end
    @(negedge clk);
    cnt_framing = 5'd7;
    @(negedge clk);
    cnt_framing = 0;
    rd_exp(0, 12'h060, 32'h40, "counter interrupt from framing blocks");
    wr(0, 12'h060, 32'h40);
  endtask

  // a clearing write of counter c with k events of that counter in its access cycle
  task automatic clear_with_events(int b, int c, int k);
    @(negedge clk);
    psel = 0;
    psel[b] = 1;
    penable = 0;
    pwrite = 1;
    paddr = 12'h100 + 12'(4 * c);
    pwdata = $urandom;
    @(negedge clk);
    penable = 1;
    if (c == 1) cnt_framing = 5'(k);
    else if (c < 19) cnt_ev = 19'(k) << c;
    else cnt_pkt = 6'(k) << 2 * (c - 19);
    @(negedge clk);
    psel = 0;
    penable = 0;
    cnt_ev = 0;
    cnt_pkt = 0;
    cnt_framing = 0;
  endtask

  task automatic count_events(int c, int k);
    @(negedge clk);
    if (c == 1) cnt_framing = 5'(k);
    else if (c < 19) cnt_ev = 19'(k > 0) << c;
    else cnt_pkt = 6'(k) << 2 * (c - 19);
    @(negedge clk);
    cnt_ev  = 0;
    cnt_pkt = 0;
    cnt_framing = 0;
  endtask

  // every counter of each build stops at all ones, and a clearing write keeps the events of its
  // own cycle, also when the counter was at all ones
  task automatic run_saturation();
    int k;
    for (int b = 0; b < 2; b++)
    for (int c = 0; c < NCNT; c++) begin
      if (b == 0) g_dut[0].dut.reg_cnt[c] = 32'hFFFF_FFFD;
      else g_dut[1].dut.reg_cnt[c] = 32'hFFFF_FFFD;
      count_events(c, 1);
      rd_exp(b, 12'h100 + 12'(4 * c), 32'hFFFF_FFFE, $sformatf("counter %0d one below all ones", c));
      count_events(c, c < 19 ? 1 : 3);
      rd_exp(b, 12'h100 + 12'(4 * c), 32'hFFFF_FFFF, $sformatf("counter %0d reaching all ones", c));
      count_events(c, c < 19 ? 1 : 3);
      count_events(c, c < 19 ? 1 : 2);
      rd_exp(b, 12'h100 + 12'(4 * c), 32'hFFFF_FFFF, $sformatf("counter %0d saturated", c));
      k = c == 1 ? 16 : c < 19 ? 1 : 1 + c % 3;
      clear_with_events(b, c, k);
      rd_exp(b, 12'h100 + 12'(4 * c), k, $sformatf("counter %0d cleared at all ones with %0d events in the write's cycle", c, k));
      clear_with_events(b, c, 0);
      rd_exp(b, 12'h100 + 12'(4 * c), 0, $sformatf("counter %0d cleared without events", c));
      // sixteen framing errors in one cycle cross the limit and stop at all ones
      if (c == 1) begin
        if (b == 0) g_dut[0].dut.reg_cnt[c] = 32'hFFFF_FFF0;
        else g_dut[1].dut.reg_cnt[c] = 32'hFFFF_FFF0;
        count_events(c, 15);
        rd_exp(b, 12'h104, 32'hFFFF_FFFF, "framing counter reaching all ones with 15 blocks");
        clear_with_events(b, c, 0);
        count_events(c, 16);
        count_events(c, 5);
        rd_exp(b, 12'h104, 21, "framing counter, 16 and 5 blocks");
        if (b == 0) g_dut[0].dut.reg_cnt[c] = 32'hFFFF_FFF0;
        else g_dut[1].dut.reg_cnt[c] = 32'hFFFF_FFF0;
        count_events(c, 16);
        rd_exp(b, 12'h104, 32'hFFFF_FFFF, "framing counter saturated by 16 blocks");
        clear_with_events(b, c, 0);
      end
      if (c >= 19) begin
        for (int n = 1; n <= 3; n++) begin
          k = 1 + $urandom_range(2);
          count_events(c, 2);
          clear_with_events(b, c, n);
          count_events(c, k);
          rd_exp(b, 12'h100 + 12'(4 * c), n + k,
                 $sformatf("counter %0d, %0d packets in the clearing cycle and %0d after", c, n, k));
          clear_with_events(b, c, 0);
        end
      end
    end
  endtask

  // an interrupt source that fires in the cycle of its W1C write keeps its bit set
  task automatic run_interrupt_clear_event();
    wr(0, 12'h064, 0);
    wr(0, 12'h060, 32'h7F);
    for (int k = 0; k < NINT; k++) begin
      @(negedge clk);
      if (k == 6) cnt_ev = 19'(1) << (k + $urandom_range(12));
      else int_ev = 7'(1) << k;
      @(negedge clk);
      cnt_ev = 0;
      int_ev = 0;
      rd_exp(0, 12'h060, 32'(1) << k, $sformatf("interrupt source %0d set", k));
      @(negedge clk);
      psel = 2'b01;
      penable = 0;
      pwrite = 1;
      paddr = 12'h060;
      pwdata = 32'(1) << k;
      @(negedge clk);
      penable = 1;
      if (k == 6) cnt_ev = 19'(1) << $urandom_range(18);
      else int_ev = 7'(1) << k;
      @(negedge clk);
      psel = 0;
      penable = 0;
      cnt_ev = 0;
      int_ev = 0;
      rd_exp(0, 12'h060, 32'(1) << k, $sformatf("interrupt source %0d firing in the cycle of its W1C write", k));
      wr(0, 12'h060, 32'(1) << k);
      rd_exp(0, 12'h060, 0, $sformatf("interrupt source %0d cleared", k));
    end
  endtask

  // cover points: each counter read at all ones, and each read after a clear with events in its cycle
  covergroup cg_saturated with function sample (int index);
    coverpoint index {bins counter[] = {[0 : NCNT - 1]};}
  endgroup
  cg_saturated saturated_cov = new;
  always @(posedge clk)
    for (int b = 0; b < 2; b++)
    for (int c = 0; c < NCNT; c++)
    if (psel[b] && penable && !pwrite && paddr == 12'h100 + 12'(4 * c) && prdata[b] == '1)
      saturated_cov.sample(c);

  // an access whose access phase falls in reset fails, the first one after reset works
  task automatic run_reset();
    logic [31:0] rd;
    logic err;
    wr(0, 12'h024, 32'h0000_0123);
    @(negedge clk);
    psel = 2'b01;
    penable = 0;
    pwrite = 0;
    paddr = 12'h024;
    rst_n = 0;
    @(negedge clk);
    penable = 1;
    @(posedge clk);
    checks++;
    if (!pslverr[0] || prdata[0] !== 0) fail("access in reset");
    @(negedge clk);
    pwrite  = 1;
    pwdata  = 32'h0000_0777;
    penable = 0;
    @(negedge clk);
    penable = 1;
    @(negedge clk);
    penable = 0;
    pwrite  = 0;
    rst_n   = 1;
    penable = 1;
    @(posedge clk);
    checks++;
    if (pslverr[0] || prdata[0] !== 32'h0000_0018) fail("first access after reset");
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic run_interrupts();
    logic [6:0] en, st;
    wr(0, 12'h060, 32'h7F);
    st = 0;
    for (int t = 0; t < 40; t++) begin
      en = $urandom;
      wr(0, 12'h064, en);
      @(negedge clk);
      int_ev = $urandom;
      st |= int_ev;
      @(negedge clk);
      int_ev = 0;
      rd_exp(0, 12'h060, st, "interrupt status");
      repeat (2) @(negedge clk);
      if (irq[0] !== |(st & en)) fail("irq level");
      en = $urandom;
      wr(0, 12'h060, en);
      st &= ~en;
      rd_exp(0, 12'h060, st, "write one to clear");
    end
  endtask

  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    cnt_ev = 0;
    cnt_pkt = 0;
    cnt_framing = 0;
    int_ev = 0;
    health = 0;
    rx_lanes = 0;
    blk_lock = 0;
    mf_lock = 0;
    pool_used = 0;
    xon = 0;
    repeat (3) @(posedge clk);
    rst_n = 1;
    fork
      begin
        run_build(0);
        run_build(1);
        run_counters();
        run_saturation();
        run_interrupts();
        run_interrupt_clear_event();
        run_reset();
      end
      begin
        repeat (200000) @(posedge clk);
        fail("watchdog");
      end
    join_any
    $display("checks %0d", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
