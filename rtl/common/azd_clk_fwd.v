module azd_clk_fwd (
    clk_in,
    clk_out
);

  input wire clk_in;
  output wire clk_out;

  // the layout flow places a clock buffer here and balances it with the data launch flops
  assign clk_out = clk_in;

endmodule
