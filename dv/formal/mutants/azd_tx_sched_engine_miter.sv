module azd_tx_sched_engine_miter (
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
    pk_pop,
    pk_done_words,
    peer_round,
    peer_round_mut
);

  `include "azd_defs.vh"

  localparam int SLOTS = AZD_SLICE_CHANNELS + 1;
  localparam int SLOT_W = 6;
  localparam int REC_W = 12;
  localparam int Q_W = 12;
  localparam int WORDS_W = 5;
  localparam int WIN_W = 8;
  localparam int RND_W = 2;
  localparam int BF_DEPTH = 16;

  input logic clk;
  input logic rst_n;
  input logic [REC_W-1:0] cfg_bmax_b;
  input logic [REC_W-1:0] cfg_bmm_b;
  input logic [REC_W-1:0] cfg_bpm_b;
  input logic cfg_min_en;
  input logic [WIN_W-1:0] cfg_win;
  input logic [SLOTS*Q_W-1:0] sch_quantum;
  input logic [SLOTS-1:0] sch_xon;
  input logic [SLOTS*REC_W-1:0] sch_rec_bytes;
  input logic [SLOTS-1:0] sch_rec_end;
  input logic [SLOTS-1:0] sch_rec_sop;
  input logic [SLOTS*REC_W-1:0] sch_rec2_bytes;
  input logic [SLOTS-1:0] sch_rec2_end;
  input logic [1:0] pk_pop;
  input logic [WORDS_W-1:0] pk_done_words;
  input logic [RND_W-1:0] peer_round;
  input logic [RND_W-1:0] peer_round_mut;

  // outputs of the original [0] and the mutant [1]
  logic take_valid[2];
  logic [SLOT_W-1:0] take_slot[2];
  logic [REC_W-1:0] take_bytes[2];
  logic take_last[2];
  logic rd_valid[2];
  logic [SLOT_W-1:0] rd_slot[2];
  logic [WORDS_W-1:0] rd_words[2];
  logic ck_valid[2];
  logic [SLOT_W-1:0] ck_slot[2];
  logic [WORDS_W-1:0] ck_words[2];
  logic ck_sop[2];
  logic ck_last[2];
  logic ck_eop[2];
  logic [2:0] ck_eopb[2];
  logic [RND_W-1:0] round[2];

  `define AZD_ENG_PORTS(s) \
      .clk(clk), .rst_n(rst_n), .cfg_bmax_b(cfg_bmax_b), .cfg_bmm_b(cfg_bmm_b), \
      .cfg_bpm_b(cfg_bpm_b), .cfg_min_en(cfg_min_en), .cfg_win(cfg_win), \
      .sch_quantum(sch_quantum), .sch_xon(sch_xon), .sch_rec_bytes(sch_rec_bytes), \
      .sch_rec_end(sch_rec_end), .sch_rec_sop(sch_rec_sop), .sch_rec2_bytes(sch_rec2_bytes), \
      .sch_rec2_end(sch_rec2_end), .sch_take_valid(take_valid[s]), .sch_take_slot(take_slot[s]), \
      .sch_take_bytes(take_bytes[s]), .sch_take_last(take_last[s]), .sch_rd_valid(rd_valid[s]), \
      .sch_rd_slot(rd_slot[s]), .sch_rd_words(rd_words[s]), .sch_ck_valid(ck_valid[s]), \
      .sch_ck_slot(ck_slot[s]), .sch_ck_words(ck_words[s]), .sch_ck_sop(ck_sop[s]), \
      .sch_ck_last(ck_last[s]), .sch_ck_eop(ck_eop[s]), .sch_ck_eopb(ck_eopb[s]), \
      .pk_pop(pk_pop), .pk_done_words(pk_done_words), .sch_round(round[s])

  azd_tx_sched_engine u_orig (
      `AZD_ENG_PORTS(0),
      .sch_peer_round(peer_round)
  );
  azd_tx_sched_engine_mut u_mut (
      `AZD_ENG_PORTS(1),
      .sch_peer_round(peer_round_mut)
  );

  // reset in the first cycle, free afterwards
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // cycles since reset, saturating; phase 0 is reset and the first cycle after it
  logic [1:0] phase = 2'd0;
  always_ff @(posedge clk) phase <= !rst_n ? 2'd0 : phase + {1'b0, phase != 2'd3};
  wire in_phase0 = !rst_n || phase == 2'd0;
  wire [RND_W-1:0] phase_round = in_phase0 ? 2'd0 : phase;
  wire [RND_W-1:0] lag = in_phase0 ? 2'd0 : ((phase == 2'd1) ? 2'd1 : 2'd2);

  // the scheduler's configuration registers hold their reset values in phase 0, and the
  // queues leave reset with the scheduler and show no record in its first cycle
  always_comb begin
    if (in_phase0) begin
      assume (cfg_bmax_b != '0 && cfg_bpm_b != '0 && !cfg_min_en);
      assume (sch_rec_bytes == '0 && sch_rec_end == '0 && sch_rec2_bytes == '0 && sch_rec2_end == '0);
    end
  end

  // the peer engine is the same engine with the same fault, so it is assumed to do what this
  // one is proved to do below: count one round per cycle for three cycles after reset, the
  // mutant behind by the same amount; the round leaves a register, so the circular argument
  // holds cycle by cycle
  always_comb begin
    if (in_phase0 || phase != 2'd3) assume (peer_round == phase_round);
    assume (peer_round_mut == peer_round - lag);
  end

  // every output equal in every cycle, and the round as assumed of the peer
  always_comb begin
    assert (take_valid[0] == take_valid[1]);
    assert (take_slot[0] == take_slot[1]);
    assert (take_bytes[0] == take_bytes[1]);
    assert (take_last[0] == take_last[1]);
    assert (rd_valid[0] == rd_valid[1]);
    assert (rd_slot[0] == rd_slot[1]);
    assert (rd_words[0] == rd_words[1]);
    assert (ck_valid[0] == ck_valid[1]);
    assert (ck_slot[0] == ck_slot[1]);
    assert (ck_words[0] == ck_words[1]);
    assert (ck_sop[0] == ck_sop[1]);
    assert (ck_last[0] == ck_last[1]);
    assert (ck_eop[0] == ck_eop[1]);
    assert (ck_eopb[0] == ck_eopb[1]);
    if (in_phase0 || phase != 2'd3) assert (round[0] == phase_round);
    assert (round[1] == round[0] - lag);
  end

  // a burst is issued in some trace, so the assumptions leave room for traffic
  always_comb if (!in_phase0) cover (take_valid[0] && rd_valid[0]);

  // inductive strengthening: the copies differ in the active flag, the write-back flag and
  // the finished slots for three cycles after reset, and the mutant's round count stays two
  // behind from then on, which the round barrier does not see because the peer trails by
  // the same amount
  always_comb begin
    assert (u_orig.sch_sizable_q == u_mut.sch_sizable_q);
    assert (u_orig.sch_last_q == u_mut.sch_last_q);
    assert (u_orig.sch_multi_q == u_mut.sch_multi_q);
    assert (u_orig.sch_sizable2_q == u_mut.sch_sizable2_q);
    assert (u_orig.sch_last2_q == u_mut.sch_last2_q);
    assert (u_orig.sch_multi2_q == u_mut.sch_multi2_q);
    assert (u_orig.sch_cur_q == u_mut.sch_cur_q);
    assert (u_orig.sch_def_q == u_mut.sch_def_q);
    assert (u_orig.sch_cont_q == u_mut.sch_cont_q);
    assert (u_orig.sch_cont_slot_q == u_mut.sch_cont_slot_q);
    assert (u_orig.sch_cont_eop_q == u_mut.sch_cont_eop_q);
    assert (u_orig.sch_cont_eopb_q == u_mut.sch_cont_eopb_q);
    assert (u_orig.sch_cred_q == u_mut.sch_cred_q);
    assert (u_orig.sch_held_v_q == u_mut.sch_held_v_q);
    assert (u_orig.sch_held_slot_q == u_mut.sch_held_slot_q);
    assert (u_orig.sch_held_last_q == u_mut.sch_held_last_q);
    assert (u_orig.sch_fill_v_q == u_mut.sch_fill_v_q);
    assert (u_orig.sch_srch_q == u_mut.sch_srch_q);
    assert (u_orig.sch_cand_v_q == u_mut.sch_cand_v_q);
    assert (u_orig.sch_cand_q == u_mut.sch_cand_q);
    assert (u_orig.sch_cand_def_q == u_mut.sch_cand_def_q);
    assert (u_orig.sch_got_q == u_mut.sch_got_q);
    assert (u_orig.sch_cur_quantum_q == u_mut.sch_cur_quantum_q);
    assert (u_orig.sch_bf_cnt_q == u_mut.sch_bf_cnt_q);
    assert (u_orig.sch_eng_infl_q == u_mut.sch_eng_infl_q);
    assert (u_orig.sch_part_q == u_mut.sch_part_q);
    assert (u_orig.sch_part_slot_q == u_mut.sch_part_slot_q);
    assert (u_orig.sch_bf_wr_ptr_q == u_mut.sch_bf_wr_ptr_q);
    assert (u_orig.sch_bf_rd_ptr_q == u_mut.sch_bf_rd_ptr_q);
    assert (u_orig.sch_done_q == u_mut.sch_done_q);
    for (int k = 0; k < 2; k++) assert (u_orig.sch_fill_slot_q[k] == u_mut.sch_fill_slot_q[k]);
    for (int k = 0; k < BF_DEPTH; k++) begin
      assert (u_orig.sch_bf_slot_q[k] == u_mut.sch_bf_slot_q[k]);
      assert (u_orig.sch_bf_words_q[k] == u_mut.sch_bf_words_q[k]);
    end
    for (int k = 0; k < SLOTS; k++) begin
      assert (u_orig.sch_size_q[k] == u_mut.sch_size_q[k]);
      assert (u_orig.sch_size2_q[k] == u_mut.sch_size2_q[k]);
      assert (u_orig.sch_infl_q[k] == u_mut.sch_infl_q[k]);
      assert (u_orig.sch_saved_def_q[k] == u_mut.sch_saved_def_q[k]);
      assert (u_orig.sch_def_quantum_q[k] == u_mut.sch_def_quantum_q[k]);
    end
    if (in_phase0 || phase != 2'd3) begin
      assert (!u_orig.sch_act_q && !u_orig.sch_writeback_q && !u_orig.sch_cand_v_q);
      assert (u_orig.sch_fin_q == '0 && u_orig.sch_got_q == '0 && u_orig.sch_cont_q == '0);
      assert (!u_orig.sch_held_v_q && u_orig.sch_fill_v_q == '0);
      assert (u_orig.sch_srch_q == '0 && u_orig.sch_cur_q == '0);
    end
    if (in_phase0) begin
      assert (u_mut.sch_act_q && !u_mut.sch_writeback_q && u_mut.sch_fin_q == '0);
      assert (u_orig.sch_sizable_q == '0 && u_orig.sch_saved_def_q[0] == '0);
    end else if (phase == 2'd1) begin
      assert (!u_mut.sch_act_q && u_mut.sch_writeback_q && u_mut.sch_fin_q == SLOTS'(1));
      assert (u_orig.sch_sizable_q == '0);
    end else if (phase == 2'd2) begin
      assert (!u_mut.sch_act_q && !u_mut.sch_writeback_q && u_mut.sch_fin_q == SLOTS'(1));
    end else begin
      assert (u_orig.sch_act_q == u_mut.sch_act_q);
      assert (u_orig.sch_writeback_q == u_mut.sch_writeback_q);
      assert (u_orig.sch_fin_q == u_mut.sch_fin_q);
    end
  end

endmodule
