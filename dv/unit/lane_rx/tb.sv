// Lane transmitter, a block-level channel and the lane receiver. The channel
// finds the transmit block boundaries from the sync word, then slips the
// stream by a random number of bits, adds and drops skip words and flips
// chosen bits. The scoreboard expects every payload word sent, in order, with
// exactly the damage the channel did to it.
module tb;
  localparam int Lane = 6;
  localparam logic [63:0] SYNC_WORD = {6'b011110, 58'h2F6_A35C_D4E1_9B07};
  localparam logic [63:0] SKIP_WORD = {6'b000111, 58'h21E_1E1E_1E1E_1E1E};
  localparam logic [57:0] SEED = 58'h0DE_AD5E_ED12_3457 ^ (58'(Lane) << 50);
  localparam int PrefillBlocks = 120;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  int unsigned seed = 1;
  int unsigned run_cycles = 40000;
  int unsigned requested_len = 64;
  string test_name = "basic";
  int len;
  int payload_per_mf;

  // test knobs
  bit knob_acq_errors = 0;
  bit knob_hdr15 = 0;
  bit knob_hdr16 = 0;
  bit knob_bit_errors = 0;
  bit knob_skips = 0;
  bit knob_scr = 0;
  bit knob_sync = 0;
  bit knob_r12 = 0;
  bit knob_phy = 0;
  bit knob_ghost = 0;
  bit knob_skip_bits = 0;
  bit knob_rx_reset = 0;
  bit knob_flood = 0;
  bit knob_skip_only = 0;
  bit knob_slip = 0;
  bit knob_relock = 0;
  bit knob_framing = 0;
  bit knob_far = 0;
  int slip_bits = 0;
  int flood_hits[$];
  int expect_flood_loss_mf = -1;

  // duts

  logic [13:0] mf_len;
  logic [63:0] map_word;
  logic map_ctrl;
  logic [25:0] diag_fields;
  logic take_nxt;
  logic mf_start_nxt;
  logic [8:0] disparity;
  logic [63:0] tx_data;
  logic [63:0] rx_data;
  logic rx_lock;
  logic relock = 0;

  logic lrx_valid;
  logic [63:0] lrx_word;
  logic lrx_ctrl;
  logic lrx_bad;
  logic lrx_sync;
  logic lrx_blk_lock;
  logic lrx_mf_lock;
  logic lrx_scr_bad;
  logic lrx_diag_valid;
  logic [25:0] lrx_diag_fields;
  logic ev_blk_loss, ev_mf_loss, ev_scr_bad, ev_crc32, ev_skip, ev_phy_loss, ev_framing;

  azd_lane_tx #(
      .LANE(Lane)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .reg_mf_len(mf_len),
      .lm_diag_fields(diag_fields),
      .map_lane_word(map_word),
      .map_lane_ctrl(map_ctrl),
      .ltx_take_nxt(take_nxt),
      .ltx_mf_start_nxt(mf_start_nxt),
      .ltx_disparity(disparity),
      .phy_tx_data(tx_data)
  );

  logic rx_rst_n;
  logic rx_only_rst_n = 1;
  assign rx_rst_n = rst_n && rx_only_rst_n;

  azd_lane_rx #(
      .LANE(Lane)
  ) u_rx (
      .clk(clk),
      .rst_n(rx_rst_n),
      .reg_mf_len(mf_len),
      .phy_rx_data(rx_data),
      .phy_rx_lock(rx_lock),
      .lm_relock(relock),
      .lrx_valid(lrx_valid),
      .lrx_word(lrx_word),
      .lrx_ctrl(lrx_ctrl),
      .lrx_bad(lrx_bad),
      .lrx_sync(lrx_sync),
      .lrx_blk_lock(lrx_blk_lock),
      .lrx_mf_lock(lrx_mf_lock),
      .lrx_scr_bad(lrx_scr_bad),
      .lrx_diag_valid(lrx_diag_valid),
      .lrx_diag_fields(lrx_diag_fields),
      .lrx_ev_blk_loss(ev_blk_loss),
      .lrx_ev_mf_loss(ev_mf_loss),
      .lrx_ev_scr_bad(ev_scr_bad),
      .lrx_ev_crc32(ev_crc32),
      .lrx_ev_skip(ev_skip),
      .lrx_ev_phy_loss(ev_phy_loss),
      .lrx_ev_framing(ev_framing)
  );

  int errors = 0;
  task automatic fail(input string what);
    errors++;
    $display("%0t: %s", $time, what);
    if (errors > 10) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // bit-serial scrambler: keystream of the next 64 bits, and the state after them
  function automatic logic [63:0] keystream(input logic [57:0] state);
    logic [63:0] ks;
    for (int i = 0; i < 64; i++) begin
      ks[63-i] = state[57] ^ state[38];
      state = {state[56:0], ks[63-i]};
    end
    return ks;
  endfunction

  function automatic logic [57:0] scr_advance(input logic [57:0] state);
    for (int i = 0; i < 64; i++) state = {state[56:0], state[57] ^ state[38]};
    return state;
  endfunction

  // payload driver

  typedef struct {
    logic [63:0] word;
    logic ctrl;
  } payload_t;

  payload_t sent[$];
  logic [25:0] fields_sent[$];
  int payload_count = 0;
  logic [57:0] drv_scr;
  int r12_idle[$];  // payload indices carrying an idle word with EOP_Format 111x
  int r12_far[$];  // payload indices that scramble to two bits off the skip word
  int r12_data[$];  // data words that scramble to the skip word itself

  always @(posedge clk) begin
    if (!rst_n) begin
      map_word <= '0;
      map_ctrl <= 1'b0;
      diag_fields <= '0;
      drv_scr = SEED;
      payload_count = 0;
    end else begin
      if (take_nxt) begin
        payload_t p;
        logic [63:0] key;
        key = keystream(drv_scr);
        drv_scr = scr_advance(drv_scr);
        p.word = {$urandom, $urandom};
        p.ctrl = 1'($urandom_range(0, 1));
        if (knob_r12 && payload_count % 97 == 40) begin
          p.word = {3'b100, 4'b1110, 57'({$urandom, $urandom})};
          p.ctrl = 1'b1;
          r12_idle.push_back(payload_count);
        end else if (knob_r12 && payload_count % 97 == 70) begin
          int first;
          int second;
          first  = $urandom_range(0, 63);
          second = (first + $urandom_range(1, 63)) % 64;
          p.word = key ^ SKIP_WORD ^ (64'h1 << first) ^ (64'h1 << second);
          p.ctrl = 1'b1;
          r12_far.push_back(payload_count);
        end else if (knob_r12 && payload_count % 97 == 85) begin
          p.word = key ^ SKIP_WORD;
          p.ctrl = 1'b0;
          r12_data.push_back(payload_count);
        end
        payload_count++;
        if (payload_count % payload_per_mf == 0) drv_scr = scr_advance(drv_scr);
        map_word <= p.word;
        map_ctrl <= p.ctrl;
        sent.push_back(p);
      end else begin
        map_word <= {$urandom, $urandom};
        map_ctrl <= 1'($urandom_range(0, 1));
      end
      if (mf_start_nxt) begin
        logic [25:0] f;
        f = 26'($urandom);
        diag_fields <= f;
        fields_sent.push_back(f);
      end
    end
  end

  // channel: transmit blocks, damage, serialization with a bit offset

  bit tx_stream[$];
  bit ch_aligned = 0;
  int ch_pos = 0;
  int ch_payload = -1;
  int ch_mf = 0;
  longint unsigned ch_block = 0;
  bit out_bits[$];
  bit ch_started = 0;
  int extra_skips = 0;

  // damage bookkeeping, by payload index and by metaframe
  logic [63:0] exp_mask[int];
  bit exp_invert[int];
  logic [1:0] exp_frm[int];
  bit mf_damaged[int];
  bit mf_excused[int];  // lock may drop or data may be garbage in this metaframe

  // header error scheduling
  int hdr_budget = 0;
  int hdr_spacing = 0;
  int hdr_gap = 0;
  int hdr_pitch = 3;
  int max_extra = 0;
  int hdr_errors = 0;
  int bit_errors = 0;
  int skips_added = 0;
  int skips_dropped = 0;
  int near_skips = 0;
  int kept_skips = 0;
  int skip_bit_next = 0;
  int skip_bit_hits[67];
  int hdr16_done = 0;
  int acq_count = 0;
  int framing_sent = 0;
  int framing_expected = 0;

  // scrambler-state corruption plan: metaframes to hit
  int scr_hits[$];
  int sync_hits[$];
  int ghost_mfs[$];
  bit mf_skip_kept[int];  // the skip word of this metaframe is damaged and must not be removed
  bit mf_crc_fail[int];  // an extra word in this metaframe must make its crc32 check fail
  int ghost_insert[int];  // metaframe: position after which a damaged skip word is added
  int expect_scr_bad_mf = -1;
  int expect_sync_loss_mf = -1;

  // scrambler-state distance plan and model
  localparam int FarArmMf = 20;
  localparam int FarFirstMf = 30;
  localparam int FarSpacing = 4;
  logic [57:0] far_damage[int];
  int far_near_running[int];
  bit far_bad_expected[int];
  bit far_bad_after[int];
  int far_bad_checked = 0;
  int far_order[$];
  int far_last_mf = 0;
  logic [57:0] far_true;
  logic [57:0] far_running;
  int far_misses = 0;
  bit far_bad = 0;
  int far_applied = 0;
  int far_near = 0;
  int far_loads = 0;
  int far_reloads = 0;
  int far_bad_loads = 0;
  int far_upper = 0;
  int far_near4_hits[58];
  int far_load5_hits[58];

  function automatic void push_block(input logic [66:0] b);
    for (int i = 66; i >= 0; i--) out_bits.push_back(b[i]);
  endfunction

  // exactly count bits, taken in turn from a shuffled order of all 58
  function automatic logic [57:0] far_mask(input int count);
    logic [57:0] mask = '0;
    int ones = 0;
    int index;
    while (ones < count) begin
      if (far_order.size() == 0) begin
        for (int i = 0; i < 58; i++) far_order.push_back(i);
        far_order.shuffle();
      end
      index = far_order.pop_front();
      if (!mask[index]) begin
        mask[index] = 1'b1;
        ones++;
      end
    end
    return mask;
  endfunction

  // damage and load rule
  task automatic far_state_word(inout logic [66:0] b);
    logic [57:0] plain;
    logic [57:0] damage;
    logic [57:0] word;
    int distance;
    bit loaded;
    plain = b[66] ? ~b[57:0] : b[57:0];
    if (ch_mf == 0) far_true = SEED;
    if (plain != far_true)
      fail($sformatf("metaframe %0d: state word %h sent, model %h", ch_mf, plain, far_true));
    if (ch_mf < FarArmMf) begin
      far_running = far_true;
      return;
    end
    if (ch_mf == FarArmMf && !lrx_mf_lock)
      fail("not metaframe-locked before the first damaged state word");

    damage = far_damage.exists(ch_mf) ? far_damage[ch_mf] : '0;
    if (far_near_running.exists(ch_mf))
      damage = far_true ^ far_running ^ far_mask(far_near_running[ch_mf]);
    b[57:0] ^= damage;
    word = far_true ^ damage;
    distance = $countones(word ^ far_running);
    loaded = 0;
    if (damage != 0) begin
      far_applied++;
      mf_damaged[ch_mf] = 1;
    end

    if (distance == 0) begin
      far_misses = 0;
      far_bad = 0;
    end else begin
      if (far_bad || distance > 4) begin
        loaded = 1;
        far_running = word;
        if (damage == 0) far_reloads++;
        else if (distance > 4) far_loads++;
        else far_bad_loads++;
      end else far_near++;
      far_misses++;
      if (far_misses >= 3 && !far_bad) begin
        far_bad = 1;
        far_bad_expected[ch_mf] = 1;
      end
    end
    far_bad_after[ch_mf] = far_bad;

    // coverage of the threshold, by bit
    for (int i = 0; i < 58; i++) begin
      if (damage[i] && distance == 4 && !loaded) far_near4_hits[i]++;
      if (damage[i] && distance == 5 && loaded) far_load5_hits[i]++;
    end
    if (damage == (58'h3 << 56) && distance == 2 && !loaded) far_upper++;
  endtask

  function automatic logic [66:0] skip_block();
    return {1'b0, 2'b10, SKIP_WORD};
  endfunction

  function automatic bit in_list(input int list[$], input int value);
    foreach (list[i]) if (list[i] == value) return 1;
    return 0;
  endfunction

  // two or three payload bits, the inversion bit or a framing bit and a
  // payload bit, or both framing bits, in turn: two bits or more off both
  // skip blocks
  function automatic logic [66:0] kept_skip(input logic [66:0] b);
    int first;
    first = $urandom_range(0, 63);
    case (kept_skips % 6)
      0: begin
        b[first] ^= 1;
        b[(first+$urandom_range(1, 63))%64] ^= 1;
      end
      1: begin
        b[first] ^= 1;
        b[(first+1)%64] ^= 1;
        b[(first+2)%64] ^= 1;
      end
      2: begin
        b[66] ^= 1;
        b[first] ^= 1;
      end
      3: begin
        b[65] ^= 1;
        b[first] ^= 1;
      end
      4: begin
        b[64] ^= 1;
        b[first] ^= 1;
      end
      default: b[65:64] ^= 2'b11;
    endcase
    kept_skips++;
    return b;
  endfunction

  task automatic channel_block(input logic [66:0] b);
    bit is_payload;
    bit drop;
    is_payload = ch_pos >= 3 && ch_pos < len - 1;
    drop = 0;
    if (is_payload) ch_payload++;
    ch_block++;

    // header errors while acquiring: one in every 60 blocks
    if (knob_acq_errors && ch_block < 60 * 100 && ch_block % 60 == 7) begin
      b[64] ^= 1;
      acq_count++;
      if (is_payload) exp_frm[ch_payload] = b[65:64];
      if (!is_payload) mf_excused[ch_mf] = 1;
    end

    // bursts of header errors on payload blocks once locked
    // none close to the end of the run, so that every one sent is received
    if ((knob_hdr15 || knob_hdr16) && is_payload && u_rx.lrx_mf_lock &&
        $time < 2 * (run_cycles - 1000)) begin
      if (hdr_budget == 0 && hdr_gap == 0) begin
        hdr_budget = (knob_hdr16 && hdr16_done == 0 && ch_mf > 40) ? 16 : 15;
        if (hdr_budget == 16) hdr16_done = 1;
        hdr_spacing = 0;
        hdr_pitch   = hdr_budget == 16 ? 2 : 3;
      end
      if (hdr_budget > 0) begin
        if (hdr_spacing == 0) begin
          b[65] ^= 1;
          exp_frm[ch_payload] = b[65:64];
          hdr_errors++;
          hdr_budget--;
          hdr_spacing = hdr_pitch;
          if (hdr_budget == 0) hdr_gap = 70;
        end else hdr_spacing--;
      end else if (hdr_gap > 0) hdr_gap--;
    end

    // framing bits 00 or 11 on a locked lane, on each kind of block in turn: sync,
    // scrambler state, skip with only its framing damaged (removed as a skip, so not counted),
    // skip with a payload bit damaged too (kept), payload, diagnostic, and sync with diagnostic
    if (knob_framing && u_rx.lrx_mf_lock && ch_mf >= 40 && ch_mf < 82 && ch_mf % 2 == 0) begin
      int kind;
      bit hit;
      kind = (ch_mf - 40) / 2 % 7;
      case (kind)
        0: hit = ch_pos == 0;
        1: hit = ch_pos == 1;
        2, 3: hit = ch_pos == 2;
        4: hit = ch_pos == 3 + ch_mf % (len - 4);
        5: hit = ch_pos == len - 1;
        default: hit = ch_pos == 0 || ch_pos == len - 1;
      endcase
      if (hit) begin
        b[65:64] = framing_sent % 2 ? 2'b11 : 2'b00;
        framing_sent++;
        if (kind != 2) framing_expected++;
        if (kind == 3) begin
          b[$urandom_range(0, 63)] ^= 1;
          mf_damaged[ch_mf]   = 1;
          mf_crc_fail[ch_mf]  = 1;
          mf_skip_kept[ch_mf] = 1;
        end
        mf_excused[ch_mf] = 1;
      end
    end

    // single bit errors in payload blocks
    if (knob_bit_errors && is_payload && $urandom_range(0, 199) == 0) begin
      int bit_index;
      bit_index = $urandom_range(0, 66);
      b[bit_index] ^= 1;
      bit_errors++;
      if (bit_index < 64) begin
        exp_mask[ch_payload] = 64'h1 << bit_index;
        mf_damaged[ch_mf] = 1;
      end else if (bit_index == 66) begin
        exp_invert[ch_payload] = 1;
        mf_damaged[ch_mf] = 1;
      end else exp_frm[ch_payload] = b[65:64];
    end

    // R12: flip wire bit 63 of the idle word, its type bits become the skip code
    if (knob_r12 && is_payload && in_list(r12_idle, ch_payload)) begin
      b[63] ^= 1;
      exp_mask[ch_payload] = 64'h8000_0000_0000_0000;
      mf_damaged[ch_mf] = 1;
    end

    // scrambler-state word damage: one body bit
    if (knob_scr && ch_pos == 1 && in_list(scr_hits, ch_mf)) begin
      b[$urandom_range(0, 57)] ^= 1;
      mf_damaged[ch_mf] = 1;
    end

    // scrambler-state distance cases, and the keystream they leave the receiver with
    if (knob_far && ch_pos == 1) far_state_word(b);
    if (knob_far && ch_pos >= 3) begin
      logic [63:0] wrong;
      wrong = keystream(far_true) ^ keystream(far_running);
      if (wrong != 0) begin
        mf_damaged[ch_mf] = 1;
        if (is_payload) exp_mask[ch_payload] = wrong;
      end
      far_true = scr_advance(far_true);
      far_running = scr_advance(far_running);
    end

    // sync word damage
    if (knob_sync && ch_pos == 0 && in_list(sync_hits, ch_mf)) begin
      b[$urandom_range(0, 63)] ^= 1;
      mf_damaged[ch_mf] = 1;
    end

    // skip words with one bit wrong are removed, every bit of the block in turn
    if (knob_skip_bits && ch_pos == 2 && u_rx.lrx_mf_lock && ch_mf % 8 != 5) begin
      b[skip_bit_next] ^= 1;
      skip_bit_hits[skip_bit_next]++;
      skip_bit_next = (skip_bit_next + 1) % 67;
      near_skips++;
    end

    // the transmitted skip word damaged so that it stays in the stream
    if (ch_pos == 2 && ((knob_skip_bits && u_rx.lrx_mf_lock && ch_mf % 8 == 5) ||
                        (knob_ghost && in_list(
            ghost_mfs, ch_mf
        )))) begin
      b = kept_skip(b);
      mf_excused[ch_mf] = 1;
      mf_damaged[ch_mf] = 1;
      mf_crc_fail[ch_mf] = 1;
      mf_skip_kept[ch_mf] = 1;
    end

    // a stretch of nothing but skip words, as from a retimer with no input
    if (knob_skip_only && (ch_mf == 40 || ch_mf == 41)) begin
      b = skip_block();
      mf_excused[ch_mf] = 1;
    end

    // skip words: drop the transmitted one now and then, add up to three,
    // steering the channel backlog like a retimer would
    if (ch_pos == 0) begin
      extra_skips = 0;
      max_extra   = out_bits.size() > (PrefillBlocks + 10) * 67 ? 0 : $urandom_range(0, 3);
    end
    if (knob_skips && ch_pos == 2 && out_bits.size() > (PrefillBlocks - 10) * 67 && $urandom_range(
            0, 2
        ) == 0)
      drop = 1;
    if (drop) skips_dropped++;
    if (!drop) push_block(b);

    // an added skip word damaged so that it stays in the stream; after the
    // diagnostic word it costs nothing, elsewhere the rest of its metaframe
    if (knob_ghost && ghost_insert.exists(ch_mf) && ch_pos == ghost_insert[ch_mf]) begin
      push_block(kept_skip(skip_block()));
      if (ch_pos != len - 1) begin
        mf_excused[ch_mf]  = 1;
        mf_damaged[ch_mf]  = 1;
        mf_crc_fail[ch_mf] = 1;
      end
    end
    if (knob_flood && ch_pos == 5 && in_list(flood_hits, ch_mf)) begin
      repeat (6) push_block(skip_block());
      skips_added += 6;
    end
    if (knob_skips && extra_skips < max_extra && $urandom_range(0, len / 4) == 0) begin
      push_block(skip_block());
      skips_added++;
      extra_skips++;
    end

    if (ch_pos == len - 1) begin
      ch_pos = 0;
      ch_mf++;
    end else ch_pos++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 63; i >= 0; i--) tx_stream.push_back(tx_data[i]);
      while (!ch_aligned && tx_stream.size() >= 67) begin
        logic [66:0] b;
        logic [63:0] w;
        for (int i = 0; i < 67; i++) b[66-i] = tx_stream[i];
        w = b[66] ? ~b[63:0] : b[63:0];
        if (b[65:64] == 2'b10 && w == SYNC_WORD) ch_aligned = 1;
        else void'(tx_stream.pop_front());
      end
      while (ch_aligned && tx_stream.size() >= 67) begin
        logic [66:0] b;
        for (int i = 0; i < 67; i++) b[66-i] = tx_stream.pop_front();
        channel_block(b);
      end
    end
  end

  // receiver input: random bits until the prefill is there, then the stream
  int offset_bits;
  always @(posedge clk) begin
    logic [63:0] w;
    if (!ch_started && out_bits.size() >= PrefillBlocks * 67) begin
      ch_started = 1;
      for (int i = 0; i < offset_bits; i++) out_bits.push_front(1'($urandom));
    end
    if (ch_started) begin
      // a slipped stream: bits lost on the way
      if (slip_bits > 0) begin
        repeat (slip_bits) void'(out_bits.pop_front());
        slip_bits = 0;
      end
      if (out_bits.size() < 64) $fatal(1, "TEST FAILED: channel ran dry");
      for (int i = 63; i >= 0; i--) w[i] = out_bits.pop_front();
    end else w = {$urandom, $urandom};
    rx_data <= w;
  end

  // scoreboard

  int next_index = -1;  // index of the next payload word expected
  int delivered = 0;
  int sessions = 0;
  int diag_good = 0;
  int crc_events = 0;
  int blk_losses = 0;
  int mf_losses = 0;
  int scr_bad_events = 0;
  int skip_events = 0;
  int skips_in_mf = 0;
  bit skip_count_on = 0;
  int skip_mf_checked = 0;
  int phy_events = 0;
  int framing_events = 0;
  bit after_sync = 0;
  int diag_checked = 0;
  int mf_expected;
  typedef struct {
    bit good;
    logic [25:0] fields;
  } diag_result_t;
  diag_result_t diag_results[$];
  int closing_mf[$];
  int last_mf = -1;
  bit resync = 1;
  longint unsigned cycle = 0;
  longint unsigned blk_lock_cycle = 0;

  function automatic payload_t expected(input int index);
    payload_t p = sent[index];
    if (exp_mask.exists(index)) p.word ^= exp_mask[index];
    if (exp_invert.exists(index)) p.word = ~p.word;
    return p;
  endfunction

  function automatic logic [1:0] expected_frm(input int index);
    if (exp_frm.exists(index)) return exp_frm[index];
    return sent[index].ctrl ? 2'b10 : 2'b01;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (ev_blk_loss) blk_losses++;
      if (ev_mf_loss) begin
        mf_losses++;
        resync = 1;
      end
      if (ev_scr_bad) scr_bad_events++;
      if (ev_skip) skip_events++;
      if (ev_skip && !(lrx_valid && lrx_sync)) skips_in_mf++;
      if (ev_phy_loss) phy_events++;
      if (ev_framing) framing_events++;
      if (!lrx_mf_lock) resync = 1;
      if (resync) skip_count_on = 0;
      if (lrx_blk_lock && blk_lock_cycle == 0) blk_lock_cycle = cycle;

      if (resync) begin
        closing_mf.delete();
        diag_results.delete();
      end

      if (lrx_valid && lrx_sync) begin
        if (!resync && next_index % payload_per_mf != 0 && !mf_excused.exists(last_mf))
          fail($sformatf("sync before payload word %0d", next_index));
        if (!resync) closing_mf.push_back(next_index / payload_per_mf - 1);
        // one removed skip word per metaframe, none where a damaged one was kept
        if ((knob_skip_bits || knob_ghost) && skip_count_on && !resync) begin
          int mf;
          int expect_skips;
          mf = next_index / payload_per_mf - 1;
          expect_skips = mf_skip_kept.exists(mf) ? 0 : 1;
          if (skips_in_mf + int'(ev_skip) != expect_skips)
            fail($sformatf(
                 "metaframe %0d: %0d skip words removed, expected %0d",
                 mf,
                 skips_in_mf + int'(ev_skip),
                 expect_skips
                 ));
          skip_mf_checked++;
        end
        skips_in_mf = 0;
        skip_count_on = 1;
        after_sync = 1;
      end else if (lrx_valid) begin
        if (resync) begin
          // first word of a lock session: find it among the words sent
          int found;
          found = -1;
          for (int i = next_index < 0 ? 0 : next_index; i < sent.size() && found < 0; i++)
          if (expected(i).word == lrx_word) found = i;
          if (found < 0) begin
            if (!mf_excused.exists(last_mf + 1)) fail("first word of a session not found");
          end else begin
            next_index = found;
            resync = 0;
            sessions++;
            if (after_sync && found % payload_per_mf != 0)
              fail($sformatf("session starts at word %0d after a sync", found));
          end
        end
        if (!resync) begin
          payload_t p;
          logic [1:0] frm;
          int mf;
          p   = expected(next_index);
          frm = expected_frm(next_index);
          mf  = next_index / payload_per_mf;
          if (!mf_excused.exists(mf)) begin
            if (lrx_word != p.word)
              fail($sformatf(
                   "word %0d: %h, expected %h (sent %0d, channel payload %0d)",
                   next_index,
                   lrx_word,
                   p.word,
                   sent.size(),
                   ch_payload
                   ));
            if (lrx_ctrl != (frm == 2'b10) || lrx_bad != (frm == 2'b00 || frm == 2'b11))
              fail($sformatf(
                   "word %0d: ctrl %0b bad %0b, framing %b", next_index, lrx_ctrl, lrx_bad, frm));
            delivered++;
            if (knob_far && next_index % payload_per_mf == 0 && far_bad_after.exists(mf)) begin
              if (lrx_scr_bad != far_bad_after[mf])
                fail($sformatf(
                     "metaframe %0d: bad scrambler state %0b, expected %0b",
                     mf,
                     lrx_scr_bad,
                     far_bad_after[mf]
                     ));
              far_bad_checked++;
            end
          end
          last_mf = mf;
          next_index++;
        end
        after_sync = 0;
      end

      // diagnostic results pair with the syncs that close their metaframes
      if (lrx_diag_valid || ev_crc32) begin
        diag_result_t r;
        r.good   = lrx_diag_valid;
        r.fields = lrx_diag_fields;
        if (!resync) diag_results.push_back(r);
        if (lrx_diag_valid) diag_good++;
        if (ev_crc32) crc_events++;
      end
      while (closing_mf.size() > 0 && diag_results.size() > 0) begin
        diag_result_t r;
        int mf;
        r  = diag_results.pop_front();
        mf = closing_mf.pop_front();
        diag_checked++;
        if (mf_crc_fail.exists(mf) && r.good)
          fail($sformatf("metaframe %0d: damaged skip word removed, crc32 passed", mf));
        if (!mf_excused.exists(mf)) begin
          if (r.good && mf_damaged.exists(mf))
            fail($sformatf("metaframe %0d damaged but its crc32 passed", mf));
          if (!r.good && !mf_damaged.exists(mf)) fail($sformatf("metaframe %0d crc32 failed", mf));
          if (r.good && r.fields != fields_sent[mf])
            fail($sformatf(
                 "metaframe %0d diagnostic fields %h, expected %h", mf, r.fields, fields_sent[mf]));
        end
      end
      if (closing_mf.size() > 2 || diag_results.size() > 2)
        fail("syncs and diagnostic results out of step");
    end
  end

  // relock: block lock must fall at once and both locks come back from scratch
  int relocks = 0;
  int relocks_done = 0;
  longint unsigned relock_clock = 0;
  longint unsigned relock_at = 0;
  bit relock_wait_blk = 0;
  bit relock_wait_mf = 0;
  bit relock_seen_low = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      relock_clock++;
      if (relock) begin
        relocks++;
        relock_at = relock_clock;
        relock_wait_blk = 1;
        relock_wait_mf = 1;
        relock_seen_low = 0;
      end else begin
        if (relock_wait_blk && !lrx_blk_lock) relock_seen_low = 1;
        if (relock_wait_blk && !relock_seen_low && relock_clock - relock_at > 4)
          fail("block lock kept after a relock");
        if (relock_wait_blk && relock_seen_low && lrx_blk_lock) begin
          relock_wait_blk = 0;
          if (relock_clock - relock_at < 64)
            fail($sformatf("block lock back %0d cycles after a relock", relock_clock - relock_at));
        end
        if (relock_wait_mf && relock_seen_low && lrx_mf_lock) begin
          relock_wait_mf = 0;
          relocks_done++;
          if (relock_clock - relock_at < 3 * (len - 1))
            fail($sformatf("metaframe lock %0d cycles after a relock", relock_clock - relock_at));
        end
      end
    end
  end

  // test control

  task automatic expect_true(input bit condition, input string what);
    if (!condition) fail(what);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("mflen=%d", requested_len));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    mf_len = 14'(requested_len);
    len = requested_len;
    payload_per_mf = len - 4;
    offset_bits = $urandom_range(0, 200);
    rx_lock = 1;
    case (test_name)
      "basic": ;
      "acquire": knob_acq_errors = 1;
      "hyst15": knob_hdr15 = 1;
      "hyst16": begin
        knob_hdr15 = 1;
        knob_hdr16 = 1;
      end
      "bits": knob_bit_errors = 1;
      "skips": knob_skips = 1;
      "scrambler": begin
        knob_scr = 1;
        // two in a row, then three in a row
        scr_hits = '{30, 31, 50, 51, 52};
        expect_scr_bad_mf = 52;
      end
      "scramblerfar": begin
        logic [57:0] singles[$];
        int mf;
        knob_far = 1;

        // single words: every bit four off and five off, random counts, the top group alone
        repeat (15) singles.push_back(far_mask(4));
        far_order.delete();
        repeat (12) singles.push_back(far_mask(5));
        repeat (8) begin
          far_order.delete();
          singles.push_back(far_mask($urandom_range(6, 58)));
        end
        singles.push_back(58'h3 << 56);
        singles.shuffle();
        mf = FarFirstMf;
        foreach (singles[i]) begin
          far_damage[mf] = singles[i];
          mf += FarSpacing;
        end

        // mismatch count: near then far, far then near, then near words into bad
        // state, where a word near the running state is loaded too
        far_damage[mf]   = far_mask(4);
        far_damage[mf+1] = far_mask(5);
        mf += 6;
        far_order.delete();
        far_damage[mf]   = far_mask($urandom_range(6, 58));
        far_damage[mf+2] = far_mask(4);
        mf += 6;
        for (int i = 0; i < 4; i++) far_damage[mf+i] = far_mask(4);
        far_near_running[mf+4] = $urandom_range(1, 4);
        far_last_mf = mf + 6;
      end
      "sync": begin
        knob_sync = 1;
        // three misses keep the lock, four lose it
        sync_hits = '{30, 31, 32, 60, 61, 62, 63};
        expect_sync_loss_mf = 63;
      end
      "r12": knob_r12 = 1;
      "phy": knob_phy = 1;
      "ghost": begin
        knob_ghost = 1;
        ghost_mfs = '{40, 50, 60, 70, 80};
        ghost_insert[90] = len - 1;
        ghost_insert[100] = 0;
        ghost_insert[110] = 1;
        ghost_insert[120] = len - 2;
        ghost_insert[130] = $urandom_range(3, len - 3);
        ghost_insert[140] = len - 1;
        ghost_insert[150] = 0;
        ghost_insert[160] = len - 1;
        ghost_insert[170] = len - 1;
      end
      "skipbits": knob_skip_bits = 1;
      "rxreset": knob_rx_reset = 1;
      "skiponly": knob_skip_only = 1;
      "slip": knob_slip = 1;
      "relock": knob_relock = 1;
      "framing": knob_framing = 1;
      "flood": begin
        // more than four skip words in a metaframe count as a miss
        knob_flood = 1;
        flood_hits = '{30, 31, 32, 50, 51, 52, 53};
        expect_flood_loss_mf = 53;
      end
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    $display("test %s seed %0d length %0d offset %0d", test_name, seed, len, offset_bits);

    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1;

    if (knob_slip) begin
      wait (lrx_mf_lock);
      repeat (3000) @(posedge clk);
      mf_excused[ch_mf] = 1;
      mf_excused[ch_mf-1] = 1;
      mf_excused[ch_mf-2] = 1;
      mf_excused[ch_mf-3] = 1;
      slip_bits = $urandom_range(1, 66);
    end

    if (knob_phy) begin
      wait (lrx_mf_lock);
      repeat (3000) @(posedge clk);
      @(negedge clk) rx_lock = 0;
      mf_excused[ch_mf]   = 1;
      mf_excused[ch_mf-1] = 1;
      mf_excused[ch_mf-2] = 1;
      repeat (60) @(posedge clk);
      @(negedge clk) rx_lock = 1;
    end

    if (knob_relock) begin
      // locked, then while hunting for metaframe lock, then locked again
      for (int round = 0; round < 3; round++) begin
        if (round == 1) begin
          wait (!relock_wait_blk);
          repeat ($urandom_range(0, len)) @(posedge clk);
          if (lrx_mf_lock) fail("metaframe lock before the second relock");
        end else begin
          wait (lrx_mf_lock);
          repeat (1500 + $urandom_range(0, 500)) @(posedge clk);
        end
        @(negedge clk) relock = 1;
        @(negedge clk) relock = 0;
      end
    end

    if (knob_rx_reset) begin
      wait (lrx_mf_lock);
      repeat (2000 + $urandom_range(0, 200)) @(posedge clk);
      @(negedge clk) rx_only_rst_n = 0;
      repeat (3) @(posedge clk);
      @(negedge clk) rx_only_rst_n = 1;
    end

    repeat (run_cycles) @(posedge clk);

    $display(
        "blk lock at %0d, %0d sessions, %0d words checked, %0d diagnostic words, %0d crc32 events",
        blk_lock_cycle, sessions, delivered, diag_good, crc_events);
    $display("events: blk loss %0d, mf loss %0d, scr bad %0d, skip %0d, phy %0d, framing %0d",
             blk_losses, mf_losses, scr_bad_events, skip_events, phy_events, framing_events);
    $display(
        "channel: %0d header errors, %0d bit errors, %0d skips added, %0d dropped, %0d one bit off, %0d kept",
        hdr_errors + acq_count, bit_errors, skips_added, skips_dropped, near_skips, kept_skips);
    if (knob_far)
      $display(
          "state words: %0d damaged, %0d near, %0d far, %0d loaded in bad state, %0d reloads",
          far_applied,
          far_near,
          far_loads,
          far_bad_loads,
          far_reloads
      );

    expect_true(lrx_blk_lock && lrx_mf_lock, "not locked at the end");
    expect_true(delivered > run_cycles / 2, "too few words delivered");
    mf_expected = run_cycles * 64 / 67 / len;
    expect_true(test_name == "bits" || diag_good > mf_expected / 4,
                "too few good diagnostic words");
    expect_true(diag_checked > mf_expected / 2, "too few diagnostic results checked");
    expect_true(sent.size() - next_index < 2 * PrefillBlocks, "delivery fell behind");
    case (test_name)
      "bits": begin
        expect_true(blk_losses == 0 && mf_losses == 0 && sessions == 1, "lock lost");
        expect_true(bit_errors > 50 && crc_events > mf_expected / 8, "too few bit errors");
      end
      "r12": begin
        expect_true(blk_losses == 0 && mf_losses == 0 && sessions == 1, "lock lost");
        expect_true(r12_idle.size() > 50 && r12_far.size() > 50 && r12_data.size() > 50,
                    "too few R12 words");
      end
      "basic": begin
        expect_true(blk_losses == 0 && mf_losses == 0 && sessions == 1, "lock lost");
        expect_true(scr_bad_events == 0, "scrambler state reported bad");
      end
      "acquire": begin
        expect_true(blk_lock_cycle > 60 * 100 * 64 / 67, "block lock with errors every 60 blocks");
        expect_true(blk_losses == 0 && mf_losses == 0, "lock lost");
        expect_true(framing_events == 0, $sformatf(
                    "%0d framing errors counted before block lock", framing_events));
      end
      "hyst15": begin
        expect_true(blk_losses == 0 && mf_losses == 0 && sessions == 1,
                    "lock lost with 15 errors in 64 blocks");
        expect_true(hdr_errors > 1000, "too few header errors");
        expect_true(framing_events == hdr_errors, $sformatf(
                    "%0d framing errors counted, %0d sent", framing_events, hdr_errors));
      end
      "framing": begin
        expect_true(blk_losses == 0 && mf_losses == 0 && sessions == 1, "lock lost");
        expect_true(framing_sent == 24, $sformatf("%0d framing errors sent", framing_sent));
        expect_true(framing_events == framing_expected, $sformatf(
                    "%0d framing errors counted, %0d expected", framing_events, framing_expected));
      end
      "hyst16": begin
        expect_true(blk_losses == 1, $sformatf("%0d block lock losses, expected 1", blk_losses));
        expect_true(sessions == 2, "no relock after the loss");
      end
      "skips": begin
        expect_true(blk_losses == 0 && mf_losses == 0 && sessions == 1, "lock lost");
        expect_true(skips_added >= mf_expected / 8 && skips_dropped >= mf_expected / 8,
                    "too few skip changes");
      end
      "scrambler": begin
        expect_true(scr_bad_events == 1, $sformatf("%0d bad scrambler events", scr_bad_events));
        expect_true(!lrx_scr_bad, "bad scrambler state not cleared");
        expect_true(mf_losses == 0 && sessions == 1, "lock lost");
      end
      "scramblerfar": begin
        expect_true(blk_losses == 0 && mf_losses == 0 && sessions == 1, "lock lost");
        expect_true(far_applied == far_damage.size() + far_near_running.size(), $sformatf(
                    "%0d of %0d damaged state words sent",
                    far_applied,
                    far_damage.size() + far_near_running.size()
                    ));
        expect_true(far_bad_checked >= far_last_mf - FarArmMf, $sformatf(
                    "bad scrambler state checked in %0d metaframes", far_bad_checked));
        expect_true(next_index > (far_last_mf + 1) * payload_per_mf,
                    "words after the last damaged state word not checked");
        expect_true(far_bad_expected.size() == 3 && scr_bad_events == 3, $sformatf(
                    "%0d bad scrambler events, %0d predicted, 3 planned",
                    scr_bad_events,
                    far_bad_expected.size()
                    ));
        expect_true(!lrx_scr_bad, "bad scrambler state not cleared");
        expect_true(far_near == 21 && far_loads == 22 && far_bad_loads == 2, $sformatf(
                    "%0d near, %0d far and %0d bad-state words, planned 21, 22 and 2",
                    far_near,
                    far_loads,
                    far_bad_loads
                    ));
        expect_true(
            far_reloads == far_loads + 1, $sformatf(
            "%0d reloads after %0d far words and one run of bad-state loads", far_reloads, far_loads
            ));
        expect_true(far_upper == 1, "damage in bits 57:56 alone not sent");
        foreach (far_near4_hits[i]) begin
          expect_true(far_near4_hits[i] > 0, $sformatf("state bit %0d never four off", i));
          expect_true(far_load5_hits[i] > 0, $sformatf("state bit %0d never five off", i));
        end
      end
      "sync": begin
        expect_true(mf_losses == 1, $sformatf("%0d metaframe lock losses, expected 1", mf_losses));
        expect_true(blk_losses == 0, "block lock lost");
      end
      "phy": begin
        expect_true(phy_events == 1 && blk_losses == 1 && mf_losses == 1, "phy loss not reported");
        expect_true(sessions == 2, "no relock after phy loss");
      end
      "flood": begin
        expect_true(mf_losses == 1, $sformatf("%0d metaframe lock losses, expected 1", mf_losses));
        expect_true(blk_losses == 0 && sessions == 2, "block lock lost or no relock");
      end
      "slip": begin
        expect_true(blk_losses == 1 && mf_losses == 1 && sessions == 2, "no relock after a slip");
      end
      "skiponly": begin
        expect_true(mf_losses == 1 && blk_losses == 0 && sessions == 2,
                    "metaframe lock not lost on a stream of skip words");
      end
      "relock": begin
        expect_true(relocks == 3 && relocks_done == 2, "relock rounds not completed");
        expect_true(blk_losses == 0 && mf_losses == 0, "relock reported as a lock loss");
        expect_true(sessions == 3, $sformatf("%0d sessions, expected 3", sessions));
      end
      "rxreset": begin
        expect_true(blk_losses == 0 && mf_losses == 0, "reset reported as a lock loss");
        expect_true(sessions == 2, "no relock after the receiver reset");
      end
      "ghost": begin
        expect_true(mf_losses == 0 && sessions == 1, "lock lost after a damaged skip word");
        expect_true(scr_bad_events == 0, "scrambler state reported bad");
        expect_true(
            kept_skips == ghost_mfs.size() + ghost_insert.size() &&
                        skip_mf_checked > mf_expected / 2,
            "damaged skip words not all checked");
      end
      "skipbits": begin
        expect_true(blk_losses == 0 && mf_losses == 0 && sessions == 1, "lock lost");
        expect_true(scr_bad_events == 0, "scrambler state reported bad");
        expect_true(near_skips >= 2 * 67 && kept_skips >= 20 && skip_mf_checked > mf_expected / 2,
                    "too few damaged skip words");
        foreach (skip_bit_hits[i])
        expect_true(skip_bit_hits[i] > 0, $sformatf("skip block bit %0d never flipped", i));
      end
      default: ;
    endcase
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // scrambler test: bad state must rise exactly after the third damaged word
  always @(posedge clk)
    if (rst_n && knob_scr && ev_scr_bad && last_mf + 1 != expect_scr_bad_mf && last_mf != expect_scr_bad_mf)
      fail($sformatf("bad scrambler state raised near metaframe %0d", last_mf));

  always @(posedge clk)
    if (rst_n && knob_far && ev_scr_bad && !far_bad_expected.exists(last_mf + 1))
      fail($sformatf("bad scrambler state raised in metaframe %0d", last_mf + 1));

  always @(posedge clk)
    if (rst_n && knob_flood && ev_mf_loss && last_mf != expect_flood_loss_mf)
      fail($sformatf("metaframe lock lost in metaframe %0d", last_mf));

  always @(posedge clk)
    if (rst_n && knob_sync && ev_mf_loss && last_mf + 1 != expect_sync_loss_mf && last_mf != expect_sync_loss_mf)
      fail($sformatf("metaframe lock lost near metaframe %0d", last_mf));

  initial begin
    #(2 * 64'd20_000_000);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
