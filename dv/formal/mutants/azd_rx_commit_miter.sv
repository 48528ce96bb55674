module azd_rx_commit_miter (
    clk,
    rst_n,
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
    pb_room,
    rs_room
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  parameter integer BUILD = AZD_BUILD_D2D;

  // entry layout of the commit stage: three segment records, tail bits, slice use, abort,
  // sequence, burst state (open, channel, SOP, started, drop, epoch) and the C2C taint bits
  localparam integer SLOTS = 3;
  localparam integer DEPTH = 8;
  localparam integer SEG_W = 1 + AZD_CH_W + AZD_POS_W + (AZD_POS_W + 1) + 4 + 3 + 1;
  localparam integer ENT_TAIL = SLOTS * SEG_W;
  localparam integer ENT_W = ENT_TAIL + SLOTS + SLOTS * AZD_SLICES + 1 + AZD_SEQ_W + AZD_CH_W + 5 +
      AZD_PKT_CHANNELS + 1;

  input logic clk;
  input logic rst_n;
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
  input logic [1:0] pb_room;
  input logic [AZD_SLICES-1:0] rs_room;

  logic cw_valid[2];
  logic [AZD_BEAT_W-1:0] cw_data[2];
  logic [SLOTS-1:0] cw_seg_v[2];
  logic [SLOTS*AZD_CH_W-1:0] cw_seg_ch[2];
  logic [SLOTS*AZD_POS_W-1:0] cw_seg_lo[2];
  logic [SLOTS*(AZD_POS_W+1)-1:0] cw_seg_n[2];
  logic [SLOTS-1:0] cw_seg_first[2];
  logic [SLOTS-1:0] cw_seg_sop[2];
  logic [SLOTS-1:0] cw_seg_last[2];
  logic [SLOTS-1:0] cw_seg_eop[2];
  logic [SLOTS*3-1:0] cw_seg_bytes[2];
  logic [SLOTS-1:0] cw_seg_err[2];
  logic cw_abort[2];
  logic [AZD_SEQ_W-1:0] cm_commit_seq[2];
  logic [AZD_POS_W-1:0] cm_commit_pos[2];
  logic cm_rollback[2];
  logic cm_guard[2];
  logic cm_ev_place[2];

  `define AZD_CM_PORTS(s) \
      .clk(clk), .rst_n(rst_n), .rr_valid(rr_valid), .rr_data(rr_data), .rr_ctrl(rr_ctrl), \
      .rr_good(rr_good), .rr_bad(rr_bad), .rr_seq(rr_seq), .rr_first(rr_first), \
      .rr_resume(rr_resume), .rr_abort(rr_abort), .lm_peer_reset(lm_peer_reset), .lm_link_up(lm_link_up), .rs_room(rs_room), \
      .pb_room(pb_room), \
      .cw_valid(cw_valid[s]), \
      .cw_data(cw_data[s]), \
      .cw_seg_v(cw_seg_v[s]), \
      .cw_seg_ch(cw_seg_ch[s]), \
      .cw_seg_lo(cw_seg_lo[s]), \
      .cw_seg_n(cw_seg_n[s]), \
      .cw_seg_first(cw_seg_first[s]), \
      .cw_seg_sop(cw_seg_sop[s]), \
      .cw_seg_last(cw_seg_last[s]), \
      .cw_seg_eop(cw_seg_eop[s]), \
      .cw_seg_bytes(cw_seg_bytes[s]), \
      .cw_seg_err(cw_seg_err[s]), \
      .cw_abort(cw_abort[s]), \
      .cm_commit_seq(cm_commit_seq[s]), \
      .cm_commit_pos(cm_commit_pos[s]), \
      .cm_rollback(cm_rollback[s]), \
      .cm_guard(cm_guard[s]), \
      .cm_ev_place(cm_ev_place[s])

  azd_rx_commit #(.BUILD(BUILD)) u_orig (`AZD_CM_PORTS(0));
  azd_rx_commit_mut #(.BUILD(BUILD)) u_mut (`AZD_CM_PORTS(1));

  // common reset in the first cycle, free afterwards
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // every output equal in every cycle
  always_comb begin
    assert (cw_valid[0] == cw_valid[1]);
    assert (cw_data[0] == cw_data[1]);
    assert (cw_seg_v[0] == cw_seg_v[1]);
    assert (cw_seg_ch[0] == cw_seg_ch[1]);
    assert (cw_seg_lo[0] == cw_seg_lo[1]);
    assert (cw_seg_n[0] == cw_seg_n[1]);
    assert (cw_seg_first[0] == cw_seg_first[1]);
    assert (cw_seg_sop[0] == cw_seg_sop[1]);
    assert (cw_seg_last[0] == cw_seg_last[1]);
    assert (cw_seg_eop[0] == cw_seg_eop[1]);
    assert (cw_seg_bytes[0] == cw_seg_bytes[1]);
    assert (cw_seg_err[0] == cw_seg_err[1]);
    assert (cw_abort[0] == cw_abort[1]);
    assert (cm_commit_seq[0] == cm_commit_seq[1]);
    assert (cm_commit_pos[0] == cm_commit_pos[1]);
    assert (cm_rollback[0] == cm_rollback[1]);
    assert (cm_guard[0] == cm_guard[1]);
    assert (cm_ev_place[0] == cm_ev_place[1]);
  end

  // inductive strengthening: the copies differ at most in the tail bits of an entry whose
  // segments are all invalid
  always_comb begin
    assert (u_orig.cm_commit_seq == u_mut.cm_commit_seq);
    assert (u_orig.cm_count == u_mut.cm_count);
    assert (u_orig.cm_done_state == u_mut.cm_done_state);
    assert (u_orig.cm_guard == u_mut.cm_guard);
    assert (u_orig.cm_head == u_mut.cm_head);
    assert (u_orig.cm_pend == u_mut.cm_pend);
    assert (u_orig.cm_pend_count == u_mut.cm_pend_count);
    assert (u_orig.cm_rollback == u_mut.cm_rollback);
    assert (u_orig.cm_spec_state == u_mut.cm_spec_state);
    assert (u_orig.cm_strip == u_mut.cm_strip);
    assert (u_orig.cm_tail == u_mut.cm_tail);
    assert (u_orig.cm_waiting == u_mut.cm_waiting);
    assert (u_orig.cm_link_q == u_mut.cm_link_q);
    assert (u_orig.cm_lost == u_mut.cm_lost);
    assert (u_orig.cm_unknown == u_mut.cm_unknown);
    assert (u_orig.cm_taint == u_mut.cm_taint);
    assert (u_orig.cw_abort == u_mut.cw_abort);
    assert (u_orig.cw_seg_bytes == u_mut.cw_seg_bytes);
    assert (u_orig.cw_seg_ch == u_mut.cw_seg_ch);
    assert (u_orig.cw_seg_eop == u_mut.cw_seg_eop);
    assert (u_orig.cw_seg_err == u_mut.cw_seg_err);
    assert (u_orig.cw_seg_first == u_mut.cw_seg_first);
    assert (u_orig.cw_seg_last == u_mut.cw_seg_last);
    assert (u_orig.cw_seg_lo == u_mut.cw_seg_lo);
    assert (u_orig.cw_seg_n == u_mut.cw_seg_n);
    assert (u_orig.cw_seg_sop == u_mut.cw_seg_sop);
    assert (u_orig.cw_seg_v == u_mut.cw_seg_v);
    assert (u_orig.cw_valid == u_mut.cw_valid);
    assert (u_orig.u_scan.cs_abort == u_mut.u_scan.cs_abort);
    assert (u_orig.u_scan.cs_abort_s1 == u_mut.u_scan.cs_abort_s1);
    assert (u_orig.u_scan.cs_after1_s1 == u_mut.u_scan.cs_after1_s1);
    assert (u_orig.u_scan.cs_after2_s1 == u_mut.u_scan.cs_after2_s1);
    assert (u_orig.u_scan.cs_burst1_s1 == u_mut.u_scan.cs_burst1_s1);
    assert (u_orig.u_scan.cs_burst2_s1 == u_mut.u_scan.cs_burst2_s1);
    assert (u_orig.u_scan.cs_close_eopf == u_mut.u_scan.cs_close_eopf);
    assert (u_orig.u_scan.cs_close_pos == u_mut.u_scan.cs_close_pos);
    assert (u_orig.u_scan.cs_close_s1 == u_mut.u_scan.cs_close_s1);
    assert (u_orig.u_scan.cs_closed == u_mut.u_scan.cs_closed);
    assert (u_orig.u_scan.cs_data == u_mut.u_scan.cs_data);
    assert (u_orig.u_scan.cs_data0 == u_mut.u_scan.cs_data0);
    assert (u_orig.u_scan.cs_data_s1 == u_mut.u_scan.cs_data_s1);
    assert (u_orig.u_scan.cs_err == u_mut.u_scan.cs_err);
    assert (u_orig.u_scan.cs_err_s1 == u_mut.u_scan.cs_err_s1);
    assert (u_orig.u_scan.cs_first == u_mut.u_scan.cs_first);
    assert (u_orig.u_scan.cs_first_s1 == u_mut.u_scan.cs_first_s1);
    assert (u_orig.u_scan.cs_open == u_mut.u_scan.cs_open);
    assert (u_orig.u_scan.cs_open_ch == u_mut.u_scan.cs_open_ch);
    assert (u_orig.u_scan.cs_open_lo == u_mut.u_scan.cs_open_lo);
    assert (u_orig.u_scan.cs_open_sop == u_mut.u_scan.cs_open_sop);
    assert (u_orig.u_scan.cs_resume == u_mut.u_scan.cs_resume);
    assert (u_orig.u_scan.cs_resume_s1 == u_mut.u_scan.cs_resume_s1);
    assert (u_orig.u_scan.cs_seq == u_mut.u_scan.cs_seq);
    assert (u_orig.u_scan.cs_seq_s1 == u_mut.u_scan.cs_seq_s1);
    assert (u_orig.u_scan.cs_valid == u_mut.u_scan.cs_valid);
    assert (u_orig.u_scan.cs_valid_s1 == u_mut.u_scan.cs_valid_s1);
    assert (u_orig.u_scan.cs_word_s1 == u_mut.u_scan.cs_word_s1);
    assert (u_orig.u_scan.cs_bursts_s1 == u_mut.u_scan.cs_bursts_s1);
    assert (u_orig.u_scan.cs_ack0 == u_mut.u_scan.cs_ack0);
    assert (u_orig.u_scan.cs_drop_ch == u_mut.u_scan.cs_drop_ch);
    assert (u_orig.u_scan.cs_drop_all == u_mut.u_scan.cs_drop_all);
    assert (u_orig.u_scan.cs_last_err == u_mut.u_scan.cs_last_err);
    for (int e = 0; e < DEPTH; e++) begin
      for (int b = 0; b < ENT_W; b++)
      if (b < ENT_TAIL || b >= ENT_TAIL + SLOTS)
        assert (u_orig.cm_entry[e*ENT_W+b] == u_mut.cm_entry[e*ENT_W+b]);
      for (int k = 0; k < SLOTS; k++)
      assert (u_orig.cm_entry[e*ENT_W+ENT_TAIL+k] == u_mut.cm_entry[e*ENT_W+ENT_TAIL+k] ||
              !u_orig.cm_entry[e*ENT_W+k*SEG_W]);
    end
    for (int a = 0; a < DEPTH; a++) begin
      assert (u_orig.g_hold[0].u_hold.g_flop.mem[a] == u_mut.g_hold[0].u_hold.g_flop.mem[a]);
      assert (u_orig.g_hold[1].u_hold.g_flop.mem[a] == u_mut.g_hold[1].u_hold.g_flop.mem[a]);
    end
    assert (u_orig.g_hold[0].u_hold.rd_data == u_mut.g_hold[0].u_hold.rd_data);
    assert (u_orig.g_hold[1].u_hold.rd_data == u_mut.g_hold[1].u_hold.rd_data);
  end

endmodule
