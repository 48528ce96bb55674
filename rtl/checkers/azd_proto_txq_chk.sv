module azd_proto_txq_chk #(
    parameter int CAP = 128,
    parameter int CNT_W = 8,
    parameter int RECS = 8,
    parameter int RECN_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic wr_ready,
    input logic [4:0] wr_words,
    input logic wr_last,
    input logic take_valid,
    input logic take_last,
    input logic [11:0] take_bytes,
    input logic [11:0] rec_bytes,
    input logic rec_end,
    input logic rd_valid,
    input logic [4:0] rd_words,
    input logic [CNT_W-1:0] used,
    input logic [RECN_W-1:0] alloc
);

  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  a_no_ready_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !wr_ready);

  default disable iff (!rst_n || !reset_seen);

  // a write is whole words, 1 to 16 of them
  a_write_words :
  assert property (wr_valid |-> wr_words >= 5'd1 && wr_words <= 5'd16);

  // ready promises room for a full write
  a_ready_room :
  assert property (wr_ready |-> used <= CNT_W'(CAP - 16));
  a_no_overflow :
  assert property (used <= CNT_W'(CAP));
  a_records :
  assert property (alloc <= RECN_W'(RECS));

  // the scheduler takes only what the head record shows, and reads only what is held
  a_take_within_record :
  assert property (take_valid |-> take_bytes <= rec_bytes && take_bytes != 12'd0);
  a_take_last_at_end :
  assert property (take_valid && take_last |-> rec_end && take_bytes == rec_bytes);
  a_read_within_used :
  assert property (rd_valid |-> CNT_W'(rd_words) <= used && rd_words != 5'd0);

  // the write that ends a packet is seen within the ready window
  c_packet_end :
  cover property (wr_valid && wr_ready && wr_last);

endmodule

bind azd_proto_txq azd_proto_txq_chk #(
    .CAP(CAP),
    .CNT_W(CNT_W),
    .RECS(RECS),
    .RECN_W(RECN_W)
) u_proto_txq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(pq_wr_valid),
    .wr_ready(pq_wr_ready),
    .wr_words(pq_wr_words),
    .wr_last(pq_wr_last),
    .take_valid(sch_take_valid),
    .take_last(sch_take_last),
    .take_bytes(sch_take_bytes),
    .rec_bytes(pq_rec_bytes),
    .rec_end(pq_rec_end),
    .rd_valid(sch_rd_valid),
    .rd_words(sch_rd_words),
    .used(pq_used_q),
    .alloc(pq_alloc_q)
);
