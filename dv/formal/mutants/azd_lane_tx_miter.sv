module azd_lane_tx_miter (
    clk,
    rst_n,
    reg_mf_len,
    lm_diag_fields,
    map_lane_word,
    map_lane_ctrl
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  input logic clk;
  input logic rst_n;
  input logic [AZD_MF_LEN_W-1:0] reg_mf_len;
  input logic [AZD_DIAG_FIELDS_W-1:0] lm_diag_fields;
  input logic [AZD_WORD_W-1:0] map_lane_word;
  input logic map_lane_ctrl;

  // outputs of the original [0] and the mutant [1]
  logic ltx_take_nxt[2];
  logic ltx_mf_start_nxt[2];
  logic [AZD_DISP_W-1:0] ltx_disparity[2];
  logic [AZD_WORD_W-1:0] phy_tx_data[2];

  `define AZD_LTX_PORTS(s) \
      .clk(clk), .rst_n(rst_n), .reg_mf_len(reg_mf_len), .lm_diag_fields(lm_diag_fields), \
      .map_lane_word(map_lane_word), .map_lane_ctrl(map_lane_ctrl), \
      .ltx_take_nxt(ltx_take_nxt[s]), .ltx_mf_start_nxt(ltx_mf_start_nxt[s]), \
      .ltx_disparity(ltx_disparity[s]), .phy_tx_data(phy_tx_data[s])

  azd_lane_tx u_orig (`AZD_LTX_PORTS(0));
  azd_lane_tx_mut u_mut (`AZD_LTX_PORTS(1));

  // common reset in the first cycle, free afterwards
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // every output equal in every cycle
  always_comb begin
    assert (ltx_take_nxt[0] == ltx_take_nxt[1]);
    assert (ltx_mf_start_nxt[0] == ltx_mf_start_nxt[1]);
    assert (ltx_disparity[0] == ltx_disparity[1]);
    assert (phy_tx_data[0] == phy_tx_data[1]);
  end

endmodule
