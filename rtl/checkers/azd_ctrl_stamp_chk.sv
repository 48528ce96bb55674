module azd_ctrl_stamp_chk (
    input logic clk,
    input logic rst_n,
    input logic map_tx_adv,
    input logic [1023:0] st_beat_data,
    input logic [15:0] st_beat_ctrl
);

  // the beat bus moves only on an advance
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !map_tx_adv |=> $stable(
      st_beat_data
  ) && $stable(
      st_beat_ctrl
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(st_beat_ctrl));

endmodule

bind azd_ctrl_stamp azd_ctrl_stamp_chk u_ctrl_stamp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .map_tx_adv(map_tx_adv),
    .st_beat_data(st_beat_data),
    .st_beat_ctrl(st_beat_ctrl)
);
