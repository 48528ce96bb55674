module azd_sync_handshake_chk (
    input logic src_clk,
    input logic src_rst_n,
    input logic dst_clk,
    input logic dst_rst_n,
    input logic src_valid,
    input logic src_ready,
    input logic hs_req,
    input logic hs_ack,
    input logic hs_ack_src,
    input logic hs_req_dst,
    input logic dst_valid
);

  // a new request only from idle, and the data register is loaded only then
  a_load_idle :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
      src_valid && src_ready |-> !hs_req && !hs_ack_src);

  // the request holds until it is acknowledged
  a_req_hold :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
      hs_req && !hs_ack_src |=> hs_req);

  // four phases in the destination: acknowledge follows the request
  a_ack_follows :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) hs_ack == $past(hs_req_dst));

  // one delivery per request
  a_valid_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |=> !dst_valid);
  a_valid_edge :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |-> hs_ack);

endmodule

bind azd_sync_handshake azd_sync_handshake_chk u_sync_handshake_chk (
    .src_clk(src_clk),
    .src_rst_n(src_rst_n),
    .dst_clk(dst_clk),
    .dst_rst_n(dst_rst_n),
    .src_valid(src_valid),
    .src_ready(src_ready),
    .hs_req(hs_req),
    .hs_ack(hs_ack),
    .hs_ack_src(hs_ack_src),
    .hs_req_dst(hs_req_dst),
    .dst_valid(dst_valid)
);
