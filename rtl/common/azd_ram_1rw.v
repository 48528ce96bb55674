module azd_ram_1rw (
    clk,
    en,
    wr,
    addr,
    wr_data,
    rd_data
);

  parameter integer DEPTH = 256;
  parameter integer WIDTH = 64;
  parameter integer ADDR_W = 8;

  input wire clk;
  input wire en;
  input wire wr;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wr_data;
  output reg [WIDTH-1:0] rd_data;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (en && wr) mem[addr] <= wr_data;
  end

  always @(posedge clk) begin
    if (en && !wr) rd_data <= mem[addr];
  end

endmodule
