module azd_retry_rx (
    clk,
    rst_n,
    pc_valid,
    pc_data,
    pc_ctrl,
    pc_good,
    pc_bad,
    pc_link,
    pc_link_type,
    pc_link_seq,
    pc_link_id,
    pc_seq_valid,
    pc_seq,
    pc_ack_valid,
    pc_fold_valid,
    pc_fold,
    pc_fold_split,
    cm_commit_seq,
    cm_commit_pos,
    cm_rollback,
    cm_guard,
    lm_link_up,
    lm_retry_freeze,
    lm_peer_reset,
    reg_retry_timeout,
    rr_valid,
    rr_data,
    rr_ctrl,
    rr_good,
    rr_bad,
    rr_seq,
    rr_first,
    rr_resume,
    rr_abort,
    rr_ack_seq,
    rr_peer_ack_valid,
    rr_req_valid,
    rr_req_sync,
    rr_req_seq,
    rr_req_id,
    rr_retrain,
    rr_attempts,
    rr_far_gen,
    rr_fence_pend,
    cpl_quiet,
    rr_ev_seq_gap
);

  `include "azd_defs.vh"
  `include "azd_link.vh"
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_axi_pkt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TMO_W = 16;
  localparam integer ATT_W = 4;

  localparam [1:0] ST_LIVE = 2'd0;
  localparam [1:0] ST_SETTLE = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_DISCARD = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire pc_valid;
  input wire [AZD_BEAT_W-1:0] pc_data;
  input wire [AZD_BEAT_WORDS-1:0] pc_ctrl;
  input wire [AZD_BEAT_WORDS-1:0] pc_good;
  input wire [AZD_BEAT_WORDS-1:0] pc_bad;
  input wire pc_link;
  input wire [3:0] pc_link_type;
  input wire [AZD_SEQ_W-1:0] pc_link_seq;
  input wire [AZD_SEQ_W-1:0] pc_link_id;
  input wire pc_seq_valid;
  input wire [AZD_SEQ_W-1:0] pc_seq;
  input wire pc_ack_valid;
  input wire pc_fold_valid;
  input wire [AZD_SEQ_W-1:0] pc_fold;
  input wire pc_fold_split;
  input wire [AZD_SEQ_W-1:0] cm_commit_seq;
  input wire [AZD_POS_W-1:0] cm_commit_pos;
  input wire cm_rollback;
  input wire cm_guard;
  input wire lm_link_up;
  input wire lm_retry_freeze;
  input wire lm_peer_reset;
  input wire [TMO_W-1:0] reg_retry_timeout;
  output reg rr_valid;
  output reg [AZD_BEAT_W-1:0] rr_data;
  output reg [AZD_BEAT_WORDS-1:0] rr_ctrl;
  output reg [AZD_BEAT_WORDS-1:0] rr_good;
  output reg [AZD_BEAT_WORDS-1:0] rr_bad;
  output reg [AZD_SEQ_W-1:0] rr_seq;
  output reg [AZD_POS_W-1:0] rr_first;
  output reg rr_resume;
  output reg rr_abort;
  output reg [AZD_SEQ_W-1:0] rr_ack_seq;
  output wire rr_peer_ack_valid;
  output reg rr_req_valid;
  output reg rr_req_sync;
  output reg [AZD_SEQ_W-1:0] rr_req_seq;
  output reg [AZD_SEQ_W-1:0] rr_req_id;
  output reg rr_retrain;
  output reg [ATT_W-1:0] rr_attempts;
  output reg [AZD_HDR_GEN_W-1:0] rr_far_gen;
  output wire rr_fence_pend;
  input wire cpl_quiet;
  output reg rr_ev_seq_gap;

  reg [1:0] rr_state;
  reg [AZD_SEQ_W-1:0] rr_exp;
  reg [AZD_SEQ_W-1:0] rr_id;
  reg [AZD_SEQ_W-1:0] rr_id_lo;
  reg rr_id_any;
  reg rr_due;
  reg rr_due_sync;
  reg rr_due_guard;
  reg [TMO_W-1:0] rr_timer;
  reg rr_halt_q;
  reg rr_link_up_q;
  reg [AZD_SEQ_W-1:0] rr_commit_q;

  // the commit stage keeps counting across a peer reset, the link restarts at zero
  reg [AZD_SEQ_W-1:0] rr_offset;
  reg rr_peer_reset_q;
  wire [AZD_SEQ_W-1:0] rr_commit_link = cm_commit_seq - rr_offset;

  // beat classes
  wire rr_halt = !lm_link_up || lm_retry_freeze;
  wire rr_beat = pc_valid && !rr_halt;
  wire rr_start = rr_beat && pc_link && (pc_link_type == AZD_LTYPE_REPLAY_START);
  // a replay start answers one of the requests sent since the last halt
  wire [AZD_SEQ_W-1:0] rr_id_ofs = pc_link_id - rr_id_lo;
  wire [AZD_SEQ_W-1:0] rr_id_span = rr_id - rr_id_lo;
  wire rr_numbered = rr_beat && !pc_link;

  // far requester generation, from the IDLE link beat that directly precedes a replay start;
  // a start without one is not taken, so no beat is forwarded under an old generation
  reg rr_gen_v;
  reg [AZD_HDR_GEN_W-1:0] rr_gen;
  wire rr_idle_link = rr_beat && pc_link && (pc_link_type == AZD_LTYPE_IDLE);
  wire rr_start_ours = rr_start && rr_gen_v && rr_id_any && (rr_id_ofs <= rr_id_span);
  wire rr_damaged = rr_numbered && (|pc_bad);

  // a new far generation or epoch is taken only while the completer presents nothing of the old
  // one, since AXI4 lets it withdraw no request; a start held back for that is asked for again
  // and not counted
  reg rr_epoch_pend;
  reg rr_held;
  assign rr_fence_pend = rr_epoch_pend || (rr_gen != rr_far_gen);
  wire rr_hold = rr_fence_pend && !cpl_quiet;
  wire rr_start_take = rr_start_ours && !rr_hold;
  wire rr_replaying = (rr_state == ST_WAIT) || (rr_state == ST_DISCARD);
  wire rr_take = rr_start_take && rr_replaying;
  wire rr_start_held = rr_start_ours && rr_hold && rr_replaying;

  // the crc24 of burst and idle words checks the beat's number as well as its sequence field
  wire rr_fold_off = pc_fold_valid && (pc_fold_split || (pc_fold != rr_exp));
  wire rr_gap = rr_numbered && ((pc_seq_valid && (pc_seq != rr_exp)) || rr_fold_off);

  // number of the next numbered beat in every state, for acknowledges of dropped beats
  reg [AZD_SEQ_W-1:0] rr_count;
  wire rr_any_start = pc_valid && pc_link && (pc_link_type == AZD_LTYPE_REPLAY_START);
  assign rr_peer_ack_valid = pc_ack_valid && pc_fold_valid && !pc_fold_split &&
      (pc_fold == rr_count);

  // requests wait for a settled commit point and a healthy link; neither an exchange of numbers
  // nor a refusal of the commit guard is a failed attempt
  wire rr_exhausted = rr_attempts == AZD_RETRY_ATTEMPTS_MAX[ATT_W-1:0];
  wire rr_issue = (rr_state == ST_WAIT) && rr_due && !rr_halt;
  wire rr_counted = rr_issue && !rr_due_sync && !rr_due_guard && !rr_held;
  wire rr_give_up = rr_counted && rr_exhausted;

  // retry timeout while waiting for or discarding a replay, and in SETTLE because the commit stage
  // gives no rollback for an abort that reaches it while it is already stopped
  wire rr_timer_run = ((((rr_state == ST_WAIT) || (rr_state == ST_DISCARD)) && !rr_due) ||
      (rr_state == ST_SETTLE)) && !rr_halt && (reg_retry_timeout != {TMO_W{1'b0}});
  wire rr_timer_hit = rr_timer_run && (rr_timer == reg_retry_timeout);

  // state transitions
  reg [1:0] rr_state_nx;
  reg [AZD_SEQ_W-1:0] rr_exp_nx;
  reg rr_due_nx;
  reg rr_due_sync_nx;
  reg rr_due_guard_nx;
  reg rr_fwd;
  reg rr_fwd_resume;
  reg rr_fwd_abort;
  reg rr_gap_ev;
  reg rr_timer_clr;

  always @* begin
    rr_state_nx = rr_state;
    rr_exp_nx = rr_exp;
    rr_due_nx = rr_due;
    rr_due_sync_nx = rr_due_sync;
    rr_due_guard_nx = rr_due_guard;
    rr_fwd = 1'b0;
    rr_fwd_resume = 1'b0;
    rr_fwd_abort = 1'b0;
    rr_gap_ev = 1'b0;
    rr_timer_clr = 1'b0;

    case (rr_state)
      ST_LIVE: begin
        if (cm_rollback) begin
          rr_state_nx = ST_WAIT;
          rr_due_nx = 1'b1;
          rr_due_sync_nx = 1'b0;
          rr_due_guard_nx = cm_guard;
        end else if (rr_halt || rr_start || rr_gap) begin
          rr_fwd_abort = 1'b1;
          rr_gap_ev = rr_gap;
          rr_state_nx = ST_SETTLE;
          rr_due_nx = !rr_halt;
          rr_due_sync_nx = 1'b0;
          rr_due_guard_nx = 1'b0;
        end else if (rr_numbered) begin
          rr_fwd = 1'b1;
          rr_exp_nx = rr_exp + 1'b1;
        end
      end
      ST_SETTLE: begin
        if (cm_rollback) rr_state_nx = ST_WAIT;
      end
      ST_WAIT: begin
        if (rr_start_take) begin
          rr_state_nx = ST_DISCARD;
          rr_exp_nx = pc_link_seq;
          rr_timer_clr = 1'b1;
        end
      end
      default: begin
        if (rr_halt) rr_state_nx = ST_WAIT;
        else if (rr_start_take) begin
          rr_exp_nx = pc_link_seq;
          rr_timer_clr = 1'b1;
        end else if (rr_start || rr_damaged || rr_gap) begin
          rr_gap_ev = rr_gap && !rr_damaged;
          rr_state_nx = ST_WAIT;
          rr_due_nx = 1'b1;
          rr_due_sync_nx = 1'b0;
          rr_due_guard_nx = 1'b0;
        end else if (rr_numbered) begin
          rr_exp_nx = rr_exp + 1'b1;
          rr_timer_clr = 1'b1;
          if (rr_exp == rr_commit_link) begin
            rr_fwd = 1'b1;
            rr_fwd_resume = 1'b1;
            rr_state_nx = ST_LIVE;
          end
        end
      end
    endcase

    // a halt ends with an exchange of next expected numbers
    if (!rr_halt && rr_halt_q) begin
      rr_due_nx = 1'b1;
      rr_due_sync_nx = 1'b1;
    end
    if (rr_held && cpl_quiet && (rr_state == ST_WAIT) && !rr_due && !rr_start_take) begin
      rr_due_nx = 1'b1;
      rr_due_sync_nx = 1'b1;
    end
    if (rr_timer_hit && !rr_timer_clr) begin
      rr_state_nx = ST_WAIT;
      rr_due_sync_nx = rr_due_nx && rr_due_sync_nx;
      rr_due_guard_nx = rr_due_nx && rr_due_guard_nx;
      rr_due_nx = 1'b1;
    end
    if (rr_issue) rr_due_nx = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_state <= ST_WAIT;
      rr_exp <= {AZD_SEQ_W{1'b0}};
      rr_count <= {AZD_SEQ_W{1'b0}};
      rr_id <= {AZD_SEQ_W{1'b0}};
      rr_id_lo <= {AZD_SEQ_W{1'b0}};
      rr_id_any <= 1'b0;
      rr_due <= 1'b0;
      rr_due_sync <= 1'b0;
      rr_due_guard <= 1'b0;
      rr_timer <= {TMO_W{1'b0}};
      rr_halt_q <= 1'b1;
      rr_link_up_q <= 1'b0;
      rr_commit_q <= {AZD_SEQ_W{1'b0}};
      rr_offset <= {AZD_SEQ_W{1'b0}};
      rr_peer_reset_q <= 1'b0;
      rr_attempts <= {ATT_W{1'b0}};
      rr_valid <= 1'b0;
      rr_seq <= {AZD_SEQ_W{1'b0}};
      rr_first <= {AZD_POS_W{1'b0}};
      rr_resume <= 1'b0;
      rr_abort <= 1'b0;
      rr_ack_seq <= {AZD_SEQ_W{1'b0}};
      rr_req_valid <= 1'b0;
      rr_req_sync <= 1'b0;
      rr_req_seq <= {AZD_SEQ_W{1'b0}};
      rr_req_id <= {AZD_SEQ_W{1'b0}};
      rr_retrain <= 1'b0;
      rr_ev_seq_gap <= 1'b0;
      rr_gen_v <= 1'b0;
      rr_gen <= {AZD_HDR_GEN_W{1'b0}};
      rr_far_gen <= {AZD_HDR_GEN_W{1'b0}};
      rr_epoch_pend <= 1'b0;
      rr_held <= 1'b0;
    end else begin
      rr_state <= rr_state_nx;

      // generation pair
      if (rr_halt || rr_numbered) rr_gen_v <= 1'b0;
      else if (rr_idle_link) rr_gen_v <= 1'b1;
      if (rr_idle_link) rr_gen <= pc_link_id[AZD_HDR_GEN_W-1:0];
      if (rr_take) rr_far_gen <= rr_gen;
      if (lm_peer_reset) rr_epoch_pend <= 1'b1;
      else if (rr_take) rr_epoch_pend <= 1'b0;
      if (rr_halt || rr_take) rr_held <= 1'b0;
      else if (rr_start_held) rr_held <= 1'b1;
      else if (rr_issue && cpl_quiet) rr_held <= 1'b0;

      rr_exp <= rr_exp_nx;
      if (!rr_halt && rr_any_start) rr_count <= pc_link_seq;
      else if (rr_numbered) rr_count <= rr_count + 1'b1;
      rr_due <= rr_due_nx;
      rr_due_sync <= rr_due_sync_nx;
      rr_due_guard <= rr_due_guard_nx;
      rr_halt_q <= rr_halt;
      rr_link_up_q <= lm_link_up;
      // sampled a cycle late: the commit stage may first move off a partial beat
      rr_peer_reset_q <= lm_peer_reset;
      if (rr_peer_reset_q) rr_offset <= cm_commit_seq;

      // requests
      rr_req_valid <= rr_issue && !rr_give_up;
      rr_retrain   <= rr_give_up;
      if (rr_halt) rr_id_any <= 1'b0;
      else if (rr_issue && !rr_give_up && !rr_id_any) begin
        rr_id_any <= 1'b1;
        rr_id_lo  <= rr_id + 1'b1;
      end
      if (rr_issue && !rr_give_up) begin
        rr_id <= rr_id + 1'b1;
        rr_req_id <= rr_id + 1'b1;
        rr_req_sync <= rr_due_sync || rr_held;
        rr_req_seq <= rr_commit_link;
      end

      // attempts without commit progress
      rr_commit_q <= cm_commit_seq;
      if ((cm_commit_seq != rr_commit_q) || (lm_link_up && !rr_link_up_q))
        rr_attempts <= {ATT_W{1'b0}};
      else if (rr_counted && !rr_exhausted) rr_attempts <= rr_attempts + 1'b1;

      if (!rr_timer_run || rr_timer_clr || rr_timer_hit) rr_timer <= {TMO_W{1'b0}};
      else rr_timer <= rr_timer + 1'b1;

      // beat to the commit stage
      rr_valid <= rr_fwd;
      rr_seq <= rr_exp + rr_offset;
      rr_first <= rr_fwd_resume ? cm_commit_pos : {AZD_POS_W{1'b0}};
      rr_resume <= rr_fwd_resume;
      rr_abort <= rr_fwd_abort;
      rr_ack_seq <= rr_commit_link;
      rr_ev_seq_gap <= rr_gap_ev;
    end
  end

  // datapath, qualified by rr_valid
  always @(posedge clk) begin
    if (rr_fwd) begin
      rr_data <= pc_data;
      rr_ctrl <= pc_ctrl;
      rr_good <= pc_good;
      rr_bad  <= pc_bad;
    end
  end

endmodule
