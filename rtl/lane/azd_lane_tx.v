module azd_lane_tx (
    clk,
    rst_n,
    reg_mf_len,
    lm_diag_fields,
    map_lane_word,
    map_lane_ctrl,
    ltx_take_nxt,
    ltx_mf_start_nxt,
    ltx_disparity,
    phy_tx_data
);
  parameter integer LANE = 0;

  `include "azd_defs.vh"
  `include "azd_link.vh"

  input wire clk;
  input wire rst_n;
  input wire [AZD_MF_LEN_W-1:0] reg_mf_len;
  input wire [AZD_DIAG_FIELDS_W-1:0] lm_diag_fields;
  input wire [AZD_WORD_W-1:0] map_lane_word;
  input wire map_lane_ctrl;
  output reg ltx_take_nxt;
  output reg ltx_mf_start_nxt;
  output wire [AZD_DISP_W-1:0] ltx_disparity;
  output wire [AZD_WORD_W-1:0] phy_tx_data;

  localparam integer CRC_W = 32;
  localparam integer POS_W = AZD_MF_LEN_W - 1;
  localparam integer RES_W = 7;
  localparam integer SHIFT_W = 6;
  localparam integer KIND_W = 3;

  // gearbox residual: 3t mod 67 bits wait in the gearbox at cycle t
  localparam [RES_W-1:0] RES_FULL = AZD_WORD_W[RES_W-1:0];
  localparam integer RES_STEP_INT = AZD_BLOCK_W - AZD_WORD_W;
  localparam [RES_W-1:0] RES_STEP = RES_STEP_INT[RES_W-1:0];

  localparam [KIND_W-1:0] KIND_SYNC = 3'd0;
  localparam [KIND_W-1:0] KIND_SCRAM = 3'd1;
  localparam [KIND_W-1:0] KIND_SKIP = 3'd2;
  localparam [KIND_W-1:0] KIND_PAYLOAD = 3'd3;
  localparam [KIND_W-1:0] KIND_DIAG = 3'd4;

  localparam [POS_W-1:0] POS_SCRAM = AZD_MF_POS_SCRAM[POS_W-1:0];
  localparam [POS_W-1:0] POS_SKIP = AZD_MF_POS_SKIP[POS_W-1:0];
  localparam [POS_W-1:0] POS_FIRST_PAYLOAD = POS_SKIP + 1'b1;
  localparam [AZD_MF_LEN_W-1:0] LEN_MIN = AZD_MF_LEN_MIN[AZD_MF_LEN_W-1:0];
  localparam [AZD_MF_LEN_W-1:0] LEN_MAX = AZD_MF_LEN_MAX[AZD_MF_LEN_W-1:0];
  localparam [AZD_MF_LEN_W-1:0] LEN_DEFAULT = AZD_MF_LEN_DEFAULT[AZD_MF_LEN_W-1:0];

  localparam [AZD_LANE_ID_W-1:0] LANE_ID = LANE[AZD_LANE_ID_W-1:0];
  localparam [AZD_SCR_W-1:0] SCR_SEED = AZD_SCR_SEED_BASE ^ {
    {AZD_SCR_W - AZD_LANE_ID_W - AZD_SCR_SEED_LANE_SHIFT{1'b0}},
    LANE_ID,
    {AZD_SCR_SEED_LANE_SHIFT{1'b0}}
  };
  localparam [AZD_BLOCK_W-2:0] RESET_FRAMED = {AZD_FRM_CTRL, AZD_SKIP_WORD};

  // pacing, two cycles ahead of the block pipeline

  reg [RES_W-1:0] ltx_res_lead_q;
  reg [RES_W-1:0] ltx_res_d1_q;
  reg ltx_adv_q;
  reg [POS_W-1:0] ltx_pos_lead_q;
  reg [POS_W-1:0] ltx_last_pos_q;
  reg [KIND_W-1:0] ltx_kind_d1_q;
  reg [KIND_W-1:0] ltx_kind_q;

  wire ltx_take_lead = ltx_res_lead_q < RES_FULL;
  wire [RES_W-1:0] ltx_res_next = (ltx_res_lead_q >= RES_FULL) ? ltx_res_lead_q - RES_FULL :
      ltx_res_lead_q + RES_STEP;

  // length in use, even and within the specification's range
  wire [POS_W-1:0] ltx_len_last = (reg_mf_len < LEN_MIN) ? LEN_MIN[POS_W-1:0] - 1'b1 :
      (reg_mf_len > LEN_MAX) ? LEN_MAX[POS_W-1:0] - 1'b1 : {reg_mf_len[POS_W-1:1], 1'b0} - 1'b1;

  reg [KIND_W-1:0] ltx_kind_lead;
  always @* begin
    if (ltx_pos_lead_q == {POS_W{1'b0}}) ltx_kind_lead = KIND_SYNC;
    else if (ltx_pos_lead_q == POS_SCRAM) ltx_kind_lead = KIND_SCRAM;
    else if (ltx_pos_lead_q == POS_SKIP) ltx_kind_lead = KIND_SKIP;
    else if (ltx_pos_lead_q == ltx_last_pos_q) ltx_kind_lead = KIND_DIAG;
    else ltx_kind_lead = KIND_PAYLOAD;
  end

  // reset starts the lead two blocks into the first metaframe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ltx_res_lead_q <= 2 * RES_STEP;
      ltx_res_d1_q <= RES_STEP;
      ltx_adv_q <= 1'b1;
      ltx_pos_lead_q <= POS_SKIP;
      ltx_last_pos_q <= LEN_DEFAULT[POS_W-1:0] - 1'b1;
      ltx_kind_d1_q <= KIND_SCRAM;
      ltx_kind_q <= KIND_SYNC;
      ltx_take_nxt <= 1'b0;
      ltx_mf_start_nxt <= 1'b0;
    end else begin
      ltx_res_lead_q <= ltx_res_next;
      ltx_res_d1_q <= ltx_res_lead_q;
      ltx_adv_q <= ltx_res_d1_q < RES_FULL;
      if (ltx_take_lead) begin
        if (ltx_kind_lead == KIND_DIAG) ltx_pos_lead_q <= {POS_W{1'b0}};
        else ltx_pos_lead_q <= ltx_pos_lead_q + 1'b1;
      end
      if (ltx_pos_lead_q < POS_FIRST_PAYLOAD) ltx_last_pos_q <= ltx_len_last;
      ltx_kind_d1_q <= ltx_kind_lead;
      ltx_kind_q <= ltx_kind_d1_q;
      ltx_take_nxt <= ltx_take_lead && (ltx_kind_lead == KIND_PAYLOAD);
      ltx_mf_start_nxt <= ltx_take_lead && (ltx_pos_lead_q == POS_FIRST_PAYLOAD);
    end
  end

  // residual at the take that will consume a block loaded now
  wire [SHIFT_W-1:0] ltx_shift = (ltx_res_d1_q < RES_FULL) ? ltx_res_d1_q[SHIFT_W-1:0] :
      ltx_res_lead_q[SHIFT_W-1:0];

  // metaframe word and scrambler

  reg [AZD_SCR_W-1:0] ltx_scr_q;
  wire [AZD_WORD_W-1:0] ltx_keystream;
  wire [AZD_SCR_W-1:0] ltx_scr_next;

  azd_scrambler u_scrambler (
      .scr_state(ltx_scr_q),
      .scr_keystream(ltx_keystream),
      .scr_state_next(ltx_scr_next)
  );

  reg [AZD_WORD_W-1:0] ltx_word_s1;
  reg [AZD_WORD_W-1:0] ltx_key_s1;
  reg [1:0] ltx_frm_s1;
  reg ltx_scrambled_s1;
  reg ltx_crc_en_s1;
  reg ltx_crc_first_s1;
  reg ltx_diag_s1;

  wire ltx_kind_scrambled = (ltx_kind_q == KIND_PAYLOAD) || (ltx_kind_q == KIND_DIAG);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ltx_scr_q <= SCR_SEED;
      ltx_word_s1 <= AZD_SKIP_WORD;
      ltx_key_s1 <= {AZD_WORD_W{1'b0}};
      ltx_frm_s1 <= AZD_FRM_CTRL;
      ltx_scrambled_s1 <= 1'b0;
      ltx_crc_en_s1 <= 1'b0;
      ltx_crc_first_s1 <= 1'b0;
      ltx_diag_s1 <= 1'b0;
    end else if (ltx_adv_q) begin
      ltx_frm_s1 <= AZD_FRM_CTRL;
      ltx_scrambled_s1 <= ltx_kind_scrambled;
      ltx_crc_en_s1 <= ltx_kind_q != KIND_SKIP;
      ltx_crc_first_s1 <= ltx_kind_q == KIND_SYNC;
      ltx_diag_s1 <= ltx_kind_q == KIND_DIAG;
      case (ltx_kind_q)
        KIND_SYNC:  ltx_word_s1 <= AZD_SYNC_WORD;
        KIND_SCRAM: ltx_word_s1 <= {AZD_FTYPE_SCRAM, ltx_scr_q};
        KIND_SKIP:  ltx_word_s1 <= AZD_SKIP_WORD;
        KIND_DIAG:  ltx_word_s1 <= {AZD_FTYPE_DIAG, lm_diag_fields, {CRC_W{1'b0}}};
        default: begin
          ltx_word_s1 <= map_lane_word;
          ltx_frm_s1  <= map_lane_ctrl ? AZD_FRM_CTRL : AZD_FRM_DATA;
        end
      endcase
      if (ltx_kind_scrambled) begin
        ltx_key_s1 <= ltx_keystream;
        ltx_scr_q  <= ltx_scr_next;
      end
    end
  end

  // crc32, data term a stage ahead of the state recurrence

  reg [AZD_WORD_W-1:0] ltx_word_s2;
  reg [AZD_WORD_W-1:0] ltx_key_s2;
  reg [1:0] ltx_frm_s2;
  reg ltx_scrambled_s2;
  reg ltx_crc_en_s2;
  reg ltx_crc_first_s2;
  reg ltx_diag_s2;
  reg [CRC_W-1:0] ltx_crc_data_s2;

  reg [AZD_WORD_W-1:0] ltx_word_s3;
  reg [AZD_WORD_W-1:0] ltx_key_s3;
  reg [1:0] ltx_frm_s3;
  reg ltx_scrambled_s3;
  reg ltx_diag_s3;
  reg [CRC_W-1:0] ltx_crc_q;

  wire [CRC_W-1:0] ltx_crc_data_term;
  wire [CRC_W-1:0] ltx_crc_state_term;
  wire [CRC_W-1:0] ltx_crc_base = ltx_crc_first_s2 ? AZD_CRC32_INIT : ltx_crc_q;

  azd_crc32_64 u_crc32 (
      .crc_data(ltx_word_s1),
      .crc_state(ltx_crc_base),
      .crc_data_term(ltx_crc_data_term),
      .crc_state_term(ltx_crc_state_term)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ltx_word_s2 <= AZD_SKIP_WORD;
      ltx_key_s2 <= {AZD_WORD_W{1'b0}};
      ltx_frm_s2 <= AZD_FRM_CTRL;
      ltx_scrambled_s2 <= 1'b0;
      ltx_crc_en_s2 <= 1'b0;
      ltx_crc_first_s2 <= 1'b0;
      ltx_diag_s2 <= 1'b0;
      ltx_crc_data_s2 <= {CRC_W{1'b0}};
      ltx_word_s3 <= AZD_SKIP_WORD;
      ltx_key_s3 <= {AZD_WORD_W{1'b0}};
      ltx_frm_s3 <= AZD_FRM_CTRL;
      ltx_scrambled_s3 <= 1'b0;
      ltx_diag_s3 <= 1'b0;
      ltx_crc_q <= AZD_CRC32_INIT;
    end else if (ltx_adv_q) begin
      ltx_word_s2 <= ltx_word_s1;
      ltx_key_s2 <= ltx_key_s1;
      ltx_frm_s2 <= ltx_frm_s1;
      ltx_scrambled_s2 <= ltx_scrambled_s1;
      ltx_crc_en_s2 <= ltx_crc_en_s1;
      ltx_crc_first_s2 <= ltx_crc_first_s1;
      ltx_diag_s2 <= ltx_diag_s1;
      ltx_crc_data_s2 <= ltx_crc_data_term;
      ltx_word_s3 <= ltx_word_s2;
      ltx_key_s3 <= ltx_key_s2;
      ltx_frm_s3 <= ltx_frm_s2;
      ltx_scrambled_s3 <= ltx_scrambled_s2;
      ltx_diag_s3 <= ltx_diag_s2;
      if (ltx_crc_en_s2) ltx_crc_q <= ltx_crc_state_term ^ ltx_crc_data_s2;
    end
  end

  // crc insertion and scrambling; crc_q already covers the diagnostic word
  // when that word sits in stage 3

  wire [AZD_WORD_W-1:0] ltx_word_final = ltx_diag_s3 ? {ltx_word_s3[AZD_WORD_W-1:CRC_W], ltx_crc_q} :
      ltx_word_s3;
  reg [AZD_BLOCK_W-2:0] ltx_framed_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ltx_framed_s4 <= RESET_FRAMED;
    else if (ltx_adv_q)
      ltx_framed_s4 <= {
        ltx_frm_s3, ltx_word_final ^ (ltx_scrambled_s3 ? ltx_key_s3 : {AZD_WORD_W{1'b0}})
      };
  end

  // disparity and gearbox

  wire [AZD_BLOCK_W-1:0] ltx_block;

  azd_disparity u_disparity (
      .clk(clk),
      .rst_n(rst_n),
      .dsp_adv(ltx_adv_q),
      .dsp_block_in(ltx_framed_s4),
      .dsp_block_out(ltx_block),
      .dsp_rd(ltx_disparity)
  );

  azd_gearbox_tx u_gearbox (
      .clk(clk),
      .rst_n(rst_n),
      .gbt_take(ltx_adv_q),
      .gbt_shift(ltx_shift),
      .gbt_block(ltx_block),
      .gbt_data(phy_tx_data)
  );

endmodule
