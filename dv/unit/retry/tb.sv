// one die: retry transmitter and receiver with stand-ins for the packer, the stamp,
// the parser and the commit stage, written from the link format and the retry chapter
module retry_end #(
    parameter int SIDE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic adv,
    input logic lm_link_up,
    input logic lm_retry_freeze,
    input logic lm_peer_reset,
    input logic rx_valid,
    input logic [1023:0] rx_data,
    input logic [15:0] rx_ctrl,
    input logic [15:0] rx_bad,
    input logic ack_block,
    input logic drain,
    output logic [1023:0] tx_data,
    output logic [15:0] tx_ctrl,
    output logic tx_link,
    output logic rt_retrain_req
);

  localparam int WORDS = 16;
  localparam logic [2:0] K_BURST = 3'b110, K_SOP = 3'b111, K_IDLE = 3'b100, K_LINK = 3'b101;

  // settings
  int ctrl_pct = 15;
  int max_run = 40;
  int empty_pct = 5;
  int guard_rate = 0;
  // every beat refused by the commit guard, as with a full pool
  bit guard_all = 0;
  int unsigned guard_rolls = 0;
  int resume_loss = 0;  // resumed beats lost per 1000
  int unsigned resumes_lost = 0;
  int cm_lat = 3;
  logic [7:0] unack_limit = 8'd160;
  logic [15:0] retry_timeout = 16'd400;
  logic [15:0] ack_timeout = 16'd900;
  // own requester generation, changed by the bench only while the link is down
  logic [2:0] gen = 3'd1;
  logic [2:0] rr_far_gen;
  // completer stand-in: an old request held on m_axi while cpl_quiet is low
  logic rr_fence_pend;
  logic cpl_quiet = 1'b1;

  function automatic void fail(string why);
    $display("TEST FAILED: side %0d %s", SIDE, why);
    $fatal(1);
  endfunction

  // scoreboard streams
  logic [63:0] sent_q[$];
  logic [63:0] dlv_q[$];
  int unsigned word_cnt = 0;
  int unsigned resumes_mid = 0;
  int unsigned rollbacks = 0;

  // packer stand-in
  logic [1023:0] pk_beat_data;
  logic [15:0] pk_beat_ctrl;
  logic rt_pk_hold;
  int run = 0;

  function automatic logic [63:0] data_word(int unsigned n);
    logic [31:0] h;
    h = n * 32'h9E37_79B9 ^ (n >> 7) * 32'h85EB_CA6B;
    return {h, SIDE[0], n[30:0]};
  endfunction

  logic [1023:0] nb_data;
  logic [  15:0] nb_ctrl;

  task automatic next_beat();
    bit empty;
    empty = drain || ($urandom_range(99) < empty_pct);
    for (int i = 0; i < WORDS; i++) begin
      bit is_ctrl;
      is_ctrl = empty || (run >= max_run) || ($urandom_range(99) < ctrl_pct);
      if (is_ctrl) begin
        logic [63:0] w;
        w = '0;
        if (!empty && $urandom_range(1)) begin
          w[63:61] = $urandom_range(1) ? K_SOP : K_BURST;
          w[38:32] = 7'($urandom_range(66));
        end else w[63:61] = K_IDLE;
        nb_data[64*i+:64] = w;
        nb_ctrl[i] = 1'b1;
        run = 0;
      end else begin
        nb_data[64*i+:64] = data_word(word_cnt);
        nb_ctrl[i] = 1'b0;
        word_cnt++;
        run++;
      end
    end
  endtask

  initial begin
    next_beat();
    pk_beat_data = nb_data;
    pk_beat_ctrl = nb_ctrl;
  end

  always @(posedge clk) begin
    if (rst_n && adv && !rt_pk_hold) begin
      for (int i = 0; i < WORDS; i++)
      if (!pk_beat_ctrl[i]) sent_q.push_back(pk_beat_data[64*i+:64]);
      next_beat();
      pk_beat_data <= nb_data;
      pk_beat_ctrl <= nb_ctrl;
    end
  end

  // units under test
  logic [1023:0] rt_beat_data;
  logic [15:0] rt_beat_ctrl;
  logic rt_beat_link;
  logic [7:0] rt_beat_seq;
  logic [7:0] rr_ack_seq;
  logic [3:0] rt_attempts;
  logic rt_ev_replay, rt_ev_ack_timeout, rr_ev_seq_gap;
  int unsigned seq_gaps = 0;
  always @(posedge clk) if (rr_ev_seq_gap) seq_gaps++;
  logic pc_valid;
  logic [1023:0] pc_data;
  logic [15:0] pc_ctrl, pc_good, pc_bad;
  logic pc_link;
  logic [3:0] pc_link_type;
  logic [7:0] pc_link_seq, pc_link_id;
  logic pc_seq_valid, pc_ack_valid;
  logic [7:0] pc_seq, pc_ack;
  logic pc_fold_valid, pc_fold_split, rr_peer_ack_valid;
  logic [7:0] pc_fold;
  logic rr_valid, rr_resume, rr_abort;
  logic [1023:0] rr_data;
  logic [15:0] rr_ctrl, rr_good, rr_bad;
  logic [7:0] rr_seq;
  logic [3:0] rr_first;
  logic [7:0] cm_commit_seq;
  logic [3:0] cm_commit_pos;
  logic cm_rollback;
  logic cm_guard;
  logic rr_req_valid, rr_req_sync, rr_retrain;
  logic [7:0] rr_req_seq, rr_req_id;
  logic [3:0] rr_attempts;

  azd_retry_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .map_tx_adv(adv),
      .pk_beat_data(pk_beat_data),
      .pk_beat_ctrl(pk_beat_ctrl),
      .rt_pk_hold(rt_pk_hold),
      .rt_beat_data(rt_beat_data),
      .rt_beat_ctrl(rt_beat_ctrl),
      .rt_beat_link(rt_beat_link),
      .rt_beat_seq(rt_beat_seq),
      .pc_valid(pc_valid),
      .pc_ack_valid(rr_peer_ack_valid),
      .pc_ack(pc_ack),
      .pc_link(pc_link),
      .pc_link_type(pc_link_type),
      .pc_link_seq(pc_link_seq),
      .pc_link_id(pc_link_id),
      .rr_req_valid(rr_req_valid),
      .rr_req_sync(rr_req_sync),
      .rr_req_seq(rr_req_seq),
      .rr_req_id(rr_req_id),
      .rr_retrain(rr_retrain),
      .rr_attempts(rr_attempts),
      .lm_link_up(lm_link_up),
      .lm_retry_freeze(lm_retry_freeze),
      .lm_peer_reset(lm_peer_reset),
      .rq_gen(gen),
      .reg_unack_limit(unack_limit),
      .reg_ack_timeout(ack_timeout),
      .rt_retrain_req(rt_retrain_req),
      .rt_attempts(rt_attempts),
      .rt_ev_replay(rt_ev_replay),
      .rt_ev_ack_timeout(rt_ev_ack_timeout)
  );

  azd_retry_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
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
      .pc_fold_valid(pc_fold_valid),
      .pc_fold(pc_fold),
      .pc_fold_split(pc_fold_split),
      .cm_commit_seq(cm_commit_seq),
      .cm_commit_pos(cm_commit_pos),
      .cm_rollback(cm_rollback),
      .cm_guard(cm_guard),
      .lm_link_up(lm_link_up),
      .lm_retry_freeze(lm_retry_freeze),
      .lm_peer_reset(lm_peer_reset),
      .reg_retry_timeout(retry_timeout),
      .rr_valid(rr_valid),
      .rr_data(rr_data),
      .rr_ctrl(rr_ctrl),
      .rr_good(rr_good),
      .rr_bad(rr_bad),
      .rr_seq(rr_seq),
      .rr_first(rr_first),
      .rr_resume(rr_resume),
      .rr_abort(rr_abort),
      .rr_ack_seq(rr_ack_seq),
      .rr_peer_ack_valid(rr_peer_ack_valid),
      .rr_req_valid(rr_req_valid),
      .rr_req_sync(rr_req_sync),
      .rr_req_seq(rr_req_seq),
      .rr_req_id(rr_req_id),
      .rr_retrain(rr_retrain),
      .rr_attempts(rr_attempts),
      .rr_far_gen(rr_far_gen),
      .rr_fence_pend(rr_fence_pend),
      .cpl_quiet(cpl_quiet),
      .rr_ev_seq_gap(rr_ev_seq_gap)
  );

  // stamp stand-in: sequence and acknowledge fields of burst and idle words
  always_comb begin
    tx_data = rt_beat_data;
    tx_ctrl = rt_beat_ctrl;
    tx_link = rt_beat_link;
    if (!rt_beat_link) begin
      for (int i = 0; i < WORDS; i++) begin
        if (rt_beat_ctrl[i]) begin
          if (rt_beat_data[64*i+61+:3] == K_IDLE) tx_data[64*i+32+:8] = rt_beat_seq;
          tx_data[64*i+24+:8] = rr_ack_seq;
          // the number that the crc24 of the word checks, in place of the remainder
          tx_data[64*i+:24] = {16'h0000, rt_beat_seq};
        end
      end
    end
  end

  // parser stand-in: every control word here is a house word, a damaged word is bad
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_valid <= 1'b0;
      pc_link <= 1'b0;
      pc_seq_valid <= 1'b0;
      pc_ack_valid <= 1'b0;
      pc_fold_valid <= 1'b0;
      pc_fold_split <= 1'b0;
    end else begin
      pc_valid <= rx_valid;
      pc_data <= rx_data;
      pc_ctrl <= rx_ctrl & ~rx_bad;
      pc_good <= rx_ctrl & ~rx_bad;
      pc_bad <= rx_bad;
      pc_link <= 1'b0;
      pc_seq_valid <= 1'b0;
      pc_ack_valid <= 1'b0;
      pc_link_type <= '0;
      pc_link_seq <= '0;
      pc_link_id <= '0;
      pc_seq <= '0;
      pc_ack <= '0;
      pc_fold_valid <= 1'b0;
      pc_fold_split <= 1'b0;
      pc_fold <= '0;
      if (rx_valid) begin
        bit fold_seen;
        logic [7:0] fold_first;
        fold_seen = 0;
        fold_first = '0;
        for (int i = 0; i < WORDS; i++) begin
          logic [63:0] w;
          w = rx_data[64*i+:64];
          if (rx_ctrl[i] && !rx_bad[i] && w[63] && (w[63:61] != K_LINK)) begin
            if (!fold_seen) fold_first = w[7:0];
            else if (w[7:0] != fold_first) pc_fold_split <= 1'b1;
            fold_seen = 1;
          end
        end
        pc_fold_valid <= fold_seen;
        pc_fold <= fold_first;
        for (int i = WORDS - 1; i >= 0; i--) begin
          logic [63:0] w;
          w = rx_data[64*i+:64];
          if (rx_ctrl[i] && !rx_bad[i]) begin
            if (w[63:61] == K_LINK) begin
              pc_link <= 1'b1;
              pc_link_type <= w[60:57];
              pc_link_seq <= w[39:32];
              pc_link_id <= w[31:24];
            end else if (w[63:61] == K_IDLE) begin
              pc_seq_valid <= 1'b1;
              pc_seq <= w[39:32];
            end
          end
        end
        for (int i = 0; i < WORDS; i++) begin
          logic [63:0] w;
          w = rx_data[64*i+:64];
          if (rx_ctrl[i] && !rx_bad[i] && w[63] && (w[63:61] != K_LINK) && !ack_block) begin
            pc_ack_valid <= 1'b1;
            pc_ack <= w[31:24];
          end
        end
      end
    end
  end

  // commit stage stand-in, with its own pipeline latency
  typedef struct packed {
    logic v;
    logic roll;
    logic resume;
    logic [7:0] seq;
    logic [3:0] first;
    logic [15:0] ctrl;
    logic [15:0] bad;
    logic [1023:0] data;
  } rr_t;
  rr_t cm_pipe[$];
  logic cm_live;
  logic [7:0] cm_next;
  logic [63:0] cm_spec[$];

  task automatic cm_roll(bit guard);
    cm_spec.delete();
    cm_live = 1'b0;
    cm_rollback <= 1'b1;
    cm_guard <= guard;
    rollbacks++;
    if (guard) guard_rolls++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_commit_seq <= '0;
      cm_commit_pos <= '0;
      cm_rollback   <= 1'b0;
      cm_guard      <= 1'b0;
      cm_live = 1'b1;
      cm_next = '0;
      cm_spec.delete();
      cm_pipe.delete();
    end else begin
      rr_t b;
      logic [7:0] cs;
      logic [3:0] cp;
      cm_rollback <= 1'b0;
      cm_guard <= 1'b0;
      cs = cm_commit_seq;
      cp = cm_commit_pos;
      b  = '{rr_valid, rr_abort, rr_resume, rr_seq, rr_first, rr_ctrl, rr_bad, rr_data};
      cm_pipe.push_back(b);
      if (lm_peer_reset) begin
        // a new epoch drops the partial beat of the old one
        if (cp != 0) cs = cs + 1'b1;
        cp = 0;
        cm_spec.delete();
      end
      while (cm_pipe.size() > cm_lat) begin
        b = cm_pipe.pop_front();
        if (b.roll && cm_live) cm_roll(1'b0);
        // a lost resumed beat leaves the stage stopped, so the next abort gets no rollback
        if (b.v && b.resume && !cm_live && resume_loss != 0 && $urandom_range(
                999
            ) < resume_loss) begin
          resumes_lost++;
          continue;
        end
        if (b.v && b.resume) begin
          if (b.seq != cs || b.first != cp)
            fail($sformatf("resume at %0d.%0d, commit point %0d.%0d", b.seq, b.first, cs, cp));
          if (cp != 0) resumes_mid++;
          cm_spec.delete();
          cm_live = 1'b1;
          cm_next = b.seq;
        end
        if (b.v && cm_live) begin
          if (b.seq != cm_next) fail($sformatf("beat %0d forwarded, %0d expected", b.seq, cm_next));
          cm_next = cm_next + 1'b1;
          if (guard_all || (guard_rate != 0 && $urandom_range(999) < guard_rate)) cm_roll(1'b1);
          for (int i = 0; i < WORDS && cm_live; i++) begin
            logic [63:0] w;
            w = b.data[64*i+:64];
            if (i < b.first) continue;
            if (b.bad[i]) cm_roll(1'b0);
            else if (b.ctrl[i]) begin
              if (w[63:61] == K_LINK) fail("link word reached the commit stage");
              foreach (cm_spec[k]) dlv_q.push_back(cm_spec[k]);
              cm_spec.delete();
              if (i == WORDS - 1) begin
                cs = b.seq + 1'b1;
                cp = 0;
              end else begin
                cs = b.seq;
                cp = 4'(i + 1);
              end
            end else cm_spec.push_back(w);
          end
        end
      end
      cm_commit_seq <= cs;
      cm_commit_pos <= cp;
    end
  end

endmodule

module tb;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // test settings
  string test = "random";
  int seed = 1;
  int cycles = 40000;
  int delay = 40;
  int err_rate = 0;  // damaged beats per 1000
  int burst_len = 1;
  int link_err_pct = 0;  // damaged link beats that carry a request or a replay start
  int adv_pct = 95;
  int retrain_every = 0;
  int freeze_every = 0;
  int reset_every = 0;
  int ack_loss = 0;
  int link_skew = 0;
  int persist_err = 0;
  int slip_rate = 0;  // rows dropped or repeated without damage, per 1000 beats
  int guard_hold = 0;  // cycles in which side 1 refuses every beat by its commit guard
  int unsigned slips = 0;
  bit trace = 0;
  bit freeze_kick = 0;
  longint kick_after = 0;

  function automatic void fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1);
  endfunction

  // every beat forwarded to a commit stage is forwarded under the far side's present generation
  int unsigned gen_checks = 0;
  bit gen_check_on = 0;
  always @(posedge clk) begin
    if (!gen_check_on) begin
    end else if (u_a.rr_valid) begin
      gen_checks++;
      if (u_a.rr_far_gen != u_b.gen)
        fail($sformatf("side 0 forwards under generation %0d, far side has %0d", u_a.rr_far_gen, u_b.gen));
    end
    if (gen_check_on && u_b.rr_valid && u_b.rr_far_gen != u_a.gen)
      fail($sformatf("side 1 forwards under generation %0d, far side has %0d", u_b.rr_far_gen, u_a.gen));
  end

  logic [1:0] rst_n;
  logic [1:0] adv;
  logic [1:0] link_up;
  logic freeze;
  logic [1:0] peer_reset;
  logic [1:0] rx_valid;
  logic [1023:0] rx_data[2];
  logic [15:0] rx_ctrl[2];
  logic [15:0] rx_bad[2];
  logic [1:0] ack_block;
  logic drain;
  logic [1023:0] tx_data[2];
  logic [15:0] tx_ctrl[2];
  logic [1:0] tx_link;
  logic [1:0] retrain_req;

  retry_end #(
      .SIDE(0)
  ) u_a (
      .clk(clk),
      .rst_n(rst_n[0]),
      .adv(adv[0]),
      .lm_link_up(link_up[0]),
      .lm_retry_freeze(freeze),
      .lm_peer_reset(peer_reset[0]),
      .rx_valid(rx_valid[0]),
      .rx_data(rx_data[0]),
      .rx_ctrl(rx_ctrl[0]),
      .rx_bad(rx_bad[0]),
      .ack_block(ack_block[0]),
      .drain(drain),
      .tx_data(tx_data[0]),
      .tx_ctrl(tx_ctrl[0]),
      .tx_link(tx_link[0]),
      .rt_retrain_req(retrain_req[0])
  );

  retry_end #(
      .SIDE(1)
  ) u_b (
      .clk(clk),
      .rst_n(rst_n[1]),
      .adv(adv[1]),
      .lm_link_up(link_up[1]),
      .lm_retry_freeze(freeze),
      .lm_peer_reset(peer_reset[1]),
      .rx_valid(rx_valid[1]),
      .rx_data(rx_data[1]),
      .rx_ctrl(rx_ctrl[1]),
      .rx_bad(rx_bad[1]),
      .ack_block(ack_block[1]),
      .drain(drain),
      .tx_data(tx_data[1]),
      .tx_ctrl(tx_ctrl[1]),
      .tx_link(tx_link[1]),
      .rt_retrain_req(retrain_req[1])
  );

  // lossy channels, side s transmits to side 1-s
  typedef struct {
    longint t;
    logic [1023:0] data;
    logic [15:0] ctrl;
    logic [15:0] bad;
  } beat_t;
  beat_t chan[2][$];
  longint now = 0;
  int burst_left[2] = '{0, 0};
  logic [1:0] chan_down;
  logic [1:0] chan_lossy;
  int unsigned damaged = 0;
  int unsigned link_damaged = 0;
  int unsigned dropped = 0;

  function automatic beat_t damage(beat_t b, int n);
    for (int k = 0; k < n; k++) begin
      int w, bit_pos;
      w = $urandom_range(15);
      bit_pos = 64 * w + $urandom_range(63);
      b.bad[w] = 1'b1;
      b.data[bit_pos] = ~b.data[bit_pos];
    end
    return b;
  endfunction

  always @(posedge clk) begin
    now++;
    for (int s = 0; s < 2; s++) begin
      int r;
      r = 1 - s;
      // transmit
      if (adv[s] && rst_n[s] && !chan_down[s]) begin
        beat_t b;
        logic [3:0] ltype;
        b.t = now + delay;
        b.data = tx_data[s];
        b.ctrl = tx_ctrl[s];
        b.bad = '0;
        ltype = tx_data[s][60:57];
        if (burst_left[s] > 0) begin
          burst_left[s]--;
          b = damage(b, 1 + $urandom_range(2));
          damaged++;
        end else if (persist_err != 0 && s == 0) begin
          b = damage(b, 1);
          damaged++;
        end else if (tx_link[s] && (ltype == 4'h2 || ltype == 4'h3) && $urandom_range(
                99
            ) < link_err_pct) begin
          b.bad = 16'hFFFF;
          link_damaged++;
        end else if (err_rate != 0 && $urandom_range(999) < err_rate) begin
          burst_left[s] = burst_len - 1;
          b = damage(b, 1 + $urandom_range(3));
          damaged++;
        end
        if (trace)
          $display(
              "%0d tx%0d link=%0d ctrl=%h w0=%h w15=%h bad=%h",
              now,
              s,
              tx_link[s],
              b.ctrl,
              b.data[63:0],
              b.data[1023:960],
              b.bad
          );
        if (test == "freeze_start" && s == 0 && tx_link[s] && ltype == 4'h3 && !freeze &&
            now > kick_after) begin
          freeze_kick = 1'b1;
          kick_after  = now + 2000;
        end
        if (chan_lossy[s] && $urandom_range(3) == 0) dropped++;
        else if (slip_rate != 0 && link_up[r] && !freeze && $urandom_range(999) < slip_rate) begin
          slips++;
          if ($urandom_range(1)) begin
            if (trace) $display("%0d tx%0d row dropped", now, s);
          end else begin
            chan[s].push_back(b);
            b.t++;
            chan[s].push_back(b);
          end
        end else chan[s].push_back(b);
      end
      // receive
      rx_valid[r] <= 1'b0;
      if (chan[s].size() != 0 && chan[s][0].t <= now) begin
        beat_t b;
        b = chan[s].pop_front();
        rx_valid[r] <= 1'b1;
        rx_data[r]  <= b.data;
        rx_ctrl[r]  <= b.ctrl;
        rx_bad[r]   <= b.bad;
      end
    end
  end

  // scoreboard: every delivered word is the next word sent the other way
  int unsigned delivered[2] = '{0, 0};
  always @(posedge clk) begin
    while (u_a.dlv_q.size() != 0) begin
      logic [63:0] w;
      w = u_a.dlv_q.pop_front();
      if (u_b.sent_q.size() == 0) fail("side 0 delivered a word never sent");
      if (w != u_b.sent_q[0]) fail($sformatf("side 0 delivered %h, expected %h", w, u_b.sent_q[0]));
      void'(u_b.sent_q.pop_front());
      delivered[0]++;
    end
    while (u_b.dlv_q.size() != 0) begin
      logic [63:0] w;
      w = u_b.dlv_q.pop_front();
      if (u_a.sent_q.size() == 0) fail("side 1 delivered a word never sent");
      if (w != u_a.sent_q[0]) fail($sformatf("side 1 delivered %h, expected %h", w, u_a.sent_q[0]));
      void'(u_a.sent_q.pop_front());
      delivered[1]++;
    end
  end

  // event counts
  int unsigned replays[2] = '{0, 0};
  int unsigned ack_timeouts[2] = '{0, 0};
  int unsigned retrains = 0;
  int unsigned retrain_reqs = 0;
  int unsigned freeze_reqs = 0;
  int unsigned stale_starts = 0;
  int unsigned early_answers = 0;
  int unsigned discard_damaged = 0;
  int unsigned restarts = 0;
  always @(posedge clk) begin
    replays[0] += u_a.rt_ev_replay;
    replays[1] += u_b.rt_ev_replay;
    ack_timeouts[0] += u_a.rt_ev_ack_timeout;
    ack_timeouts[1] += u_b.rt_ev_ack_timeout;
    retrain_reqs += (retrain_req != 0);
    if (freeze && retrain_req != 0) freeze_reqs++;
    for (int s = 0; s < 2; s++) begin
      logic [1:0] st;
      st = (s == 0) ? u_a.u_rx.rr_state : u_b.u_rx.rr_state;
      if (s == 0 ? (u_a.u_rx.rr_start && !u_a.u_rx.rr_start_ours && st == 2'd2) :
          (u_b.u_rx.rr_start && !u_b.u_rx.rr_start_ours && st == 2'd2))
        stale_starts++;
      if (s == 0 ? (u_a.u_rx.rr_start_ours && u_a.u_rx.pc_link_id != u_a.u_rx.rr_id && st == 2'd2) :
          (u_b.u_rx.rr_start_ours && u_b.u_rx.pc_link_id != u_b.u_rx.rr_id && st == 2'd2))
        early_answers++;
      if (s == 0 ? (u_a.u_rx.rr_damaged && st == 2'd3) : (u_b.u_rx.rr_damaged && st == 2'd3))
        discard_damaged++;
      if (s == 0 ? (u_a.u_tx.rt_restart && (u_a.u_tx.rt_replay || u_a.u_tx.rt_rd_v)) :
          (u_b.u_tx.rt_restart && (u_b.u_tx.rt_replay || u_b.u_tx.rt_rd_v)))
        restarts++;
    end
  end

  // attempt counts of both sides while side 1 refuses every beat by its guard
  int unsigned guard_attempts_max = 0;
  always @(posedge clk) begin
    if (u_b.guard_all && u_a.rt_attempts > guard_attempts_max) guard_attempts_max = u_a.rt_attempts;
    if (u_b.guard_all && u_b.rt_attempts > guard_attempts_max) guard_attempts_max = u_b.rt_attempts;
  end

  task automatic link_event(bit reset_b);
    chan_down <= 2'b11;
    link_up   <= 2'b00;
    @(posedge clk);
    chan[0].delete();
    chan[1].delete();
    repeat (20) @(posedge clk);
    u_a.gen = (u_a.gen == 3'd7) ? 3'd1 : u_a.gen + 3'd1;
    u_b.gen = (u_b.gen == 3'd7) ? 3'd1 : u_b.gen + 3'd1;
    if (reset_b) begin
      u_b.gen = 3'd1;
      rst_n[1] <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n[1] <= 1'b1;
      u_a.sent_q.delete();
      u_b.sent_q.delete();
      repeat (5) @(posedge clk);
      peer_reset[0] <= 1'b1;
      @(posedge clk);
      peer_reset[0] <= 1'b0;
    end
    repeat (20) @(posedge clk);
    chan_down  <= 2'b00;
    link_up[0] <= 1'b1;
    repeat (link_skew) @(posedge clk);
    link_up[1] <= 1'b1;
    retrains++;
  endtask

  // both completers hold an old request on m_axi for len cycles after the link is up again: no
  // new generation is taken, no attempt or acknowledge timeout is counted and nothing retrains
  // meanwhile, and every request sent in the hold is a SEQ_SYNC
  int unsigned held_starts = 0;
  int unsigned held_requests = 0;
  int unsigned hold_count = 0;
  bit holding = 0;
  logic [2:0] hold_gen[2];
  int unsigned hold_ack_timeouts[2];
  task automatic cpl_hold(int len);
    hold_gen[0] = u_a.rr_far_gen;
    hold_gen[1] = u_b.rr_far_gen;
    hold_ack_timeouts = ack_timeouts;
    u_a.cpl_quiet = 1'b0;
    u_b.cpl_quiet = 1'b0;
    holding = 1;
    repeat (len) @(posedge clk);
    holding = 0;
    if (ack_timeouts != hold_ack_timeouts)
      fail($sformatf("acknowledge timeouts during a hold: %0d and %0d", ack_timeouts[0] - hold_ack_timeouts[0],
                     ack_timeouts[1] - hold_ack_timeouts[1]));
    u_a.cpl_quiet = 1'b1;
    u_b.cpl_quiet = 1'b1;
    hold_count++;
  endtask

  always @(posedge clk)
    if (holding) begin
      if (u_a.rr_far_gen != hold_gen[0] || u_b.rr_far_gen != hold_gen[1])
        fail("a new generation was taken while the completer held an old request");
      if (u_a.rt_attempts != 0 || u_b.rt_attempts != 0 || retrain_req != 0)
        fail($sformatf("attempts %0d and %0d, retrain request %b during a hold", u_a.rt_attempts,
                       u_b.rt_attempts, retrain_req));
      held_starts += u_a.u_rx.rr_start_held + u_b.u_rx.rr_start_held;
      if ((u_a.u_rx.rr_req_valid && !u_a.u_rx.rr_req_sync) || (u_b.u_rx.rr_req_valid && !u_b.u_rx.rr_req_sync))
        fail("a RETRY_REQUEST was sent during a hold");
      held_requests += u_a.u_rx.rr_req_valid + u_b.u_rx.rr_req_valid;
    end

  task automatic degrade(bit lossy, int len);
    freeze <= 1'b1;
    chan_lossy[0] <= lossy;
    repeat (len) @(posedge clk);
    chan_lossy <= 2'b00;
    repeat (10) @(posedge clk);
    freeze <= 1'b0;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("delay=%d", delay));
    void'($value$plusargs("errors=%d", err_rate));
    void'($value$plusargs("burst=%d", burst_len));
    void'($value$plusargs("link_errors=%d", link_err_pct));
    void'($value$plusargs("adv=%d", adv_pct));
    void'($value$plusargs("retrain_every=%d", retrain_every));
    void'($value$plusargs("freeze_every=%d", freeze_every));
    void'($value$plusargs("reset_every=%d", reset_every));
    void'($value$plusargs("ack_loss=%d", ack_loss));
    void'($value$plusargs("skew=%d", link_skew));
    void'($value$plusargs("slip=%d", slip_rate));
    void'($value$plusargs("guard_hold=%d", guard_hold));
    void'($urandom(seed));
    begin
      int v;
      if ($value$plusargs("retry_timeout=%d", v)) begin
        u_a.retry_timeout = 16'(v);
        u_b.retry_timeout = 16'(v);
      end
      if ($value$plusargs("ack_timeout=%d", v)) begin
        u_a.ack_timeout = 16'(v);
        u_b.ack_timeout = 16'(v);
      end
      if ($value$plusargs("unack_limit=%d", v)) begin
        u_a.unack_limit = 8'(v);
        u_b.unack_limit = 8'(v);
      end
      if ($value$plusargs("max_run=%d", v)) begin
        u_a.max_run = v;
        u_b.max_run = v;
      end
      if ($value$plusargs("ctrl_pct=%d", v)) begin
        u_a.ctrl_pct = v;
        u_b.ctrl_pct = v;
      end
      if ($value$plusargs("guard=%d", v)) begin
        u_a.guard_rate = v;
        u_b.guard_rate = v;
      end
      if ($value$plusargs("resume_loss=%d", v)) begin
        u_a.resume_loss = v;
        u_b.resume_loss = v;
      end
      if ($value$plusargs("cm_lat=%d", v)) begin
        u_a.cm_lat = v;
        u_b.cm_lat = v;
      end
    end

    rst_n <= 2'b00;
    link_up <= 2'b00;
    freeze <= 1'b0;
    peer_reset <= 2'b00;
    ack_block <= 2'b00;
    drain <= 1'b0;
    chan_down <= 2'b00;
    chan_lossy <= 2'b00;
    adv = 2'b00;
    repeat (5) @(posedge clk);
    rst_n <= 2'b11;
    gen_check_on = 1;
    repeat (10) @(posedge clk);
    link_up[0] <= 1'b1;
    repeat (link_skew) @(posedge clk);
    link_up[1] <= 1'b1;

    // traffic with the events of the test
    for (int c = 0; c < cycles; c++) begin
      @(posedge clk);
      if (persist_err == 0 && test == "attempts" && c == 2000) persist_err = 1;
      u_b.guard_all = (c >= 2000) && (c < 2000 + guard_hold);
      if (retrain_req != 0) begin
        persist_err = 0;
        link_event(1'b0);
      end else if (retrain_every != 0 && $urandom_range(retrain_every - 1) == 0) link_event(1'b0);
      else if (reset_every != 0 && $urandom_range(reset_every - 1) == 0) link_event(1'b1);
      else if (test == "cpl_hold" && $urandom_range(7999) == 0) begin
        link_event($urandom_range(1));
        cpl_hold(2000 + $urandom_range(4000));
      end
      else if (freeze_every != 0 && $urandom_range(freeze_every - 1) == 0)
        degrade(1'b1, 100 + $urandom_range(200));
      else if (freeze_kick) begin
        // a freeze shorter than the flight time: the replay start arrives after it
        freeze_kick = 0;
        degrade(1'b1, delay / 3);
      end
      if (ack_loss != 0) ack_block[0] <= (c % 4000) < ack_loss;
    end

    // drain: clean link, idle beats close every burst, everything sent must arrive
    err_rate = 0;
    link_err_pct = 0;
    persist_err = 0;
    slip_rate = 0;
    ack_block <= 2'b00;
    drain <= 1'b1;
    begin
      int waited;
      waited = 0;
      while ((u_a.sent_q.size() != 0 || u_b.sent_q.size() != 0) && waited < 20000) begin
        @(posedge clk);
        waited++;
        if (retrain_req != 0) link_event(1'b0);
      end
      if (u_a.sent_q.size() != 0 || u_b.sent_q.size() != 0)
        fail(
            $sformatf(
            "not delivered after the drain: %0d and %0d words", u_a.sent_q.size(), u_b.sent_q.size()
            ));
    end

    $display("delivered %0d / %0d words, damaged %0d, link damaged %0d, dropped %0d", delivered[0],
             delivered[1], damaged, link_damaged, dropped);
    $display("replays %0d / %0d, ack timeouts %0d / %0d, retrains %0d, retrain requests %0d",
             replays[0], replays[1], ack_timeouts[0], ack_timeouts[1], retrains, retrain_reqs);
    $display("stale starts %0d, early answers %0d, damaged in discard %0d, restarts %0d",
             stale_starts, early_answers, discard_damaged, restarts);
    $display("mid-beat resumes %0d, lost resumes %0d", u_a.resumes_mid + u_b.resumes_mid,
             u_a.resumes_lost + u_b.resumes_lost);
    $display("rows slipped %0d, sequence gaps %0d / %0d", slips, u_a.seq_gaps, u_b.seq_gaps);
    $display("beats checked against the far generation %0d", gen_checks);
    $display("guard refusals %0d / %0d, most attempts while every beat is refused %0d",
             u_a.guard_rolls, u_b.guard_rolls, guard_attempts_max);

    // each test must have met its case
    if (delivered[0] < 1000 || delivered[1] < 1000) fail("too little traffic");
    if (test == "clean" && (replays[0] + replays[1]) != 0) fail("replay on a clean link");
    if (test == "errors" && (u_a.resumes_mid + u_b.resumes_mid) == 0) fail("no mid-beat resume");
    if (test == "ack_loss" && ack_timeouts[0] == 0) fail("no acknowledge timeout");
    if (test == "slip" && (slips < 10 || u_a.seq_gaps + u_b.seq_gaps < slips / 4))
      fail("slipped rows were not caught as sequence gaps");
    if (test == "link_errors" && link_damaged == 0) fail("no damaged link beat");
    if (test == "stale" && early_answers == 0) fail("no answer to an earlier request");
    if (test == "freeze_start" && stale_starts == 0) fail("no stale replay start");
    if (test == "discard" && discard_damaged == 0) fail("no damaged beat while discarding");
    if (test == "restart" && restarts == 0) fail("no replay restart");
    if ((test == "retrain" || test == "peer_reset") && retrains < 3) fail("too few link events");
    if (test == "attempts" && retrain_reqs == 0) fail("no retrain request");
    if (test == "resume_loss" && (u_a.resumes_lost + u_b.resumes_lost) == 0) fail("no lost resume");
    if (test == "guard_hold" && u_b.guard_rolls < 20) fail("too few guard refusals");
    if (test == "guard_hold" && (retrain_reqs != 0 || guard_attempts_max != 0))
      fail($sformatf(
           "guard refusals alone: %0d retrain requests, attempt count up to %0d",
           retrain_reqs,
           guard_attempts_max
           ));
    if (test == "cpl_hold") begin
      $display("holds %0d, replay starts held %0d, requests sent in holds %0d", hold_count, held_starts,
               held_requests);
      if (hold_count < 3 || held_starts == 0 || held_requests < 2 * hold_count)
        fail("too few holds, held replay starts or requests in holds");
    end
    if (freeze_reqs != 0) fail("retrain requested during a freeze");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    int limit;
    limit = 400000;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    fail("watchdog");
  end

  // beat enables
  always @(posedge clk) begin
    adv[0] <= ($urandom_range(99) < adv_pct);
    adv[1] <= ($urandom_range(99) < adv_pct);
  end

endmodule
