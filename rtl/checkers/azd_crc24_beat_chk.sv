module azd_crc24_beat_chk (
    input logic clk,
    input logic rst_n,
    input logic crc_adv,
    input logic crc_in_valid,
    input logic [15:0] crc_in_ctrl,
    input logic [15:0] crc_in_seg,
    input logic [15:0] crc_in_link,
    input logic [15:0] crc_in_replay,
    input logic crc_out_valid,
    input logic [1023:0] crc_out_data
);

  // crc points of a valid beat are control words of one kind, and only link words restart on replay
  a_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_in_valid |-> ((crc_in_seg | crc_in_link) & ~crc_in_ctrl) == 16'h0 && (crc_in_seg & crc_in_link) == 16'h0 &&
      (crc_in_replay & ~crc_in_link) == 16'h0);
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !crc_adv |=> $stable(
      crc_out_valid
  ) && (!crc_out_valid || $stable(
      crc_out_data
  )));

endmodule

bind azd_crc24_beat azd_crc24_beat_chk u_crc24_beat_chk (
    .clk(clk),
    .rst_n(rst_n),
    .crc_adv(crc_adv),
    .crc_in_valid(crc_in_valid),
    .crc_in_ctrl(crc_in_ctrl),
    .crc_in_seg(crc_in_seg),
    .crc_in_link(crc_in_link),
    .crc_in_replay(crc_in_replay),
    .crc_out_valid(crc_out_valid),
    .crc_out_data(crc_out_data)
);
