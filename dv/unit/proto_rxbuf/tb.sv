`timescale 1ns / 1ps

module tb;

`ifdef RXBUF_TAG
  // response buffer: packets of another requester epoch are dropped before they take room
  localparam int Channel = 65;
  localparam int TagCheck = 1;
`else
  localparam int Channel = 64;
  localparam int TagCheck = 0;
`endif
  localparam logic [5:0] LiveTag = 6'o53;
`ifdef RXBUF_ROWS
  localparam int Rows = `RXBUF_ROWS;
`else
  localparam int Rows = 8;
`endif
  localparam int Words = 16;
  localparam int Other = 5;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic cw_valid;
  logic [1023:0] cw_data;
  logic [2:0] cw_seg_v, cw_seg_first, cw_seg_sop, cw_seg_last, cw_seg_eop, cw_seg_err;
  logic [20:0] cw_seg_ch;
  logic [11:0] cw_seg_lo;
  logic [14:0] cw_seg_n;
  logic cw_abort;
  logic pb_room;
  logic [13:0] pb_words;
  logic [4:0] pb_rd_avail, pb_rd_pop;
  logic [1023:0] pb_rd_data;
  logic [15:0] pb_rd_eop;
  logic pb_flush;

  azd_proto_rxbuf #(
      .CHANNEL(Channel),
      .ROWS(Rows),
      .TAG_CHECK(TagCheck)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cw_valid(cw_valid),
      .cw_data(cw_data),
      .cw_seg_v(cw_seg_v),
      .cw_seg_ch(cw_seg_ch),
      .cw_seg_lo(cw_seg_lo),
      .cw_seg_n(cw_seg_n),
      .cw_seg_first(cw_seg_first),
      .cw_seg_sop(cw_seg_sop),
      .cw_seg_last(cw_seg_last),
      .cw_seg_eop(cw_seg_eop),
      .cw_seg_err(cw_seg_err),
      .cw_abort(cw_abort),
      .pb_room(pb_room),
      .pb_words(pb_words),
      .pb_rd_avail(pb_rd_avail),
      .pb_rd_data(pb_rd_data),
      .pb_rd_eop(pb_rd_eop),
      .pb_rd_pop(pb_rd_pop),
      .pb_flush(pb_flush),
      .pb_tag(LiveTag)
  );

  // link tokens: a control word closes the open burst and may open one, a data word belongs
  // to the open burst
  typedef struct {
    bit ctrl;
    bit close_eop;
    bit open;
    int ch;
    bit sop;
    bit keep;
    longint unsigned word;
  } token_t;

  token_t tokens[$];
  longint unsigned expect_words[$];
  bit expect_eop[$];
  int max_packet;
  int pop_permille;
  int errors;
  longint unsigned serial;
  int packets;
  int stale_packets;
  int stale_words;
  int sent_words;
  int delivered;
  int placed;
  bit last_placed_eop;
  int flush_every;
  int flushes;
  int cycle;

  task automatic fail(string msg);
    errors++;
    if (errors < 10) $display("TEST FAILED: [%0t] %s", $time, msg);
  endtask

  // packets of both channels, split into bursts of at most 32 words; a burst is closed by
  // the next opening word or by a word of its own
  function automatic void make_packets(int count);
    int words, left, burst, ch;
    bit first, pending, pending_eop, stale;
    logic [5:0] tag;
    token_t t;
    pending = 0;
    pending_eop = 0;
    for (int p = 0; p < count; p++) begin
      ch = ($urandom_range(2) == 0) ? Other : Channel;
      words = 1 + $urandom_range(max_packet - 1);
      left = words;

      // header tag: mostly current, sometimes 0 (taken as current), and sometimes of another
      // epoch or of another generation of the current epoch, which are dropped
      tag = LiveTag;
      stale = 0;
      if (TagCheck != 0 && ch == Channel) begin
        case ($urandom_range(9))
          0, 1, 2, 4: begin
            if ($urandom_range(2) == 0)
              do tag = {LiveTag[5:3], 3'($urandom_range(7))}; while (tag == 0 || tag == LiveTag);
            else
              do tag = 6'($urandom_range(63)); while (tag == 0 || tag[5:3] == LiveTag[5:3]);
            stale = 1;
            stale_packets++;
            stale_words += words;
          end
          3: tag = 0;
          default: ;
        endcase
      end
      first = 1;
      while (left > 0) begin
        burst = (left > 32) ? 32 : left;
        if (pending && $urandom_range(3) == 0) begin
          t = '{ctrl: 1, close_eop: pending_eop, open: 0, ch: 0, sop: 0, keep: 0, word: 0};
          tokens.push_back(t);
          pending = 0;
        end
        t = '{
            ctrl: 1,
            close_eop: pending && pending_eop,
            open: 1,
            ch: ch,
            sop: first,
            keep: 0,
            word: 0
        };
        tokens.push_back(t);
        for (int i = 0; i < burst; i++) begin
          serial++;
          // a data token's close_eop marks the last word of its packet
          t = '{
              ctrl: 0,
              close_eop: (left - i == 1),
              open: 0,
              ch: ch,
              sop: 0,
              keep: (ch == Channel) && !stale,
              word: {ch[7:0], serial[55:0]}
          };
          if (first && i == 0) t.word[27:22] = tag;
          tokens.push_back(t);
          if (t.keep) begin
            expect_words.push_back(t.word);
            sent_words++;
            expect_eop.push_back(left - i == 1);
          end
        end
        left -= burst;
        first = 0;
        pending = 1;
        pending_eop = (left == 0);
      end
    end
    t = '{ctrl: 1, close_eop: pending_eop, open: 0, ch: 0, sop: 0, keep: 0, word: 0};
    tokens.push_back(t);
  endfunction

  // beat state of the stream
  bit open_q;
  int open_ch_q;
  bit open_started_q;
  bit open_sop_q;

  // one beat of 16 tokens, slot 0 for the burst that continues, at most two opening words
  task automatic next_beat(output logic [1023:0] data, output logic [2:0] v, output logic [20:0] ch,
                           output logic [11:0] lo, output logic [14:0] n, output logic [2:0] first,
                           output logic [2:0] sop, output logic [2:0] last, output logic [2:0] eop);
    int seg;
    token_t t;
    data = '0;
    v = '0;
    ch = '0;
    lo = '0;
    n = '0;
    first = '0;
    sop = '0;
    last = '0;
    eop = '0;
    seg = 0;
    if (open_q) begin
      ch[6:0]  = open_ch_q[6:0];
      first[0] = !open_started_q;
      sop[0]   = open_sop_q && !open_started_q;
    end
    for (int pos = 0; pos < Words; pos++) begin
      if (tokens.size() == 0 || (tokens[0].ctrl && tokens[0].open && seg == 2 && !open_q)) begin
        data[64*pos+:64] = 64'hdead_0000_0000_0000 | pos;
        continue;
      end
      if (tokens[0].ctrl && tokens[0].open && seg == 2) begin
        // no slot left: close here and open in a later beat
        t = '{ctrl: 1, close_eop: tokens[0].close_eop, open: 0, ch: 0, sop: 0, keep: 0, word: 0};
        tokens[0].close_eop = 0;
      end else t = tokens.pop_front();
      if (t.ctrl) begin
        if (open_q) begin
          last[seg] = 1;
          eop[seg] = t.close_eop;
          v[seg] = 1;
          open_q = 0;
        end
        if (t.open) begin
          seg++;
          open_q = 1;
          open_ch_q = t.ch;
          open_sop_q = t.sop;
          open_started_q = 0;
          ch[7*seg+:7] = t.ch[6:0];
          lo[4*seg+:4] = 4'((pos + 1) % 16);
          first[seg] = 1;
          sop[seg] = t.sop;
        end
        data[64*pos+:64] = 64'hc0c0_0000_0000_0000 | pos;
      end else begin
        data[64*pos+:64] = t.word;
        if (t.keep) begin
          placed++;
          last_placed_eop = t.close_eop;
        end
        n[5*seg+:5] = n[5*seg+:5] + 1;
        v[seg] = 1;
        open_started_q = 1;
      end
    end
  endtask

  // driver: a beat is offered only in a cycle after room was seen, as the commit guard does
  initial begin
    logic [1023:0] d;
    logic [2:0] v, f, s, l, e;
    logic [20:0] c;
    logic [11:0] lo;
    logic [14:0] n;
    if (!$value$plusargs("max_packet=%d", max_packet)) max_packet = 40;
    if (!$value$plusargs("pop_permille=%d", pop_permille)) pop_permille = 700;
    if (!$value$plusargs("flush_every=%d", flush_every)) flush_every = 0;
    placed = 0;
    last_placed_eop = 1;
    flushes = 0;
    cycle = 0;
    begin
      int seed;
      if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    end
    errors = 0;
    delivered = 0;
    sent_words = 0;
    serial = 0;
    stale_packets = 0;
    stale_words = 0;
    cw_valid = 0;
    cw_abort = 0;
    cw_seg_err = 0;
    cw_seg_v = 0;
    pb_flush = 0;
    open_q = 0;
    make_packets(600);
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);
    while (tokens.size() > 0 || open_q) begin
      @(posedge clk);
      cycle++;
      pb_flush <= 0;
      if (flush_every != 0 && cycle % flush_every == 0) begin
        // a new far epoch: every word written is dropped, and so is the rest of an open packet,
        // whose later bursts come without SOP
        pb_flush <= 1;
        cw_valid <= 0;
        cw_seg_v <= 0;
        flushes++;
        repeat (placed - delivered) begin
          void'(expect_words.pop_front());
          void'(expect_eop.pop_front());
        end
        delivered = placed;
        // the rest of the open packet is still placed later, so it counts as taken already
        if (!last_placed_eop) begin
          while (expect_eop.size() > 0 && !expect_eop[0]) begin
            void'(expect_words.pop_front());
            void'(expect_eop.pop_front());
            delivered++;
          end
          void'(expect_words.pop_front());
          void'(expect_eop.pop_front());
          delivered++;
          last_placed_eop = 1;
        end
        continue;
      end
      if (pb_room && $urandom_range(9) != 0) begin
        next_beat(d, v, c, lo, n, f, s, l, e);
        cw_valid <= 1;
        cw_data <= d;
        cw_seg_v <= v;
        cw_seg_ch <= c;
        cw_seg_lo <= lo;
        cw_seg_n <= n;
        cw_seg_first <= f;
        cw_seg_sop <= s;
        cw_seg_last <= l;
        cw_seg_eop <= e;
      end else begin
        cw_valid <= 0;
        cw_seg_v <= 0;
      end
    end
    @(posedge clk);
    cw_valid <= 0;
    cw_seg_v <= 0;
    repeat (2000) @(posedge clk);
    if (expect_words.size() != 0) fail($sformatf("%0d words never delivered", expect_words.size()));
    if (pb_words != 0) fail($sformatf("%0d words left in the buffer", pb_words));
    $display("%0d words of channel %0d delivered, %0d sent, %0d rows", delivered, Channel,
             sent_words, Rows);
    if (delivered == 0) fail("no words delivered");
    if (flush_every != 0) $display("%0d flushes", flushes);
    if (TagCheck != 0) begin
      $display("%0d packets of %0d words of another epoch dropped", stale_packets, stale_words);
      if (stale_packets == 0) fail("no packet of another epoch");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end


  // consumer: random pops within the words offered
  logic [4:0] want;
  always @(posedge clk)
    want <= ($urandom_range(
        999
    ) < pop_permille) ? 5'($urandom_range(
        16
    )) : 5'd0;
  assign pb_rd_pop = (!rst_n || pb_flush) ? 5'd0 : (want < pb_rd_avail) ? want : pb_rd_avail;

  always @(negedge clk) begin
    if (rst_n) begin
      if (pb_rd_pop > pb_rd_avail) fail("pop beyond avail");
      for (int i = 0; i < pb_rd_pop; i++) begin
        if (expect_words.size() == 0) fail("word delivered that was never sent");
        else begin
          if (pb_rd_data[64*i+:64] != expect_words[0])
            fail($sformatf("word %0d: %h expected %h", i, pb_rd_data[64*i+:64], expect_words[0]));
          if (pb_rd_eop[i] != expect_eop[0])
            fail($sformatf(
                 "word %0d %h: end flag %0d expected %0d",
                 i,
                 expect_words[0],
                 pb_rd_eop[i],
                 expect_eop[0]
                 ));
          void'(expect_words.pop_front());
          delivered++;
          void'(expect_eop.pop_front());
        end
      end
    end
  end

endmodule
