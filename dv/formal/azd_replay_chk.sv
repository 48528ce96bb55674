module azd_replay_chk #(
    parameter integer PROGRESS_BOUND = 250
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] dlv1_q,
    input logic [1:0] dlv2_q,
    input logic order_err_q,
    input logic resume_err_q,
    input logic beat_err_q,
    input logic link_err_q,
    input logic [7:0] wait1_q,
    input logic retrain_seen_q
);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_once_one : assert (dlv1_q <= 2'd1);
      a_once_two : assert (dlv2_q <= 2'd1);
      a_order : assert (!order_err_q);
      a_resume_point : assert (!resume_err_q);
      a_consecutive : assert (!beat_err_q);
      a_no_link_word : assert (!link_err_q);
`ifdef AZD_PROGRESS
      a_progress : assert (retrain_seen_q || wait1_q < PROGRESS_BOUND);
`endif
    end
  end
`else
  // every sent word is committed once and in order
  a_once_one :
  assert property (@(posedge clk) disable iff (!rst_n) dlv1_q <= 2'd1);
  a_once_two :
  assert property (@(posedge clk) disable iff (!rst_n) dlv2_q <= 2'd1);
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_err_q);

  // the commit stage sees consecutive beats from a resume at its commit point
  a_resume_point :
  assert property (@(posedge clk) disable iff (!rst_n) !resume_err_q);
  a_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_err_q);
  a_no_link_word :
  assert property (@(posedge clk) disable iff (!rst_n) !link_err_q);

  // progress once the link stops losing
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !retrain_seen_q |->
      wait1_q < PROGRESS_BOUND);
`endif

endmodule
