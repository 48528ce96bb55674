module azd_lane_rx_miter (
    clk,
    rst_n,
    reg_mf_len,
    phy_rx_data,
    phy_rx_lock,
    lm_relock
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  input logic clk;
  input logic rst_n;
  input logic [AZD_MF_LEN_W-1:0] reg_mf_len;
  input logic [AZD_WORD_W-1:0] phy_rx_data;
  input logic phy_rx_lock;
  input logic lm_relock;

  // outputs of the original [0] and the mutant [1]
  logic lrx_valid[2];
  logic [AZD_WORD_W-1:0] lrx_word[2];
  logic lrx_ctrl[2];
  logic lrx_bad[2];
  logic lrx_sync[2];
  logic lrx_blk_lock[2];
  logic lrx_mf_lock[2];
  logic lrx_scr_bad[2];
  logic lrx_diag_valid[2];
  logic [AZD_DIAG_FIELDS_W-1:0] lrx_diag_fields[2];
  logic [6:0] lrx_events[2];

  `define AZD_LRX_PORTS(s) \
      .clk(clk), .rst_n(rst_n), .reg_mf_len(reg_mf_len), .phy_rx_data(phy_rx_data), \
      .phy_rx_lock(phy_rx_lock), .lm_relock(lm_relock), .lrx_valid(lrx_valid[s]), \
      .lrx_word(lrx_word[s]), .lrx_ctrl(lrx_ctrl[s]), .lrx_bad(lrx_bad[s]), \
      .lrx_sync(lrx_sync[s]), .lrx_blk_lock(lrx_blk_lock[s]), .lrx_mf_lock(lrx_mf_lock[s]), \
      .lrx_scr_bad(lrx_scr_bad[s]), .lrx_diag_valid(lrx_diag_valid[s]), \
      .lrx_diag_fields(lrx_diag_fields[s]), .lrx_ev_blk_loss(lrx_events[s][0]), \
      .lrx_ev_mf_loss(lrx_events[s][1]), .lrx_ev_scr_bad(lrx_events[s][2]), \
      .lrx_ev_crc32(lrx_events[s][3]), .lrx_ev_skip(lrx_events[s][4]), \
      .lrx_ev_phy_loss(lrx_events[s][5]), .lrx_ev_framing(lrx_events[s][6])

  azd_lane_rx u_orig (`AZD_LRX_PORTS(0));
  azd_lane_rx_mut u_mut (`AZD_LRX_PORTS(1));

  // common reset in the first cycle, free afterwards
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // every output equal in every cycle, the unreset word while it is valid
  always_comb begin
    assert (lrx_valid[0] == lrx_valid[1]);
    if (lrx_valid[0]) assert (lrx_word[0] == lrx_word[1]);
    assert (lrx_ctrl[0] == lrx_ctrl[1]);
    assert (lrx_bad[0] == lrx_bad[1]);
    assert (lrx_sync[0] == lrx_sync[1]);
    assert (lrx_blk_lock[0] == lrx_blk_lock[1]);
    assert (lrx_mf_lock[0] == lrx_mf_lock[1]);
    assert (lrx_scr_bad[0] == lrx_scr_bad[1]);
    assert (lrx_diag_valid[0] == lrx_diag_valid[1]);
    assert (lrx_diag_fields[0] == lrx_diag_fields[1]);
    assert (lrx_events[0] == lrx_events[1]);
  end

endmodule
