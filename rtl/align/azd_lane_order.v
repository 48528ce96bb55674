module azd_lane_order (
    clk,
    rst_n,
    ord_lanes,
    ord_map8,
    ord_tag,
    ord_active_q,
    ord_lidx_q,
    ord_psel_q,
    ord_map8_q,
    ord_tag_q,
    ord_total_q
);

  `include "azd_defs.vh"

  parameter integer LANES = AZD_LANES_MAX;

  localparam integer CNT_W = AZD_LANE_ID_W + 1;
  localparam integer MAP8_LANES = AZD_LANES_C2C;

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] ord_lanes;
  input wire ord_map8;
  input wire ord_tag;
  output reg [LANES-1:0] ord_active_q;
  output reg [LANES*AZD_LANE_ID_W-1:0] ord_lidx_q;
  output reg [LANES*AZD_LANE_ID_W-1:0] ord_psel_q;
  output reg ord_map8_q;
  output reg ord_tag_q;
  output reg [CNT_W-1:0] ord_total_q;

  integer p;
  integer j;

  // prefix counts of the lane mask
  reg [LANES*CNT_W-1:0] ord_prefix;
  reg [CNT_W-1:0] ord_run;

  always @* begin
    ord_run = {CNT_W{1'b0}};
    for (p = 0; p < LANES; p = p + 1) begin
      ord_prefix[p*CNT_W+:CNT_W] = ord_run;
      ord_run = ord_run + {{(CNT_W - 1) {1'b0}}, ord_lanes[p]};
    end
  end

  reg [LANES*CNT_W-1:0] ord_prefix_s1;
  reg [LANES-1:0] ord_lanes_s1;
  reg ord_map8_s1;
  reg ord_tag_s1;
  reg [CNT_W-1:0] ord_total_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_prefix_s1 <= {(LANES * CNT_W) {1'b0}};
      ord_lanes_s1  <= {LANES{1'b0}};
      ord_map8_s1   <= 1'b0;
      ord_tag_s1    <= 1'b0;
      ord_total_s1  <= {CNT_W{1'b0}};
    end else begin
      ord_prefix_s1 <= ord_prefix;
      ord_lanes_s1  <= ord_lanes;
      ord_map8_s1   <= ord_map8;
      ord_tag_s1    <= ord_tag;
      ord_total_s1  <= ord_run;
    end
  end

  // active lanes and both directions of the lane order
  reg [LANES-1:0] ord_active;
  reg [LANES*AZD_LANE_ID_W-1:0] ord_lidx;
  reg [LANES*AZD_LANE_ID_W-1:0] ord_psel;
  reg [CNT_W-1:0] ord_limit;

  always @* begin
    ord_limit = ord_map8_s1 ? MAP8_LANES[CNT_W-1:0] : LANES[CNT_W-1:0];
    ord_psel  = {(LANES * AZD_LANE_ID_W) {1'b0}};
    for (p = 0; p < LANES; p = p + 1) begin
      ord_active[p] = ord_lanes_s1[p] && (ord_prefix_s1[p*CNT_W+:CNT_W] < ord_limit);
      ord_lidx[p*AZD_LANE_ID_W+:AZD_LANE_ID_W] = ord_prefix_s1[p*CNT_W+:AZD_LANE_ID_W];
    end
    for (j = 0; j < LANES; j = j + 1) begin
      for (p = 0; p < LANES; p = p + 1) begin
        if (ord_active[p] && (ord_prefix_s1[p*CNT_W+:CNT_W] == j[CNT_W-1:0]))
          ord_psel[j*AZD_LANE_ID_W+:AZD_LANE_ID_W] = ord_psel[j*AZD_LANE_ID_W+:AZD_LANE_ID_W] |
              p[AZD_LANE_ID_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_active_q <= {LANES{1'b0}};
      ord_lidx_q   <= {(LANES * AZD_LANE_ID_W) {1'b0}};
      ord_psel_q   <= {(LANES * AZD_LANE_ID_W) {1'b0}};
      ord_map8_q   <= 1'b0;
      ord_tag_q    <= 1'b0;
      ord_total_q  <= {CNT_W{1'b0}};
    end else begin
      ord_active_q <= ord_active;
      ord_lidx_q   <= ord_lidx;
      ord_psel_q   <= ord_psel;
      ord_map8_q   <= ord_map8_s1;
      ord_tag_q    <= ord_tag_s1;
      ord_total_q  <= ord_total_s1;
    end
  end

endmodule
