// Behaviour assumed for the ASAP7 register-file macro: a read updates the
// output register, which holds between reads, and a read of the address
// written in the same cycle returns the old word.
module fakeregfile_128x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  localparam integer DEPTH = 128;
  localparam integer ADDR_W = 7;
  localparam integer WIDTH = 64;

  input wire rclk;
  input wire ren_in;
  input wire [ADDR_W-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [WIDTH-1:0] wdata_in;
  input wire [WIDTH-1:0] wmask_in;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
