module azd_phy_model
  import azd_tb_pkg::*;
#(
    parameter int LANES = 16,
    parameter string NAME = "phy"
) (
    input logic clk,
    input logic [LANES*64-1:0] tx_data,
    output logic [LANES*64-1:0] rx_data,
    output logic [LANES-1:0] rx_lock
);


  localparam int BufW = 4096;
  localparam int RetimerNetMax = 4;
  localparam int BaseBits = 256 + 67 * RetimerNetMax;
  localparam int StuckNone = 0;
  localparam int StuckZero = 1;
  localparam int StuckOne = 2;

  // delay line per lane, oldest bit at position count-1
  bit [BufW-1:0] delay_buf[LANES];
  int delay_count[LANES];
  int skew_blocks[LANES];

  // retimer per lane
  bit [255:0] rt_buf[LANES];
  int rt_count[LANES];
  bit rt_enable[LANES];
  bit rt_locked[LANES];
  int rt_good[LANES];
  int rt_bad[LANES];
  int rt_window[LANES];
  int rt_net[LANES];
  int rt_insert_permille;
  int rt_delete_permille;
  int rt_inserted[LANES];
  int rt_deleted[LANES];

  // targeted flips on house control or data blocks
  int target_left[LANES];
  int target_skip[LANES];
  int target_bit[LANES];
  bit [1:0] target_header[LANES];

  // impairments
  real error_rate[LANES];
  longint unsigned next_error[LANES];
  longint unsigned bit_pos[LANES];
  int burst_left[LANES];
  bit burst_first[LANES];
  int stuck[LANES];
  int lock_drop[LANES];
  bit lock_down[LANES];
  longint unsigned flips[LANES];

  // block edits on the retimed stream, placed by metaframe position
  localparam int EditSkipInsert = 0;
  localparam int EditSkipDelete = 1;
  localparam int EditFraming = 2;
  localparam int EditUnknown = 3;
  localparam int EditInversion = 4;
  localparam int EditScrambler = 5;
  localparam int EditCrc32 = 6;
  localparam int EditDrop = 7;
  localparam int EditRepeat = 8;
  localparam int EditBlockFraming = 9;

  // blocks that EditBlockFraming picks by kind; its value is twice the kind, plus 1 for framing 11
  localparam int BlockSync = 0;
  localparam int BlockScrambler = 1;
  localparam int BlockDiag = 2;
  localparam int BlockPayload = 3;
  localparam int BlockKinds = 4;
  // framing bits of whatever block is at the position set to 00 (value 0) or 11 (value 1)
  localparam int EditHeader = 10;
  localparam int EditKinds = 11;

  typedef struct {
    int  kind;
    int  position;
    int  value;
    bit  fix_crc32;
    bit  armed;
  } edit_t;

  bit track;
  bit debug;
  longint unsigned cycles;

  // each block given framing 00 or 11 by EditBlockFraming, and the cycle in which its framing bits
  // left for rx_data
  typedef struct {
    int lane;
    int kind;
    int position;
    longint unsigned metaframe;
    bit [63:0] payload;
    longint unsigned out_cycle;
  } framing_hit_t;
  framing_hit_t framing_hits[$];

  // one control word of the stream rewritten with its CRC24 repaired, so that only its form is wrong
  // for the beat around it: a burst word made an idle word (its data then follows an idle word), or an
  // idle word after the second burst word of a beat made a burst word of beat_edit_channel. Needs
  // tracked lanes without skew and a receiver on the full map of the build.
  localparam int BeatEditNone = 0;
  localparam int BeatEditBurstToIdle = 1;
  localparam int BeatEditThirdBurst = 2;
  typedef struct {
    int mode;
    int lane;
    int position;
    int bursts_before;
    bit [63:0] original;
    bit [63:0] rewritten;
    longint unsigned cycle;
  } beat_edit_t;
  int beat_edit_mode;
  int beat_edit_channel;
  beat_edit_t beat_edits_done[$];
  int beat_bursts;
  int beat_row_position;
  longint unsigned beat_row_cycle;
  bit beat_row_valid;
  bit damage[LANES];
  int damage_bit;

  // single flips aimed at one payload word of a lane, chosen before it reaches the model: a data
  // word by its descrambled content, the next burst or idle control word, or the next burst or idle
  // word with the reset-calendar bit on any lane
  localparam int AimNone = 0;
  localparam int AimData = 1;
  localparam int AimClosing = 2;
  localparam int AimResetCalendar = 3;
  int aim_kind[LANES];
  bit [63:0] aim_word[LANES];
  int aim_bit[LANES];
  int aimed_flips;

  // a CRC24 bit of every burst, idle or link word with the reset-calendar bit, so that no calendar
  // round passes while the other words do; the diagnostic CRC32 is kept whole
  localparam int CalDamageBit = 16;
  bit cal_damage;
  longint unsigned cal_damaged;

  // link words of the types in the mask damaged on an armed lane, until a word of the stop type passes
  bit link_damage[LANES];
  bit [15:0] link_damage_mask;
  bit [3:0] link_damage_stop;
  int link_damaged[LANES];
  edit_t edits[LANES][$];
  int edits_applied[EditKinds];
  int rt_position[LANES];
  longint unsigned rt_metaframes[LANES];
  bit [57:0] rt_in_state[LANES];
  bit [57:0] rt_out_state[LANES];
  bit rt_state_known[LANES];
  bit [31:0] rt_crc32[LANES];
  bit rt_dirty[LANES];

  // beat faults: a burst or idle word of the newest rows turned into the other kind with its CRC24
  // repaired, so that only its place is wrong; word i of a row is on lane i, so the map must hold
  // every lane
  localparam int BeatFaultNone = 0;
  localparam int BeatFaultThirdBurst = 1;
  localparam int BeatFaultIdleData = 2;
  localparam int BeatFaultIdleAtEnd = 3;
  int beat_fault_kind;
  bit beat_fault_numbered;
  int beat_faults_applied;
  int beat_fault_position;

  // edited unknown forms on their way through the delay line, and those that have left it
  typedef struct {
    int lane;
    int bits_left;
    bit impaired;
  } flight_t;
  flight_t flights[$];
  flight_t arrivals[$];

  // sequence gap: the newest three payload rows as sent, per lane
  localparam int GapRows = 3;
  bit gap_armed;
  int gaps_applied;
  int gap_position;
  longint unsigned push_count[LANES];
  bit [66:0] row_block[LANES][GapRows];
  bit [63:0] row_plain[LANES][GapRows];
  bit [57:0] row_state[LANES][GapRows];
  bit [31:0] row_crc32[LANES][GapRows];
  int row_position[LANES][GapRows];
  longint unsigned row_push[LANES][GapRows];

  initial begin
    for (int l = 0; l < LANES; l++) begin
      delay_buf[l] = '0;
      delay_count[l] = BaseBits;
      skew_blocks[l] = 0;
      rt_buf[l] = '0;
      rt_count[l] = 0;
      rt_enable[l] = 0;
      rt_locked[l] = 0;
      rt_good[l] = 0;
      rt_bad[l] = 0;
      rt_window[l] = 0;
      rt_net[l] = 0;
      rt_inserted[l] = 0;
      rt_deleted[l] = 0;
      target_left[l] = 0;
      target_skip[l] = 0;
      target_bit[l] = 0;
      target_header[l] = AZD_FRM_CTRL;
      error_rate[l] = 0.0;
      next_error[l] = 0;
      bit_pos[l] = 0;
      burst_left[l] = 0;
      burst_first[l] = 0;
      stuck[l] = StuckNone;
      lock_drop[l] = 0;
      lock_down[l] = 0;
      flips[l] = 0;
    end
    rt_insert_permille = 0;
    rt_delete_permille = 0;
    gap_armed = 0;
    gaps_applied = 0;
    gap_position = -1;
    beat_fault_kind = BeatFaultNone;
    beat_fault_numbered = 0;
    beat_faults_applied = 0;
    beat_fault_position = -1;
    for (int l = 0; l < LANES; l++) begin
      push_count[l] = 0;
      for (int r = 0; r < GapRows; r++) begin
        row_position[l][r] = -1;
        row_push[l][r] = 0;
      end
    end
    track = 0;
    debug = 0;
    cycles = 0;
    beat_edit_mode = BeatEditNone;
    beat_edit_channel = 0;
    beat_bursts = 0;
    beat_row_position = -1;
    beat_row_cycle = 0;
    beat_row_valid = 0;
    damage_bit = 0;
    for (int k = 0; k < EditKinds; k++) edits_applied[k] = 0;
    for (int l = 0; l < LANES; l++) begin
      rt_position[l] = -1;
      rt_metaframes[l] = 0;
      rt_in_state[l] = '0;
      rt_out_state[l] = '0;
      rt_state_known[l] = 0;
      rt_crc32[l] = '0;
      rt_dirty[l] = 0;
      damage[l] = 0;
      aim_kind[l] = AimNone;
      aim_word[l] = '0;
      aim_bit[l] = 0;
      link_damage[l] = 0;
      link_damaged[l] = 0;
    end
    aimed_flips = 0;
    cal_damage = 0;
    cal_damaged = 0;
    link_damage_mask = '0;
    link_damage_stop = '0;
    rx_data = '0;
    rx_lock = '1;
  end

  // configuration

  function automatic longint unsigned error_gap(real rate);
    real u;
    u = (real'($urandom) + 1.0) / 4294967297.0;
    return longint'(-$ln(u) / rate) + 1;
  endfunction

  function automatic void set_skew(int lane, int blocks);
    slip_bits(lane, 67 * (skew_blocks[lane] - blocks));
    skew_blocks[lane] = blocks;
  endfunction

  // positive removes bits from the stream, negative inserts random bits
  function automatic void slip_bits(int lane, int bits);
    foreach (flights[i])
    if (flights[i].lane == lane) begin
      if (bits > flights[i].bits_left - 67) flights[i].impaired = 1;
      flights[i].bits_left -= bits;
    end
    if (bits > 0) begin
      if (delay_count[lane] - bits < 64)
        $fatal(1, "TEST FAILED: %s lane %0d slip past the delay line", NAME, lane);
      delay_count[lane] -= bits;
    end else begin
      for (int i = 0; i < -bits; i++) begin
        delay_buf[lane][delay_count[lane]] = 1'($urandom);
        delay_count[lane]++;
      end
      if (delay_count[lane] > BufW - 256)
        $fatal(1, "TEST FAILED: %s lane %0d delay line overflow", NAME, lane);
    end
  endfunction

  // the next bits to leave the lane are sent twice
  function automatic void repeat_bits(int lane, int bits);
    foreach (flights[i]) if (flights[i].lane == lane) flights[i].bits_left += bits;
    for (int i = 0; i < bits; i++)
      delay_buf[lane][delay_count[lane]+bits-1-i] = delay_buf[lane][delay_count[lane]-1-i];
    delay_count[lane] += bits;
    if (delay_count[lane] > BufW - 256)
      $fatal(1, "TEST FAILED: %s lane %0d delay line overflow", NAME, lane);
  endfunction

  function automatic void slip_blocks(int lane, int blocks);
    slip_bits(lane, 67 * blocks);
  endfunction

  function automatic void set_error_rate(int lane, real rate);
    error_rate[lane] = rate;
    if (rate > 0.0) next_error[lane] = bit_pos[lane] + error_gap(rate);
  endfunction

  function automatic void set_error_rate_all(real rate);
    for (int l = 0; l < LANES; l++) set_error_rate(l, rate);
  endfunction

  function automatic void burst_error(int lane, int bits);
    burst_left[lane]  = bits;
    burst_first[lane] = 1;
  endfunction

  function automatic void stick(int lane, int value);
    stuck[lane] = value ? StuckOne : StuckZero;
  endfunction

  function automatic void damage_link_words(bit [15:0] mask, bit [3:0] stop);
    link_damage_mask = mask;
    link_damage_stop = stop;
    for (int l = 0; l < LANES; l++) link_damage[l] = 1;
  endfunction

  function automatic int link_words_damaged();
    int total;
    total = 0;
    for (int l = 0; l < LANES; l++) total += link_damaged[l];
    return total;
  endfunction

  function automatic void unstick(int lane);
    stuck[lane] = StuckNone;
  endfunction

  function automatic void drop_lock(int lane, int cycles);
    lock_drop[lane] = cycles;
  endfunction

  function automatic void set_lock(int lane, bit up);
    lock_down[lane] = !up;
  endfunction

  function automatic void retimer(int lane, bit enable);
    rt_enable[lane] = enable;
  endfunction

  function automatic void retimer_all(bit enable, int insert_permille, int delete_permille);
    for (int l = 0; l < LANES; l++) rt_enable[l] = enable;
    rt_insert_permille = insert_permille;
    rt_delete_permille = delete_permille;
  endfunction

  // flip bit position of the (skip+1)-th following block with that header
  function automatic void flip_block_bit(int lane, bit [1:0] header, int skip, int position);
    target_header[lane] = header;
    target_skip[lane] = skip;
    target_bit[lane] = position;
    target_left[lane] = 1;
  endfunction

  // an edit waits for the next sync word of its lane, then applies once at its position or, for the
  // kinds that look for a suitable block, at the first one from that position on
  function automatic void add_edit(int lane, int kind, int position, int value, bit fix_crc32);
    edit_t edit;
    edit.kind = kind;
    edit.position = position;
    edit.value = value;
    edit.fix_crc32 = fix_crc32;
    edit.armed = 0;
    edits[lane].push_back(edit);
  endfunction

  // a whole row lost, and the metaframe made whole again by repeating a later row
  function automatic void row_drop(int position, int gap);
    for (int l = 0; l < LANES; l++) begin
      add_edit(l, EditDrop, position, 0, 1);
      add_edit(l, EditRepeat, position + gap, 0, 1);
    end
  endfunction

  // a whole row repeated, and a later row dropped to keep the metaframe length
  function automatic void row_repeat(int position, int gap);
    for (int l = 0; l < LANES; l++) begin
      add_edit(l, EditRepeat, position, 0, 1);
      add_edit(l, EditDrop, position + gap, 0, 1);
    end
  endfunction

  // the next suitable payload row is replaced on every lane by the row after it, so the receiver
  // counts exactly one beat off its count; needs tracked lanes without skew
  function automatic void sequence_gap();
    gap_armed = 1;
  endfunction

  // every tracked lane away from its sync word, so that edits queued now arm in the same metaframe
  function automatic bit mid_metaframe(int length);
    for (int l = 0; l < LANES; l++)
    if (rt_enable[l] && rt_locked[l] && (rt_position[l] < 8 || rt_position[l] > length - 8)) return 0;
    return 1;
  endfunction

  // both need the tracked stream (track set); a flip of the payload breaks the lane's CRC32 as well
  function automatic void flip_data_word(int lane, bit [63:0] word, int position);
    aim_kind[lane] = AimData;
    aim_word[lane] = word;
    aim_bit[lane]  = position;
  endfunction

  function automatic void flip_closing_word(int lane, int position);
    aim_kind[lane] = AimClosing;
    aim_bit[lane]  = position;
  endfunction

  function automatic void flip_reset_calendar();
    for (int l = 0; l < LANES; l++) begin
      aim_kind[l] = AimResetCalendar;
      aim_bit[l]  = AZD_CW_RSTCAL;
    end
  endfunction

  function automatic void beat_edit(int mode, int channel);
    beat_edit_mode = mode;
    beat_edit_channel = channel;
  endfunction

  function automatic void framing_hit(int index, output int lane, output int kind, output int position,
                                      output bit [63:0] payload, output longint unsigned out_cycle);
    lane = framing_hits[index].lane;
    kind = framing_hits[index].kind;
    position = framing_hits[index].position;
    payload = framing_hits[index].payload;
    out_cycle = framing_hits[index].out_cycle;
  endfunction

  function automatic void beat_edit_done(int index, output int lane, output int position, output int bursts_before,
                                         output bit [63:0] original, output bit [63:0] rewritten,
                                         output longint unsigned at);
    lane = beat_edits_done[index].lane;
    position = beat_edits_done[index].position;
    bursts_before = beat_edits_done[index].bursts_before;
    original = beat_edits_done[index].original;
    rewritten = beat_edits_done[index].rewritten;
    at = beat_edits_done[index].cycle;
  endfunction

  function automatic int edits_pending();
    int total = 0;
    for (int l = 0; l < LANES; l++) total += edits[l].size();
    return total;
  endfunction

  function automatic void clear_edits();
    for (int l = 0; l < LANES; l++) edits[l].delete();
  endfunction

  function automatic longint unsigned total_flips();
    longint unsigned total = 0;
    for (int l = 0; l < LANES; l++) total += flips[l];
    return total;
  endfunction

  function automatic int latency_bits(int lane);
    return delay_count[lane] + rt_count[lane];
  endfunction

  // lane stream

  function automatic void push_delay(int lane, bit [66:0] block, int bits);
    delay_buf[lane] = (delay_buf[lane] << bits) | BufW'(block);
    delay_count[lane] += bits;
    push_count[lane]++;
  endfunction

  // the edited block is the newest in the delay line
  function automatic void launch(int lane);
    flight_t flight;
    flight.lane = lane;
    flight.bits_left = delay_count[lane];
    flight.impaired = 0;
    flights.push_back(flight);
  endfunction

  // a block is impaired when any of its bits leaves on a stuck or unlocked lane
  function automatic void land(int lane, bit impaired);
    for (int i = 0; i < flights.size(); i++) begin
      if (flights[i].lane != lane) continue;
      if (flights[i].bits_left <= 64 + 66 && impaired) flights[i].impaired = 1;
      flights[i].bits_left -= 64;
      if (flights[i].bits_left <= 0) begin
        arrivals.push_back(flights[i]);
        flights.delete(i);
        i--;
      end
    end
  endfunction

  function automatic bit is_framing_raw(bit [63:0] payload);
    return payload == AZD_SYNC_WORD || payload == AZD_SKIP_WORD ||
        payload[AZD_FTYPE_HI:AZD_FTYPE_LO] == AZD_FTYPE_SCRAM;
  endfunction

  function automatic void retime(int lane, bit [63:0] word);
    bit [66:0] block;
    bit [63:0] payload;
    bit valid;
    bit skip;
    int pick;
    rt_buf[lane] = (rt_buf[lane] << 64) | 256'(word);
    rt_count[lane] += 64;
    while (rt_count[lane] >= 67) begin
      block = rt_buf[lane][rt_count[lane]-1-:67];
      valid = block[65:64] == AZD_FRM_DATA || block[65:64] == AZD_FRM_CTRL;
      if (!rt_locked[lane]) begin
        if (valid) begin
          rt_count[lane] -= 67;
          push_delay(lane, block, 67);
          rt_good[lane]++;
          if (rt_good[lane] >= AZD_BLK_LOCK_GOOD) begin
            rt_locked[lane] = 1;
            rt_bad[lane] = 0;
            rt_window[lane] = 0;
          end
        end else begin
          rt_count[lane] -= 1;
          push_delay(lane, 67'(block[66]), 1);
          rt_good[lane] = 0;
        end
        continue;
      end
      rt_count[lane] -= 67;
      rt_window[lane]++;
      if (!valid) rt_bad[lane]++;
      if (rt_bad[lane] >= AZD_BLK_UNLOCK_BAD) begin
        rt_locked[lane] = 0;
        rt_good[lane]   = 0;
      end else if (rt_window[lane] >= AZD_BLK_UNLOCK_WINDOW) begin
        rt_window[lane] = 0;
        rt_bad[lane] = 0;
      end
      payload = block[66] ? ~block[63:0] : block[63:0];
      skip = block[65:64] == AZD_FRM_CTRL && payload == AZD_SKIP_WORD;

      // skip deletion and insertion
      pick = int'($urandom_range(999));
      if (skip && pick < rt_delete_permille && rt_net[lane] > -RetimerNetMax) begin
        rt_net[lane]--;
        rt_deleted[lane]++;
        continue;
      end

      // targeted flip
      if (target_left[lane] > 0 && block[65:64] == target_header[lane] &&
          !(block[65:64] == AZD_FRM_CTRL && is_framing_raw(
              payload
          ))) begin
        if (target_skip[lane] > 0) target_skip[lane]--;
        else begin
          block[target_bit[lane]] ^= 1'b1;
          target_left[lane]--;
          flips[lane]++;
        end
      end

      if (track) edit_block(lane, block);
      else push_delay(lane, block, 67);
      if (skip && pick >= rt_delete_permille && pick < rt_delete_permille + rt_insert_permille &&
          rt_net[lane] < RetimerNetMax) begin
        push_delay(lane, block, 67);
        rt_net[lane]++;
        rt_inserted[lane]++;
      end
    end
  endfunction

  // framing of the newest block in the delay line set to 00 or 11; its framing bits leave with the
  // output word that holds bit 64, a whole number of 64-bit words later
  function automatic void damage_newest_framing(int lane, int kind, bit ones, bit [63:0] payload);
    framing_hit_t hit;
    delay_buf[lane][AZD_FRM_HI:AZD_FRM_LO] = ones ? 2'b11 : 2'b00;
    hit.lane = lane;
    hit.kind = kind;
    hit.position = rt_position[lane];
    hit.metaframe = rt_metaframes[lane];
    hit.payload = payload;
    hit.out_cycle = cycles + longint'((delay_count[lane] - AZD_FRM_LO + 63) / 64) - 1;
    framing_hits.push_back(hit);
    flips[lane]++;
  endfunction

  // a block leaves the retimer: position, scrambler and CRC32 are followed so that edits can change
  // the descrambled stream and send it scrambled again with the keystream of the slot it lands in
  function automatic void emit_block(int lane, bit [66:0] block, bit [63:0] plain, bit scrambled);
    bit [63:0] raw;
    bit framing;
    framing = block[65:64] == AZD_FRM_CTRL && !scrambled;
    if (scrambled) begin
      for (int r = GapRows - 1; r > 0; r--) begin
        row_block[lane][r] = row_block[lane][r-1];
        row_plain[lane][r] = row_plain[lane][r-1];
        row_state[lane][r] = row_state[lane][r-1];
        row_crc32[lane][r] = row_crc32[lane][r-1];
        row_position[lane][r] = row_position[lane][r-1];
        row_push[lane][r] = row_push[lane][r-1];
      end
      row_plain[lane][0] = plain;
      row_state[lane][0] = rt_out_state[lane];
      row_crc32[lane][0] = rt_crc32[lane];
      row_position[lane][0] = rt_position[lane];
      row_push[lane][0] = push_count[lane] + 1;
      raw = scramble_word(plain, rt_out_state[lane]);
      block[63:0] = block[66] ? ~raw : raw;
    end
    if (!(framing && (plain == AZD_SKIP_WORD || plain == AZD_SYNC_WORD)))
      rt_crc32[lane] = crc32_word(rt_crc32[lane], plain);
    if (scrambled) row_block[lane][0] = block;
    push_delay(lane, block, 67);
  endfunction

  // a row closes its data when its last word is a burst or idle word
  function automatic bit row_closed(int row);
    bit [63:0] word;
    word = row_plain[LANES-1][row];
    return row_block[LANES-1][row][65:64] == AZD_FRM_CTRL &&
        word[AZD_CW_KIND_HI:AZD_CW_KIND_LO] inside {AZD_CW_BURST, AZD_CW_BURST_SOP, AZD_CW_IDLE};
  endfunction

  // rows q-2, q-1 and q are the newest three pushes of every lane at the same positions and each
  // closes its data, so the copy of row q in the slot of row q-1 checks equal in CRC24 and differs
  // in its sequence fold alone, and the row q after it is in order again
  function automatic void try_sequence_gap();
    bit [57:0] state;
    bit [63:0] raw;
    bit [66:0] block;
    bit inverted;
    for (int l = 0; l < LANES; l++) begin
      if (!rt_enable[l] || !rt_locked[l] || skew_blocks[l] != 0) return;
      for (int r = 0; r < GapRows; r++)
      if (row_push[l][r] != push_count[l] - longint'(r) ||
          row_position[l][r] != row_position[0][0] - r || row_position[l][r] < 3)
        return;
    end
    for (int r = 0; r < GapRows; r++) if (!row_closed(r)) return;
    for (int l = 0; l < LANES; l++) begin
      state = row_state[l][1];
      raw = scramble_word(row_plain[l][0], state);
      inverted = row_block[l][1][66];
      block = {inverted, row_block[l][0][65:64], inverted ? ~raw : raw};
      delay_buf[l][134-1-:67] = block;
      rt_crc32[l] = crc32_word(crc32_word(row_crc32[l][1], row_plain[l][0]), row_plain[l][0]);
      rt_dirty[l] = 1;
      row_block[l][1] = block;
      row_plain[l][1] = row_plain[l][0];
    end
    gap_armed = 0;
    gaps_applied++;
    gap_position = row_position[0][1];
    if (debug) $display("%s: row %0d replaced by row %0d on every lane", NAME, gap_position, gap_position + 1);
  endfunction

  // the beat around each payload word: lane 0 opens a row, and a row at an even payload position opens
  // a beat of two rows at 8 lanes; a lane whose row is not lane 0's of this cycle closes the beat unseen
  function automatic void beat_word(int lane, bit control, ref bit [63:0] plain);
    beat_edit_t done;
    bit [2:0] kind;
    bit pick;
    if (lane == 0) begin
      if (LANES == AZD_BEAT_WORDS || (rt_position[0] - AZD_MF_POS_SKIP - 1) % 2 == 0 || !beat_row_valid ||
          rt_position[0] != beat_row_position + 1)
        beat_bursts = 0;
      beat_row_valid = 1;
      beat_row_position = rt_position[0];
      beat_row_cycle = cycles;
    end else if (!beat_row_valid || beat_row_cycle != cycles || rt_position[lane] != beat_row_position) begin
      beat_row_valid = 0;
      return;
    end
    if (!control) return;
    kind = plain[AZD_CW_KIND_HI:AZD_CW_KIND_LO];
    pick = 0;
    if (beat_edit_mode == BeatEditBurstToIdle && kind inside {AZD_CW_BURST, AZD_CW_BURST_SOP}) pick = 1;
    if (beat_edit_mode == BeatEditThirdBurst && kind == AZD_CW_IDLE && beat_bursts == 2) pick = 1;
    if (pick) begin
      done.mode = beat_edit_mode;
      done.lane = lane;
      done.position = rt_position[lane];
      done.bursts_before = beat_bursts;
      done.original = plain;
      done.cycle = cycles;
      if (beat_edit_mode == BeatEditBurstToIdle) begin
        plain[AZD_CW_KIND_HI:AZD_CW_KIND_LO] = AZD_CW_IDLE;
        plain[AZD_CW_SEQ_HI:AZD_CW_SEQ_LO] = '0;
      end else begin
        plain[AZD_CW_KIND_HI:AZD_CW_KIND_LO] = AZD_CW_BURST;
        plain[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO] = 8'(beat_edit_channel);
      end
      plain[AZD_CW_CRC_HI:AZD_CW_CRC_LO] ^= crc24_word(24'd0, {plain[63:24] ^ done.original[63:24], 24'd0});
      done.rewritten = plain;
      beat_edits_done.push_back(done);
      beat_edit_mode = BeatEditNone;
      flips[lane]++;
      kind = plain[AZD_CW_KIND_HI:AZD_CW_KIND_LO];
    end
    if (kind inside {AZD_CW_BURST, AZD_CW_BURST_SOP}) beat_bursts++;
  endfunction

  // arm one beat fault: ThirdBurst turns the first idle word after the second burst word of a row
  // into a burst word, IdleData turns a burst word followed by data in its row into an idle word,
  // and IdleAtEnd does so to a burst word that ends a beat when the next row starts with data. Beats
  // are rows of 16 words or pairs of rows of 8 words. In a numbered beat the idle word takes the
  // sequence field of an idle word of its row, so that only a row holding one is used. At 16 lanes
  // IdleAtEnd also needs the row before to end in an idle word, so that no burst of the receiver
  // waits on the edited word to close.
  function automatic void beat_fault(int kind, bit numbered);
    beat_fault_kind = kind;
    beat_fault_numbered = numbered;
  endfunction

  function automatic bit row_word_kind(int lane, int row, bit [2:0] kind);
    return row_block[lane][row][65:64] == AZD_FRM_CTRL &&
        row_plain[lane][row][AZD_CW_KIND_HI:AZD_CW_KIND_LO] == kind;
  endfunction

  function automatic bit row_burst(int lane, int row);
    return row_block[lane][row][65:64] == AZD_FRM_CTRL &&
        row_plain[lane][row][AZD_CW_KIND_HI-:2] == 2'b11;
  endfunction

  function automatic bit row_data(int lane, int row);
    return row_block[lane][row][65:64] == AZD_FRM_DATA;
  endfunction

  // a word of a row still in the delay line replaced, with its CRC24 repaired and the lane's CRC32
  // followed, so that the diagnostic word closes what is sent
  function automatic void rewrite_row_word(int lane, int row, bit [63:0] changed);
    bit [57:0] state;
    bit [63:0] raw;
    bit inverted;
    changed[23:0] ^= crc24_word(24'd0, {changed[63:24] ^ row_plain[lane][row][63:24], 24'd0});
    state = row_state[lane][row];
    raw = scramble_word(changed, state);
    inverted = row_block[lane][row][66];
    row_block[lane][row] = {inverted, row_block[lane][row][65:64], inverted ? ~raw : raw};
    delay_buf[lane][67*(row+1)-1-:67] = row_block[lane][row];
    row_plain[lane][row] = changed;
    rt_crc32[lane] = row_crc32[lane][row];
    for (int r = row; r >= 0; r--) rt_crc32[lane] = crc32_word(rt_crc32[lane], row_plain[lane][r]);
    rt_dirty[lane] = 1;
  endfunction

  function automatic void try_beat_fault();
    int beat_rows;
    int rows;
    int row;
    int lane;
    int target;
    int bursts;
    int seq_lane;
    bit ends_beat;
    bit [63:0] changed;
    // a beat is the newest row at 16 lanes and the newest two rows at 8, whose first one sits at
    // an odd metaframe position
    beat_rows = LANES == 16 ? 1 : 2;
    rows = beat_fault_kind != BeatFaultIdleAtEnd ? beat_rows : LANES == 16 ? 3 : 2;
    for (int l = 0; l < LANES; l++) begin
      if (!rt_enable[l] || !rt_locked[l] || skew_blocks[l] != 0) return;
      for (int r = 0; r < rows; r++)
      if (row_push[l][r] != push_count[l] - longint'(r) ||
          row_position[l][r] != row_position[0][0] - r || row_position[l][r] < 3)
        return;
    end
    target = -1;
    row = 0;
    case (beat_fault_kind)
      BeatFaultThirdBurst: begin
        if (beat_rows == 2 && row_position[0][1] % 2 == 0) return;
        bursts = 0;
        for (int w = 0; w < AZD_BEAT_WORDS && target < 0; w++) begin
          lane = w % LANES;
          row  = beat_rows - 1 - w / LANES;
          if (row_burst(lane, row)) bursts++;
          else if (bursts == 2 && row_word_kind(lane, row, AZD_CW_IDLE)) target = lane;
        end
        if (target < 0) return;
        changed = row_plain[target][row];
        changed[AZD_CW_KIND_HI:AZD_CW_KIND_LO] = AZD_CW_BURST;
        changed[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO] = 8'($urandom_range(AZD_PKT_CHANNELS - 1));
        rewrite_row_word(target, row, changed);
      end
      BeatFaultIdleData, BeatFaultIdleAtEnd: begin
        if (beat_fault_kind == BeatFaultIdleData) begin
          if (beat_rows == 2 && row_position[0][1] % 2 == 0) return;
          for (int w = 0; w < AZD_BEAT_WORDS - 1 && target < 0; w++) begin
            lane = w % LANES;
            row  = beat_rows - 1 - w / LANES;
            if (row_burst(lane, row) &&
                row_data((w + 1) % LANES, beat_rows - 1 - (w + 1) / LANES))
              target = lane;
          end
        end else begin
          // the row before the last at 16 lanes ends in an idle word, and at 8 lanes the
          // edited row ends a beat, at an even position
          row = 1;
          ends_beat = LANES == 16 ? row_word_kind(LANES - 1, 2, AZD_CW_IDLE) :
              row_position[0][1] % 2 == 0;
          if (ends_beat && row_burst(LANES - 1, 1) && row_data(0, 0)) target = LANES - 1;
        end
        if (target < 0) return;
        seq_lane = -1;
        for (int l = 0; l < LANES; l++)
        if (l != target && row_word_kind(l, row, AZD_CW_IDLE)) seq_lane = l;
        if (beat_fault_numbered && seq_lane < 0) return;
        changed = row_plain[target][row];
        changed[AZD_CW_KIND_HI:AZD_CW_KIND_LO] = AZD_CW_IDLE;
        changed[AZD_CW_SEQ_HI:AZD_CW_SEQ_LO] = beat_fault_numbered ?
            row_plain[seq_lane][row][AZD_CW_SEQ_HI:AZD_CW_SEQ_LO] : 8'd0;
        rewrite_row_word(target, row, changed);
      end
      default: return;
    endcase
    beat_fault_kind = BeatFaultNone;
    beat_faults_applied++;
    beat_fault_position = row_position[0][row];
    if (debug) $display("%s: beat fault on lane %0d at row %0d", NAME, target, beat_fault_position);
  endfunction

  function automatic void edit_block(int lane, bit [66:0] block);
    bit [63:0] raw;
    bit [63:0] plain;
    bit [63:0] changed;
    bit scrambled;
    bit framing;
    bit diag;
    bit data;
    bit match;
    int found;
    int bit_index;
    edit_t edit;

    // arriving block: position and descrambled payload
    raw = block[66] ? ~block[63:0] : block[63:0];
    if (block[65:64] == AZD_FRM_CTRL && raw == AZD_SYNC_WORD) begin
      rt_position[lane] = 0;
      rt_metaframes[lane]++;
      rt_dirty[lane] = 0;
      rt_crc32[lane] = crc32_word(AZD_CRC32_INIT, AZD_SYNC_WORD);
      // a search that found no block in its first metaframe looks from the start of the next
      foreach (edits[lane][i]) begin
        if (edits[lane][i].armed && edits[lane][i].kind inside {EditSkipDelete, EditFraming,
                                                                EditUnknown, EditInversion})
          edits[lane][i].position = 0;
        edits[lane][i].armed = 1;
      end
    end else if (rt_position[lane] >= 0) rt_position[lane]++;

    // the scrambler-state word is known by its position, since a scrambled word can carry its type
    framing = block[65:64] == AZD_FRM_CTRL && (raw == AZD_SYNC_WORD || raw == AZD_SKIP_WORD ||
        (rt_position[lane] == 1 && raw[AZD_FTYPE_HI:AZD_FTYPE_LO] == AZD_FTYPE_SCRAM));
    if (framing && rt_position[lane] == 1) begin
      rt_in_state[lane] = raw[57:0];
      rt_out_state[lane] = raw[57:0];
      rt_state_known[lane] = 1;
    end
    scrambled = !framing && (block[65:64] == AZD_FRM_DATA || block[65:64] == AZD_FRM_CTRL);
    plain = raw;
    if (scrambled) plain = scramble_word(raw, rt_in_state[lane]);
    diag = scrambled && block[65:64] == AZD_FRM_CTRL &&
        plain[AZD_FTYPE_HI:AZD_FTYPE_LO] == AZD_FTYPE_DIAG;
    data = scrambled && block[65:64] == AZD_FRM_DATA;
    if (!rt_state_known[lane] || rt_position[lane] < 0) begin
      push_delay(lane, block, 67);
      return;
    end

    // first armed edit that this block satisfies
    found = -1;
    foreach (edits[lane][i]) begin
      if (found >= 0) break;
      edit = edits[lane][i];
      if (!edit.armed) continue;
      case (edit.kind)
        EditSkipInsert, EditDrop, EditRepeat: match = rt_position[lane] == edit.position;
        EditSkipDelete: match = framing && raw == AZD_SKIP_WORD && rt_position[lane] >= edit.position;
        EditFraming: match = data && rt_position[lane] >= edit.position;
        EditUnknown:
        match = scrambled && !diag && block[65:64] == AZD_FRM_CTRL && plain[63] &&
            plain[AZD_CW_KIND_HI:AZD_CW_KIND_LO] != AZD_CW_LINK && rt_position[lane] >= edit.position;
        EditInversion:
        match = scrambled && !diag && block[65:64] == 2'(edit.value) &&
            rt_position[lane] >= edit.position;
        EditScrambler: match = framing && rt_position[lane] == 1;
        EditCrc32: match = diag;
        EditBlockFraming:
        case (edit.value / 2)
          BlockSync: match = framing && raw == AZD_SYNC_WORD;
          BlockScrambler: match = framing && rt_position[lane] == AZD_MF_POS_SCRAM;
          BlockDiag: match = diag;
          default: match = scrambled && !diag && rt_position[lane] >= edit.position;
        endcase
        EditHeader: match = rt_position[lane] == edit.position;
        default: match = 0;
      endcase
      if (match) found = i;
    end
    if (found >= 0) begin
      edit = edits[lane][found];
      if (debug)
        $display("%s lane %0d: edit %0d at position %0d, metaframe %0d", NAME, lane, edit.kind,
                 rt_position[lane], rt_metaframes[lane]);
      edits[lane].delete(found);
      edits_applied[edit.kind]++;
      if (edit.fix_crc32 && edit.kind != EditSkipInsert && edit.kind != EditSkipDelete)
        rt_dirty[lane] = 1;
    end else edit.kind = -1;

    // diagnostic word closes the CRC32 of what was actually sent
    if (diag) begin
      if (rt_dirty[lane]) plain[31:0] = crc32_word(rt_crc32[lane], {plain[63:32], 32'd0});
      if (edit.kind == EditCrc32) plain[edit.value%32] ^= 1'b1;
      rt_crc32[lane] = crc32_word(rt_crc32[lane], {plain[63:32], 32'd0});
      raw = scramble_word(plain, rt_out_state[lane]);
      block[63:0] = block[66] ? ~raw : raw;
      if (edit.kind == EditHeader) block[65:64] = edit.value[0] ? 2'b11 : 2'b00;
      push_delay(lane, block, 67);
      if (edit.kind == EditBlockFraming) damage_newest_framing(lane, BlockDiag, edit.value[0], plain);
      if (edit.kind == EditSkipInsert) begin
        push_delay(lane, {1'b0, AZD_FRM_CTRL, AZD_SKIP_WORD}, 67);
        rt_inserted[lane]++;
      end
      return;
    end

    case (edit.kind)
      EditSkipInsert: begin
        emit_block(lane, block, plain, scrambled);
        push_delay(lane, {1'b0, AZD_FRM_CTRL, AZD_SKIP_WORD}, 67);
        rt_inserted[lane]++;
      end
      EditSkipDelete: rt_deleted[lane]++;
      EditBlockFraming: begin
        emit_block(lane, block, plain, scrambled);
        damage_newest_framing(lane, edit.value / 2, edit.value[0], plain);
      end
      EditFraming: begin
        block[65:64] = edit.value[0] ? 2'b11 : 2'b00;
        emit_block(lane, block, plain, scrambled);
      end
      EditUnknown: begin
        // reserved EOP_Format with its CRC24 repaired, so only the form is wrong
        changed = plain;
        changed[AZD_CW_EOPF_HI:AZD_CW_EOPF_LO] = 4'b0010 | 4'(edit.value % 6);
        changed[23:0] ^= crc24_word(24'd0, {changed[63:24] ^ plain[63:24], 24'd0});
        emit_block(lane, block, changed, scrambled);
        launch(lane);
      end
      EditInversion: begin
        block[66] ^= 1'b1;
        emit_block(lane, block, ~plain, scrambled);
      end
      EditHeader: begin
        block[65:64] = edit.value[0] ? 2'b11 : 2'b00;
        emit_block(lane, block, plain, scrambled);
      end
      EditScrambler: begin
        changed = plain;
        for (int n = 0; n < edit.value; n++) begin
          do bit_index = $urandom_range(57); while (changed[bit_index] != plain[bit_index]);
          changed[bit_index] ^= 1'b1;
        end
        block[63:0] = block[66] ? ~changed : changed;
        emit_block(lane, block, changed, 0);
      end
      EditDrop: ;
      EditRepeat: begin
        emit_block(lane, block, plain, scrambled);
        emit_block(lane, block, plain, scrambled);
      end
      default: begin
        // damage mode: one payload bit of every scrambled word, framing and diagnostic words intact
        if (damage[lane] && scrambled) plain[damage_bit] ^= 1'b1;
        if ((aim_kind[lane] == AimData && data && plain == aim_word[lane]) ||
            ((aim_kind[lane] == AimClosing ||
              (aim_kind[lane] == AimResetCalendar && plain[AZD_CW_RSTCAL])) &&
             scrambled && block[65:64] == AZD_FRM_CTRL && plain[63] &&
             plain[AZD_CW_KIND_HI:AZD_CW_KIND_LO] != AZD_CW_LINK)) begin
          plain[aim_bit[lane]] ^= 1'b1;
          if (aim_kind[lane] == AimResetCalendar)
            for (int l = 0; l < LANES; l++) aim_kind[l] = AimNone;
          aim_kind[lane] = AimNone;
          aimed_flips++;
          flips[lane]++;
        end
        if (cal_damage && scrambled && block[65:64] == AZD_FRM_CTRL && plain[63] &&
            plain[AZD_CW_RSTCAL]) begin
          plain[CalDamageBit] ^= 1'b1;
          rt_dirty[lane] = 1;
          cal_damaged++;
          flips[lane]++;
        end
        if (link_damage[lane] && scrambled && block[65:64] == AZD_FRM_CTRL &&
            plain[AZD_CW_KIND_HI:AZD_CW_KIND_LO] == AZD_CW_LINK) begin
          if (link_damage_mask[plain[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO]]) begin
            plain[0] ^= 1'b1;
            link_damaged[lane]++;
          end
          if (plain[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO] == link_damage_stop) link_damage[lane] = 0;
        end
        if (scrambled && !diag) beat_word(lane, block[65:64] == AZD_FRM_CTRL, plain);
        emit_block(lane, block, plain, scrambled);
      end
    endcase
  endfunction

  function automatic bit [63:0] impair(int lane, bit [63:0] word);
    if (stuck[lane] == StuckZero) word = '0;
    else if (stuck[lane] == StuckOne) word = '1;
    if (lock_drop[lane] > 0 || lock_down[lane]) word = {$urandom, $urandom};
    if (error_rate[lane] > 0.0) begin
      while (next_error[lane] < bit_pos[lane] + 64) begin
        word[63-int'(next_error[lane]-bit_pos[lane])] ^= 1'b1;
        flips[lane]++;
        next_error[lane] += error_gap(error_rate[lane]);
      end
    end
    for (int i = 63; i >= 0 && burst_left[lane] > 0; i--) begin
      if (burst_first[lane] || burst_left[lane] == 1 || $urandom_range(1) == 1) begin
        word[i] ^= 1'b1;
        flips[lane]++;
      end
      burst_first[lane] = 0;
      burst_left[lane]--;
    end
    bit_pos[lane] += 64;
    return word;
  endfunction

  // a variable bound keeps the per-lane body rolled in the generated model
  int lane_count_var = LANES;

  always @(posedge clk) begin
    bit [63:0] word;
    cycles++;
    for (int l = 0; l < lane_count_var; l++) begin
      word = tx_data[l*64+:64];
      if (rt_enable[l]) retime(l, word);
      else push_delay(l, 67'(word), 64);
      if (delay_count[l] < 64 || delay_count[l] > BufW)
        $fatal(
            1,
            "TEST FAILED: %s lane %0d delay line out of range (%0d bits)",
            NAME,
            l,
            delay_count[l]
        );
      word = delay_buf[l][delay_count[l]-1-:64];
      delay_count[l] -= 64;
      land(l, stuck[l] != StuckNone || lock_drop[l] > 0 || lock_down[l]);
      rx_data[l*64+:64] <= impair(l, word);
      rx_lock[l] <= lock_drop[l] == 0 && !lock_down[l];
      if (lock_drop[l] > 0) lock_drop[l]--;
    end
    if (gap_armed && track) try_sequence_gap();
    if (beat_fault_kind != BeatFaultNone && track) try_beat_fault();
  end

endmodule
