module azd_db_model
  import azd_tb_pkg::*;
#(
    parameter string NAME = "doorbell"
) (
    input logic clk,
    input logic dut_rst_n,
    output logic tx_valid,
    input logic tx_ready,
    output logic [AZD_DB_W-1:0] tx_data,
    input logic rx_valid,
    output logic rx_ready,
    input logic [AZD_DB_W-1:0] rx_data
);

  int ready_permille;
  bit [AZD_DB_W-1:0] to_send[$];
  bit [AZD_DB_W-1:0] received[$];
  bit [AZD_DB_W-1:0] sent_data[$];
  longint unsigned sent;
  longint unsigned cycle;
  longint unsigned sent_cycle[$];
  longint unsigned latency_max;
  int errors;

  initial begin
    ready_permille = 1000;
    sent = 0;
    cycle = 0;
    latency_max = 0;
    errors = 0;
    tx_valid = 0;
    tx_data = '0;
    rx_ready = 0;
  end

  function automatic void push(bit [AZD_DB_W-1:0] message);
    to_send.push_back(message);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!dut_rst_n && tx_valid && tx_ready) begin
      errors++;
      tb_error($sformatf("%s cycle %0d: message accepted in reset", NAME, cycle));
    end
    if (tx_valid && tx_ready && dut_rst_n) begin
      sent_data.push_back(to_send.pop_front());
      sent++;
      sent_cycle.push_back(cycle);
      tx_valid <= 0;
    end
    if (!tx_valid || tx_ready) begin
      if (to_send.size() > 0) begin
        tx_valid <= 1;
        tx_data  <= to_send[0];
      end else tx_valid <= 0;
    end
    if (rx_valid && rx_ready && dut_rst_n) received.push_back(rx_data);
    rx_ready <= $urandom_range(999) < ready_permille;
  end

endmodule
