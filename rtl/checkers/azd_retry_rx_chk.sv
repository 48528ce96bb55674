module azd_retry_rx_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] rr_state,
    input logic rr_halt,
    input logic rr_valid,
    input logic [7:0] rr_seq,
    input logic [3:0] rr_first,
    input logic rr_resume,
    input logic rr_abort,
    input logic [7:0] cm_commit_seq,
    input logic [3:0] cm_commit_pos,
    input logic cm_rollback,
    input logic cm_guard,
    input logic rr_req_valid,
    input logic rr_req_sync,
    input logic rr_retrain,
    input logic [3:0] rr_attempts,
    input logic rr_ev_seq_gap,
    input logic [7:0] rr_exp,
    input logic [7:0] rr_count
);

  localparam logic [1:0] ST_LIVE = 2'd0;

  // forwarded beats are consecutive from the resumed one
  logic [7:0] last_seq;
  logic live_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq  <= '0;
      live_seen <= 1'b0;
    end else if (rr_valid) begin
      last_seq  <= rr_seq;
      live_seen <= 1'b1;
    end
  end

  a_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) rr_valid && !rr_resume |->
      live_seen && rr_seq == 8'(last_seq + 1));
  a_first_resumes :
  assert property (@(posedge clk) disable iff (!rst_n) rr_valid && !live_seen |-> rr_resume);
  a_skip_only_on_resume :
  assert property (@(posedge clk) disable iff (!rst_n) rr_valid && !rr_resume |-> rr_first == 0);

  // a resume starts exactly at the stopped commit point
  a_resume_point :
  assert property (@(posedge clk) disable iff (!rst_n) rr_resume |->
      rr_valid && rr_seq == cm_commit_seq && rr_first == cm_commit_pos);
  a_abort_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rr_abort |-> !rr_valid);

  // nothing is forwarded and nothing asked for while the link is down or frozen
  a_halt_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rr_halt |=> !rr_valid && !rr_req_valid &&
      !rr_retrain);
  a_forward_live :
  assert property (@(posedge clk) disable iff (!rst_n) rr_valid && !rr_resume |-> $past(
      rr_state == ST_LIVE
  ));
  a_request_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) rr_req_valid |-> rr_state != ST_LIVE);

  // the running count and the forwarding count agree whenever beats are forwarded
  a_count_live :
  assert property (@(posedge clk) disable iff (!rst_n) rr_state == ST_LIVE |-> rr_count == rr_exp);

  // a request that answers a refusal of the commit guard is no failed attempt
  logic guard_due;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) guard_due <= 1'b0;
    else if (cm_rollback && rr_state == ST_LIVE) guard_due <= cm_guard;
    else if (rr_req_valid) guard_due <= 1'b0;
  end
  a_guard_not_attempt :
  assert property (@(posedge clk) disable iff (!rst_n) rr_req_valid && guard_due |->
      rr_attempts <= $past(
      rr_attempts
  ) && !rr_retrain);

  c_resume_mid :
  cover property (@(posedge clk) disable iff (!rst_n) rr_resume && rr_first != 0);
  c_rollback_settle :
  cover property (@(posedge clk) disable iff (!rst_n) cm_rollback && rr_state == 2'd1);
  c_seq_gap :
  cover property (@(posedge clk) disable iff (!rst_n) rr_ev_seq_gap);
  c_guard_request :
  cover property (@(posedge clk) disable iff (!rst_n) rr_req_valid && !rr_req_sync && guard_due);

endmodule

bind azd_retry_rx azd_retry_rx_chk u_retry_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rr_state(rr_state),
    .rr_halt(rr_halt),
    .rr_valid(rr_valid),
    .rr_seq(rr_seq),
    .rr_first(rr_first),
    .rr_resume(rr_resume),
    .rr_abort(rr_abort),
    .cm_commit_seq(cm_commit_seq),
    .cm_commit_pos(cm_commit_pos),
    .cm_rollback(cm_rollback),
    .cm_guard(cm_guard),
    .rr_req_valid(rr_req_valid),
    .rr_req_sync(rr_req_sync),
    .rr_retrain(rr_retrain),
    .rr_attempts(rr_attempts),
    .rr_ev_seq_gap(rr_ev_seq_gap),
    .rr_exp(rr_exp),
    .rr_count(rr_count)
);
