module azd_msg_chk (
    input logic clk,
    input logic rst_n,
    input logic db_tx_valid,
    input logic db_tx_ready,
    input logic db_rx_valid,
    input logic db_rx_ready,
    input logic [63:0] db_rx_data,
    input logic mg_tx_valid,
    input logic [63:0] mg_tx_data,
    input logic pk_mg_ready
);

  default clocking cb @(posedge clk);
  endclocking

  // nothing is offered or taken in reset
  a_reset_idle :
  assert property (!rst_n |-> !db_tx_ready && !db_rx_valid && !mg_tx_valid);

  // receive handshake
  a_rx_hold :
  assert property (disable iff (!rst_n) db_rx_valid && !db_rx_ready |=> db_rx_valid && $stable(
      db_rx_data
  ));

  // packer slot handshake
  a_slot_hold :
  assert property (disable iff (!rst_n) mg_tx_valid && !pk_mg_ready |=> mg_tx_valid && $stable(
      mg_tx_data
  ));

  // one message register
  a_tx_one :
  assert property (disable iff (!rst_n) db_tx_ready |-> !mg_tx_valid);

  c_rx_stall :
  cover property (disable iff (!rst_n) db_rx_valid && !db_rx_ready);

  c_tx_take :
  cover property (disable iff (!rst_n) db_tx_valid && db_tx_ready);

endmodule

bind azd_msg azd_msg_chk u_msg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .db_tx_valid(db_tx_valid),
    .db_tx_ready(db_tx_ready),
    .db_rx_valid(db_rx_valid),
    .db_rx_ready(db_rx_ready),
    .db_rx_data(db_rx_data),
    .mg_tx_valid(mg_tx_valid),
    .mg_tx_data(mg_tx_data),
    .pk_mg_ready(pk_mg_ready)
);
