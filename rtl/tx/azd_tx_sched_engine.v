module azd_tx_sched_engine (
    clk,
    rst_n,
    cfg_bmax_b,
    cfg_bmm_b,
    cfg_bpm_b,
    cfg_min_en,
    cfg_win,
    sch_quantum,
    sch_xon,
    sch_rec_bytes,
    sch_rec_end,
    sch_rec_sop,
    sch_rec2_bytes,
    sch_rec2_end,
    sch_take_valid,
    sch_take_slot,
    sch_take_bytes,
    sch_take_last,
    sch_rd_valid,
    sch_rd_slot,
    sch_rd_words,
    sch_ck_valid,
    sch_ck_slot,
    sch_ck_words,
    sch_ck_sop,
    sch_ck_last,
    sch_ck_eop,
    sch_ck_eopb,
    pk_pop,
    pk_done_words,
    sch_round,
    sch_peer_round
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = AZD_SLICE_CHANNELS + 1;
  localparam integer SLOT_W = 6;
  localparam integer FIND_W = 1 << SLOT_W;
  localparam integer REC_W = 12;
  localparam integer Q_W = 12;
  localparam integer DEF_W = 14;
  localparam integer WORDS_W = 5;
  localparam integer BURST_WORDS_W = 7;
  localparam integer WIN_W = 8;
  localparam integer CRED_W = 4;
  localparam integer CREDITS = 8;
  localparam integer RND_W = 2;
  localparam integer BF_DEPTH = 16;
  localparam integer BF_PTR_W = 4;
  localparam integer BF_CNT_W = 5;
  localparam integer ENG_WIN = 8 * AZD_BEAT_WORDS;
  localparam [DEF_W-1:0] DEF_MAX = {DEF_W{1'b1}};
  localparam [BURST_WORDS_W-1:0] BEAT_BURST_WORDS = AZD_BEAT_WORDS[BURST_WORDS_W-1:0];
  localparam [WORDS_W-1:0] BEAT_WORDS = AZD_BEAT_WORDS[WORDS_W-1:0];
  localparam integer MULTI_BYTES = 8 * AZD_BEAT_WORDS;
  localparam [REC_W-1:0] MULTI_B = MULTI_BYTES[REC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [REC_W-1:0] cfg_bmax_b;
  input wire [REC_W-1:0] cfg_bmm_b;
  input wire [REC_W-1:0] cfg_bpm_b;
  input wire cfg_min_en;
  input wire [WIN_W-1:0] cfg_win;
  input wire [SLOTS*Q_W-1:0] sch_quantum;
  input wire [SLOTS-1:0] sch_xon;
  input wire [SLOTS*REC_W-1:0] sch_rec_bytes;
  input wire [SLOTS-1:0] sch_rec_end;
  input wire [SLOTS-1:0] sch_rec_sop;
  input wire [SLOTS*REC_W-1:0] sch_rec2_bytes;
  input wire [SLOTS-1:0] sch_rec2_end;
  output wire sch_take_valid;
  output wire [SLOT_W-1:0] sch_take_slot;
  output wire [REC_W-1:0] sch_take_bytes;
  output wire sch_take_last;
  output wire sch_rd_valid;
  output wire [SLOT_W-1:0] sch_rd_slot;
  output wire [WORDS_W-1:0] sch_rd_words;
  output reg sch_ck_valid;
  output reg [SLOT_W-1:0] sch_ck_slot;
  output reg [WORDS_W-1:0] sch_ck_words;
  output reg sch_ck_sop;
  output reg sch_ck_last;
  output reg sch_ck_eop;
  output reg [2:0] sch_ck_eopb;
  input wire [1:0] pk_pop;
  input wire [WORDS_W-1:0] pk_done_words;
  output reg [RND_W-1:0] sch_round;
  input wire [RND_W-1:0] sch_peer_round;

  integer i;
  genvar gs;

  // burst sizing per slot, registered from the queue records. A record only grows between
  // takes of its own slot, so a size taken one cycle late still fits; the slot taken in
  // the previous cycle is held out because its record does not show that take yet.
  reg [SLOTS-1:0] sch_sizable_q;
  reg [SLOTS-1:0] sch_last_q;
  reg [SLOTS-1:0] sch_multi_q;
  reg [SLOTS-1:0] sch_sizable2_q;
  reg [SLOTS-1:0] sch_last2_q;
  reg [SLOTS-1:0] sch_multi2_q;
  reg [REC_W-1:0] sch_size2_q[0:SLOTS-1];
  reg [REC_W-1:0] sch_size_q[0:SLOTS-1];
  wire [SLOTS-1:0] sch_elig = sch_sizable_q & sch_xon;

  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_size
      wire [REC_W-1:0] rec_bytes = sch_rec_bytes[gs*REC_W+:REC_W];
      wire rec_end = sch_rec_end[gs];
      wire big = cfg_min_en ? (rec_bytes >= cfg_bpm_b) : (rec_bytes >= cfg_bmax_b);
      wire mid = cfg_min_en && rec_end && (rec_bytes > cfg_bmax_b) && !big;
      wire rest = rec_end && (rec_bytes != {REC_W{1'b0}}) && (rec_bytes <= cfg_bmax_b) && !big;
      wire [REC_W-1:0] size = big ? cfg_bmax_b : (mid ? cfg_bmm_b : rec_bytes);

      // the same for the next packet, used right after a take that finished the head packet
      wire [REC_W-1:0] rec2_bytes = sch_rec2_bytes[gs*REC_W+:REC_W];
      wire rec2_end = sch_rec2_end[gs];
      wire big2 = cfg_min_en ? (rec2_bytes >= cfg_bpm_b) : (rec2_bytes >= cfg_bmax_b);
      wire mid2 = cfg_min_en && rec2_end && (rec2_bytes > cfg_bmax_b) && !big2;
      wire rest2 = rec2_end && (rec2_bytes != {REC_W{1'b0}}) && (rec2_bytes <= cfg_bmax_b) && !big2;
      wire [REC_W-1:0] size2 = big2 ? cfg_bmax_b : (mid2 ? cfg_bmm_b : rec2_bytes);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sch_size_q[gs] <= {REC_W{1'b0}};
          sch_sizable_q[gs] <= 1'b0;
          sch_last_q[gs] <= 1'b0;
          sch_multi_q[gs] <= 1'b0;
          sch_size2_q[gs] <= {REC_W{1'b0}};
          sch_sizable2_q[gs] <= 1'b0;
          sch_last2_q[gs] <= 1'b0;
          sch_multi2_q[gs] <= 1'b0;
        end else begin
          sch_size2_q[gs] <= size2;
          sch_sizable2_q[gs] <= big2 | mid2 | rest2;
          sch_last2_q[gs] <= rec2_end && (rec2_bytes == size2);
          sch_multi2_q[gs] <= size2 > MULTI_B;
          sch_size_q[gs] <= size;
          sch_multi_q[gs] <= size > MULTI_B;
          sch_sizable_q[gs] <= big | mid | rest;
          sch_last_q[gs] <= rec_end && (rec_bytes == size);
        end
      end
    end
  endgenerate

  // engine state
  reg [SLOT_W-1:0] sch_cur_q;
  reg sch_act_q;
  reg [DEF_W-1:0] sch_def_q;
  reg [BURST_WORDS_W-1:0] sch_cont_q;
  reg [SLOT_W-1:0] sch_cont_slot_q;
  reg sch_cont_eop_q;
  reg [2:0] sch_cont_eopb_q;
  reg [CRED_W-1:0] sch_cred_q;
  reg [WIN_W-1:0] sch_infl_q[0:SLOTS-1];
  reg [DEF_W-1:0] sch_saved_def_q[0:SLOTS-1];
  reg [DEF_W-1:0] sch_def_quantum_q[0:SLOTS-1];
  reg sch_held_v_q;
  reg [SLOT_W-1:0] sch_held_slot_q;
  reg [1:0] sch_fill_v_q;
  reg [SLOT_W-1:0] sch_fill_slot_q[0:1];

  // ring search state
  reg [SLOT_W-1:0] sch_srch_q;
  reg sch_writeback_q;
  reg sch_cand_v_q;
  reg [SLOT_W-1:0] sch_cand_q;
  reg [DEF_W-1:0] sch_cand_def_q;

  // deficit plus quantum, saturating, ready for the next visit
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_dq
      wire [DEF_W:0] sum = {1'b0, sch_saved_def_q[gs]} + {{(DEF_W + 1 - Q_W) {1'b0}}, sch_quantum[gs*Q_W+:Q_W]};
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) sch_def_quantum_q[gs] <= {DEF_W{1'b0}};
        else sch_def_quantum_q[gs] <= sum[DEF_W] ? DEF_MAX : sum[DEF_W-1:0];
      end
    end
  endgenerate

  // lowest set slot, as a tree of pairwise selections
  function [SLOT_W:0] first_set;
    input [FIND_W-1:0] mask;
    reg [FIND_W-1:0] hit;
    reg [FIND_W*SLOT_W-1:0] idx;
    integer lvl;
    integer k;
    integer n;
    begin
      hit = mask;
      for (k = 0; k < FIND_W; k = k + 1) idx[k*SLOT_W+:SLOT_W] = k[SLOT_W-1:0];
      n = FIND_W;
      for (lvl = 0; lvl < SLOT_W; lvl = lvl + 1) begin
        n = n >> 1;
        for (k = 0; k < n; k = k + 1) begin
          idx[k*SLOT_W+:SLOT_W] = hit[2*k] ? idx[2*k*SLOT_W+:SLOT_W] : idx[(2*k+1)*SLOT_W+:SLOT_W];
          hit[k] = hit[2*k] | hit[2*k+1];
        end
      end
      first_set = {hit[0], idx[SLOT_W-1:0]};
    end
  endfunction

  // first set slot at or after a search point, else the first set slot
  function [SLOT_W:0] find_circ;
    input [SLOTS-1:0] mask;
    input [SLOT_W-1:0] from;
    reg [FIND_W-1:0] wide;
    reg [  SLOT_W:0] ahead;
    begin
      wide = {{(FIND_W - SLOTS) {1'b0}}, mask};
      ahead = first_set(wide & ({FIND_W{1'b1}} << from));
      find_circ = ahead[SLOT_W] ? ahead : first_set(wide);
    end
  endfunction

  // slots that may still be served in this round; a slot is finished once its deficit ran
  // short or it had nothing to send, and takes its quantum only on its first visit
  reg [SLOTS-1:0] sch_fin_q;
  reg [SLOTS-1:0] sch_got_q;
  wire [SLOTS-1:0] sch_open = sch_elig & ~sch_fin_q;
  wire [SLOTS-1:0] sch_cur_1h = sch_act_q ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << sch_cur_q) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] sch_cand_1h = {{(SLOTS - 1) {1'b0}}, 1'b1} << sch_cand_q;
  wire [SLOT_W-1:0] sch_after_cand = sch_cand_q + 1'b1;

  // candidates for each way the search point can move, selected late
  wire [SLOT_W:0] sch_find_stay = find_circ(sch_open & ~sch_cur_1h, sch_srch_q);
  wire [SLOT_W:0] sch_find_yield = find_circ(sch_open & ~sch_cand_1h, sch_after_cand);
  wire [SLOT_W:0] sch_find_done = find_circ(sch_open & ~sch_cand_1h & ~sch_cur_1h, sch_after_cand);
  wire [SLOT_W:0] sch_find_wrap = find_circ(sch_elig, {SLOT_W{1'b0}});
  wire [SLOT_W-1:0] sch_stay_slot = sch_find_stay[SLOT_W-1:0];
  wire [SLOT_W-1:0] sch_yield_slot = sch_find_yield[SLOT_W-1:0];
  wire [SLOT_W-1:0] sch_done_slot = sch_find_done[SLOT_W-1:0];
  wire [DEF_W-1:0] sch_def_done = sch_got_q[sch_done_slot] ? sch_saved_def_q[sch_done_slot] : sch_def_quantum_q[sch_done_slot];
  wire [DEF_W-1:0] sch_def_wrap = sch_def_quantum_q[sch_find_wrap[SLOT_W-1:0]];

  wire sch_cand_ok = sch_cand_v_q;
  wire sch_no_cand = ~sch_cand_v_q;

  // current and next slot views
  // a slot taken in the previous cycle shows a stale head record; when that take finished
  // the packet, the sizing of the next record stands for it
  reg sch_held_last_q;
  wire sch_cur_held = sch_act_q && sch_held_v_q && (sch_held_slot_q == sch_cur_q);
  wire sch_cur_next = sch_cur_held && sch_held_last_q && sch_sizable2_q[sch_cur_q];
  wire sch_cur_wait = sch_cur_held && !sch_cur_next;
  wire [REC_W-1:0] sch_cur_size = sch_cur_next ? sch_size2_q[sch_cur_q] : sch_size_q[sch_cur_q];
  wire [REC_W-1:0] sch_nxt_size = sch_size_q[sch_cand_q];
  wire sch_cur_last = sch_cur_next ? sch_last2_q[sch_cur_q] : sch_last_q[sch_cur_q];
  wire sch_cur_elig = sch_cur_next ? sch_xon[sch_cur_q] : sch_elig[sch_cur_q];
  wire sch_nxt_last = sch_last_q[sch_cand_q];
  wire [BURST_WORDS_W-1:0] sch_cur_words = sch_cur_size[BURST_WORDS_W+2:3] + {{(BURST_WORDS_W - 1) {1'b0}}, |sch_cur_size[2:0]};
  wire [BURST_WORDS_W-1:0] sch_nxt_words = sch_nxt_size[BURST_WORDS_W+2:3] + {{(BURST_WORDS_W - 1) {1'b0}}, |sch_nxt_size[2:0]};

  wire sch_nxt_held = sch_held_v_q && (sch_held_slot_q == sch_cand_q);
  wire sch_cur_ok = sch_act_q && !sch_cur_wait && sch_cur_elig &&
      (sch_def_q >= {{(DEF_W - REC_W) {1'b0}}, sch_cur_size});
  wire sch_nxt_ok = sch_cand_ok && !sch_nxt_held && sch_elig[sch_cand_q] &&
      (sch_cand_def_q >= {{(DEF_W - REC_W) {1'b0}}, sch_nxt_size});

  // a burst starts only with credits for all its chunks, so that its continuation is never
  // held and the packer may place it before the rest has arrived
  wire sch_cred_ok = sch_cred_q != {CRED_W{1'b0}};
  wire sch_cred2_ok = sch_cred_q >= 2;
  wire sch_cur_multi = sch_cur_next ? sch_multi2_q[sch_cur_q] : sch_multi_q[sch_cur_q];
  wire sch_cur_cred = sch_cur_multi ? sch_cred2_ok : sch_cred_ok;
  wire sch_nxt_cred = sch_multi_q[sch_cand_q] ? sch_cred2_ok : sch_cred_ok;

  // words of each slot between issue and the packer output stay within cfg_win, which
  // bounds what a channel sends after XOFF; the engine as a whole keeps about the
  // pipeline's worth in flight, so that bursts do not queue in front of the packer
  // the words of the head burst that already left are taken off its slot, sch_part_q
  reg [BF_CNT_W-1:0] sch_bf_cnt_q;
  reg [WIN_W-1:0] sch_eng_infl_q;
  reg [BURST_WORDS_W-1:0] sch_part_q;
  reg [SLOT_W-1:0] sch_part_slot_q;
  wire [WIN_W:0] sch_part_words = {{(WIN_W + 1 - BURST_WORDS_W) {1'b0}}, sch_part_q};
  wire [WIN_W:0] sch_eng_lim = ENG_WIN[WIN_W:0] + sch_part_words;
  wire [WIN_W:0] sch_cur_lim = {1'b0, cfg_win} + ((sch_part_slot_q == sch_cur_q) ? sch_part_words : {(WIN_W + 1) {1'b0}});
  wire [WIN_W:0] sch_nxt_lim = {1'b0, cfg_win} + ((sch_part_slot_q == sch_cand_q) ? sch_part_words : {(WIN_W + 1) {1'b0}});
  wire sch_bf_room = sch_bf_cnt_q != BF_DEPTH[BF_CNT_W-1:0];
  wire sch_eng_room_cur = ({1'b0, sch_eng_infl_q} + {{(WIN_W + 1 - BURST_WORDS_W) {1'b0}}, sch_cur_words}) <= sch_eng_lim;
  wire sch_eng_room_nxt = ({1'b0, sch_eng_infl_q} + {{(WIN_W + 1 - BURST_WORDS_W) {1'b0}}, sch_nxt_words}) <= sch_eng_lim;
  wire sch_cur_win = ({1'b0, sch_infl_q[sch_cur_q]} + {{(WIN_W + 1 - BURST_WORDS_W) {1'b0}}, sch_cur_words}) <= sch_cur_lim;
  wire sch_cur_room = sch_bf_room && sch_eng_room_cur && sch_cur_win;
  wire sch_nxt_room = sch_bf_room && sch_eng_room_nxt &&
      (({1'b0, sch_infl_q[sch_cand_q]} + {{(WIN_W + 1 - BURST_WORDS_W) {1'b0}}, sch_nxt_words}) <= sch_nxt_lim);

  wire sch_in_cont = sch_cont_q != {BURST_WORDS_W{1'b0}};

  // a slot alone in its round opens the next round itself, so a lone channel is served back
  // to back: its visit takes the next quantum once the deficit runs low instead of ending
  // and waiting for the round to wrap
  reg [Q_W-1:0] sch_cur_quantum_q;
  wire sch_peer_ok = (sch_round + 1'b1 == sch_peer_round) | (sch_round == sch_peer_round);
  wire sch_alone = sch_act_q & ~sch_cand_v_q & ~sch_writeback_q & sch_peer_ok & sch_elig[sch_cur_q];
  wire [DEF_W:0] sch_def_sum = {1'b0, sch_def_q} + {{(DEF_W + 1 - Q_W) {1'b0}}, sch_cur_quantum_q};
  wire [DEF_W-1:0] sch_def_plus = sch_def_sum[DEF_W] ? DEF_MAX : sch_def_sum[DEF_W-1:0];
  wire [DEF_W-1:0] sch_bmax_def = {{(DEF_W - REC_W) {1'b0}}, cfg_bmax_b};
  wire [DEF_W-1:0] sch_bmax2_def = {{(DEF_W - REC_W - 1) {1'b0}}, cfg_bmax_b, 1'b0};
  wire sch_self_cont = sch_alone & sch_in_cont & (sch_cont_slot_q == sch_cur_q) & (sch_def_q < sch_bmax_def);
  wire sch_self_short = sch_alone & ~sch_in_cont & ~sch_cur_ok & ~sch_cur_wait;

  // a channel held by its own window yields to the next candidate and keeps its deficit
  wire sch_cur_done = sch_act_q & ~sch_cur_ok & ~sch_in_cont & ~sch_cur_wait & ~sch_self_short;
  wire sch_cur_yield = sch_act_q & sch_cur_ok & ~sch_in_cont & ~sch_cur_win;
  wire sch_go_cont = sch_in_cont & sch_cred_ok;
  wire sch_go_cur = ~sch_in_cont & sch_cur_ok & sch_cur_cred & sch_cur_room;
  wire sch_self_take = sch_alone & sch_go_cur & (sch_def_q < sch_bmax2_def);
  wire sch_self_wrap = sch_self_cont | sch_self_short | sch_self_take;
  wire sch_nxt_go = sch_nxt_ok & sch_nxt_cred & sch_nxt_room;
  wire sch_switch = ~sch_in_cont & sch_cand_ok & (sch_cur_done | ~sch_act_q | (sch_cur_yield & sch_nxt_go));
  wire sch_go_nxt = sch_switch & sch_nxt_go;
  // while the current slot is held after its own burst, the candidate fills the cycle
  // from its own deficit and the visit stays where it is
  wire sch_go_fill = ~sch_in_cont & sch_cur_wait & sch_nxt_go;
  wire sch_use_nxt = sch_go_nxt | sch_go_fill;
  wire sch_go_new = sch_go_cur | sch_use_nxt;
  wire [DEF_W-1:0] sch_fill_def = sch_cand_def_q - {{(DEF_W - REC_W) {1'b0}}, sch_nxt_size};

  wire [SLOT_W-1:0] sch_new_slot = sch_use_nxt ? sch_cand_q : sch_cur_q;
  wire [REC_W-1:0] sch_new_size = sch_use_nxt ? sch_nxt_size : sch_cur_size;
  wire [BURST_WORDS_W-1:0] sch_new_words = sch_use_nxt ? sch_nxt_words : sch_cur_words;
  wire sch_new_last = sch_use_nxt ? sch_nxt_last : sch_cur_last;
  wire sch_new_multi = sch_new_words > BEAT_BURST_WORDS;

  // round barrier between the two engines
  // a wrap waits one cycle after a deficit write-back so that the next visit sees it
  wire sch_round_end = ~sch_act_q & sch_no_cand & ~sch_in_cont & ~sch_writeback_q;
  // an engine may run at most one round ahead of its peer
  wire sch_wrap = sch_round_end & sch_peer_ok;

  // requests to the queue
  assign sch_take_valid = sch_go_new;
  assign sch_take_slot = sch_new_slot;
  assign sch_take_bytes = sch_new_size;
  assign sch_take_last = sch_new_last;
  assign sch_rd_valid = sch_go_new | sch_go_cont;
  assign sch_rd_slot = sch_go_cont ? sch_cont_slot_q : sch_new_slot;
  assign sch_rd_words = sch_go_cont ?
      ((sch_cont_q > BEAT_BURST_WORDS) ? BEAT_WORDS : sch_cont_q[WORDS_W-1:0]) :
      (sch_new_multi ? BEAT_WORDS : sch_new_words[WORDS_W-1:0]);

  // the deficit carries over only when the next burst did not fit; a drained, waiting
  // or stopped channel starts its next visit from zero
  wire [DEF_W-1:0] sch_def_wb = sch_elig[sch_cur_q] ? sch_def_q : {DEF_W{1'b0}};

  // a filled slot keeps its deficit outside a visit; clear it once its record, fresh two
  // cycles after the fill, shows it drained or stopped
  wire sch_fill_clr = sch_fill_v_q[1] && !sch_elig[sch_fill_slot_q[1]] &&
      !(sch_act_q && (sch_cur_q == sch_fill_slot_q[1]));
  wire [DEF_W-1:0] sch_def_stay = (sch_go_fill && (sch_stay_slot == sch_cand_q)) ? sch_fill_def :
      (sch_got_q[sch_stay_slot] ? sch_saved_def_q[sch_stay_slot] : sch_def_quantum_q[sch_stay_slot]);
  wire [DEF_W-1:0] sch_def_yield = (sch_act_q && (sch_yield_slot == sch_cur_q)) ? sch_def_wb :
      (sch_got_q[sch_yield_slot] ? sch_saved_def_q[sch_yield_slot] : sch_def_quantum_q[sch_yield_slot]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cur_q <= {SLOT_W{1'b0}};
      sch_act_q <= 1'b0;
      sch_cur_quantum_q <= {Q_W{1'b0}};
      sch_def_q <= {DEF_W{1'b0}};
      sch_cont_q <= {BURST_WORDS_W{1'b0}};
      sch_cont_slot_q <= {SLOT_W{1'b0}};
      sch_cont_eop_q <= 1'b0;
      sch_cont_eopb_q <= 3'd0;
      sch_cred_q <= CREDITS[CRED_W-1:0];
      sch_srch_q <= {SLOT_W{1'b0}};
      sch_writeback_q <= 1'b0;
      sch_cand_v_q <= 1'b0;
      sch_cand_q <= {SLOT_W{1'b0}};
      sch_cand_def_q <= {DEF_W{1'b0}};
      sch_round <= {RND_W{1'b0}};
      sch_fin_q <= {SLOTS{1'b0}};
      sch_got_q <= {SLOTS{1'b0}};
      sch_held_v_q <= 1'b0;
      sch_held_last_q <= 1'b0;
      sch_held_slot_q <= {SLOT_W{1'b0}};
      sch_fill_v_q <= 2'b00;
      sch_fill_slot_q[0] <= {SLOT_W{1'b0}};
      sch_fill_slot_q[1] <= {SLOT_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) sch_saved_def_q[i] <= {DEF_W{1'b0}};
    end else begin
      // hold-out of the slot just taken
      sch_held_v_q <= sch_go_new;
      sch_held_last_q <= sch_new_last;
      sch_held_slot_q <= sch_new_slot;
      sch_fill_v_q <= {sch_fill_v_q[0], sch_go_fill};
      sch_fill_slot_q[0] <= sch_cand_q;
      sch_fill_slot_q[1] <= sch_fill_slot_q[0];
      if (sch_fill_clr) sch_saved_def_q[sch_fill_slot_q[1]] <= {DEF_W{1'b0}};
      if (sch_go_fill) sch_saved_def_q[sch_cand_q] <= sch_fill_def;

      // visit bookkeeping
      if (sch_switch) begin
        if (sch_act_q) sch_saved_def_q[sch_cur_q] <= sch_def_wb;
        sch_cur_q <= sch_cand_q;
        sch_act_q <= 1'b1;
        sch_def_q <= sch_go_nxt ? sch_cand_def_q - {{(DEF_W - REC_W) {1'b0}}, sch_nxt_size} : sch_cand_def_q;
      end else if (sch_cur_done) begin
        sch_saved_def_q[sch_cur_q] <= sch_def_wb;
        sch_act_q <= 1'b0;
      end else if (sch_go_cur) begin
        sch_def_q <= (sch_self_take ? sch_def_plus : sch_def_q) - {{(DEF_W - REC_W) {1'b0}}, sch_cur_size};
      end else if (sch_self_wrap) begin
        sch_def_q <= sch_def_plus;
      end
      if (sch_switch) sch_cur_quantum_q <= sch_quantum[sch_cand_q*Q_W+:Q_W];

      // search point for the ring
      if (sch_switch) sch_srch_q <= sch_cand_q + 1'b1;
      else if (sch_wrap) sch_srch_q <= {SLOT_W{1'b0}};
      else if (sch_self_wrap) sch_srch_q <= sch_cur_q + 1'b1;
      if (sch_switch && sch_cur_done) begin
        sch_cand_v_q <= sch_find_done[SLOT_W];
        sch_cand_q <= sch_done_slot;
        sch_cand_def_q <= sch_def_done;
      end else if (sch_switch) begin
        sch_cand_v_q <= sch_find_yield[SLOT_W];
        sch_cand_q <= sch_yield_slot;
        sch_cand_def_q <= sch_def_yield;
      end else if (sch_wrap) begin
        sch_cand_v_q <= sch_find_wrap[SLOT_W];
        sch_cand_q <= sch_find_wrap[SLOT_W-1:0];
        sch_cand_def_q <= sch_def_wrap;
      end else if (sch_self_wrap) begin
        // the candidate is searched again in the new round
        sch_cand_v_q <= 1'b0;
      end else begin
        sch_cand_v_q <= sch_find_stay[SLOT_W];
        sch_cand_q <= sch_stay_slot;
        sch_cand_def_q <= sch_def_stay;
      end

      // round membership
      if (sch_wrap) begin
        sch_fin_q <= {SLOTS{1'b0}};
        sch_got_q <= {SLOTS{1'b0}};
      end else if (sch_self_wrap) begin
        sch_fin_q <= {SLOTS{1'b0}};
        sch_got_q <= sch_cur_1h;
      end else begin
        sch_fin_q <= sch_fin_q | (sch_cur_done ? sch_cur_1h : {SLOTS{1'b0}});
        sch_got_q <= sch_got_q | ((sch_switch | sch_go_fill) ? sch_cand_1h : {SLOTS{1'b0}});
      end
      if (sch_wrap | sch_self_wrap) sch_round <= sch_round + 1'b1;
      sch_writeback_q <= sch_cur_done | (sch_switch & sch_act_q) | sch_go_fill | sch_fill_clr;

      // burst continuation
      if (sch_go_new) begin
        sch_cont_q <= sch_new_multi ? sch_new_words - BEAT_BURST_WORDS : {BURST_WORDS_W{1'b0}};
        sch_cont_slot_q <= sch_new_slot;
        sch_cont_eop_q <= sch_new_last;
        sch_cont_eopb_q <= sch_new_size[2:0];
      end else if (sch_go_cont) begin
        sch_cont_q <= (sch_cont_q > BEAT_BURST_WORDS) ? sch_cont_q - BEAT_BURST_WORDS : {BURST_WORDS_W{1'b0}};
      end

      // chunk credits
      sch_cred_q <= sch_cred_q - {{(CRED_W - 1) {1'b0}}, sch_rd_valid} + {{(CRED_W - 2) {1'b0}}, pk_pop};
    end
  end

  // issued bursts in order; the packer reports the words it sent for this engine, which
  // retire bursts from the head one per cycle, so a slot count may briefly run high
  reg [SLOT_W-1:0] sch_bf_slot_q[0:BF_DEPTH-1];
  reg [BURST_WORDS_W-1:0] sch_bf_words_q[0:BF_DEPTH-1];
  reg [BF_PTR_W-1:0] sch_bf_wr_ptr_q;
  reg [BF_PTR_W-1:0] sch_bf_rd_ptr_q;
  reg [WIN_W-1:0] sch_done_q;

  wire [WIN_W:0] sch_done_sum = {1'b0, sch_done_q} + {{(WIN_W + 1 - WORDS_W) {1'b0}}, pk_done_words};
  wire [SLOT_W-1:0] sch_bf_head_slot = sch_bf_slot_q[sch_bf_rd_ptr_q];
  wire [BURST_WORDS_W-1:0] sch_bf_head_words = sch_bf_words_q[sch_bf_rd_ptr_q];
  wire sch_retire = (sch_bf_cnt_q != {BF_CNT_W{1'b0}}) &&
      (sch_done_sum >= {{(WIN_W + 1 - BURST_WORDS_W) {1'b0}}, sch_bf_head_words});
  wire [WIN_W-1:0] sch_done_d = sch_retire ?
      sch_done_sum[WIN_W-1:0] - {{(WIN_W - BURST_WORDS_W) {1'b0}}, sch_bf_head_words} : sch_done_sum[WIN_W-1:0];

  // head after this cycle; a burst written now is the head when the list runs empty
  wire [BF_PTR_W-1:0] sch_bf_rd_ptr_d = sch_bf_rd_ptr_q + {{(BF_PTR_W - 1) {1'b0}}, sch_retire};
  wire sch_head_new = sch_go_new && (sch_bf_rd_ptr_d == sch_bf_wr_ptr_q);
  wire [BURST_WORDS_W-1:0] sch_head_words_d = sch_head_new ? sch_new_words : sch_bf_words_q[sch_bf_rd_ptr_d];
  wire [SLOT_W-1:0] sch_head_slot_d = sch_head_new ? sch_new_slot : sch_bf_slot_q[sch_bf_rd_ptr_d];
  wire sch_head_v_d = sch_head_new || (sch_bf_cnt_q > {{(BF_CNT_W - 1) {1'b0}}, sch_retire});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_bf_wr_ptr_q <= {BF_PTR_W{1'b0}};
      sch_bf_rd_ptr_q <= {BF_PTR_W{1'b0}};
      sch_bf_cnt_q <= {BF_CNT_W{1'b0}};
      sch_done_q <= {WIN_W{1'b0}};
      sch_part_q <= {BURST_WORDS_W{1'b0}};
      sch_part_slot_q <= {SLOT_W{1'b0}};
      for (i = 0; i < BF_DEPTH; i = i + 1) begin
        sch_bf_slot_q[i]  <= {SLOT_W{1'b0}};
        sch_bf_words_q[i] <= {BURST_WORDS_W{1'b0}};
      end
      for (i = 0; i < SLOTS; i = i + 1) sch_infl_q[i] <= {WIN_W{1'b0}};
      sch_eng_infl_q <= {WIN_W{1'b0}};
    end else begin
      sch_eng_infl_q <= sch_eng_infl_q + (sch_go_new ? {{(WIN_W - BURST_WORDS_W) {1'b0}}, sch_new_words} : {WIN_W{1'b0}}) -
          (sch_retire ? {{(WIN_W - BURST_WORDS_W) {1'b0}}, sch_bf_head_words} : {WIN_W{1'b0}});
      if (sch_go_new) begin
        sch_bf_slot_q[sch_bf_wr_ptr_q] <= sch_new_slot;
        sch_bf_words_q[sch_bf_wr_ptr_q] <= sch_new_words;
        sch_bf_wr_ptr_q <= sch_bf_wr_ptr_q + 1'b1;
      end
      if (sch_retire) sch_bf_rd_ptr_q <= sch_bf_rd_ptr_q + 1'b1;
      sch_bf_cnt_q <= sch_bf_cnt_q + {{(BF_CNT_W - 1) {1'b0}}, sch_go_new} -
          {{(BF_CNT_W - 1) {1'b0}}, sch_retire};
      sch_done_q <= sch_done_d;
      sch_part_slot_q <= sch_head_slot_d;
      if (!sch_head_v_d) sch_part_q <= {BURST_WORDS_W{1'b0}};
      else if (sch_done_d < {{(WIN_W - BURST_WORDS_W) {1'b0}}, sch_head_words_d})
        sch_part_q <= sch_done_d[BURST_WORDS_W-1:0];
      else sch_part_q <= sch_head_words_d;
      for (i = 0; i < SLOTS; i = i + 1) begin
        sch_infl_q[i] <= sch_infl_q[i] +
            ((sch_go_new && (sch_new_slot == i[SLOT_W-1:0])) ? {{(WIN_W - BURST_WORDS_W) {1'b0}}, sch_new_words} : {WIN_W{1'b0}}) -
            ((sch_retire && (sch_bf_head_slot == i[SLOT_W-1:0])) ? {{(WIN_W - BURST_WORDS_W) {1'b0}}, sch_bf_head_words} : {WIN_W{1'b0}});
      end
    end
  end

  // chunk description, one cycle after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ck_valid <= 1'b0;
      sch_ck_slot  <= {SLOT_W{1'b0}};
      sch_ck_words <= {WORDS_W{1'b0}};
      sch_ck_sop   <= 1'b0;
      sch_ck_last  <= 1'b0;
      sch_ck_eop   <= 1'b0;
      sch_ck_eopb  <= 3'd0;
    end else begin
      sch_ck_valid <= sch_rd_valid;
      if (sch_rd_valid) begin
        sch_ck_slot  <= sch_rd_slot;
        sch_ck_words <= sch_rd_words;
        if (sch_go_cont) begin
          sch_ck_sop  <= 1'b0;
          sch_ck_last <= sch_cont_q <= BEAT_BURST_WORDS;
          sch_ck_eop  <= sch_cont_eop_q && (sch_cont_q <= BEAT_BURST_WORDS);
          sch_ck_eopb <= sch_cont_eopb_q;
        end else begin
          sch_ck_sop  <= sch_rec_sop[sch_new_slot];
          sch_ck_last <= !sch_new_multi;
          sch_ck_eop  <= sch_new_last && !sch_new_multi;
          sch_ck_eopb <= sch_new_size[2:0];
        end
      end
    end
  end

endmodule
