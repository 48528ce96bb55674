
// packet under test, bytes in stream order
class tb_pkt;
  int ch;
  int id;
  byte unsigned data[];
  int sent_cyc;
endclass

module tb;

  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam int NCH = AZD_CHANNELS;
  localparam int QW = 12;
  localparam int WATCHDOG = 400000;

  // clock, reset, configuration
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n;

  logic [5:0] cfg_bmax;
  logic [5:0] cfg_bshort;
  logic [5:0] cfg_bmin;
  logic cfg_min_en;
  logic [NCH*QW-1:0] cfg_quantum;
  logic [NCH-1:0] fc_xon;
  logic map_tx_adv;
  logic rt_pk_hold;

  // stream sources
  logic [1:0] s_tvalid;
  logic [1:0] s_tready;
  logic [AZD_AXIS_DATA_W-1:0] s_tdata[2];
  logic [AZD_AXIS_KEEP_W-1:0] s_tkeep[2];
  logic [1:0] s_tlast;
  logic [AZD_TDEST_W-1:0] s_tdest[2];
  logic [31:0] chan_space[2];

  // queue to scheduler
  logic [32*12-1:0] rec_bytes[2];
  logic [31:0] rec_end[2];
  logic [31:0] rec_sop[2];
  logic [32*12-1:0] rec2_bytes[2];
  logic [31:0] rec2_end[2];
  logic [1:0] take_valid;
  logic [4:0] take_chan[2];
  logic [11:0] take_bytes[2];
  logic [1:0] take_last;
  logic [1:0] rd_valid;
  logic [4:0] rd_chan[2];
  logic [4:0] rd_words[2];
  logic [1:0] q_rd_valid;
  logic [AZD_BEAT_W-1:0] q_rd_data[2];
  logic [3:0] q_rd_start[2];

  // protocol sources (channel 64 on engine 0, 65 on engine 1)
  logic [11:0] pr_rec_bytes[2];
  logic [1:0] pr_rec_end;
  logic [1:0] pr_rec_sop;
  logic [1:0] pr_take_valid;
  logic [11:0] pr_take_bytes[2];
  logic [1:0] pr_take_last;
  logic [1:0] pr_rd_valid;
  logic [4:0] pr_rd_words[2];
  logic [AZD_BEAT_W-1:0] pr_rd_data[2];

  // scheduler to packer
  logic [1:0] ck_valid;
  logic [2*AZD_BEAT_W-1:0] ck_data;
  logic [7:0] ck_start;
  logic [9:0] ck_words;
  logic [1:0] ck_sop;
  logic [1:0] ck_last;
  logic [1:0] ck_eop;
  logic [5:0] ck_eopb;
  logic [13:0] ck_chan;
  logic [3:0] ck_pop;
  logic [9:0] done_words;

  // doorbell and packer output
  logic mg_valid;
  logic [63:0] mg_data;
  logic mg_ready;
  logic [AZD_BEAT_W-1:0] pk_data;
  logic [15:0] pk_ctrl;
  logic pk_empty;

  genvar gs;
  generate
    for (gs = 0; gs < 2; gs++) begin : g_q
      azd_tx_queue #(
          .SLICE(gs)
      ) u_q (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_axis_tvalid (s_tvalid[gs]),
          .s_axis_tready (s_tready[gs]),
          .s_axis_tdata  (s_tdata[gs]),
          .s_axis_tkeep  (s_tkeep[gs]),
          .s_axis_tlast  (s_tlast[gs]),
          .s_axis_tdest  (s_tdest[gs]),
          .txq_chan_space(chan_space[gs]),
          .txq_rec_bytes (rec_bytes[gs]),
          .txq_rec_end   (rec_end[gs]),
          .txq_rec_sop   (rec_sop[gs]),
          .txq_rec2_bytes(rec2_bytes[gs]),
          .txq_rec2_end  (rec2_end[gs]),
          .sch_take_valid(take_valid[gs]),
          .sch_take_chan (take_chan[gs]),
          .sch_take_bytes(take_bytes[gs]),
          .sch_take_last (take_last[gs]),
          .sch_rd_valid  (rd_valid[gs]),
          .sch_rd_chan   (rd_chan[gs]),
          .sch_rd_words  (rd_words[gs]),
          .txq_rd_valid  (q_rd_valid[gs]),
          .txq_rd_data   (q_rd_data[gs]),
          .txq_rd_start  (q_rd_start[gs])
      );
    end
  endgenerate

  azd_tx_sched u_sch (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_burst_max     (cfg_bmax),
      .reg_burst_min     (cfg_bmin),
      .reg_burst_min_en  (cfg_min_en),
      .reg_quantum       (cfg_quantum),
      .fc_xon            (fc_xon),
      .txq0_rec_bytes    (rec_bytes[0]),
      .txq0_rec_end      (rec_end[0]),
      .txq0_rec_sop      (rec_sop[0]),
      .txq0_rec2_bytes   (rec2_bytes[0]),
      .txq0_rec2_end     (rec2_end[0]),
      .txq1_rec_bytes    (rec_bytes[1]),
      .txq1_rec_end      (rec_end[1]),
      .txq1_rec_sop      (rec_sop[1]),
      .txq1_rec2_bytes   (rec2_bytes[1]),
      .txq1_rec2_end     (rec2_end[1]),
      .sch0_take_valid   (take_valid[0]),
      .sch0_take_chan    (take_chan[0]),
      .sch0_take_bytes   (take_bytes[0]),
      .sch0_take_last    (take_last[0]),
      .sch1_take_valid   (take_valid[1]),
      .sch1_take_chan    (take_chan[1]),
      .sch1_take_bytes   (take_bytes[1]),
      .sch1_take_last    (take_last[1]),
      .sch0_rd_valid     (rd_valid[0]),
      .sch0_rd_chan      (rd_chan[0]),
      .sch0_rd_words     (rd_words[0]),
      .sch1_rd_valid     (rd_valid[1]),
      .sch1_rd_chan      (rd_chan[1]),
      .sch1_rd_words     (rd_words[1]),
      .txq0_rd_data      (q_rd_data[0]),
      .txq0_rd_start     (q_rd_start[0]),
      .txq1_rd_data      (q_rd_data[1]),
      .txq1_rd_start     (q_rd_start[1]),
      .axq_rec_bytes     (pr_rec_bytes[0]),
      .axq_rec_end       (pr_rec_end[0]),
      .axq_rec_sop       (pr_rec_sop[0]),
      .sch_axq_take_valid(pr_take_valid[0]),
      .sch_axq_take_bytes(pr_take_bytes[0]),
      .sch_axq_take_last (pr_take_last[0]),
      .sch_axq_rd_valid  (pr_rd_valid[0]),
      .sch_axq_rd_words  (pr_rd_words[0]),
      .axq_rd_data       (pr_rd_data[0]),
      .axc_rec_bytes     (pr_rec_bytes[1]),
      .axc_rec_end       (pr_rec_end[1]),
      .axc_rec_sop       (pr_rec_sop[1]),
      .sch_axc_take_valid(pr_take_valid[1]),
      .sch_axc_take_bytes(pr_take_bytes[1]),
      .sch_axc_take_last (pr_take_last[1]),
      .sch_axc_rd_valid  (pr_rd_valid[1]),
      .sch_axc_rd_words  (pr_rd_words[1]),
      .axc_rd_data       (pr_rd_data[1]),
      .sch_ck_valid      (ck_valid),
      .sch_ck_data       (ck_data),
      .sch_ck_start      (ck_start),
      .sch_ck_words      (ck_words),
      .sch_ck_sop        (ck_sop),
      .sch_ck_last       (ck_last),
      .sch_ck_eop        (ck_eop),
      .sch_ck_eopb       (ck_eopb),
      .sch_ck_chan       (ck_chan),
      .pk_ck_pop         (ck_pop),
      .pk_done_words     (done_words)
  );

  azd_burst_pack u_pk (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_burst_short(cfg_bshort),
      .fc_xon_msg     (fc_xon[AZD_CH_MSG]),
      .sch_ck_valid   (ck_valid),
      .sch_ck_data    (ck_data),
      .sch_ck_start   (ck_start),
      .sch_ck_words   (ck_words),
      .sch_ck_sop     (ck_sop),
      .sch_ck_last    (ck_last),
      .sch_ck_eop     (ck_eop),
      .sch_ck_eopb    (ck_eopb),
      .sch_ck_chan    (ck_chan),
      .pk_ck_pop      (ck_pop),
      .pk_done_words  (done_words),
      .mg_tx_valid    (mg_valid),
      .mg_tx_data     (mg_data),
      .pk_mg_ready    (mg_ready),
      .map_tx_adv     (map_tx_adv),
      .rt_pk_hold     (rt_pk_hold),
      .pk_beat_data   (pk_data),
      .pk_beat_ctrl   (pk_ctrl),
      .pk_beat_empty  (pk_empty)
  );

  // ------------------------------------------------------------------
  // test state
  string test_name;
  int seed;
  longint cyc;
  int errors;
  tb_pkt send_q[NCH][$];
  tb_pkt exp_q[NCH][$];
  int pkt_ids[NCH];
  int src_rate;  // percent of cycles a stream source offers a transfer
  int src_full;  // non-final transfers are 128 bytes
  int adv_mode;  // 0 every cycle, 1 gearbox pattern, 2 random
  int hold_pct;
  bit run_msgs;
  bit in_reset;
  bit rst_probe;

  task automatic fail(string why);
    show_stats();
    $display("TEST FAILED: %s (cycle %0d)", why, cyc);
    $fatal(1, "TEST FAILED");
  endtask

  function automatic byte unsigned pat(int ch, int id, int k);
    int unsigned h;
    h = (ch * 131 + id * 7919 + k * 31) ^ (seed * 32'h9E37_79B1);
    h = h ^ (h >> 13);
    return h[7:0] ^ h[15:8];
  endfunction

  task automatic add_pkt(int ch, int len);
    tb_pkt p = new();
    p.ch   = ch;
    p.id   = pkt_ids[ch]++;
    p.data = new[len];
    foreach (p.data[k]) p.data[k] = pat(ch, p.id, k);
    send_q[ch].push_back(p);
  endtask

  function automatic int pending_all();
    int n = 0;
    for (int c = 0; c < NCH; c++) n += send_q[c].size() + exp_q[c].size();
    return n;
  endfunction

  // ------------------------------------------------------------------
  // stream sources, one per slice; channels interleave by transfer
  int s_off[NCH];
  int s_busy_ch[2];
  int s_nbytes[2];
  int s_rr[2];

  task automatic src_pick(int s);
    int start = $urandom_range(31);
    s_busy_ch[s] = -1;
    if ($urandom_range(99) >= src_rate) return;
    for (int k = 0; k < 32; k++) begin
      int t = (start + k) % 32;
      int ch = 2 * t + s;
      if (send_q[ch].size() != 0 && chan_space[s][t]) begin
        tb_pkt p = send_q[ch][0];
        int rem = p.data.size() - s_off[ch];
        int n;
        if (src_full) n = (rem > 128) ? 128 : rem;
        else begin
          n = 8 * $urandom_range(1, 16);
          if (n >= rem) n = rem;
        end
        s_busy_ch[s] = ch;
        s_nbytes[s]  = n;
        s_tvalid[s] <= 1'b1;
        s_tdest[s]  <= t[4:0];
        s_tlast[s]  <= (n == rem);
        for (int b = 0; b < 128; b++) begin
          s_tkeep[s][b] <= (b < n);
          s_tdata[s][8*b+:8] <= (b < n) ? p.data[s_off[ch]+b] : 8'($urandom);
        end
        return;
      end
    end
  endtask

  for (genvar gsrc = 0; gsrc < 2; gsrc++) begin : g_src
    always @(posedge clk) begin
      if (in_reset) begin
        s_tvalid[gsrc] <= rst_probe;
        s_busy_ch[gsrc] = -1;
      end else begin
        if (s_tvalid[gsrc] && s_tready[gsrc]) begin
          int ch;
          ch = s_busy_ch[gsrc];
          s_off[ch] += s_nbytes[gsrc];
          if (s_off[ch] == send_q[ch][0].data.size()) begin
            send_q[ch][0].sent_cyc = int'(cyc);
            exp_q[ch].push_back(send_q[ch].pop_front());
            s_off[ch] = 0;
          end
          s_tvalid[gsrc] <= 1'b0;
          src_pick(gsrc);
        end else if (!s_tvalid[gsrc]) begin
          src_pick(gsrc);
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // protocol sources: a record of the head packet, reads return words one cycle later
  longint pr_taken[2][$];
  int pr_off[2];
  bit pr_started[2];

  task automatic pr_update_rec(int e);
    int ch = AZD_CH_AXI_REQ + e;
    if (send_q[ch].size() == 0) begin
      pr_rec_bytes[e] <= 0;
      pr_rec_end[e]   <= 1'b0;
      pr_rec_sop[e]   <= 1'b1;
    end else begin
      int rem = send_q[ch][0].data.size() - pr_off[e];
      pr_rec_bytes[e] <= (rem > 4095) ? 12'd4088 : 12'(rem);
      pr_rec_end[e]   <= (rem <= 4095);
      pr_rec_sop[e]   <= !pr_started[e];
    end
  endtask

  for (genvar ge = 0; ge < 2; ge++) begin : g_pr
    always @(posedge clk) begin
      int ch;
      ch = AZD_CH_AXI_REQ + ge;
      if (in_reset) begin
        pr_off[ge] = 0;
        pr_started[ge] = 0;
        pr_taken[ge].delete();
        pr_update_rec(ge);
      end else begin
        if (pr_rd_valid[ge]) begin
          for (int w = 0; w < 16; w++) begin
            if (w < pr_rd_words[ge]) begin
              if (pr_taken[ge].size() == 0) fail("protocol read beyond taken words");
              pr_rd_data[ge][64*w+:64] <= pr_taken[ge].pop_front();
            end else pr_rd_data[ge][64*w+:64] <= {$urandom, $urandom};
          end
        end
        if (pr_take_valid[ge]) begin
          tb_pkt p;
          int nb;
          nb = pr_take_bytes[ge];
          if (send_q[ch].size() == 0)
            fail($sformatf("protocol take on channel %0d with nothing queued", ch));
          p = send_q[ch][0];
          for (int w = 0; w < (nb + 7) / 8; w++) begin
            longint v;
            v = 0;
            for (int b = 0; b < 8; b++) if (8 * w + b < nb) v[8*b+:8] = p.data[pr_off[ge]+8*w+b];
            pr_taken[ge].push_back(v);
          end
          pr_off[ge] += nb;
          pr_started[ge] = 1;
          if (pr_take_last[ge]) begin
            if (pr_off[ge] != p.data.size())
              fail($sformatf(
                   "protocol take_last at %0d of %0d bytes, took %0d", pr_off[ge], p.data.size(), nb
                   ));
            p.sent_cyc = int'(cyc);
            exp_q[ch].push_back(send_q[ch].pop_front());
            pr_off[ge] = 0;
            pr_started[ge] = 0;
          end
        end
        pr_update_rec(ge);
      end
    end
  end

  // ------------------------------------------------------------------
  // doorbell source
  int msg_first_cyc;
  int msg_words_at_accept;
  bit msg_wait_on;
  int msg_wait_max;
  longint words_out;

  always @(posedge clk) begin
    if (in_reset) begin
      mg_valid <= 1'b0;
    end else begin
      if (mg_valid && mg_ready) begin
        tb_pkt p;
        p = new();
        p.ch = AZD_CH_MSG;
        p.id = pkt_ids[AZD_CH_MSG]++;
        p.data = new[8];
        foreach (p.data[k]) p.data[k] = mg_data[8*k+:8];
        exp_q[AZD_CH_MSG].push_back(p);
        msg_words_at_accept = int'(words_out);
        msg_wait_on = 1;
        mg_valid <= 1'b0;
      end else if (!mg_valid && run_msgs && !msg_wait_on && $urandom_range(99) < 5) begin
        mg_valid <= 1'b1;
        mg_data  <= {$urandom, $urandom};
      end
    end
  end

  // ------------------------------------------------------------------
  // pacing of the packer output
  int gear;
  always @(posedge clk) begin
    gear <= (gear == 66) ? 0 : gear + 1;
    case (adv_mode)
      0: map_tx_adv <= 1'b1;
      1: map_tx_adv <= !(gear == 20 || gear == 43 || gear == 65);
      default: map_tx_adv <= ($urandom_range(99) < 80);
    endcase
    rt_pk_hold <= ($urandom_range(99) < hold_pct);
  end

  // ------------------------------------------------------------------
  // reference parser of the packed beats
  typedef struct {
    int ch;
    int words;
    bit sop;
  } burst_t;
  bit b_open;
  burst_t b_cur;
  longint last_bctl;  // stream position of the last burst control word
  longint wpos;
  byte unsigned rx_buf[NCH][$];
  bit rx_in_pkt[NCH];
  int rx_bursts[NCH][$];
  longint rx_bytes[NCH];
  longint rx_pkts[NCH];
  longint beats_out;
  longint data_out;
  longint idle_out;
  longint ctrl_out;
  int max_close_per_beat;
  int split_checked;
  bit saw_513;

  // burst sizes of a packet, written from the BurstMax/BurstMin rule
  function automatic void model_split(int len, ref int sizes[$]);
    int rem = len;
    int bmax = 8 * cfg_bmax;
    int bmin = 8 * cfg_bmin;
    sizes.delete();
    while (rem > 0) begin
      int s;
      if (cfg_min_en) begin
        if (rem >= bmax + bmin) s = bmax;
        else if (rem > bmax) s = bmax - bmin;
        else s = rem;
      end else s = (rem > bmax) ? bmax : rem;
      sizes.push_back(s);
      rem -= s;
    end
  endfunction

  task automatic close_burst(logic [3:0] eopf);
    int ch = b_cur.ch;
    if (eopf == AZD_EOPF_ERR || (eopf != AZD_EOPF_NONE && !eopf[3]))
      fail("reserved or error EOP_Format");
    if (b_cur.words > cfg_bmax) fail($sformatf("burst of %0d words exceeds BurstMax", b_cur.words));
    if (b_cur.words == 0) fail("burst without data");
    if (eopf[3]) begin
      int nb = (eopf[2:0] == 0) ? 8 : eopf[2:0];
      int drop = 8 - nb;
      tb_pkt p;
      int sizes[$];
      repeat (drop) void'(rx_buf[ch].pop_back());
      rx_bursts[ch].push_back(8 * b_cur.words - drop);
      if (exp_q[ch].size() == 0) fail($sformatf("channel %0d delivered a packet never sent", ch));
      p = exp_q[ch].pop_front();
      if (p.data.size() != rx_buf[ch].size())
        fail($sformatf(
             "channel %0d packet %0d length %0d, sent %0d",
             ch,
             p.id,
             rx_buf[ch].size(),
             p.data.size()
             ));
      foreach (p.data[k])
      if (p.data[k] != rx_buf[ch][k])
        fail($sformatf("channel %0d packet %0d byte %0d differs", ch, p.id, k));
      if (ch != AZD_CH_MSG) begin
        model_split(p.data.size(), sizes);
        if (sizes.size() != rx_bursts[ch].size())
          fail($sformatf(
               "channel %0d packet of %0d bytes split into %0d bursts, rule gives %0d",
               ch,
               p.data.size(),
               rx_bursts[ch].size(),
               sizes.size()
               ));
        foreach (sizes[k])
        if (sizes[k] != rx_bursts[ch][k])
          fail($sformatf(
               "channel %0d packet of %0d bytes burst %0d is %0d bytes, rule gives %0d",
               ch,
               p.data.size(),
               k,
               rx_bursts[ch][k],
               sizes[k]
               ));
        split_checked++;
        if (p.data.size() == 513 && cfg_bmax == 32 && cfg_bmin == 8 && cfg_min_en && cfg_bshort == 8)
          saw_513 = 1;
      end
      rx_bytes[ch] += p.data.size();
      rx_pkts[ch]++;
      rx_buf[ch].delete();
      rx_bursts[ch].delete();
      rx_in_pkt[ch] = 0;
    end else begin
      rx_bursts[ch].push_back(8 * b_cur.words);
      rx_in_pkt[ch] = 1;
    end
    b_open = 0;
  endtask

  // xoff tracking: words of a channel after the scheduler sampled XOFF
  bit xoff_watch[NCH];
  int xoff_words[NCH];
  int xoff_max;
  longint xoff_low_cyc[NCH];
  longint ch_words[NCH];

  task automatic parse_beat();
    int closes = 0;
    for (int i = 0; i < 16; i++) begin
      logic [63:0] w = pk_data[64*i+:64];
      if (pk_ctrl[i]) begin
        logic [2:0] kind = w[63:61];
        logic [3:0] eopf = w[60:57];
        if (kind != AZD_CW_BURST && kind != AZD_CW_BURST_SOP && kind != AZD_CW_IDLE)
          fail("unknown control word kind");
        if (w[56:40] != 0 || w[31:0] != 0) fail("placeholder field not zero");
        if (kind == AZD_CW_IDLE && w[39:32] != 0) fail("idle word with channel field");
        if (b_open) begin
          close_burst(eopf);
          closes++;
        end else if (eopf != AZD_EOPF_NONE) fail("EOP_Format with no open burst");
        if (kind == AZD_CW_IDLE) idle_out++;
        else begin
          int ch = w[39:32];
          if (ch >= NCH) fail("channel out of range");
          if (wpos - last_bctl <= cfg_bshort)
            fail($sformatf(
                 "burst control words %0d apart, BurstShort %0d", wpos - last_bctl, cfg_bshort));
          if (kind[0] && rx_in_pkt[ch]) fail($sformatf("SOP on channel %0d inside a packet", ch));
          if (!kind[0] && !rx_in_pkt[ch])
            fail($sformatf("burst without SOP on idle channel %0d", ch));
          last_bctl = wpos;
          b_open = 1;
          b_cur.ch = ch;
          b_cur.words = 0;
          b_cur.sop = kind[0];
          ctrl_out++;
        end
      end else begin
        if (!b_open) fail("data word outside a burst");
        for (int b = 0; b < 8; b++) rx_buf[b_cur.ch].push_back(w[8*b+:8]);
        b_cur.words++;
        data_out++;
        ch_words[b_cur.ch]++;
        if (xoff_watch[b_cur.ch]) xoff_words[b_cur.ch]++;
      end
      if (pk_ctrl[i] && w[63:61] == AZD_CW_BURST_SOP && w[39:32] == AZD_CH_MSG && msg_wait_on) begin
        int wait_words = int'(words_out) + i - msg_words_at_accept;
        if (wait_words > msg_wait_max) msg_wait_max = wait_words;
        msg_wait_on = 0;
      end
      wpos++;
    end
    if (closes > max_close_per_beat) max_close_per_beat = closes;
    if ($test$plusargs("trace")) begin
      string line = "";
      for (int i = 0; i < 16; i++) begin
        logic [63:0] w = pk_data[64*i+:64];
        if (!pk_ctrl[i]) line = {line, " D"};
        else if (w[63:61] == AZD_CW_IDLE) line = {line, (w[60:57] != 0) ? " I*" : " i"};
        else line = {line, (w[60:57] != 0) ? " B*" : " B"};
      end
      $display("%0d beat%s", cyc, line);
    end
    words_out += 16;
    beats_out++;
  endtask

  // empty flag follows its definition
  always @(posedge clk) begin
    if (!in_reset) begin
      bit all_idle;
      all_idle = 1;
      for (int i = 0; i < 16; i++)
      if (!pk_ctrl[i] || pk_data[64*i+:64] != {AZD_CW_IDLE, 61'd0}) all_idle = 0;
      if (all_idle != pk_empty) fail("pk_beat_empty disagrees with the beat");
      if (map_tx_adv && !rt_pk_hold) parse_beat();
    end
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) fail("watchdog");
  end

  // engine statistics for debugging rates
  longint st_blk_cred[2], st_blk_bf[2], st_blk_win[2], st_blk_eng[2], st_infl_sum[2], st_cyc[2];
  longint st_issue[2], st_cur_blk[2], st_done[2], st_idle[2], st_rend[2], st_noc[2];
  for (genvar gd = 0; gd < 2; gd++) begin : g_st
    always @(posedge clk)
      if (!in_reset) begin
        st_infl_sum[gd] += u_sch.g_eng[gd].u_engine.sch_eng_infl_q;
        st_cyc[gd]++;
        if (u_sch.g_eng[gd].u_engine.sch_go_new) st_issue[gd]++;
        else if (u_sch.g_eng[gd].u_engine.sch_cur_ok) begin
          st_cur_blk[gd]++;
          if (!u_sch.g_eng[gd].u_engine.sch_cred_ok) st_blk_cred[gd]++;
          else if (!u_sch.g_eng[gd].u_engine.sch_bf_room) st_blk_bf[gd]++;
          else if (!u_sch.g_eng[gd].u_engine.sch_cur_win) st_blk_win[gd]++;
          else st_blk_eng[gd]++;
        end else if (u_sch.g_eng[gd].u_engine.sch_cur_done) st_done[gd]++;
        else if (u_sch.g_eng[gd].u_engine.sch_round_end) st_rend[gd]++;
        else if (!u_sch.g_eng[gd].u_engine.sch_act_q) st_noc[gd]++;
        else st_idle[gd]++;
      end
  end
  task automatic show_stats();
    for (int e = 0; e < 2; e++)
      $display(
          "engine %0d issue %0d blocked %0d visit-end %0d round-end %0d no-cand %0d other %0d",
          e,
          st_issue[e],
          st_cur_blk[e],
          st_done[e],
          st_rend[e],
          st_noc[e],
          st_idle[e]
      );
    for (int e = 0; e < 2; e++)
      $display(
          "engine %0d blocked by credits %0d, burst list %0d, window %0d, engine window %0d, mean in flight %.1f",
          e,
          st_blk_cred[e],
          st_blk_bf[e],
          st_blk_win[e],
          st_blk_eng[e],
          real'(st_infl_sum[e]) / st_cyc[e]
      );
  endtask

  // ------------------------------------------------------------------
  // common tasks
  task automatic reset_dut(int cycles);
    in_reset = 1;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    b_open = 0;
    last_bctl = -1000;
    for (int c = 0; c < NCH; c++) begin
      rx_buf[c].delete();
      rx_bursts[c].delete();
      rx_in_pkt[c] = 0;
      s_off[c] = 0;
    end
    @(posedge clk);
    in_reset = 0;
  endtask

  task automatic set_quantum(int ch, int q);
    cfg_quantum[ch*QW+:QW] = q[QW-1:0];
  endtask

  task automatic drain(int limit);
    int n = 0;
    while (pending_all() != 0) begin
      @(posedge clk);
      if (++n > limit) fail($sformatf("traffic did not drain, %0d packets left", pending_all()));
    end
    repeat (50) @(posedge clk);
  endtask

  task automatic check_idle_end();
    if (b_open) fail("burst left open after drain");
  endtask

  // ------------------------------------------------------------------
  // scenarios
  task automatic t_basic(int npkts, int maxlen);
    for (int k = 0; k < npkts; k++) begin
      int ch = $urandom_range(NCH - 2);
      add_pkt(ch, $urandom_range(1, maxlen));
    end
    run_msgs = 1;
    drain(200000);
    run_msgs = 0;
    repeat (100) @(posedge clk);
    if (msg_wait_on) fail("doorbell never sent");
    drain(1000);
    check_idle_end();
  endtask

  task automatic t_split513();
    cfg_bmax   = 32;
    cfg_bshort = 8;
    cfg_bmin   = 8;
    cfg_min_en = 1;
    repeat (5) @(posedge clk);
    for (int k = 0; k < 6; k++) begin
      add_pkt(6, 513);
      add_pkt(17, 513);
      add_pkt(AZD_CH_AXI_RSP, 513);
    end
    drain(20000);
    if (!saw_513) fail("513-byte packet not seen");
    $display("513-byte packets split as 256/192/65: checked");
  endtask

  task automatic t_three_close();
    // a slow consumer lets the packer fill whole beats from one slice
    cfg_bshort = 8;
    adv_mode   = 2;
    hold_pct   = 40;
    repeat (5) @(posedge clk);
    for (int k = 0; k < 40; k++) begin
      add_pkt(9, 64);
      add_pkt(9, 8);
      add_pkt(9, 8);
    end
    drain(20000);
    $display("most bursts closed in one beat: %0d", max_close_per_beat);
    if (max_close_per_beat < 3) fail("no beat closed three bursts");
  endtask

  // fill every channel, then measure over a window with the queues kept full
  real words_per_cycle;
  task automatic t_rate(int minlen, int maxlen, int chans, int win, output real eff,
                        output real idle_frac);
    longint d0, b0, i0;
    int per_ch = (win + 2000) * 128 * 3 / 2 / ((minlen + maxlen) / 2) / chans + 4;
    for (int r = 0; r < per_ch; r++)
      for (int c = 0; c < chans; c++) add_pkt(c, $urandom_range(minlen, maxlen));
    repeat (2000) @(posedge clk);
    d0 = data_out;
    b0 = beats_out;
    i0 = idle_out;
    repeat (win) @(posedge clk);
    eff = real'(data_out - d0) / real'(16 * (beats_out - b0));
    words_per_cycle = real'(data_out - d0) / real'(win);
    idle_frac = real'(idle_out - i0) / real'(16 * (beats_out - b0));
  endtask

  task automatic t_rate_proto(int len, int win);
    longint d0;
    for (int r = 0; r < (win + 2000) * 16 / (len / 8) + 8; r++) add_pkt(AZD_CH_AXI_REQ, len);
    repeat (2000) @(posedge clk);
    d0 = ch_words[AZD_CH_AXI_REQ];
    repeat (win) @(posedge clk);
    words_per_cycle = real'(ch_words[AZD_CH_AXI_REQ] - d0) / real'(win);
  endtask

  task automatic t_drr();
    localparam int N = 16;
    longint b0[N];
    int qs[N];
    real share;
    real tot, qtot;
    src_full = 1;
    qtot = 0;
    for (int k = 0; k < N; k++) begin
      qs[k] = 128 * (k % 8 + 1) + 64 * (k / 8);
      set_quantum(k, qs[k]);
      qtot += qs[k];
    end
    repeat (5) @(posedge clk);
    for (int r = 0; r < 320; r++) for (int k = 0; k < N; k++) add_pkt(k, 1518);
    repeat (3000) @(posedge clk);
    for (int k = 0; k < N; k++) b0[k] = ch_words[k];
    repeat (20000) @(posedge clk);
    tot = 0;
    for (int k = 0; k < N; k++) tot += real'(ch_words[k] - b0[k]);
    $display("link use %.4f", tot / (16.0 * 20000 * 64 / 67));
    for (int k = 0; k < N; k++) begin
      share = real'(ch_words[k] - b0[k]) / tot;
      $display("channel %0d quantum %0d share %.4f expected %.4f", k, qs[k], share, qs[k] / qtot);
      if (share < qs[k] / qtot * 0.95 || share > qs[k] / qtot * 1.05) errors++;
    end
    if (errors != 0) fail("DRR share off by more than 5%");
  endtask

  // after XOFF a channel sends at most the headroom budget H of 8 beats, 16 x 8 data words
  task automatic t_xoff();
    int bound = 16 * 8;
    src_full = 1;
    for (int r = 0; r < 120; r++) for (int c = 0; c < 8; c++) add_pkt(c, $urandom_range(64, 1518));
    for (int k = 0; k < 60; k++) begin
      int c = $urandom_range(7);
      repeat ($urandom_range(20, 120)) @(posedge clk);
      fc_xon[c] <= 1'b0;
      @(posedge clk);
      // the scheduler samples at this edge; count from here on
      xoff_words[c] = 0;
      xoff_watch[c] = 1;
      repeat ($urandom_range(60, 200)) @(posedge clk);
      xoff_watch[c] = 0;
      if (xoff_words[c] > xoff_max) xoff_max = xoff_words[c];
      if (xoff_words[c] > bound)
        fail($sformatf("channel %0d sent %0d words after XOFF, bound %0d", c, xoff_words[c], bound
             ));
      fc_xon[c] <= 1'b1;
    end
    $display("most words after XOFF: %0d (bound %0d)", xoff_max, bound);
    drain(200000);
  endtask

  task automatic t_msg();
    src_full = 1;
    run_msgs = 1;
    for (int r = 0; r < 60; r++)
      for (int c = 0; c < 64; c++) add_pkt(c, 256 * $urandom_range(1, 6));
    drain(200000);
    run_msgs = 0;
    repeat (200) @(posedge clk);
    if (msg_wait_on) fail("doorbell never sent");
    // the rest of the burst in flight with its burst word
    $display("longest doorbell wait: %0d words (BurstMax %0d words, bound %0d)", msg_wait_max,
             cfg_bmax, cfg_bmax + 1);
    if (msg_wait_max > cfg_bmax + 1) fail("doorbell waited past its bound");
  endtask

  task automatic t_reset();
    for (int k = 0; k < 300; k++) add_pkt($urandom_range(63), $urandom_range(1, 1518));
    repeat (1500) @(posedge clk);
    // reset in mid traffic: everything queued or in flight is dropped
    for (int c = 0; c < NCH; c++) begin
      send_q[c].delete();
      exp_q[c].delete();
      s_off[c] = 0;
    end
    rst_n <= 1'b0;
    in_reset = 1;
    @(posedge clk);
    // no transfer is taken while in reset
    rst_probe = 1;
    repeat (3) begin
      @(posedge clk);
      if (s_tready != 0) fail("tready during reset");
      if (chan_space[0] != 0 || chan_space[1] != 0) fail("chan_space during reset");
    end
    rst_probe = 0;
    reset_dut(2);
    // traffic again from the first cycle after reset
    for (int k = 0; k < 300; k++) add_pkt($urandom_range(63), $urandom_range(1, 600));
    drain(100000);
  endtask

  // ------------------------------------------------------------------
  initial begin
    real eff, idle_frac;
    int quantum;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    void'($urandom(seed));
    cyc = 0;
    rst_n = 1'b0;
    in_reset = 1;
    cfg_bmax = 32;
    cfg_bshort = 8;
    cfg_bmin = 8;
    cfg_min_en = 1;
    if (!$value$plusargs("quantum=%d", quantum)) quantum = 2048;
    for (int c = 0; c < NCH; c++) set_quantum(c, quantum);
    fc_xon = '1;
    src_rate = 100;
    src_full = 0;
    adv_mode = 1;
    hold_pct = 0;
    run_msgs = 0;
    rst_probe = 0;
    msg_wait_on = 0;
    mg_valid = 1'b0;
    s_tvalid = 2'b00;
    for (int e = 0; e < 2; e++) begin
      pr_rec_bytes[e] = 0;
      pr_rec_end[e]   = 0;
      pr_rec_sop[e]   = 1;
    end
    if ($test$plusargs("nominen")) cfg_min_en = 0;
    if ($test$plusargs("bshort16")) cfg_bshort = 16;
    void'($value$plusargs("bshort=%d", cfg_bshort));
    if ($test$plusargs("hold")) hold_pct = 10;
    if ($test$plusargs("randadv")) adv_mode = 2;
    reset_dut(5);

    case (test_name)
      "basic": t_basic(600, 1600);
      "small": begin
        src_rate = 60;
        t_basic(2000, 64);
      end
      "split513": t_split513();
      "three_close": t_three_close();
      "full64": begin
        adv_mode = 0;
        src_full = 1;
        t_rate(64, 64, 64, 10000, eff, idle_frac);
        $display("64-byte packets over 64 channels: data %.4f of words, idle %.4f", eff, idle_frac);
        if (idle_frac > 0.0)
          fail($sformatf("%0.0f idle words at full load with 64-byte packets", idle_frac * 160000));
        if (eff < 0.888) fail("64-byte efficiency below 8/9");
      end
      "uniform": begin
        adv_mode = 0;
        src_full = 1;
        t_rate(64, 1518, 64, 20000, eff, idle_frac);
        $display("64..1518-byte packets over 64 channels: data %.4f of words, idle %.4f", eff,
                 idle_frac);
        if (eff < 0.92) fail("uniform-size efficiency below 92%");
      end
      // one channel alone, with the gearbox pattern: 90% of the beats leaving carry its data
      "single": begin
        src_full = 1;
        t_rate(1518, 1518, 1, 10000, eff, idle_frac);
        $display("one channel of 1518-byte packets: data %.4f of words", eff);
        if (eff < 0.90) fail("one channel below 90% of the link");
      end
      // one channel of 64-byte packets, one packet per cycle offered: 85% of that rate
      "single64": begin
        src_full = 1;
        adv_mode = 0;
        t_rate(64, 64, 1, 10000, eff, idle_frac);
        $display("one channel of 64-byte packets: %.4f packets per cycle", words_per_cycle / 8);
        if (words_per_cycle / 8 < 0.85) fail("one channel of 64-byte packets below 0.85 per cycle");
      end
      // channel 64 alone with 16-beat writes of 146 words: 9 words per cycle
      "single_axi": begin
        adv_mode = 0;
        t_rate_proto(1168, 10000);
        $display("channel 64 alone: %.2f data words per cycle", words_per_cycle);
        if (words_per_cycle < 9.0) fail("channel 64 below 9 words per cycle");
      end
      "drr": t_drr();
      "xoff": t_xoff();
      "msg": t_msg();
      "reset": t_reset();
      default: fail({"unknown test ", test_name});
    endcase

    if (split_checked == 0 && test_name != "full64" && test_name != "uniform" && test_name != "single" &&
        test_name != "single64" && test_name != "single_axi" && test_name != "drr")
      fail("no packet was checked");
    $display("beats %0d, data words %0d, burst words %0d, idle words %0d, packets checked %0d",
             beats_out, data_out, ctrl_out, idle_out, split_checked);
    if ($test$plusargs("stats")) show_stats();
    $display("TEST PASSED");
    $finish;
  end

endmodule
