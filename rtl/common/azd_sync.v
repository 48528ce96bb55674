module azd_sync (
    clk,
    rst_n,
    d,
    q
);

  parameter integer WIDTH = 1;
  parameter integer STAGES = 2;
  parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] d;
  output wire [WIDTH-1:0] q;

  reg [WIDTH*STAGES-1:0] sync_chain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_chain <= {STAGES{RESET_VALUE}};
    else sync_chain <= {sync_chain[WIDTH*(STAGES-1)-1:0], d};
  end

  assign q = sync_chain[WIDTH*STAGES-1-:WIDTH];

endmodule
