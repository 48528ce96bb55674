module azd_tx_queue_chk #(
    parameter int SLICE = 0,
    parameter int CH = 32,
    parameter int CH_WORDS = 128,
    parameter int CNT_W = 8,
    parameter int RECS = 6,
    parameter int RECN_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic tvalid,
    input logic tready,
    input logic [1023:0] tdata,
    input logic [127:0] tkeep,
    input logic tlast,
    input logic [4:0] tdest,
    input logic [CH-1:0] chan_space,
    input logic [CH*12-1:0] rec_bytes,
    input logic [CH-1:0] rec_end,
    input logic take_valid,
    input logic [4:0] take_chan,
    input logic [11:0] take_bytes,
    input logic take_last,
    input logic rd_valid,
    input logic [4:0] rd_chan,
    input logic [4:0] rd_words,
    input logic [CNT_W-1:0] used[CH],
    input logic [RECN_W-1:0] rec_alloc[CH]
);

  localparam int Words = 16;

  // nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  // no transfer is taken while the unit is in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !tready && chan_space == '0);

  default disable iff (!rst_n || !reset_seen);

  // stream handshake: a pending transfer holds still
  a_hold_valid :
  assert property (tvalid && !tready |=> tvalid);
  a_hold_payload :
  assert property (tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ) && $stable(
      tdest
  ));

  // tkeep contiguous from byte 0, whole words unless last
  function automatic bit keep_ok(logic [127:0] keep, logic last);
    bit seen_zero = 0;
    if (!keep[0]) return 0;
    for (int b = 0; b < 128; b++) begin
      if (!keep[b]) seen_zero = 1;
      else if (seen_zero) return 0;
    end
    if (!last) for (int w = 0; w < Words; w++) if (keep[8*w] && !keep[8*w+7]) return 0;
    return 1;
  endfunction

  a_keep_rules :
  assert property (tvalid |-> keep_ok(tkeep, tlast));

  // queue occupancy never passes the channel's region
  for (genvar c = 0; c < CH; c++) begin : g_ch
    a_no_overflow :
    assert property (used[c] <= CNT_W'(CH_WORDS));
    a_space_means_room :
    assert property (chan_space[c] |-> used[c] <= CNT_W'(CH_WORDS - Words));
    a_records :
    assert property (rec_alloc[c] <= RECN_W'(RECS));
  end

  a_accept_fits :
  assert property (tvalid && tready |-> used[tdest] <= CNT_W'(CH_WORDS - Words));

  // scheduler requests stay inside what the records and the region hold
  a_take_within_head :
  assert property (take_valid |-> take_bytes != 0 && take_bytes <= rec_bytes[take_chan*12+:12]);
  a_take_last_is_end :
  assert property (take_valid && take_last |-> rec_end[take_chan] && take_bytes == rec_bytes[take_chan*12+:12]);
  a_take_whole_words :
  assert property (take_valid && !take_last |-> take_bytes[2:0] == 3'd0);
  a_read_within_queue :
  assert property (rd_valid |-> rd_words != 0 && rd_words <= Words && CNT_W'(rd_words) <= used[rd_chan]);

endmodule

bind azd_tx_queue azd_tx_queue_chk #(
    .SLICE(SLICE),
    .CH(CH),
    .CH_WORDS(CH_WORDS),
    .CNT_W(CNT_W),
    .RECS(RECS),
    .RECN_W(RECN_W)
) u_tx_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata(s_axis_tdata),
    .tkeep(s_axis_tkeep),
    .tlast(s_axis_tlast),
    .tdest(s_axis_tdest),
    .chan_space(txq_chan_space),
    .rec_bytes(txq_rec_bytes),
    .rec_end(txq_rec_end),
    .take_valid(sch_take_valid),
    .take_chan(sch_take_chan),
    .take_bytes(sch_take_bytes),
    .take_last(sch_take_last),
    .rd_valid(sch_rd_valid),
    .rd_chan(sch_rd_chan),
    .rd_words(sch_rd_words),
    .used(txq_used_q),
    .rec_alloc(txq_rec_alloc_q)
);
