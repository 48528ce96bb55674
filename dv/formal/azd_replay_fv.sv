`ifndef AZD_PROGRESS_BOUND
`define AZD_PROGRESS_BOUND 250
`endif

module azd_replay_fv (
    input logic clk,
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
    input logic freeze_in
);

  logic init_q = 1'b1;
  logic rst_n;
  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic calm_q;
  logic [1:0] dlv1_q;
  logic [1:0] dlv2_q;
  logic order_err_q;
  logic resume_err_q;
  logic beat_err_q;
  logic link_err_q;
  logic t1_sent_q;
  logic t2_sent_q;
  logic [7:0] wait1_q;
  logic retrain_seen_q;

  // the shortest commit latency lets the depth hold the most recovery
  azd_replay_env #(
      .CM_LAT(1)
  ) u_env (
      `include "azd_replay_env_ports.svh"
  );

`ifndef AZD_HALTS
  always @(posedge clk) begin
    assume (!retrain_in);
    assume (!freeze_in);
  end
`endif

`ifdef AZD_PROGRESS
  // a link that never loses, with the retry timeout above the round trip and the
  // acknowledge timeout off
  always @(posedge clk) begin
    assume (calm_in);
    assume (retry_timeout_in >= 6'd24);
    assume (ack_timeout_in == 7'd0);
  end
`endif

  azd_replay_chk #(
      .PROGRESS_BOUND(`AZD_PROGRESS_BOUND)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .dlv1_q(dlv1_q),
      .dlv2_q(dlv2_q),
      .order_err_q(order_err_q),
      .resume_err_q(resume_err_q),
      .beat_err_q(beat_err_q),
      .link_err_q(link_err_q),
      .wait1_q(wait1_q),
      .retrain_seen_q(retrain_seen_q)
  );

  // the tracked words travel through a rollback and a replay, and the first one also
  // through a rollback after a retrain or a freeze that began while it was in flight
  logic replay_seen_q;
  logic roll_seen_q;
  logic retrain_mid_q;
  logic freeze_mid_q;
  logic retrain_roll_q;
  logic freeze_roll_q;
  always @(posedge clk) begin
    if (!rst_n) begin
      replay_seen_q <= 1'b0;
      roll_seen_q <= 1'b0;
      retrain_mid_q <= 1'b0;
      freeze_mid_q <= 1'b0;
      retrain_roll_q <= 1'b0;
      freeze_roll_q <= 1'b0;
    end else begin
      if (u_env.rt_ev_replay) replay_seen_q <= 1'b1;
      if (u_env.cm_rollback) roll_seen_q <= 1'b1;
      if (t1_sent_q && dlv1_q == 2'd0 && !u_env.link_up_q) retrain_mid_q <= 1'b1;
      if (t1_sent_q && dlv1_q == 2'd0 && u_env.freeze_q) freeze_mid_q <= 1'b1;
      if (retrain_mid_q && dlv1_q == 2'd0 && u_env.cm_rollback) retrain_roll_q <= 1'b1;
      if (freeze_mid_q && dlv1_q == 2'd0 && u_env.cm_rollback) freeze_roll_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_one : cover (dlv1_q == 2'd1);
      c_two : cover (dlv2_q == 2'd1);
      c_replay : cover (replay_seen_q);
      c_two_replayed : cover (dlv2_q == 2'd1 && replay_seen_q && roll_seen_q);
`ifdef AZD_HALTS
      c_one_retrain : cover (dlv1_q == 2'd1 && retrain_roll_q);
      c_one_freeze : cover (dlv1_q == 2'd1 && freeze_roll_q);
`endif
    end
  end

endmodule
