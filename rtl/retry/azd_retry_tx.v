module azd_retry_tx (
    clk,
    rst_n,
    map_tx_adv,
    pk_beat_data,
    pk_beat_ctrl,
    rt_pk_hold,
    rt_beat_data,
    rt_beat_ctrl,
    rt_beat_link,
    rt_beat_seq,
    pc_valid,
    pc_ack_valid,
    pc_ack,
    pc_link,
    pc_link_type,
    pc_link_seq,
    pc_link_id,
    rr_req_valid,
    rr_req_sync,
    rr_req_seq,
    rr_req_id,
    rr_retrain,
    rr_attempts,
    lm_link_up,
    lm_retry_freeze,
    lm_peer_reset,
    rq_gen,
    reg_unack_limit,
    reg_ack_timeout,
    rt_retrain_req,
    rt_attempts,
    rt_ev_replay,
    rt_ev_ack_timeout
);

  `include "azd_defs.vh"
  `include "azd_link.vh"
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_axi_pkt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TMO_W = 16;
  localparam integer ATT_W = 4;
  localparam integer ADDR_W = AZD_SEQ_W;

  // below this the window cannot hold a longest data run and its closing word
  localparam [AZD_SEQ_W-1:0] UNACK_MIN = 8'd8;

  localparam [2:0] PLAN_LINK = 3'd0;
  localparam [2:0] PLAN_START = 3'd1;
  localparam [2:0] PLAN_REPLAY = 3'd2;
  localparam [2:0] PLAN_NEW = 3'd3;
  localparam [2:0] PLAN_IDLE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire map_tx_adv;
  input wire [AZD_BEAT_W-1:0] pk_beat_data;
  input wire [AZD_BEAT_WORDS-1:0] pk_beat_ctrl;
  output reg rt_pk_hold;
  output reg [AZD_BEAT_W-1:0] rt_beat_data;
  output reg [AZD_BEAT_WORDS-1:0] rt_beat_ctrl;
  output reg rt_beat_link;
  output reg [AZD_SEQ_W-1:0] rt_beat_seq;
  input wire pc_valid;
  input wire pc_ack_valid;
  input wire [AZD_SEQ_W-1:0] pc_ack;
  input wire pc_link;
  input wire [3:0] pc_link_type;
  input wire [AZD_SEQ_W-1:0] pc_link_seq;
  input wire [AZD_SEQ_W-1:0] pc_link_id;
  input wire rr_req_valid;
  input wire rr_req_sync;
  input wire [AZD_SEQ_W-1:0] rr_req_seq;
  input wire [AZD_SEQ_W-1:0] rr_req_id;
  input wire rr_retrain;
  input wire [ATT_W-1:0] rr_attempts;
  input wire lm_link_up;
  input wire lm_retry_freeze;
  input wire lm_peer_reset;
  input wire [AZD_HDR_GEN_W-1:0] rq_gen;
  input wire [AZD_SEQ_W-1:0] reg_unack_limit;
  input wire [TMO_W-1:0] reg_ack_timeout;
  output reg rt_retrain_req;
  output wire [ATT_W-1:0] rt_attempts;
  output reg rt_ev_replay;
  output reg rt_ev_ack_timeout;

  // sequence state
  reg [AZD_SEQ_W-1:0] rt_ns;
  reg [AZD_SEQ_W-1:0] rt_ack;
  reg rt_synced;
  reg [AZD_SEQ_W-1:0] rt_last_id;

  // replay state
  reg rt_start_pend;
  reg [AZD_SEQ_W-1:0] rt_start_seq;
  reg [AZD_SEQ_W-1:0] rt_start_id;
  reg rt_start_sync;
  reg rt_gen_sent;
  reg rt_replay;
  reg [AZD_SEQ_W-1:0] rt_rp;
  reg [AZD_SEQ_W-1:0] rt_rd_ptr;
  reg rt_rd_v;

  // read-ahead queue of two replayed beats
  reg [1:0] rt_fifo_cnt;
  reg [AZD_BEAT_W-1:0] rt_fifo_data0;
  reg [AZD_BEAT_W-1:0] rt_fifo_data1;
  reg [AZD_BEAT_WORDS-1:0] rt_fifo_ctrl0;
  reg [AZD_BEAT_WORDS-1:0] rt_fifo_ctrl1;

  // local request link beat
  reg rt_link_pend;
  reg rt_link_sync;
  reg [AZD_SEQ_W-1:0] rt_link_seq;
  reg [AZD_SEQ_W-1:0] rt_link_id;

  // slot plan and timers
  reg [2:0] rt_plan;
  reg [TMO_W-1:0] rt_ack_timer;
  reg [ATT_W-1:0] rt_tx_attempts;
  reg rt_link_up_q;

  // input stage
  reg rt_ack_v_s1;
  reg [AZD_SEQ_W-1:0] rt_ack_s1;
  reg rt_req_v_s1;
  reg [AZD_SEQ_W-1:0] rt_req_seq_s1;
  reg [AZD_SEQ_W-1:0] rt_req_id_s1;
  reg rt_req_sync_s1;

  wire [AZD_BEAT_W-1:0] rt_ram_rd_data;
  wire [AZD_BEAT_WORDS-1:0] rt_ram_rd_ctrl;

  // a slot planned while the link was up is sent even if the link has just dropped, so
  // the packer beat taken under the registered hold is always numbered and kept
  wire rt_slot = map_tx_adv;
  wire rt_send_link = rt_slot && (rt_plan == PLAN_LINK);
  wire rt_send_start = rt_slot && (rt_plan == PLAN_START);
  wire rt_send_replay = rt_slot && (rt_plan == PLAN_REPLAY);
  wire rt_send_new = rt_slot && (rt_plan == PLAN_NEW);

  // acknowledges and requests are accepted inside the window only
  wire [AZD_SEQ_W-1:0] rt_outstanding = rt_ns - rt_ack;
  wire [AZD_SEQ_W-1:0] rt_ack_ofs = rt_ack_s1 - rt_ack;
  wire [AZD_SEQ_W-1:0] rt_req_ofs = rt_req_seq_s1 - rt_ack;
  wire rt_ack_take = rt_ack_v_s1 && (rt_ack_ofs <= rt_outstanding);
  wire rt_req_take = rt_req_v_s1 && (rt_req_ofs <= rt_outstanding);
  wire [AZD_SEQ_W-1:0] rt_ack_new = rt_ack_take ? rt_ack_s1 : rt_req_take ? rt_req_seq_s1 : rt_ack;
  wire rt_progress = rt_ack_new != rt_ack;

  // acknowledge timeout
  wire rt_timer_run = rt_synced && lm_link_up && !lm_retry_freeze && (rt_ns != rt_ack) &&
      (reg_ack_timeout != {TMO_W{1'b0}});
  wire rt_timer_hit = rt_timer_run && (rt_ack_timer == reg_ack_timeout) && !rt_progress;
  wire rt_tx_exhausted = rt_tx_attempts == AZD_RETRY_ATTEMPTS_MAX[ATT_W-1:0];
  wire rt_timeout_replay = rt_timer_hit && !rt_tx_exhausted && !rt_req_v_s1;
  wire rt_timeout_retrain = rt_timer_hit && rt_tx_exhausted;

  // a replay restarts from the oldest unacknowledged beat
  wire rt_restart = lm_link_up && (rt_req_v_s1 || rt_timeout_replay);
  wire rt_flush = rt_restart || !lm_link_up || lm_peer_reset;

  // read ahead, never in a cycle that writes a new beat
  wire [AZD_SEQ_W-1:0] rt_ns_next = rt_send_new ? rt_ns + 1'b1 : rt_ns;
  wire [1:0] rt_fifo_room = rt_fifo_cnt + {1'b0, rt_rd_v} - {1'b0, rt_send_replay};
  wire rt_rd_issue = (rt_start_pend || rt_replay) && !rt_flush && !rt_send_new &&
      (rt_rd_ptr != rt_ns) && (rt_fifo_room < 2'd2);
  wire rt_push = rt_rd_v && !rt_flush;

  azd_ram_1rw #(
      .DEPTH (AZD_REPLAY_DEPTH),
      .WIDTH (AZD_BEAT_W),
      .ADDR_W(ADDR_W)
  ) u_buf_data (
      .clk(clk),
      .en(rt_send_new || rt_rd_issue),
      .wr(rt_send_new),
      .addr(rt_send_new ? rt_ns : rt_rd_ptr),
      .wr_data(pk_beat_data),
      .rd_data(rt_ram_rd_data)
  );

  azd_ram_1rw #(
      .DEPTH (AZD_REPLAY_DEPTH),
      .WIDTH (AZD_BEAT_WORDS),
      .ADDR_W(ADDR_W)
  ) u_buf_ctrl (
      .clk(clk),
      .en(rt_send_new || rt_rd_issue),
      .wr(rt_send_new),
      .addr(rt_send_new ? rt_ns : rt_rd_ptr),
      .wr_data(pk_beat_ctrl),
      .rd_data(rt_ram_rd_ctrl)
  );

  // next replay state
  reg rt_start_pend_nx;
  reg [AZD_SEQ_W-1:0] rt_start_seq_nx;
  reg [AZD_SEQ_W-1:0] rt_start_id_nx;
  reg rt_replay_nx;
  reg [AZD_SEQ_W-1:0] rt_rp_nx;
  reg [AZD_SEQ_W-1:0] rt_rd_ptr_nx;
  reg [1:0] rt_fifo_cnt_nx;
  reg rt_link_pend_nx;
  reg rt_synced_nx;
  reg rt_gen_sent_nx;
  reg [2:0] rt_plan_nx;
  wire [AZD_SEQ_W-1:0] rt_limit = (reg_unack_limit < UNACK_MIN) ? UNACK_MIN : reg_unack_limit;

  always @* begin
    rt_start_pend_nx = rt_start_pend;
    rt_start_seq_nx = rt_start_seq;
    rt_start_id_nx = rt_start_id;
    rt_replay_nx = rt_replay;
    rt_rp_nx = rt_rp;
    rt_rd_ptr_nx = rt_rd_ptr;
    rt_link_pend_nx = rt_link_pend;
    rt_synced_nx = rt_synced;

    if (rt_send_link) rt_link_pend_nx = 1'b0;
    if (rt_send_start) begin
      rt_start_pend_nx = 1'b0;
      rt_replay_nx = rt_start_seq != rt_ns;
      rt_rp_nx = rt_start_seq;
    end
    if (rt_send_replay) begin
      rt_rp_nx = rt_rp + 1'b1;
      if (rt_rp + 1'b1 == rt_ns) rt_replay_nx = 1'b0;
    end
    if (rt_rd_issue) rt_rd_ptr_nx = rt_rd_ptr + 1'b1;

    if (rt_restart) begin
      rt_start_pend_nx = 1'b1;
      rt_start_seq_nx = rt_ack_new;
      rt_start_id_nx = rt_req_v_s1 ? rt_req_id_s1 : rt_last_id;
      rt_replay_nx = 1'b0;
      rt_rd_ptr_nx = rt_ack_new;
    end
    if (rt_req_v_s1) rt_synced_nx = 1'b1;

    if (!lm_link_up || lm_peer_reset) begin
      rt_start_pend_nx = 1'b0;
      rt_replay_nx = 1'b0;
      rt_link_pend_nx = 1'b0;
      rt_synced_nx = 1'b0;
    end
    if (rr_req_valid && lm_link_up) rt_link_pend_nx = 1'b1;

    rt_fifo_cnt_nx = rt_flush ? 2'd0 : rt_fifo_cnt - {1'b0, rt_send_replay} + {1'b0, rt_push};

    // a REPLAY_START goes out only behind an IDLE link beat with the requester generation and
    // no numbered beat between them, because the far receiver takes the generation from that pair
    rt_gen_sent_nx = lm_link_up && !lm_peer_reset && !rt_send_new && !rt_send_replay &&
        (rt_gen_sent || (rt_slot && (rt_plan == PLAN_IDLE)));

    if (!lm_link_up) rt_plan_nx = PLAN_IDLE;
    else if (rt_link_pend_nx) rt_plan_nx = PLAN_LINK;
    else if (rt_start_pend_nx) rt_plan_nx = rt_gen_sent_nx ? PLAN_START : PLAN_IDLE;
    else if (rt_replay_nx) rt_plan_nx = (rt_fifo_cnt_nx != 2'd0) ? PLAN_REPLAY : PLAN_IDLE;
    else if (rt_synced_nx && (rt_ns_next - rt_ack_new < rt_limit)) rt_plan_nx = PLAN_NEW;
    else rt_plan_nx = PLAN_IDLE;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_ack_v_s1 <= 1'b0;
      rt_ack_s1 <= {AZD_SEQ_W{1'b0}};
      rt_req_v_s1 <= 1'b0;
      rt_req_seq_s1 <= {AZD_SEQ_W{1'b0}};
      rt_req_id_s1 <= {AZD_SEQ_W{1'b0}};
      rt_req_sync_s1 <= 1'b0;
    end else begin
      rt_ack_v_s1 <= pc_valid && pc_ack_valid && lm_link_up;
      rt_ack_s1 <= pc_ack;
      rt_req_v_s1 <= pc_valid && pc_link && lm_link_up &&
          ((pc_link_type == AZD_LTYPE_RETRY_REQ) || (pc_link_type == AZD_LTYPE_SEQ_SYNC));
      rt_req_seq_s1 <= pc_link_seq;
      rt_req_id_s1 <= pc_link_id;
      rt_req_sync_s1 <= pc_link_type == AZD_LTYPE_SEQ_SYNC;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_ns <= {AZD_SEQ_W{1'b0}};
      rt_ack <= {AZD_SEQ_W{1'b0}};
      rt_synced <= 1'b0;
      rt_last_id <= {AZD_SEQ_W{1'b0}};
      rt_start_pend <= 1'b0;
      rt_start_seq <= {AZD_SEQ_W{1'b0}};
      rt_start_id <= {AZD_SEQ_W{1'b0}};
      rt_start_sync <= 1'b0;
      rt_gen_sent <= 1'b0;
      rt_replay <= 1'b0;
      rt_rp <= {AZD_SEQ_W{1'b0}};
      rt_rd_ptr <= {AZD_SEQ_W{1'b0}};
      rt_rd_v <= 1'b0;
      rt_fifo_cnt <= 2'd0;
      rt_link_pend <= 1'b0;
      rt_link_sync <= 1'b0;
      rt_link_seq <= {AZD_SEQ_W{1'b0}};
      rt_link_id <= {AZD_SEQ_W{1'b0}};
      rt_plan <= PLAN_IDLE;
      rt_pk_hold <= 1'b1;
      rt_ack_timer <= {TMO_W{1'b0}};
      rt_tx_attempts <= {ATT_W{1'b0}};
      rt_link_up_q <= 1'b0;
      rt_retrain_req <= 1'b0;
      rt_ev_replay <= 1'b0;
      rt_ev_ack_timeout <= 1'b0;
    end else begin
      // numbering and acknowledges; a new epoch starts again from zero
      if (lm_peer_reset) begin
        rt_ns <= {AZD_SEQ_W{1'b0}};
        rt_ack <= {AZD_SEQ_W{1'b0}};
        rt_last_id <= {AZD_SEQ_W{1'b0}};
      end else begin
        rt_ns  <= rt_ns_next;
        rt_ack <= rt_ack_new;
        if (rt_req_v_s1) rt_last_id <= rt_req_id_s1;
      end
      rt_synced <= rt_synced_nx;

      rt_start_pend <= rt_start_pend_nx;
      rt_start_seq <= rt_start_seq_nx;
      rt_start_id <= rt_start_id_nx;
      if (rt_restart) rt_start_sync <= rt_req_v_s1 && rt_req_sync_s1;
      rt_gen_sent <= rt_gen_sent_nx;
      rt_replay <= rt_replay_nx;
      rt_rp <= rt_rp_nx;
      rt_rd_ptr <= rt_rd_ptr_nx;
      rt_rd_v <= rt_rd_issue;
      rt_fifo_cnt <= rt_fifo_cnt_nx;

      rt_link_pend <= rt_link_pend_nx;
      if (rr_req_valid) begin
        rt_link_sync <= rr_req_sync;
        rt_link_seq  <= rr_req_seq;
        rt_link_id   <= rr_req_id;
      end

      rt_plan <= rt_plan_nx;
      rt_pk_hold <= rt_plan_nx != PLAN_NEW;

      // acknowledge timer and attempts without progress
      rt_link_up_q <= lm_link_up;
      if (!rt_timer_run || rt_progress || rt_restart || rt_timer_hit) rt_ack_timer <= {TMO_W{1'b0}};
      else rt_ack_timer <= rt_ack_timer + 1'b1;
      if (rt_progress || (lm_link_up && !rt_link_up_q) || lm_peer_reset)
        rt_tx_attempts <= {ATT_W{1'b0}};
      else if (rt_timeout_replay) rt_tx_attempts <= rt_tx_attempts + 1'b1;

      rt_retrain_req <= rt_timeout_retrain || rr_retrain;
      // the answer to an exchange of next expected numbers is not a replay
      rt_ev_replay <= rt_send_start && !rt_start_sync;
      rt_ev_ack_timeout <= rt_timer_hit;
    end
  end

  // read-ahead queue
  always @(posedge clk) begin
    if (rt_send_replay) begin
      rt_fifo_data0 <= (rt_fifo_cnt == 2'd2) ? rt_fifo_data1 : rt_ram_rd_data;
      rt_fifo_ctrl0 <= (rt_fifo_cnt == 2'd2) ? rt_fifo_ctrl1 : rt_ram_rd_ctrl;
      if (rt_fifo_cnt == 2'd2) begin
        rt_fifo_data1 <= rt_ram_rd_data;
        rt_fifo_ctrl1 <= rt_ram_rd_ctrl;
      end
    end else if (rt_push) begin
      if (rt_fifo_cnt == 2'd0) begin
        rt_fifo_data0 <= rt_ram_rd_data;
        rt_fifo_ctrl0 <= rt_ram_rd_ctrl;
      end else begin
        rt_fifo_data1 <= rt_ram_rd_data;
        rt_fifo_ctrl1 <= rt_ram_rd_ctrl;
      end
    end
  end

  // output beat
  reg [3:0] rt_link_type;
  reg [AZD_SEQ_W-1:0] rt_link_word_seq;
  reg [AZD_SEQ_W-1:0] rt_link_word_id;

  always @* begin
    if (rt_send_link) begin
      rt_link_type = rt_link_sync ? AZD_LTYPE_SEQ_SYNC : AZD_LTYPE_RETRY_REQ;
      rt_link_word_seq = rt_link_seq;
      rt_link_word_id = rt_link_id;
    end else if (rt_send_start) begin
      rt_link_type = AZD_LTYPE_REPLAY_START;
      rt_link_word_seq = rt_start_seq;
      rt_link_word_id = rt_start_id;
    end else begin
      rt_link_type = AZD_LTYPE_IDLE;
      rt_link_word_seq = rt_ns;
      rt_link_word_id = {{(AZD_SEQ_W - AZD_HDR_GEN_W) {1'b0}}, rq_gen};
    end
  end

  wire [AZD_WORD_W-1:0] rt_link_word = {
    AZD_CW_LINK,
    rt_link_type,
    1'b0,
    {AZD_CAL_PER_WORD{1'b0}},
    rt_link_word_seq,
    rt_link_word_id,
    {AZD_CW_CRC_HI - AZD_CW_CRC_LO + 1{1'b0}}
  };

  localparam [AZD_WORD_W-1:0] IDLE_LINK_WORD = {
    AZD_CW_LINK,
    AZD_LTYPE_IDLE,
    1'b0,
    {AZD_CAL_PER_WORD{1'b0}},
    {AZD_SEQ_W{1'b0}},
    {AZD_SEQ_W{1'b0}},
    {AZD_CW_CRC_HI - AZD_CW_CRC_LO + 1{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_beat_data <= {AZD_BEAT_WORDS{IDLE_LINK_WORD}};
      rt_beat_ctrl <= {AZD_BEAT_WORDS{1'b1}};
      rt_beat_link <= 1'b1;
      rt_beat_seq  <= {AZD_SEQ_W{1'b0}};
    end else if (map_tx_adv) begin
      if (rt_send_new) begin
        rt_beat_data <= pk_beat_data;
        rt_beat_ctrl <= pk_beat_ctrl;
        rt_beat_link <= 1'b0;
        rt_beat_seq  <= rt_ns;
      end else if (rt_send_replay) begin
        rt_beat_data <= rt_fifo_data0;
        rt_beat_ctrl <= rt_fifo_ctrl0;
        rt_beat_link <= 1'b0;
        rt_beat_seq  <= rt_rp;
      end else begin
        rt_beat_data <= {AZD_BEAT_WORDS{rt_link_word}};
        rt_beat_ctrl <= {AZD_BEAT_WORDS{1'b1}};
        rt_beat_link <= 1'b1;
        rt_beat_seq  <= rt_link_word_seq;
      end
    end
  end

  assign rt_attempts = (rt_tx_attempts > rr_attempts) ? rt_tx_attempts : rr_attempts;

endmodule
