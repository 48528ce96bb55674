module azd_db_model
  import azd_tb_pkg::*;
  import azd_ref_pkg::*;
#(
    parameter int DIR = 0,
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

  // receive readiness and send gaps per mille; hold_rx keeps db_rx_ready low
  int ready_permille;
  int gap_permille;
  bit hold_rx;

  bit [AZD_DB_W-1:0] to_send[$];
  bit [AZD_DB_W-1:0] received[$];
  bit [AZD_DB_W-1:0] sent_data[$];
  longint unsigned sent;
  longint unsigned cycle;
  longint unsigned sent_cycle[$];
  longint unsigned last_accept_cycle;
  int errors;

  bit rx_stalled;
  bit [AZD_DB_W-1:0] rx_held;

  initial begin
    ready_permille = 1000;
    gap_permille = 0;
    hold_rx = 0;
    sent = 0;
    cycle = 0;
    last_accept_cycle = 0;
    errors = 0;
    rx_stalled = 0;
    tx_valid = 0;
    tx_data = '0;
    rx_ready = 0;
  end

  function automatic void fail(string what);
    errors++;
    tb_error($sformatf("%s cycle %0d: %s", NAME, cycle, what));
  endfunction

  function automatic void push(bit [AZD_DB_W-1:0] message);
    to_send.push_back(message);
  endfunction

  // a message the sink refuses is dropped by the model at a reset of its side
  always @(posedge clk) begin
    cycle++;
    if (!dut_rst_n) begin
      if (tx_valid && tx_ready) fail("message accepted in reset");
      tx_valid <= 0;
      rx_ready <= 0;
      rx_stalled = 0;
    end else begin
      if (tx_valid && tx_ready) begin
        refm.db_send(DIR, to_send[0], cycle);
        sent_data.push_back(to_send.pop_front());
        sent++;
        sent_cycle.push_back(cycle);
        last_accept_cycle = cycle;
      end
      if (!(tx_valid && !tx_ready)) begin
        if (to_send.size() > 0 && $urandom_range(999) >= gap_permille) begin
          tx_valid <= 1;
          tx_data  <= to_send[0];
        end else tx_valid <= 0;
      end

      if (rx_stalled && (!rx_valid || rx_data != rx_held))
        fail("db_rx_data changed while db_rx_valid was high and db_rx_ready low");
      rx_stalled = rx_valid && !rx_ready;
      rx_held = rx_data;
      if (rx_valid && rx_ready) begin
        received.push_back(rx_data);
        refm.db_deliver(1 - DIR, rx_data, cycle);
      end
      rx_ready <= !hold_rx && $urandom_range(999) < ready_permille;
    end
  end

endmodule
