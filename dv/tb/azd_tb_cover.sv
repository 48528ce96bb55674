module azd_tb_cover
  import azd_tb_pkg::*;
#(
    parameter int BUILD = AZD_BUILD_D2D,
    parameter int LANES = 16
);

  localparam bit C2C = BUILD == AZD_BUILD_C2C;
  localparam int PoolXoff = C2C ? AZD_POOL_XOFF_C2C : AZD_POOL_XOFF_D2D;
  localparam int ReplayWindow = 1024;

  logic clk;
  assign clk = tb.clk;

  // link beats of each direction, from the transmit lane monitors
  logic row_valid[2];
  logic [AZD_BEAT_W-1:0] row_data[2];
  logic [AZD_BEAT_WORDS-1:0] row_ctrl[2];
  assign row_valid[0] = tb.row_ab_valid;
  assign row_valid[1] = tb.row_ba_valid;
  assign row_data[0]  = tb.row_ab_data;
  assign row_data[1]  = tb.row_ba_data;
  assign row_ctrl[0]  = tb.row_ab_ctrl;
  assign row_ctrl[1]  = tb.row_ba_ctrl;

  // per-beat word classes
  logic link_beat[2];
  logic [3:0] link_type[2];
  logic [AZD_BEAT_WORDS-1:0] burst_word[2];
  logic [AZD_BEAT_WORDS-1:0] closing_word[2];
  logic [AZD_BEAT_WORDS-1:0] eop_word[2];
  logic [3:0] eop_format[2][AZD_BEAT_WORDS];

  for (genvar d = 0; d < 2; d++) begin : g_dir
    assign link_beat[d] = row_valid[d] && row_ctrl[d] == '1 &&
        row_data[d][AZD_CW_KIND_HI:AZD_CW_KIND_LO] == AZD_CW_LINK;
    assign link_type[d] = row_data[d][AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO];
    for (genvar i = 0; i < AZD_BEAT_WORDS; i++) begin : g_word
      logic [2:0] kind;
      assign kind = row_data[d][64*i+AZD_CW_KIND_LO+:3];
      assign eop_format[d][i] = row_data[d][64*i+AZD_CW_EOPF_LO+:4];
      assign burst_word[d][i] = row_valid[d] && !link_beat[d] && row_ctrl[d][i] &&
          (kind == AZD_CW_BURST || kind == AZD_CW_BURST_SOP);
      assign closing_word[d][i] = row_valid[d] && !link_beat[d] && row_ctrl[d][i] &&
          eop_format[d][i] != AZD_EOPF_NONE;
      assign eop_word[d][i] = closing_word[d][i] && eop_format[d][i][AZD_EOPF_EOP];
    end
  end

  // message burst opened right after a BurstMax burst closed
  int open_channel[2];
  int open_words[2];
  int closed_words[2];
  bit msg_behind_max[2];
  always @(posedge clk)
    for (int d = 0; d < 2; d++) begin
      msg_behind_max[d] = 0;
      if (row_valid[d] && !link_beat[d])
        for (int i = 0; i < AZD_BEAT_WORDS; i++)
        if (!row_ctrl[d][i]) open_words[d]++;
        else if (burst_word[d][i]) begin
          closed_words[d] = open_channel[d] >= 0 ? open_words[d] : 0;
          if (int'(row_data[d][64*i+AZD_CW_CHAN_LO+:AZD_CH_W]) == AZD_CH_MSG &&
              closed_words[d] == tb.dec_ab.burst_max_words)
            msg_behind_max[d] = 1;
          open_channel[d] = int'(row_data[d][64*i+AZD_CW_CHAN_LO+:AZD_CH_W]);
          open_words[d] = 0;
        end else begin
          open_channel[d] = -1;
          open_words[d] = 0;
        end
    end
  initial
    for (int d = 0; d < 2; d++) begin
      open_channel[d] = -1;
      open_words[d] = 0;
      closed_words[d] = 0;
      msg_behind_max[d] = 0;
    end

  // the iterations of a generate loop share one point of a cover property in this simulator,
  // so every point per position, lane, pool, type, counter or source is a covergroup bin
  covergroup cg_control_word with function sample (int index);
    coverpoint index {bins position[] = {[0 : AZD_BEAT_WORDS - 1]};}
  endgroup
  covergroup cg_eop_format with function sample (int index);
    coverpoint index {bins valid_bytes[] = {[0 : 7]};}
  endgroup
  covergroup cg_pool_xoff with function sample (int index);
    coverpoint index {bins side_pool[] = {[0 : 2 * AZD_SLICES - 1]};}
  endgroup
  covergroup cg_skip_added with function sample (int index);
    coverpoint index {bins lane[] = {[0 : LANES - 1]};}
  endgroup
  covergroup cg_skip_dropped with function sample (int index);
    coverpoint index {bins lane[] = {[0 : LANES - 1]};}
  endgroup
  covergroup cg_degrade with function sample (int index);
    coverpoint index {bins direction[] = {[0 : 1]};}
  endgroup
  covergroup cg_interrupt with function sample (int index);
    coverpoint index {bins source[] = {[0 : AZD_INT_SOURCES - 1]};}
  endgroup
  cg_control_word control_word_cov = new;
  cg_eop_format eop_format_cov = new;
  cg_pool_xoff pool_xoff_cov = new;
  cg_skip_added skip_added_cov = new;
  cg_skip_dropped skip_dropped_cov = new;
  cg_degrade degrade_cov = new;
  cg_interrupt interrupt_cov = new;

  // control words and bursts in a beat
  always @(posedge clk)
    for (int i = 0; i < AZD_BEAT_WORDS; i++)
    if ((row_valid[0] && !link_beat[0] && row_ctrl[0][i]) ||
        (row_valid[1] && !link_beat[1] && row_ctrl[1][i]))
      control_word_cov.sample(i);

  c_two_burst_words :
  cover property (@(posedge clk) $countones(burst_word[0]) >= 2 || $countones(burst_word[1]) >= 2);

  c_three_closes :
  cover property (@(posedge clk)
      $countones(closing_word[0]) >= 3 || $countones(closing_word[1]) >= 3);

  // a burst word followed at once by another control word carries a segment of no words
  c_zero_segment :
  cover property (@(posedge clk)
      (burst_word[0][AZD_BEAT_WORDS-2:0] & row_ctrl[0][AZD_BEAT_WORDS-1:1]) != '0 ||
      (burst_word[1][AZD_BEAT_WORDS-2:0] & row_ctrl[1][AZD_BEAT_WORDS-1:1]) != '0);

  // EOP_Format
  always @(posedge clk)
    for (int d = 0; d < 2; d++)
    for (int i = 0; i < AZD_BEAT_WORDS; i++)
    if (eop_word[d][i]) eop_format_cov.sample(int'(eop_format[d][i][2:0]));

  logic eop_error;
  always_comb begin
    eop_error = 0;
    for (int d = 0; d < 2; d++)
    for (int i = 0; i < AZD_BEAT_WORDS; i++)
    if (closing_word[d][i] && eop_format[d][i] == AZD_EOPF_ERR) eop_error = 1;
  end

  c_eop_error :
  cover property (@(posedge clk) eop_error);

  // pools, XOFF and XON
  for (genvar s = 0; s < 2; s++) begin : g_side
    always @(posedge clk)
      for (int p = 0; p < AZD_SLICES; p++)
      if (int'(tb.pool_used[s][p]) >= PoolXoff) pool_xoff_cov.sample(s * AZD_SLICES + p);
    logic [AZD_CHANNELS-1:0] xon, xon_last;
    assign xon = tb.sched_xon[s];
    always @(posedge clk) xon_last <= xon;
    c_xon_after_xoff :
    cover property (@(posedge clk) (xon & ~xon_last) != '0);
  end

  // the share limit: one packet channel of a slice advertised XOFF while another channel of the
  // same slice is XON, for longer than a calendar round takes in either build; the pool limits and
  // the calendar age act on every channel of a slice alike
  localparam int ShareLimitCycles = 400;
  for (genvar t = 0; t < 2; t++) begin : g_share
    int split_cycles;
    logic split;
    always_comb begin
      logic [1:0] any_on, any_off;
      any_on  = '0;
      any_off = '0;
      for (int c = 0; c < AZD_PKT_CHANNELS; c++)
      if (tb.sched_xon[t][c]) any_on[c%2] = 1;
      else any_off[c%2] = 1;
      split = (any_on & any_off) != '0;
    end
    initial split_cycles = 0;
    always @(posedge clk) split_cycles = split ? split_cycles + 1 : 0;
    c_share_limit :
    cover property (@(posedge clk) split_cycles == ShareLimitCycles);
  end

  // lanes: skew and skips
  always @(posedge clk)
    for (int l = 0; l < LANES; l++) begin
      if (tb.phy_ab.rt_inserted[l] > 0 || tb.phy_ba.rt_inserted[l] > 0) skip_added_cov.sample(l);
      if (tb.phy_ab.rt_deleted[l] > 0 || tb.phy_ba.rt_deleted[l] > 0) skip_dropped_cov.sample(l);
    end

  logic skew_zero, skew_max;
  always_comb begin
    skew_zero = tb.mon_rx_b.locked[0];
    skew_max  = 0;
    for (int l = 0; l < LANES; l++) begin
      if (tb.phy_ab.skew_blocks[l] != 0 || tb.phy_ba.skew_blocks[l] != 0) skew_zero = 0;
      if (tb.phy_ab.skew_blocks[l] == 32 || tb.phy_ba.skew_blocks[l] == 32) skew_max = 1;
    end
  end

  c_skew_zero :
  cover property (@(posedge clk) skew_zero);
  c_skew_32 :
  cover property (@(posedge clk) skew_max);

  // degrade and retrain, from the map and state each transmitter reports in its diagnostic words
  logic [1:0] map8, map8_last;
  logic [1:0] link_state[2];
  logic [AZD_EPOCH_W-1:0] epoch[2];
  logic epoch_valid[2];
  assign map8[0] = tb.mon_ab.map8;
  assign map8[1] = tb.mon_ba.map8;
  assign link_state[0] = tb.mon_ab.diag_fields[0][AZD_DIAG_STATE_HI-32:AZD_DIAG_STATE_LO-32];
  assign link_state[1] = tb.mon_ba.diag_fields[0][AZD_DIAG_STATE_HI-32:AZD_DIAG_STATE_LO-32];
  assign epoch[0] = tb.mon_ab.diag_fields[0][AZD_DIAG_EPOCH_HI-32:AZD_DIAG_EPOCH_LO-32];
  assign epoch[1] = tb.mon_ba.diag_fields[0][AZD_DIAG_EPOCH_HI-32:AZD_DIAG_EPOCH_LO-32];
  assign epoch_valid[0] = tb.mon_ab.diag_fields_valid[0];
  assign epoch_valid[1] = tb.mon_ba.diag_fields_valid[0];

  longint unsigned replay_cycle[2];
  logic [AZD_EPOCH_W-1:0] epoch_last[2];
  bit epoch_seen[2];
  bit epoch_wrap[2];
  initial
    for (int d = 0; d < 2; d++) begin
      replay_cycle[d] = 0;
      epoch_seen[d]   = 0;
      epoch_wrap[d]   = 0;
    end
  always @(posedge clk) map8_last <= map8;
  always @(posedge clk)
    for (int d = 0; d < 2; d++) begin
      if (link_beat[d] && link_type[d] == AZD_LTYPE_REPLAY_START) replay_cycle[d] = tb.cycle;
      epoch_wrap[d] = epoch_valid[d] && epoch_seen[d] && epoch_last[d] == '1 && epoch[d] == '0;
      if (epoch_valid[d]) begin
        epoch_last[d] = epoch[d];
        epoch_seen[d] = 1;
      end
    end

  always @(posedge clk)
    for (int d = 0; d < 2; d++) if (map8[d] && !map8_last[d]) degrade_cov.sample(d);

  c_retrain_degraded :
  cover property (@(posedge clk)
      (map8[0] && link_state[0] == AZD_LSTATE_RETRAIN) ||
      (map8[1] && link_state[1] == AZD_LSTATE_RETRAIN));
  c_epoch_wrap :
  cover property (@(posedge clk) epoch_wrap[0] || epoch_wrap[1]);

  if (!C2C) begin : g_d2d
    // link words, replay and sequence numbers
    covergroup cg_link_type with function sample (int index);
      coverpoint index {
        bins idle = {AZD_LTYPE_IDLE};
        bins retry_req = {AZD_LTYPE_RETRY_REQ};
        bins replay_start = {AZD_LTYPE_REPLAY_START};
        bins seq_sync = {AZD_LTYPE_SEQ_SYNC};
      }
    endgroup
    cg_link_type link_type_cov = new;
    always @(posedge clk)
      for (int d = 0; d < 2; d++) if (link_beat[d]) link_type_cov.sample(int'(link_type[d]));

    for (genvar d = 0; d < 2; d++) begin : g_dir
      logic replay_start;
      logic [AZD_SEQ_W-1:0] in_flight;
      assign replay_start = link_beat[d] && link_type[d] == AZD_LTYPE_REPLAY_START;
      assign in_flight = tb.tx_next[d] - tb.tx_acked[d];

      c_replay_mid_burst :
      cover property (@(posedge clk)
          replay_start && (d == 0 ? tb.dec_ab.burst_open : tb.dec_ba.burst_open));
      c_replay_window_full :
      cover property (@(posedge clk) replay_start && in_flight >= tb.unack_limit[d]);
      c_degrade_in_replay :
      cover property (@(posedge clk)
          map8[d] && !map8_last[d] && replay_cycle[d] != 0 &&
          tb.cycle - replay_cycle[d] < ReplayWindow);

      logic [AZD_SEQ_W-1:0] seq_last;
      bit seq_seen;
      bit seq_wrap;
      initial seq_seen = 0;
      always @(posedge clk) begin
        seq_wrap = tb.beat_numbered[d] && seq_seen && seq_last == '1 && tb.beat_seq[d] == '0;
        if (tb.beat_numbered[d]) begin
          seq_last = tb.beat_seq[d];
          seq_seen = 1;
        end
      end
      c_seq_wrap :
      cover property (@(posedge clk) seq_wrap);
    end

    // calendar chunk lost at a receiver: a control word flagged bad on the checked beat bus, while
    // the receiver counted the chunks of the round from its reset-calendar word
    covergroup cg_chunk_lost with function sample (int index);
      coverpoint index {bins chunk[] = {[0 : AZD_CAL_WORDS - 1]};}
    endgroup
    cg_chunk_lost chunk_lost_cov = new;
    logic checked_valid[2];
    logic [AZD_BEAT_W-1:0] checked_data[2];
    logic [AZD_BEAT_WORDS-1:0] checked_ctrl[2], checked_good[2], checked_bad[2];
    assign checked_valid[0] = tb.side_a.u_dut.u_core.pc_valid;
    assign checked_data[0] = tb.side_a.u_dut.u_core.pc_data;
    assign checked_ctrl[0] = tb.side_a.u_dut.u_core.pc_ctrl;
    assign checked_good[0] = tb.side_a.u_dut.u_core.pc_good;
    assign checked_bad[0] = tb.side_a.u_dut.u_core.pc_bad;
    assign checked_valid[1] = tb.side_b.u_dut.u_core.pc_valid;
    assign checked_data[1] = tb.side_b.u_dut.u_core.pc_data;
    assign checked_ctrl[1] = tb.side_b.u_dut.u_core.pc_ctrl;
    assign checked_good[1] = tb.side_b.u_dut.u_core.pc_good;
    assign checked_bad[1] = tb.side_b.u_dut.u_core.pc_bad;
    int chunk_next[2];
    initial chunk_next = '{-1, -1};
    always @(posedge clk)
      for (int r = 0; r < 2; r++)
      if (checked_valid[r])
        for (int i = 0; i < AZD_BEAT_WORDS; i++)
        if (checked_ctrl[r][i]) begin
          // chunk_next counts the good words of a round from 1, so 5 expects chunk 0 again
          if (checked_good[r][i]) begin
            if (checked_data[r][64*i+AZD_CW_RSTCAL]) chunk_next[r] = 1;
            else if (chunk_next[r] >= 1 && chunk_next[r] < AZD_CAL_WORDS) chunk_next[r]++;
            else chunk_next[r] = -1;
          end else if (checked_bad[r][i]) begin
            if (chunk_next[r] >= 1) chunk_lost_cov.sample(chunk_next[r] % AZD_CAL_WORDS);
            chunk_next[r] = -1;
          end
        end

    // stale REPLAY_START: it echoes a request id that the far receiver sent before its latest
    // SEQ_SYNC, which starts the interval of accepted ids after link-up and after every halt
    for (genvar d = 0; d < 2; d++) begin : g_stale
      longint unsigned request_index[256];
      bit request_seen[256];
      longint unsigned sent;
      longint unsigned sync_index;
      logic [7:0] id;
      assign id = row_data[1-d][AZD_CW_REQID_HI:AZD_CW_REQID_LO];
      logic [7:0] echoed;
      assign echoed = row_data[d][AZD_CW_REQID_HI:AZD_CW_REQID_LO];
      bit stale;
      initial begin
        sent = 0;
        sync_index = 0;
        foreach (request_seen[i]) request_seen[i] = 0;
      end
      always @(posedge clk) begin
        stale = 0;
        if (!tb.rst_n_a || !tb.rst_n_b) foreach (request_seen[i]) request_seen[i] = 0;
        if (link_beat[1-d] && (link_type[1-d] == AZD_LTYPE_RETRY_REQ ||
                               link_type[1-d] == AZD_LTYPE_SEQ_SYNC)) begin
          sent++;
          request_index[id] = sent;
          request_seen[id] = 1;
          if (link_type[1-d] == AZD_LTYPE_SEQ_SYNC) sync_index = sent;
        end
        if (link_beat[d] && link_type[d] == AZD_LTYPE_REPLAY_START && request_seen[echoed] &&
            request_index[echoed] < sync_index)
          stale = 1;
      end
      c_stale_replay_start :
      cover property (@(posedge clk) stale);
    end

    // AXI reads of 256 beats and 32 transactions outstanding at each requester
    for (genvar s = 0; s < 2; s++) begin : g_axi
      logic ar_take, aw_take, r_done, b_done, read_256;
      int outstanding;
      if (s == 0) begin : g_a
        assign ar_take = tb.side_a.s_arvalid && tb.side_a.s_arready;
        assign aw_take = tb.side_a.s_awvalid && tb.side_a.s_awready;
        assign r_done = tb.side_a.s_rvalid && tb.side_a.s_rready && tb.side_a.s_rlast;
        assign b_done = tb.side_a.s_bvalid && tb.side_a.s_bready;
        assign read_256 = ar_take && tb.side_a.s_arlen == 8'hFF;
      end else begin : g_b
        assign ar_take = tb.side_b.s_arvalid && tb.side_b.s_arready;
        assign aw_take = tb.side_b.s_awvalid && tb.side_b.s_awready;
        assign r_done = tb.side_b.s_rvalid && tb.side_b.s_rready && tb.side_b.s_rlast;
        assign b_done = tb.side_b.s_bvalid && tb.side_b.s_bready;
        assign read_256 = ar_take && tb.side_b.s_arlen == 8'hFF;
      end
      initial outstanding = 0;
      always @(posedge clk)
        if (s == 0 ? !tb.rst_n_a : !tb.rst_n_b) outstanding = 0;
        else outstanding += int'(ar_take) + int'(aw_take) - int'(r_done) - int'(b_done);

      // a request refused with fewer than 32 transactions outstanding, a write at any time and a
      // read while no write is open, so that only its reservation or a full table of 64 holds it
      logic aw_wait, ar_wait, side_reset;
      int writes_open;
      int since_reset;
      if (s == 0) begin : g_wait_a
        assign aw_wait = tb.side_a.s_awvalid && !tb.side_a.s_awready;
        assign ar_wait = tb.side_a.s_arvalid && !tb.side_a.s_arready;
        assign side_reset = !tb.rst_n_a;
      end else begin : g_wait_b
        assign aw_wait = tb.side_b.s_awvalid && !tb.side_b.s_awready;
        assign ar_wait = tb.side_b.s_arvalid && !tb.side_b.s_arready;
        assign side_reset = !tb.rst_n_b;
      end
      initial begin
        writes_open = 0;
        since_reset = 0;
      end
      always @(posedge clk)
        if (side_reset) begin
          writes_open = 0;
          since_reset = 0;
        end else begin
          writes_open += int'(aw_take) - int'(b_done);
          since_reset++;
        end
      c_reservation_wait :
      cover property (@(posedge clk)
          since_reset > 16 && outstanding < 32 && (aw_wait || (ar_wait && writes_open == 0)));

      c_read_256 :
      cover property (@(posedge clk) read_256);
      c_outstanding_32 :
      cover property (@(posedge clk) outstanding >= 32);
    end

    // doorbells
    for (genvar d = 0; d < 2; d++) begin : g_msg
      c_msg_behind_max :
      cover property (@(posedge clk) msg_behind_max[d]);
    end
  end

  // counters counting and interrupt sources firing, from the APB reads of either side
  logic apb_read[2];
  logic [AZD_APB_ADDR_W-1:0] apb_addr[2];
  logic [AZD_APB_DATA_W-1:0] apb_data[2];
  assign apb_read[0] = tb.side_a.psel && tb.side_a.penable && tb.side_a.pready && !tb.side_a.pwrite;
  assign apb_read[1] = tb.side_b.psel && tb.side_b.penable && tb.side_b.pready && !tb.side_b.pwrite;
  assign apb_addr[0] = tb.side_a.paddr;
  assign apb_addr[1] = tb.side_b.paddr;
  assign apb_data[0] = tb.side_a.prdata;
  assign apb_data[1] = tb.side_b.prdata;

  // POOL_GUARD must stay zero and each build leaves the counters of the other unused, so
  // those counters have no bin
  int counter_read[2];
  always_comb
    for (int s = 0; s < 2; s++) begin
      counter_read[s] = -1;
      for (int n = 0; n < AZD_COUNTERS; n++)
      if (apb_read[s] && apb_addr[s] == AZD_APB_ADDR_W'(AZD_REG_CNT_BASE + 4 * n) &&
          apb_data[s] != '0)
        counter_read[s] = n;
    end

  if (C2C) begin : g_c2c_counters
    covergroup cg_counting with function sample (int index);
      coverpoint index {
        bins crc24 = {AZD_CNT_CRC24};
        bins framing = {AZD_CNT_FRAMING};
        bins unknown = {AZD_CNT_UNKNOWN};
        bins retrain = {AZD_CNT_RETRAIN};
        bins block_lock_loss = {AZD_CNT_BLOCK_LOCK_LOSS};
        bins mf_lock_loss = {AZD_CNT_MF_LOCK_LOSS};
        bins scram_bad = {AZD_CNT_SCRAM_BAD};
        bins crc32 = {AZD_CNT_CRC32};
        bins align_loss = {AZD_CNT_ALIGN_LOSS};
        bins phy_lock_loss = {AZD_CNT_PHY_LOCK_LOSS};
        bins cal_timeout = {AZD_CNT_CAL_TIMEOUT};
        bins peer_reset = {AZD_CNT_PEER_RESET};
        bins degrade = {AZD_CNT_DEGRADE};
        bins oob_crc4 = {AZD_CNT_OOB_CRC4};
        bins skip_drop = {AZD_CNT_SKIP_DROP};
        bins rx_pkts = {AZD_CNT_RX_PKTS};
        bins tx_pkts = {AZD_CNT_TX_PKTS};
        bins err_pkts = {AZD_CNT_ERR_PKTS};
      }
    endgroup
    cg_counting counting_cov = new;
    always @(posedge clk)
      for (int s = 0; s < 2; s++) if (counter_read[s] >= 0) counting_cov.sample(counter_read[s]);
  end else begin : g_d2d_counters
    covergroup cg_counting with function sample (int index);
      coverpoint index {
        bins crc24 = {AZD_CNT_CRC24};
        bins framing = {AZD_CNT_FRAMING};
        bins unknown = {AZD_CNT_UNKNOWN};
        bins seq_gap = {AZD_CNT_SEQ_GAP};
        bins replay = {AZD_CNT_REPLAY};
        bins ack_timeout = {AZD_CNT_ACK_TIMEOUT};
        bins retrain = {AZD_CNT_RETRAIN};
        bins block_lock_loss = {AZD_CNT_BLOCK_LOCK_LOSS};
        bins mf_lock_loss = {AZD_CNT_MF_LOCK_LOSS};
        bins scram_bad = {AZD_CNT_SCRAM_BAD};
        bins crc32 = {AZD_CNT_CRC32};
        bins align_loss = {AZD_CNT_ALIGN_LOSS};
        bins phy_lock_loss = {AZD_CNT_PHY_LOCK_LOSS};
        bins cal_timeout = {AZD_CNT_CAL_TIMEOUT};
        bins peer_reset = {AZD_CNT_PEER_RESET};
        bins degrade = {AZD_CNT_DEGRADE};
        bins skip_drop = {AZD_CNT_SKIP_DROP};
        bins rx_pkts = {AZD_CNT_RX_PKTS};
        bins tx_pkts = {AZD_CNT_TX_PKTS};
        bins err_pkts = {AZD_CNT_ERR_PKTS};
      }
    endgroup
    cg_counting counting_cov = new;
    always @(posedge clk)
      for (int s = 0; s < 2; s++) if (counter_read[s] >= 0) counting_cov.sample(counter_read[s]);
  end

  always @(posedge clk)
    for (int s = 0; s < 2; s++)
    for (int n = 0; n < AZD_INT_SOURCES; n++)
    if (apb_read[s] && apb_addr[s] == AZD_APB_ADDR_W'(AZD_REG_INT_STATUS) && apb_data[s][n])
      interrupt_cov.sample(n);

endmodule

bind tb azd_tb_cover #(
    .BUILD(BUILD),
    .LANES(Lanes)
) u_cover ();
