module azd_sync_chk #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  // input history on the destination clock, newest first
  logic [WIDTH-1:0] hist[STAGES+1];
  int filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= 0;
    end else begin
      hist[0] <= d;
      for (int k = 1; k <= STAGES; k++) hist[k] <= hist[k-1];
      if (filled <= STAGES) filled <= filled + 1;
    end
  end

  function automatic logic [WIDTH-1:0] settled();
    logic [WIDTH-1:0] same;
    same = '1;
    for (int k = 1; k <= STAGES; k++) same &= ~(hist[k] ^ hist[0]);
    return same;
  endfunction

  // a bit held for STAGES + 1 destination clocks has reached the output
  a_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled > STAGES |-> ((q ^ hist[0]) & settled()) == '0);

endmodule

bind azd_sync azd_sync_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_sync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .d(d),
    .q(q)
);
