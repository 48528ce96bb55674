module azd_commit_room_fv (
    clk,
    rr_valid,
    rr_data,
    rr_ctrl,
    rr_good,
    rr_bad,
    rr_seq,
    rr_first,
    rr_resume,
    rr_abort,
    lm_peer_reset,
    lm_link_up,
    rs_room,
    pb_room
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer SLOTS = 3;
  localparam integer N_W = AZD_POS_W + 1;

  input logic clk;
  input logic rr_valid;
  input logic [AZD_BEAT_W-1:0] rr_data;
  input logic [AZD_BEAT_WORDS-1:0] rr_ctrl;
  input logic [AZD_BEAT_WORDS-1:0] rr_good;
  input logic [AZD_BEAT_WORDS-1:0] rr_bad;
  input logic [AZD_SEQ_W-1:0] rr_seq;
  input logic [AZD_POS_W-1:0] rr_first;
  input logic rr_resume;
  input logic rr_abort;
  input logic lm_peer_reset;
  input logic lm_link_up;
  input logic [AZD_SLICES-1:0] rs_room;
  input logic [1:0] pb_room;

  logic init_q = 1'b1;
  logic rst_n;
  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic cw_valid;
  logic [AZD_BEAT_W-1:0] cw_data;
  logic [SLOTS-1:0] cw_seg_v;
  logic [SLOTS*AZD_CH_W-1:0] cw_seg_ch;
  logic [SLOTS*AZD_POS_W-1:0] cw_seg_lo;
  logic [SLOTS*N_W-1:0] cw_seg_n;
  logic [SLOTS-1:0] cw_seg_first;
  logic [SLOTS-1:0] cw_seg_sop;
  logic [SLOTS-1:0] cw_seg_last;
  logic [SLOTS-1:0] cw_seg_eop;
  logic [SLOTS*3-1:0] cw_seg_bytes;
  logic [SLOTS-1:0] cw_seg_err;
  logic cw_abort;
  logic [AZD_SEQ_W-1:0] cm_commit_seq;
  logic [AZD_POS_W-1:0] cm_commit_pos;
  logic cm_rollback;
  logic cm_guard;
  logic cm_ev_place;

  azd_rx_commit #(
      .BUILD(AZD_BUILD_D2D)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .rr_valid(rr_valid),
      .rr_data(rr_data),
      .rr_ctrl(rr_ctrl),
      .rr_good(rr_good),
      .rr_bad(rr_bad),
      .rr_seq(rr_seq),
      .rr_first(rr_first),
      .rr_resume(rr_resume),
      .rr_abort(rr_abort),
      .lm_peer_reset(lm_peer_reset),
      .lm_link_up(lm_link_up),
      .rs_room(rs_room),
      .pb_room(pb_room),
      .cw_valid(cw_valid),
      .cw_data(cw_data),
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
      .cm_guard(cm_guard),
      .cm_ev_place(cm_ev_place)
  );

  // room of each slice pool as seen in the previous cycle
  logic [AZD_SLICES-1:0] room_q;
  always @(posedge clk) room_q <= rs_room;

  // the commit guard: a slice pool without room never receives words
  for (genvar k = 0; k < SLOTS; k++) begin : g_room
    always @(posedge clk) begin
      if (rst_n && cw_seg_v[k] && cw_seg_n[N_W*k+:N_W] != 0 && !cw_seg_ch[AZD_CH_W*k+AZD_CH_W-1])
        a_room : assert (room_q[cw_seg_ch[AZD_CH_W*k]]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) a_guard_rollback : assert (!cm_guard || cm_rollback);
  end

  // words reach each slice, and the guard acts
  always @(posedge clk) begin
    if (rst_n) begin
      c_slice0 : cover (cw_seg_v[0] && cw_seg_n[N_W-1:0] != 0 && cw_seg_ch[AZD_CH_W-1:0] == 7'd2);
      c_slice1 :
      cover (cw_seg_v[1] && cw_seg_n[2*N_W-1:N_W] != 0 && cw_seg_ch[2*AZD_CH_W-1:AZD_CH_W] == 7'd5);
      c_guard : cover (cm_guard);
    end
  end

endmodule
