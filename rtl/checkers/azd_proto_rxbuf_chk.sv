module azd_proto_rxbuf_chk #(
    parameter int CHANNEL = 64,
    parameter int ROWS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [13:0] words,
    input logic [13:0] ready_words,
    input logic [4:0] pre_words,
    input logic [4:0] avail,
    input logic [4:0] pop,
    input logic undecided,
    input logic flush,
    input logic [4:0] written
);

  localparam int Capacity = ROWS * 16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // occupancy
  a_no_overflow :
  assert property (words <= Capacity)
  else $error("channel %0d buffer holds %0d words of %0d", CHANNEL, words, Capacity);

  a_room_kept :
  assert property (!flush |-> words + written <= Capacity);

  // every word held is at exactly one stage
  a_words_split :
  assert property (words == ready_words + pre_words + avail + undecided);

  // read side
  a_avail_bound :
  assert property (avail <= 16 && pre_words <= 16);

  a_pop_avail :
  assert property (pop <= avail);

  c_full_head :
  cover property (avail == 16 && pop == 16);

  c_late_end :
  cover property (undecided && written == 0 && !flush ##1 !undecided);

endmodule

bind azd_proto_rxbuf azd_proto_rxbuf_chk #(
    .CHANNEL(CHANNEL),
    .ROWS(ROWS)
) u_proto_rxbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .words(pb_words),
    .ready_words(pb_ready_words),
    .pre_words(pb_pre_words),
    .avail(pb_rd_avail),
    .pop(pb_rd_pop),
    .undecided(pb_undecided),
    .flush(pb_flush),
    .written(wr_words)
);
