module azd_burst_pack_chk #(
    parameter int FIFO_DEPTH = 8,
    parameter int FIFO_CNT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] ck_valid,
    input logic [FIFO_CNT_W-1:0] cnt0,
    input logic [FIFO_CNT_W-1:0] cnt1,
    input logic [FIFO_CNT_W-1:0] bursts0,
    input logic [FIFO_CNT_W-1:0] bursts1,
    input logic pop0,
    input logic pop1,
    input logic [1:0] out_cnt,
    input logic emit,
    input logic [5:0] fill,
    input logic open,
    input logic open_engine,
    input logic adv,
    input logic [1023:0] beat_data,
    input logic [15:0] beat_ctrl,
    input logic beat_empty,
    input logic [5:0] burst_short,
    input logic place_a,
    input logic place_b,
    input logic place_sop_a,
    input logic place_sop_b,
    input logic [6:0] place_chan_a,
    input logic [6:0] place_chan_b,
    input logic [15:0] msg_cw,
    input logic [15:0] head_burst,
    input logic mg_valid,
    input logic mg_ready,
    input logic [63:0] mg_data,
    input logic [3:0] head_row,
    input logic [3:0] rot_lo0,
    input logic [3:0] rot_hi0,
    input logic [3:0] rot_lo1,
    input logic [3:0] rot_hi1
);

  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // chunk queues never overflow and pop only what they hold
  a_fifo0_room :
  assert property (ck_valid[0] |-> cnt0 < FIFO_CNT_W'(FIFO_DEPTH) || pop0);
  a_fifo1_room :
  assert property (ck_valid[1] |-> cnt1 < FIFO_CNT_W'(FIFO_DEPTH) || pop1);
  a_fifo0_pop :
  assert property (pop0 |-> cnt0 != 0);
  a_fifo1_pop :
  assert property (pop1 |-> cnt1 != 0);
  a_bursts_in_fifo :
  assert property (bursts0 <= cnt0 && bursts1 <= cnt1);

  // a started burst has its next chunk queued, so no idle word ever lands inside it
  a_open_has_chunk :
  assert property (open |-> (open_engine ? cnt1 : cnt0) != 0);
  a_open_means_full_beat :
  assert property (emit && open |-> fill >= 6'd16);

  // a beat is always presented and holds still until it is taken
  a_out_count :
  assert property (out_cnt == 2'd1 || out_cnt == 2'd2);
  a_beat_stable :
  assert property (!adv |=> $stable(beat_data) && $stable(beat_ctrl) && $stable(beat_empty));

  // the head row and the rotation selects are one-hot, since the and-or multiplexers rely on it
  a_head_onehot :
  assert property ($onehot(head_row));
  a_rot_onehot :
  assert property ($onehot(rot_lo0) && $onehot(rot_hi0) && $onehot(rot_lo1) && $onehot(rot_hi1));

  // at most two burst control words in a beat
  function automatic int bursts_in(logic [1023:0] data, logic [15:0] ctrl);
    int n = 0;
    for (int i = 0; i < 16; i++) if (ctrl[i] && data[64*i+62]) n++;
    return n;
  endfunction
  a_two_bursts :
  assert property (bursts_in(beat_data, beat_ctrl) <= 2);

  // at most one doorbell message in a beat
  function automatic int msgs_in(logic [1023:0] data, logic [15:0] ctrl);
    int n = 0;
    for (int i = 0; i < 16; i++) if (ctrl[i] && data[64*i+62] && data[64*i+32+:7] == 7'd66) n++;
    return n;
  endfunction
  a_one_msg :
  assert property (msgs_in(beat_data, beat_ctrl) <= 1);

  // burst control words stay BurstShort apart, each by the value the packer used for it, since
  // a write to BURST reaches words already placed. A placed burst word keeps the value of its
  // placement, a message the value when it is merged, and the word after a message or in whose
  // place a message is merged is spaced like that message or word.
  localparam int PLACED = 16;
  logic [13:0] placed[PLACED];
  logic [3:0] placed_rd;
  logic [3:0] placed_wr;
  logic [4:0] placed_cnt;
  logic after_msg;
  logic [5:0] msg_short;
  int gap_words;

  logic spacing_ok;
  logic order_ok;
  logic [2:0] taken;
  logic after_msg_next;
  logic [5:0] msg_short_next;
  int gap_next;
  always_comb begin
    int need;
    logic [13:0] entry;
    spacing_ok = 1'b1;
    order_ok = 1'b1;
    taken = 3'd0;
    gap_next = gap_words;
    after_msg_next = after_msg;
    msg_short_next = msg_short;
    for (int i = 0; i < 16; i++) begin
      if (beat_ctrl[i] && beat_data[64*i+62]) begin
        entry = placed[4'(placed_rd+4'(taken))];
        if (msg_cw[i] && !head_burst[i]) need = int'(burst_short);
        else if (after_msg_next) need = int'(msg_short_next);
        else need = int'(entry[13:8]);
        if (msg_cw[i]) begin
          after_msg_next = 1'b1;
          msg_short_next = burst_short;
        end else begin
          if (5'(taken) >= placed_cnt || entry[7:0] != {beat_data[64*i+61], beat_data[64*i+32+:7]})
            order_ok = 1'b0;
          after_msg_next = 1'b0;
          taken = taken + 3'd1;
        end
        if (gap_next < need) spacing_ok = 1'b0;
        gap_next = 0;
      end else begin
        gap_next++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_rd  <= 4'd0;
      placed_wr  <= 4'd0;
      placed_cnt <= 5'd0;
      after_msg  <= 1'b0;
      msg_short  <= 6'd0;
      gap_words  <= 64;
    end else begin
      if (place_a) placed[placed_wr] <= {burst_short, place_sop_a, place_chan_a};
      if (place_b) placed[4'(placed_wr+4'(place_a))] <= {burst_short, place_sop_b, place_chan_b};
      placed_wr  <= placed_wr + 4'(place_a) + 4'(place_b);
      placed_rd  <= placed_rd + (adv ? 4'(taken) : 4'd0);
      placed_cnt <= placed_cnt + 5'(place_a) + 5'(place_b) - (adv ? 5'(taken) : 5'd0);
      if (adv) begin
        after_msg <= after_msg_next;
        msg_short <= msg_short_next;
        gap_words <= gap_next;
      end
    end
  end

  a_burst_spacing :
  assert property (adv |-> spacing_ok);
  // every burst word that leaves, other than a message, is the next one placed
  a_burst_placed :
  assert property (adv |-> order_ok);
  a_placed_bound :
  assert property (placed_cnt <= 5'(PLACED));

  // doorbell handshake
  a_msg_hold :
  assert property (mg_valid && !mg_ready |=> mg_valid && $stable(mg_data));

endmodule

bind azd_burst_pack azd_burst_pack_chk #(
    .FIFO_CNT_W(FIFO_CNT_W)
) u_burst_pack_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ck_valid(sch_ck_valid),
    .cnt0(pk_cnt[0]),
    .cnt1(pk_cnt[1]),
    .bursts0(pk_bursts[0]),
    .bursts1(pk_bursts[1]),
    .pop0(pk_pop[0]),
    .pop1(pk_pop[1]),
    .out_cnt(pk_out_cnt_q),
    .emit(pk_emit_q),
    .fill(pk_fill_q),
    .open(pk_open_q),
    .open_engine(pk_open_engine_q),
    .adv(pk_adv),
    .beat_data(pk_beat_data),
    .beat_ctrl(pk_beat_ctrl),
    .beat_empty(pk_beat_empty),
    .burst_short(pk_burst_short_q),
    .place_a(a_start),
    .place_b(b_start),
    .place_sop_a(a_sop),
    .place_sop_b(b_sop),
    .place_chan_a(a_chan),
    .place_chan_b(b_chan),
    .msg_cw(mm_insert ? mm_at : 16'h0000),
    .head_burst(mm_burst),
    .mg_valid(mg_tx_valid),
    .mg_ready(pk_mg_ready),
    .mg_data(mg_tx_data),
    .head_row(pk_head_q),
    .rot_lo0(pa_rot_lo_q[0]),
    .rot_hi0(pa_rot_hi_q[0]),
    .rot_lo1(pa_rot_lo_q[1]),
    .rot_hi1(pa_rot_hi_q[1])
);
