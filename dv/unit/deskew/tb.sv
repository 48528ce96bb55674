module tb;

  `include "azd_defs.vh"
  `include "azd_link.vh"

  parameter int LANES = AZD_LANES_MAX;

  localparam int GAP_PERIOD = 67;
  localparam int HALF = AZD_BEAT_WORDS / 2;

  // block kinds on a lane
  localparam int K_SYNC = 0;
  localparam int K_DROP = 1;
  localparam int K_DATA = 2;
  localparam int K_DIAG = 3;

  typedef struct packed {
    logic [1:0]  kind;
    logic        ctrl;
    logic        bad;
    logic [63:0] word;
  } blk_t;

  typedef struct packed {
    logic [AZD_BEAT_W-1:0] data;
    logic [15:0] ctrl;
    logic [15:0] bad;
    logic mf_first;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [LANES-1:0] lrx_valid;
  logic [LANES*AZD_WORD_W-1:0] lrx_word;
  logic [LANES-1:0] lrx_ctrl;
  logic [LANES-1:0] lrx_bad;
  logic [LANES-1:0] lrx_sync;
  logic lm_rx_map8;
  logic [LANES-1:0] lm_rx_lanes;
  logic lm_dsk_en;
  wire dsk_valid;
  wire [AZD_BEAT_W-1:0] dsk_data;
  wire [AZD_BEAT_WORDS-1:0] dsk_ctrl;
  wire [AZD_BEAT_WORDS-1:0] dsk_bad;
  wire dsk_aligned;
  wire dsk_ev_align_loss;

  azd_deskew #(
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .lrx_valid        (lrx_valid),
      .lrx_word         (lrx_word),
      .lrx_ctrl         (lrx_ctrl),
      .lrx_bad          (lrx_bad),
      .lrx_sync         (lrx_sync),
      .lm_rx_map8       (lm_rx_map8),
      .lm_rx_lanes      (lm_rx_lanes),
      .lm_dsk_en        (lm_dsk_en),
      .dsk_valid        (dsk_valid),
      .dsk_data         (dsk_data),
      .dsk_ctrl         (dsk_ctrl),
      .dsk_bad          (dsk_bad),
      .dsk_aligned      (dsk_aligned),
      .dsk_ev_align_loss(dsk_ev_align_loss)
  );

  // run options
  int seed = 1;
  int mf_len = 256;
  int metaframes = 12;
  int map8 = 0;
  int skips = 1;
  string fault = "none";

  // transmit side
  blk_t wire_q[LANES][$];
  beat_t expect_q[$];
  int key_idx[longint];
  int skew[LANES];
  int rx_phase[LANES];
  bit rx_started[LANES];
  int drift[LANES];
  bit del_next_skip[LANES];
  int ins_pos[LANES];
  int tx_phase;
  longint cycle = 0;
  int blk_idx = 0;
  int mf_count = 0;
  int pay_rows = 0;
  bit tx_map8;
  logic [LANES-1:0] tx_lanes;
  int tx_psel[16];
  beat_t cur_beat;
  bit tx_run = 0;
  bit en_done = 0;

  // checker state
  bit in_sync = 0;
  bit tolerant = 0;
  int next_n = 0;
  int delivered = 0;
  int align_losses = 0;
  int resyncs = 0;
  int strict_mf = -1;
  longint aligned_at = -1;

  // fault control
  int stall_lane = -1;
  int stall_left = 0;
  int dead_lane = -1;
  int switch_mf = -1;
  bit switch_done = 0;
  logic [LANES-1:0] switch_lanes;
  int fault_mf = 4;
  int mf_first_idx[int];
  int rx_mf[LANES];
  int victim = -1;
  int switch_delay = -1;
  int switch_count = -1;

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic void fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, why);
  endfunction

  function automatic void set_tx_map(bit m8, logic [LANES-1:0] lanes);
    int j;
    tx_map8 = m8;
    tx_lanes = lanes;
    j = 0;
    for (int p = 0; p < LANES; p++) begin
      if (lanes[p] && j < (m8 ? HALF : LANES)) begin
        tx_psel[j] = p;
        j++;
      end
    end
    if (j != (m8 ? HALF : LANES)) fail("bad lane set in test");
  endfunction

  function automatic logic [LANES-1:0] random_map8_lanes(int avoid);
    logic [LANES-1:0] lanes;
    int n;
    lanes = '0;
    n = 0;
    while (n < HALF) begin
      int p = $urandom_range(LANES - 1, 0);
      if (!lanes[p] && p != avoid) begin
        lanes[p] = 1'b1;
        n++;
      end
    end
    return lanes;
  endfunction

  function automatic void new_beat(bit first);
    for (int w = 0; w < AZD_BEAT_WORDS; w++) begin
      int r = $urandom_range(31, 0);
      cur_beat.data[w*64+:64] = rand64();
      cur_beat.ctrl[w] = (r < 8);
      cur_beat.bad[w] = (r == 31);
    end
    cur_beat.mf_first = first;
    key_idx[longint'(cur_beat.data[63:0])] = expect_q.size();
    expect_q.push_back(cur_beat);
  endfunction

  function automatic blk_t mk(int kind, logic [63:0] word, logic ctrl, logic bad);
    blk_t b;
    b.kind = kind[1:0];
    b.word = word;
    b.ctrl = ctrl;
    b.bad  = bad;
    return b;
  endfunction

  // one row of blocks onto every lane wire
  function automatic void tx_row();
    int   pos;
    blk_t row [LANES];
    pos = blk_idx % mf_len;
    if (pos == 0 && switch_mf >= 0 && mf_count == switch_mf && !switch_done) begin
      set_tx_map(1'b1, switch_lanes);
      switch_done = 1;
    end
    if (pos == 0) begin
      for (int p = 0; p < LANES; p++) row[p] = mk(K_SYNC, AZD_SYNC_WORD, 1'b1, 1'b0);
    end else if (pos == 1 || pos == 2) begin
      for (int p = 0; p < LANES; p++) row[p] = mk(K_DROP, 64'h0, 1'b1, 1'b0);
    end else if (pos == mf_len - 1) begin
      for (int p = 0; p < LANES; p++) row[p] = mk(K_DIAG, 64'h0, 1'b1, 1'b0);
    end else begin
      int half;
      half = tx_map8 ? (pay_rows % 2) : 0;
      if (pos == AZD_MF_FRAMING_WORDS - 1) mf_first_idx[mf_count] = expect_q.size();
      if (half == 0) new_beat(pos == AZD_MF_FRAMING_WORDS - 1);
      for (int p = 0; p < LANES; p++) row[p] = mk(K_DATA, 64'h8000_0000_0029_C245, 1'b1, 1'b0);
      for (int j = 0; j < (tx_map8 ? HALF : LANES); j++) begin
        int w = half * HALF + j;
        row[tx_psel[j]] = mk(K_DATA, cur_beat.data[w*64+:64], cur_beat.ctrl[w], cur_beat.bad[w]);
      end
      pay_rows++;
    end
    for (int p = 0; p < LANES; p++) begin
      // retimer skip deletion and insertion
      if (pos == 2 && del_next_skip[p]) begin
        del_next_skip[p] = 0;
        drift[p]--;
        continue;
      end
      wire_q[p].push_back(row[p]);
      if (pos == ins_pos[p]) begin
        wire_q[p].push_back(mk(K_DROP, AZD_SKIP_WORD, 1'b1, 1'b0));
        drift[p]++;
      end
    end
    if (pos == mf_len - 1) begin
      mf_count++;
      plan_skips();
    end
    blk_idx++;
  endfunction

  // per metaframe: nothing, delete then insert, or insert then delete next metaframe
  function automatic void plan_skips();
    for (int p = 0; p < LANES; p++) begin
      int r;
      ins_pos[p] = -1;
      if (!skips) continue;
      r = $urandom_range(3, 0);
      if (drift[p] > 0) begin
        del_next_skip[p] = 1;
      end else if (r == 1) begin
        del_next_skip[p] = 1;
        ins_pos[p] = $urandom_range(mf_len - 2, 3);
      end else if (r == 2 && skew[p] < AZD_DESKEW_MAX_SKEW) begin
        ins_pos[p] = $urandom_range(mf_len - 2, 3);
      end
    end
  endfunction

  // receive side of each lane: lane_rx output after framing words are removed
  task automatic rx_lanes();
    for (int p = 0; p < LANES; p++) begin
      bit slot;
      lrx_valid[p] <= 1'b0;
      lrx_sync[p] <= 1'b0;
      lrx_ctrl[p] <= 1'($urandom());
      lrx_bad[p] <= 1'b0;
      lrx_word[p*64+:64] <= rand64();
      if (!rx_started[p] && wire_q[p].size() > skew[p]) rx_started[p] = 1;
      slot = ((cycle + rx_phase[p]) % GAP_PERIOD) > 2;
      if (p == dead_lane) continue;
      if (p == stall_lane && stall_left > 0) begin
        stall_left--;
        if (stall_left == 0) begin
          // the lane relocks: its backlog is lost
          while (wire_q[p].size() > skew[p] + 1) void'(wire_q[p].pop_front());
        end
        continue;
      end
      if (rx_started[p] && slot && wire_q[p].size() > 0) begin
        blk_t b = wire_q[p].pop_front();
        if (b.kind == K_SYNC) rx_mf[p]++;
        if (p == earliest && b.kind == K_DIAG && switch_mf >= 0 && rx_mf[p] == switch_mf)
          switch_count = switch_delay;
        if (b.kind != K_DROP && b.kind != K_DIAG) begin
          lrx_valid[p] <= 1'b1;
          lrx_sync[p] <= (b.kind == K_SYNC);
          lrx_ctrl[p] <= b.ctrl;
          lrx_bad[p] <= b.bad;
          lrx_word[p*64+:64] <= b.word;
        end
      end
    end
  endtask

  // output checker
  task automatic check_out();
    if (dsk_valid) check_beat();
    // a beat read before alignment dropped leaves one cycle later
    if (dsk_ev_align_loss) begin
      align_losses++;
      in_sync  = 0;
      tolerant = 0;
    end else if (!dsk_aligned && !dsk_valid) begin
      in_sync = 0;
    end
  endtask

  task automatic check_beat();
    if (!in_sync) begin
      longint key = longint'(dsk_data[63:0]);
      if (tolerant) return;
      if (!key_idx.exists(key)) fail("beat not in the transmitted stream after alignment");
      next_n = key_idx[key];
      if (!expect_q[next_n].mf_first) fail("alignment did not start at a metaframe");
      if (strict_mf >= 0 && next_n != mf_first_idx[strict_mf]) begin
        $display("first beat %0d, expected %0d", next_n, mf_first_idx[strict_mf]);
        fail("realignment missed the metaframe after the map change");
      end
      strict_mf = -1;
      in_sync   = 1;
      resyncs++;
    end
    if (tolerant) return;
    if (next_n >= expect_q.size()) fail("beat delivered before it was sent");
    if (dsk_data !== expect_q[next_n].data) begin
      for (int w = 0; w < 16; w++)
      if (dsk_data[w*64+:64] !== expect_q[next_n].data[w*64+:64])
        $display(
            "beat %0d word %0d got %h exp %h",
            next_n,
            w,
            dsk_data[w*64+:64],
            expect_q[next_n].data[w*64+:64]
        );
      fail("beat data mismatch");
    end
    if (dsk_ctrl !== expect_q[next_n].ctrl) fail("beat control mask mismatch");
    if (dsk_bad !== expect_q[next_n].bad) fail("beat bad mask mismatch");
    next_n++;
    delivered++;
  endtask

  int total_cycles;
  int earliest;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mf_len=%d", mf_len));
    void'($value$plusargs("metaframes=%d", metaframes));
    void'($value$plusargs("map8=%d", map8));
    void'($value$plusargs("skips=%d", skips));
    void'($value$plusargs("fault=%s", fault));
    void'($urandom(seed));
    if (LANES == AZD_LANES_C2C) map8 = 1;

    // lane skews: one lane at zero and one at exactly the window
    for (int p = 0; p < LANES; p++) begin
      skew[p] = $urandom_range(AZD_DESKEW_MAX_SKEW, 0);
      rx_phase[p] = $urandom_range(GAP_PERIOD - 1, 0);
      drift[p] = 0;
      del_next_skip[p] = 0;
      ins_pos[p] = -1;
    end
    begin
      int a = $urandom_range(LANES - 1, 0);
      int b = (a + 1 + $urandom_range(LANES - 2, 0)) % LANES;
      skew[a]  = 0;
      skew[b]  = AZD_DESKEW_MAX_SKEW;
      earliest = a;
    end
    tx_phase = $urandom_range(GAP_PERIOD - 1, 0);

    if (map8) set_tx_map(1'b1, (LANES == AZD_LANES_C2C) ? {LANES{1'b1}} : random_map8_lanes(-1));
    else set_tx_map(1'b0, {LANES{1'b1}});
    // lanes outside the map may sit well past the window
    for (int p = 0; p < LANES; p++)
    if (!tx_lanes[p] && $urandom_range(1, 0)) skew[p] = $urandom_range(60, 0);

    if (fault == "dead") begin
      dead_lane = $urandom_range(LANES - 1, 0);
      while (!tx_lanes[dead_lane]) dead_lane = $urandom_range(LANES - 1, 0);
    end
    if (fault == "switch") begin
      if (map8 || LANES == AZD_LANES_C2C) fail("switch needs the 16-lane map");
      switch_lanes = random_map8_lanes(-1);
      for (int p = 0; p < LANES; p++) if (!switch_lanes[p] && p != earliest) victim = p;
      void'($value$plusargs("switch_delay=%d", switch_delay));
      if (switch_delay < 0) switch_delay = $urandom_range(8, 1);
    end
    for (int p = 0; p < LANES; p++) rx_mf[p] = 0;

    $display("lanes %0d map8 %0d mf_len %0d fault %s lanes %h", LANES, map8, mf_len, fault,
             tx_lanes);
    for (int p = 0; p < LANES; p++) $write("%0d ", skew[p]);
    $display("");

    lrx_valid = '0;
    lrx_sync  = '0;
    lrx_ctrl  = '0;
    lrx_bad   = '0;
    lrx_word  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    tx_run = 1;
    total_cycles = (metaframes + 2) * mf_len * 68 / 64 + 400;
    repeat (total_cycles) @(posedge clk);

    // final checks
    if (fault == "dead") begin
      // a lane of the map never delivers: alignment loss every two metaframes
      if (aligned_at >= 0) fail("aligned with a dead lane");
      if (align_losses < metaframes / 2 - 2) begin
        $display("align losses %0d", align_losses);
        fail("dead lane not reported as alignment loss");
      end
      $display("%0d alignment losses with a dead lane", align_losses);
      $display("TEST PASSED");
      $finish;
    end else begin
      if (aligned_at < 0) fail("never aligned");
      if (fault == "none" && align_losses != 0) fail("alignment loss without a fault");
      // a stall longer than a metaframe also makes the hunt after it miss a sync
      if ((fault == "slip" && align_losses != 1) ||
          (fault == "stall" && (align_losses < 1 || align_losses > 2 + 80 / mf_len))) begin
        $display("align losses %0d", align_losses);
        fail("fault not detected as one alignment loss");
      end
      if (fault == "switch" && align_losses > 1) fail("more than one alignment loss on the switch");
      if (!in_sync) fail("not delivering at the end");
      if (next_n < expect_q.size() - 48) begin
        $display("next %0d generated %0d", next_n, expect_q.size());
        fail("beats missing at the end");
      end
      if (fault != "none" && resyncs < 2) fail("no realignment after the fault");
      $display("delivered %0d beats, %0d alignments, %0d alignment losses, aligned at cycle %0d",
               delivered, resyncs, align_losses, aligned_at);
      $display("TEST PASSED");
      $finish;
    end
  end

  // stimulus and checking
  always @(posedge clk) begin
    if (!rst_n) begin
      lm_rx_map8  <= tx_map8;
      lm_rx_lanes <= tx_lanes;
      lm_dsk_en   <= 1'b0;
    end else begin
      if (tx_run && !en_done) begin
        lm_dsk_en <= 1'b1;
        en_done = 1;
      end
      check_out();
      if (dsk_aligned && aligned_at < 0) aligned_at = cycle;
      if (tx_run && ((cycle + tx_phase) % GAP_PERIOD) > 2) tx_row();
      // faults, started in the middle of a metaframe
      if (tx_run && mf_count == fault_mf && (blk_idx % mf_len) == mf_len / 2) begin
        if (fault == "slip") begin
          int p;
          p = $urandom_range(LANES - 1, 0);
          while (!tx_lanes[p]) p = $urandom_range(LANES - 1, 0);
          // a lane loses one payload block
          void'(wire_q[p].pop_back());
          tolerant = 1;
          in_sync  = 0;
          fault_mf = -1;
        end else if (fault == "stall") begin
          stall_lane = $urandom_range(LANES - 1, 0);
          while (!tx_lanes[stall_lane]) stall_lane = $urandom_range(LANES - 1, 0);
          stall_left = 80;
          fault_mf   = -1;
        end else if (fault == "switch") begin
          // a lane dies; the link manager stops alignment and later moves to the 8-lane map
          dead_lane = victim;
          lm_dsk_en <= 1'b0;
          switch_mf = mf_count + 2;
          fault_mf  = -1;
        end
      end
      if (tx_run) rx_lanes();
      // the map echo arrives in the diagnostic word just before the switch
      if (switch_count == 0) begin
        lm_rx_map8  <= 1'b1;
        lm_rx_lanes <= switch_lanes;
        lm_dsk_en   <= 1'b1;
        strict_mf = switch_mf;
      end
      if (switch_count >= 0) switch_count--;
      cycle++;
    end
  end

  // watchdog
  initial begin
    #(2 * 200_000_000);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
