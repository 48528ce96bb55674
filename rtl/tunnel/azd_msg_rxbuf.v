module azd_msg_rxbuf (
    clk,
    rst_n,
    cw_valid,
    cw_data,
    cw_seg_v,
    cw_seg_ch,
    cw_seg_lo,
    cw_seg_n,
    cw_seg_first,
    cw_seg_sop,
    cw_seg_eop,
    cw_abort,
    mb_room,
    mb_words,
    mb_rd_valid,
    mb_rd_data,
    mb_rd_pop,
    mb_flush
);

  `include "azd_defs.vh"

  parameter integer DEPTH = AZD_MSG_DEPTH;
  parameter integer ADDR_W = $clog2(DEPTH);

  localparam integer SEGS = 3;
  localparam integer N_W = AZD_POS_W + 1;
  localparam integer CNT_W = 14;
  // room is advertised for the message committed in this cycle and the one still on its way
  localparam integer ROOM_WORDS = 2;

  input wire clk;
  input wire rst_n;
  input wire cw_valid;
  input wire [AZD_BEAT_W-1:0] cw_data;
  input wire [SEGS-1:0] cw_seg_v;
  input wire [SEGS*AZD_CH_W-1:0] cw_seg_ch;
  input wire [SEGS*AZD_POS_W-1:0] cw_seg_lo;
  input wire [SEGS*N_W-1:0] cw_seg_n;
  input wire [SEGS-1:0] cw_seg_first;
  input wire [SEGS-1:0] cw_seg_sop;
  input wire [SEGS-1:0] cw_seg_eop;
  input wire cw_abort;
  output reg mb_room;
  output reg [CNT_W-1:0] mb_words;
  output wire mb_rd_valid;
  output wire [AZD_DB_W-1:0] mb_rd_data;
  input wire mb_rd_pop;
  input wire mb_flush;

  integer k;

  // message word of this beat, from the segment of channel 66 that carries one
  reg mb_open;
  reg wr_open;
  reg wr_match;
  reg wr_take;
  reg wr_en;
  reg [AZD_POS_W-1:0] wr_pos;

  always @* begin
    wr_open = mb_open;
    wr_en   = 1'b0;
    wr_pos  = {AZD_POS_W{1'b0}};
    for (k = 0; k < SEGS; k = k + 1) begin
      wr_match = cw_valid && cw_seg_v[k] && (cw_seg_ch[k*AZD_CH_W+:AZD_CH_W] == AZD_CH_MSG[AZD_CH_W-1:0]);
      wr_take = wr_match && ((cw_seg_first[k] && cw_seg_sop[k]) || wr_open);
      if (wr_take && !wr_en && (cw_seg_n[k*N_W+:N_W] != {N_W{1'b0}})) begin
        wr_en  = 1'b1;
        wr_pos = cw_seg_lo[k*AZD_POS_W+:AZD_POS_W];
      end
      if (wr_take) wr_open = !cw_seg_eop[k];
    end
    if (cw_abort) wr_open = 1'b0;
  end

  wire [AZD_DB_W-1:0] wr_data = cw_data[wr_pos*AZD_WORD_W+:AZD_DB_W];
  wire wr_push = wr_en && !mb_flush;

  // storage, read one cycle after the fetch
  reg [ADDR_W-1:0] mb_wr_addr;
  reg [ADDR_W-1:0] mb_fe_addr;
  reg [CNT_W-1:0] mb_ram_words;
  reg mb_fe_q;
  wire [AZD_DB_W-1:0] ram_rd_data;

  // two-entry output queue, so that a fetch never waits for the pop
  reg [AZD_DB_W-1:0] oq_mem_q[0:1];
  reg oq_wp_q;
  reg oq_rp_q;
  reg [1:0] oq_cnt_q;

  wire oq_pop = mb_rd_pop && (oq_cnt_q != 2'd0);
  wire [1:0] oq_after = oq_cnt_q + {1'b0, mb_fe_q} - {1'b0, oq_pop};
  wire fe_go = !mb_flush && (mb_ram_words != {CNT_W{1'b0}}) && (oq_after != 2'd2);

  assign mb_rd_valid = oq_cnt_q != 2'd0;
  assign mb_rd_data  = oq_mem_q[oq_rp_q];

  azd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (AZD_DB_W),
      .ADDR_W(ADDR_W)
  ) u_data (
      .clk(clk),
      .wr_en(wr_push),
      .wr_addr(mb_wr_addr),
      .wr_data(wr_data),
      .rd_en(fe_go),
      .rd_addr(mb_fe_addr),
      .rd_data(ram_rd_data)
  );

  // occupancy counts the words in the RAM, in flight from it and queued
  wire [CNT_W-1:0] mb_words_next = mb_words + {{CNT_W - 1{1'b0}}, wr_push} - {{CNT_W - 1{1'b0}}, oq_pop};
  wire [ADDR_W-1:0] wr_addr_next = (mb_wr_addr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} :
      mb_wr_addr + 1'b1;
  wire [ADDR_W-1:0] fe_addr_next = (mb_fe_addr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} :
      mb_fe_addr + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_room <= 1'b0;
      mb_words <= {CNT_W{1'b0}};
      mb_open <= 1'b0;
      mb_wr_addr <= {ADDR_W{1'b0}};
      mb_fe_addr <= {ADDR_W{1'b0}};
      mb_ram_words <= {CNT_W{1'b0}};
      mb_fe_q <= 1'b0;
      oq_wp_q <= 1'b0;
      oq_rp_q <= 1'b0;
      oq_cnt_q <= 2'd0;
    end else if (mb_flush) begin
      mb_room <= 1'b1;
      mb_words <= {CNT_W{1'b0}};
      mb_open <= 1'b0;
      mb_wr_addr <= {ADDR_W{1'b0}};
      mb_fe_addr <= {ADDR_W{1'b0}};
      mb_ram_words <= {CNT_W{1'b0}};
      mb_fe_q <= 1'b0;
      oq_wp_q <= 1'b0;
      oq_rp_q <= 1'b0;
      oq_cnt_q <= 2'd0;
    end else begin
      mb_words <= mb_words_next;
      mb_room  <= (mb_words_next <= DEPTH[CNT_W-1:0] - ROOM_WORDS[CNT_W-1:0]);
      mb_open  <= wr_open;
      if (wr_push) mb_wr_addr <= wr_addr_next;
      if (fe_go) mb_fe_addr <= fe_addr_next;
      mb_ram_words <= mb_ram_words + {{CNT_W - 1{1'b0}}, wr_push} - {{CNT_W - 1{1'b0}}, fe_go};
      mb_fe_q <= fe_go;
      if (mb_fe_q) oq_wp_q <= ~oq_wp_q;
      if (oq_pop) oq_rp_q <= ~oq_rp_q;
      oq_cnt_q <= oq_after;
    end
  end

  always @(posedge clk) begin
    if (mb_fe_q) oq_mem_q[oq_wp_q] <= ram_rd_data;
  end

endmodule
