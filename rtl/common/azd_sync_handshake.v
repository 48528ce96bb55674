module azd_sync_handshake (
    src_clk,
    src_rst_n,
    src_valid,
    src_ready,
    src_data,
    dst_clk,
    dst_rst_n,
    dst_valid,
    dst_data
);

  parameter integer WIDTH = 1;

  input wire src_clk;
  input wire src_rst_n;
  input wire src_valid;
  output wire src_ready;
  input wire [WIDTH-1:0] src_data;
  input wire dst_clk;
  input wire dst_rst_n;
  output reg dst_valid;
  output reg [WIDTH-1:0] dst_data;

  // source side, four-phase request
  reg hs_req;
  reg [WIDTH-1:0] hs_data;
  wire hs_ack_src;

  // the data register has no reset: it changes only while no request is up, so a reset of either
  // side never changes it under a capture in progress
  always @(posedge src_clk) begin
    if (src_valid && src_ready) hs_data <= src_data;
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) hs_req <= 1'b0;
    else if (src_valid && src_ready) hs_req <= 1'b1;
    else if (hs_ack_src) hs_req <= 1'b0;
  end

  assign src_ready = !hs_req && !hs_ack_src;

  // destination side
  reg  hs_ack;
  wire hs_req_dst;

  azd_sync u_req_sync (
      .clk(dst_clk),
      .rst_n(dst_rst_n),
      .d(hs_req),
      .q(hs_req_dst)
  );

  azd_sync u_ack_sync (
      .clk(src_clk),
      .rst_n(src_rst_n),
      .d(hs_ack),
      .q(hs_ack_src)
  );

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      hs_ack <= 1'b0;
      dst_valid <= 1'b0;
    end else begin
      dst_valid <= hs_req_dst && !hs_ack;
      hs_ack <= hs_req_dst;
    end
  end

  always @(posedge dst_clk) begin
    if (hs_req_dst && !hs_ack) dst_data <= hs_data;
  end

endmodule
