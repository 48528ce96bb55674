`timescale 1ns / 1ps

module tb;

  localparam int SLICE = 0;
  localparam int SEGS = 3;
  localparam int NCH = 67;
  localparam int LCH = 32;
  localparam int BURST_MAX = 256;
  localparam int BURST_MIN = 64;
  localparam int BURST_SHORT_WORDS = 8;
  localparam int EL_DATA = 0;
  localparam int EL_BURST = 1;
  localparam int EL_IDLE = 2;
  localparam int POOL_XOFF = 194;

  typedef struct packed {
    logic [1023:0] data;
    logic [2:0] v;
    logic [20:0] ch;
    logic [11:0] lo;
    logic [14:0] n;
    logic [2:0] first;
    logic [2:0] sop;
    logic [2:0] last;
    logic [2:0] eop;
    logic [8:0] bytes;
    logic [2:0] err;
    logic abort;
  } cbeat_t;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  // dut ports
  logic cw_valid;
  logic [1023:0] cw_data;
  logic [2:0] cw_seg_v;
  logic [20:0] cw_seg_ch;
  logic [11:0] cw_seg_lo;
  logic [14:0] cw_seg_n;
  logic [2:0] cw_seg_first, cw_seg_sop, cw_seg_last, cw_seg_eop, cw_seg_err;
  logic [8:0] cw_seg_bytes;
  logic cw_abort;
  logic rs_room;
  logic [9:0] rs_pool_used;
  logic [319:0] rs_ch_rows;
  logic [31:0] chan_ready;
  logic m_tvalid, m_tready, m_tlast, m_tuser;
  logic [1023:0] m_tdata;
  logic [127:0] m_tkeep;
  logic [4:0] m_tdest;
  logic ev_rx, ev_err;

  azd_rx_reasm #(
      .SLICE(SLICE)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cw_valid     (cw_valid),
      .cw_data      (cw_data),
      .cw_seg_v     (cw_seg_v),
      .cw_seg_ch    (cw_seg_ch),
      .cw_seg_lo    (cw_seg_lo),
      .cw_seg_n     (cw_seg_n),
      .cw_seg_first (cw_seg_first),
      .cw_seg_sop   (cw_seg_sop),
      .cw_seg_last  (cw_seg_last),
      .cw_seg_eop   (cw_seg_eop),
      .cw_seg_bytes (cw_seg_bytes),
      .cw_seg_err   (cw_seg_err),
      .cw_abort     (cw_abort),
      .rs_room      (rs_room),
      .rs_pool_used (rs_pool_used),
      .rs_ch_rows   (rs_ch_rows),
      .chan_ready   (chan_ready),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .m_axis_tdata (m_tdata),
      .m_axis_tkeep (m_tkeep),
      .m_axis_tlast (m_tlast),
      .m_axis_tdest (m_tdest),
      .m_axis_tuser (m_tuser),
      .rs_ev_rx_pkt (ev_rx),
      .rs_ev_err_pkt(ev_err)
  );

  // test knobs
  int unsigned seed = 1;
  int pkts_total = 3000;
  int max_len = 1518;
  int slice_pct = 70;
  int idle_pct = 3;
  int split_pct = 5;
  int abort_pm = 0;
  int err_pct = 5;
  int ready_pct = 90;
  int tready_pct = 85;
  int flip_pct = 2;
  int rate_pct = 100;
  int stall_ch = -1;
  int hold_cycles = 0;
  int nchan = 32;
  int min_xfer_pct = 0;
  longint backlog_cycles = 0;
  longint backlog_xfers = 0;
  int reset_at = -1;
  int share = 0;
  int fc_loop = 0;
  int eoplost_pm = 0;
  int resets = 0;

  // link stream
  int el_kind[$];
  int el_ch[$];
  bit el_sop[$];
  bit el_eop[$];
  int el_bytes[$];
  bit el_err[$];
  logic [63:0] el_word[$];

  // packet source per channel
  int src_left[NCH];
  bit src_first[NCH];
  int pkts_made = 0;
  bit stream_done = 0;

  // segment derivation state
  bit d_open = 0;
  int d_ch;
  bit d_sop, d_eop, d_err;
  int d_bytes;

  // expected egress model per local channel
  byte unsigned exp_bytes[LCH][$];
  int exp_len[LCH][$];
  bit exp_err[LCH][$];
  byte unsigned cur_bytes[LCH][$];
  bit m_open[LCH];
  bit m_perr[LCH];
  bit m_ob_v = 0;
  int m_ob_lc;
  int m_ob_words;
  bit m_ob_cp;

  // received packets
  byte unsigned rx_bytes[LCH][$];

  cbeat_t cq[$];
  int pkts_rx = 0, pkts_rx_err = 0, pkts_exp = 0, beats_sent = 0, aborts = 0, splits = 0;
  int max_pool = 0, room_low = 0;
  longint cycle = 0;
  longint lat_sent = -1;
  longint lat_seen = -1;

  function automatic bit in_slice(int ch);
    return (ch < 64) && ((ch & 1) == SLICE);
  endfunction

  function automatic int pick_len();
    int r = $urandom_range(0, 99);
    if (r < 30) return $urandom_range(1, 72);
    if (r < 45) return $urandom_range(73, 300);
    return $urandom_range(1, max_len);
  endfunction

  // one burst or idle word into the link stream
  task automatic gen_step();
    int cands[$];
    int ch, b, words, w;
    if ($urandom_range(0, 99) < idle_pct) begin
      push_idle();
      return;
    end
    for (int c = 0; c < NCH; c++) begin
      if (in_slice(c) && ((c >> 1) >= nchan)) continue;
      // share limit: a channel over its share is not scheduled, as its xoff would do
      // after the flow-control loop
      if (share > 0 && in_slice(c) && over_share[c>>1]) continue;
      if (src_left[c] > 0) cands.push_back(c);
    end
    if (cands.size() < 6 && pkts_made < pkts_total) begin
      if ($urandom_range(0, 99) < slice_pct) ch = 2 * $urandom_range(0, nchan - 1) + SLICE;
      else ch = $urandom_range(0, NCH - 1);
      if (src_left[ch] == 0) begin
        src_left[ch]  = pick_len();
        src_first[ch] = 1;
        pkts_made++;
        cands.push_back(ch);
      end
    end
    if (cands.size() == 0) begin
      push_idle();
      stream_done = (pkts_made >= pkts_total);
      for (int c = 0; c < NCH; c++) if (src_left[c] > 0) stream_done = 0;
      return;
    end
    ch = cands[$urandom_range(0, cands.size()-1)];
    if (src_left[ch] >= BURST_MAX + BURST_MIN) b = BURST_MAX;
    else if (src_left[ch] > BURST_MAX) b = BURST_MAX - BURST_MIN;
    else b = src_left[ch];
    words = (b + 7) / 8;
    el_kind.push_back(EL_BURST);
    el_ch.push_back(ch);
    el_sop.push_back(src_first[ch]);
    // a lost EOP leaves the packet open, and the next SOP must close it flagged
    el_eop.push_back((b == src_left[ch]) && (($urandom_range(0, 999
                     ) >= eoplost_pm) || (pkts_made >= pkts_total - 200)));
    el_bytes.push_back(b % 8);
    el_err.push_back((b == src_left[ch]) && ($urandom_range(0, 99) < err_pct));
    el_word.push_back({$urandom, $urandom});
    src_first[ch] = 0;
    src_left[ch] -= b;
    for (w = 0; w < words; w++) begin
      el_kind.push_back(EL_DATA);
      el_ch.push_back(ch);
      el_sop.push_back(0);
      el_eop.push_back(0);
      el_bytes.push_back(0);
      el_err.push_back(0);
      el_word.push_back({$urandom, $urandom});
    end
    for (w = words; w < BURST_SHORT_WORDS; w++) push_idle();
  endtask

  task automatic push_idle();
    el_kind.push_back(EL_IDLE);
    el_ch.push_back(0);
    el_sop.push_back(0);
    el_eop.push_back(0);
    el_bytes.push_back(0);
    el_err.push_back(0);
    el_word.push_back({$urandom, $urandom});
  endtask

  // model of what the egress must deliver
  task automatic model_first(int lc, bit sop);
    if (sop && m_open[lc]) begin
      close_pkt(lc, 1, 8);
    end
    if (sop) begin
      m_open[lc] = 1;
      m_perr[lc] = 0;
    end else if (!m_open[lc]) begin
      m_open[lc] = 1;
      m_perr[lc] = 1;
    end
  endtask

  task automatic close_pkt(int lc, bit err, int lb);
    int len = cur_bytes[lc].size();
    if (len > 0) len = len - 8 + lb;
    for (int i = 0; i < len; i++) exp_bytes[lc].push_back(cur_bytes[lc][i]);
    exp_len[lc].push_back(len);
    exp_err[lc].push_back(err);
    cur_bytes[lc].delete();
    m_open[lc] = 0;
    m_perr[lc] = 0;
    pkts_exp++;
  endtask

  task automatic model_seg(cbeat_t cb, int k);
    int lc = cb.ch[k*7+:7] >> 1;
    int lo = cb.lo[k*4+:4];
    int n = cb.n[k*5+:5];
    bit cont = !cb.first[k] && m_ob_v;
    logic [63:0] w;
    if (!cont) begin
      m_ob_cp = cb.sop[k] && m_open[lc];
      model_first(lc, cb.sop[k]);
      m_ob_v = 1;
      m_ob_lc = lc;
      m_ob_words = 0;
    end
    for (int i = 0; i < n; i++) begin
      w = cb.data[(lo+i)*64+:64];
      for (int j = 0; j < 8; j++) cur_bytes[lc].push_back(w[8*j+:8]);
    end
    m_ob_words += n;
    if (cb.last[k]) begin
      if (cb.eop[k])
        close_pkt(lc, m_perr[lc] | cb.err[k], (cb.bytes[k*3+:3] == 0) ? 8 : cb.bytes[k*3+:3]);
      else m_perr[lc] |= cb.err[k];
      m_ob_v = 0;
    end
  endtask

  task automatic model_abort();
    if (m_ob_v) begin
      close_pkt(m_ob_lc, 1, 8);
      m_ob_v = 0;
    end
    for (int c = 0; c < LCH; c++) if (m_open[c]) close_pkt(c, 1, 8);
  endtask

  // cut positions [p0,p1) of the next 16 stream elements into one commit beat
  task automatic make_beat(int p0, int p1, bit abort, output cbeat_t cb);
    int ns = 0;
    bit have = 0;
    int s_ch, s_lo, s_n;
    bit s_first, s_sop;
    cb = '0;
    for (int p = 0; p < 16; p++) cb.data[p*64+:64] = el_word[p];
    if (d_open) begin
      have = 1;
      s_ch = d_ch;
      s_first = 0;
      s_sop = d_sop;
      s_lo = p0;
      s_n = 0;
    end
    for (int p = p0; p < p1; p++) begin
      if (el_kind[p] == EL_DATA) begin
        if (!have) $fatal(1, "TEST FAILED: generator data outside a burst");
        if (s_n == 0) s_lo = p;
        s_n++;
      end else begin
        if (d_open) begin
          if (ns >= SEGS) $fatal(1, "TEST FAILED: generator made too many segments");
          put_seg(cb, ns, s_ch, s_lo, s_n, s_first, s_sop, 1, d_eop, d_bytes, d_err);
          ns++;
          d_open = 0;
          have   = 0;
        end
        if (el_kind[p] == EL_BURST) begin
          d_open = 1;
          d_ch = el_ch[p];
          d_sop = el_sop[p];
          d_eop = el_eop[p];
          d_bytes = el_bytes[p];
          d_err = el_err[p];
          have = 1;
          s_ch = d_ch;
          s_first = 1;
          s_sop = d_sop;
          s_lo = (p + 1) % 16;
          s_n = 0;
        end
      end
    end
    if (have && (s_first || s_n != 0)) begin
      if (ns >= SEGS) $fatal(1, "TEST FAILED: generator made too many segments");
      put_seg(cb, ns, s_ch, s_lo, s_n, s_first, s_sop, 0, 0, 0, 0);
      ns++;
    end
    cb.abort = abort;
    for (int k = 0; k < SEGS; k++) if (cb.v[k] && in_slice(cb.ch[k*7+:7])) model_seg(cb, k);
    if (abort) begin
      model_abort();
      aborts++;
    end
  endtask

  task automatic put_seg(inout cbeat_t cb, input int k, int ch, int lo, int n, bit first, bit sop,
                         bit last, bit eop, int bytes, bit err);
    cb.v[k] = 1;
    cb.ch[k*7+:7] = ch;
    cb.lo[k*4+:4] = lo;
    cb.n[k*5+:5] = n;
    cb.first[k] = first;
    cb.sop[k] = sop;
    cb.last[k] = last;
    cb.eop[k] = eop;
    cb.bytes[k*3+:3] = bytes;
    cb.err[k] = err;
  endtask

  task automatic build_beats();
    cbeat_t cb;
    int e;
    bit ab;
    while (el_kind.size() < 16 && !stream_done) gen_step();
    if (el_kind.size() < 16) begin
      while (el_kind.size() < 16) push_idle();
    end
    ab = ($urandom_range(0, 999) < abort_pm);
    if ($urandom_range(0, 99) < split_pct) begin
      e = $urandom_range(1, 15);
      make_beat(0, e, 0, cb);
      cq.push_back(cb);
      make_beat(e, 16, ab, cb);
      cq.push_back(cb);
      splits++;
    end else begin
      make_beat(0, 16, ab, cb);
      cq.push_back(cb);
    end
    for (int p = 0; p < 16; p++) begin
      void'(el_kind.pop_front());
      void'(el_ch.pop_front());
      void'(el_sop.pop_front());
      void'(el_eop.pop_front());
      void'(el_bytes.pop_front());
      void'(el_err.pop_front());
      void'(el_word.pop_front());
    end
  endtask

  // a reset drops everything in flight; traffic starts again from clean packets
  task automatic flush_all();
    cq.delete();
    el_kind.delete();
    el_ch.delete();
    el_sop.delete();
    el_eop.delete();
    el_bytes.delete();
    el_err.delete();
    el_word.delete();
    for (int c = 0; c < NCH; c++) src_left[c] = 0;
    d_open = 0;
    m_ob_v = 0;
    for (int c = 0; c < LCH; c++) begin
      exp_bytes[c].delete();
      exp_len[c].delete();
      exp_err[c].delete();
      cur_bytes[c].delete();
      rx_bytes[c].delete();
      m_open[c] = 0;
      m_perr[c] = 0;
    end
  endtask

  function automatic bit all_sent();
    return stream_done && (el_kind.size() == 0) && (cq.size() == 0) && !d_open;
  endfunction

  // every channel but the stalled one has sent and delivered all it had
  function automatic bit others_done();
    if (pkts_made < pkts_total) return 0;
    for (int c = 0; c < NCH; c++) if (src_left[c] > 0 && c != 2 * stall_ch + SLICE) return 0;
    return all_delivered(stall_ch);
  endfunction

  function automatic bit all_delivered(int skip);
    for (int c = 0; c < LCH; c++) begin
      if (c == skip) continue;
      if (exp_len[c].size() != 0) return 0;
    end
    return 1;
  endfunction

  // drive the commit bus and the sink
  always @(negedge clk) begin
    cbeat_t cb;
    if (rst_n) begin
      if (cq.size() < 3 && !(stream_done && el_kind.size() == 0 && !d_open)) build_beats();
      cw_valid <= 0;
      cw_seg_v <= 0;
      cw_abort <= 0;
      if (rs_room && cq.size() > 0 && ($urandom_range(
              0, 99
          ) < rate_pct) && cycle >= hold_cycles) begin
        cb = cq.pop_front();
        cw_valid <= 1;
        cw_data <= cb.data;
        cw_seg_v <= cb.v;
        cw_seg_ch <= cb.ch;
        cw_seg_lo <= cb.lo;
        cw_seg_n <= cb.n;
        cw_seg_first <= cb.first;
        cw_seg_sop <= cb.sop;
        cw_seg_last <= cb.last;
        cw_seg_eop <= cb.eop;
        cw_seg_bytes <= cb.bytes;
        cw_seg_err <= cb.err;
        cw_abort <= cb.abort;
        beats_sent++;
        if (lat_sent < 0 && (cb.v & cb.last) != 0 && in_slice(cb.ch[6:0]) && cb.v[0] && cb.last[0])
          lat_sent = cycle;
      end
      if (!rs_room) room_low++;
      m_tready <= ($urandom_range(0, 99) < tready_pct);
      for (int c = 0; c < LCH; c++) begin
        if ($urandom_range(0, 99) < flip_pct) chan_ready[c] <= ($urandom_range(0, 99) < ready_pct);
      end
      if (stall_ch >= 0) chan_ready[stall_ch] <= others_done();
      if (all_sent() && cycle > hold_cycles) begin
        if (stall_ch < 0 || all_delivered(stall_ch)) begin
          chan_ready <= '1;
          m_tready   <= 1;
        end
      end
    end
  end

  // check every transfer against the model
  always @(posedge clk) begin
    if (!rst_n && (m_tvalid || rs_room)) $fatal(1, "TEST FAILED: ports active in reset");
    if (rst_n && m_tvalid && m_tready) check_xfer();
    // egress rate while the pool holds a backlog
    if (rst_n && rs_pool_used >= 64) begin
      backlog_cycles++;
      if (m_tvalid && m_tready) backlog_xfers++;
    end
    if (rst_n && m_tvalid && lat_sent >= 0 && lat_seen < 0) lat_seen = cycle;
    if (rst_n) begin
      cycle++;
      if (rs_pool_used > max_pool) max_pool = rs_pool_used;
    end
  end

  // chan_ready rule: a burst of channel c starts at cycle t only if chan_ready[c]
  // was 1 in a cycle p with t - p >= READY_DMIN and at most READY_DMAX cycles in
  // [p, t-1] that were not stalled (tvalid and not tready). READY_DMAX is 3 + 4
  // transfers per burst ahead, a burst here taking two transfers plus an abort close.
  localparam int READY_DMIN = 6;
  localparam int READY_DMAX = 3 + 4 * 3;
  localparam int HIST = 4096;
  logic [LCH-1:0] hist_ready[HIST];
  bit hist_adv[HIST];
  bit prev_v = 0, prev_r = 0, prev_last = 1;
  int prev_dest = -1;
  int ready_checks = 0;
  always @(posedge clk) begin
    int h, t, adv;
    bit ok;
    h = int'(cycle % HIST);
    hist_ready[h] = chan_ready;
    hist_adv[h] = !(m_tvalid && !m_tready);
    if (!rst_n) begin
      prev_v = 0;
      prev_last = 1;
      prev_dest = -1;
    end else begin
      // a transfer that opens a packet or changes channel opens a burst
      if (m_tvalid && (!prev_v || prev_r) && (prev_last || m_tdest != prev_dest) && cycle > HIST) begin
        ok  = 0;
        adv = 0;
        for (t = 1; t < HIST; t++) begin
          adv += hist_adv[(h-t+HIST)%HIST];
          if (adv > READY_DMAX) break;
          if (t >= READY_DMIN && hist_ready[(h-t+HIST)%HIST][m_tdest]) begin
            ok = 1;
            break;
          end
        end
        ready_checks++;
        if (!ok)
          $fatal(
              1,
              "TEST FAILED: burst of channel %0d started without chan_ready in its window",
              m_tdest
          );
      end
      if (m_tvalid && m_tready) begin
        prev_last = m_tlast;
        prev_dest = m_tdest;
      end
      prev_v = m_tvalid;
      prev_r = m_tready;
    end
  end

  // share state as the source sees it, fc_loop cycles late
  logic [LCH-1:0] over_hist[$];
  logic [LCH-1:0] over_share = '0;
  always @(posedge clk) begin
    logic [LCH-1:0] over;
    for (int c = 0; c < LCH; c++) over[c] = rs_ch_rows[10*c+:10] > share;
    over_hist.push_back(over);
    if (over_hist.size() > fc_loop) over_share <= over_hist.pop_front();
  end

  task automatic check_xfer();
    int lc = m_tdest;
    int nb = 0;
    bit seen_zero = 0;
    int len;
    for (int i = 0; i < 128; i++) begin
      if (m_tkeep[i]) begin
        if (seen_zero) $fatal(1, "TEST FAILED: tkeep not contiguous from byte 0");
        nb++;
      end else seen_zero = 1;
    end
    if (!m_tlast && (nb == 0 || (nb % 8) != 0))
      $fatal(1, "TEST FAILED: non-final transfer with %0d bytes on channel %0d", nb, lc);
    for (int i = 0; i < nb; i++) rx_bytes[lc].push_back(m_tdata[8*i+:8]);
    if (m_tlast) begin
      if (exp_len[lc].size() == 0)
        $fatal(1, "TEST FAILED: channel %0d delivered a packet that was never sent", lc);
      len = exp_len[lc].pop_front();
      if (rx_bytes[lc].size() != len)
        $fatal(
            1,
            "TEST FAILED: channel %0d packet length %0d, expected %0d",
            lc,
            rx_bytes[lc].size(),
            len
        );
      for (int i = 0; i < len; i++) begin
        if (rx_bytes[lc][i] != exp_bytes[lc][i])
          $fatal(
              1,
              "TEST FAILED: channel %0d byte %0d is %02x, expected %02x",
              lc,
              i,
              rx_bytes[lc][i],
              exp_bytes[lc][i]
          );
      end
      for (int i = 0; i < len; i++) void'(exp_bytes[lc].pop_front());
      rx_bytes[lc].delete();
      if (m_tuser != exp_err[lc][0])
        $fatal(
            1, "TEST FAILED: channel %0d error flag %0b, expected %0b", lc, m_tuser, exp_err[lc][0]
        );
      void'(exp_err[lc].pop_front());
      pkts_rx++;
      if (m_tuser) pkts_rx_err++;
    end
  endtask

  // stalled channel must not hold the others back, and alone it must stay below
  // the pool xoff threshold; every row still held is one it references
  int stall_seen = 0;
  always @(posedge clk) begin
    if (rst_n && stall_ch >= 0 && others_done() && exp_len[stall_ch].size() != 0 && !stall_seen) begin
      stall_seen = 1;
      $display("stalled channel references %0d rows, %0d rows held", rs_ch_rows[10*stall_ch+:10],
               rs_pool_used);
      if (rs_ch_rows[10*stall_ch+:10] < rs_pool_used)
        $fatal(
            1,
            "TEST FAILED: %0d rows held but the stalled channel counts %0d",
            rs_pool_used,
            rs_ch_rows[10*stall_ch+:10]
        );
      if (share > 0 && rs_pool_used >= POOL_XOFF)
        $fatal(
            1,
            "TEST FAILED: one stalled channel holds %0d rows, pool xoff is %0d",
            rs_pool_used,
            POOL_XOFF
        );
    end
  end

  // every row held is referenced by some channel
  always @(posedge clk) begin
    int refs = 0;
    for (int c = 0; c < LCH; c++) refs += rs_ch_rows[10*c+:10];
    if (rst_n && refs < rs_pool_used)
      $fatal(1, "TEST FAILED: %0d rows held, %0d row references counted", rs_pool_used, refs);
  end

  initial begin
    int wd;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("pkts=%d", pkts_total));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("slice_pct=%d", slice_pct));
    void'($value$plusargs("idle_pct=%d", idle_pct));
    void'($value$plusargs("split_pct=%d", split_pct));
    void'($value$plusargs("abort_pm=%d", abort_pm));
    void'($value$plusargs("err_pct=%d", err_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("tready_pct=%d", tready_pct));
    void'($value$plusargs("flip_pct=%d", flip_pct));
    void'($value$plusargs("rate_pct=%d", rate_pct));
    void'($value$plusargs("stall_ch=%d", stall_ch));
    void'($value$plusargs("hold=%d", hold_cycles));
    void'($value$plusargs("nchan=%d", nchan));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("share=%d", share));
    void'($value$plusargs("fc_loop=%d", fc_loop));
    void'($value$plusargs("eoplost_pm=%d", eoplost_pm));
    void'($value$plusargs("min_xfer_pct=%d", min_xfer_pct));
    void'($urandom(seed));
    for (int c = 0; c < NCH; c++) src_left[c] = 0;
    cw_valid = 0;
    cw_seg_v = 0;
    cw_abort = 0;
    cw_data = '0;
    cw_seg_ch = '0;
    cw_seg_lo = '0;
    cw_seg_n = '0;
    cw_seg_first = '0;
    cw_seg_sop = '0;
    cw_seg_last = '0;
    cw_seg_eop = '0;
    cw_seg_bytes = '0;
    cw_seg_err = '0;
    chan_ready = '1;
    m_tready = 1;
    repeat (5) @(posedge clk);
    rst_n = 1;
    wd = 0;
    while (!(all_sent() && all_delivered(
        -1
    ) && rs_pool_used == 0)) begin
      @(posedge clk);
      wd++;
      if (wd == reset_at) begin
        @(negedge clk);
        rst_n = 0;
        cw_valid = 0;
        cw_seg_v = 0;
        cw_abort = 0;
        flush_all();
        resets++;
        repeat (3) @(negedge clk);
        rst_n = 1;
      end
      if (wd > 1000000)
        $fatal(1, "TEST FAILED: watchdog, %0d of %0d packets delivered", pkts_rx, pkts_exp);
    end
    repeat (20) @(posedge clk);
    if (rs_pool_used != 0) $fatal(1, "TEST FAILED: %0d rows still held", rs_pool_used);
    if (rs_ch_rows != '0) $fatal(1, "TEST FAILED: rows still counted per channel");
    for (int c = 0; c < LCH; c++) begin
      if (rx_bytes[c].size() != 0)
        $fatal(1, "TEST FAILED: channel %0d has an unterminated packet", c);
    end
    if (pkts_rx == 0) $fatal(1, "TEST FAILED: nothing delivered");
    if (stall_ch >= 0 && !stall_seen) $fatal(1, "TEST FAILED: stall case not reached");
    $display(
        "beats %0d splits %0d aborts %0d resets %0d packets %0d errored %0d max pool %0d room low %0d cycles %0d",
        beats_sent, splits, aborts, resets, pkts_rx, pkts_rx_err, max_pool, room_low, cycle);
    $display("first burst: commit to egress %0d cycles", lat_seen - lat_sent);
    $display("burst starts checked against chan_ready %0d", ready_checks);
    if (min_xfer_pct > 0) begin
      $display("egress transfers in %0d of %0d cycles with 64 or more rows held (%0d%%)",
               backlog_xfers, backlog_cycles, backlog_cycles ? 100 * backlog_xfers / backlog_cycles : 0);
      if (backlog_cycles < 1000) $fatal(1, "TEST FAILED: backlog too short to measure the egress");
      if (100 * backlog_xfers < min_xfer_pct * backlog_cycles)
        $fatal(1, "TEST FAILED: egress below %0d%% of cycles under backlog", min_xfer_pct);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
