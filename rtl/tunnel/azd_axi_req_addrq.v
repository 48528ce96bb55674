module azd_axi_req_addrq (
    clk,
    rst_n,
    ev_fail,
    ev_peer,
    aq_push,
    aq_push_hdr,
    aq_push_addr,
    aq_push_drop,
    aq_push_resv,
    aq_room,
    aq_pop,
    aq_valid,
    aq_hdr,
    aq_addr,
    aq_drop,
    aq_resv
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam integer CNT_W = 3;
  localparam integer WORD_W = AZD_WORD_W;
  localparam integer ADDR_W = AZD_AXI_ADDR_W;
  localparam integer ROOM_LIMIT = DEPTH - 1;
  localparam [CNT_W-1:0] ROOM_MAX = ROOM_LIMIT[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ev_fail;
  input wire ev_peer;
  input wire aq_push;
  input wire [WORD_W-1:0] aq_push_hdr;
  input wire [ADDR_W-1:0] aq_push_addr;
  input wire aq_push_drop;
  input wire aq_push_resv;
  output reg aq_room;
  input wire aq_pop;
  output wire aq_valid;
  output wire [WORD_W-1:0] aq_hdr;
  output wire [ADDR_W-1:0] aq_addr;
  output wire aq_drop;
  output wire aq_resv;

  integer i;

  reg [WORD_W-1:0] aq_hdr_q[0:DEPTH-1];
  reg [ADDR_W-1:0] aq_addr_q[0:DEPTH-1];
  reg [DEPTH-1:0] aq_drop_q;
  reg [DEPTH-1:0] aq_resv_q;
  reg [PTR_W-1:0] aq_wp_q;
  reg [PTR_W-1:0] aq_rp_q;
  reg [CNT_W-1:0] aq_cnt_q;

  wire [CNT_W-1:0] aq_cnt_d = aq_cnt_q + {{(CNT_W - 1) {1'b0}}, aq_push} -
      {{(CNT_W - 1) {1'b0}}, aq_pop};

  assign aq_valid = aq_cnt_q != {CNT_W{1'b0}};
  assign aq_hdr   = aq_hdr_q[aq_rp_q];
  assign aq_addr  = aq_addr_q[aq_rp_q];
  assign aq_drop  = aq_drop_q[aq_rp_q];
  assign aq_resv  = aq_resv_q[aq_rp_q];

  // a failure marks every waiting request to be dropped; a peer reset also cancels their
  // reservations, which it releases in one step
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        aq_hdr_q[i]  <= {WORD_W{1'b0}};
        aq_addr_q[i] <= {ADDR_W{1'b0}};
      end
      aq_drop_q <= {DEPTH{1'b0}};
      aq_resv_q <= {DEPTH{1'b0}};
      aq_wp_q   <= {PTR_W{1'b0}};
      aq_rp_q   <= {PTR_W{1'b0}};
      aq_cnt_q  <= {CNT_W{1'b0}};
      aq_room   <= 1'b0;
    end else begin
      if (ev_fail) aq_drop_q <= {DEPTH{1'b1}};
      if (ev_peer) aq_resv_q <= {DEPTH{1'b0}};
      if (aq_push) begin
        aq_hdr_q[aq_wp_q] <= aq_push_hdr;
        aq_addr_q[aq_wp_q] <= aq_push_addr;
        aq_drop_q[aq_wp_q] <= aq_push_drop | ev_fail;
        aq_resv_q[aq_wp_q] <= aq_push_resv & ~ev_peer;
        aq_wp_q <= aq_wp_q + 1'b1;
      end
      if (aq_pop) aq_rp_q <= aq_rp_q + 1'b1;
      aq_cnt_q <= aq_cnt_d;
      aq_room  <= aq_cnt_d <= ROOM_MAX;
    end
  end

endmodule
