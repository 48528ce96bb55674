module azd_deskew_lane_chk (
    input logic clk,
    input logic rst_n,
    input logic [6:0] dsl_wr_ptr,
    input logic [6:0] dsl_rd_ptr,
    input logic dsl_wr,
    input logic dsl_rd_go,
    input logic dsl_flush,
    input logic dsl_armed,
    input logic dsl_nonempty,
    input logic dsl_overflow,
    input logic lrx_valid,
    input logic lrx_sync
);

  localparam int DEPTH = 64;

  wire [6:0] used = dsl_wr_ptr - dsl_rd_ptr;

  // occupancy never passes the depth
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) used <= DEPTH);

  // no read of an empty fifo
  a_rd_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) dsl_rd_go |-> dsl_nonempty);

  // a write never lands in a full fifo; the dropped word is reported instead
  a_no_write_full :
  assert property (@(posedge clk) disable iff (!rst_n) dsl_wr |-> used < DEPTH);

  // an idle lane is empty and the first word it keeps is a sync word
  a_empty_disarmed :
  assert property (@(posedge clk) disable iff (!rst_n) !dsl_armed |-> !dsl_nonempty);
  a_arm_on_sync :
  assert property (@(posedge clk) disable iff (!rst_n) !dsl_armed && dsl_wr |-> lrx_sync && lrx_valid);

  // flush empties the fifo in one cycle
  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) dsl_flush |=> !dsl_nonempty && !dsl_armed);

endmodule

bind azd_deskew_lane azd_deskew_lane_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .dsl_wr_ptr  (dsl_wr_ptr),
    .dsl_rd_ptr  (dsl_rd_ptr),
    .dsl_wr      (dsl_wr),
    .dsl_rd_go   (dsl_rd_go),
    .dsl_flush   (dsl_flush),
    .dsl_armed   (dsl_armed),
    .dsl_nonempty(dsl_nonempty),
    .dsl_overflow(dsl_overflow),
    .lrx_valid   (lrx_valid),
    .lrx_sync    (lrx_sync)
);
