module azd_lane_map_tx (
    clk,
    rst_n,
    st_beat_data,
    st_beat_ctrl,
    ltx_take_nxt,
    ltx_mf_start_nxt,
    lm_tx_map8,
    lm_tx_lanes,
    map_tx_adv,
    map_lane_word,
    map_lane_ctrl
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  parameter integer LANES = AZD_LANES_MAX;

  // idle word alone: kind 100, every field zero, crc24 0x29c245 over the word with the crc field zero
  localparam [AZD_WORD_W-1:0] MAP_IDLE_WORD = 64'h8000_0000_0029_C245;
  localparam integer CNT_W = AZD_LANE_ID_W + 1;
  localparam integer ROW_ID_W = AZD_LANE_ID_W - 1;

  input wire clk;
  input wire rst_n;
  input wire [AZD_BEAT_W-1:0] st_beat_data;
  input wire [AZD_BEAT_WORDS-1:0] st_beat_ctrl;
  input wire ltx_take_nxt;
  input wire ltx_mf_start_nxt;
  input wire lm_tx_map8;
  input wire [LANES-1:0] lm_tx_lanes;
  output reg map_tx_adv;
  output reg [LANES*AZD_WORD_W-1:0] map_lane_word;
  output reg [LANES-1:0] map_lane_ctrl;

  integer p;

  // requested map, two cycles behind the link manager
  wire [LANES-1:0] map_pend_active;
  wire [LANES*AZD_LANE_ID_W-1:0] map_pend_lidx;
  wire [LANES*AZD_LANE_ID_W-1:0] map_pend_psel_unused;
  wire map_pend_map8;
  wire map_pend_valid;
  wire [CNT_W-1:0] map_pend_total_unused;

  azd_lane_order #(
      .LANES(LANES)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .ord_lanes   (lm_tx_lanes),
      .ord_map8    (lm_tx_map8),
      .ord_tag     (1'b1),
      .ord_active_q(map_pend_active),
      .ord_lidx_q  (map_pend_lidx),
      .ord_psel_q  (map_pend_psel_unused),
      .ord_map8_q  (map_pend_map8),
      .ord_tag_q   (map_pend_valid),
      .ord_total_q (map_pend_total_unused)
  );

  // map in use, switched only on the first take of a metaframe at a beat boundary
  reg [LANES-1:0] map_cur_active;
  reg [LANES*AZD_LANE_ID_W-1:0] map_cur_lidx;
  reg map_cur_map8;
  reg map_row_nxt;
  reg map_row_q;

  // the order pipeline holds no map for two cycles after reset
  wire map_switch = ltx_take_nxt && ltx_mf_start_nxt && !map_row_nxt && map_pend_valid;
  wire map_take_map8 = map_switch ? map_pend_map8 : map_cur_map8;

  wire [LANES*AZD_LANE_ID_W-1:0] map_full_lidx;
  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_full
      assign map_full_lidx[g*AZD_LANE_ID_W+:AZD_LANE_ID_W] = g;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_cur_active <= {LANES{1'b1}};
      map_cur_lidx   <= map_full_lidx;
      map_cur_map8   <= (LANES == AZD_LANES_C2C);
      map_row_nxt    <= 1'b0;
      map_row_q      <= 1'b0;
      map_tx_adv     <= 1'b0;
    end else begin
      if (map_switch) begin
        map_cur_active <= map_pend_active;
        map_cur_lidx   <= map_pend_lidx;
        map_cur_map8   <= map_pend_map8;
      end
      map_tx_adv <= ltx_take_nxt && (!map_take_map8 || map_row_nxt);
      if (ltx_take_nxt) begin
        map_row_q   <= map_row_nxt;
        map_row_nxt <= map_take_map8 && !map_row_nxt;
      end
    end
  end

  // row onto the physical lanes
  reg [AZD_LANE_ID_W-1:0] map_word_sel;
  always @* begin
    for (p = 0; p < LANES; p = p + 1) begin
      map_word_sel = map_cur_map8 ?
          {map_row_q, map_cur_lidx[p*AZD_LANE_ID_W+:ROW_ID_W]} :
          map_cur_lidx[p*AZD_LANE_ID_W+:AZD_LANE_ID_W];
      if (map_cur_active[p]) begin
        map_lane_word[p*AZD_WORD_W+:AZD_WORD_W] = st_beat_data[map_word_sel*AZD_WORD_W+:AZD_WORD_W];
        map_lane_ctrl[p] = st_beat_ctrl[map_word_sel];
      end else begin
        map_lane_word[p*AZD_WORD_W+:AZD_WORD_W] = MAP_IDLE_WORD;
        map_lane_ctrl[p] = 1'b1;
      end
    end
  end

endmodule
