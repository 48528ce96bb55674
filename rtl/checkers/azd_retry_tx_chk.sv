module azd_retry_tx_chk (
    input logic clk,
    input logic rst_n,
    input logic map_tx_adv,
    input logic rt_pk_hold,
    input logic [2:0] rt_plan,
    input logic [1023:0] rt_beat_data,
    input logic [15:0] rt_beat_ctrl,
    input logic rt_beat_link,
    input logic [7:0] rt_beat_seq,
    input logic [7:0] rt_ns,
    input logic [7:0] rt_ack,
    input logic [7:0] rt_limit,
    input logic rt_start_pend,
    input logic rt_replay,
    input logic [7:0] rt_rp,
    input logic rt_send_new,
    input logic rt_send_replay,
    input logic rt_rd_issue,
    input logic rt_rd_v,
    input logic rt_restart,
    input logic [1:0] rt_fifo_cnt,
    input logic lm_retry_freeze,
    input logic rt_timer_hit,
    input logic rt_ev_replay
);

  localparam logic [2:0] PLAN_NEW = 3'd3;

  // the packer hold is the registered plan
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rt_pk_hold == (rt_plan != PLAN_NEW));

  // window and replay exclusion. A slot is planned a cycle ahead with the limit of that cycle,
  // and clearing LINK_EN can change the limit in between. The count of beats outstanding only
  // falls after the newest beat, so the limit that beat was planned with bounds it.
  logic [7:0] limit_planned;
  logic [7:0] limit_newest;
  always_ff @(posedge clk) limit_planned <= rt_limit;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) limit_newest <= 8'd0;
    else if (rt_send_new) limit_newest <= limit_planned;

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) rt_send_new |-> 8'(rt_ns - rt_ack) < limit_planned);
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) 8'(rt_ns - rt_ack) <= limit_newest);
  a_new_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rt_send_new |-> !rt_start_pend && !rt_replay);
  a_replay_range :
  assert property (@(posedge clk) disable iff (!rst_n) rt_replay |-> rt_rp != rt_ns);

  // one-port replay buffer and read-ahead queue
  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(rt_send_new && rt_rd_issue));
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rt_fifo_cnt <= 2'd2);
  a_queue_fill :
  assert property (@(posedge clk) disable iff (!rst_n) rt_fifo_cnt + rt_rd_v - rt_send_replay <= 2);
  a_replay_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rt_send_replay |-> rt_fifo_cnt != 2'd0);

  // the output beat moves only on the beat enable
  a_hold_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !map_tx_adv |=> $stable(
      rt_beat_data
  ) && $stable(
      rt_beat_ctrl
  ) && $stable(
      rt_beat_link
  ) && $stable(
      rt_beat_seq
  ));
  a_link_mask :
  assert property (@(posedge clk) disable iff (!rst_n) rt_beat_link |-> rt_beat_ctrl == 16'hFFFF);

  // a degrade is never overtaken by a retrain
  a_no_timeout_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) rt_timer_hit |-> !lm_retry_freeze);

  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) rt_ev_replay);
  c_restart_mid :
  cover property (@(posedge clk) disable iff (!rst_n) rt_restart && rt_rd_v);
  c_full_queue :
  cover property (@(posedge clk) disable iff (!rst_n) rt_fifo_cnt == 2'd2);

endmodule

bind azd_retry_tx azd_retry_tx_chk u_retry_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .map_tx_adv(map_tx_adv),
    .rt_pk_hold(rt_pk_hold),
    .rt_plan(rt_plan),
    .rt_beat_data(rt_beat_data),
    .rt_beat_ctrl(rt_beat_ctrl),
    .rt_beat_link(rt_beat_link),
    .rt_beat_seq(rt_beat_seq),
    .rt_ns(rt_ns),
    .rt_ack(rt_ack),
    .rt_limit(rt_limit),
    .rt_start_pend(rt_start_pend),
    .rt_replay(rt_replay),
    .rt_rp(rt_rp),
    .rt_send_new(rt_send_new),
    .rt_send_replay(rt_send_replay),
    .rt_rd_issue(rt_rd_issue),
    .rt_rd_v(rt_rd_v),
    .rt_restart(rt_restart),
    .rt_fifo_cnt(rt_fifo_cnt),
    .lm_retry_freeze(lm_retry_freeze),
    .rt_timer_hit(rt_timer_hit),
    .rt_ev_replay(rt_ev_replay)
);
