// stands in for the ram wrapper in a miter: a read returns a free value, which the miter
// makes the same in both copies, because both copies see the same writes
module azd_ram_1r1w (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter integer DEPTH = 64;
  parameter integer WIDTH = 64;
  parameter integer ADDR_W = 6;

  input wire clk;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire [ADDR_W-1:0] rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rd_en;
  output reg [WIDTH-1:0] rd_data;

  // left undriven, so the proof script makes it a free input
  wire [WIDTH-1:0] rd_value;

  always @(posedge clk) begin
    if (rd_en) rd_data <= rd_value;
  end

endmodule
