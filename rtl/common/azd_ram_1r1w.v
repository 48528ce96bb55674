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
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output reg [WIDTH-1:0] rd_data;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  // read returns the old word when the same address is written in the same cycle
  always @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

endmodule
