module tb;

  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam int LANES = AZD_LANES_D2D;
  localparam int FW = AZD_DIAG_FIELDS_W;
  localparam int SIDES = 2;
  localparam int GAP_PERIOD = 67;

  // block kinds on a lane
  localparam int K_SYNC = 0;
  localparam int K_DROP = 1;
  localparam int K_DATA = 2;
  localparam int K_DIAG = 3;

  typedef struct packed {
    logic [1:0]  kind;
    logic        ctrl;
    logic [63:0] word;
  } blk_t;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int seed = 1;
  int mf_len = 256;
  longint cycle = 0;

  // units of each side
  logic rst_n[SIDES];
  logic reg_link_en[SIDES];
  logic reg_retrain[SIDES];
  logic [LANES-1:0] phy_rx_lock[SIDES];
  logic [LANES-1:0] lrx_blk_lock[SIDES];
  logic [LANES-1:0] lrx_mf_lock[SIDES];
  logic [LANES-1:0] lrx_valid[SIDES];
  logic [LANES*64-1:0] lrx_word[SIDES];
  logic [LANES-1:0] lrx_ctrl[SIDES];
  logic [LANES-1:0] lrx_sync[SIDES];
  logic [LANES-1:0] lrx_diag_valid[SIDES];
  logic [LANES*FW-1:0] lrx_diag_fields[SIDES];
  logic ltx_take_nxt[SIDES];
  logic ltx_mf_start_nxt[SIDES];
  logic [AZD_BEAT_W-1:0] st_beat_data[SIDES];
  logic [15:0] st_beat_ctrl[SIDES];
  wire map_tx_adv[SIDES];
  wire [LANES*64-1:0] map_lane_word[SIDES];
  wire [LANES-1:0] map_lane_ctrl[SIDES];
  wire dsk_valid[SIDES];
  wire [AZD_BEAT_W-1:0] dsk_data[SIDES];
  wire [15:0] dsk_ctrl[SIDES];
  wire [15:0] dsk_bad[SIDES];
  wire dsk_aligned[SIDES];
  wire dsk_ev_align_loss[SIDES];
  wire lm_link_up[SIDES];
  wire lm_tx_map8[SIDES];
  wire [LANES-1:0] lm_tx_lanes[SIDES];
  wire lm_rx_map8[SIDES];
  wire [LANES-1:0] lm_rx_lanes[SIDES];
  wire lm_dsk_en[SIDES];
  wire [FW-1:0] lm_diag_fields[SIDES];
  wire lm_retry_freeze[SIDES];
  wire lm_peer_reset[SIDES];
  wire lm_relock[SIDES];
  wire lm_ev_retrain[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    wire [1:0] link_state_unused;
    wire [LANES-1:0] rx_health_unused;
    wire [LANES-1:0] peer_health_unused;
    wire [5:0] ev_unused;

    azd_lane_map_tx #(
        .LANES(LANES)
    ) u_map (
        .clk             (clk),
        .rst_n           (rst_n[s]),
        .st_beat_data    (st_beat_data[s]),
        .st_beat_ctrl    (st_beat_ctrl[s]),
        .ltx_take_nxt    (ltx_take_nxt[s]),
        .ltx_mf_start_nxt(ltx_mf_start_nxt[s]),
        .lm_tx_map8      (lm_tx_map8[s]),
        .lm_tx_lanes     (lm_tx_lanes[s]),
        .map_tx_adv      (map_tx_adv[s]),
        .map_lane_word   (map_lane_word[s]),
        .map_lane_ctrl   (map_lane_ctrl[s])
    );

    azd_deskew #(
        .LANES(LANES)
    ) u_dsk (
        .clk              (clk),
        .rst_n            (rst_n[s]),
        .lrx_valid        (lrx_valid[s]),
        .lrx_word         (lrx_word[s]),
        .lrx_ctrl         (lrx_ctrl[s]),
        .lrx_bad          ('0),
        .lrx_sync         (lrx_sync[s]),
        .lm_rx_map8       (lm_rx_map8[s]),
        .lm_rx_lanes      (lm_rx_lanes[s]),
        .lm_dsk_en        (lm_dsk_en[s]),
        .dsk_valid        (dsk_valid[s]),
        .dsk_data         (dsk_data[s]),
        .dsk_ctrl         (dsk_ctrl[s]),
        .dsk_bad          (dsk_bad[s]),
        .dsk_aligned      (dsk_aligned[s]),
        .dsk_ev_align_loss(dsk_ev_align_loss[s])
    );

    azd_link_mgr #(
        .BUILD(AZD_BUILD_D2D)
    ) u_lm (
        .clk              (clk),
        .rst_n            (rst_n[s]),
        .reg_link_en      (reg_link_en[s]),
        .reg_retrain      (reg_retrain[s]),
        .rt_retrain_req   (1'b0),
        .phy_rx_lock      (phy_rx_lock[s]),
        .lrx_blk_lock     (lrx_blk_lock[s]),
        .lrx_mf_lock      (lrx_mf_lock[s]),
        .lrx_scr_bad      ('0),
        .lrx_diag_valid   (lrx_diag_valid[s]),
        .lrx_diag_fields  (lrx_diag_fields[s]),
        .ltx_take_nxt     (ltx_take_nxt[s]),
        .ltx_mf_start_nxt (ltx_mf_start_nxt[s]),
        .dsk_aligned      (dsk_aligned[s]),
        .dsk_ev_align_loss(dsk_ev_align_loss[s]),
        .lm_link_up       (lm_link_up[s]),
        .lm_tx_map8       (lm_tx_map8[s]),
        .lm_tx_lanes      (lm_tx_lanes[s]),
        .lm_rx_map8       (lm_rx_map8[s]),
        .lm_rx_lanes      (lm_rx_lanes[s]),
        .lm_dsk_en        (lm_dsk_en[s]),
        .lm_diag_fields   (lm_diag_fields[s]),
        .lm_retry_freeze  (lm_retry_freeze[s]),
        .lm_peer_reset    (lm_peer_reset[s]),
        .lm_relock        (lm_relock[s]),
        .lm_link_state    (link_state_unused),
        .lm_rx_health     (rx_health_unused),
        .lm_peer_health   (peer_health_unused),
        .lm_ev_link_up    (ev_unused[0]),
        .lm_ev_link_down  (ev_unused[1]),
        .lm_ev_degrade    (ev_unused[2]),
        .lm_ev_retrain    (lm_ev_retrain[s]),
        .lm_ev_link_fail  (ev_unused[3]),
        .lm_ev_align_loss (ev_unused[4])
    );
    assign ev_unused[5] = 1'b0;
  end

  // beat k of side s: every word names its side, beat and position
  function automatic logic [63:0] beat_word(int s, int k, int w);
    return {4'hA, 4'(s), 32'(k), 8'(w), 16'(k * 16 + w) ^ 16'h5A5A};
  endfunction

  function automatic logic [15:0] beat_ctrl(int k);
    return 16'(k * 40503) & 16'h0421;
  endfunction

  function automatic void fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, why);
  endfunction

  // lanes, direction d carries side d's transmitter
  blk_t wire_q[SIDES][LANES][$];
  bit alive[SIDES][LANES];
  longint lock_since[SIDES][LANES];
  int skew[SIDES][LANES];
  int rx_phase[SIDES][LANES];
  bit rx_started[SIDES][LANES];
  int tx_phase[SIDES];
  int tx_pos[SIDES];
  bit take_q[SIDES];
  int fr_kind[SIDES][2];
  logic [LANES*64-1:0] fr_words[SIDES][2];
  int beat_k[SIDES];

  // receive checks
  int last_k[SIDES];
  int beats_rx[SIDES];
  int peer_resets[SIDES];

  task automatic push_row(int s, int kind, logic [LANES*64-1:0] words, logic [LANES-1:0] ctrl);
    for (int p = 0; p < LANES; p++) begin
      blk_t b;
      b.kind = kind[1:0];
      b.word = words[p*64+:64];
      b.ctrl = ctrl[p];
      wire_q[s][p].push_back(b);
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    for (int s = 0; s < SIDES; s++) begin
      int d;
      bit slot;
      d = 1 - s;

      // transmit: a payload row reaches the lanes two cycles after its slot, so framing rows are
      // delayed alike to keep the order
      if (take_q[s] && rst_n[s]) push_row(s, K_DATA, map_lane_word[s], map_lane_ctrl[s]);
      if (fr_kind[s][1] >= 0) push_row(s, fr_kind[s][1], fr_words[s][1], '1);
      fr_kind[s][1]  = fr_kind[s][0];
      fr_words[s][1] = fr_words[s][0];
      fr_kind[s][0]  = -1;
      if (map_tx_adv[s] && rst_n[s]) begin
        beat_k[s]++;
        for (int w = 0; w < 16; w++) st_beat_data[s][w*64+:64] <= beat_word(s, beat_k[s], w);
        st_beat_ctrl[s] <= beat_ctrl(beat_k[s]);
      end
      take_q[s] <= ltx_take_nxt[s];
      ltx_take_nxt[s] <= 1'b0;
      ltx_mf_start_nxt[s] <= 1'b0;
      slot = ((cycle + tx_phase[s]) % GAP_PERIOD) > 2;
      if (slot && rst_n[s]) begin
        int pos;
        pos = tx_pos[s];
        if (pos == 0) begin
          fr_kind[s][0]  = K_SYNC;
          fr_words[s][0] = {LANES{AZD_SYNC_WORD}};
        end else if (pos == 1 || pos == 2) begin
          fr_kind[s][0]  = K_DROP;
          fr_words[s][0] = '0;
        end else if (pos == mf_len - 1) begin
          fr_kind[s][0]  = K_DIAG;
          fr_words[s][0] = {LANES{38'h0, lm_diag_fields[s]}};
        end else begin
          ltx_take_nxt[s] <= 1'b1;
          ltx_mf_start_nxt[s] <= (pos == AZD_MF_FRAMING_WORDS - 1);
        end
        tx_pos[s] = (pos == mf_len - 1) ? 0 : pos + 1;
      end

      // receive: lane status, then one block per lane slot
      if (lm_relock[s]) for (int p = 0; p < LANES; p++) lock_since[d][p] = cycle;
      lrx_valid[s] <= '0;
      lrx_sync[s] <= '0;
      lrx_diag_valid[s] <= '0;
      for (int p = 0; p < LANES; p++) begin
        bit mf_ok;
        mf_ok = alive[d][p] && (cycle - lock_since[d][p] > 100 + 4 * mf_len);
        phy_rx_lock[s][p]  <= alive[d][p];
        lrx_blk_lock[s][p] <= alive[d][p] && (cycle - lock_since[d][p] > 100);
        lrx_mf_lock[s][p]  <= mf_ok;
        if (!rx_started[d][p] && wire_q[d][p].size() > skew[d][p]) rx_started[d][p] = 1;
        if (rx_started[d][p] && ((cycle + rx_phase[d][p]) % GAP_PERIOD) > 2 && wire_q[d][p].size() > 0)
        begin
          blk_t b;
          b = wire_q[d][p].pop_front();
          if (alive[d][p] && mf_ok) begin
            if (b.kind == K_DIAG) begin
              lrx_diag_valid[s][p] <= 1'b1;
              lrx_diag_fields[s][p*FW+:FW] <= b.word[FW-1:0];
            end else if (b.kind != K_DROP) begin
              lrx_valid[s][p] <= 1'b1;
              lrx_sync[s][p] <= (b.kind == K_SYNC);
              lrx_word[s][p*64+:64] <= b.word;
              lrx_ctrl[s][p] <= b.ctrl;
            end
          end
        end
      end

      if (rst_n[s]) peer_resets[s] += lm_peer_reset[s];

      // beats out of the deskew are whole transmitted beats in order
      if (dsk_valid[s] && rst_n[s]) begin
        int k;
        k = int'(dsk_data[s][55:24]);
        for (int w = 0; w < 16; w++)
        if (dsk_data[s][w*64+:64] !== beat_word(d, k, w)) begin
          $display("side %0d beat %0d word %0d: %h", s, k, w, dsk_data[s][w*64+:64]);
          fail("received beat is not a transmitted beat");
        end
        if (dsk_ctrl[s] !== beat_ctrl(k)) fail("received control mask wrong");
        if (dsk_bad[s] !== 16'h0) fail("bad word flagged");
        if (k <= last_k[s]) fail("beats out of order");
        last_k[s] = k;
        beats_rx[s]++;
      end
    end
  end

  task automatic run_mf(int n);
    repeat (n * mf_len) @(posedge clk);
  endtask

  // both directions deliver consecutive beats
  task automatic wait_flow(int max_mf, string what);
    int n = 0;
    int b0, b1;
    forever begin
      b0 = beats_rx[0];
      b1 = beats_rx[1];
      repeat (64) @(posedge clk);
      n += 64;
      if (lm_link_up[0] && lm_link_up[1] && beats_rx[0] > b0 + 40 && beats_rx[1] > b1 + 40) break;
      if (n > max_mf * mf_len) fail({"no traffic: ", what});
    end
    $display("%s: flowing after %0d cycles", what, n);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mf_len=%d", mf_len));
    void'($urandom(seed));
    for (int s = 0; s < SIDES; s++) begin
      rst_n[s] = 1'b0;
      reg_link_en[s] = 1'b0;
      reg_retrain[s] = 1'b0;
      tx_phase[s] = $urandom_range(GAP_PERIOD - 1, 0);
      tx_pos[s] = $urandom_range(mf_len - 1, 0);
      take_q[s] = 0;
      fr_kind[s][0] = -1;
      fr_kind[s][1] = -1;
      beat_k[s] = 0;
      last_k[s] = -1;
      beats_rx[s] = 0;
      peer_resets[s] = 0;
      ltx_take_nxt[s] = 1'b0;
      ltx_mf_start_nxt[s] = 1'b0;
      for (int w = 0; w < 16; w++) st_beat_data[s][w*64+:64] = beat_word(s, 0, w);
      st_beat_ctrl[s] = beat_ctrl(0);
      for (int p = 0; p < LANES; p++) begin
        alive[s][p] = 1;
        lock_since[s][p] = 0;
        skew[s][p] = $urandom_range(AZD_DESKEW_MAX_SKEW, 0);
        rx_phase[s][p] = $urandom_range(GAP_PERIOD - 1, 0);
        rx_started[s][p] = 0;
      end
      skew[s][$urandom_range(LANES-1, 0)] = AZD_DESKEW_MAX_SKEW;
    end
    repeat (4) @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      rst_n[s] = 1'b1;
      reg_link_en[s] = 1'b1;
    end

    // bring-up, 16-lane maps both ways
    wait_flow(24, "bring-up");
    run_mf(2);

    // a lane of direction 0 sticks: side 1 degrades and beats flow again within eight metaframes
    begin
      int k;
      longint t0;
      int r0;
      int n_before;
      k = $urandom_range(LANES - 1, 0);
      t0 = cycle;
      r0 = 0;
      n_before = beats_rx[1];
      alive[0][k] = 0;
      lock_since[0][k] = cycle;
      while (!(lm_rx_map8[1] && dsk_aligned[1] && beats_rx[1] > n_before + 100)) begin
        @(posedge clk);
        r0 += lm_ev_retrain[1];
        if (cycle - t0 > 8 * mf_len) fail("traffic not back within eight metaframes");
      end
      if (r0 != 0) fail("degrade turned into a retrain");
      $display("degrade: lane %0d, traffic back after %0d cycles (%0d metaframes)", k, cycle - t0,
               (cycle - t0 + mf_len - 1) / mf_len);
      if (lm_tx_lanes[0][k] || !lm_tx_map8[0]) fail("far transmitter map wrong");
      run_mf(2);

      // the lane returns and a requested retrain widens the map again
      alive[0][k] = 1;
      lock_since[0][k] = cycle;
      run_mf(6);
      reg_retrain[1] = 1'b1;
      @(posedge clk);
      reg_retrain[1] = 1'b0;
      run_mf(1);
      wait_flow(24, "widen");
      if (lm_rx_map8[1] || lm_tx_map8[0]) fail("map not widened");
    end

    // side 0 resets in mid-traffic: its lanes go quiet, it adopts epoch 2 and side 1 sees one peer reset
    rst_n[0] = 1'b0;
    for (int p = 0; p < LANES; p++) begin
      alive[0][p] = 0;
      lock_since[0][p] = cycle;
      lock_since[1][p] = cycle;
    end
    repeat (40) @(posedge clk);
    for (int p = 0; p < LANES; p++) begin
      wire_q[0][p].delete();
      rx_started[0][p] = 0;
      alive[0][p] = 1;
    end
    rst_n[0] = 1'b1;
    run_mf(1);
    wait_flow(40, "after reset");
    if (peer_resets[1] != 1 || peer_resets[0] != 0) fail("peer reset not seen exactly once");
    if (lm_diag_fields[0][AZD_DIAG_EPOCH_HI-32:AZD_DIAG_EPOCH_LO-32] != 2)
      fail("reset side epoch not 2");
    $display("beats received %0d / %0d", beats_rx[0], beats_rx[1]);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * 2_000_000);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
