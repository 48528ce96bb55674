module azd_rx_lists_fv (
    clk,
    ap_v_in,
    ap_ch_in,
    ap_id_in,
    ap_desc_in,
    ap_close_in,
    rn_we_in,
    rn_addr_in,
    rn_data_in,
    chan_ready_in,
    bf_pop_in
);

  `include "azd_defs.vh"

  localparam int PORTS = 3;
  localparam int CHANNELS = AZD_SLICE_CHANNELS;
  localparam int LCH_W = AZD_TDEST_W;
  localparam int ROW_W = AZD_POOL_ROW_W;
  localparam int SLOT_W = 2;
  localparam int ID_W = ROW_W + SLOT_W;
  localparam int IDS = AZD_POOL_ROWS * 4;
  localparam int CNT_W = ID_W + 1;
  localparam int DESC_W = 17;
  localparam int BF_DEPTH = 4;
  localparam int OUT_DEPTH = BF_DEPTH + 1;

  input logic clk;
  input logic [PORTS-1:0] ap_v_in;
  input logic [PORTS*LCH_W-1:0] ap_ch_in;
  input logic [PORTS*ID_W-1:0] ap_id_in;
  input logic [PORTS*DESC_W-1:0] ap_desc_in;
  input logic [CHANNELS-1:0] ap_close_in;
  input logic rn_we_in;
  input logic [ROW_W-1:0] rn_addr_in;
  input logic [ROW_W-1:0] rn_data_in;
  input logic [CHANNELS-1:0] chan_ready_in;
  input logic bf_pop_in;

  logic init_q = 1'b1;
  logic rst_n;
  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic bf_v;
  logic [LCH_W-1:0] bf_ch;
  logic [ROW_W-1:0] bf_row;
  logic [ROW_W-1:0] bf_next;
  logic [DESC_W-1:0] bf_desc;
  logic bf_close;

  azd_rx_lists u_lists (
      .clk       (clk),
      .rst_n     (rst_n),
      .ap_v      (ap_v_in),
      .ap_ch     (ap_ch_in),
      .ap_id     (ap_id_in),
      .ap_desc   (ap_desc_in),
      .ap_close  (ap_close_in),
      .rn_we     (rn_we_in),
      .rn_addr   (rn_addr_in),
      .rn_data   (rn_data_in),
      .chan_ready(chan_ready_in),
      .bf_pop    (bf_pop_in),
      .bf_v      (bf_v),
      .bf_ch     (bf_ch),
      .bf_row    (bf_row),
      .bf_next   (bf_next),
      .bf_desc   (bf_desc),
      .bf_close  (bf_close)
  );

  // append ports and the pop in e1
  logic [LCH_W-1:0] ap_ch[PORTS];
  logic [ ID_W-1:0] ap_id[PORTS];
  always_comb begin
    for (int k = 0; k < PORTS; k++) begin
      ap_ch[k] = ap_ch_in[k*LCH_W+:LCH_W];
      ap_id[k] = ap_id_in[k*ID_W+:ID_W];
    end
  end

  wire pop = u_lists.ls_e1_v && !u_lists.ls_e1_close;
  wire [LCH_W-1:0] pop_ch = u_lists.ls_e1_ch;
  wire [ID_W-1:0] pop_id = u_lists.ls_e1_id;

  // reference lists: an entry is on the list of its channel from its append until a pop in
  // e1 takes it, at its place counted from the head, and each list keeps its length
  logic [IDS-1:0] on_q;
  logic [LCH_W-1:0] on_ch_q[IDS];
  logic [CNT_W-1:0] on_rank_q[IDS];
  logic [CNT_W-1:0] count[CHANNELS];

  logic [CNT_W-1:0] ap_rank[PORTS];
  logic [CNT_W-1:0] count_next[CHANNELS];
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) count_next[c] = count[c] - CNT_W'(pop && pop_ch == c);
    for (int k = 0; k < PORTS; k++) begin
      ap_rank[k] = count_next[ap_ch[k]];
      if (ap_v_in[k]) count_next[ap_ch[k]] = count_next[ap_ch[k]] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      on_q <= '0;
      for (int r = 0; r < IDS; r++) begin
        on_ch_q[r]   <= '0;
        on_rank_q[r] <= '0;
      end
      for (int c = 0; c < CHANNELS; c++) count[c] <= '0;
    end else begin
      count <= count_next;
      for (int r = 0; r < IDS; r++) begin
        if (pop && on_ch_q[r] == pop_ch) on_rank_q[r] <= on_rank_q[r] - 1'b1;
      end
      if (pop) on_q[pop_id] <= 1'b0;
      for (int k = 0; k < PORTS; k++) begin
        if (ap_v_in[k]) begin
          on_q[ap_id[k]] <= 1'b1;
          on_ch_q[ap_id[k]] <= ap_ch[k];
          on_rank_q[ap_id[k]] <= ap_rank[k];
        end
      end
    end
  end

  // reference of the pop stages and the burst queue: every burst popped in e1 and not yet
  // taken at bf, oldest first
  logic [OUT_DEPTH-1:0] out_v_q;
  logic [OUT_DEPTH-1:0] out_close_q;
  logic [LCH_W-1:0] out_ch_q[OUT_DEPTH];
  logic [ID_W-1:0] out_id_q[OUT_DEPTH];
  wire [2:0] out_cnt = 3'($countones(out_v_q));
  wire take = bf_pop_in && bf_v;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_v_q <= '0;
      out_close_q <= '0;
      for (int i = 0; i < OUT_DEPTH; i++) begin
        out_ch_q[i] <= '0;
        out_id_q[i] <= '0;
      end
    end else begin
      automatic logic [OUT_DEPTH-1:0] v = out_v_q;
      automatic logic [OUT_DEPTH-1:0] cl = out_close_q;
      automatic logic [LCH_W-1:0] ch[OUT_DEPTH] = out_ch_q;
      automatic logic [ID_W-1:0] id[OUT_DEPTH] = out_id_q;
      if (take) begin
        for (int i = 0; i < OUT_DEPTH - 1; i++) begin
          v[i]  = v[i+1];
          cl[i] = cl[i+1];
          ch[i] = ch[i+1];
          id[i] = id[i+1];
        end
        v[OUT_DEPTH-1] = 1'b0;
      end
      if (u_lists.ls_e1_v) begin
        for (int i = OUT_DEPTH - 1; i >= 0; i--) begin
          if (!v[i] && (i == 0 || v[i-1])) begin
            v[i]  = 1'b1;
            cl[i] = u_lists.ls_e1_close;
            ch[i] = pop_ch;
            id[i] = pop_id;
          end
        end
      end
      out_v_q <= v;
      out_close_q <= cl;
      out_ch_q <= ch;
      out_id_q <= id;
    end
  end

  // the reassembly unit appends only entries that are on no list, each once per beat, and
  // takes a burst only when one is offered
  always_comb begin
    if (!rst_n) assume (ap_v_in == '0 && !bf_pop_in);
    for (int k = 0; k < PORTS; k++) begin
      if (ap_v_in[k]) begin
        assume (!on_q[ap_id[k]]);
        for (int j = 0; j < k; j++) begin
          if (ap_v_in[j]) assume (ap_id[j] != ap_id[k]);
        end
      end
    end
    if (bf_pop_in) assume (bf_v);
    // implied by the rule above, since a list holds distinct entries, and stated so that the
    // induction need not count them
    for (int c = 0; c < CHANNELS; c++) assume (count_next[c] <= CNT_W'(IDS));
  end

  // the head each channel pops next, and the link banks
  logic [ID_W-1:0] head[CHANNELS];
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      head[c] = u_lists.ls_head[c];
      if (u_lists.ls_e2_v && !u_lists.ls_e2_close && u_lists.ls_e2_ch == c)
        head[c] = u_lists.ls_e2_next;
    end
  end

  logic [ID_W-1:0] link[3][IDS];
  always_comb begin
    for (int r = 0; r < IDS; r++) begin
      link[0][r] = u_lists.g_link[0].ls_link_ram.g_flop.mem[r];
      link[1][r] = u_lists.g_link[1].ls_link_ram.g_flop.mem[r];
      link[2][r] = u_lists.g_link[2].ls_link_ram.g_flop.mem[r];
    end
  end

  // list rules
  always_comb begin
    if (rst_n) begin
      // every popped entry was appended to its channel and is the oldest on it
      if (pop)
        a_pop_pushed :
        assert (on_q[pop_id] && on_ch_q[pop_id] == pop_ch && on_rank_q[pop_id] == '0);

      // every burst offered at bf is the oldest popped and not yet taken
      a_out_valid : assert (bf_v == out_v_q[0]);
      if (bf_v) begin
        a_out_close : assert (bf_close == out_close_q[0]);
        a_out_ch : assert (bf_ch == out_ch_q[0]);
        if (!bf_close) a_out_row : assert (bf_row == out_id_q[0][ID_W-1:SLOT_W]);
      end

      for (int c = 0; c < CHANNELS; c++) begin
        // no entry is lost: each list holds exactly the entries appended and not yet popped,
        // from its head through the link banks to its tail
        assert (u_lists.ls_cnt[c] == count[c]);
        if (count[c] != '0) begin
          assert (on_q[head[c]] && on_ch_q[head[c]] == c && on_rank_q[head[c]] == '0);
          assert (on_q[u_lists.ls_tail[c]] && on_ch_q[u_lists.ls_tail[c]] == c &&
                  on_rank_q[u_lists.ls_tail[c]] == CNT_W'(count[c] - 1'b1));
        end
      end

      // a row is on at most one list: the link of every entry but the last of its list names
      // the next entry of the same list
      for (int r = 0; r < IDS; r++) begin
        if (on_q[r] && on_rank_q[r] != CNT_W'(count[on_ch_q[r]] - 1'b1)) begin
          assert (on_q[link[u_lists.ls_lvt[r]][r]] &&
                  on_ch_q[link[u_lists.ls_lvt[r]][r]] == on_ch_q[r] &&
                  on_rank_q[link[u_lists.ls_lvt[r]][r]] == CNT_W'(on_rank_q[r] + 1'b1));
        end
      end
    end
  end

  // inductive strengthening: the places of the entries of a list are distinct and inside
  // the list, the reference of the pop stages matches e2 and the burst queue, and the queue
  // leaves room for every pop in flight
  wire [2:0] bf_cnt = u_lists.ls_bf_cnt;
  wire e2_v = u_lists.ls_e2_v;
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        assert (count[c] <= CNT_W'(IDS));
      end
      for (int r = 0; r < IDS; r++) begin
        if (on_q[r]) begin
          assert (on_rank_q[r] < count[on_ch_q[r]]);
          for (int s = r + 1; s < IDS; s++) begin
            if (on_q[s] && on_ch_q[s] == on_ch_q[r]) assert (on_rank_q[s] != on_rank_q[r]);
          end
        end
      end

      if (u_lists.ls_e1_v)
        assert (u_lists.ls_cnt[u_lists.ls_e1_ch] != '0 || u_lists.ls_cpend[u_lists.ls_e1_ch]);
      assert ({1'b0, bf_cnt} + 4'(u_lists.ls_e1_v) + 4'(e2_v) <= 4'(BF_DEPTH));
      assert (u_lists.ls_bf_wp - u_lists.ls_bf_rp == bf_cnt[1:0]);
      assert (out_cnt == bf_cnt + 3'(e2_v));
      for (int i = 1; i < OUT_DEPTH; i++) assert (!out_v_q[i] || out_v_q[i-1]);
      for (int i = 0; i < BF_DEPTH; i++) begin
        if (i < bf_cnt) begin
          assert (u_lists.ls_bf_mem[2'(u_lists.ls_bf_rp + i)][DESC_W+2*ROW_W+LCH_W] == out_close_q[i]);
          assert (u_lists.ls_bf_mem[2'(u_lists.ls_bf_rp+i)][DESC_W+2*ROW_W+:LCH_W] == out_ch_q[i]);
          if (!out_close_q[i])
            assert (u_lists.ls_bf_mem[2'(u_lists.ls_bf_rp + i)][DESC_W+ROW_W+:ROW_W] ==
                    out_id_q[i][ID_W-1:SLOT_W]);
        end
      end
      if (e2_v) begin
        assert (u_lists.ls_e2_close == out_close_q[bf_cnt]);
        assert (u_lists.ls_e2_ch == out_ch_q[bf_cnt]);
        if (!u_lists.ls_e2_close) assert (u_lists.ls_e2_id == out_id_q[bf_cnt]);
      end
    end
  end

  // three appends to one channel in a beat, back-to-back pops of one channel, a full burst
  // queue, a list that holds every entry, and an entry appended again after it left
  logic [IDS-1:0] left_q;
  always @(posedge clk) begin
    if (!rst_n) left_q <= '0;
    else if (take && !bf_close) left_q[out_id_q[0]] <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      c_three_appends : cover (ap_v_in == 3'b111 && ap_ch[0] == ap_ch[1] && ap_ch[1] == ap_ch[2]);
      c_back_to_back :
      cover (pop && u_lists.ls_e2_v && !u_lists.ls_e2_close && u_lists.ls_e2_ch == pop_ch);
      c_queue_full : cover (bf_cnt == 3'(BF_DEPTH));
      c_close_out : cover (bf_v && bf_close && bf_pop_in);
      c_list_full : cover (count[0] == CNT_W'(IDS));
      c_again : cover (ap_v_in[0] && left_q[ap_id[0]]);
    end
  end

endmodule
