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

  // inductive strengthening: the copies differ at most in a keystream stage that is not in use
  always_comb begin
    assert (u_orig.ltx_res_lead_q == u_mut.ltx_res_lead_q);
    assert (u_orig.ltx_res_d1_q == u_mut.ltx_res_d1_q);
    assert (u_orig.ltx_adv_q == u_mut.ltx_adv_q);
    assert (u_orig.ltx_pos_lead_q == u_mut.ltx_pos_lead_q);
    assert (u_orig.ltx_last_pos_q == u_mut.ltx_last_pos_q);
    assert (u_orig.ltx_kind_d1_q == u_mut.ltx_kind_d1_q);
    assert (u_orig.ltx_kind_q == u_mut.ltx_kind_q);
    assert (u_orig.ltx_scr_q == u_mut.ltx_scr_q);
    assert (u_orig.ltx_word_s1 == u_mut.ltx_word_s1);
    assert (u_orig.ltx_frm_s1 == u_mut.ltx_frm_s1);
    assert (u_orig.ltx_scrambled_s1 == u_mut.ltx_scrambled_s1);
    assert (u_orig.ltx_crc_en_s1 == u_mut.ltx_crc_en_s1);
    assert (u_orig.ltx_crc_first_s1 == u_mut.ltx_crc_first_s1);
    assert (u_orig.ltx_diag_s1 == u_mut.ltx_diag_s1);
    assert (u_orig.ltx_word_s2 == u_mut.ltx_word_s2);
    assert (u_orig.ltx_frm_s2 == u_mut.ltx_frm_s2);
    assert (u_orig.ltx_scrambled_s2 == u_mut.ltx_scrambled_s2);
    assert (u_orig.ltx_crc_en_s2 == u_mut.ltx_crc_en_s2);
    assert (u_orig.ltx_crc_first_s2 == u_mut.ltx_crc_first_s2);
    assert (u_orig.ltx_diag_s2 == u_mut.ltx_diag_s2);
    assert (u_orig.ltx_crc_data_s2 == u_mut.ltx_crc_data_s2);
    assert (u_orig.ltx_word_s3 == u_mut.ltx_word_s3);
    assert (u_orig.ltx_frm_s3 == u_mut.ltx_frm_s3);
    assert (u_orig.ltx_scrambled_s3 == u_mut.ltx_scrambled_s3);
    assert (u_orig.ltx_diag_s3 == u_mut.ltx_diag_s3);
    assert (u_orig.ltx_crc_q == u_mut.ltx_crc_q);
    assert (u_orig.ltx_framed_s4 == u_mut.ltx_framed_s4);
    assert (u_orig.ltx_mf_start_nxt == u_mut.ltx_mf_start_nxt);
    assert (u_orig.ltx_take_nxt == u_mut.ltx_take_nxt);
    assert (u_orig.u_disparity.dsp_block_s1 == u_mut.u_disparity.dsp_block_s1);
    assert (u_orig.u_disparity.dsp_byte_ones_s1 == u_mut.u_disparity.dsp_byte_ones_s1);
    assert (u_orig.u_disparity.dsp_block_s2 == u_mut.u_disparity.dsp_block_s2);
    assert (u_orig.u_disparity.dsp_disp_s2 == u_mut.u_disparity.dsp_disp_s2);
    assert (u_orig.u_disparity.dsp_disp_pos_s2 == u_mut.u_disparity.dsp_disp_pos_s2);
    assert (u_orig.u_disparity.dsp_block_out == u_mut.u_disparity.dsp_block_out);
    assert (u_orig.u_disparity.dsp_rd == u_mut.u_disparity.dsp_rd);
    assert (u_orig.u_gearbox.gbt_head_q == u_mut.u_gearbox.gbt_head_q);
    assert (u_orig.u_gearbox.gbt_rem_q == u_mut.u_gearbox.gbt_rem_q);
    assert (u_orig.u_gearbox.gbt_data == u_mut.u_gearbox.gbt_data);
    assert (!u_orig.ltx_scrambled_s1 || u_orig.ltx_key_s1 == u_mut.ltx_key_s1);
    assert (!u_orig.ltx_scrambled_s2 || u_orig.ltx_key_s2 == u_mut.ltx_key_s2);
    assert (!u_orig.ltx_scrambled_s3 || u_orig.ltx_key_s3 == u_mut.ltx_key_s3);
  end

endmodule
