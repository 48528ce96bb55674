module azd_lane_map_tx_chk #(
    parameter int LANES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic ltx_take_nxt,
    input logic ltx_mf_start_nxt,
    input logic map_tx_adv,
    input logic map_row_nxt,
    input logic map_cur_map8,
    input logic [LANES-1:0] map_cur_active
);

  // the beat advances only in a take cycle
  a_adv_on_take :
  assert property (@(posedge clk) disable iff (!rst_n) map_tx_adv |-> $past(ltx_take_nxt));

  // a metaframe holds a whole number of beats
  a_mf_at_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ltx_take_nxt && ltx_mf_start_nxt |-> !map_row_nxt);

  // the map changes only at a metaframe start
  a_switch_at_mf :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      map_cur_active
  ) || !$stable(
      map_cur_map8
  ) |-> $past(
      ltx_take_nxt && ltx_mf_start_nxt
  ));

  // the map in use is a whole map
  a_map_size :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      map_cur_active
  ) == (map_cur_map8 ? 8 : LANES));

  // the 16-lane map advances on every take, the 8-lane map on every second
  a_map16_adv :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltx_take_nxt && !map_row_nxt && !map_cur_map8 && !ltx_mf_start_nxt |=> map_tx_adv);
  a_map8_pair :
  assert property (@(posedge clk) disable iff (!rst_n) map_cur_map8 && ltx_take_nxt && map_row_nxt |=> map_tx_adv);

endmodule

bind azd_lane_map_tx azd_lane_map_tx_chk #(
    .LANES(LANES)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ltx_take_nxt    (ltx_take_nxt),
    .ltx_mf_start_nxt(ltx_mf_start_nxt),
    .map_tx_adv      (map_tx_adv),
    .map_row_nxt     (map_row_nxt),
    .map_cur_map8    (map_cur_map8),
    .map_cur_active  (map_cur_active)
);
