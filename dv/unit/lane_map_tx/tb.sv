module tb;

  `include "azd_defs.vh"
  `include "azd_link.vh"

  parameter int LANES = AZD_LANES_MAX;

  localparam int GAP_PERIOD = 67;
  localparam int HALF = AZD_BEAT_WORDS / 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [AZD_BEAT_W-1:0] st_beat_data;
  logic [AZD_BEAT_WORDS-1:0] st_beat_ctrl;
  logic ltx_take_nxt;
  logic ltx_mf_start_nxt;
  logic lm_tx_map8;
  logic [LANES-1:0] lm_tx_lanes;
  wire map_tx_adv;
  wire [LANES*AZD_WORD_W-1:0] map_lane_word;
  wire [LANES-1:0] map_lane_ctrl;

  azd_lane_map_tx #(
      .LANES(LANES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .st_beat_data    (st_beat_data),
      .st_beat_ctrl    (st_beat_ctrl),
      .ltx_take_nxt    (ltx_take_nxt),
      .ltx_mf_start_nxt(ltx_mf_start_nxt),
      .lm_tx_map8      (lm_tx_map8),
      .lm_tx_lanes     (lm_tx_lanes),
      .map_tx_adv      (map_tx_adv),
      .map_lane_word   (map_lane_word),
      .map_lane_ctrl   (map_lane_ctrl)
  );

  int seed = 1;
  int mf_len = 128;
  int metaframes = 24;

  // crc24 of one word with its crc field zero, bit by bit
  function automatic logic [23:0] crc24_word(logic [63:0] w);
    logic [23:0] c;
    c = AZD_CRC24_INIT;
    for (int b = 63; b >= 0; b--) begin
      logic fb = c[23] ^ w[b];
      c = {c[22:0], 1'b0};
      if (fb) c = c ^ AZD_CRC24_POLY;
    end
    return c;
  endfunction

  function automatic void fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endfunction

  // source beats
  logic [AZD_BEAT_W-1:0] src_data[$];
  logic [AZD_BEAT_WORDS-1:0] src_ctrl[$];
  int src_k = 0;
  int chk_k = 0;

  function automatic void add_beat();
    logic [AZD_BEAT_W-1:0] d;
    logic [AZD_BEAT_WORDS-1:0] c;
    for (int w = 0; w < AZD_BEAT_WORDS; w++) begin
      d[w*64+:64] = {$urandom(), $urandom()};
      c[w] = $urandom_range(3, 0) == 0;
    end
    src_data.push_back(d);
    src_ctrl.push_back(c);
  endfunction

  // lane pacing model
  int mf_pos = 0;
  longint cycle = 0;
  int gap_phase;
  logic take_q = 1'b0;
  logic mf_start_q = 1'b0;

  // expected map
  bit model_m8;
  logic [LANES-1:0] model_lanes;
  bit pend_m8;
  logic [LANES-1:0] pend_lanes;
  int psel[16];
  int row = 0;
  logic [AZD_BEAT_W-1:0] half_data;
  logic [AZD_BEAT_WORDS-1:0] half_ctrl;
  logic [63:0] idle_word;
  int switches = 0;
  int takes = 0;
  int advs = 0;

  function automatic void apply_model();
    int j = 0;
    model_m8 = pend_m8;
    model_lanes = pend_lanes;
    for (int p = 0; p < LANES; p++)
    if (model_lanes[p] && j < (model_m8 ? HALF : LANES)) begin
      psel[j] = p;
      j++;
    end
  endfunction

  function automatic logic [LANES-1:0] random_lanes8();
    logic [LANES-1:0] l = '0;
    int n = 0;
    while (n < HALF) begin
      int p = $urandom_range(LANES - 1, 0);
      if (!l[p]) begin
        l[p] = 1'b1;
        n++;
      end
    end
    return l;
  endfunction

  // check one row taken by the lanes
  task automatic check_row();
    int nlog = model_m8 ? HALF : LANES;
    bit done;
    takes++;
    for (int p = 0; p < LANES; p++) begin
      if (!model_lanes[p] || (model_m8 && $countones(model_lanes & ((1 << p) - 1)) >= HALF)) begin
        if (map_lane_word[p*64+:64] !== idle_word || map_lane_ctrl[p] !== 1'b1)
          fail("lane outside the map does not carry the idle word");
      end
    end
    for (int j = 0; j < nlog; j++) begin
      int w = (model_m8 ? row * HALF : 0) + j;
      half_data[w*64+:64] = map_lane_word[psel[j]*64+:64];
      half_ctrl[w] = map_lane_ctrl[psel[j]];
    end
    done = !model_m8 || row == 1;
    if (map_tx_adv !== done) fail("beat advance does not match the row cadence");
    if (done) begin
      if (half_data !== src_data[chk_k]) begin
        $display("beat %0d", chk_k);
        fail("striped beat mismatch");
      end
      if (half_ctrl !== src_ctrl[chk_k]) fail("striped control mask mismatch");
      chk_k++;
    end
    row = model_m8 ? (row ^ 1) : 0;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mf_len=%d", mf_len));
    void'($value$plusargs("metaframes=%d", metaframes));
    void'($urandom(seed));
    gap_phase = $urandom_range(GAP_PERIOD - 1, 0);
    idle_word = {1'b1, 39'h0, crc24_word(64'h8000_0000_0000_0000)};
    $display("idle word %h", idle_word);
    for (int i = 0; i < 4; i++) add_beat();
    pend_m8 = (LANES == AZD_LANES_C2C);
    pend_lanes = {LANES{1'b1}};
    apply_model();
    lm_tx_map8 = pend_m8;
    lm_tx_lanes = pend_lanes;
    st_beat_data = src_data[0];
    st_beat_ctrl = src_ctrl[0];
    ltx_take_nxt = 1'b0;
    ltx_mf_start_nxt = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (metaframes * mf_len * 68 / 64) @(posedge clk);
    if (LANES != AZD_LANES_C2C && switches < 3) fail("too few map changes");
    if (chk_k < takes / 2 - 2) fail("too few beats checked");
    $display("rows %0d beats %0d map changes %0d", takes, chk_k, switches);
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      bit slot;
      // outputs seen in a take cycle
      if (take_q) begin
        if (mf_start_q && row == 0) apply_model();
        check_row();
      end else if (map_tx_adv) begin
        fail("beat advance outside a take");
      end
      if (map_tx_adv) begin
        src_k++;
        advs++;
        while (src_data.size() <= src_k + 1) add_beat();
        st_beat_data <= src_data[src_k];
        st_beat_ctrl <= src_ctrl[src_k];
      end

      // pacing of lane 0: framing positions take no payload
      slot = ((cycle + gap_phase) % GAP_PERIOD) > 2;
      take_q <= ltx_take_nxt;
      mf_start_q <= ltx_take_nxt && ltx_mf_start_nxt;
      ltx_take_nxt <= 1'b0;
      ltx_mf_start_nxt <= $urandom_range(1, 0);
      if (slot) begin
        if (mf_pos >= AZD_MF_FRAMING_WORDS - 1 && mf_pos < mf_len - 1) begin
          ltx_take_nxt <= 1'b1;
          ltx_mf_start_nxt <= (mf_pos == AZD_MF_FRAMING_WORDS - 1);
        end
        mf_pos = (mf_pos == mf_len - 1) ? 0 : mf_pos + 1;
        // new map requests in the middle of a metaframe
        if (mf_pos == mf_len / 2 && LANES != AZD_LANES_C2C && $urandom_range(1, 0) == 0) begin
          pend_m8 = ($urandom_range(2, 0) == 0) ? model_m8 : !model_m8;
          pend_lanes = pend_m8 ? random_lanes8() : {LANES{1'b1}};
          lm_tx_map8  <= pend_m8;
          lm_tx_lanes <= pend_lanes;
          if (pend_m8 != model_m8 || pend_lanes != model_lanes) switches++;
        end
      end
      cycle++;
    end
  end

  initial begin
    #(2 * 100_000_000);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
