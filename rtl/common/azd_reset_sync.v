module azd_reset_sync (
    clk,
    rst_in_n,
    rst_out_n
);

  parameter integer STAGES = 2;

  input wire clk;
  input wire rst_in_n;
  output wire rst_out_n;

  reg [STAGES-1:0] rst_chain;

  // asserted asynchronously, released on the clock
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) rst_chain <= {STAGES{1'b0}};
    else rst_chain <= {rst_chain[STAGES-2:0], 1'b1};
  end

  /* verilator lint_on SYNCASYNCNET */

  assign rst_out_n = rst_chain[STAGES-1];

endmodule
