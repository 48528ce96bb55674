module azd_rx_rowpool_chk (
    input logic clk,
    input logic rst_n,
    input logic dec_a,
    input logic dec_b,
    input logic [8:0] dec_a_row,
    input logic [8:0] dec_b_row,
    input logic [4:0] rc_a,
    input logic [4:0] rc_b,
    input logic alloc,
    input logic avail,
    input logic rel_a,
    input logic rel_b,
    input logic [9:0] used
);

  localparam int PoolRows = 512;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // reference counts
  a_dec_a_held :
  assert property (dec_a |-> rc_a != 0);

  a_dec_b_held :
  assert property (dec_b |-> rc_b != 0);

  a_dec_rows_differ :
  assert property (dec_a && dec_b |-> dec_a_row != dec_b_row);

  // free rows
  a_alloc_avail :
  assert property (alloc |-> avail);

  a_release_held :
  assert property (rel_a || rel_b |-> used != 0);

  a_used_bound :
  assert property (used <= PoolRows);

  c_two_releases :
  cover property (rel_a && rel_b);

endmodule

bind azd_rx_rowpool azd_rx_rowpool_chk u_rx_rowpool_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dec_a(rp_dec_a_q),
    .dec_b(rp_dec_b_q),
    .dec_a_row(rp_dec_a_row_q),
    .dec_b_row(rp_dec_b_row_q),
    .rc_a(rp_rc[rp_dec_a_row_q]),
    .rc_b(rp_rc[rp_dec_b_row_q]),
    .alloc(rp_alloc),
    .avail(rp_avail),
    .rel_a(rp_rel_a),
    .rel_b(rp_rel_b),
    .used(rs_pool_used)
);
