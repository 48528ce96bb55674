// one data direction: the retry transmitter of one side, a lossy link, the retry receiver
// of the other side and stand-ins for the packer, the parser, the commit stage and the
// reverse direction, all written from the retry and link format chapters
module azd_replay_env #(
    parameter integer CM_LAT = 2
) (
    input logic clk,
    input logic rst_n,
    input logic calm_in,
    input logic adv_in,
    input logic [5:0] retry_timeout_in,
    input logic [6:0] ack_timeout_in,
    input logic [3:0] unack_limit_in,
    input logic [3:0] pk_ctrl_in,
    input logic [3:0] pk_idle_in,
    input logic [3:0] pk_mark_in,
    input logic fwd_drop_in,
    input logic fwd_pop_in,
    input logic [3:0] fwd_bad_in,
    input logic [3:0] fwd_alter_in,
    input logic [7:0] fwd_tag_in,
    input logic rev_ack_in,
    input logic rev_pop_in,
    input logic rev_drop_in,
    input logic guard_in,
    input logic retrain_in,
    input logic freeze_in,
    output logic calm_q,
    output logic [1:0] dlv1_q,
    output logic [1:0] dlv2_q,
    output logic order_err_q,
    output logic resume_err_q,
    output logic beat_err_q,
    output logic link_err_q,
    output logic t1_sent_q,
    output logic t2_sent_q,
    output logic [7:0] wait1_q,
    output logic retrain_seen_q
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer W = AZD_BEAT_WORDS;
  localparam integer SW = AZD_SEQ_W;
  localparam integer PW = AZD_POS_W;
  localparam integer RUN_MAX = 3;
  localparam integer WAIT_MAX = 255;

  // the transmitter packs a link word's fields by their widths, so with a narrow sequence
  // number the sequence and type fields sit lower than in the full-width word
  localparam integer LINK_SEQ_LO = AZD_CW_SEQ_LO - (8 - SW);
  localparam integer LINK_LTYPE_LO = AZD_CW_LTYPE_LO - 2 * (8 - SW);

  // tags of the two tracked data words, every other data word is zero
  localparam logic [1:0] TAG_NONE = 2'd0;
  localparam logic [1:0] TAG_ONE = 2'd1;
  localparam logic [1:0] TAG_TWO = 2'd2;

  // link-up one cycle after reset and after every retrain, which lasts as long as it is
  // asked for; a freeze covers both sides at once, and there is no peer reset
  logic link_up_q;
  logic freeze_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
      freeze_q  <= 1'b0;
    end else begin
      link_up_q <= !(retrain_in && !calm_q);
      freeze_q  <= freeze_in && !calm_q;
    end
  end

  // settings sampled in reset and held
  logic [  15:0] retry_timeout_q;
  logic [  15:0] ack_timeout_q;
  logic [SW-1:0] unack_limit_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_timeout_q <= {10'd0, retry_timeout_in};
      ack_timeout_q   <= {9'd0, ack_timeout_in};
      unack_limit_q   <= unack_limit_in;
    end
  end

  // the link stops losing once calm is raised
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) calm_q <= 1'b0;
    else if (calm_in) calm_q <= 1'b1;
  end

  logic adv;
  assign adv = adv_in || calm_q;

  // packer stand-in
  logic [AZD_BEAT_W-1:0] pk_beat_data;
  logic [W-1:0] pk_beat_ctrl;
  logic rt_pk_hold;
  logic pk_take;
  logic [2:0] pk_run_q;
  logic [AZD_BEAT_W-1:0] pk_next_data;
  logic [W-1:0] pk_next_ctrl;
  logic [2:0] pk_next_run;
  logic pk_next_t1;
  logic pk_next_t2;
  logic t1_made_q;
  logic t2_made_q;

  function automatic logic has_tag(input logic [AZD_BEAT_W-1:0] data, input logic [W-1:0] ctrl,
                                   input logic [1:0] tag);
    has_tag = 1'b0;
    for (int i = 0; i < W; i++) if (!ctrl[i] && data[64*i+:2] == tag) has_tag = 1'b1;
  endfunction

  assign pk_take = adv && !rt_pk_hold;

  always_comb begin
    pk_next_data = '0;
    pk_next_ctrl = '0;
    pk_next_run  = pk_run_q;
    pk_next_t1   = t1_made_q;
    pk_next_t2   = t2_made_q;
    for (int i = 0; i < W; i++) begin
      if (pk_ctrl_in[i] || pk_next_run == RUN_MAX) begin
        pk_next_ctrl[i] = 1'b1;
        pk_next_data[64*i+61+:3] = pk_idle_in[i] ? AZD_CW_IDLE : AZD_CW_BURST;
        pk_next_run = 3'd0;
      end else begin
        if (pk_mark_in[i] && !pk_next_t1) begin
          pk_next_data[64*i+:2] = TAG_ONE;
          pk_next_t1 = 1'b1;
        end else if (pk_mark_in[i] && !pk_next_t2) begin
          pk_next_data[64*i+:2] = TAG_TWO;
          pk_next_t2 = 1'b1;
        end
        pk_next_run = pk_next_run + 3'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_beat_data <= {W{AZD_CW_IDLE, 61'd0}};
      pk_beat_ctrl <= '1;
      pk_run_q <= '0;
      t1_made_q <= 1'b0;
      t2_made_q <= 1'b0;
      t1_sent_q <= 1'b0;
      t2_sent_q <= 1'b0;
    end else if (pk_take) begin
      pk_beat_data <= pk_next_data;
      pk_beat_ctrl <= pk_next_ctrl;
      pk_run_q <= pk_next_run;
      t1_made_q <= pk_next_t1;
      t2_made_q <= pk_next_t2;
      t1_sent_q <= t1_sent_q || has_tag(pk_beat_data, pk_beat_ctrl, TAG_ONE);
      t2_sent_q <= t2_sent_q || has_tag(pk_beat_data, pk_beat_ctrl, TAG_TWO);
    end
  end

  // transmitter under test
  logic [AZD_BEAT_W-1:0] rt_beat_data;
  logic [W-1:0] rt_beat_ctrl;
  logic rt_beat_link;
  logic [SW-1:0] rt_beat_seq;
  logic tx_pc_valid;
  logic tx_pc_ack_valid;
  logic [SW-1:0] tx_pc_ack;
  logic tx_pc_link;
  logic [3:0] tx_pc_link_type;
  logic [SW-1:0] tx_pc_link_seq;
  logic [SW-1:0] tx_pc_link_id;
  logic rt_retrain_req;
  logic [3:0] rt_attempts;
  logic rt_ev_replay;
  logic rt_ev_ack_timeout;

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
      .pc_valid(tx_pc_valid),
      .pc_ack_valid(tx_pc_ack_valid),
      .pc_ack(tx_pc_ack),
      .pc_link(tx_pc_link),
      .pc_link_type(tx_pc_link_type),
      .pc_link_seq(tx_pc_link_seq),
      .pc_link_id(tx_pc_link_id),
      .rr_req_valid(1'b0),
      .rr_req_sync(1'b0),
      .rr_req_seq({SW{1'b0}}),
      .rr_req_id({SW{1'b0}}),
      .rr_retrain(1'b0),
      .rr_attempts(4'd0),
      .lm_link_up(link_up_q),
      .lm_retry_freeze(freeze_q),
      .lm_peer_reset(1'b0),
      .rq_gen(3'd1),
      .reg_unack_limit(unack_limit_q),
      .reg_ack_timeout(ack_timeout_q),
      .rt_retrain_req(rt_retrain_req),
      .rt_attempts(rt_attempts),
      .rt_ev_replay(rt_ev_replay),
      .rt_ev_ack_timeout(rt_ev_ack_timeout)
  );

  // forward link: an ordered queue of two beats with any delay, damage per word, and a
  // beat lost whole, never two in a row (a lane layer slips by whole rows, one at a time)
  typedef struct packed {
    logic link;
    logic [3:0] ltype;
    logic [SW-1:0] lseq;
    logic [SW-1:0] lid;
    logic [SW-1:0] seq;
    logic [W-1:0] ctrl;
    logic [W-1:0] idle;
    logic [2*W-1:0] tag;
  } beat_t;

  beat_t fwd_q[2];
  logic [1:0] fwd_cnt_q;
  logic fwd_dropped_q;
  logic fwd_taint_q;
  beat_t fwd_in;
  logic fwd_push;
  logic fwd_pop;
  logic fwd_drop;
  logic fwd_take;
  logic fwd_pend_q;

  always_comb begin
    fwd_in.link  = rt_beat_link;
    fwd_in.ltype = rt_beat_data[LINK_LTYPE_LO+:4];
    fwd_in.lseq  = rt_beat_data[LINK_SEQ_LO+:SW];
    fwd_in.lid   = rt_beat_data[AZD_CW_REQID_LO+:SW];
    fwd_in.seq   = rt_beat_seq;
    fwd_in.ctrl  = rt_beat_ctrl;
    for (int i = 0; i < W; i++) begin
      fwd_in.idle[i] = rt_beat_data[64*i+61+:3] == AZD_CW_IDLE;
      fwd_in.tag[2*i+:2] = rt_beat_data[64*i+:2];
    end
  end

  assign fwd_push = link_up_q && adv;
  assign fwd_pop  = link_up_q && fwd_cnt_q != 2'd0 && (fwd_pop_in || calm_q || fwd_cnt_q == 2'd2);
  assign fwd_drop = fwd_pop && fwd_drop_in && !calm_q && (!fwd_dropped_q || freeze_q);
  assign fwd_take = fwd_pop && !fwd_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_cnt_q <= '0;
      fwd_dropped_q <= 1'b0;
      fwd_q[0] <= '0;
      fwd_q[1] <= '0;
    end else begin
      if (fwd_pop) fwd_dropped_q <= fwd_drop;
      if (fwd_pop) fwd_q[0] <= fwd_q[1];
      if (fwd_push) begin
        if (fwd_cnt_q == 2'd0 || (fwd_cnt_q == 2'd1 && fwd_pop)) fwd_q[0] <= fwd_in;
        else fwd_q[fwd_pop?1 : fwd_cnt_q[0]] <= fwd_in;
      end
      if (!link_up_q) fwd_cnt_q <= '0;
      else fwd_cnt_q <= fwd_cnt_q + {1'b0, fwd_push} - {1'b0, fwd_pop};
    end
  end

  // crc24 on arrival: a word may be flagged bad, and a data word may be altered. The
  // receiver's accumulation is tracked as data pending since its last burst or idle word
  // (or good REPLAY_START), and a taint marks it as differing from the transmitter's,
  // which fails the next burst or idle word. A lost beat taints it when the two
  // accumulations no longer cover the same words.
  beat_t rx_beat;
  logic [W-1:0] rx_bad;
  logic rx_taint;
  logic rx_pend;
  logic [W-1:0] rx_data_words;

  always_comb begin
    rx_beat = fwd_q[0];
    rx_bad = '0;
    rx_taint = fwd_taint_q;
    rx_pend = fwd_pend_q;
    rx_data_words = ~rx_beat.ctrl;
    if (fwd_drop) begin
      if (!rx_beat.link && (|rx_data_words || rx_pend)) rx_taint = 1'b1;
      if (rx_beat.link && rx_beat.ltype == AZD_LTYPE_REPLAY_START && rx_pend) rx_taint = 1'b1;
    end else begin
      for (int i = 0; i < W; i++) begin
        if (!calm_q && fwd_bad_in[i]) rx_bad[i] = 1'b1;
        if (!rx_beat.ctrl[i]) begin
          rx_pend = 1'b1;
          if (!calm_q && fwd_alter_in[i]) begin
            rx_beat.tag[2*i+:2] = fwd_tag_in[2*i+:2];
            rx_taint = 1'b1;
          end
        end else if (!rx_beat.link) begin
          if (rx_taint) rx_bad[i] = 1'b1;
          rx_taint = 1'b0;
          rx_pend  = 1'b0;
        end else if (!rx_bad[i] && rx_beat.ltype == AZD_LTYPE_REPLAY_START) begin
          rx_taint = 1'b0;
          rx_pend  = 1'b0;
        end
      end
      if (rx_beat.link && rx_beat.ltype == AZD_LTYPE_REPLAY_START && &rx_bad && rx_pend)
        rx_taint = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_taint_q <= 1'b0;
      fwd_pend_q  <= 1'b0;
    end else if (!link_up_q) begin
      fwd_taint_q <= 1'b0;
      fwd_pend_q  <= 1'b0;
    end else if (fwd_pop) begin
      fwd_taint_q <= rx_taint;
      fwd_pend_q  <= rx_pend;
    end
  end

  // parser stand-in, one register stage
  logic pc_valid;
  logic [AZD_BEAT_W-1:0] pc_data;
  logic [W-1:0] pc_ctrl;
  logic [W-1:0] pc_good;
  logic [W-1:0] pc_bad;
  logic pc_link;
  logic [3:0] pc_link_type;
  logic [SW-1:0] pc_link_seq;
  logic [SW-1:0] pc_link_id;
  logic pc_seq_valid;
  logic [SW-1:0] pc_seq;
  logic pc_fold_valid;
  logic [SW-1:0] pc_fold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_valid <= 1'b0;
      pc_data <= '0;
      pc_ctrl <= '0;
      pc_good <= '0;
      pc_bad <= '0;
      pc_link <= 1'b0;
      pc_link_type <= '0;
      pc_link_seq <= '0;
      pc_link_id <= '0;
      pc_seq_valid <= 1'b0;
      pc_seq <= '0;
      pc_fold_valid <= 1'b0;
      pc_fold <= '0;
    end else begin
      pc_valid <= fwd_take;
      pc_ctrl <= rx_beat.ctrl & ~rx_bad;
      pc_good <= rx_beat.ctrl & ~rx_bad;
      pc_bad <= rx_bad;
      pc_link <= fwd_take && rx_beat.link && |(rx_beat.ctrl & ~rx_bad);
      pc_link_type <= rx_beat.ltype;
      pc_link_seq <= rx_beat.lseq;
      pc_link_id <= rx_beat.lid;
      pc_seq_valid <= fwd_take && !rx_beat.link && |(rx_beat.ctrl & rx_beat.idle & ~rx_bad);
      pc_seq <= rx_beat.seq;
      pc_fold_valid <= fwd_take && !rx_beat.link && |(rx_beat.ctrl & ~rx_bad);
      pc_fold <= rx_beat.seq;
      for (int i = 0; i < W; i++) begin
        if (rx_beat.link && rx_beat.ctrl[i])
          pc_data[64*i+:64] <= {AZD_CW_LINK, rx_beat.ltype, 57'd0};
        else if (rx_beat.ctrl[i])
          pc_data[64*i+:64] <= {rx_beat.idle[i] ? AZD_CW_IDLE : AZD_CW_BURST, 61'd0};
        else pc_data[64*i+:64] <= {62'd0, rx_beat.tag[2*i+:2]};
      end
    end
  end

  // receiver under test
  logic rr_valid;
  logic [AZD_BEAT_W-1:0] rr_data;
  logic [W-1:0] rr_ctrl;
  logic [W-1:0] rr_good;
  logic [W-1:0] rr_bad;
  logic [SW-1:0] rr_seq;
  logic [PW-1:0] rr_first;
  logic rr_resume;
  logic rr_abort;
  logic [SW-1:0] rr_ack_seq;
  logic rr_peer_ack_valid;
  logic rr_req_valid;
  logic rr_req_sync;
  logic [SW-1:0] rr_req_seq;
  logic [SW-1:0] rr_req_id;
  logic rr_retrain;
  logic [3:0] rr_attempts;
  logic rr_ev_seq_gap;
  logic [SW-1:0] cm_commit_seq;
  logic [PW-1:0] cm_commit_pos;
  logic cm_rollback;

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
      .pc_ack_valid(pc_fold_valid),
      .pc_fold_valid(pc_fold_valid),
      .pc_fold(pc_fold),
      .pc_fold_split(1'b0),
      .cm_commit_seq(cm_commit_seq),
      .cm_commit_pos(cm_commit_pos),
      .cm_rollback(cm_rollback),
      .cm_guard(1'b0),
      .lm_link_up(link_up_q),
      .lm_retry_freeze(freeze_q),
      .lm_peer_reset(1'b0),
      .reg_retry_timeout(retry_timeout_q),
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
      .cpl_quiet(1'b1),
      .rr_ev_seq_gap(rr_ev_seq_gap)
  );

  // commit stage stand-in: CM_LAT register stages, then one beat a cycle
  typedef struct packed {
    logic v;
    logic roll;
    logic resume;
    logic [SW-1:0] seq;
    logic [PW-1:0] first;
    logic [W-1:0] ctrl;
    logic [W-1:0] bad;
    logic [W-1:0] link;
    logic [2*W-1:0] tag;
  } cm_t;

  cm_t cm_pipe_q[CM_LAT];
  cm_t cm_in;
  always_comb begin
    cm_in.v = rr_valid;
    cm_in.roll = rr_abort;
    cm_in.resume = rr_resume;
    cm_in.seq = rr_seq;
    cm_in.first = rr_first;
    cm_in.ctrl = rr_ctrl;
    cm_in.bad = rr_bad;
    for (int i = 0; i < W; i++) begin
      cm_in.link[i] = rr_data[64*i+61+:3] == AZD_CW_LINK;
      cm_in.tag[2*i+:2] = rr_data[64*i+:2];
    end
  end

  // speculative words are summarized by the tracked tags they hold
  logic cm_live_q;
  logic [SW-1:0] cm_next_q;
  logic [1:0] spec1_q;
  logic [1:0] spec2_q;
  logic spec21_q;
  logic cm_live_d;
  logic [SW-1:0] cm_next_d;
  logic [SW-1:0] cm_seq_d;
  logic [PW-1:0] cm_pos_d;
  logic cm_roll_d;
  logic [1:0] spec1_d;
  logic [1:0] spec2_d;
  logic spec21_d;
  logic [1:0] dlv1_d;
  logic [1:0] dlv2_d;
  logic order_err_d;
  logic resume_err_d;
  logic beat_err_d;
  logic link_err_d;
  cm_t cb;

  function automatic logic [1:0] sat_add(input logic [1:0] a, input logic [1:0] b);
    logic [2:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s > 3'd2 ? 2'd2 : s[1:0];
  endfunction

  always_comb begin
    cb = cm_pipe_q[CM_LAT-1];
    cm_live_d = cm_live_q;
    cm_next_d = cm_next_q;
    cm_seq_d = cm_commit_seq;
    cm_pos_d = cm_commit_pos;
    cm_roll_d = 1'b0;
    spec1_d = spec1_q;
    spec2_d = spec2_q;
    spec21_d = spec21_q;
    dlv1_d = dlv1_q;
    dlv2_d = dlv2_q;
    order_err_d = order_err_q;
    resume_err_d = resume_err_q;
    beat_err_d = beat_err_q;
    link_err_d = link_err_q;
    if (cb.roll && cm_live_d) begin
      cm_roll_d = 1'b1;
      cm_live_d = 1'b0;
    end
    if (cb.v && cb.resume) begin
      if (cb.seq != cm_seq_d || cb.first != cm_pos_d) resume_err_d = 1'b1;
      cm_live_d = 1'b1;
      cm_next_d = cb.seq;
      spec1_d   = 2'd0;
      spec2_d   = 2'd0;
      spec21_d  = 1'b0;
    end
    if (cb.v && cm_live_d) begin
      if (cb.seq != cm_next_d) beat_err_d = 1'b1;
      cm_next_d = cm_next_d + 1'b1;
      if (guard_in && !calm_q) begin
        cm_roll_d = 1'b1;
        cm_live_d = 1'b0;
      end
      for (int i = 0; i < W; i++) begin
        if (cm_live_d && i >= cb.first) begin
          if (cb.bad[i]) begin
            cm_roll_d = 1'b1;
            cm_live_d = 1'b0;
          end else if (cb.ctrl[i]) begin
            if (cb.link[i]) link_err_d = 1'b1;
            if (spec2_d != 2'd0 && dlv1_d == 2'd0 && !spec21_d) order_err_d = 1'b1;
            dlv1_d   = sat_add(dlv1_d, spec1_d);
            dlv2_d   = sat_add(dlv2_d, spec2_d);
            spec1_d  = 2'd0;
            spec2_d  = 2'd0;
            spec21_d = 1'b0;
            if (i == W - 1) begin
              cm_seq_d = cb.seq + 1'b1;
              cm_pos_d = '0;
            end else begin
              cm_seq_d = cb.seq;
              cm_pos_d = PW'(i + 1);
            end
          end else if (cb.tag[2*i+:2] == TAG_ONE) begin
            spec1_d = sat_add(spec1_d, 2'd1);
          end else if (cb.tag[2*i+:2] == TAG_TWO) begin
            if (spec2_d == 2'd0) spec21_d = spec1_d != 2'd0;
            spec2_d = sat_add(spec2_d, 2'd1);
          end
        end
      end
    end
    if (!cm_live_d) begin
      spec1_d  = 2'd0;
      spec2_d  = 2'd0;
      spec21_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < CM_LAT; k++) cm_pipe_q[k] <= '0;
      cm_live_q <= 1'b1;
      cm_next_q <= '0;
      cm_commit_seq <= '0;
      cm_commit_pos <= '0;
      cm_rollback <= 1'b0;
      spec1_q <= '0;
      spec2_q <= '0;
      spec21_q <= 1'b0;
      dlv1_q <= '0;
      dlv2_q <= '0;
      order_err_q <= 1'b0;
      resume_err_q <= 1'b0;
      beat_err_q <= 1'b0;
      link_err_q <= 1'b0;
    end else begin
      cm_pipe_q[0] <= cm_in;
      for (int k = 1; k < CM_LAT; k++) cm_pipe_q[k] <= cm_pipe_q[k-1];
      cm_live_q <= cm_live_d;
      cm_next_q <= cm_next_d;
      cm_commit_seq <= cm_seq_d;
      cm_commit_pos <= cm_pos_d;
      cm_rollback <= cm_roll_d;
      spec1_q <= spec1_d;
      spec2_q <= spec2_d;
      spec21_q <= spec21_d;
      dlv1_q <= dlv1_d;
      dlv2_q <= dlv2_d;
      order_err_q <= order_err_d;
      resume_err_q <= resume_err_d;
      beat_err_q <= beat_err_d;
      link_err_q <= link_err_d;
    end
  end

  // reverse direction: requests and acknowledges of the receiver in one ordered queue of
  // two messages with any delay, each message lost or delivered
  typedef struct packed {
    logic req;
    logic sync;
    logic [SW-1:0] seq;
    logic [SW-1:0] id;
  } msg_t;

  msg_t rev_q[2];
  logic [1:0] rev_cnt_q;
  msg_t rev_in;
  logic rev_push;
  logic rev_pop;

  always_comb begin
    rev_in.req  = rr_req_valid;
    rev_in.sync = rr_req_sync;
    rev_in.seq  = rr_req_valid ? rr_req_seq : rr_ack_seq;
    rev_in.id   = rr_req_id;
  end

  assign rev_push = link_up_q && (rr_req_valid || rev_ack_in || calm_q);
  assign rev_pop  = link_up_q && rev_cnt_q != 2'd0 && (rev_pop_in || calm_q || rev_cnt_q == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rev_cnt_q <= '0;
      rev_q[0]  <= '0;
      rev_q[1]  <= '0;
    end else begin
      if (rev_pop) rev_q[0] <= rev_q[1];
      if (rev_push) begin
        if (rev_cnt_q == 2'd0 || (rev_cnt_q == 2'd1 && rev_pop)) rev_q[0] <= rev_in;
        else rev_q[rev_pop?1 : rev_cnt_q[0]] <= rev_in;
      end
      if (!link_up_q) rev_cnt_q <= '0;
      else rev_cnt_q <= rev_cnt_q + {1'b0, rev_push} - {1'b0, rev_pop};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_pc_valid <= 1'b0;
      tx_pc_ack_valid <= 1'b0;
      tx_pc_ack <= '0;
      tx_pc_link <= 1'b0;
      tx_pc_link_type <= '0;
      tx_pc_link_seq <= '0;
      tx_pc_link_id <= '0;
    end else begin
      tx_pc_valid <= rev_pop && (calm_q || !rev_drop_in);
      tx_pc_ack_valid <= rev_pop && (calm_q || !rev_drop_in) && !rev_q[0].req;
      tx_pc_ack <= rev_q[0].seq;
      tx_pc_link <= rev_pop && (calm_q || !rev_drop_in) && rev_q[0].req;
      tx_pc_link_type <= rev_q[0].sync ? AZD_LTYPE_SEQ_SYNC : AZD_LTYPE_RETRY_REQ;
      tx_pc_link_seq <= rev_q[0].seq;
      tx_pc_link_id <= rev_q[0].id;
    end
  end

  // cycles that tracked word one has waited since it was sent and the link turned calm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait1_q <= '0;
      retrain_seen_q <= 1'b0;
    end else begin
      if (calm_q && t1_sent_q && dlv1_q == 2'd0 && wait1_q != 8'(WAIT_MAX))
        wait1_q <= wait1_q + 1'b1;
      if (rt_retrain_req || rr_retrain) retrain_seen_q <= 1'b1;
    end
  end

endmodule
