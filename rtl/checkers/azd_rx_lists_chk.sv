module azd_rx_lists_chk (
    input logic clk,
    input logic rst_n,
    input logic e1_v,
    input logic e1_cnt_nz,
    input logic [4:0] e1_ch,
    input logic [4:0] e2_ch,
    input logic e2_v,
    input logic e2_close,
    input logic bf_pop,
    input logic bf_v,
    input logic [2:0] bf_cnt,
    input logic [2:0] link_we,
    input logic [32:0] pred_eq,
    input logic e1_close,
    input logic [31:0] cp_take
);

  localparam int BfDepth = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // list integrity
  a_pop_nonempty :
  assert property (e1_v |-> e1_cnt_nz);

  // back-to-back pops of one channel follow a burst, never a close job
  a_back_to_back :
  assert property (e1_v && e2_v && (e1_ch == e2_ch) |-> !e2_close && !e1_close);

  a_pending_clears :
  assert property (e1_v |=> e2_v);

  a_links_distinct :
  assert property (pred_eq == '0);

  // burst queue
  a_queue_bound :
  assert property (bf_cnt <= BfDepth);

  a_pop_valid :
  assert property (bf_pop |-> bf_v);

  c_two_links :
  cover property ($countones(link_we) >= 2);
  c_close_job :
  cover property (e1_close);
  c_close_taken :
  cover property (cp_take != '0);
  c_back_to_back :
  cover property (e1_v && e2_v && (e1_ch == e2_ch));

endmodule

bind azd_rx_lists azd_rx_lists_chk u_rx_lists_chk (
    .clk(clk),
    .rst_n(rst_n),
    .e1_v(ls_e1_v),
    .e1_cnt_nz((ls_cnt[ls_e1_ch] != 0) || ls_cpend[ls_e1_ch]),
    .e1_ch(ls_e1_ch),
    .e2_ch(ls_e2_ch),
    .e2_v(ls_e2_v),
    .e2_close(ls_e2_close),
    .bf_pop(bf_pop),
    .bf_v(bf_v),
    .bf_cnt(ls_bf_cnt),
    .link_we(ls_link_we),
    .pred_eq({
      30'd0,
      ls_link_we[0] && ls_link_we[1] && (ls_pred[10:0] == ls_pred[21:11]),
      ls_link_we[0] && ls_link_we[2] && (ls_pred[10:0] == ls_pred[32:22]),
      ls_link_we[1] && ls_link_we[2] && (ls_pred[21:11] == ls_pred[32:22])
    }),
    .e1_close(ls_e1_close),
    .cp_take(ls_cp_take)
);
