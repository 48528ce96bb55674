module azd_rx_lists (
    clk,
    rst_n,
    ap_v,
    ap_ch,
    ap_id,
    ap_desc,
    ap_close,
    rn_we,
    rn_addr,
    rn_data,
    chan_ready,
    bf_pop,
    bf_v,
    bf_ch,
    bf_row,
    bf_next,
    bf_desc,
    bf_close
);

  // shared constants, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PORTS = 3;
  localparam integer LCH_W = AZD_TDEST_W;
  localparam integer SLOT_W = 2;
  localparam integer SLOTS = 4;
  localparam integer ID_W = AZD_POOL_ROW_W + SLOT_W;
  localparam integer IDS = AZD_POOL_ROWS * SLOTS;
  localparam integer CNT_W = ID_W + 1;
  localparam integer DESC_W = 17;
  localparam integer BF_DEPTH = 4;
  localparam integer BF_W = LCH_W + 2 * AZD_POOL_ROW_W + DESC_W + 1;
  localparam integer D_CP = 16;

  input wire clk;
  input wire rst_n;
  input wire [PORTS-1:0] ap_v;
  input wire [PORTS*LCH_W-1:0] ap_ch;
  input wire [PORTS*ID_W-1:0] ap_id;
  input wire [PORTS*DESC_W-1:0] ap_desc;
  input wire [AZD_SLICE_CHANNELS-1:0] ap_close;
  input wire rn_we;
  input wire [AZD_POOL_ROW_W-1:0] rn_addr;
  input wire [AZD_POOL_ROW_W-1:0] rn_data;
  input wire [AZD_SLICE_CHANNELS-1:0] chan_ready;
  input wire bf_pop;
  output wire bf_v;
  output wire [LCH_W-1:0] bf_ch;
  output wire [AZD_POOL_ROW_W-1:0] bf_row;
  output wire [AZD_POOL_ROW_W-1:0] bf_next;
  output wire [DESC_W-1:0] bf_desc;
  output wire bf_close;

  // per-channel lists
  reg [CNT_W-1:0] ls_cnt[0:AZD_SLICE_CHANNELS-1];
  reg [ID_W-1:0] ls_head[0:AZD_SLICE_CHANNELS-1];
  reg [ID_W-1:0] ls_tail[0:AZD_SLICE_CHANNELS-1];

  // packets closed by an abort, each behind the bursts its channel holds
  reg [AZD_SLICE_CHANNELS-1:0] ls_cpend;
  reg [AZD_SLICE_CHANNELS-1:0] ls_cp_take;
  wire ls_e1_close;

  // live value table: which link bank holds the successor of an entry
  reg [1:0] ls_lvt[0:IDS-1];

  reg [PORTS-1:0] ls_link_we;
  reg [PORTS*ID_W-1:0] ls_pred;
  reg [PORTS-1:0] ls_set_head;
  reg [SLOTS-1:0] ls_desc_we;
  reg [SLOTS*DESC_W-1:0] ls_desc_wd;
  reg [SLOTS*AZD_POOL_ROW_W-1:0] ls_desc_wa;
  wire [PORTS*ID_W-1:0] ls_link_q;
  wire [SLOTS*DESC_W-1:0] ls_desc_q;
  wire [AZD_POOL_ROW_W-1:0] ls_rn_q;

  // arbiter and read stages
  reg [LCH_W-1:0] ls_rr_ptr;
  reg [AZD_SLICE_CHANNELS-1:0] ls_elig;
  reg [AZD_SLICE_CHANNELS-1:0] ls_ap_now;
  reg ls_pick_v;
  reg [LCH_W-1:0] ls_pick;
  reg [LCH_W-1:0] ls_pick_hi;
  reg ls_pick_hi_v;
  reg ls_e1_v;
  reg [LCH_W-1:0] ls_e1_ch;
  reg ls_e2_v;
  reg ls_e2_close;
  reg [LCH_W-1:0] ls_e2_ch;
  reg [ID_W-1:0] ls_e2_id;
  reg [1:0] ls_e2_lvt;
  reg ls_e2_byp;
  reg [ID_W-1:0] ls_e2_byp_id;
  reg ls_byp;
  reg [ID_W-1:0] ls_byp_id;
  wire ls_e1_fwd;
  wire [ID_W-1:0] ls_e1_id;
  wire [ID_W-1:0] ls_e2_next;
  wire [DESC_W-1:0] ls_e2_desc;

  // burst queue toward the egress reader
  reg [BF_W-1:0] ls_bf_mem[0:BF_DEPTH-1];
  reg [1:0] ls_bf_wp;
  reg [1:0] ls_bf_rp;
  reg [2:0] ls_bf_cnt;
  wire [BF_W-1:0] ls_bf_head;
  wire [BF_W-1:0] ls_bf_entry;
  wire ls_bf_byp;
  wire ls_bf_push;
  wire ls_bf_take;
  wire [3:0] ls_bf_commit;

  integer k;
  integer j;
  integer c;
  genvar g;

  // a pop right behind one of its own channel takes the successor read by that pop, since
  // the head register is written only at the end of this cycle
  assign ls_e1_fwd = ls_e2_v && !ls_e2_close && (ls_e2_ch == ls_e1_ch);
  assign ls_e1_id = ls_e1_fwd ? ls_e2_next : ls_head[ls_e1_ch];
  assign ls_e1_close = ls_e1_v && ls_cpend[ls_e1_ch] && (ls_cnt[ls_e1_ch] == 0);

  // append ordering inside one beat
  always @* begin
    ls_link_we = {PORTS{1'b0}};
    ls_pred = {(PORTS * ID_W) {1'b0}};
    ls_set_head = {PORTS{1'b0}};
    ls_desc_we = {SLOTS{1'b0}};
    ls_desc_wd = {(SLOTS * DESC_W) {1'b0}};
    ls_desc_wa = {(SLOTS * AZD_POOL_ROW_W) {1'b0}};
    ls_byp = 1'b0;
    ls_byp_id = {ID_W{1'b0}};
    ls_cp_take = {AZD_SLICE_CHANNELS{1'b0}};
    for (k = 0; k < PORTS; k = k + 1) begin
      if (ap_v[k]) begin
        ls_link_we[k] = (ls_cnt[ap_ch[k*LCH_W+:LCH_W]] != 0);
        ls_pred[k*ID_W+:ID_W] = ls_tail[ap_ch[k*LCH_W+:LCH_W]];
        ls_set_head[k] = (ls_cnt[ap_ch[k*LCH_W+:LCH_W]] == 0) ||
            ((ls_cnt[ap_ch[k*LCH_W+:LCH_W]] == 1) && ls_e1_v && (ls_e1_ch == ap_ch[k*LCH_W+:LCH_W]));
        for (j = 0; j < k; j = j + 1) begin
          if (ap_v[j] && (ap_ch[j*LCH_W+:LCH_W] == ap_ch[k*LCH_W+:LCH_W])) begin
            ls_link_we[k] = 1'b1;
            ls_pred[k*ID_W+:ID_W] = ap_id[j*ID_W+:ID_W];
            ls_set_head[k] = 1'b0;
          end
        end
        ls_desc_we[ap_id[k*ID_W+:SLOT_W]] = 1'b1;
        ls_desc_wd[ap_id[k*ID_W+:SLOT_W]*DESC_W+:DESC_W] = ap_desc[k*DESC_W+:DESC_W];
        // the first burst after an abort carries the close of the old packet
        if (ls_cpend[ap_ch[k*LCH_W+:LCH_W]] && !ls_cp_take[ap_ch[k*LCH_W+:LCH_W]] &&
            !(ls_e1_close && (ls_e1_ch == ap_ch[k*LCH_W+:LCH_W]))) begin
          ls_cp_take[ap_ch[k*LCH_W+:LCH_W]] = 1'b1;
          ls_desc_wd[ap_id[k*ID_W+:SLOT_W]*DESC_W+D_CP] = 1'b1;
        end
        ls_desc_wa[ap_id[k*ID_W+:SLOT_W]*AZD_POOL_ROW_W+:AZD_POOL_ROW_W] =
            ap_id[k*ID_W+SLOT_W+:AZD_POOL_ROW_W];
        if (ls_e1_v && ls_link_we[k] && (ls_pred[k*ID_W+:ID_W] == ls_e1_id)) begin
          ls_byp = 1'b1;
          ls_byp_id = ap_id[k*ID_W+:ID_W];
        end
      end
    end
  end

  // list state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < AZD_SLICE_CHANNELS; c = c + 1) begin
        ls_cnt[c]  <= {CNT_W{1'b0}};
        ls_head[c] <= {ID_W{1'b0}};
        ls_tail[c] <= {ID_W{1'b0}};
      end
      ls_cpend <= {AZD_SLICE_CHANNELS{1'b0}};
    end else begin
      ls_cpend <= (ls_cpend & ~ls_cp_take &
          ~({{(AZD_SLICE_CHANNELS - 1) {1'b0}}, ls_e1_close} << ls_e1_ch)) | ap_close;
      for (c = 0; c < AZD_SLICE_CHANNELS; c = c + 1) begin
        ls_cnt[c] <= ls_cnt[c]
            + {{(CNT_W - 1) {1'b0}}, (ap_v[0] && (ap_ch[0*LCH_W+:LCH_W] == c[LCH_W-1:0]))}
            + {{(CNT_W - 1) {1'b0}}, (ap_v[1] && (ap_ch[1*LCH_W+:LCH_W] == c[LCH_W-1:0]))}
            + {{(CNT_W - 1) {1'b0}}, (ap_v[2] && (ap_ch[2*LCH_W+:LCH_W] == c[LCH_W-1:0]))}
            - {{(CNT_W - 1) {1'b0}}, (ls_e1_v && !ls_e1_close && (ls_e1_ch == c[LCH_W-1:0]))};
      end
      if (ls_e2_v && !ls_e2_close && (ls_cnt[ls_e2_ch] != 0)) ls_head[ls_e2_ch] <= ls_e2_next;
      // later ports win, being later in stream order
      if (ap_v[0]) ls_tail[ap_ch[0*LCH_W+:LCH_W]] <= ap_id[0*ID_W+:ID_W];
      if (ap_v[1]) ls_tail[ap_ch[1*LCH_W+:LCH_W]] <= ap_id[1*ID_W+:ID_W];
      if (ap_v[2]) ls_tail[ap_ch[2*LCH_W+:LCH_W]] <= ap_id[2*ID_W+:ID_W];
      if (ls_set_head[0]) ls_head[ap_ch[0*LCH_W+:LCH_W]] <= ap_id[0*ID_W+:ID_W];
      if (ls_set_head[1]) ls_head[ap_ch[1*LCH_W+:LCH_W]] <= ap_id[1*ID_W+:ID_W];
      if (ls_set_head[2]) ls_head[ap_ch[2*LCH_W+:LCH_W]] <= ap_id[2*ID_W+:ID_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < IDS; c = c + 1) ls_lvt[c] <= 2'd0;
    end else begin
      if (ls_link_we[0]) ls_lvt[ls_pred[0*ID_W+:ID_W]] <= 2'd0;
      if (ls_link_we[1]) ls_lvt[ls_pred[1*ID_W+:ID_W]] <= 2'd1;
      if (ls_link_we[2]) ls_lvt[ls_pred[2*ID_W+:ID_W]] <= 2'd2;
    end
  end

  // link banks, one per append port
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_link
      azd_ram_1r1w #(
          .DEPTH (IDS),
          .WIDTH (ID_W),
          .ADDR_W(ID_W)
      ) ls_link_ram (
          .clk    (clk),
          .wr_en  (ls_link_we[g]),
          .wr_addr(ls_pred[g*ID_W+:ID_W]),
          .wr_data(ap_id[g*ID_W+:ID_W]),
          .rd_en  (ls_e1_v),
          .rd_addr(ls_e1_id),
          .rd_data(ls_link_q[g*ID_W+:ID_W])
      );
    end
    for (g = 0; g < SLOTS; g = g + 1) begin : g_desc
      azd_ram_1r1w #(
          .DEPTH (AZD_POOL_ROWS),
          .WIDTH (DESC_W),
          .ADDR_W(AZD_POOL_ROW_W)
      ) ls_desc_ram (
          .clk    (clk),
          .wr_en  (ls_desc_we[g]),
          .wr_addr(ls_desc_wa[g*AZD_POOL_ROW_W+:AZD_POOL_ROW_W]),
          .wr_data(ls_desc_wd[g*DESC_W+:DESC_W]),
          .rd_en  (ls_e1_v),
          .rd_addr(ls_e1_id[ID_W-1:SLOT_W]),
          .rd_data(ls_desc_q[g*DESC_W+:DESC_W])
      );
    end
  endgenerate

  azd_ram_1r1w #(
      .DEPTH (AZD_POOL_ROWS),
      .WIDTH (AZD_POOL_ROW_W),
      .ADDR_W(AZD_POOL_ROW_W)
  ) ls_rn_ram (
      .clk    (clk),
      .wr_en  (rn_we),
      .wr_addr(rn_addr),
      .wr_data(rn_data),
      .rd_en  (ls_e1_v),
      .rd_addr(ls_e1_id[ID_W-1:SLOT_W]),
      .rd_data(ls_rn_q)
  );

  // round-robin pick over channels with a committed burst and a ready sink
  assign ls_bf_commit = {1'b0, ls_bf_cnt} + {3'b000, ls_e1_v} + {3'b000, ls_e2_v};

  // a burst appended in this cycle can be picked for the next
  always @* begin
    for (c = 0; c < AZD_SLICE_CHANNELS; c = c + 1) begin
      ls_ap_now[c] = 1'b0;
      for (k = 0; k < PORTS; k = k + 1) begin
        if (ap_v[k] && (ap_ch[k*LCH_W+:LCH_W] == c[LCH_W-1:0])) ls_ap_now[c] = 1'b1;
      end
      // the channel in e1 may be picked again when a burst remains behind the one it pops
      ls_elig[c] = ((ls_cnt[c] != 0) || ls_cpend[c] || ls_ap_now[c]) && chan_ready[c] &&
          (!(ls_e1_v && (ls_e1_ch == c[LCH_W-1:0])) || (ls_cnt[c] > 1) ||
           ((ls_cnt[c] == 1) && ls_ap_now[c]));
    end
  end

  always @* begin
    ls_pick_v = 1'b0;
    ls_pick = {LCH_W{1'b0}};
    ls_pick_hi_v = 1'b0;
    ls_pick_hi = {LCH_W{1'b0}};
    for (c = AZD_SLICE_CHANNELS - 1; c >= 0; c = c - 1) begin
      if (ls_elig[c]) begin
        ls_pick_v = 1'b1;
        ls_pick   = c[LCH_W-1:0];
        if (c[LCH_W-1:0] >= ls_rr_ptr) begin
          ls_pick_hi_v = 1'b1;
          ls_pick_hi   = c[LCH_W-1:0];
        end
      end
    end
    if (ls_pick_hi_v) ls_pick = ls_pick_hi;
  end

  // registered pick and head read (e1), then descriptor and successor (e2)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_rr_ptr <= {LCH_W{1'b0}};
      ls_e1_v <= 1'b0;
      ls_e1_ch <= {LCH_W{1'b0}};
      ls_e2_v <= 1'b0;
      ls_e2_close <= 1'b0;
      ls_e2_ch <= {LCH_W{1'b0}};
      ls_e2_id <= {ID_W{1'b0}};
      ls_e2_lvt <= 2'd0;
      ls_e2_byp <= 1'b0;
      ls_e2_byp_id <= {ID_W{1'b0}};
    end else begin
      ls_e1_v <= ls_pick_v && (ls_bf_commit < BF_DEPTH[3:0]);
      if (ls_pick_v && (ls_bf_commit < BF_DEPTH[3:0])) begin
        ls_e1_ch  <= ls_pick;
        ls_rr_ptr <= ls_pick + 1'b1;
      end
      ls_e2_v <= ls_e1_v;
      ls_e2_close <= ls_e1_close;
      ls_e2_ch <= ls_e1_ch;
      ls_e2_id <= ls_e1_id;
      ls_e2_lvt <= ls_lvt[ls_e1_id];
      ls_e2_byp <= ls_byp;
      ls_e2_byp_id <= ls_byp_id;
    end
  end

  // an append in the head-read cycle is not yet in the link bank
  assign ls_e2_next = ls_e2_byp ? ls_e2_byp_id : ls_link_q[ls_e2_lvt*ID_W+:ID_W];
  assign ls_e2_desc = ls_desc_q[ls_e2_id[SLOT_W-1:0]*DESC_W+:DESC_W];

  // burst queue, passed by the entry in e2 when it is empty
  assign ls_bf_entry = ls_e2_close ?
      {1'b1, ls_e2_ch, {(2 * AZD_POOL_ROW_W) {1'b0}}, 1'b1, {(DESC_W - 1) {1'b0}}} :
      {1'b0, ls_e2_ch, ls_e2_id[ID_W-1:SLOT_W], ls_rn_q, ls_e2_desc};
  assign ls_bf_byp = (ls_bf_cnt == 3'd0);
  assign ls_bf_head = ls_bf_byp ? ls_bf_entry : ls_bf_mem[ls_bf_rp];
  assign bf_v = !ls_bf_byp || ls_e2_v;
  assign {bf_close, bf_ch, bf_row, bf_next, bf_desc} = ls_bf_head;
  assign ls_bf_push = ls_e2_v && !(bf_pop && ls_bf_byp);
  assign ls_bf_take = bf_pop && !ls_bf_byp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_bf_wp  <= 2'd0;
      ls_bf_rp  <= 2'd0;
      ls_bf_cnt <= 3'd0;
      for (c = 0; c < BF_DEPTH; c = c + 1) ls_bf_mem[c] <= {BF_W{1'b0}};
    end else begin
      if (ls_bf_push) begin
        ls_bf_mem[ls_bf_wp] <= ls_bf_entry;
        ls_bf_wp <= ls_bf_wp + 1'b1;
      end
      if (ls_bf_take) ls_bf_rp <= ls_bf_rp + 1'b1;
      ls_bf_cnt <= ls_bf_cnt + {2'b00, ls_bf_push} - {2'b00, ls_bf_take};
    end
  end

endmodule
