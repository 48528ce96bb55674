module azd_tx_sched_chk #(
    parameter int SLOTS   = 33,
    parameter int CREDITS = 8,
    parameter int WIN_W   = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [11:0] bmax_b,
    input logic [11:0] bmm_b,
    input logic [11:0] bpm_b,
    input logic min_en,
    input logic [WIN_W-1:0] win,
    input logic [SLOTS-1:0] xon,
    input logic [SLOTS*12-1:0] rec_bytes,
    input logic [SLOTS-1:0] rec_end,
    input logic take_valid,
    input logic [5:0] take_slot,
    input logic [11:0] take_bytes,
    input logic take_last,
    input logic rd_valid,
    input logic [4:0] rd_words,
    input logic go_cur,
    input logic [13:0] def,
    input logic [11:0] cur_size,
    input logic in_cont,
    input logic [3:0] cred,
    input logic [1:0] pop,
    input logic [WIN_W-1:0] slot_infl,
    input logic [6:0] part,
    input logic [5:0] part_slot,
    input logic [WIN_W-1:0] part_infl,
    input logic [6:0] new_words,
    input logic [1:0] round,
    input logic [1:0] peer_round
);

  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // XOFF gate: a burst starts only on a channel sampled XON
  a_xoff_gate :
  assert property (take_valid |-> xon[take_slot]);

  // the configuration the sizing stage sampled, a cycle before the take; a burst keeps it when
  // BURST is written while the burst is taken
  logic [11:0] bmax_q, bmm_q, bpm_q;
  logic min_en_q;
  always_ff @(posedge clk) begin
    bmax_q <= bmax_b;
    bmm_q <= bmm_b;
    bpm_q <= bpm_b;
    min_en_q <= min_en;
  end

  // burst sizes: at most BurstMax, whole words unless the packet ends
  a_burst_max :
  assert property (take_valid |-> take_bytes != 0 && take_bytes <= bmax_q);
  a_burst_words :
  assert property (take_valid && !take_last |-> take_bytes[2:0] == 3'd0);
  a_take_within_record :
  assert property (take_valid |-> take_bytes <= rec_bytes[take_slot*12+:12]);

  // the burst follows the BurstMax/BurstMin rule on the record the queue shows now, with
  // the sampled configuration

  logic [11:0] rule_rec_bytes, rule_size;
  logic rule_rec_end, rule_big, rule_mid;
  always_comb begin
    rule_rec_bytes = rec_bytes[take_slot*12+:12];
    rule_rec_end = rec_end[take_slot];
    rule_big = min_en_q ? rule_rec_bytes >= bpm_q : rule_rec_bytes >= bmax_q;
    rule_mid = min_en_q && rule_rec_end && rule_rec_bytes > bmax_q && !rule_big;
    rule_size = rule_big ? bmax_q : (rule_mid ? bmm_q : rule_rec_bytes);
  end

  a_take_rule :
  assert property (take_valid |-> (rule_big || rule_rec_end) && take_bytes == rule_size &&
                   take_last == (rule_rec_end && rule_rec_bytes == rule_size));

  // a slot is taken twice in a row only when the first take finished its packet, since the
  // sizing of the head record lags one take
  a_take_held :
  assert property (take_valid && $past(
      take_valid
  ) && take_slot == $past(
      take_slot
  ) |-> $past(
      take_last
  ));

  // deficit covers every burst of a visit
  a_deficit :
  assert property (go_cur |-> def >= 14'(cur_size));

  // one read per cycle, continuation chunks before a new burst
  a_read_size :
  assert property (rd_valid |-> rd_words != 0 && rd_words <= 5'd16);
  a_no_burst_in_continuation :
  assert property (in_cont |-> !take_valid);

  // chunk credits mirror the packer's queue
  a_credit_bound :
  assert property (cred <= 4'(CREDITS));
  a_credit_used :
  assert property (rd_valid |-> cred != 0);
  a_pop_bound :
  assert property (cred + 4'(pop) <= 4'(CREDITS) + 4'(rd_valid));

  // per-channel window behind the XOFF bound; words of the head burst already sent are off
  a_window :
  assert property (take_valid |-> 9'(slot_infl) + 9'(new_words) <=
                   9'(win) + ((part_slot == take_slot) ? 9'(part) : 9'd0));
  a_part_in_slot :
  assert property (WIN_W'(part) <= part_infl);

  // the two engines stay within one round of each other
  a_rounds :
  assert property (round == peer_round || round == peer_round + 2'd1 || round + 2'd1 == peer_round);

endmodule

bind azd_tx_sched_engine azd_tx_sched_chk #(
    .SLOTS  (SLOTS),
    .CREDITS(CREDITS),
    .WIN_W  (WIN_W)
) u_tx_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bmax_b(cfg_bmax_b),
    .bmm_b(cfg_bmm_b),
    .bpm_b(cfg_bpm_b),
    .min_en(cfg_min_en),
    .win(cfg_win),
    .xon(sch_xon),
    .rec_bytes(sch_rec_bytes),
    .rec_end(sch_rec_end),
    .take_valid(sch_take_valid),
    .take_slot(sch_take_slot),
    .take_bytes(sch_take_bytes),
    .take_last(sch_take_last),
    .rd_valid(sch_rd_valid),
    .rd_words(sch_rd_words),
    .go_cur(sch_go_cur),
    .def(sch_def_q),
    .cur_size(sch_cur_size),
    .in_cont(sch_in_cont),
    .cred(sch_cred_q),
    .pop(pk_pop),
    .slot_infl(sch_infl_q[sch_new_slot]),
    .part(sch_part_q),
    .part_slot(sch_part_slot_q),
    .part_infl(sch_infl_q[sch_part_slot_q]),
    .new_words(sch_new_words),
    .round(sch_round),
    .peer_round(sch_peer_round)
);
