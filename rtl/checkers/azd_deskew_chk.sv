module azd_deskew_chk #(
    parameter int LANES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] dsk_cur_active,
    input logic dsk_cur_map8,
    input logic [LANES-1:0] dsk_armed,
    input logic [LANES-1:0] dsk_nonempty,
    input logic [LANES-1:0] dsk_overflow,
    input logic [LANES-1:0] dsk_lane_rd,
    input logic [LANES-1:0] dsk_rd_sync,
    input logic dsk_row_v_s1,
    input logic dsk_phase,
    input logic dsk_aligned,
    input logic dsk_valid,
    input logic dsk_ev_align_loss,
    input logic dsk_flush_all,
    input logic dsk_hunt_fail
);

  wire sync_any = |(dsk_rd_sync & dsk_cur_active);
  wire sync_all = &(dsk_rd_sync | ~dsk_cur_active);

  // the active set is a whole map
  a_map_size :
  assert property (@(posedge clk) disable iff (!rst_n) dsk_aligned |-> $countones(
      dsk_cur_active
  ) == (dsk_cur_map8 ? 8 : LANES));

  // alignment starts with every active lane holding its sync at the head
  a_align_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      dsk_aligned
  ) |-> &(dsk_armed | ~dsk_cur_active) && &(dsk_nonempty | ~dsk_cur_active));

  // the first row read after alignment is a sync row
  logic first_row;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_row <= 1'b0;
    else if (dsk_row_v_s1 || !dsk_aligned) first_row <= 1'b0;
    else if ($rose(dsk_aligned)) first_row <= 1'b1;
  end
  a_first_row_sync :
  assert property (@(posedge clk) disable iff (!rst_n) first_row && dsk_row_v_s1 |-> sync_all);

  // rows are read on every active lane together
  a_row_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      |dsk_lane_rd |-> dsk_aligned && (dsk_lane_rd == dsk_cur_active));

  // rows leave the fifos only while aligned
  a_row_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) dsk_row_v_s1 |-> $past(
      dsk_aligned && !dsk_flush_all
  ));

  // a partial sync row or an overflow on an active lane is an alignment loss
  a_mismatch_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsk_aligned && dsk_row_v_s1 && sync_any && !sync_all |=> dsk_ev_align_loss && !dsk_aligned);
  a_overflow_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsk_aligned && |(dsk_overflow & dsk_cur_active) |=> dsk_ev_align_loss && !dsk_aligned);

  // an 8-lane row pair never straddles a sync row
  a_sync_at_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsk_aligned && dsk_row_v_s1 && sync_all && dsk_cur_map8 && dsk_phase |=> dsk_ev_align_loss);

  // events and beats only around alignment
  a_loss_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dsk_ev_align_loss |-> !dsk_aligned && ($past(
      dsk_aligned
  ) || $past(
      dsk_hunt_fail
  )));
  a_valid_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) dsk_valid |-> $past(dsk_aligned));

  c_loss :
  cover property (@(posedge clk) disable iff (!rst_n) dsk_ev_align_loss);
  c_map8_aligned :
  cover property (@(posedge clk) disable iff (!rst_n) dsk_aligned && dsk_cur_map8 && dsk_valid);

endmodule

bind azd_deskew azd_deskew_chk #(
    .LANES(LANES)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dsk_cur_active   (dsk_cur_active),
    .dsk_cur_map8     (dsk_cur_map8),
    .dsk_armed        (dsk_armed),
    .dsk_nonempty     (dsk_nonempty),
    .dsk_overflow     (dsk_overflow),
    .dsk_lane_rd      (dsk_lane_rd),
    .dsk_rd_sync      (dsk_rd_sync),
    .dsk_row_v_s1     (dsk_row_v_s1),
    .dsk_phase        (dsk_phase),
    .dsk_aligned      (dsk_aligned),
    .dsk_valid        (dsk_valid),
    .dsk_ev_align_loss(dsk_ev_align_loss),
    .dsk_flush_all    (dsk_flush_all),
    .dsk_hunt_fail    (dsk_hunt_fail)
);
