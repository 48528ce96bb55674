module tb;

  `include "azd_defs.vh"
  `include "azd_link.vh"

  parameter int BUILD = AZD_BUILD_D2D;
  localparam int LANES = (BUILD == AZD_BUILD_C2C) ? AZD_LANES_C2C : AZD_LANES_D2D;
  localparam int FW = AZD_DIAG_FIELDS_W;
  localparam int SIDES = 2;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int seed = 1;
  int mf_len = 256;
  string scenario = "sequence";
  longint cycle = 0;

  // per side link manager ports
  logic rst_n[SIDES];
  logic reg_link_en[SIDES];
  logic reg_retrain[SIDES];
  logic rt_retrain_req[SIDES];
  logic [LANES-1:0] phy_rx_lock[SIDES];
  logic [LANES-1:0] lrx_blk_lock[SIDES];
  logic [LANES-1:0] lrx_mf_lock[SIDES];
  logic [LANES-1:0] lrx_scr_bad[SIDES];
  logic [LANES-1:0] lrx_diag_valid[SIDES];
  logic [LANES*FW-1:0] lrx_diag_fields[SIDES];
  logic ltx_mf_start_nxt[SIDES];
  logic dsk_aligned[SIDES];
  logic dsk_ev_align_loss[SIDES];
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
  wire [1:0] lm_link_state[SIDES];
  wire [LANES-1:0] lm_rx_health[SIDES];
  wire [LANES-1:0] lm_peer_health[SIDES];
  wire lm_ev_link_up[SIDES];
  wire lm_ev_link_down[SIDES];
  wire lm_ev_degrade[SIDES];
  wire lm_ev_retrain[SIDES];
  wire lm_ev_link_fail[SIDES];
  wire lm_link_fail[SIDES];
  wire lm_ev_align_loss[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    azd_link_mgr #(
        .BUILD(BUILD)
    ) u_lm (
        .clk              (clk),
        .rst_n            (rst_n[s]),
        .reg_link_en      (reg_link_en[s]),
        .reg_retrain      (reg_retrain[s]),
        .rt_retrain_req   (rt_retrain_req[s]),
        .phy_rx_lock      (phy_rx_lock[s]),
        .lrx_blk_lock     (lrx_blk_lock[s]),
        .lrx_mf_lock      (lrx_mf_lock[s]),
        .lrx_scr_bad      (lrx_scr_bad[s]),
        .lrx_diag_valid   (lrx_diag_valid[s]),
        .lrx_diag_fields  (lrx_diag_fields[s]),
        .ltx_take_nxt     (1'b1),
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
        .lm_link_state    (lm_link_state[s]),
        .lm_rx_health     (lm_rx_health[s]),
        .lm_peer_health   (lm_peer_health[s]),
        .lm_ev_link_up    (lm_ev_link_up[s]),
        .lm_ev_link_down  (lm_ev_link_down[s]),
        .lm_ev_degrade    (lm_ev_degrade[s]),
        .lm_ev_retrain    (lm_ev_retrain[s]),
        .lm_ev_link_fail  (lm_ev_link_fail[s]),
        .lm_link_fail     (lm_link_fail[s]),
        .lm_ev_align_loss (lm_ev_align_loss[s])
    );
    always @(posedge clk)
      if ($test$plusargs("trace") && u_lm.lm_state != u_lm.lm_state_nxt)
        $display(
            "%0d side %0d state %0d -> %0d req %0d echo %0d peer_echo %0d rx8 %0d rxl %h txl %h health %h",
            cycle,
            s,
            u_lm.lm_state,
            u_lm.lm_state_nxt,
            u_lm.lm_req,
            u_lm.lm_echo,
            u_lm.lm_peer_echo,
            lm_rx_map8[s],
            lm_rx_lanes[s],
            lm_tx_lanes[s],
            lm_rx_health[s]
        );
  end


  // channel model, direction d carries side d's transmitter to side 1-d's receiver
  bit alive[SIDES][LANES];
  int lane_delay[SIDES][LANES];
  int dead_since[SIDES][LANES];
  int tx_phase[SIDES];
  bit inforce_map8[SIDES];
  logic [LANES-1:0] inforce_lanes[SIDES];
  longint tick_time[SIDES];
  logic [FW-1:0] tick_fields[SIDES];
  bit tick_seen[SIDES];
  int diag_fail_pct = 10;

  // deskew model of each receiver
  bit al[SIDES];
  longint loss_at[SIDES];

  // counters from the events
  int n_link_up[SIDES], n_link_down[SIDES], n_degrade[SIDES], n_retrain[SIDES];
  int n_fail[SIDES], n_peer_reset[SIDES], n_align_loss[SIDES];

  function automatic void fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, why);
  endfunction

  function automatic logic [LANES-1:0] low8(logic [LANES-1:0] h);
    logic [LANES-1:0] r = '0;
    int n = 0;
    for (int p = 0; p < LANES; p++)
    if (h[p] && n < 8) begin
      r[p] = 1'b1;
      n++;
    end
    return r;
  endfunction

  function automatic logic [LANES-1:0] alive_vec(int d);
    logic [LANES-1:0] v;
    for (int p = 0; p < LANES; p++) v[p] = alive[d][p];
    return v;
  endfunction

  function automatic logic [2:0] epoch_of(int s);
    return lm_diag_fields[s][AZD_DIAG_EPOCH_HI-32:AZD_DIAG_EPOCH_LO-32];
  endfunction

  always @(posedge clk) begin
    cycle++;
    for (int s = 0; s < SIDES; s++) begin
      int d;
      d = 1 - s;  // direction feeding side s
      ltx_mf_start_nxt[s] <= ((cycle + tx_phase[s]) % mf_len) == 0;
      lrx_diag_valid[s] <= '0;
      dsk_ev_align_loss[s] <= 1'b0;

      // lane status lags the lane by a block-lock time
      for (int p = 0; p < LANES; p++) begin
        phy_rx_lock[s][p]  <= alive[d][p];
        lrx_blk_lock[s][p] <= alive[d][p] && (cycle - dead_since[d][p] > 16);
        lrx_mf_lock[s][p]  <= alive[d][p] && (cycle - dead_since[d][p] > 16 + 4 * mf_len);
        // a retrain drops block lock on every lane
        if (lm_relock[s] && rst_n[s]) dead_since[d][p] = cycle;
        lrx_scr_bad[s][p] <= 1'b0;
      end

      // the far transmitter's metaframe start: map switch and diagnostic word
      if (ltx_mf_start_nxt[d] && rst_n[d]) begin
        inforce_map8[d] = lm_tx_map8[d];
        inforce_lanes[d] = lm_tx_lanes[d];
        tick_time[d] = cycle;
        tick_fields[d] = lm_diag_fields[d];
        tick_seen[d] = 1;
      end
      if (tick_seen[d]) begin
        for (int p = 0; p < LANES; p++) begin
          if (cycle == tick_time[d] + lane_delay[d][p] + 3 && alive[d][p] && lrx_mf_lock[s][p] &&
              $urandom_range(
                  99, 0
              ) >= diag_fail_pct) begin
            lrx_diag_valid[s][p] <= 1'b1;
            lrx_diag_fields[s][p*FW+:FW] <= tick_fields[d];
          end
        end
      end

      // deskew: aligns on the sync after the diagnostic word when the maps agree
      if (!lm_dsk_en[s] || !rst_n[s]) begin
        al[s] = 0;
        loss_at[s] = -1;
      end else if (al[s]) begin
        if ((lm_rx_lanes[s] & ~alive_vec(d)) != 0 && loss_at[s] < 0) loss_at[s] = cycle + 30;
        if (tick_seen[d] && cycle == tick_time[d] + 40 &&
            (lm_rx_map8[s] != inforce_map8[d] || lm_rx_lanes[s] != inforce_lanes[d]) && loss_at[s] < 0)
          loss_at[s] = cycle;
        if (loss_at[s] >= 0 && cycle >= loss_at[s]) begin
          al[s] = 0;
          loss_at[s] = -1;
          dsk_ev_align_loss[s] <= 1'b1;
        end
      end else if (tick_seen[d] && cycle == tick_time[d] + 40 && lm_rx_map8[s] == inforce_map8[d] &&
                   lm_rx_lanes[s] == inforce_lanes[d] && (lm_rx_lanes[s] & ~alive_vec(
              d
          )) == 0) begin
        al[s] = 1;
      end
      dsk_aligned[s] <= al[s];

      // event counts
      if (rst_n[s]) begin
        n_link_up[s] += lm_ev_link_up[s];
        n_link_down[s] += lm_ev_link_down[s];
        n_degrade[s] += lm_ev_degrade[s];
        n_retrain[s] += lm_ev_retrain[s];
        n_fail[s] += lm_ev_link_fail[s];
        n_peer_reset[s] += lm_peer_reset[s];
        n_align_loss[s] += lm_ev_align_loss[s];
      end
    end
  end

  task automatic wait_link(int max_mf, string what);
    int n = 0;
    while (!(lm_link_up[0] && lm_link_up[1] && dsk_aligned[0] && dsk_aligned[1] &&
             lm_link_state[0] == AZD_LSTATE_UP && lm_link_state[1] == AZD_LSTATE_UP)) begin
      @(posedge clk);
      n++;
      if (n > max_mf * mf_len) fail({"link not up: ", what});
    end
    $display("%s: link up after %0d cycles", what, n);
  endtask

  task automatic kill_lane(int d, int p);
    alive[d][p] = 0;
    dead_since[d][p] = cycle;
  endtask

  task automatic revive_lane(int d, int p);
    alive[d][p] = 1;
    dead_since[d][p] = cycle;
  endtask

  task automatic check_map(int s, bit m8, logic [LANES-1:0] lanes, string what);
    int d = 1 - s;
    if (lm_rx_map8[s] != m8 || lm_rx_lanes[s] != lanes) fail({what, ": receive map wrong"});
    if (lm_tx_map8[d] != m8 || lm_tx_lanes[d] != lanes) fail({what, ": far transmit map wrong"});
  endtask

  task automatic run_mf(int n);
    repeat (n * mf_len) @(posedge clk);
  endtask

  // the transmitter of a side in reset sends nothing
  task automatic reset_side(int s);
    rst_n[s] = 1'b0;
    for (int p = 0; p < LANES; p++) kill_lane(s, p);
    repeat (20) @(posedge clk);
    rst_n[s] = 1'b1;
    for (int p = 0; p < LANES; p++) revive_lane(s, p);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mf_len=%d", mf_len));
    void'($value$plusargs("scenario=%s", scenario));
    void'($urandom(seed));
    for (int s = 0; s < SIDES; s++) begin
      rst_n[s] = 1'b0;
      reg_link_en[s] = 1'b0;
      reg_retrain[s] = 1'b0;
      rt_retrain_req[s] = 1'b0;
      tx_phase[s] = $urandom_range(mf_len - 1, 0);
      tick_seen[s] = 0;
      al[s] = 0;
      loss_at[s] = -1;
      n_link_up[s] = 0;
      n_link_down[s] = 0;
      n_degrade[s] = 0;
      n_retrain[s] = 0;
      n_fail[s] = 0;
      n_peer_reset[s] = 0;
      n_align_loss[s] = 0;
      for (int p = 0; p < LANES; p++) begin
        alive[s][p] = 1;
        dead_since[s][p] = 0;
        lane_delay[s][p] = $urandom_range(AZD_DESKEW_MAX_SKEW, 0);
      end
    end
    repeat (3) @(posedge clk);
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;

    if (scenario == "sequence") begin
      // first bring-up: both sides adopt epoch 1
      reg_link_en[0] = 1'b1;
      reg_link_en[1] = 1'b1;
      wait_link(16, "bring-up");
      check_map(0, 0, '1, "bring-up");
      check_map(1, 0, '1, "bring-up");
      if (epoch_of(0) != 1 || epoch_of(1) != 1) fail("first bring-up epoch is not 1");
      run_mf(4);

      // a lane of the 0-to-1 direction dies: side 1 degrades to the lowest eight healthy lanes
      begin
        int k;
        longint t0;
        int r0;
        bit frozen;
        bit dropped;
        k = $urandom_range(7, 0);
        t0 = cycle;
        r0 = n_retrain[1];
        frozen = 0;
        dropped = 0;
        kill_lane(0, k);
        while (!(dsk_aligned[1] && lm_rx_map8[1] && !lm_retry_freeze[1] && !lm_retry_freeze[0])) begin
          @(posedge clk);
          frozen |= lm_retry_freeze[0] && lm_retry_freeze[1];
          // both sides hold retry while the receiver realigns in the new map
          if (lm_rx_map8[1] && !dsk_aligned[1] && !lm_retry_freeze[1])
            fail("receiver released retry before realignment");
          if (lm_tx_map8[0] && !(lm_rx_map8[1] && dsk_aligned[1]) && !lm_retry_freeze[0])
            fail("transmitter released retry before the far receiver realigned");
          dropped |= !lm_link_up[0] || !lm_link_up[1];
          if (cycle - t0 > 8 * mf_len) fail("degrade not done within eight metaframes");
        end
        $display("degrade done after %0d cycles (%0d metaframes)", cycle - t0,
                 (cycle - t0) / mf_len);
        check_map(1, 1, low8(alive_vec(0)), "degrade");
        check_map(0, 0, '1, "other direction after degrade");
        if (!frozen) fail("retry not frozen on both sides during the degrade");
        if (dropped) fail("link dropped during the degrade");
        if (n_retrain[1] != r0) fail("degrade turned into a retrain");
        if (n_degrade[1] == 0 || n_degrade[0] == 0) fail("degrade not reported");
        run_mf(3);

        // retrain by register widens the map once the lane is back
        revive_lane(0, k);
        run_mf(1);
        reg_retrain[1] = 1'b1;
        @(posedge clk);
        reg_retrain[1] = 1'b0;
        run_mf(1);
        wait_link(16, "widen");
        check_map(1, 0, '1, "widen");
      end
      if (n_peer_reset[0] != 0 || n_peer_reset[1] != 0) fail("peer reset without a reset");

      // a retrain from the retry logic keeps the epochs
      rt_retrain_req[0] = 1'b1;
      @(posedge clk);
      rt_retrain_req[0] = 1'b0;
      run_mf(1);
      wait_link(16, "retry retrain");
      if (epoch_of(0) != 1 || epoch_of(1) != 1) fail("retrain changed an epoch");
      if (n_peer_reset[0] != 0 || n_peer_reset[1] != 0) fail("retrain seen as a peer reset");

      // side 0 resets alone: it adopts epoch 2 and side 1 sees one peer reset
      reset_side(0);
      reg_link_en[0] = 1'b1;
      run_mf(1);
      wait_link(24, "after reset");
      if (epoch_of(0) != 2) fail("reset side did not adopt the echo plus one");
      if (n_peer_reset[1] != 1) fail("peer reset not reported exactly once");
      if (n_peer_reset[0] != 0) fail("the reset side reported a peer reset");
      run_mf(2);
    end else if (scenario == "dead_lane") begin
      // bring-up with one dead lane settles on the 8-lane map
      kill_lane(1, $urandom_range(LANES - 1, 0));
      reg_link_en[0] = 1'b1;
      reg_link_en[1] = 1'b1;
      wait_link(24, "bring-up with a dead lane");
      check_map(0, 1, low8(alive_vec(1)), "dead lane");
      check_map(1, 0, '1, "dead lane, other direction");
    end else if (scenario == "link_fail") begin
      // nine dead lanes: the link stays down and reports a failure
      for (int p = 0; p < 9; p++) kill_lane(0, p);
      reg_link_en[0] = 1'b1;
      reg_link_en[1] = 1'b1;
      run_mf(20);
      if (lm_link_up[0] || lm_link_up[1]) fail("link up with fewer than eight lanes");
      if (n_fail[1] == 0) fail("no link failure reported");
      if (n_fail[0] != 0) fail("healthy side reported a link failure");
    end else if (scenario == "far_fail") begin
      // nine lanes into side 1 die with the link up: side 1 enters FAIL and reports DOWN, and
      // side 0 raises LINK_FAIL from the next diagnostic word on, once only, until side 1 is back
      int n;
      longint fail_cycle;
      reg_link_en[0] = 1'b1;
      reg_link_en[1] = 1'b1;
      wait_link(24, "bring-up");
      for (int p = 0; p < 9; p++) kill_lane(0, p);
      n = 0;
      while (n_fail[1] == 0) begin
        @(posedge clk);
        if (++n > 60 * mf_len) fail("side 1 never entered FAIL");
      end
      fail_cycle = cycle;
      if (n_fail[0] != 0) fail("side 0 reported LINK_FAIL before side 1 entered FAIL");
      n = 0;
      while (!lm_link_fail[0]) begin
        @(posedge clk);
        if (++n > (2 * mf_len * 67) / 64 + 100) fail("side 0 did not see the far FAIL in time");
      end
      $display("side 0 LINK_FAIL %0d cycles after side 1 entered FAIL", cycle - fail_cycle);
      run_mf(4);
      if (!lm_link_fail[0] || n_fail[0] != 1) fail("side 0 LINK_FAIL not held once while side 1 is in FAIL");
      for (int p = 0; p < 9; p++) revive_lane(0, p);
      wait_link(60, "return after the far failure");
      if (lm_link_fail[0] || lm_link_fail[1]) fail("LINK_FAIL set with the link up");
      if (n_fail[0] != 1) fail("side 0 reported the far failure more than once");
    end else if (scenario == "no_lanes") begin
      // every lane of one direction dead: no diagnostic word arrives, the link still fails
      for (int p = 0; p < LANES; p++) kill_lane(0, p);
      reg_link_en[0] = 1'b1;
      reg_link_en[1] = 1'b1;
      run_mf(20);
      if (lm_link_up[0] || lm_link_up[1]) fail("link up with no lanes");
      if (n_fail[1] == 0) fail("no link failure reported without lanes");
    end else if (scenario == "second_failure") begin
      // a second lane dies inside the 8-lane map: retrain to a new 8-lane map
      reg_link_en[0] = 1'b1;
      reg_link_en[1] = 1'b1;
      wait_link(16, "bring-up");
      kill_lane(1, 3);
      run_mf(8);
      wait_link(8, "first degrade");
      check_map(0, 1, low8(alive_vec(1)), "first degrade");
      kill_lane(1, 5);
      run_mf(2);
      wait_link(40, "second failure");
      check_map(0, 1, low8(alive_vec(1)), "second failure");
      if (n_retrain[0] == 0) fail("second failure did not retrain");
    end else if (scenario == "c2c") begin
      // the 8-lane build never degrades: a dead lane keeps the link down until it returns
      if (BUILD != AZD_BUILD_C2C) fail("scenario needs the 8-lane build");
      reg_link_en[0] = 1'b1;
      reg_link_en[1] = 1'b1;
      wait_link(16, "bring-up");
      check_map(0, 1, '1, "bring-up");
      check_map(1, 1, '1, "bring-up");
      kill_lane(0, $urandom_range(LANES - 1, 0));
      run_mf(20);
      if (lm_link_up[0] || lm_link_up[1]) fail("link up with a dead lane");
      if (n_fail[1] == 0 || n_retrain[1] == 0)
        fail("dead lane not reported as retrain and failure");
      if (lm_retry_freeze[0] || lm_retry_freeze[1]) fail("retry freeze in the 8-lane build");
      for (int p = 0; p < LANES; p++) if (!alive[0][p]) revive_lane(0, p);
      wait_link(16, "lane back");
      reset_side(1);
      reg_link_en[1] = 1'b1;
      run_mf(1);
      wait_link(24, "after reset");
      if (epoch_of(1) != 2 || n_peer_reset[0] != 1) fail("peer reset not seen in the 8-lane build");
    end else begin
      fail("unknown scenario");
    end
    if (n_align_loss[0] + n_align_loss[1] > 4) fail("too many alignment losses");
    $display("link ups %0d/%0d degrades %0d/%0d retrains %0d/%0d peer resets %0d/%0d",
             n_link_up[0], n_link_up[1], n_degrade[0], n_degrade[1], n_retrain[0], n_retrain[1],
             n_peer_reset[0], n_peer_reset[1]);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * 4_000_000);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
