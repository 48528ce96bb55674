module azd_rx_lists_chk (
    input logic clk,
    input logic rst_n,
    input logic e1_v,
    input logic e1_cnt_nz,
    input logic [4:0] e1_ch,
    input logic [4:0] e2_ch,
    input logic e2_v,
    input logic e2_close,
    input logic bf_pop,
    input logic bf_v,
    input logic [2:0] bf_cnt,
    input logic [2:0] link_we,
    input logic [32:0] pred_eq,
    input logic e1_close,
    input logic [31:0] cp_take,
    input logic [2:0] ap_v,
    input logic [14:0] ap_ch,
    input logic [32:0] ap_id,
    input logic [10:0] e1_id,
    input logic [10:0] e2_next,
    input logic [11:0] cnt[32],
    input logic [10:0] head[32],
    input logic [10:0] tail[32],
    input logic [10:0] link_pred[3],
    input logic [8:0] bf_row,
    input logic bf_close,
    input logic [4:0] bf_ch
);

  localparam int BfDepth = 4;
  localparam int Ports = 3;
  localparam int Channels = 32;
  localparam int Ids = 2048;
  localparam int IdW = 11;
  localparam int LchW = 5;
  localparam int CntW = 12;
  localparam int SlotW = 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // list integrity
  a_pop_nonempty :
  assert property (e1_v |-> e1_cnt_nz);

  // back-to-back pops of one channel follow a burst, never a close job
  a_back_to_back :
  assert property (e1_v && e2_v && (e1_ch == e2_ch) |-> !e2_close && !e1_close);

  a_pending_clears :
  assert property (e1_v |=> e2_v);

  a_links_distinct :
  assert property (pred_eq == '0);

  // burst queue
  a_queue_bound :
  assert property (bf_cnt <= BfDepth);

  a_pop_valid :
  assert property (bf_pop |-> bf_v);

  // reference lists: an entry is on the list of its channel from its append until the
  // pop in e1 takes it, at a place counted by the appends and pops of that channel
  logic [Ids-1:0] on_q;
  logic [LchW-1:0] on_ch_q[Ids];
  logic [CntW-1:0] on_pos_q[Ids];
  logic [CntW-1:0] in_q[Channels];
  logic [CntW-1:0] out_q[Channels];
  logic [LchW-1:0] port_ch[Ports];
  logic [IdW-1:0] port_id[Ports];
  logic [CntW-1:0] port_pos[Ports];
  logic [CntW-1:0] in_next[Channels];
  wire pop = e1_v && !e1_close;

  always_comb begin
    for (int c = 0; c < Channels; c++) in_next[c] = in_q[c];
    for (int k = 0; k < Ports; k++) begin
      port_ch[k]  = ap_ch[k*LchW+:LchW];
      port_id[k]  = ap_id[k*IdW+:IdW];
      port_pos[k] = in_next[port_ch[k]];
      if (ap_v[k]) in_next[port_ch[k]] = in_next[port_ch[k]] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_q <= '0;
      for (int c = 0; c < Channels; c++) begin
        in_q[c]  <= '0;
        out_q[c] <= '0;
      end
    end else begin
      if (pop) begin
        on_q[e1_id]  <= 1'b0;
        out_q[e1_ch] <= out_q[e1_ch] + 1'b1;
      end
      for (int k = 0; k < Ports; k++) begin
        if (ap_v[k]) begin
          on_q[port_id[k]] <= 1'b1;
          on_ch_q[port_id[k]] <= port_ch[k];
          on_pos_q[port_id[k]] <= port_pos[k];
        end
      end
      in_q <= in_next;
    end
  end

  // reference of the bursts popped and not yet taken at bf, oldest first
  typedef struct packed {
    logic close;
    logic [LchW-1:0] ch;
    logic [IdW-1:0] id;
  } out_t;
  out_t out_list [$];
  out_t out_head;
  logic out_v;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_list.delete();
    end else begin
      if (bf_pop && out_list.size() != 0) void'(out_list.pop_front());
      if (e1_v) out_list.push_back('{close: e1_close, ch: e1_ch, id: e1_id});
    end
  end

  always_comb begin
    out_v = out_list.size() != 0;
    out_head = out_v ? out_list[0] : '0;
  end

  // a link is written from the last entry of the list or from one appended by a lower port
  // in the same beat
  logic [Ports-1:0] pred_ok;
  always_comb begin
    for (int k = 0; k < Ports; k++) begin
      pred_ok[k] = on_q[link_pred[k]] && on_ch_q[link_pred[k]] == port_ch[k] &&
          on_pos_q[link_pred[k]] == CntW'(port_pos[k] - 1'b1);
      for (int j = 0; j < k; j++) begin
        if (ap_v[j] && port_id[j] == link_pred[k] && port_ch[j] == port_ch[k] &&
            port_pos[j] == CntW'(port_pos[k] - 1'b1))
          pred_ok[k] = 1'b1;
      end
    end
  end

  // head of the next pop
  logic [IdW-1:0] next_head[Channels];
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      next_head[c] = (e2_v && !e2_close && e2_ch == c) ? e2_next : head[c];
    end
  end

  // list ownership
  for (genvar k = 0; k < Ports; k++) begin : g_port
    a_append_free :
    assert property (ap_v[k] |-> !on_q[port_id[k]]);

    for (genvar j = 0; j < k; j++) begin : g_pair
      a_append_distinct :
      assert property (ap_v[k] && ap_v[j] |-> port_id[k] != port_id[j]);
    end

    a_link :
    assert property (link_we[k] |-> pred_ok[k]);
  end

  a_pop_pushed :
  assert property (pop |-> on_q[e1_id] && on_ch_q[e1_id] == e1_ch && on_pos_q[e1_id] == out_q[e1_ch]);

  for (genvar c = 0; c < Channels; c++) begin : g_chan
    a_count :
    assert property (cnt[c] == CntW'(in_q[c] - out_q[c]));

    a_head :
    assert property (cnt[c] != '0 |-> on_q[next_head[c]] && on_ch_q[next_head[c]] == c &&
        on_pos_q[next_head[c]] == out_q[c]);

    a_tail :
    assert property (cnt[c] != '0 |-> on_q[tail[c]] && on_ch_q[tail[c]] == c &&
        on_pos_q[tail[c]] == CntW'(in_q[c] - 1'b1));
  end

  // every burst offered at bf is the oldest popped and not yet taken
  a_out_valid :
  assert property (bf_v == out_v);

  a_out_entry :
  assert property (bf_v |-> bf_close == out_head.close && bf_ch == out_head.ch &&
      (bf_close || bf_row == out_head.id[IdW-1:SlotW]));

  c_two_links :
  cover property ($countones(link_we) >= 2);
  c_close_job :
  cover property (e1_close);
  c_close_taken :
  cover property (cp_take != '0);
  c_back_to_back :
  cover property (e1_v && e2_v && (e1_ch == e2_ch));

endmodule

bind azd_rx_lists azd_rx_lists_chk u_rx_lists_chk (
    .clk(clk),
    .rst_n(rst_n),
    .e1_v(ls_e1_v),
    .e1_cnt_nz((ls_cnt[ls_e1_ch] != 0) || ls_cpend[ls_e1_ch]),
    .e1_ch(ls_e1_ch),
    .e2_ch(ls_e2_ch),
    .e2_v(ls_e2_v),
    .e2_close(ls_e2_close),
    .bf_pop(bf_pop),
    .bf_v(bf_v),
    .bf_cnt(ls_bf_cnt),
    .link_we(ls_link_we),
    .pred_eq({
      30'd0,
      ls_link_we[0] && ls_link_we[1] && (ls_pred[10:0] == ls_pred[21:11]),
      ls_link_we[0] && ls_link_we[2] && (ls_pred[10:0] == ls_pred[32:22]),
      ls_link_we[1] && ls_link_we[2] && (ls_pred[21:11] == ls_pred[32:22])
    }),
    .e1_close(ls_e1_close),
    .cp_take(ls_cp_take),
    .ap_v(ap_v),
    .ap_ch(ap_ch),
    .ap_id(ap_id),
    .e1_id(ls_e1_id),
    .e2_next(ls_e2_next),
    .cnt(ls_cnt),
    .head(ls_head),
    .tail(ls_tail),
    .link_pred('{ls_pred[10:0], ls_pred[21:11], ls_pred[32:22]}),
    .bf_row(bf_row),
    .bf_close(bf_close),
    .bf_ch(bf_ch)
);
