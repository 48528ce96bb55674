module azd_msg_rxbuf_chk #(
    parameter int DEPTH = 512,
    parameter int XOFF  = 212
) (
    input logic clk,
    input logic rst_n,
    input logic cw_valid,
    input logic [2:0] cw_seg_v,
    input logic [20:0] cw_seg_ch,
    input logic [14:0] cw_seg_n,
    input logic [13:0] words,
    input logic [13:0] ram_words,
    input logic fetch_pending,
    input logic [1:0] queued,
    input logic push,
    input logic flush,
    input logic rd_valid,
    input logic [63:0] rd_data,
    input logic rd_pop
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int message_words();
    int count = 0;
    for (int k = 0; k < 3; k++)
    if (cw_valid && cw_seg_v[k] && cw_seg_ch[k*7+:7] == 7'd66) count += int'(cw_seg_n[k*5+:5]);
    return count;
  endfunction

  // a beat carries at most one message
  a_one_per_beat :
  assert property (message_words() <= 1)
  else $error("beat carries %0d doorbell words", message_words());

  // occupancy
  a_no_overflow :
  assert property (words <= DEPTH)
  else $error("doorbell buffer holds %0d words of %0d", words, DEPTH);

  a_room_kept :
  assert property (push |-> words < DEPTH);

  a_words_split :
  assert property (words == ram_words + 14'(fetch_pending) + 14'(queued));

  a_queue_bound :
  assert property (queued <= 2);

  // read handshake
  a_pop_valid :
  assert property (rd_pop |-> rd_valid);

  a_head_hold :
  assert property (rd_valid && !rd_pop && !flush |=> rd_valid && $stable(rd_data));

  c_queue_full :
  cover property (queued == 2 && !rd_pop);

  c_reach_xoff :
  cover property (words >= XOFF);

endmodule

bind azd_msg_rxbuf azd_msg_rxbuf_chk #(
    .DEPTH(DEPTH),
    .XOFF (AZD_MSG_XOFF)
) u_msg_rxbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cw_valid(cw_valid),
    .cw_seg_v(cw_seg_v),
    .cw_seg_ch(cw_seg_ch),
    .cw_seg_n(cw_seg_n),
    .words(mb_words),
    .ram_words(mb_ram_words),
    .fetch_pending(mb_fe_q),
    .queued(oq_cnt_q),
    .push(wr_push),
    .flush(mb_flush),
    .rd_valid(mb_rd_valid),
    .rd_data(mb_rd_data),
    .rd_pop(mb_rd_pop)
);
