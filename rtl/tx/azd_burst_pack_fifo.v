module azd_burst_pack_fifo (
    clk,
    rst_n,
    pk_wr,
    pk_wr_data,
    pk_wr_meta,
    pk_wr_last,
    pk_pop,
    pk_cnt,
    pk_cb,
    pk_head,
    pk_sec,
    pk_first_data,
    pk_sec_data
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer META_W = 22;
  localparam integer FIFO_DEPTH = 8;
  localparam integer FIFO_PTR_W = 3;
  localparam integer FIFO_CNT_W = 4;
  localparam integer BANK_DEPTH = FIFO_DEPTH / 2;
  localparam integer BANK_ADDR_W = 2;

  input wire clk;
  input wire rst_n;
  input wire pk_wr;
  input wire [AZD_BEAT_W-1:0] pk_wr_data;
  input wire [META_W-1:0] pk_wr_meta;
  input wire pk_wr_last;
  input wire [1:0] pk_pop;
  output wire [FIFO_CNT_W-1:0] pk_cnt;
  output wire [FIFO_CNT_W-1:0] pk_cb;
  output wire [META_W-1:0] pk_head;
  output wire [META_W-1:0] pk_sec;
  output wire [AZD_BEAT_W-1:0] pk_first_data;
  output wire [AZD_BEAT_W-1:0] pk_sec_data;

  integer i;
  genvar gk;

  // descriptions in flops, data in two banks so that two neighbours read together
  reg [META_W-1:0] pk_meta_q[0:FIFO_DEPTH-1];
  reg [FIFO_DEPTH-1:0] pk_last_q;
  reg [FIFO_PTR_W-1:0] pk_wp_q;
  reg [FIFO_PTR_W-1:0] pk_rp_q;
  reg [FIFO_CNT_W-1:0] pk_cnt_q;
  reg [FIFO_CNT_W-1:0] pk_cb_q;
  reg pk_par_q;
  wire [FIFO_PTR_W-1:0] pk_rp1 = pk_rp_q + 1'b1;
  wire [1:0] pk_pop_lasts = {1'b0, (pk_pop != 2'd0) && pk_last_q[pk_rp_q]} +
      {1'b0, pk_pop[1] && pk_last_q[pk_rp1]};
  wire [AZD_BEAT_W-1:0] pk_bank_data[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_wp_q   <= {FIFO_PTR_W{1'b0}};
      pk_rp_q   <= {FIFO_PTR_W{1'b0}};
      pk_cnt_q  <= {FIFO_CNT_W{1'b0}};
      pk_cb_q   <= {FIFO_CNT_W{1'b0}};
      pk_par_q  <= 1'b0;
      pk_last_q <= {FIFO_DEPTH{1'b0}};
      for (i = 0; i < FIFO_DEPTH; i = i + 1) pk_meta_q[i] <= {META_W{1'b0}};
    end else begin
      if (pk_wr) begin
        pk_meta_q[pk_wp_q] <= pk_wr_meta;
        pk_last_q[pk_wp_q] <= pk_wr_last;
        pk_wp_q <= pk_wp_q + 1'b1;
      end
      pk_rp_q <= pk_rp_q + {1'b0, pk_pop};
      pk_cnt_q <= pk_cnt_q + {{(FIFO_CNT_W - 1) {1'b0}}, pk_wr} - {{(FIFO_CNT_W - 2) {1'b0}}, pk_pop};
      pk_cb_q <= pk_cb_q + {{(FIFO_CNT_W - 1) {1'b0}}, pk_wr & pk_wr_last} -
          {{(FIFO_CNT_W - 2) {1'b0}}, pk_pop_lasts};
      pk_par_q <= pk_rp_q[0];
    end
  end

  // both banks read the head and its neighbour every cycle; data follows one cycle later
  generate
    for (gk = 0; gk < 2; gk = gk + 1) begin : g_bank
      wire [FIFO_PTR_W-2:0] rd_addr = (pk_rp_q[0] == gk) ? pk_rp_q[FIFO_PTR_W-1:1] : pk_rp1[FIFO_PTR_W-1:1];
      azd_ram_1r1w #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (AZD_BEAT_W),
          .ADDR_W(BANK_ADDR_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (pk_wr && (pk_wp_q[0] == gk)),
          .wr_addr(pk_wp_q[FIFO_PTR_W-1:1]),
          .wr_data(pk_wr_data),
          .rd_en  (1'b1),
          .rd_addr(rd_addr),
          .rd_data(pk_bank_data[gk])
      );
    end
  endgenerate

  assign pk_cnt = pk_cnt_q;
  assign pk_cb = pk_cb_q;
  assign pk_head = pk_meta_q[pk_rp_q];
  assign pk_sec = pk_meta_q[pk_rp1];
  assign pk_first_data = pk_par_q ? pk_bank_data[1] : pk_bank_data[0];
  assign pk_sec_data = pk_par_q ? pk_bank_data[0] : pk_bank_data[1];

endmodule
