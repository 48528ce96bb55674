module azd_lane_mon
  import azd_tb_pkg::*;
#(
    parameter int LANES = 16,
    parameter bit STRICT = 1,
    parameter string NAME = "lane_mon"
) (
    input logic clk,
    input logic active,
    input logic [LANES*64-1:0] data,
    output logic row_restart,
    output logic row_valid,
    output logic [AZD_BEAT_W-1:0] row_data,
    output logic [AZD_BEAT_WORDS-1:0] row_ctrl
);


  // configuration, set by the test
  int mf_len;
  bit check_disparity;
  bit rows_enable;

  // block lock
  bit [255:0] lane_buf[LANES];
  int lane_count[LANES];
  bit locked[LANES];
  int good[LANES];
  int bad[LANES];
  int window[LANES];

  // disparity, true running value is offset + sum for some offset in [offset_lo, offset_hi]
  longint disp_sum[LANES];
  longint offset_lo[LANES];
  longint offset_hi[LANES];
  longint disp_max_excursion[LANES];

  // metaframe
  bit sync_seen[LANES];
  bit mf_locked[LANES];
  int position[LANES];
  bit expect_skip[LANES];
  bit [57:0] descrambler[LANES];
  bit descrambler_valid[LANES];
  bit [31:0] crc32[LANES];
  bit [25:0] diag_fields[LANES];
  bit diag_fields_valid[LANES];

  // statistics
  longint unsigned blocks[LANES];
  int lock_losses[LANES];
  int skips[LANES];
  int syncs[LANES];
  int crc32_errors[LANES];
  int mf_losses[LANES];
  int scrambler_mismatches[LANES];
  int framing_errors[LANES];
  int errors;
  bit quiet;
  longint unsigned cycle;
  longint unsigned sync_cycle[LANES];

  // lane map: the metaframe after a diagnostic word with MAP_ECHO set is sent on the 8-lane map made of the
  // lowest eight lanes that the far receiver reports healthy
  localparam bit [63:0] UnusedLaneWord = 64'h8000_0000_0029_C245;
  // an 8-lane build always sends two rows per beat on all of its lanes
  localparam bit Fixed8 = LANES == AZD_BEAT_WORDS / 2;
  bit [15:0] peer_health;
  bit map8;
  bit map8_next;
  bit [LANES-1:0] map_lanes;
  bit half_row;
  bit [AZD_BEAT_W-1:0] half_data;
  bit [AZD_BEAT_WORDS-1:0] half_ctrl;
  int map_changes;

  // row assembly
  int unaligned_cycles;
  bit aligned;
  bit lane_emit[LANES];
  bit [63:0] lane_word[LANES];
  bit lane_ctrl[LANES];
  bit lane_sync[LANES];
  longint unsigned rows;

  initial begin
    mf_len = AZD_MF_LEN_DEFAULT;
    check_disparity = 1;
    rows_enable = STRICT;
    errors = 0;
    quiet = 0;
    cycle = 0;
    rows = 0;
    aligned = 0;
    unaligned_cycles = 0;
    peer_health = '1;
    map8 = Fixed8;
    map8_next = 0;
    map_lanes = '1;
    half_row = 0;
    map_changes = 0;
    row_valid = 0;
    row_restart = 0;
    restart_request = 0;
    row_data = '0;
    row_ctrl = '0;
    for (int l = 0; l < LANES; l++) reset_lane(l);
  end

  function automatic void reset_lane(int l);
    lane_buf[l] = '0;
    lane_count[l] = 0;
    locked[l] = 0;
    good[l] = 0;
    bad[l] = 0;
    window[l] = 0;
    disp_sum[l] = 0;
    offset_lo[l] = -AZD_DISP_BOUND;
    offset_hi[l] = AZD_DISP_BOUND;
    disp_max_excursion[l] = 0;
    sync_seen[l] = 0;
    mf_locked[l] = 0;
    position[l] = 0;
    expect_skip[l] = 0;
    descrambler[l] = '0;
    descrambler_valid[l] = 0;
    crc32[l] = AZD_CRC32_INIT;
    diag_fields[l] = '0;
    diag_fields_valid[l] = 0;
    blocks[l] = 0;
    lock_losses[l] = 0;
    skips[l] = 0;
    syncs[l] = 0;
    crc32_errors[l] = 0;
    mf_losses[l] = 0;
    scrambler_mismatches[l] = 0;
    framing_errors[l] = 0;
    sync_cycle[l] = 0;
  endfunction

  // a reset of the transmitter: the next clock edge drops lock on every lane and restarts the decoder
  bit restart_request;
  function automatic void request_restart();
    restart_request = 1;
  endfunction

  function automatic void restart();
    for (int l = 0; l < LANES; l++) reset_lane(l);
    aligned = 0;
    unaligned_cycles = 0;
    map8 = Fixed8;
    map8_next = 0;
    map_lanes = '1;
    half_row = 0;
  endfunction

  function automatic void switch_map();
    int count;
    if (Fixed8 || map8_next == map8) return;
    map8 = map8_next;
    map_changes++;
    half_row  = 0;
    map_lanes = '1;
    if (!map8) return;
    map_lanes = '0;
    count = 0;
    for (int l = 0; l < LANES && count < LANES / 2; l++)
    if (peer_health[l]) begin
      map_lanes[l] = 1;
      count++;
    end
    if (count < LANES / 2) fail(0, $sformatf("8-lane map with far health %h", peer_health));
  endfunction

  // a row on the active lanes, two rows per beat on the 8-lane map
  function automatic void map_row(output bit valid, output bit [AZD_BEAT_W-1:0] beat,
                                  output bit [AZD_BEAT_WORDS-1:0] beat_ctrl);
    int logical;
    valid = 0;
    beat = '0;
    beat_ctrl = '0;
    if (!map8) begin
      for (int l = 0; l < LANES; l++) begin
        beat[l*64+:64] = lane_word[l];
        beat_ctrl[l]   = lane_ctrl[l];
      end
      valid = 1;
      return;
    end
    logical = half_row ? AZD_BEAT_WORDS / 2 : 0;
    for (int l = 0; l < LANES; l++) begin
      if (map_lanes[l]) begin
        half_data[logical*64+:64] = lane_word[l];
        half_ctrl[logical] = lane_ctrl[l];
        logical++;
      end else if (!lane_ctrl[l] || lane_word[l] != UnusedLaneWord)
        fail(l, $sformatf("lane outside the 8-lane map carries %h", lane_word[l]));
    end
    if (half_row) begin
      beat = half_data;
      beat_ctrl = half_ctrl;
      valid = 1;
    end
    half_row = !half_row;
  endfunction

  function automatic void fail(int l, string what);
    errors++;
    if (STRICT && !quiet) tb_error($sformatf("%s lane %0d cycle %0d: %s", NAME, l, cycle, what));
  endfunction

  function automatic void disparity_block(int l, bit [66:0] block);
    int sent;
    int plain;
    sent  = block_disparity(block);
    plain = block[66] ? -sent : sent;

    // inversion rule as a bound on the unknown starting value
    if (block[66]) begin
      if (plain > 0)
        offset_lo[l] = (1 - disp_sum[l] > offset_lo[l]) ? 1 - disp_sum[l] : offset_lo[l];
      else offset_hi[l] = (-1 - disp_sum[l] < offset_hi[l]) ? -1 - disp_sum[l] : offset_hi[l];
    end else begin
      if (plain > 0) offset_hi[l] = (-disp_sum[l] < offset_hi[l]) ? -disp_sum[l] : offset_hi[l];
      else offset_lo[l] = (-disp_sum[l] > offset_lo[l]) ? -disp_sum[l] : offset_lo[l];
    end
    disp_sum[l] += sent;

    // running value within the bound
    if (AZD_DISP_BOUND - disp_sum[l] < offset_hi[l]) offset_hi[l] = AZD_DISP_BOUND - disp_sum[l];
    if (-AZD_DISP_BOUND - disp_sum[l] > offset_lo[l]) offset_lo[l] = -AZD_DISP_BOUND - disp_sum[l];
    if (offset_lo[l] > offset_hi[l]) begin
      fail(l, $sformatf(
           "running disparity: no starting value explains the inversion bits within +/-%0d (sum %0d)",
           AZD_DISP_BOUND,
           disp_sum[l]
           ));
      offset_lo[l] = -AZD_DISP_BOUND - disp_sum[l];
      offset_hi[l] = AZD_DISP_BOUND - disp_sum[l];
    end
  endfunction

  function automatic void emit(int l, bit [63:0] word, bit ctrl);
    lane_emit[l] = 1;
    lane_word[l] = word;
    lane_ctrl[l] = ctrl;
  endfunction

  function automatic void lose_metaframe(int l, string what);
    if (mf_locked[l]) fail(l, what);
    if (sync_seen[l]) mf_losses[l]++;
    sync_seen[l] = 0;
    mf_locked[l] = 0;
    descrambler_valid[l] = 0;
  endfunction

  function automatic void process_block(int l, bit [66:0] block);
    bit [1:0] header;
    bit [63:0] payload;
    bit [63:0] plain;
    bit control;
    header  = block[65:64];
    payload = block[66] ? ~block[63:0] : block[63:0];
    control = header == AZD_FRM_CTRL;
    blocks[l]++;
    if (check_disparity) disparity_block(l, block);

    // skip words
    if (control && payload == AZD_SKIP_WORD) begin
      skips[l]++;
      if (STRICT && !expect_skip[l] && mf_locked[l])
        fail(l, "skip word outside metaframe position 2");
      expect_skip[l] = 0;
      return;
    end
    if (STRICT && expect_skip[l]) fail(l, "no skip word after the scrambler-state word");
    expect_skip[l] = 0;

    // sync word
    if (control && payload == AZD_SYNC_WORD) begin
      if (sync_seen[l] && position[l] != mf_len - 2)
        lose_metaframe(l, $sformatf(
                       "sync word at position %0d, expected %0d", position[l] + 1, mf_len - 1));
      syncs[l]++;
      sync_cycle[l] = cycle;
      mf_locked[l] = sync_seen[l];
      sync_seen[l] = 1;
      position[l] = 0;
      crc32[l] = crc32_word(AZD_CRC32_INIT, payload);
      lane_sync[l] = 1;
      return;
    end
    if (!sync_seen[l]) return;
    position[l]++;

    // scrambler-state word
    if (position[l] == 1) begin
      if (!control || payload[AZD_FTYPE_HI:AZD_FTYPE_LO] != AZD_FTYPE_SCRAM) begin
        lose_metaframe(l, "no scrambler-state word after sync");
        return;
      end
      if (descrambler_valid[l] && descrambler[l] != payload[57:0]) begin
        scrambler_mismatches[l]++;
        fail(l, $sformatf(
             "scrambler state %h, running descrambler %h", payload[57:0], descrambler[l]));
      end
      descrambler[l] = payload[57:0];
      descrambler_valid[l] = 1;
      crc32[l] = crc32_word(crc32[l], payload);
      expect_skip[l] = STRICT;
      return;
    end
    if (position[l] > mf_len - 2) begin
      lose_metaframe(l, "metaframe longer than its length");
      return;
    end
    plain = scramble_word(payload, descrambler[l]);

    // diagnostic word
    if (position[l] == mf_len - 2) begin
      if (!control || plain[AZD_FTYPE_HI:AZD_FTYPE_LO] != AZD_FTYPE_DIAG) begin
        framing_errors[l]++;
        fail(l, $sformatf("no diagnostic word at the end of the metaframe (%h)", plain));
        return;
      end
      crc32[l] = crc32_word(crc32[l], {plain[63:32], 32'd0});
      if (crc32[l] != plain[31:0]) begin
        crc32_errors[l]++;
        fail(l, $sformatf("diagnostic CRC32 %h, computed %h", plain[31:0], crc32[l]));
      end else begin
        diag_fields[l] = plain[57:32];
        if (l == 0) map8_next = plain[AZD_DIAG_MAP_ECHO];
        diag_fields_valid[l] = 1;
      end
      return;
    end

    // payload word
    crc32[l] = crc32_word(crc32[l], plain);
    if (control && !plain[63]) begin
      framing_errors[l]++;
      fail(l, $sformatf("control word with bit 63 clear in the payload (%h)", plain));
    end
    if (!control && header != AZD_FRM_DATA) begin
      framing_errors[l]++;
      fail(l, "bad framing bits");
    end
    if (descrambler_valid[l]) emit(l, plain, control);
  endfunction

  function automatic void lane_cycle(int l, bit [63:0] word);
    bit [66:0] block;
    bit valid;
    lane_buf[l] = (lane_buf[l] << 64) | 256'(word);
    lane_count[l] += 64;
    while (lane_count[l] >= 67) begin
      block = lane_buf[l][lane_count[l]-1-:67];
      valid = block[65:64] == AZD_FRM_DATA || block[65:64] == AZD_FRM_CTRL;
      if (!locked[l]) begin
        if (valid) begin
          lane_count[l] -= 67;
          good[l]++;
          if (good[l] >= AZD_BLK_LOCK_GOOD) begin
            locked[l] = 1;
            bad[l] = 0;
            window[l] = 0;
          end
        end else begin
          lane_count[l] -= 1;
          good[l] = 0;
        end
        continue;
      end
      lane_count[l] -= 67;
      window[l]++;
      if (!valid) begin
        bad[l]++;
        framing_errors[l]++;
        fail(l, "invalid framing header");
      end
      if (bad[l] >= AZD_BLK_UNLOCK_BAD) begin
        locked[l] = 0;
        good[l]   = 0;
        lock_losses[l]++;
        lose_metaframe(l, "block lock lost");
        offset_lo[l] = -AZD_DISP_BOUND;
        offset_hi[l] = AZD_DISP_BOUND;
        disp_sum[l]  = 0;
        continue;
      end
      if (window[l] >= AZD_BLK_UNLOCK_WINDOW) begin
        window[l] = 0;
        bad[l] = 0;
      end
      process_block(l, block);
    end
  endfunction

  // a variable bound keeps the per-lane body rolled in the generated model
  int lane_count_var = LANES;

  always @(posedge clk) begin
    int emitted;
    int synced;
    cycle++;
    row_valid   <= 0;
    row_restart <= restart_request;
    if (restart_request) begin
      restart();
      restart_request = 0;
    end else if (active) begin
      for (int l = 0; l < lane_count_var; l++) begin
        lane_emit[l] = 0;
        lane_sync[l] = 0;
        lane_cycle(l, data[l*64+:64]);
      end
      emitted = 0;
      synced  = 0;
      for (int l = 0; l < lane_count_var; l++) begin
        emitted += int'(lane_emit[l]);
        synced += int'(lane_sync[l]);
      end
      if (rows_enable) begin
        if (!aligned) begin
          if (synced == LANES) aligned = 1;
          else if (synced != 0) unaligned_cycles++;
          if (unaligned_cycles == 3 * LANES) begin
            string text;
            text = "";
            for (int l = 0; l < LANES; l++)
            text = {text, $sformatf(" %0d:%0d", l, syncs[l] == 0 ? -1 : longint'(sync_cycle[l]))};
            fail(0, {"transmit lanes send sync in different cycles; last sync cycle per lane", text
                 });
          end
        end else if ((emitted != 0 && emitted != LANES) || (synced != 0 && synced != LANES)) begin
          fail(0, $sformatf("transmit lanes out of step (%0d words, %0d syncs)", emitted, synced));
          aligned = 0;
        end else begin
          if (synced == LANES) switch_map();
          if (synced == LANES && Fixed8) half_row = 0;
          if (emitted == LANES) begin
            bit valid;
            bit [AZD_BEAT_W-1:0] beat;
            bit [AZD_BEAT_WORDS-1:0] beat_ctrl;
            map_row(valid, beat, beat_ctrl);
            if (valid) begin
              row_data  <= beat;
              row_ctrl  <= beat_ctrl;
              row_valid <= 1;
            end
            rows++;
          end
        end
      end
    end
  end

endmodule
