module azd_burst_pack_fifo (
    clk,
    rst_n,
    pk_wr,
    pk_wr_data,
    pk_wr_meta,
    pk_wr_last,
    pk_pop,
    pk_cnt,
    pk_bursts,
    pk_head,
    pk_head_data
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer META_W = 22;
  localparam integer FIFO_DEPTH = 8;
  localparam integer FIFO_PTR_W = 3;
  localparam integer FIFO_CNT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire pk_wr;
  input wire [AZD_BEAT_W-1:0] pk_wr_data;
  input wire [META_W-1:0] pk_wr_meta;
  input wire pk_wr_last;
  input wire pk_pop;
  output wire [FIFO_CNT_W-1:0] pk_cnt;
  output wire [FIFO_CNT_W-1:0] pk_bursts;
  output wire [META_W-1:0] pk_head;
  output wire [AZD_BEAT_W-1:0] pk_head_data;

  integer i;

  // descriptions in flops, data in one ram
  reg [META_W-1:0] pk_meta_q[0:FIFO_DEPTH-1];
  reg [FIFO_DEPTH-1:0] pk_last_q;
  reg [FIFO_PTR_W-1:0] pk_wr_ptr_q;
  reg [FIFO_PTR_W-1:0] pk_rd_ptr_q;
  reg [FIFO_CNT_W-1:0] pk_cnt_q;
  reg [FIFO_CNT_W-1:0] pk_bursts_q;
  wire pk_pop_last = pk_pop && pk_last_q[pk_rd_ptr_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_wr_ptr_q <= {FIFO_PTR_W{1'b0}};
      pk_rd_ptr_q <= {FIFO_PTR_W{1'b0}};
      pk_cnt_q <= {FIFO_CNT_W{1'b0}};
      pk_bursts_q <= {FIFO_CNT_W{1'b0}};
      pk_last_q <= {FIFO_DEPTH{1'b0}};
      for (i = 0; i < FIFO_DEPTH; i = i + 1) pk_meta_q[i] <= {META_W{1'b0}};
    end else begin
      if (pk_wr) begin
        pk_meta_q[pk_wr_ptr_q] <= pk_wr_meta;
        pk_last_q[pk_wr_ptr_q] <= pk_wr_last;
        pk_wr_ptr_q <= pk_wr_ptr_q + 1'b1;
      end
      if (pk_pop) pk_rd_ptr_q <= pk_rd_ptr_q + 1'b1;
      pk_cnt_q <= pk_cnt_q + {{(FIFO_CNT_W - 1) {1'b0}}, pk_wr} - {{(FIFO_CNT_W - 1) {1'b0}}, pk_pop};
      pk_bursts_q <= pk_bursts_q + {{(FIFO_CNT_W - 1) {1'b0}}, pk_wr & pk_wr_last} -
          {{(FIFO_CNT_W - 1) {1'b0}}, pk_pop_last};
    end
  end

  // the head is read every cycle, so a chunk popped in one cycle has its words in the next
  azd_ram_1r1w #(
      .DEPTH (FIFO_DEPTH),
      .WIDTH (AZD_BEAT_W),
      .ADDR_W(FIFO_PTR_W)
  ) u_data (
      .clk    (clk),
      .wr_en  (pk_wr),
      .wr_addr(pk_wr_ptr_q),
      .wr_data(pk_wr_data),
      .rd_en  (1'b1),
      .rd_addr(pk_rd_ptr_q),
      .rd_data(pk_head_data)
  );

  assign pk_cnt = pk_cnt_q;
  assign pk_bursts = pk_bursts_q;
  assign pk_head = pk_meta_q[pk_rd_ptr_q];

endmodule
