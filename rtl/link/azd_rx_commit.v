module azd_rx_commit (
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
    rs_room,
    pb_room,
    cw_valid,
    cw_data,
    cw_seg_v,
    cw_seg_ch,
    cw_seg_lo,
    cw_seg_n,
    cw_seg_first,
    cw_seg_sop,
    cw_seg_last,
    cw_seg_eop,
    cw_seg_bytes,
    cw_seg_err,
    cw_abort,
    cm_commit_seq,
    cm_commit_pos,
    cm_rollback,
    cm_guard,
    cm_ev_place
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  parameter integer BUILD = AZD_BUILD_D2D;

  localparam integer WORDS = AZD_BEAT_WORDS;
  localparam integer SLOTS = 3;
  localparam integer EOPF_W = AZD_CW_EOPF_HI - AZD_CW_EOPF_LO + 1;
  localparam integer N_W = AZD_POS_W + 1;
  localparam integer BYTES_W = 3;
  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer PEND_MAX = 6;
  localparam integer PEND_W = 3;

  // segment record
  localparam integer SEG_V = 0;
  localparam integer SEG_CH = 1;
  localparam integer SEG_LO = SEG_CH + AZD_CH_W;
  localparam integer SEG_N = SEG_LO + AZD_POS_W;
  localparam integer SEG_FIRST = SEG_N + N_W;
  localparam integer SEG_SOP = SEG_FIRST + 1;
  localparam integer SEG_LAST = SEG_SOP + 1;
  localparam integer SEG_EOP = SEG_LAST + 1;
  localparam integer SEG_BYTES = SEG_EOP + 1;
  localparam integer SEG_ERR = SEG_BYTES + BYTES_W;
  localparam integer SEG_W = SEG_ERR + 1;

  // burst state record
  localparam integer BST_OPEN = 0;
  localparam integer BST_CH = 1;
  localparam integer BST_SOP = BST_CH + AZD_CH_W;
  localparam integer BST_STARTED = BST_SOP + 1;
  localparam integer BST_DROP = BST_STARTED + 1;
  localparam integer BST_EPOCH = BST_DROP + 1;
  localparam integer BST_W = BST_EPOCH + 1;

  // held beat record, the data itself waits in the ram
  localparam integer ENT_SEG = 0;
  localparam integer ENT_TAIL = ENT_SEG + SLOTS * SEG_W;
  localparam integer ENT_USE = ENT_TAIL + SLOTS;
  localparam integer ENT_ABORT = ENT_USE + SLOTS * AZD_SLICES;
  localparam integer ENT_SEQ = ENT_ABORT + 1;
  localparam integer ENT_STATE = ENT_SEQ + AZD_SEQ_W;
  localparam integer ENT_TAINT = ENT_STATE + BST_W;
  localparam integer ENT_TALL = ENT_TAINT + AZD_PKT_CHANNELS;
  localparam integer ENT_W = ENT_TALL + 1;
  localparam integer C2C = (BUILD == AZD_BUILD_C2C) ? 1 : 0;
  localparam [BST_W-1:0] BST_NEW_EPOCH = (C2C != 0) ? {BST_W{1'b0}} : {1'b1, {BST_W - 1{1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire rr_valid;
  input wire [AZD_BEAT_W-1:0] rr_data;
  input wire [WORDS-1:0] rr_ctrl;
  input wire [WORDS-1:0] rr_good;
  input wire [WORDS-1:0] rr_bad;
  input wire [AZD_SEQ_W-1:0] rr_seq;
  input wire [AZD_POS_W-1:0] rr_first;
  input wire rr_resume;
  input wire rr_abort;
  input wire lm_peer_reset;
  input wire lm_link_up;
  input wire [AZD_SLICES-1:0] rs_room;
  input wire [1:0] pb_room;
  output reg cw_valid;
  output wire [AZD_BEAT_W-1:0] cw_data;
  output reg [SLOTS-1:0] cw_seg_v;
  output reg [SLOTS*AZD_CH_W-1:0] cw_seg_ch;
  output reg [SLOTS*AZD_POS_W-1:0] cw_seg_lo;
  output reg [SLOTS*N_W-1:0] cw_seg_n;
  output reg [SLOTS-1:0] cw_seg_first;
  output reg [SLOTS-1:0] cw_seg_sop;
  output reg [SLOTS-1:0] cw_seg_last;
  output reg [SLOTS-1:0] cw_seg_eop;
  output reg [SLOTS*BYTES_W-1:0] cw_seg_bytes;
  output reg [SLOTS-1:0] cw_seg_err;
  output reg cw_abort;
  output reg [AZD_SEQ_W-1:0] cm_commit_seq;
  output wire [AZD_POS_W-1:0] cm_commit_pos;
  output reg cm_rollback;
  output reg cm_guard;
  output reg cm_ev_place;

  // positions and fields of the beat, independent of the burst state
  wire cs_valid;
  wire cs_abort;
  wire cs_resume;
  wire [AZD_SEQ_W-1:0] cs_seq;
  wire [AZD_POS_W-1:0] cs_first;
  wire [AZD_BEAT_W-1:0] cs_data;
  wire cs_err;
  wire cs_place;
  wire cs_data0;
  wire [SLOTS-1:0] cs_closed;
  wire [SLOTS*AZD_POS_W-1:0] cs_close_pos;
  wire [SLOTS*EOPF_W-1:0] cs_close_eopf;
  wire [SLOTS-1:1] cs_open;
  wire [SLOTS*N_W-1:N_W] cs_open_lo;
  wire [SLOTS*AZD_CH_W-1:AZD_CH_W] cs_open_ch;
  wire [SLOTS-1:1] cs_open_sop;
  wire [AZD_SEQ_W-1:0] cs_ack0;
  wire [AZD_PKT_CHANNELS-1:0] cs_drop_ch;
  wire cs_drop_all;
  wire cs_last_err;

  azd_rx_commit_scan u_scan (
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
      .cs_valid(cs_valid),
      .cs_abort(cs_abort),
      .cs_resume(cs_resume),
      .cs_seq(cs_seq),
      .cs_first(cs_first),
      .cs_data(cs_data),
      .cs_err(cs_err),
      .cs_place(cs_place),
      .cs_data0(cs_data0),
      .cs_closed(cs_closed),
      .cs_close_pos(cs_close_pos),
      .cs_close_eopf(cs_close_eopf),
      .cs_open(cs_open),
      .cs_open_lo(cs_open_lo),
      .cs_open_ch(cs_open_ch),
      .cs_open_sop(cs_open_sop),
      .cs_ack0(cs_ack0),
      .cs_drop_ch(cs_drop_ch),
      .cs_drop_all(cs_drop_all),
      .cs_last_err(cs_last_err)
  );

  // hold buffer state
  reg [PTR_W-1:0] cm_head;
  reg [PTR_W-1:0] cm_tail;
  reg [PTR_W:0] cm_count;
  reg [DEPTH-1:0] cm_pend;
  reg [DEPTH-1:0] cm_strip;
  reg [PEND_W-1:0] cm_pend_count;
  reg [DEPTH*ENT_W-1:0] cm_entry;
  reg cm_waiting;
  reg [BST_W-1:0] cm_spec_state;
  reg [BST_W-1:0] cm_done_state;

  // emission of the oldest held beat
  wire [ENT_W-1:0] cm_head_entry = cm_entry[cm_head*ENT_W+:ENT_W];
  wire cm_head_ready = (cm_count != 0) && !cm_pend[cm_head];
  reg [SLOTS-1:0] cm_blocked;
  integer k;

  reg [AZD_CH_W-1:0] cm_blk_ch;
  reg cm_blk_words;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      cm_blk_ch = cm_head_entry[ENT_SEG+k*SEG_W+SEG_CH+:AZD_CH_W];
      cm_blk_words = cm_head_entry[ENT_SEG+k*SEG_W+SEG_V] &&
          (cm_head_entry[ENT_SEG+k*SEG_W+SEG_N+:N_W] != 0);
      cm_blocked[k] = |(cm_head_entry[ENT_USE+k*AZD_SLICES+:AZD_SLICES] & ~rs_room) ||
          (cm_blk_words && !pb_room[0] && cm_blk_ch == AZD_CH_AXI_REQ[AZD_CH_W-1:0]) ||
          (cm_blk_words && !pb_room[1] && cm_blk_ch == AZD_CH_MSG[AZD_CH_W-1:0]);
    end
  end

  wire cm_guard_hit = cm_head_ready && (|cm_blocked);
  wire cm_guard_roll = (BUILD != AZD_BUILD_C2C) && cm_guard_hit;
  wire cm_take_resume = cs_valid && cs_resume && !cs_abort;
  wire cm_emit = cm_head_ready && !cm_guard_roll && !cm_take_resume && !lm_peer_reset;

  // burst state at the start of the beat
  // c2c takes no beat while the link is down, and the drop of the link acts as an error that
  // names every channel, because whole packets can be lost meanwhile
  reg cm_link_q;
  wire cm_link_drop = (C2C != 0) && cm_link_q && !lm_link_up;
  wire cm_accept = cs_valid && !cs_abort && (!cm_waiting || cs_resume) && (C2C == 0 || lm_link_up);
  wire [BST_W-1:0] cm_state_in = cs_resume ? cm_done_state : cm_spec_state;

  // d2d: data ahead of the first burst or idle word of an epoch is the rest of a burst that the far
  // side began before the reset; it is held as a burst whose words are dropped, so its closing word
  // still checks it and a replay never meets it as data with no burst open
  wire cm_adopt = (C2C == 0) && cm_state_in[BST_EPOCH] && !cm_state_in[BST_OPEN] && cs_data0;
  reg [BST_W-1:0] cm_state;
  always @* begin
    cm_state = cm_state_in;
    if (cm_adopt) begin
      cm_state[BST_OPEN] = 1'b1;
      cm_state[BST_STARTED] = 1'b1;
      cm_state[BST_DROP] = 1'b1;
    end
  end
  wire cm_open0 = cm_state[BST_OPEN];

  // segment bounds
  reg [N_W-1:0] cm_lo[0:SLOTS-1];
  reg [N_W-1:0] cm_hi[0:SLOTS-1];
  reg [N_W-1:0] cm_n[0:SLOTS-1];
  reg [SLOTS-1:0] cm_present;
  reg [SLOTS-1:0] cm_nonempty;
  reg [SLOTS-1:0] cm_tail_slot;
  reg [SLOTS*SEG_W-1:0] cm_segs;
  reg [SLOTS*AZD_SLICES-1:0] cm_use;
  reg [EOPF_W-1:0] cm_eopf;
  reg [AZD_CH_W-1:0] cm_seg_ch;
  reg [SLOTS-1:0] cm_seg_v;
  reg [BST_W-1:0] cm_end_state;
  reg cm_tail_new;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (k == 0) begin
        cm_lo[k] = {1'b0, cs_first};
        cm_present[k] = cm_open0;
      end else begin
        cm_lo[k] = cs_open_lo[k*N_W+:N_W];
        cm_present[k] = cs_open[k];
      end
      cm_hi[k] = cs_closed[k] ? {1'b0, cs_close_pos[k*AZD_POS_W+:AZD_POS_W]} : WORDS[N_W-1:0];
      cm_n[k] = cm_hi[k] - cm_lo[k];
      cm_nonempty[k] = cm_hi[k] != cm_lo[k];
    end

    // the last burst still open at the end of the beat holds the undecided words
    cm_tail_slot = {SLOTS{1'b0}};
    if (cs_open[2]) cm_tail_slot[2] = !cs_closed[2];
    else if (cs_open[1]) cm_tail_slot[1] = !cs_closed[1];
    else cm_tail_slot[0] = cm_open0 && !cs_closed[0];
    cm_tail_new = !cs_err && (|(cm_tail_slot & cm_nonempty));

    // a segment carries words or the closing of its burst, and after an error only what was closed
    for (k = 0; k < SLOTS; k = k + 1) begin
      cm_seg_v[k] = cm_present[k] && (cm_nonempty[k] || cs_closed[k]) && (!cs_err || cs_closed[k]) &&
          ((k != 0) || !cm_state[BST_DROP]);
      cm_eopf = cs_close_eopf[k*EOPF_W+:EOPF_W];
      cm_seg_ch = (k == 0) ? cm_state[BST_CH+:AZD_CH_W] : cs_open_ch[k*AZD_CH_W+:AZD_CH_W];
      cm_segs[k*SEG_W+SEG_V] = cm_seg_v[k];
      cm_segs[k*SEG_W+SEG_CH+:AZD_CH_W] = cm_seg_ch;
      cm_segs[k*SEG_W+SEG_LO+:AZD_POS_W] = cm_lo[k][AZD_POS_W-1:0];
      cm_segs[k*SEG_W+SEG_N+:N_W] = cm_n[k];
      cm_segs[k*SEG_W+SEG_FIRST] = (k != 0) || !cm_state[BST_STARTED];
      cm_segs[k*SEG_W+SEG_SOP] = (k == 0) ? (cm_state[BST_SOP] && !cm_state[BST_STARTED]) :
          cs_open_sop[k];
      cm_segs[k*SEG_W+SEG_LAST] = cs_closed[k];
      cm_segs[k*SEG_W+SEG_EOP] = cs_closed[k] && (cm_eopf[AZD_EOPF_EOP] || (cm_eopf == AZD_EOPF_ERR));
      cm_segs[k*SEG_W+SEG_BYTES+:BYTES_W] = cm_eopf[AZD_EOPF_EOP] ? cm_eopf[BYTES_W-1:0] :
          {BYTES_W{1'b0}};
      cm_segs[k*SEG_W+SEG_ERR] = cs_closed[k] && (cm_eopf == AZD_EOPF_ERR);
      // packet channels need a row in their slice, protocol channels have their own buffers
      cm_use[k*AZD_SLICES+:AZD_SLICES] = {AZD_SLICES{cm_seg_v[k] && cm_nonempty[k] &&
          (cm_seg_ch < AZD_PKT_CHANNELS[AZD_CH_W-1:0])}} &
          (cm_seg_ch[0] ? 2'b10 : 2'b01);
    end

    // burst state at the end of the beat
    cm_end_state = cm_state;
    if (cs_open[2]) begin
      cm_end_state[BST_OPEN] = !cs_closed[2];
      cm_end_state[BST_CH+:AZD_CH_W] = cs_open_ch[2*AZD_CH_W+:AZD_CH_W];
      cm_end_state[BST_SOP] = cs_open_sop[2];
      cm_end_state[BST_STARTED] = cm_nonempty[2];
    end else if (cs_open[1]) begin
      cm_end_state[BST_OPEN] = !cs_closed[1];
      cm_end_state[BST_CH+:AZD_CH_W] = cs_open_ch[AZD_CH_W+:AZD_CH_W];
      cm_end_state[BST_SOP] = cs_open_sop[1];
      cm_end_state[BST_STARTED] = cm_nonempty[1];
    end else if (cs_closed[0]) cm_end_state[BST_OPEN] = 1'b0;
    else if (cm_open0) cm_end_state[BST_STARTED] = cm_state[BST_STARTED] || cm_nonempty[0];
    if (cs_closed[0]) begin
      cm_end_state[BST_DROP]  = 1'b0;
      cm_end_state[BST_EPOCH] = 1'b0;
    end
    if (cs_err) cm_end_state[BST_OPEN] = 1'b0;
  end

  // errors: replay in D2D, delivery of the covered words and an abort in C2C
  wire cm_orphan = cs_data0 && !cm_open0;
  reg cm_lost;
  // Data after an idle word of an earlier beat is an error as well. In C2C the burst state is
  // unknown after a reset, a link drop and a beat with an error, whose words from the error on are
  // dropped, so data with no burst open is dropped without an error until the next closing word.
  reg cm_unknown;
  wire cm_orphan_err = cm_orphan && ((BUILD != AZD_BUILD_C2C) || !cm_unknown);
  wire cm_overflow = cm_tail_new && !cs_closed[0] && (cm_pend_count >= PEND_MAX[PEND_W-1:0]);
  wire cm_pend_new = cm_tail_new && !cm_overflow && !cm_link_drop;
  wire cm_fault = cm_accept && (cs_err || cm_overflow || cm_orphan_err);
  wire cm_error_roll = (BUILD != AZD_BUILD_C2C) && ((cs_abort && !cm_waiting) || cm_fault);

  // a peer reset ends the epoch: nothing held survives and the commit point starts a new epoch,
  // while the commit count runs on for the retry receiver's offset
  wire cm_peer_roll = (BUILD != AZD_BUILD_C2C) && lm_peer_reset && !cm_waiting;
  wire cm_roll = cm_error_roll || cm_guard_roll || cm_peer_roll;
  wire cm_write = (cm_accept && !cm_roll && !lm_peer_reset) || cm_link_drop;
  wire cm_resolve = cm_write && cs_closed[0] && !cm_link_drop;
  wire cm_discard = (cm_write && !cs_closed[0] && cm_fault) || cm_link_drop;

  // c2c: channels whose next packet must carry the flag, because a packet of theirs may have
  // been lost; cm_lost marks an error not yet followed by a good burst or idle word
  wire cm_lost_now = cm_lost || cm_orphan_err;
  wire [AZD_PKT_CHANNELS-1:0] cm_ack0_hot = {{AZD_PKT_CHANNELS - 1{1'b0}}, 1'b1} << cs_ack0[AZD_CH_W-2:0];
  wire cm_ack0_named = cs_ack0[AZD_SEQ_W-1] && !cs_ack0[AZD_CH_W-1];
  // the burst open where the error cuts the beat loses its held and cut words, and with them a
  // whole packet when its SOP is among them
  reg [AZD_CH_W-1:0] cm_cut_ch;
  reg cm_cut_v;

  always @* begin
    cm_cut_v  = 1'b0;
    cm_cut_ch = cm_state[BST_CH+:AZD_CH_W];
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (cm_tail_slot[k]) begin
        cm_cut_v  = 1'b1;
        cm_cut_ch = (k == 0) ? cm_state[BST_CH+:AZD_CH_W] : cs_open_ch[k*AZD_CH_W+:AZD_CH_W];
      end
    end
  end

  wire [AZD_PKT_CHANNELS-1:0] cm_cut_hot = {{AZD_PKT_CHANNELS - 1{1'b0}}, 1'b1} << cm_cut_ch[AZD_CH_W-2:0];
  wire [AZD_PKT_CHANNELS-1:0] cm_taint_new = ({AZD_PKT_CHANNELS{cs_err}} & cs_drop_ch) |
      ({AZD_PKT_CHANNELS{cs_err && cm_cut_v && !cm_cut_ch[AZD_CH_W-1]}} & cm_cut_hot) |
      ({AZD_PKT_CHANNELS{cm_lost_now && cs_closed[0] && cm_ack0_named}} & cm_ack0_hot);
  wire cm_taint_all_new = (cs_err && cs_drop_all) || (cm_lost_now && cs_err && !cs_closed[0]) ||
      cm_overflow;

  reg [ENT_W-1:0] cm_new_entry;
  always @* begin
    cm_new_entry = {ENT_W{1'b0}};
    cm_new_entry[ENT_SEG+:SLOTS*SEG_W] = cm_segs;
    cm_new_entry[ENT_TAIL+:SLOTS] = cm_tail_slot & {SLOTS{cm_pend_new}};
    cm_new_entry[ENT_USE+:SLOTS*AZD_SLICES] = cm_use;
    cm_new_entry[ENT_ABORT] = cm_fault;
    cm_new_entry[ENT_SEQ+:AZD_SEQ_W] = cs_seq;
    cm_new_entry[ENT_STATE+:BST_W] = cm_end_state;
    if (C2C != 0) begin
      cm_new_entry[ENT_TAINT+:AZD_PKT_CHANNELS] = cm_taint_new;
      cm_new_entry[ENT_TALL] = cm_taint_all_new;
    end
    if (cm_overflow) begin
      cm_new_entry[ENT_STATE+BST_OPEN] = 1'b0;
      cm_new_entry[ENT_SEG+:SLOTS*SEG_W] = {SLOTS * SEG_W{1'b0}};
      cm_new_entry[ENT_USE+:SLOTS*AZD_SLICES] = {SLOTS * AZD_SLICES{1'b0}};
      cm_new_entry[ENT_TAIL+:SLOTS] = {SLOTS{1'b0}};
    end
    if (cm_link_drop) begin
      cm_new_entry = {ENT_W{1'b0}};
      cm_new_entry[ENT_ABORT] = 1'b1;
      cm_new_entry[ENT_TALL] = 1'b1;
    end
  end

  // flush on rollback and on a resumed beat, which restarts from the commit point
  wire cm_flush = cm_roll || cm_take_resume || lm_peer_reset;
  wire [PTR_W-1:0] cm_head_next = cm_head + {{PTR_W - 1{1'b0}}, cm_emit};
  wire [PTR_W-1:0] cm_wr_addr = cm_flush ? cm_head_next : cm_tail;
  wire [PTR_W:0] cm_count_up = cm_count + 1'b1;
  wire [PTR_W:0] cm_count_down = cm_count - 1'b1;
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_head <= {PTR_W{1'b0}};
      cm_tail <= {PTR_W{1'b0}};
      cm_count <= {PTR_W + 1{1'b0}};
      cm_pend <= {DEPTH{1'b0}};
      cm_strip <= {DEPTH{1'b0}};
      cm_pend_count <= {PEND_W{1'b0}};
      cm_waiting <= 1'b0;
      cm_spec_state <= BST_NEW_EPOCH;
      cm_done_state <= BST_NEW_EPOCH;
      cm_commit_seq <= {AZD_SEQ_W{1'b0}};
      cm_rollback <= 1'b0;
      cm_guard <= 1'b0;
      cm_ev_place <= 1'b0;
      cm_link_q <= 1'b0;
      cm_lost <= 1'b0;
      cm_unknown <= C2C != 0;
    end else begin
      cm_link_q <= lm_link_up;
      if (cm_link_drop) cm_lost <= 1'b0;
      else if (cm_write && (C2C != 0))
        cm_lost <= cs_err ? cs_last_err : cm_lost_now && !cs_closed[0];
      if (cm_link_drop) cm_unknown <= 1'b1;
      else if (cm_write && (C2C != 0))
        cm_unknown <= cs_err || cm_overflow || ((cm_unknown || cm_orphan_err) && !cs_closed[0]);

      cm_rollback <= cm_roll;
      cm_guard <= cm_guard_roll && !cm_error_roll && !lm_peer_reset;
      cm_ev_place <= cm_accept && (cs_place || cm_orphan_err);
      if (cm_emit) begin
        cm_commit_seq <= cm_head_entry[ENT_SEQ+:AZD_SEQ_W] + 1'b1;
        cm_done_state <= cm_head_entry[ENT_STATE+:BST_W];
      end
      if (cm_roll) cm_waiting <= 1'b1;
      else if (cm_write && cs_resume) cm_waiting <= 1'b0;

      if (cm_write) cm_spec_state <= cm_new_entry[ENT_STATE+:BST_W];
      if (lm_peer_reset) begin
        cm_done_state <= BST_NEW_EPOCH;
        cm_spec_state <= BST_NEW_EPOCH;
      end

      // pending flags: the held beats after the last closing word
      if (cm_flush) begin
        cm_head <= cm_head_next;
        cm_tail <= cm_head_next;
        cm_count <= {{PTR_W{1'b0}}, cm_write};
        cm_pend <= {DEPTH{1'b0}};
        cm_pend_count <= {PEND_W{1'b0}};
        if (cm_write) begin
          cm_tail <= cm_head_next + 1'b1;
          cm_pend[cm_head_next] <= cm_pend_new;
          cm_strip[cm_head_next] <= 1'b0;
          cm_pend_count <= {{PEND_W - 1{1'b0}}, cm_pend_new};
        end
      end else begin
        cm_head <= cm_head_next;
        if (cm_write && !cm_emit) cm_count <= cm_count_up;
        else if (!cm_write && cm_emit) cm_count <= cm_count_down;
        if (cm_resolve || cm_discard) begin
          cm_pend <= {DEPTH{1'b0}};
          cm_pend_count <= {PEND_W{1'b0}};
          if (cm_discard) cm_strip <= cm_strip | cm_pend;
        end
        if (cm_write) begin
          cm_tail <= cm_tail + 1'b1;
          cm_pend[cm_tail] <= cm_pend_new;
          cm_strip[cm_tail] <= 1'b0;
          if (cm_pend_new) begin
            if (cm_resolve) cm_pend_count <= {{PEND_W - 1{1'b0}}, 1'b1};
            else cm_pend_count <= cm_pend_count + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cm_write) begin
      for (e = 0; e < DEPTH; e = e + 1)
      if (cm_wr_addr == e[PTR_W-1:0]) cm_entry[e*ENT_W+:ENT_W] <= cm_new_entry;
    end
  end

  // two halves of 4096 bits each stay below the macro threshold of the ram wrapper, as an 8-deep
  // buffer is far smaller in flops than in register-file tiles
  localparam integer HOLD_PARTS = 2;
  localparam integer HOLD_W = AZD_BEAT_W / HOLD_PARTS;
  genvar h;
  generate
    for (h = 0; h < HOLD_PARTS; h = h + 1) begin : g_hold
      azd_ram_1r1w #(
          .DEPTH (DEPTH),
          .WIDTH (HOLD_W),
          .ADDR_W(PTR_W)
      ) u_hold (
          .clk(clk),
          .wr_en(cm_write),
          .wr_addr(cm_wr_addr),
          .wr_data(cs_data[h*HOLD_W+:HOLD_W]),
          .rd_en(cm_emit),
          .rd_addr(cm_head),
          .rd_data(cw_data[h*HOLD_W+:HOLD_W])
      );
    end
  endgenerate

  // commit bus, one cycle after the emission decision
  reg [SLOTS*SEG_W-1:0] cm_out_segs;
  reg cm_out_abort;
  reg [AZD_PKT_CHANNELS-1:0] cm_taint;
  reg [AZD_PKT_CHANNELS-1:0] cm_taint_nxt;
  reg [AZD_CH_W-1:0] cm_out_ch;

  always @* begin
    cm_out_segs  = cm_head_entry[ENT_SEG+:SLOTS*SEG_W];
    cm_out_abort = cm_head_entry[ENT_ABORT];
    cm_taint_nxt = cm_taint;
    for (k = 0; k < SLOTS; k = k + 1) begin
      // a discarded tail and, in C2C, segments that would overflow their slice are dropped
      if ((cm_strip[cm_head] && cm_head_entry[ENT_TAIL+k]) ||
          (BUILD == AZD_BUILD_C2C && cm_blocked[k]))
        cm_out_segs[k*SEG_W+SEG_V] = 1'b0;
    end
    if (BUILD == AZD_BUILD_C2C && cm_guard_hit) cm_out_abort = 1'b1;

    // c2c: the first packet to end on a named channel takes the flag, then the names of this beat
    if (C2C != 0) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        cm_out_ch = cm_out_segs[k*SEG_W+SEG_CH+:AZD_CH_W];
        if (cm_out_segs[k*SEG_W+SEG_V] && cm_out_segs[k*SEG_W+SEG_EOP] &&
            !cm_out_ch[AZD_CH_W-1] && cm_taint_nxt[cm_out_ch[AZD_CH_W-2:0]]) begin
          cm_out_segs[k*SEG_W+SEG_ERR] = 1'b1;
          cm_taint_nxt[cm_out_ch[AZD_CH_W-2:0]] = 1'b0;
        end
      end
      if (cm_head_entry[ENT_TALL] || cm_guard_hit) cm_taint_nxt = {AZD_PKT_CHANNELS{1'b1}};
      cm_taint_nxt = cm_taint_nxt | cm_head_entry[ENT_TAINT+:AZD_PKT_CHANNELS];
    end
  end

  // a peer reset flushes the entry of the link drop before it, so it names every channel itself
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cm_taint <= {AZD_PKT_CHANNELS{1'b0}};
    else if ((C2C != 0) && lm_peer_reset) cm_taint <= {AZD_PKT_CHANNELS{1'b1}};
    else if (cm_emit) cm_taint <= cm_taint_nxt;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_valid <= 1'b0;
      cw_seg_v <= {SLOTS{1'b0}};
      cw_abort <= 1'b0;
    end else begin
      cw_valid <= cm_emit;
      for (k = 0; k < SLOTS; k = k + 1) cw_seg_v[k] <= cm_emit && cm_out_segs[k*SEG_W+SEG_V];
      cw_abort <= (cm_emit && cm_out_abort) || lm_peer_reset;
    end
  end

  always @(posedge clk) begin
    if (cm_emit) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        cw_seg_ch[k*AZD_CH_W+:AZD_CH_W] <= cm_out_segs[k*SEG_W+SEG_CH+:AZD_CH_W];
        cw_seg_lo[k*AZD_POS_W+:AZD_POS_W] <= cm_out_segs[k*SEG_W+SEG_LO+:AZD_POS_W];
        cw_seg_n[k*N_W+:N_W] <= cm_out_segs[k*SEG_W+SEG_N+:N_W];
        cw_seg_first[k] <= cm_out_segs[k*SEG_W+SEG_FIRST];
        cw_seg_sop[k] <= cm_out_segs[k*SEG_W+SEG_SOP];
        cw_seg_last[k] <= cm_out_segs[k*SEG_W+SEG_LAST];
        cw_seg_eop[k] <= cm_out_segs[k*SEG_W+SEG_EOP];
        cw_seg_bytes[k*BYTES_W+:BYTES_W] <= cm_out_segs[k*SEG_W+SEG_BYTES+:BYTES_W];
        cw_seg_err[k] <= cm_out_segs[k*SEG_W+SEG_ERR];
      end
    end
  end

  // the commit point stays on beat boundaries, so a replay always resumes at word 0
  assign cm_commit_pos = {AZD_POS_W{1'b0}};

endmodule
