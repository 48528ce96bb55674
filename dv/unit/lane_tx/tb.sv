// Reference model of one transmit lane, written from the link format: it
// finds the sync word in the PHY bit stream, then checks every block against
// a bit-serial scrambler, a bit-serial CRC32 and the disparity rule.
module lane_tx_bench #(
    parameter integer LANE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [13:0] mf_len_init,
    input bit change_len
);
  localparam logic [63:0] SYNC_WORD = {6'b011110, 58'h2F6_A35C_D4E1_9B07};
  localparam logic [63:0] SKIP_WORD = {6'b000111, 58'h21E_1E1E_1E1E_1E1E};
  localparam logic [5:0] TYPE_SCRAM = 6'b001010;
  localparam logic [5:0] TYPE_DIAG = 6'b011001;
  localparam logic [57:0] SEED = 58'h0DE_AD5E_ED12_3457 ^ (58'(LANE) << 50);
  localparam logic [31:0] CRC_POLY = 32'h1EDC_6F41;

  logic [13:0] mf_len;
  logic [63:0] map_word;
  logic map_ctrl;
  logic [25:0] diag_fields;
  logic take_nxt;
  logic mf_start_nxt;
  logic [8:0] disparity;
  logic [63:0] phy_data;

  azd_lane_tx #(
      .LANE(LANE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_mf_len(mf_len),
      .lm_diag_fields(diag_fields),
      .map_lane_word(map_word),
      .map_lane_ctrl(map_ctrl),
      .ltx_take_nxt(take_nxt),
      .ltx_mf_start_nxt(mf_start_nxt),
      .ltx_disparity(disparity),
      .phy_tx_data(phy_data)
  );

  int errors = 0;
  int mf_checked = 0;
  int payload_checked = 0;
  int inversions = 0;
  int max_abs_rd = 0;
  int cadence_checked = 0;
  int flat_blocks = 0;

  task automatic fail(input string what);
    errors++;
    $display("lane %0d: %s", LANE, what);
    if (errors > 10) $fatal(1, "TEST FAILED: lane %0d: too many errors", LANE);
  endtask

  // model helpers

  function automatic int expected_len(input logic [13:0] requested);
    int len = requested;
    if (len < 64) return 64;
    if (len > 8192) return 8192;
    return len & ~1;
  endfunction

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

  function automatic logic [31:0] crc_word(input logic [31:0] crc, input logic [63:0] word);
    for (int i = 63; i >= 0; i--) begin
      logic fb = crc[31] ^ word[i];
      crc = {crc[30:0], 1'b0};
      if (fb) crc ^= CRC_POLY;
    end
    return crc;
  endfunction

  // payload driver: a fresh word in the cycle after take_nxt, junk otherwise

  typedef struct {
    logic [63:0] word;
    logic ctrl;
  } payload_t;

  payload_t sent[$];
  logic [25:0] fields_sent[$];
  int mf_lengths[$];
  longint unsigned take_cycle[$];
  int take_block[$];
  longint unsigned cycle = 0;
  logic [57:0] drv_scr;
  int drv_mf = -1;
  int drv_left = 0;
  int drv_base = 0;
  int drv_next_base = 0;
  int drv_pos = 0;
  int run_kind = 0;
  int run_left = 0;

  // the reset comes through a synchronizer, unknown until its first edge
  bit reset_seen = 0;

  function automatic logic [63:0] next_payload(input logic [63:0] stream_key);
    if (run_left == 0) begin
      run_kind = $urandom_range(0, 5);
      run_left = $urandom_range(1, 200);
    end
    run_left--;
    case (run_kind)
      1: return '1;
      2: return '0;
      3: return stream_key ^ '1;  // all ones on the wire before inversion
      4: return stream_key;  // all zeros on the wire before inversion
      default: return {$urandom, $urandom};
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen = 1;
      map_word <= '0;
      map_ctrl <= 1'b0;
      diag_fields <= '0;
      mf_len <= mf_len_init;
      cycle = 0;
      drv_scr = SEED;
      drv_mf = -1;
      drv_left = 0;
      drv_next_base = 0;
      sent.delete();
      fields_sent.delete();
      take_cycle.delete();
      take_block.delete();
      mf_lengths.delete();
      mf_lengths.push_back(expected_len(mf_len_init));
    end else if (reset_seen) begin
      cycle++;
      if (take_nxt) begin
        payload_t p;
        logic [63:0] drv_key;
        bit opens;
        opens = drv_left == 0;
        if (opens) begin
          drv_mf++;
          drv_base = drv_next_base;
          drv_next_base += mf_lengths[drv_mf];
          drv_left = mf_lengths[drv_mf] - 4;
          drv_pos  = 0;
        end
        if (mf_start_nxt != opens)
          fail($sformatf("mf_start_nxt %0b, metaframe start %0b", mf_start_nxt, opens));
        take_cycle.push_back(cycle + 1);
        take_block.push_back(drv_base + 3 + drv_pos);
        drv_pos++;
        drv_key = keystream(drv_scr);
        drv_scr = scr_advance(drv_scr);
        drv_left--;
        if (drv_left == 0) drv_scr = scr_advance(drv_scr);
        p.word = next_payload(drv_key);
        p.ctrl = 1'($urandom_range(0, 1));
        map_word <= p.word;
        map_ctrl <= p.ctrl;
        sent.push_back(p);
      end else begin
        map_word <= {$urandom, $urandom};
        map_ctrl <= 1'($urandom_range(0, 1));
        if (mf_start_nxt) fail("mf_start_nxt without take_nxt");
      end

      // new fields for this metaframe, and maybe a new length for the next
      if (mf_start_nxt) begin
        logic [25:0] f;
        int next_len;
        f = 26'($urandom);
        diag_fields <= f;
        fields_sent.push_back(f);
        next_len = mf_lengths[drv_mf];
        if (change_len && $urandom_range(0, 3) == 0) begin
          logic [13:0] requested;
          requested =
              14'($urandom_range(0, 3) == 0 ? $urandom_range(0, 16383) : $urandom_range(60, 300));
          mf_len <= requested;
          next_len = expected_len(requested);
        end
        mf_lengths.push_back(next_len);
      end
    end
  end

  // cadence: any 64 consecutive blocks take exactly 67 cycles

  always @(posedge clk) begin
    if (rst_n && reset_seen && take_cycle.size() > 0) begin
      int n;
      n = take_cycle.size() - 1;
      for (int back = n - 1; back >= 0 && back >= n - 70; back--) begin
        if (take_block[n] - take_block[back] == 64) begin
          if (take_cycle[n] - take_cycle[back] != 67)
            fail($sformatf("64 blocks took %0d cycles", take_cycle[n] - take_cycle[back]));
          cadence_checked++;
        end
      end
    end
  end

  // bit stream monitor

  bit stream[$];
  int wire_rd = 0;
  bit aligned = 0;
  int position = 0;
  logic [57:0] mon_scr;
  logic [31:0] mon_crc;
  int payload_index = 0;
  int mon_mf = 0;
  int mon_len;
  longint unsigned consumed_bits = 0;
  longint unsigned latency_min = '1;
  longint unsigned latency_max = 0;
  bit reset_low_q = 0;
  int reset_words = 0;

  function automatic void consume(int count);
    for (int i = 0; i < count; i++) begin
      wire_rd += stream[0] ? 1 : -1;
      void'(stream.pop_front());
    end
    consumed_bits += count;
  endfunction

  function automatic logic [66:0] peek_block();
    logic [66:0] b;
    for (int i = 0; i < 67; i++) b[66-i] = stream[i];
    return b;
  endfunction

  function automatic int block_disparity(input logic [66:0] b);
    return 2 * $countones(b) - 67;
  endfunction

  task automatic check_block(input logic [66:0] b);
    logic [63:0] word = b[66] ? ~b[63:0] : b[63:0];
    logic [66:0] plain = {1'b0, b[65:0]};
    int d;
    bit expect_inv;
    plain[63:0] = word;
    d = block_disparity(plain);
    expect_inv = (wire_rd > 0 && d > 0) || (wire_rd < 0 && d < 0);
    if (b[66] != expect_inv)
      fail($sformatf(
           "inversion %0b with running disparity %0d and block disparity %0d", b[66], wire_rd, d));
    if (b[66]) inversions++;
    if (word == '1 || word == '0) flat_blocks++;
    if (b[65:64] != 2'b01 && b[65:64] != 2'b10)
      fail($sformatf("bad framing %b at position %0d", b[65:64], position));

    if (position == 0) begin
      if (word != SYNC_WORD || b[65:64] != 2'b10) fail("sync word expected");
      mon_crc = crc_word(32'hFFFF_FFFF, word);
    end else if (position == 1) begin
      if (b[65:64] != 2'b10 || word[63:58] != TYPE_SCRAM) fail("scrambler-state word expected");
      if (word[57:0] != mon_scr)
        fail($sformatf("scrambler state %h, model %h", word[57:0], mon_scr));
      mon_crc = crc_word(mon_crc, word);
    end else if (position == 2) begin
      if (word != SKIP_WORD || b[65:64] != 2'b10) fail("skip word expected");
    end else if (position == mon_len - 1) begin
      logic [63:0] clear = word ^ keystream(mon_scr);
      logic [25:0] f;
      mon_scr = scr_advance(mon_scr);
      if (b[65:64] != 2'b10 || clear[63:58] != TYPE_DIAG) fail("diagnostic word expected");
      mon_crc = crc_word(mon_crc, {clear[63:32], 32'h0});
      if (clear[31:0] != mon_crc) fail($sformatf("crc32 %h, model %h", clear[31:0], mon_crc));
      if (fields_sent.size() == 0) fail("diagnostic word before any fields");
      else begin
        f = fields_sent.pop_front();
        if (clear[57:32] != f)
          fail($sformatf("diagnostic fields %h, expected %h", clear[57:32], f));
      end
      mf_checked++;
    end else begin
      logic [63:0] clear = word ^ keystream(mon_scr);
      mon_scr = scr_advance(mon_scr);
      mon_crc = crc_word(mon_crc, clear);
      if (sent.size() == 0) fail("payload block with no word sent");
      else begin
        payload_t p = sent.pop_front();
        // cycle in which the block's first bit is on phy_tx_data, after its
        // sample (the stream starts behind the reset word)
        longint unsigned latency = consumed_bits / 64 + 2 - take_cycle[payload_index];
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (clear != p.word || (b[65:64] == 2'b10) != p.ctrl)
          fail($sformatf(
               "payload %0d: %h ctrl %0b, expected %h ctrl %0b",
               payload_index,
               clear,
               b[65:64] == 2'b10,
               p.word,
               p.ctrl
               ));
        payload_checked++;
      end
      payload_index++;
    end
    if (position == mon_len - 1) begin
      position = 0;
      mon_mf++;
      if (mon_mf >= mf_lengths.size()) fail("metaframe with no known length");
      else mon_len = mf_lengths[mon_mf];
    end else position++;
  endtask

  always @(posedge clk) begin
    // the PHY output is zero during reset and in the first cycle after it
    if (reset_low_q) begin
      if (phy_data !== '0) fail($sformatf("phy_tx_data %h in reset", phy_data));
      reset_words++;
    end
    if (!rst_n) begin
      stream.delete();
      aligned = 0;
      wire_rd = 0;
      consumed_bits = 0;
      payload_index = 0;
      mon_mf = 0;
    end else if (reset_seen && !reset_low_q) begin
      for (int i = 63; i >= 0; i--) stream.push_back(phy_data[i]);
      if (!aligned) begin
        while (stream.size() >= 67 && !aligned) begin
          logic [66:0] b;
          logic [63:0] w;
          b = peek_block();
          w = b[66] ? ~b[63:0] : b[63:0];
          if (b[65:64] == 2'b10 && w == SYNC_WORD) begin
            aligned  = 1;
            mon_scr  = SEED;
            position = 0;
            mon_len  = mf_lengths[0];
          end else consume(1);
        end
      end
      while (aligned && stream.size() >= 67) begin
        check_block(peek_block());
        consume(67);
        if (wire_rd > 96 || wire_rd < -96) fail($sformatf("running disparity %0d", wire_rd));
        if ((wire_rd < 0 ? -wire_rd : wire_rd) > max_abs_rd)
          max_abs_rd = wire_rd < 0 ? -wire_rd : wire_rd;
      end
    end
    reset_low_q = !rst_n;
  end

endmodule

module tb;
  logic clk = 0;
  logic rst_pin_n = 0;
  logic rst_n;
  logic [13:0] mf_len;
  int unsigned seed = 1;
  int unsigned run_cycles = 20000;
  int unsigned requested_len = 64;
  int unsigned reset_at = 0;
  bit change_len = 0;

  always #1 clk = ~clk;

  // released on the clock as in the core
  azd_reset_sync u_reset_sync (
      .clk(clk),
      .rst_in_n(rst_pin_n),
      .rst_out_n(rst_n)
  );

  lane_tx_bench #(
      .LANE(0)
  ) lane0 (
      .clk(clk),
      .rst_n(rst_n),
      .mf_len_init(mf_len),
      .change_len(change_len)
  );
  lane_tx_bench #(
      .LANE(11)
  ) lane11 (
      .clk(clk),
      .rst_n(rst_n),
      .mf_len_init(mf_len),
      .change_len(change_len)
  );

  // every instance must produce the same take timing
  always @(posedge clk)
    if (rst_n && lane0.reset_seen && !change_len &&
        (lane0.take_nxt !== lane11.take_nxt || lane0.mf_start_nxt !== lane11.mf_start_nxt))
      $fatal(1, "TEST FAILED: lanes disagree on take timing");

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("mflen=%d", requested_len));
    void'($value$plusargs("reset_at=%d", reset_at));
    change_len = $test$plusargs("lenchange");
    void'($urandom(seed));
    mf_len = 14'(requested_len);
    repeat (3) @(posedge clk);
    @(negedge clk) rst_pin_n = 1;
    if (reset_at != 0) begin
      repeat (reset_at) @(posedge clk);
      @(negedge clk) rst_pin_n = 0;
      repeat (3) @(posedge clk);
      @(negedge clk) rst_pin_n = 1;
    end
    repeat (run_cycles) @(posedge clk);
    report(0, lane0.mf_checked, lane0.payload_checked, lane0.inversions, lane0.max_abs_rd,
           lane0.cadence_checked, lane0.flat_blocks, lane0.latency_min, lane0.latency_max,
           lane0.reset_words);
    report(11, lane11.mf_checked, lane11.payload_checked, lane11.inversions, lane11.max_abs_rd,
           lane11.cadence_checked, lane11.flat_blocks, lane11.latency_min, lane11.latency_max,
           lane11.reset_words);
    if (lane0.errors != 0 || lane11.errors != 0) $fatal(1, "TEST FAILED: model mismatches");
    $display("TEST PASSED");
    $finish;
  end

  task automatic report(input int lane, input int mfs, input int words, input int inversions,
                        input int max_rd, input int cadence, input int flat,
                        input longint unsigned lat_min, input longint unsigned lat_max,
                        input int reset_words);
    $display(
        "lane %0d: %0d metaframes, %0d payload words, %0d inversions, max |rd| %0d, %0d cadence checks, %0d flat blocks, latency %0d..%0d, %0d reset words",
        lane, mfs, words, inversions, max_rd, cadence, flat, lat_min, lat_max, reset_words);
    if (mfs < 3) $fatal(1, "TEST FAILED: lane %0d: too few metaframes", lane);
    if (words < 100) $fatal(1, "TEST FAILED: lane %0d: too few payload words", lane);
    if (cadence < 10) $fatal(1, "TEST FAILED: lane %0d: cadence not checked", lane);
    if (inversions == 0) $fatal(1, "TEST FAILED: lane %0d: no inversion seen", lane);
    if (flat < 100) $fatal(1, "TEST FAILED: lane %0d: too few flat wire blocks", lane);
    if (reset_words == 0) $fatal(1, "TEST FAILED: lane %0d: reset output not checked", lane);
  endtask

  initial begin
    #(2 * 64'd50_000_000);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
