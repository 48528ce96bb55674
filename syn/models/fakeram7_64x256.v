// Behaviour assumed for the ASAP7 single-port macro: a read (ce_in without
// we_in) updates the output register, which holds through writes and idle
// cycles.
module fakeram7_64x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam integer DEPTH = 64;
  localparam integer ADDR_W = 6;
  localparam integer WIDTH = 256;

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  always @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule
