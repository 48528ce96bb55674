module azd_rx_parse_chk (
    input logic clk,
    input logic rst_n,
    input logic dsk_valid,
    input logic [15:0] dsk_bad,
    input logic pc_valid,
    input logic [15:0] pc_ctrl,
    input logic [15:0] pc_good,
    input logic [15:0] pc_bad,
    input logic pc_link,
    input logic pc_seq_valid,
    input logic pc_ack_valid,
    input logic pc_ev_crc24,
    input logic pc_ev_unknown
);

  localparam int LATENCY = 7;

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##LATENCY pc_valid == $past(
      dsk_valid, LATENCY
  ));
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) pc_valid |-> (pc_good & pc_bad) == 16'h0);
  a_good_is_control :
  assert property (@(posedge clk) disable iff (!rst_n) pc_valid |-> (pc_good & ~pc_ctrl) == 16'h0);
  a_bad_data_is_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##LATENCY pc_valid |-> (pc_bad & ~pc_ctrl) == $past(
      dsk_bad, LATENCY
  ));
  a_every_control_decided :
  assert property (@(posedge clk) disable iff (!rst_n) pc_valid |-> (pc_ctrl & ~(pc_good | pc_bad)) == 16'h0);
  a_summaries :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pc_link || pc_seq_valid || pc_ack_valid) |-> pc_valid && pc_good != 16'h0);
  a_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pc_ev_crc24 || pc_ev_unknown) |-> pc_valid && (pc_bad & pc_ctrl) != 16'h0);

endmodule

bind azd_rx_parse azd_rx_parse_chk u_rx_parse_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dsk_valid(dsk_valid),
    .dsk_bad(dsk_bad),
    .pc_valid(pc_valid),
    .pc_ctrl(pc_ctrl),
    .pc_good(pc_good),
    .pc_bad(pc_bad),
    .pc_link(pc_link),
    .pc_seq_valid(pc_seq_valid),
    .pc_ack_valid(pc_ack_valid),
    .pc_ev_crc24(pc_ev_crc24),
    .pc_ev_unknown(pc_ev_unknown)
);
