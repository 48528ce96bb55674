module parse_env #(
    parameter int BUILD = 0
) (
    input logic clk,
    input logic rst_n,
    input logic enable
);

  localparam int WORDS = 16;
  localparam int BEAT_W = 1024;
  localparam logic [23:0] POLY = 24'h328B63;
  localparam logic [23:0] INIT = 24'hFFFFFF;
  localparam int STAMP_FILL = 6;  // beats out of the stamp before the first one fed
  localparam int CHANNELS = 67;
  localparam int BURST_MAX = 32;  // words
  localparam int BURST_MIN = 8;
  localparam int BURST_SHORT = 8;
  localparam int WINDOW = 160;
  localparam bit C2C = (BUILD == 1);

  localparam logic [2:0] K_BURST = 3'b110, K_SOP = 3'b111, K_IDLE = 3'b100, K_LINK = 3'b101;
  localparam logic [3:0] L_IDLE = 4'h1, L_REPLAY = 4'h3;

  // settings
  int n_beats = 8000;
  int err_rate = 0;  // errors per 1000 beats
  int guard_rate = 0;  // per 1000 cycles a slice has no room
  int abort_rate = 0;  // per 1000 forwarded beats the stand-in flags a sequence fault
  int link_rate = 60;  // per 1000 beats a link beat is inserted
  int small_mix = 0;  // 64, 8, 8 byte packet pattern
  int adv_rate = 85;
  int peer_at = 0;  // numbered beats before the far side is reset, 0 for never
  int peer_delay = 20;  // cycles from the link drop to lm_peer_reset
  int peer_flight = 0;  // drop the link as numbered beats reach the commit stage again

  function automatic void fail(string why);
    $display("TEST FAILED: %s %s", C2C ? "c2c" : "d2d", why);
    $fatal(1);
  endfunction

  function automatic logic [23:0] serial(logic [23:0] state, logic [63:0] word);
    for (int b = 63; b >= 0; b--) begin
      logic fb = state[23] ^ word[b];
      state = {state[22:0], 1'b0};
      if (fb) state ^= POLY;
    end
    return state;
  endfunction

  // duts
  logic map_tx_adv;
  logic lm_link_up;
  logic [BEAT_W-1:0] rt_beat_data;
  logic [WORDS-1:0] rt_beat_ctrl;
  logic rt_beat_link;
  logic [7:0] rt_beat_seq;
  logic [79:0] fc_tx_cal;
  logic [7:0] rr_ack_seq;
  logic [BEAT_W-1:0] st_beat_data;
  logic [WORDS-1:0] st_beat_ctrl;

  logic dsk_valid;
  logic [BEAT_W-1:0] dsk_data;
  logic [WORDS-1:0] dsk_ctrl, dsk_bad;
  logic pc_valid;
  logic [BEAT_W-1:0] pc_data;
  logic [WORDS-1:0] pc_ctrl, pc_good, pc_bad;
  logic pc_link, pc_seq_valid, pc_ack_valid;
  logic [3:0] pc_link_type;
  logic [7:0] pc_link_seq, pc_link_id, pc_seq, pc_ack;
  logic pc_fold_valid, pc_fold_split;
  logic [7:0] pc_fold;
  logic pc_ev_crc24, pc_ev_unknown;

  logic rr_valid;
  logic [BEAT_W-1:0] rr_data;
  logic [WORDS-1:0] rr_ctrl, rr_good, rr_bad;
  logic [7:0] rr_seq;
  logic [3:0] rr_first;
  logic rr_resume, rr_abort;
  logic lm_peer_reset;
  logic [1:0] rs_room;
  logic cw_valid;
  logic [BEAT_W-1:0] cw_data;
  logic [2:0] cw_seg_v, cw_seg_first, cw_seg_sop, cw_seg_last, cw_seg_eop, cw_seg_err;
  logic [20:0] cw_seg_ch;
  logic [11:0] cw_seg_lo;
  logic [14:0] cw_seg_n;
  logic [8:0] cw_seg_bytes;
  logic cw_abort;
  logic [7:0] cm_commit_seq;
  logic [3:0] cm_commit_pos;
  logic cm_rollback, cm_guard, cm_ev_place;

  azd_ctrl_stamp #(
      .BUILD(BUILD)
  ) u_stamp (
      .clk(clk),
      .rst_n(rst_n),
      .map_tx_adv(map_tx_adv),
      .lm_link_up(lm_link_up),
      .rt_beat_data(rt_beat_data),
      .rt_beat_ctrl(rt_beat_ctrl),
      .rt_beat_link(rt_beat_link),
      .rt_beat_seq(rt_beat_seq),
      .fc_tx_cal(fc_tx_cal),
      .rr_ack_seq(rr_ack_seq),
      .st_beat_data(st_beat_data),
      .st_beat_ctrl(st_beat_ctrl)
  );

  azd_rx_parse #(
      .BUILD(BUILD)
  ) u_parse (
      .clk(clk),
      .rst_n(rst_n),
      .lm_link_up(lm_link_up),
      .dsk_valid(dsk_valid),
      .dsk_data(dsk_data),
      .dsk_ctrl(dsk_ctrl),
      .dsk_bad(dsk_bad),
      .pc_valid(pc_valid),
      .pc_data(pc_data),
      .pc_ctrl(pc_ctrl),
      .pc_good(pc_good),
      .pc_bad(pc_bad),
      .pc_link(pc_link),
      .pc_link_type(pc_link_type),
      .pc_link_seq(pc_link_seq),
      .pc_link_id(pc_link_id),
      .pc_seq_valid(pc_seq_valid),
      .pc_seq(pc_seq),
      .pc_ack_valid(pc_ack_valid),
      .pc_ack(pc_ack),
      .pc_fold_valid(pc_fold_valid),
      .pc_fold(pc_fold),
      .pc_fold_split(pc_fold_split),
      .pc_ev_crc24(pc_ev_crc24),
      .pc_ev_unknown(pc_ev_unknown)
  );

  azd_rx_commit #(
      .BUILD(BUILD)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .rr_valid(rr_valid),
      .rr_data(rr_data),
      .rr_ctrl(rr_ctrl),
      .rr_good(rr_good),
      .rr_bad(rr_bad),
      .rr_seq(rr_seq),
      .rr_first(rr_first),
      .rr_resume(rr_resume),
      .rr_abort(rr_abort),
      .lm_peer_reset(lm_peer_reset),
      .lm_link_up(lm_link_up),
      .rs_room(rs_room),
      .pb_room(2'b11),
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
      .cw_seg_bytes(cw_seg_bytes),
      .cw_seg_err(cw_seg_err),
      .cw_abort(cw_abort),
      .cm_commit_seq(cm_commit_seq),
      .cm_commit_pos(cm_commit_pos),
      .cm_rollback(cm_rollback),
      .cm_ev_place(cm_ev_place),
      .cm_guard(cm_guard)
  );

  // traffic
  typedef struct {
    int channel;
    bit sop;
    logic [3:0] eopf;
    logic [63:0] words[$];
  } burst_t;

  typedef struct {
    logic [7:0] bytes[$];
    bit err;
  } packet_t;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [WORDS-1:0] ctrl;
    bit link;
    int abs;  // numbered beats from 0, -1 for link beats
    int epoch;
  } txbeat_t;

  burst_t expect_bursts[CHANNELS][$];
  packet_t expect_packets[CHANNELS][$];
  packet_t building[CHANNELS];
  int pkt_left[CHANNELS];
  bit pkt_err[CHANNELS];
  bit pkt_fresh[CHANNELS];
  logic [7:0] pkt_bytes[CHANNELS][$];

  logic [63:0] word_q[$];
  bit ctrl_q[$];
  int since_burst_cw = 100;
  logic [3:0] pending_eopf = 4'b0000;
  int special_left = 0;
  int special_len[$];
  int special_chan = 0;

  txbeat_t history[$];  // numbered beats by abs
  int next_abs = 0;
  int epoch = 0;  // far-side resets so far
  int bursts_sent = 0, packets_sent = 0;

  function automatic logic [63:0] cw_word(logic [2:0] kind, logic [3:0] eopf, int channel);
    logic [63:0] w = '0;
    w[63:61] = kind;
    w[60:57] = eopf;
    if (kind[1]) w[39:32] = channel[7:0];
    return w;
  endfunction

  function automatic void push_word(logic [63:0] w, bit c);
    word_q.push_back(w);
    ctrl_q.push_back(c);
    since_burst_cw++;
  endfunction

  bit tx_burst_open = 0;

  function automatic void push_idle();
    push_word(cw_word(K_IDLE, pending_eopf, 0), 1'b1);
    pending_eopf  = 4'b0000;
    tx_burst_open = 0;
  endfunction

  function automatic int unfinished_channel();
    for (int ch = 0; ch < CHANNELS; ch++) if (pkt_left[ch] != 0) return ch;
    return -1;
  endfunction

  function automatic int pick_length();
    int r = $urandom_range(0, 99);
    if (special_left > 0) begin
      special_left--;
      return special_len.pop_front();
    end
    if (r < 5) return 513;
    if (r < 25) return $urandom_range(1, 16);
    if (r < 60) return $urandom_range(17, 200);
    return $urandom_range(201, 1518);
  endfunction

  // one burst on a channel by the BurstMax/BurstMin rule, then its closing is pending
  function automatic void make_burst();
    int ch;
    int nbytes, nwords;
    burst_t b;
    bit eop;
    if (special_left > 0) ch = special_chan;
    else if (stop_new) ch = unfinished_channel();
    else ch = $urandom_range(0, CHANNELS - 1);
    if (pkt_left[ch] == 0) begin
      int len = pick_length();
      pkt_left[ch]  = len;
      pkt_fresh[ch] = 1;
      pkt_err[ch]   = ($urandom_range(0, 49) == 0);
      pkt_bytes[ch].delete();
      for (int i = 0; i < len; i++) pkt_bytes[ch].push_back($urandom_range(0, 255));
      if ($test$plusargs("debug"))
        $display(
            "%0t: new packet ch %0d %0d bytes err %0d abs %0d",
            $time,
            ch,
            len,
            pkt_err[ch],
            next_abs
        );
      packets_sent++;
    end
    if (pkt_left[ch] >= 8 * (BURST_MAX + BURST_MIN)) nbytes = 8 * BURST_MAX;
    else if (pkt_left[ch] > 8 * BURST_MAX) nbytes = 8 * (BURST_MAX - BURST_MIN);
    else nbytes = pkt_left[ch];
    eop = (nbytes == pkt_left[ch]);
    while (since_burst_cw < BURST_SHORT) push_idle();
    b.channel = ch;
    b.sop = pkt_fresh[ch];
    since_burst_cw = 0;
    push_word(cw_word(b.sop ? K_SOP : K_BURST, pending_eopf, ch), 1'b1);
    since_burst_cw = 1;
    nwords = (nbytes + 7) / 8;
    for (int w = 0; w < nwords; w++) begin
      logic [63:0] word = {$urandom, $urandom};
      for (int j = 0; j < 8; j++) begin
        if (w * 8 + j < nbytes) begin
          logic [7:0] byte_v = pkt_bytes[ch].pop_front();
          word[8*j+:8] = byte_v;
          building[ch].bytes.push_back(byte_v);
        end
      end
      b.words.push_back(word);
      push_word(word, 1'b0);
    end
    if (eop) begin
      b.eopf = pkt_err[ch] ? 4'b0001 : {1'b1, nbytes[2:0]};
      building[ch].err = pkt_err[ch];
      expect_packets[ch].push_back(building[ch]);
      building[ch].bytes.delete();
      building[ch].err = 0;
    end else b.eopf = 4'b0000;
    pending_eopf = b.eopf;
    pkt_left[ch] -= nbytes;
    pkt_fresh[ch] = 0;
    tx_burst_open = 1;
    expect_bursts[ch].push_back(b);
    bursts_sent++;
  endfunction

  // next numbered beat of the packer stream
  function automatic txbeat_t next_beat(bit drain);
    txbeat_t t;
    while (word_q.size() < WORDS) begin
      if ((drain && unfinished_channel() < 0) || $urandom_range(0, 9) == 0) push_idle();
      else begin
        if (small_mix != 0 && special_left == 0 && $urandom_range(0, 3) == 0) begin
          special_left = 3;
          special_len  = '{64, 8, 8};
          special_chan = $urandom_range(0, CHANNELS - 1);
          while (pkt_left[special_chan] != 0) special_chan = $urandom_range(0, CHANNELS - 1);
        end
        make_burst();
        if (special_left > 0) begin
          // the three packets go out back to back on one channel
          while (special_left > 0) make_burst();
        end
      end
    end
    t.ctrl = '0;
    for (int i = 0; i < WORDS; i++) begin
      t.data[64*i+:64] = word_q.pop_front();
      t.ctrl[i] = ctrl_q.pop_front();
    end
    t.link  = 0;
    t.abs   = next_abs++;
    t.epoch = epoch;
    return t;
  endfunction

  // c2c has no link beats: while its link is down the scheduler is held at XOFF and the packer
  // closes the bursts in flight and sends idle words
  function automatic txbeat_t idle_beat();
    while (word_q.size() < WORDS) push_idle();
    return next_beat(1);
  endfunction

  function automatic txbeat_t link_beat(logic [3:0] ltype, logic [7:0] seq);
    txbeat_t t;
    logic [7:0] id = $urandom_range(0, 255);
    for (int i = 0; i < WORDS; i++) begin
      logic [63:0] w = '0;
      w[63:61] = K_LINK;
      w[60:57] = ltype;
      w[39:32] = seq;
      w[31:24] = id;
      t.data[64*i+:64] = w;
    end
    t.ctrl  = '1;
    t.link  = 1;
    t.abs   = -1;
    t.epoch = epoch;
    return t;
  endfunction

  // stamp model
  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [WORDS-1:0] ctrl;
    bit link;
    int abs;
    int epoch;
  } wire_beat_t;

  wire_beat_t stamp_expect[$];
  int tx_chunk = 0;
  logic [23:0] tx_acc = INIT;
  bit tx_down_seen = 1;
  int down_numbered = 0;
  bit tx_open = 0;
  logic [6:0] tx_open_ch = 0;

  function automatic wire_beat_t stamp_model(txbeat_t t, logic [79:0] cal, logic [7:0] ack,
                                             logic [7:0] seq, bit link_up);
    wire_beat_t s;
    s.data  = t.data;
    s.ctrl  = t.ctrl;
    s.link  = t.link;
    s.abs   = t.abs;
    s.epoch = t.epoch;
    // d2d restarts with the first beat after link-up, and the c2c transmitter runs its
    // accumulation on across link changes
    if (link_up && tx_down_seen && !C2C) tx_acc = INIT;
    if (link_up) tx_down_seen = 0;
    for (int i = 0; i < WORDS; i++) begin
      logic [63:0] w = t.data[64*i+:64];
      if (!t.ctrl[i]) begin
        tx_acc = serial(tx_acc, w);
        continue;
      end
      // c2c sends its calendar out of band, the in-band fields are zero
      w[56] = (tx_chunk == 0) && !C2C;
      for (int e = 0; e < 16; e++) begin
        int entry = 16 * tx_chunk + e;
        w[55-e] = (entry < CHANNELS) && !C2C ? cal[entry] : 1'b0;
      end
      tx_chunk = (tx_chunk + 1) % 5;
      if (!t.link && (w[63:62] == 2'b11 || w[63:61] == K_IDLE)) begin
        if (C2C) begin
          w[31:24] = tx_open ? {1'b1, tx_open_ch} : 8'h00;
          tx_open = (w[63:62] == 2'b11);
          tx_open_ch = w[38:32];
        end else w[31:24] = ack;
        if (w[63:61] == K_IDLE) w[39:32] = C2C ? 8'h00 : seq;
      end
      w[23:0] = 0;
      if (w[63:61] == K_LINK) begin
        w[23:0] = serial(INIT, w);
        if (w[60:57] == L_REPLAY) tx_acc = INIT;
      end else begin
        // a numbered beat adds its sequence number to the crc24 of burst and idle words
        w[23:0] = serial(tx_acc, w) ^ ((C2C || t.link) ? 24'h0 : {16'h0, seq});
        tx_acc  = INIT;
      end
      s.data[64*i+:64] = w;
    end
    return s;
  endfunction

  // transmit driver
  txbeat_t tx_cur;
  bit tx_have = 0;
  int replay_from = -1;  // abs of the next beat to replay, -1 when not replaying
  int replay_delay = 0;
  bit replay_start_due = 0;
  int commit_abs = 0;
  int link_up_count = 0;
  // the retry transmitter plans a cycle ahead, so a numbered beat can follow a link drop
  bit plan_up = 0;
  bit stop_new = 0;
  int replays = 0;
  // peer reset: 5 numbered beats paused until the commit stage settles, 6 beats sent again
  // until the first reaches the parser output, 1 link down, 2 pulse given, 3 new epoch known,
  // 4 link released
  int peer_phase = 0;

  function automatic txbeat_t choose_beat();
    if (!plan_up || (peer_phase == 5 && !C2C)) return C2C ? idle_beat() : link_beat(L_IDLE, 8'h00);
    if (replay_start_due) begin
      replay_start_due = 0;
      replay_from = commit_abs;
      return link_beat(L_REPLAY, commit_abs[7:0]);
    end
    if (replay_from >= 0 && replay_from < next_abs) return history[replay_from++];
    replay_from = -1;
    if (stop_new && unfinished_channel() < 0 && !tx_burst_open && word_q.size() == 0)
      return link_beat(L_IDLE, 8'h00);
    if (!C2C && $urandom_range(0, 999) < link_rate)
      return link_beat(L_IDLE, $urandom_range(0, 255));
    if (!C2C && next_abs - commit_abs >= WINDOW) return link_beat(L_IDLE, 8'h00);
    begin
      txbeat_t t = next_beat(stop_new);
      history.push_back(t);
      return t;
    end
  endfunction

  // receive model
  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [WORDS-1:0] ctrl;
    logic [WORDS-1:0] good;
    logic [WORDS-1:0] bad;
    bit link;
    logic [3:0] link_type;
    logic [7:0] link_seq, link_id;
    bit seq_valid;
    logic [7:0] seq;
    bit ack_valid;
    logic [7:0] ack;
    bit fold_valid, fold_split;
    logic [7:0] fold;
    logic [WORDS*8-1:0] word_fold;
    bit ev_crc, ev_unknown;
    bit tx_link;
    int abs;
    int epoch;
  } pc_beat_t;

  pc_beat_t pc_expect[$];
  logic [23:0] rx_acc = INIT;
  int crc_hits[WORDS];
  int crc_target = 0;
  bit target_pending = 0;
  bit rx_dirty = 0;
  int injected = 0, unknown_made = 0, framing_made = 0, faults_made = 0;
  int place_events = 0, fault_beats = 0;

  function automatic bit form_unknown(logic [63:0] w);
    logic [3:0] eopf = w[60:57];
    if (!w[63]) return 1;
    if (w[63:61] == K_LINK) return !(w[60:57] inside {4'h1, 4'h2, 4'h3, 4'h4});
    if (!eopf[3] && eopf[2:1] != 2'b00) return 1;
    if (w[62] && w[39:32] >= CHANNELS) return 1;
    return 0;
  endfunction

  // damage a beat on the wire, then predict the checked beat
  function automatic pc_beat_t rx_model(ref logic [BEAT_W-1:0] data, ref logic [WORDS-1:0] ctrl,
                                        ref logic [WORDS-1:0] bad, input bit link_up,
                                        input bit inject, input int abs, input bit tx_link);
    pc_beat_t p;
    logic [WORDS-1:0] touched;
    int kind = inject ? $urandom_range(0, 11) : -1;
    int pos = $urandom_range(0, WORDS - 1);
    int closers = 0;
    int cut = -1;
    bit fault_here = 0;
    bit vary = ($urandom_range(0, 3) == 0);
    int vary_pos = $urandom_range(0, WORDS - 1);
    bad = '0;
    // protocol faults with good crc: three burst words in a beat, or data after an idle word
    for (int i = 0; i < WORDS; i++) begin
      if (ctrl[i] && data[64*i+63]) closers += (data[64*i+61+:3] != K_LINK);
      if (cut < 0 && i < WORDS - 1 && ctrl[i] && !ctrl[i+1] && data[64*i+62+:2] == 2'b11) cut = i;
    end
    // every idle word must turn into a burst word, so none may sit behind damage
    if (kind == 10 && (closers < 3 || rx_dirty)) kind = 0;
    if (kind == 11 && cut < 0) kind = 0;
    if (inject) injected++;
    // error kinds that do not need the running crc
    touched = '0;
    if (kind inside {[0 : 2]}) begin
      data[64*pos+$urandom_range(0, 63)] ^= 1'b1;
      touched[pos] = 1'b1;
    end else if (kind inside {[3 : 5]}) target_pending = 1;
    // a damaged control word waits for a beat with a control word at the target position
    if (target_pending && ctrl[crc_target] && kind != 10) begin
      data[64*crc_target+$urandom_range(0, 63)] ^= 1'b1;
      touched[crc_target] = 1'b1;
      target_pending = 0;
      inject = 1;
    end
    if (kind == 6) begin
      bad[pos] = 1'b1;
      touched[pos] = 1'b1;
      framing_made++;
    end else if (kind == 7 && ctrl[pos]) begin
      data[64*pos+63] = 1'b0;
      touched[pos] = 1'b1;
      unknown_made++;
    end
    if (!link_up) rx_acc = INIT;
    p.good = '0;
    p.bad = '0;
    p.word_fold = '0;
    p.ev_crc = 0;
    p.ev_unknown = 0;
    for (int i = 0; i < WORDS; i++) begin
      logic [63:0] w = data[64*i+:64];
      logic [63:0] z = {w[63:24], 24'b0};
      logic [23:0] want;
      logic [23:0] fold;
      bit crc_ok;
      bit known;
      bit modify;
      // rewritten words get a good crc, so never over damaged data
      if (touched[i]) rx_dirty = 1;
      if (bad[i] || !ctrl[i]) begin
        if (bad[i]) p.bad[i] = 1;
        rx_acc = serial(rx_acc, w);
        continue;
      end
      if (!w[63]) begin
        p.bad[i] = 1;
        p.ev_unknown = 1;
        continue;
      end
      // a good-crc word of an unknown form, a protocol fault, or other field values
      modify = !rx_dirty;
      if (rx_dirty) begin
      end else if (kind inside {[8 : 9]} && i == pos) begin
        if (w[63:61] == K_LINK) z[60:57] = 4'hF;
        else if (w[62]) z[39:32] = 8'd67 + $urandom_range(0, 100);
        else z[60:57] = 4'b0100;
        unknown_made++;
      end else if (kind == 10 && w[63:61] == K_IDLE) begin
        z[63:61] = K_BURST;
        z[39:32] = $urandom_range(0, CHANNELS - 1);
        faults_made++;
        fault_here = 1;
      end else if (kind == 11 && i == cut) begin
        z[63:61] = K_IDLE;
        faults_made++;
        fault_here = 1;
      end else if (vary && i == vary_pos) begin
        if (w[63:61] != K_BURST && w[63:61] != K_SOP) z[39:32] = $urandom_range(0, 255);
        z[31:24] = $urandom_range(0, 255);
      end else modify = 0;
      if (z[63:61] == K_LINK) want = serial(INIT, z);
      else want = serial(rx_acc, z);
      fold = (C2C || tx_link || z[63:61] == K_LINK) ? 24'h0 : {16'h0, 8'(abs)};
      if (modify) begin
        w = {z[63:24], want ^ fold};
        data[64*i+:64] = w;
      end
      known = !form_unknown(w);
      // in d2d the parser leaves the low byte of a burst or idle word's remainder to the count
      if (!C2C && w[63:61] != K_LINK) begin
        crc_ok = (w[23:8] == want[23:8]);
        p.word_fold[8*i+:8] = w[7:0] ^ want[7:0];
      end else crc_ok = (w[23:0] == want);
      if (w[63:61] != K_LINK && w[23:0] == (want ^ fold)) rx_dirty = 0;
      if (!crc_ok) begin
        p.bad[i] = 1;
        p.ev_crc = 1;
        if (inject) crc_hits[i]++;
        if (inject && i == crc_target) crc_target = (crc_target + 1) % WORDS;
      end else if (!known) begin
        p.bad[i] = 1;
        p.ev_unknown = 1;
      end else p.good[i] = 1;
      if (w[63:61] == K_LINK) begin
        if (w[60:57] == L_REPLAY && w[23:0] == want) rx_acc = INIT;
      end else rx_acc = INIT;
    end
    if (fault_here) fault_beats++;
    p.data = data;
    p.ctrl = ctrl & ~bad;
    p.link = 0;
    p.seq_valid = 0;
    p.ack_valid = 0;
    p.link_type = 'x;
    p.link_seq = 'x;
    p.link_id = 'x;
    p.seq = 'x;
    p.ack = 'x;
    p.fold_valid = 0;
    p.fold_split = 0;
    p.fold = 'x;
    for (int i = 0; i < WORDS; i++) begin
      logic [63:0] w = data[64*i+:64];
      if (!p.good[i]) continue;
      if (w[63:61] == K_LINK && !p.link) begin
        p.link = 1;
        p.link_type = w[60:57];
        p.link_seq = w[39:32];
        p.link_id = w[31:24];
      end
      if (w[63:61] == K_IDLE && !p.seq_valid) begin
        p.seq_valid = 1;
        p.seq = w[39:32];
      end
      if (w[63:61] != K_LINK) begin
        p.ack_valid = 1;
        p.ack = w[31:24];
        if (!C2C && !p.fold_valid) p.fold = p.word_fold[8*i+:8];
        if (!C2C && p.fold_valid && p.word_fold[8*i+:8] != p.fold) p.fold_split = 1;
        if (!C2C) p.fold_valid = 1;
      end
    end
    p.abs = abs;
    p.tx_link = tx_link;
    return p;
  endfunction

  // burst and idle words among the good words of a beat
  int fold_rejects = 0;
  function automatic logic [WORDS-1:0] fold_words(logic [BEAT_W-1:0] data, logic [WORDS-1:0] good);
    for (int i = 0; i < WORDS; i++)
    fold_words[i] = good[i] && data[64*i+63] && data[64*i+61+:3] != K_LINK;
  endfunction

  // receive scoreboard
  burst_t got_burst[CHANNELS];
  bit got_open[CHANNELS];
  packet_t rx_pkt[CHANNELS];
  bit rx_pkt_open[CHANNELS];
  int bursts_got = 0, packets_got = 0, packets_flagged = 0, packets_lost = 0;
  int three_seg_beats = 0, zero_len_segs = 0, aborts = 0, rollbacks = 0, guards = 0;
  int peer_aborts = 0, partial_closed = 0, bursts_cut = 0, new_packets = 0;

  // c2c: a link drop closes every open packet with the flag and flags the next packet to end on
  // every packet channel, since whole packets can be lost while the link is down
  bit flag_next[CHANNELS];
  bit link_dropped = 0;
  int drop_flagged = 0;

  function automatic void deliver_packet(int ch, packet_t p);
    packets_got++;
    if ($test$plusargs("debug"))
      $display("%0t: ch %0d packet %0d bytes err %0d", $time, ch, p.bytes.size(), p.err);
    if (peer_aborts > 0) new_packets++;
    if (!C2C || (err_rate == 0 && guard_rate == 0)) begin
      packet_t want;
      if (expect_packets[ch].size() == 0) fail($sformatf("ch %0d: packet nobody sent", ch));
      want = expect_packets[ch].pop_front();
      if (C2C && flag_next[ch]) begin
        flag_next[ch] = 0;
        drop_flagged++;
        if (!p.err)
          fail($sformatf("ch %0d: first packet after the link drop without the flag", ch));
        want.err = 1;
      end
      // an end of packet with error carries no byte count, so its last word counts whole
      if (want.err)
        while (want.bytes.size() % 8 != 0 && p.bytes.size() > want.bytes.size())
        want.bytes.push_back(p.bytes[want.bytes.size()]);
      if (want.bytes != p.bytes || want.err != p.err)
        fail($sformatf(
             "ch %0d: packet of %0d bytes err %0d, sent %0d bytes err %0d",
             ch,
             p.bytes.size(),
             p.err,
             want.bytes.size(),
             want.err
             ));
      return;
    end
    // c2c: an unflagged packet must be the next one sent or a later one
    if (p.err) begin
      packets_flagged++;
      return;
    end
    while (1) begin
      packet_t want;
      if (expect_packets[ch].size() == 0)
        fail($sformatf(
             "ch %0d: unflagged packet of %0d bytes matches nothing sent", ch, p.bytes.size()));
      want = expect_packets[ch].pop_front();
      if (want.bytes == p.bytes && !want.err) return;
      packets_lost++;
    end
  endfunction

  function automatic void close_all_packets();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (rx_pkt_open[ch]) begin
        rx_pkt[ch].err = 1;
        deliver_packet(ch, rx_pkt[ch]);
        rx_pkt_open[ch] = 0;
        rx_pkt[ch].bytes.delete();
      end
      got_open[ch] = 0;
      got_burst[ch].words.delete();
    end
  endfunction

  // an open packet cut by a link drop is a prefix of the one sent, whole words
  function automatic void check_cut(int ch, string cause);
    packet_t want = (expect_packets[ch].size() != 0) ? expect_packets[ch][0] : building[ch];
    int n = rx_pkt[ch].bytes.size();
    if (n > (want.bytes.size() + 7) / 8 * 8)
      fail($sformatf(
           "ch %0d: %0d bytes of a packet of %0d cut by the %s", ch, n, want.bytes.size(), cause));
    for (int i = 0; i < n && i < want.bytes.size(); i++)
    if (rx_pkt[ch].bytes[i] != want.bytes[i])
      fail($sformatf("ch %0d: packet cut by the %s differs at byte %0d", ch, cause, i));
    partial_closed++;
  endfunction

  function automatic void close_cut_packets();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (got_open[ch]) bursts_cut++;
      if (rx_pkt_open[ch]) check_cut(ch, "link drop");
      rx_pkt_open[ch] = 0;
      rx_pkt[ch].bytes.delete();
      got_open[ch] = 0;
      got_burst[ch].words.delete();
    end
  endfunction

  // a peer reset loses every uncommitted burst, and a packet cut short must be a prefix of the one
  // sent (its last word whole, as the byte count never arrived)
  function automatic void close_old_epoch();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (got_open[ch]) bursts_cut++;
      if (rx_pkt_open[ch]) check_cut(ch, "peer reset");
      rx_pkt_open[ch] = 0;
      rx_pkt[ch].bytes.delete();
      got_open[ch] = 0;
      got_burst[ch].words.delete();
      expect_bursts[ch].delete();
      expect_packets[ch].delete();
    end
  endfunction

  function automatic void take_segment(int k);
    int ch = cw_seg_ch[7*k+:7];
    int lo = cw_seg_lo[4*k+:4];
    int n = cw_seg_n[5*k+:5];
    if (lo + n > WORDS) fail("segment past the end of the beat");
    if (ch >= CHANNELS) fail("segment on a channel that does not exist");
    if (n == 0) zero_len_segs++;
    if (cw_seg_first[k]) begin
      if (got_open[ch] && !C2C) fail($sformatf("ch %0d: burst opened twice", ch));
      got_open[ch] = 1;
      got_burst[ch].words.delete();
      got_burst[ch].sop = cw_seg_sop[k];
      got_burst[ch].channel = ch;
    end else if (!got_open[ch]) begin
      if (!C2C) fail($sformatf("ch %0d: continuation of no burst", ch));
      // a c2c slice guard dropped the start of this burst
      got_open[ch] = 1;
      got_burst[ch].words.delete();
      if (!rx_pkt_open[ch]) begin
        rx_pkt[ch].bytes.delete();
        rx_pkt[ch].err  = 1;
        rx_pkt_open[ch] = 1;
      end
    end
    for (int w = lo; w < lo + n; w++) got_burst[ch].words.push_back(cw_data[64*w+:64]);
    // packet view
    if (cw_seg_first[k]) begin
      if (cw_seg_sop[k]) begin
        if (rx_pkt_open[ch]) begin
          if (!C2C) fail($sformatf("ch %0d: start of packet inside a packet", ch));
          rx_pkt[ch].err = 1;
          deliver_packet(ch, rx_pkt[ch]);
        end
        rx_pkt[ch].bytes.delete();
        rx_pkt[ch].err  = 0;
        rx_pkt_open[ch] = 1;
      end else if (!rx_pkt_open[ch]) begin
        if (!C2C) fail($sformatf("ch %0d: burst without start of packet", ch));
        rx_pkt[ch].bytes.delete();
        rx_pkt[ch].err  = 1;
        rx_pkt_open[ch] = 1;
      end
    end
    for (int w = lo; w < lo + n; w++) begin
      int nb = 8;
      if (cw_seg_eop[k] && w == lo + n - 1)
        nb = (cw_seg_bytes[3*k+:3] == 0) ? 8 : cw_seg_bytes[3*k+:3];
      for (int j = 0; j < nb; j++) rx_pkt[ch].bytes.push_back(cw_data[64*w+8*j+:8]);
    end
    if (cw_seg_last[k]) begin
      burst_t b = got_burst[ch];
      logic [3:0] eopf;
      if (cw_seg_eop[k] && n == 0 && !cw_seg_first[k]) begin
        // closing arrives a beat after the last word: trim that word
        int nb = (cw_seg_bytes[3*k+:3] == 0) ? 8 : cw_seg_bytes[3*k+:3];
        repeat (8 - nb) void'(rx_pkt[ch].bytes.pop_back());
      end
      eopf = cw_seg_err[k] ? 4'b0001 : cw_seg_eop[k] ? {1'b1, cw_seg_bytes[3*k+:3]} : 4'b0000;
      if (cw_seg_err[k] && !cw_seg_eop[k]) fail("error flag without end of packet");
      b.eopf = eopf;
      got_open[ch] = 0;
      bursts_got++;
      if (!C2C) begin
        burst_t want;
        if (expect_bursts[ch].size() == 0) fail($sformatf("ch %0d: burst nobody sent", ch));
        want = expect_bursts[ch].pop_front();
        if (want.words != b.words && $test$plusargs("debug"))
          for (int w = 0; w < want.words.size() && w < b.words.size(); w++)
          if (want.words[w] != b.words[w])
            $display("  word %0d of the burst: got %016h sent %016h", w, b.words[w], want.words[w]);
        if (want.sop != b.sop || want.eopf != b.eopf || want.words != b.words)
          fail($sformatf(
               "ch %0d: burst sop %0d eopf %b %0d words, sent sop %0d eopf %b %0d words",
               ch,
               b.sop,
               b.eopf,
               b.words.size(),
               want.sop,
               want.eopf,
               want.words.size()
               ));
      end
      if (cw_seg_eop[k]) begin
        rx_pkt[ch].err |= cw_seg_err[k];
        deliver_packet(ch, rx_pkt[ch]);
        rx_pkt_open[ch] = 0;
        rx_pkt[ch].bytes.delete();
      end
    end
  endfunction

  // clocked processes
  int cycle = 0;
  int prev_adv = 0;
  bit forward_wait = 0;
  int forward_next = 0;
  int resume_abs = 0;
  int dsk_count = 0;
  pc_beat_t fwd;
  bit link_up_next;
  bit link_was_up = 0;

  int peer_wait = 0;
  bit peer_seen = 0;
  bit peer_waiting = 0;
  bit peer_resumed = 0;
  logic [7:0] peer_seq;
  logic [7:0] peer_offset = 8'd0;
  int epoch_base = 0;

  // a burst open at the commit point, with at most the given words of it committed
  function automatic bit partly_committed(int words = 32);
    for (int ch = 0; ch < CHANNELS; ch++)
    if (got_open[ch] && rx_pkt_open[ch] && got_burst[ch].words.size() <= words) return 1;
    return 0;
  endfunction

  // the far side comes back with nothing in flight and its numbering at the commit point
  function automatic void restart_far_side();
    epoch++;
    word_q.delete();
    ctrl_q.delete();
    since_burst_cw = 100;
    pending_eopf   = 4'b0000;
    special_left   = 0;
    special_len.delete();
    tx_burst_open = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      pkt_left[ch]  = 0;
      pkt_err[ch]   = 0;
      pkt_fresh[ch] = 0;
      pkt_bytes[ch].delete();
      building[ch].bytes.delete();
      building[ch].err = 0;
    end
    while (history.size() > epoch_base) void'(history.pop_back());
    next_abs = epoch_base;
    replay_start_due = 0;
    replay_from = -1;
  endfunction

  initial begin
    void'($value$plusargs("beats=%d", n_beats));
    void'($value$plusargs("errors=%d", err_rate));
    void'($value$plusargs("guard=%d", guard_rate));
    void'($value$plusargs("aborts=%d", abort_rate));
    void'($value$plusargs("small=%d", small_mix));
    void'($value$plusargs("links=%d", link_rate));
    void'($value$plusargs("peer=%d", peer_at));
    void'($value$plusargs("peer_delay=%d", peer_delay));
    void'($value$plusargs("peer_flight=%d", peer_flight));
    for (int i = 0; i < STAMP_FILL; i++) begin
      wire_beat_t z;
      z.data  = '0;
      z.ctrl  = '0;
      z.link  = 0;
      z.abs   = -2;
      z.epoch = -1;
      stamp_expect.push_back(z);
    end
    map_tx_adv = 0;
    lm_link_up = 0;
    rt_beat_data = '0;
    rt_beat_ctrl = '0;
    rt_beat_link = 0;
    rt_beat_seq = 0;
    fc_tx_cal = '0;
    rr_ack_seq = 0;
    dsk_valid = 0;
    dsk_data = '0;
    dsk_ctrl = '0;
    dsk_bad = '0;
    rr_valid = 0;
    rr_data = '0;
    rr_ctrl = '0;
    rr_good = '0;
    rr_bad = '0;
    rr_seq = 0;
    rr_first = 0;
    rr_resume = 0;
    rr_abort = 0;
    lm_peer_reset = 0;
    rs_room = 2'b11;
  end

  always @(posedge clk) begin
    if (rst_n && enable) begin
      cycle++;

      // transmit side: the stamp took rt_beat_* if map_tx_adv was high
      if (map_tx_adv) begin
        wire_beat_t out;
        if (!tx_have) fail("driver had no beat");
        stamp_expect.push_back(stamp_model(
                               tx_cur, fc_tx_cal, rr_ack_seq, tx_cur.abs[7:0], lm_link_up));
        if ((tx_cur.link || C2C) && link_up_count < 12) link_up_count++;
        if (!tx_cur.link && !lm_link_up) down_numbered++;
        tx_have = 0;
      end
      if (!lm_link_up) tx_down_seen = 1;

      // far side reset: the link drops, lm_peer_reset pulses while it is down, then a new bring-up
      lm_peer_reset <= 1'b0;
      case (peer_phase)
        0:
        if (peer_at > 0 && next_abs >= peer_at && link_up_count >= 12 && !forward_wait) begin
          peer_phase = 5;
          peer_wait  = 40;
        end
        // go ahead only with a burst open at the commit point, else try again later
        5:
        if (--peer_wait <= 0) begin
          if (partly_committed()) begin
            peer_phase = (peer_flight != 0) ? 6 : 1;
            peer_wait  = peer_delay;
          end else begin
            peer_phase = 0;
            peer_at = next_abs + $urandom_range(5, 40);
          end
        end
        1:
        if (--peer_wait <= 0) begin
          lm_peer_reset <= 1'b1;
          peer_phase = 2;
        end
        3: if (--peer_wait <= 0) peer_phase = 4;
        6:
        // c2c does not pause, so it drops the link while a burst is open at the commit point
        if (C2C ? partly_committed(
                4
            ) : pc_valid && pc_expect.size() != 0 && pc_expect[0].abs >= 0 && !pc_expect[0].tx_link)
          peer_phase = 1;
        default: ;
      endcase
      if (peer_phase inside {[1 : 3]}) link_up_count = 0;
      link_up_next = (link_up_count >= 12);

      // a new stamped beat leaves the stamp one cycle after each advance
      if (prev_adv) begin
        wire_beat_t want;
        logic [BEAT_W-1:0] d;
        logic [WORDS-1:0] c;
        logic [WORDS-1:0] b;
        pc_beat_t p;
        want = stamp_expect.pop_front();
        d = st_beat_data;
        c = st_beat_ctrl;
        if (st_beat_data !== want.data || st_beat_ctrl !== want.ctrl) begin
          for (int i = 0; i < WORDS; i++)
          if (st_beat_data[64*i+:64] !== want.data[64*i+:64])
            $display(
                "  word %0d: stamp %016h model %016h",
                i,
                st_beat_data[64*i+:64],
                want.data[64*i+:64]
            );
          fail($sformatf("stamp output differs from the model (beat abs %0d)", want.abs));
        end
        // the parser sees the link state of the cycle in which the beat is on its input
        p = rx_model(
          d,
          c,
          b,
          link_up_next,
          (want.abs != -2) && ($urandom_range(
              0, 999
          ) < err_rate),
          want.abs,
          want.link
        );
        p.epoch = want.epoch;
        pc_expect.push_back(p);
        dsk_valid <= 1'b1;
        dsk_data  <= d;
        dsk_ctrl  <= c;
        dsk_bad   <= b;
        dsk_count++;
      end else dsk_valid <= 1'b0;
      prev_adv = map_tx_adv;

      // parser output against the model
      if (pc_valid) begin
        pc_beat_t want;
        if (pc_expect.size() == 0) fail("checked beat with nothing sent");
        want = pc_expect.pop_front();
        if (pc_data !== want.data || pc_ctrl !== want.ctrl) fail("pc data or mask differs");
        if (pc_good !== want.good || pc_bad !== want.bad)
          fail($sformatf(
               "abs %0d: pc_good %04h pc_bad %04h, model %04h %04h",
               want.abs,
               pc_good,
               pc_bad,
               want.good,
               want.bad
               ));
        if (pc_link !== want.link || (want.link && {pc_link_type, pc_link_seq, pc_link_id} !==
                                      {want.link_type, want.link_seq, want.link_id}))
          fail("link summary differs");
        if (pc_seq_valid !== want.seq_valid || (want.seq_valid && pc_seq !== want.seq))
          fail("sequence summary differs");
        if (pc_ack_valid !== want.ack_valid || (want.ack_valid && pc_ack !== want.ack))
          fail("acknowledge summary differs");
        if (pc_fold_valid !== want.fold_valid || pc_fold_split !== want.fold_split ||
            (want.fold_valid && pc_fold !== want.fold))
          fail($sformatf(
               "abs %0d: sequence fold %b %b %h, model %b %b %h",
               want.abs,
               pc_fold_valid,
               pc_fold_split,
               pc_fold,
               want.fold_valid,
               want.fold_split,
               want.fold
               ));
        if ({pc_ev_crc24, pc_ev_unknown} !== {want.ev_crc, want.ev_unknown})
          fail($sformatf(
               "events %b%b, model %b%b", pc_ev_crc24, pc_ev_unknown, want.ev_crc, want.ev_unknown
               ));
        fwd = want;
      end

      // retry stand-in: numbered beats in order, wait for the resume point after a rollback
      rr_valid  <= 1'b0;
      rr_resume <= 1'b0;
      rr_abort  <= 1'b0;
      // the retry receiver aborts when the link drops while it is forwarding
      if (!C2C && link_was_up && !lm_link_up && !forward_wait) rr_abort <= 1'b1;
      if (C2C && link_was_up && !lm_link_up) link_dropped = 1;
      link_was_up = lm_link_up;
      if ($test$plusargs("debug")) begin
        if (cm_rollback) $display("%0d: rollback to %0d guard %0d", cycle, cm_commit_seq, cm_guard);
        if (rr_valid)
          $display("%0d: rr seq %0d resume %0d abort %0d", cycle, rr_seq, rr_resume, rr_abort);
        if (cw_valid)
          $display(
              "%0d: cw commit now %0d segs %b ch %0d/%0d/%0d lo %0d/%0d/%0d n %0d/%0d/%0d",
              cycle,
              cm_commit_seq,
              cw_seg_v,
              cw_seg_ch[6:0],
              cw_seg_ch[13:7],
              cw_seg_ch[20:14],
              cw_seg_lo[3:0],
              cw_seg_lo[7:4],
              cw_seg_lo[11:8],
              cw_seg_n[4:0],
              cw_seg_n[9:5],
              cw_seg_n[14:10]
          );
      end
      if (cm_ev_place) place_events++;
      if (cm_rollback) begin
        rollbacks++;
        if (cm_guard) guards++;
        forward_wait = 1;
        resume_abs   = commit_abs_of(cm_commit_seq);
        if (cm_commit_pos != 0) fail("resume point inside a beat");
        replay_start_due = (peer_phase == 0) || (peer_phase == 4);
        replays++;
      end
      if (pc_valid && !fwd.tx_link && fwd.abs >= 0 && fwd.epoch == epoch && lm_link_up) begin
        bit take;
        bit resume;
        take   = 0;
        resume = 0;
        if (C2C) take = 1;
        else if (forward_wait) begin
          if (fwd.abs == resume_abs) begin
            take = 1;
            resume = 1;
            forward_wait = 0;
            if (peer_waiting) peer_resumed = 1;
          end
        end else if (fwd.abs == forward_next) take = 1;
        if (take) begin
          forward_next = fwd.abs + 1;
          rr_valid <= 1'b1;
          rr_data  <= pc_data;
          rr_ctrl  <= pc_ctrl;
          rr_good  <= pc_good;
          rr_bad   <= pc_bad;
          if (!C2C && pc_fold_valid && (pc_fold_split || pc_fold != 8'(fwd.abs))) begin
            fold_rejects++;
            rr_good <= pc_good & ~fold_words(pc_data, pc_good);
            rr_bad  <= pc_bad | fold_words(pc_data, pc_good);
          end
          // link numbering restarts with each epoch, the commit count runs on
          rr_seq <= 8'(fwd.abs - epoch_base) + peer_offset;
          rr_first <= 4'd0;
          rr_resume <= resume;
          if (!C2C && !resume && $urandom_range(0, 999) < abort_rate) rr_abort <= 1'b1;
        end
      end

      // commit bus
      if (cw_valid) begin
        if (peer_waiting) begin
          if (!C2C && !peer_resumed) fail("beat emitted after the peer reset before the resume");
          if (!C2C && cm_commit_seq != peer_offset + 8'd1)
            fail("first beat of the new epoch is not at the commit point");
          peer_waiting = 0;
        end
        if ($countones(cw_seg_v) == 3) three_seg_beats++;
        for (int k = 0; k < 3; k++) if (cw_seg_v[k]) take_segment(k);
      end else if (peer_waiting && !C2C && cm_commit_seq != peer_offset)
        fail("commit sequence moved after the peer reset");
      if (cw_abort && !peer_seen) begin
        if (!C2C) fail("abort in the replay build without a peer reset");
        if (!cw_valid) fail("abort with neither a beat nor a peer reset");
        aborts++;
        if ($test$plusargs("debug")) $display("%0d: abort, link dropped %0d", cycle, link_dropped);
        if (link_dropped) begin
          close_cut_packets();
          for (int ch = 0; ch < CHANNELS; ch++) flag_next[ch] = ch < 64;
        end else close_all_packets();
        link_dropped = 0;
      end

      // the cycle after lm_peer_reset: one abort, the commit count kept, the old epoch gone
      if (peer_seen) begin
        peer_seen = 0;
        if (!cw_abort) fail("no abort after the peer reset");
        if (cw_valid) fail("beat emitted with the peer-reset abort");
        if (cm_commit_seq != peer_seq) fail("commit sequence moved at the peer reset");
        peer_aborts++;
        close_old_epoch();
        if (link_dropped) for (int ch = 0; ch < CHANNELS; ch++) flag_next[ch] = ch < 64;
        link_dropped = 0;
        peer_offset  = cm_commit_seq;
        epoch_base   = C2C ? next_abs : commit_abs_of(cm_commit_seq);
        restart_far_side();
        forward_wait = !C2C;
        resume_abs = epoch_base;
        peer_waiting = 1;
        peer_phase = 3;
        peer_wait = 8;
      end
      if (lm_peer_reset) begin
        peer_seen = 1;
        peer_seq  = cm_commit_seq;
      end
      if (!C2C) commit_abs = commit_abs_of(cm_commit_seq);

      // stimulus for the next cycle
      if (!tx_have) begin
        tx_cur  = choose_beat();
        tx_have = 1;
      end
      plan_up = link_up_count >= 12;
      map_tx_adv   <= ($urandom_range(0, 99) < adv_rate);
      rt_beat_data <= tx_cur.data;
      rt_beat_ctrl <= tx_cur.ctrl;
      rt_beat_link <= tx_cur.link;
      rt_beat_seq  <= tx_cur.abs[7:0];
      if ($urandom_range(0, 20) == 0) fc_tx_cal <= {$urandom, $urandom, $urandom};
      rr_ack_seq <= $urandom_range(0, 255);
      lm_link_up <= link_up_next;
      for (int s = 0; s < 2; s++) rs_room[s] <= !($urandom_range(0, 999) < guard_rate);
      if (next_abs >= n_beats) stop_new = 1;
    end
  end

  function automatic int commit_abs_of(logic [7:0] seq);
    int base = commit_abs;
    return base + ((int'(seq) - base) & 8'hFF);
  endfunction

  // finish once every burst has arrived
  function automatic bit all_done();
    if (!stop_new || word_q.size() != 0) return 0;
    if (!C2C && commit_abs < next_abs) return 0;
    for (int ch = 0; ch < CHANNELS; ch++) if (pkt_left[ch] != 0) return 0;
    return 1;
  endfunction

  task automatic finish_check();
    if (!C2C) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (expect_bursts[ch].size() != 0)
          fail($sformatf("ch %0d: %0d bursts never arrived", ch, expect_bursts[ch].size()));
        if (expect_packets[ch].size() != 0)
          fail($sformatf("ch %0d: %0d packets never arrived", ch, expect_packets[ch].size()));
      end
    end else if (err_rate == 0 && guard_rate == 0) begin
      for (int ch = 0; ch < CHANNELS; ch++)
      if (expect_packets[ch].size() != 0) fail($sformatf("ch %0d: packets missing", ch));
    end
    if (err_rate > 0) begin
      if (injected == 0) fail("no error was injected");
      for (int i = 0; i < WORDS; i++) $write("%0d ", crc_hits[i]);
      $display(" crc failures by word, target %0d", crc_target);
      for (int i = 0; i < WORDS; i++)
      if (crc_hits[i] == 0 && err_rate >= 20) fail($sformatf("no crc failure at word %0d", i));
      if (!C2C && rollbacks == 0) fail("errors but no rollback");
      if (err_rate >= 20 && faults_made == 0) fail("no protocol fault was made");
      if (C2C && aborts == 0) fail("errors but no abort");
    end
    // every protocol fault is counted once; in d2d a beat behind an earlier error is never taken
    if (C2C && place_events != fault_beats)
      fail($sformatf(
           "%0d beats with words out of place counted, %0d made", place_events, fault_beats));
    if (!C2C && (place_events > fault_beats || (fault_beats > 0 && place_events == 0)))
      fail($sformatf(
           "%0d beats with words out of place counted, %0d made", place_events, fault_beats));
    if (guard_rate > 0 && !C2C && guards == 0) fail("no guard rollback");
    if (small_mix != 0 && three_seg_beats == 0) fail("no beat with three segments");
    if (peer_at > 0) begin
      if (peer_aborts != 1) fail($sformatf("%0d peer-reset aborts, one expected", peer_aborts));
      if (partial_closed == 0) fail("no packet was partly committed at the peer reset");
      if (bursts_cut == 0) fail("no burst was open at the commit point at the peer reset");
      if (new_packets == 0) fail("no packet delivered after the peer reset");
      if (C2C && drop_flagged == 0) fail("no packet flagged after the link drop");
      if (peer_flight != 0 && down_numbered == 0)
        fail("no numbered beat was stamped with the link down");
      $display(
          "%s: peer reset closed %0d partial packets, %0d open bursts; %0d packets after it, %0d flagged by the link drop, %0d numbered beats stamped with the link down",
          C2C ? "c2c" : "d2d", partial_closed, bursts_cut, new_packets, drop_flagged,
          down_numbered);
    end
    $display(
        "%s: %0d beats, %0d bursts, %0d packets sent; %0d bursts %0d packets delivered, %0d flagged, %0d lost",
        C2C ? "c2c" : "d2d", next_abs, bursts_sent, packets_sent, bursts_got, packets_got,
        packets_flagged, packets_lost);
    $display(
        "%s: %0d errors injected (%0d framing, %0d unknown, %0d protocol in %0d beats, %0d counted), %0d rollbacks (%0d guard), %0d aborts, %0d three-segment beats, %0d closing-only segments",
        C2C ? "c2c" : "d2d", injected, framing_made, unknown_made, faults_made, fault_beats,
        place_events, rollbacks, guards, aborts, three_seg_beats, zero_len_segs);
    if (!C2C) $display("d2d: %0d beats with a sequence fold off the count", fold_rejects);
  endtask

  bit done = 0;
  int idle_after_done = 0;
  always @(posedge clk) begin
    if (rst_n && enable && !done && all_done()) begin
      idle_after_done++;
      if (idle_after_done > 400) begin
        finish_check();
        done = 1;
      end
    end
  end

endmodule

module tb;
  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  string build = "d2d";
  int seed = 1;
  logic run_d2d, run_c2c;

  parse_env #(
      .BUILD(0)
  ) u_d2d (
      .clk(clk),
      .rst_n(rst_n),
      .enable(run_d2d)
  );
  parse_env #(
      .BUILD(1)
  ) u_c2c (
      .clk(clk),
      .rst_n(rst_n),
      .enable(run_c2c)
  );

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("build=%s", build));
    void'($urandom(seed));
    run_d2d = (build == "d2d");
    run_c2c = (build == "c2c");
    repeat (4) @(posedge clk);
    rst_n = 1;
  end

  always @(posedge clk) begin
    if ((!run_d2d || u_d2d.done) && (!run_c2c || u_c2c.done)) begin
      $display("TEST PASSED");
      $finish;
    end
  end

  initial begin
    repeat (400000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end
endmodule
