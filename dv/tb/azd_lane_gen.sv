module azd_lane_gen
  import azd_tb_pkg::*;
#(
    parameter int LANES = 16,
    parameter string NAME = "lane_gen"
) (
    input logic clk,
    input logic active,
    output logic [LANES*64-1:0] data
);

  // configuration
  int mf_len;
  int burst_max_words;
  int max_packet_bytes;
  int channels;

  // deliberate format faults, to show that the monitors catch them
  int fault;

  // lane map: map8_request takes effect at the next metaframe, announced by MAP_ECHO in the diagnostic word
  bit map8_request;
  bit map8;
  bit [LANES-1:0] map_lanes;

  // gearbox and metaframe, shared by every lane
  bit [255:0] lane_buf[LANES];
  int lane_count;
  int position;
  bit [57:0] scrambler[LANES];
  bit [31:0] crc32[LANES];
  int disparity[LANES];

  // word stream
  bit [63:0] words[$];
  bit word_ctrl[$];
  bit [23:0] accumulator;
  int chunk;
  bit [3:0] pending_eopf;
  bit calendar[AZD_CAL_ENTRIES];
  longint unsigned beats;
  burst_t bursts[$];

  initial begin
    mf_len = 256;
    burst_max_words = 32;
    max_packet_bytes = 600;
    channels = AZD_PKT_CHANNELS;
    fault = 0;
    map8_request = 0;
    map8 = 0;
    map_lanes = '1;
    lane_count = 0;
    position = 0;
    accumulator = AZD_CRC24_INIT;
    chunk = 0;
    pending_eopf = AZD_EOPF_NONE;
    beats = 0;
    data = '0;
    for (int e = 0; e < AZD_CAL_ENTRIES; e++) calendar[e] = e < AZD_CHANNELS;
    for (int l = 0; l < LANES; l++) begin
      lane_buf[l] = '0;
      scrambler[l] = lane_seed(l);
      crc32[l] = AZD_CRC32_INIT;
      disparity[l] = 0;
    end
  end

  function automatic void push_control(bit [63:0] word);
    word[AZD_CW_RSTCAL] = chunk == 0;
    for (int j = 0; j < AZD_CAL_PER_WORD; j++)
    word[AZD_CW_CAL_HI-j] = calendar[AZD_CAL_PER_WORD*chunk+j];
    chunk = (chunk + 1) % AZD_CAL_WORDS;
    // bit 8 is flipped, above the sequence fold, which a monitor that has not seen the beat's
    // number takes from the word itself
    word[AZD_CW_CRC_HI:AZD_CW_CRC_LO] = crc24_word(accumulator, crc_field_zero(word)) ^
        (24'(fault == 2) << 8);
    accumulator = AZD_CRC24_INIT;
    words.push_back(word);
    word_ctrl.push_back(1);
  endfunction

  function automatic void push_data(bit [63:0] word);
    accumulator = crc24_word(accumulator, word);
    words.push_back(word);
    word_ctrl.push_back(0);
  endfunction

  // one packet of random length on a random channel, split at BurstMax
  function automatic void push_packet();
    int bytes;
    int channel;
    int left;
    int burst_words;
    bit [63:0] word;
    burst_t entry;
    bytes = 1 + $urandom_range(max_packet_bytes - 1);
    channel = $urandom_range(channels - 1);
    left = bytes;
    while (left > 0) begin
      burst_words = (left + 7) / 8;
      if (burst_words > burst_max_words) burst_words = burst_max_words;
      word = '0;
      word[AZD_CW_KIND_HI:AZD_CW_KIND_LO] = (left == bytes) ? AZD_CW_BURST_SOP : AZD_CW_BURST;
      word[AZD_CW_EOPF_HI:AZD_CW_EOPF_LO] = pending_eopf;
      word[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO] = 8'(channel);
      push_control(word);
      for (int w = 0; w < burst_words; w++) push_data({$urandom, $urandom});
      entry.channel = channel;
      entry.sop = left == bytes;
      entry.words = burst_words;
      if (left <= 8 * burst_words) begin
        entry.eop = 1;
        entry.bytes = left;
        pending_eopf = {1'b1, 3'(left - 8 * (burst_words - 1))};
        left = 0;
      end else begin
        entry.eop = 0;
        entry.bytes = 8 * burst_words;
        pending_eopf = AZD_EOPF_NONE;
        left -= 8 * burst_words;
      end
      entry.error = 0;
      entry.cycle = 0;
      bursts.push_back(entry);
    end
  endfunction

  function automatic void push_idle();
    bit [63:0] word;
    word = '0;
    word[AZD_CW_KIND_HI:AZD_CW_KIND_LO] = AZD_CW_IDLE;
    word[AZD_CW_EOPF_HI:AZD_CW_EOPF_LO] = fault == 6 ? 4'b0010 : pending_eopf;
    pending_eopf = AZD_EOPF_NONE;
    push_control(word);
  endfunction

  function automatic bit [66:0] framed(int l, bit [1:0] header, bit [63:0] payload);
    bit [66:0] block;
    block = make_block(header, payload, fault == 1 ? -disparity[l] : disparity[l]);
    disparity[l] += block_disparity(block);
    return block;
  endfunction

  function automatic bit [66:0] next_block(int l, bit [63:0] row_word, bit row_ctrl);
    bit [63:0] word;
    if (position == AZD_MF_POS_SYNC) begin
      crc32[l] = crc32_word(AZD_CRC32_INIT, AZD_SYNC_WORD);
      return framed(l, AZD_FRM_CTRL, AZD_SYNC_WORD);
    end
    if (position == AZD_MF_POS_SCRAM) begin
      word = {AZD_FTYPE_SCRAM, scrambler[l] ^ 58'(fault == 3)};
      crc32[l] = crc32_word(crc32[l], word);
      return framed(l, AZD_FRM_CTRL, word);
    end
    if (position == AZD_MF_POS_SKIP)
      return framed(l, fault == 5 ? AZD_FRM_DATA : AZD_FRM_CTRL, AZD_SKIP_WORD);
    if (position == mf_len - 1) begin
      word = {AZD_FTYPE_DIAG, 26'(l), 32'd0};
      word[AZD_DIAG_MAP_ECHO] = map8_request;
      word[31:0] = crc32_word(crc32[l], word) ^ 32'(fault == 4);
      return framed(l, AZD_FRM_CTRL, scramble_word(word, scrambler[l]));
    end
    crc32[l] = crc32_word(crc32[l], row_word);
    return framed(l, row_ctrl ? AZD_FRM_CTRL : AZD_FRM_DATA, scramble_word(row_word, scrambler[l]));
  endfunction

  // a variable bound keeps the per-lane body rolled in the generated model
  int lane_count_var = LANES;

  always @(posedge clk) begin
    bit [66:0] block;
    bit payload;
    int taken;
    int logical;
    if (active) begin
      if (lane_count < 64) begin
        payload = position > AZD_MF_POS_SKIP && position < mf_len - 1;
        if (position == AZD_MF_POS_SYNC) map8 = map8_request;
        taken = map8 ? LANES / 2 : LANES;
        if (payload) begin
          while (words.size() < taken) begin
            if ($urandom_range(9) == 0) push_idle();
            else push_packet();
          end
          beats++;
        end
        logical = 0;
        for (int l = 0; l < lane_count_var; l++) begin
          if (!payload) block = next_block(l, 64'd0, 1'b0);
          else if (map8 && !map_lanes[l]) block = next_block(l, 64'h8000_0000_0029_C245, 1'b1);
          else begin
            block = next_block(l, words[logical], word_ctrl[logical]);
            logical++;
          end
          lane_buf[l] = (lane_buf[l] << 67) | 256'(block);
        end
        if (payload)
          for (int i = 0; i < taken; i++) begin
            void'(words.pop_front());
            void'(word_ctrl.pop_front());
          end
        lane_count += 67;
        position = (position + 1 == mf_len) ? 0 : position + 1;
      end
      for (int l = 0; l < lane_count_var; l++) data[l*64+:64] <= lane_buf[l][lane_count-1-:64];
      lane_count -= 64;
    end
  end

endmodule
