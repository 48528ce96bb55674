module tb;

  localparam int WORDS = 16;
  localparam int BEAT_W = 1024;
  localparam int CRC_W = 24;
  localparam logic [23:0] POLY = 24'h328B63;
  localparam logic [23:0] INIT = 24'hFFFFFF;
  localparam int BEATS = 20000;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [WORDS-1:0] ctrl;
    logic [WORDS-1:0] seg;
    logic [WORDS-1:0] link;
    logic [WORDS-1:0] replay;
    logic restart;
    int index;
    logic [WORDS*CRC_W-1:0] expect_plain;
    logic [WORDS*CRC_W-1:0] expect_check;
  } beat_t;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic adv;
  logic in_valid;
  logic in_restart;
  logic [BEAT_W-1:0] in_data;
  logic [WORDS-1:0] in_ctrl, in_seg, in_link, in_replay;
  logic [31:0] in_side;

  logic plain_valid, check_valid;
  logic [BEAT_W-1:0] plain_data, check_data;
  logic [WORDS-1:0] plain_ctrl, check_ctrl, plain_seg, check_seg, plain_link, check_link;
  logic [31:0] plain_side, check_side;
  logic [WORDS*CRC_W-1:0] plain_value, check_value;

  azd_crc24_beat #(
      .CHECK (0),
      .SIDE_W(32)
  ) u_plain (
      .clk(clk),
      .rst_n(rst_n),
      .crc_adv(adv),
      .crc_in_valid(in_valid),
      .crc_in_restart(in_restart),
      .crc_in_data(in_data),
      .crc_in_ctrl(in_ctrl),
      .crc_in_seg(in_seg),
      .crc_in_link(in_link),
      .crc_in_replay(in_replay),
      .crc_in_side(in_side),
      .crc_out_valid(plain_valid),
      .crc_out_data(plain_data),
      .crc_out_ctrl(plain_ctrl),
      .crc_out_seg(plain_seg),
      .crc_out_link(plain_link),
      .crc_out_side(plain_side),
      .crc_out_value(plain_value)
  );

  azd_crc24_beat #(
      .CHECK (1),
      .SIDE_W(32)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .crc_adv(adv),
      .crc_in_valid(in_valid),
      .crc_in_restart(in_restart),
      .crc_in_data(in_data),
      .crc_in_ctrl(in_ctrl),
      .crc_in_seg(in_seg),
      .crc_in_link(in_link),
      .crc_in_replay(in_replay),
      .crc_in_side(in_side),
      .crc_out_valid(check_valid),
      .crc_out_data(check_data),
      .crc_out_ctrl(check_ctrl),
      .crc_out_seg(check_seg),
      .crc_out_link(check_link),
      .crc_out_side(check_side),
      .crc_out_value(check_value)
  );

  // bitwise reference, bit 63 first
  function automatic logic [23:0] serial(logic [23:0] state, logic [63:0] word);
    for (int b = 63; b >= 0; b--) begin
      logic fb = state[23] ^ word[b];
      state = {state[22:0], 1'b0};
      if (fb) state ^= POLY;
    end
    return state;
  endfunction

  logic [23:0] acc_plain = INIT, acc_check = INIT;
  beat_t queue_beats[$];
  int seed = 1;
  int sent = 0, checked = 0, points = 0, replays_taken = 0, replays_refused = 0;
  int words_between = 0;
  int max_span = 0;

  function automatic void fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1);
  endfunction

  // one random beat, expected values from the serial model
  function automatic beat_t make_beat(int index);
    beat_t b;
    int nctrl;
    int mode = $urandom_range(0, 9);
    b.index = index;
    b.restart = ($urandom_range(0, 199) == 0);
    b.ctrl = '0;
    case (mode)
      0: nctrl = 0;
      1: nctrl = 16;
      2, 3: nctrl = $urandom_range(1, 2);
      default: nctrl = $urandom_range(0, 16);
    endcase
    // long data runs now and then, so that bursts span several beats
    if ($urandom_range(0, 3) == 0) nctrl = ($urandom_range(0, 1) == 0) ? 0 : 1;
    while ($countones(b.ctrl) < nctrl) b.ctrl[$urandom_range(0, WORDS-1)] = 1'b1;
    b.seg = '0;
    b.link = '0;
    b.replay = '0;
    for (int w = 0; w < WORDS; w++) begin
      logic [63:0] word = {$urandom, $urandom};
      if (b.ctrl[w]) begin
        int kind = $urandom_range(0, 9);
        if (kind < 6) begin
          b.seg[w] = 1'b1;
          word[63] = 1'b1;
        end else if (kind < 9) begin
          b.link[w] = 1'b1;
          word[63]  = 1'b1;
          if ($urandom_range(0, 2) == 0) begin
            b.replay[w] = 1'b1;
            // most replay-start words carry their own good crc
            if ($urandom_range(0, 3) != 0) word[23:0] = serial(INIT, {word[63:24], 24'b0});
          end
        end else begin
          word[63] = 1'b0;
        end
      end
      b.data[64*w+:64] = word;
    end
    return b;
  endfunction

  task automatic model(ref beat_t b);
    if (b.restart) begin
      acc_plain = INIT;
      acc_check = INIT;
      words_between = 0;
    end
    b.expect_plain = '0;
    b.expect_check = '0;
    for (int w = 0; w < WORDS; w++) begin
      logic [63:0] word = b.data[64*w+:64];
      logic [63:0] zeroed = {word[63:24], 24'b0};
      if (!b.ctrl[w]) begin
        acc_plain = serial(acc_plain, word);
        acc_check = serial(acc_check, word);
        words_between++;
        if (words_between > max_span) max_span = words_between;
      end else if (b.seg[w]) begin
        b.expect_plain[24*w+:24] = serial(acc_plain, zeroed);
        b.expect_check[24*w+:24] = serial(acc_check, zeroed);
        acc_plain = INIT;
        acc_check = INIT;
        words_between = 0;
      end else if (b.link[w]) begin
        logic [23:0] own = serial(INIT, zeroed);
        b.expect_plain[24*w+:24] = own;
        b.expect_check[24*w+:24] = own;
        if (b.replay[w]) begin
          acc_plain = INIT;
          if (word[23:0] == own) begin
            acc_check = INIT;
            replays_taken++;
          end else replays_refused++;
        end
      end
    end
  endtask

  task automatic compare(string name, logic [BEAT_W-1:0] data, logic [WORDS-1:0] ctrl,
                         logic [WORDS-1:0] seg, logic [WORDS-1:0] link, logic [31:0] side,
                         logic [WORDS*CRC_W-1:0] value, beat_t b, logic check);
    if (side != b.index)
      fail($sformatf("%s: beat %0d out of order (got %0d)", name, b.index, side));
    if (data != b.data || ctrl != b.ctrl || seg != b.seg || link != b.link)
      fail($sformatf("%s: beat %0d passed through wrongly", name, b.index));
    for (int w = 0; w < WORDS; w++) begin
      logic [23:0] want = check ? b.expect_check[24*w+:24] : b.expect_plain[24*w+:24];
      if ((b.seg[w] || b.link[w]) && value[24*w+:24] !== want)
        fail($sformatf(
             "%s: beat %0d word %0d crc %06h, model %06h", name, b.index, w, value[24*w+:24], want
             ));
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    adv = 0;
    in_valid = 0;
    in_restart = 0;
    in_data = '0;
    in_ctrl = '0;
    in_seg = '0;
    in_link = '0;
    in_replay = '0;
    in_side = '0;
    repeat (3) @(posedge clk);
    rst_n = 1;
  end

  // stimulus and checks at the sampling edge
  beat_t current;
  logic  have_current = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (adv && plain_valid) begin
        beat_t b;
        if (queue_beats.size() == 0) fail("output beat with nothing sent");
        b = queue_beats.pop_front();
        compare("plain", plain_data, plain_ctrl, plain_seg, plain_link, plain_side, plain_value, b,
                1'b0);
        if (!check_valid) fail("check engine out of step");
        compare("check", check_data, check_ctrl, check_seg, check_link, check_side, check_value, b,
                1'b1);
        checked++;
        points += $countones(b.seg | b.link);
      end
      if (adv && in_valid) begin
        queue_beats.push_back(current);
        have_current = 0;
      end
      if (!have_current && sent < BEATS) begin
        current = make_beat(sent);
        model(current);
        sent++;
        have_current = 1;
      end
      adv <= ($urandom_range(0, 3) != 0);
      in_valid <= have_current && ($urandom_range(0, 5) != 0);
      in_data <= current.data;
      in_ctrl <= current.ctrl;
      in_seg <= current.seg;
      in_link <= current.link;
      in_replay <= current.replay;
      in_restart <= current.restart;
      in_side <= current.index;
      if (checked == BEATS) begin
        $display(
            "crc24: %0d beats, %0d control words, replay starts taken %0d refused %0d, longest data run %0d words",
            checked, points, replays_taken, replays_refused, max_span);
        $display("TEST PASSED");
        $finish;
      end
    end
  end

  initial begin
    repeat (BEATS * 20) @(posedge clk);
    fail("watchdog");
  end

endmodule
