module azd_rx_commit_chk #(
    parameter int BUILD = 0
) (
    input logic clk,
    input logic rst_n,
    input logic rr_valid,
    input logic [7:0] rr_seq,
    input logic [3:0] rr_first,
    input logic rr_resume,
    input logic lm_peer_reset,
    input logic [1:0] rs_room,
    input logic cw_valid,
    input logic [2:0] cw_seg_v,
    input logic [20:0] cw_seg_ch,
    input logic [11:0] cw_seg_lo,
    input logic [14:0] cw_seg_n,
    input logic [2:0] cw_seg_first,
    input logic [2:0] cw_seg_sop,
    input logic [2:0] cw_seg_last,
    input logic [2:0] cw_seg_eop,
    input logic [8:0] cw_seg_bytes,
    input logic [2:0] cw_seg_err,
    input logic cw_abort,
    input logic [7:0] cm_commit_seq,
    input logic [3:0] cm_commit_pos,
    input logic cm_rollback,
    input logic cm_guard
);

  localparam bit C2C = (BUILD == 1);

  function automatic int seg_end(int k);
    return int'(cw_seg_lo[4*k+:4]) + int'(cw_seg_n[5*k+:5]);
  endfunction

  // segments lie in the beat, in stream order and apart
  for (genvar k = 0; k < 3; k++) begin : g_seg
    a_inside :
    assert property (@(posedge clk) disable iff (!rst_n) cw_seg_v[k] |-> cw_valid && seg_end(
        k
    ) <= 16);
    a_flags :
    assert property (@(posedge clk) disable iff (!rst_n) cw_seg_v[k] |->
        (!cw_seg_sop[k] || cw_seg_first[k]) && (!cw_seg_eop[k] || cw_seg_last[k]) &&
        (!cw_seg_err[k] || cw_seg_eop[k]) && (cw_seg_bytes[3*k+:3] == 0 || cw_seg_eop[k]));
    a_something :
    assert property (@(posedge clk) disable iff (!rst_n) cw_seg_v[k] |->
        cw_seg_n[5*k+:5] != 0 || cw_seg_last[k]);
    for (genvar j = k + 1; j < 3; j++) begin : g_pair
      a_order :
      assert property (@(posedge clk) disable iff (!rst_n) cw_seg_v[k] && cw_seg_v[j] |-> seg_end(
          k
      ) <= int'(cw_seg_lo[4*j+:4]));
    end
  end

  // the commit point moves by one beat per emitted beat and stays on beat boundaries
  a_pos_zero :
  assert property (@(posedge clk) disable iff (!rst_n) cm_commit_pos == 4'd0);

  // peer reset: one abort with no beat, and the first beat of an epoch continues no burst
  a_peer_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lm_peer_reset |=> !lm_peer_reset);
  a_peer_abort :
  assert property (@(posedge clk) disable iff (!rst_n) lm_peer_reset |=> cw_abort && !cw_valid);

  logic fresh;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh <= 1'b1;
    else if (lm_peer_reset) fresh <= 1'b1;
    else if (cw_valid) fresh <= 1'b0;
  end
  a_peer_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) fresh && cw_valid |-> !cw_seg_v[0]);
  c_peer_open :
  cover property (@(posedge clk) disable iff (!rst_n) fresh && cw_valid && cw_seg_v[1]);

  if (!C2C) begin : g_replay
    a_abort_peer_only :
    assert property (@(posedge clk) disable iff (!rst_n) cw_abort |-> $past(lm_peer_reset));
    a_commit_step :
    assert property (@(posedge clk) disable iff (!rst_n) cm_commit_seq == $past(
        cm_commit_seq
    ) + (cw_valid ? 8'd1 : 8'd0));
    a_resume_point :
    assert property (@(posedge clk) disable iff (!rst_n) rr_valid && rr_resume |->
        rr_seq == cm_commit_seq && rr_first == cm_commit_pos);
    a_guard_is_rollback :
    assert property (@(posedge clk) disable iff (!rst_n) cm_guard |-> cm_rollback);

    // nothing is emitted after a rollback until a resumed beat has come in
    logic quiet;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) quiet <= 1'b0;
      else if (cm_rollback || lm_peer_reset) quiet <= 1'b1;
      else if (rr_valid && rr_resume) quiet <= 1'b0;
    end
    a_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !cw_valid);

    // a slice without room never receives words
    for (genvar k = 0; k < 3; k++) begin : g_room
      a_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          cw_seg_v[k] && cw_seg_n[5*k+:5] != 0 && cw_seg_ch[7*k+6] == 1'b0 |->
          (cw_seg_ch[7*k] ? $past(
          rs_room[1]
      ) : $past(
          rs_room[0]
      )));
    end
  end else begin : g_no_replay
    a_no_rollback :
    assert property (@(posedge clk) disable iff (!rst_n) !cm_rollback);
  end

endmodule

bind azd_rx_commit azd_rx_commit_chk #(
    .BUILD(BUILD)
) u_rx_commit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rr_valid(rr_valid),
    .rr_seq(rr_seq),
    .rr_first(rr_first),
    .rr_resume(rr_resume),
    .lm_peer_reset(lm_peer_reset),
    .rs_room(rs_room),
    .cw_valid(cw_valid),
    .cw_seg_v(cw_seg_v),
    .cw_seg_ch(cw_seg_ch),
    .cw_seg_lo(cw_seg_lo),
    .cw_seg_n(cw_seg_n),
    .cw_seg_first(cw_seg_first),
    .cw_seg_sop(cw_seg_sop),
    .cw_seg_last(cw_seg_last),
    .cw_seg_eop(cw_seg_eop),
    .cw_seg_bytes(cw_seg_bytes),
    .cw_seg_err(cw_seg_err),
    .cw_abort(cw_abort),
    .cm_commit_seq(cm_commit_seq),
    .cm_commit_pos(cm_commit_pos),
    .cm_rollback(cm_rollback),
    .cm_guard(cm_guard)
);
