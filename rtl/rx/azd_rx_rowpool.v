module azd_rx_rowpool (
    clk,
    rst_n,
    rp_alloc,
    rp_row,
    rp_avail,
    rp_inc_v,
    rp_inc_row,
    rp_inc_fresh,
    rp_inc_n,
    rp_dec_a_v,
    rp_dec_a_row,
    rp_dec_b_v,
    rp_dec_b_row,
    rs_pool_used,
    rs_room
);

  // shared constants, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RC_W = 5;
  localparam integer USED_W = AZD_POOL_ROW_W + 1;
  // rows kept free while room is advertised: a beat may arrive in the cycle of
  // the room flag or the next, two more are in the input and allocation stages,
  // and one covers a row released too recently to be popped
  localparam integer ROOM_ROWS = 5;

  input wire clk;
  input wire rst_n;
  input wire rp_alloc;
  output wire [AZD_POOL_ROW_W-1:0] rp_row;
  output wire rp_avail;
  input wire rp_inc_v;
  input wire [AZD_POOL_ROW_W-1:0] rp_inc_row;
  input wire rp_inc_fresh;
  input wire [2:0] rp_inc_n;
  input wire rp_dec_a_v;
  input wire [AZD_POOL_ROW_W-1:0] rp_dec_a_row;
  input wire rp_dec_b_v;
  input wire [AZD_POOL_ROW_W-1:0] rp_dec_b_row;
  output reg [USED_W-1:0] rs_pool_used;
  output reg rs_room;

  reg [USED_W-1:0] rp_fresh;
  reg [RC_W-1:0] rp_rc[0:AZD_POOL_ROWS-1];
  reg rp_dec_a_q;
  reg rp_dec_b_q;
  reg [AZD_POOL_ROW_W-1:0] rp_dec_a_row_q;
  reg [AZD_POOL_ROW_W-1:0] rp_dec_b_row_q;
  wire rp_fresh_left;
  wire rp_a_v;
  wire rp_b_v;
  wire [AZD_POOL_ROW_W-1:0] rp_a_row;
  wire [AZD_POOL_ROW_W-1:0] rp_b_row;
  wire rp_pop_a;
  wire rp_pop_b;
  wire rp_rel_a;
  wire rp_rel_b;
  wire [USED_W-1:0] rp_used_nxt;
  integer r;

  // allocation: never-used rows first, then the two release queues
  assign rp_fresh_left = (rp_fresh != AZD_POOL_ROWS[USED_W-1:0]);
  assign rp_row = rp_fresh_left ? rp_fresh[AZD_POOL_ROW_W-1:0] : (rp_a_v ? rp_a_row : rp_b_row);
  assign rp_avail = rp_fresh_left | rp_a_v | rp_b_v;
  assign rp_pop_a = rp_alloc & ~rp_fresh_left & rp_a_v;
  assign rp_pop_b = rp_alloc & ~rp_fresh_left & ~rp_a_v & rp_b_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rp_fresh <= {USED_W{1'b0}};
    else if (rp_alloc && rp_fresh_left) rp_fresh <= rp_fresh + 1'b1;
  end

  // decrements are registered, then applied
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_dec_a_q <= 1'b0;
      rp_dec_b_q <= 1'b0;
      rp_dec_a_row_q <= {AZD_POOL_ROW_W{1'b0}};
      rp_dec_b_row_q <= {AZD_POOL_ROW_W{1'b0}};
    end else begin
      rp_dec_a_q <= rp_dec_a_v;
      rp_dec_b_q <= rp_dec_b_v;
      rp_dec_a_row_q <= rp_dec_a_row;
      rp_dec_b_row_q <= rp_dec_b_row;
    end
  end

  // a row is released when its last segment leaves, unless a segment is added
  // to it in the same cycle
  assign rp_rel_a = rp_dec_a_q && (rp_rc[rp_dec_a_row_q] == 1) &&
      !(rp_inc_v && (rp_inc_row == rp_dec_a_row_q));
  assign rp_rel_b = rp_dec_b_q && (rp_rc[rp_dec_b_row_q] == 1) &&
      !(rp_inc_v && (rp_inc_row == rp_dec_b_row_q));

  // reference counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < AZD_POOL_ROWS; r = r + 1) rp_rc[r] <= {RC_W{1'b0}};
    end else begin
      for (r = 0; r < AZD_POOL_ROWS; r = r + 1) begin
        rp_rc[r] <= ((rp_inc_v && rp_inc_fresh && (rp_inc_row == r[AZD_POOL_ROW_W-1:0])) ? {RC_W{1'b0}} : rp_rc[r])
            + ((rp_inc_v && (rp_inc_row == r[AZD_POOL_ROW_W-1:0])) ? {2'b00, rp_inc_n} : {RC_W{1'b0}})
            - {{(RC_W - 1) {1'b0}}, (rp_dec_a_q && (rp_dec_a_row_q == r[AZD_POOL_ROW_W-1:0]))}
            - {{(RC_W - 1) {1'b0}}, (rp_dec_b_q && (rp_dec_b_row_q == r[AZD_POOL_ROW_W-1:0]))};
      end
    end
  end

  azd_rx_row_fifo rp_fifo_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (rp_rel_a),
      .push_row(rp_dec_a_row_q),
      .pop     (rp_pop_a),
      .head_row(rp_a_row),
      .head_v  (rp_a_v)
  );

  azd_rx_row_fifo rp_fifo_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (rp_rel_b),
      .push_row(rp_dec_b_row_q),
      .pop     (rp_pop_b),
      .head_row(rp_b_row),
      .head_v  (rp_b_v)
  );

  // occupancy and room
  assign rp_used_nxt = rs_pool_used + {{AZD_POOL_ROW_W{1'b0}}, rp_alloc}
      - {{AZD_POOL_ROW_W{1'b0}}, rp_rel_a} - {{AZD_POOL_ROW_W{1'b0}}, rp_rel_b};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_pool_used <= {USED_W{1'b0}};
      rs_room <= 1'b0;
    end else begin
      rs_pool_used <= rp_used_nxt;
      rs_room <= (rp_used_nxt <= AZD_POOL_ROWS[USED_W-1:0] - ROOM_ROWS[USED_W-1:0]);
    end
  end

endmodule
