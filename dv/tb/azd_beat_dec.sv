module azd_beat_dec
  import azd_tb_pkg::*;
  import azd_ref_pkg::*;
#(
    parameter bit CHECK_FIELDS = 1,
    parameter bit STRICT = 1,
    parameter int DIR = -1,
    parameter bit SEQ_FOLD = 1,
    parameter string NAME = "beat_dec"
) (
    input logic clk,
    input logic restart_in,
    input logic valid,
    input logic [AZD_BEAT_W-1:0] data,
    input logic [AZD_BEAT_WORDS-1:0] ctrl
);


  // word accounting per channel
  longint unsigned ch_words[AZD_CHANNELS];
  longint unsigned ch_bursts[AZD_CHANNELS];
  longint unsigned ch_packets[AZD_CHANNELS];

  // bursts recorded for directed tests
  bit record;
  burst_t bursts[$];

  // burst rules, in words; spacing counts the words between consecutive burst words
  int burst_short_words;
  int burst_max_words;
  int burst_min_words;
  bit burst_min_enable;
  bit split_check;
  int spacing;
  int packet_bursts[AZD_CHANNELS][$];
  bit packet_open[AZD_CHANNELS];

  // crc24 accumulation and burst state
  bit [23:0] accumulator;
  bit accumulator_valid;

  // beat numbers, known from a REPLAY_START on; -1 for a link beat or an unknown number
  int seq_next;
  int beat_seq;
  bit tracking;
  bit burst_open;
  int burst_channel;
  bit burst_sop;
  int burst_words;

  // calendar
  int chunk;
  bit calendar[AZD_CAL_ENTRIES];
  bit calendar_round;
  longint unsigned calendar_rounds;

  // statistics
  longint unsigned beats;
  longint unsigned link_beats;
  longint unsigned data_words;
  longint unsigned control_words;
  longint unsigned link_types[16];
  int crc_errors;
  int errors;
  bit quiet;
  longint unsigned cycle;

  initial begin
    record = 0;
    quiet = 0;
    burst_short_words = AZD_BURST_SHORT_DEFAULT;
    burst_max_words = AZD_BURST_MAX_DEFAULT;
    burst_min_words = AZD_BURST_MIN_DEFAULT;
    burst_min_enable = 1;
    split_check = CHECK_FIELDS && !$test$plusargs("no_split_check");
    clear();
  end

  function automatic void clear();
    for (int c = 0; c < AZD_CHANNELS; c++) begin
      ch_words[c]   = 0;
      ch_bursts[c]  = 0;
      ch_packets[c] = 0;
    end
    for (int i = 0; i < AZD_CAL_ENTRIES; i++) calendar[i] = 0;
    for (int i = 0; i < 16; i++) link_types[i] = 0;
    bursts.delete();
    restart();
    calendar_rounds = 0;
    beats = 0;
    link_beats = 0;
    data_words = 0;
    control_words = 0;
    crc_errors = 0;
    errors = 0;
    cycle = 0;
  endfunction

  // forget stream state, for a reset of the transmitter
  function automatic void restart();
    accumulator = AZD_CRC24_INIT;
    accumulator_valid = 0;
    seq_next = -1;
    beat_seq = -1;
    tracking = 0;
    burst_open = 0;
    chunk = -1;
    calendar_round = 0;
    spacing = -1;
    for (int c = 0; c < AZD_CHANNELS; c++) begin
      packet_bursts[c].delete();
      packet_open[c] = 0;
    end
  endfunction

  // bursts of a packet follow the sizing rule of its length
  function automatic void split_rule(int channel, burst_t entry);
    int total;
    int left;
    int expected  [$];
    int max_bytes;
    int min_bytes;
    if (entry.sop) begin
      packet_bursts[channel].delete();
      packet_open[channel] = 1;
    end
    if (!packet_open[channel]) return;
    packet_bursts[channel].push_back(entry.bytes);
    if (!entry.eop) return;
    packet_open[channel] = 0;
    if (!split_check || channel >= AZD_PKT_CHANNELS) return;
    total = 0;
    foreach (packet_bursts[channel][i]) total += packet_bursts[channel][i];
    max_bytes = 8 * burst_max_words;
    min_bytes = 8 * burst_min_words;
    left = total;
    while (left > 0)
    if (burst_min_enable && left >= max_bytes + min_bytes) begin
      expected.push_back(max_bytes);
      left -= max_bytes;
    end else if (burst_min_enable && left > max_bytes) begin
      expected.push_back(max_bytes - min_bytes);
      left -= max_bytes - min_bytes;
    end else if (!burst_min_enable && left > max_bytes) begin
      expected.push_back(max_bytes);
      left -= max_bytes;
    end else begin
      expected.push_back(left);
      left = 0;
    end
    if (expected != packet_bursts[channel])
      fail($sformatf(
           "channel %0d: %0d-byte packet sent as bursts %p, sizing rule gives %p",
           channel,
           total,
           packet_bursts[channel],
           expected
           ));
  endfunction

  function automatic void fail(string what);
    errors++;
    if (STRICT && !quiet) tb_error($sformatf("%s cycle %0d: %s", NAME, cycle, what));
  endfunction

  function automatic void close_burst(bit [3:0] eopf);
    burst_t entry;
    bit eop;
    eop = eopf[AZD_EOPF_EOP] || eopf == AZD_EOPF_ERR;
    if (!burst_open) begin
      if (tracking && eopf != AZD_EOPF_NONE)
        fail($sformatf("EOP_Format %b with no open burst", eopf));
      return;
    end
    if (eopf[AZD_EOPF_EOP] && burst_words == 0) fail("EOP on an empty burst");
    entry.channel = burst_channel;
    entry.sop = burst_sop;
    entry.eop = eop;
    entry.error = eopf == AZD_EOPF_ERR;
    entry.words = burst_words;
    entry.bytes = eopf[AZD_EOPF_EOP] ? 8 * (burst_words - 1) + eop_last_bytes(eopf) :
        8 * burst_words;
    entry.cycle = cycle;
    ch_bursts[burst_channel]++;
    if (eop) ch_packets[burst_channel]++;
    if (record) bursts.push_back(entry);
    split_rule(burst_channel, entry);
    if (DIR >= 0 && refm != null) refm.lane_burst(DIR, burst_channel, burst_words);
    burst_open = 0;
  endfunction

  function automatic void calendar_word(bit [63:0] word);
    if (word[AZD_CW_RSTCAL]) begin
      if (STRICT && chunk >= 0 && chunk != AZD_CAL_WORDS - 1)
        fail($sformatf("reset-calendar bit after chunk %0d", chunk));
      chunk = 0;
    end else if (chunk >= 0) begin
      chunk++;
      if (chunk >= AZD_CAL_WORDS) begin
        fail("calendar chunk 5 without the reset-calendar bit");
        chunk = -1;
        return;
      end
    end
    if (chunk < 0) return;
    for (int j = 0; j < AZD_CAL_PER_WORD; j++)
    calendar[AZD_CAL_PER_WORD*chunk+j] = word[AZD_CW_CAL_HI-j];
    if (chunk == AZD_CAL_WORDS - 1) begin
      for (int e = AZD_CHANNELS; e < AZD_CAL_ENTRIES; e++)
      if (calendar[e]) fail($sformatf("calendar entry %0d is set", e));
      if (!calendar[AZD_CH_AXI_RSP]) fail("calendar entry 65 is sent 0");
      calendar_round = 1;
      calendar_rounds++;
    end
  endfunction

  function automatic void control_word(bit [63:0] word);
    bit [ 2:0] kind;
    bit [23:0] expected;
    control_words++;
    if (!word[63]) begin
      fail($sformatf("unknown control form %h", word));
      return;
    end
    kind = word[AZD_CW_KIND_HI:AZD_CW_KIND_LO];

    // link words are transparent to the accumulation
    if (kind == AZD_CW_LINK) begin
      if (!ltype_known(word[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO]))
        fail($sformatf("unknown link type %h", word[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO]));
      link_types[word[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO]]++;
      if (CHECK_FIELDS) begin
        expected = crc24_word(AZD_CRC24_INIT, crc_field_zero(word));
        if (expected != word[AZD_CW_CRC_HI:AZD_CW_CRC_LO]) begin
          crc_errors++;
          fail($sformatf("link word %h CRC24, expected %h", word, expected));
        end
        calendar_word(word);
      end
      if (word[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO] == AZD_LTYPE_REPLAY_START) begin
        // a replay resends bursts from mid-stream, so the egress shape can no longer be followed
        if (DIR >= 0 && refm != null) refm.shape_check = 0;
        accumulator = AZD_CRC24_INIT;
        accumulator_valid = 1;
        tracking = 0;
        burst_open = 0;
        spacing = -1;
        for (int c = 0; c < AZD_CHANNELS; c++) begin
          packet_bursts[c].delete();
          packet_open[c] = 0;
        end
      end
      return;
    end

    // burst and idle words
    if (spacing >= 0 && !(kind == AZD_CW_BURST || kind == AZD_CW_BURST_SOP)) spacing++;
    if (CHECK_FIELDS) begin
      // a numbered beat adds its number to the remainder; with the number unknown only the
      // bits above it are checked
      expected = crc24_word(accumulator, crc_field_zero(word));
      if (SEQ_FOLD && beat_seq >= 0) expected ^= 24'(beat_seq);
      else if (SEQ_FOLD) expected[AZD_SEQ_W-1:0] = word[AZD_SEQ_W-1:0];
      if (accumulator_valid && expected != word[AZD_CW_CRC_HI:AZD_CW_CRC_LO]) begin
        crc_errors++;
        fail($sformatf("control word %h CRC24, expected %h", word, expected));
      end
      calendar_word(word);
    end
    accumulator = AZD_CRC24_INIT;
    accumulator_valid = 1;
    if (!eopf_known(word[AZD_CW_EOPF_HI:AZD_CW_EOPF_LO]))
      fail($sformatf("reserved EOP_Format in %h", word));
    close_burst(word[AZD_CW_EOPF_HI:AZD_CW_EOPF_LO]);
    if (kind == AZD_CW_BURST || kind == AZD_CW_BURST_SOP) begin
      if (word[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO] >= AZD_CHANNELS) begin
        fail($sformatf("burst word for channel %0d", word[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO]));
        return;
      end
      if (CHECK_FIELDS && spacing >= 0 && spacing < burst_short_words)
        fail($sformatf(
             "%0d words between burst words, BurstShort gives %0d", spacing, burst_short_words));
      spacing = 0;
      burst_open = 1;
      burst_channel = int'(word[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO]);
      burst_sop = word[AZD_CW_SOP];
      burst_words = 0;
    end
    tracking = 1;
  endfunction

  function automatic void data_word(bit [63:0] word);
    data_words++;
    if (spacing >= 0) spacing++;
    if (CHECK_FIELDS) accumulator = crc24_word(accumulator, word);
    if (burst_open) begin
      burst_words++;
      ch_words[burst_channel]++;
    end else if (tracking) fail("data word outside a burst");
  endfunction

  // a variable bound keeps the per-word body rolled in the generated model
  int beat_words = AZD_BEAT_WORDS;

  // word trace for debugging on the lane decoders, +trace_from=<cycle> +trace_to=<cycle>
  longint unsigned trace_first = 1;
  longint unsigned trace_last = 0;
  initial
    if (CHECK_FIELDS) begin
      void'($value$plusargs("trace_from=%d", trace_first));
      void'($value$plusargs("trace_to=%d", trace_last));
    end

  always @(posedge clk) begin
    cycle++;
    if (valid && cycle >= trace_first && cycle <= trace_last) begin
      $display("%s cycle %0d chunk %0d tracking %0d", NAME, cycle, chunk, tracking);
      for (int i = 0; i < beat_words; i++)
      $display(
          "%s cycle %0d word %0d %s %h", NAME, cycle, i, ctrl[i] ? "ctrl" : "data", data[64*i+:64]
      );
    end
    if (restart_in) restart();
    else if (valid) begin
      beats++;
      beat_seq = -1;
      if (ctrl == '1 && data[63:61] == AZD_CW_LINK) begin
        link_beats++;
        if (data[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO] == AZD_LTYPE_REPLAY_START)
          seq_next = int'(data[AZD_CW_SEQ_HI:AZD_CW_SEQ_LO]);
      end else if (seq_next >= 0) begin
        beat_seq = seq_next;
        seq_next = (seq_next + 1) % 256;
      end
      for (int i = 0; i < beat_words; i++) begin
        if (ctrl[i]) control_word(data[64*i+:64]);
        else data_word(data[64*i+:64]);
      end
    end
  end

endmodule
