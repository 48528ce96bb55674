module azd_lane_rx (
    clk,
    rst_n,
    reg_mf_len,
    phy_rx_data,
    phy_rx_lock,
    lm_relock,
    lrx_valid,
    lrx_word,
    lrx_ctrl,
    lrx_bad,
    lrx_sync,
    lrx_blk_lock,
    lrx_mf_lock,
    lrx_scr_bad,
    lrx_diag_valid,
    lrx_diag_fields,
    lrx_ev_blk_loss,
    lrx_ev_mf_loss,
    lrx_ev_scr_bad,
    lrx_ev_crc32,
    lrx_ev_skip,
    lrx_ev_phy_loss,
    lrx_ev_framing
);
  // the lane index only labels the bound checker's messages
  /* verilator lint_off UNUSEDPARAM */
  parameter integer LANE = 0;
  /* verilator lint_on UNUSEDPARAM */

  `include "azd_defs.vh"
  `include "azd_link.vh"

  input wire clk;
  input wire rst_n;
  input wire [AZD_MF_LEN_W-1:0] reg_mf_len;
  input wire [AZD_WORD_W-1:0] phy_rx_data;
  input wire phy_rx_lock;
  input wire lm_relock;
  output reg lrx_valid;
  output reg [AZD_WORD_W-1:0] lrx_word;
  output reg lrx_ctrl;
  output reg lrx_bad;
  output reg lrx_sync;
  output reg lrx_blk_lock;
  output reg lrx_mf_lock;
  output reg lrx_scr_bad;
  output reg lrx_diag_valid;
  output reg [AZD_DIAG_FIELDS_W-1:0] lrx_diag_fields;
  output reg lrx_ev_blk_loss;
  output reg lrx_ev_mf_loss;
  output reg lrx_ev_scr_bad;
  output reg lrx_ev_crc32;
  output reg lrx_ev_skip;
  output reg lrx_ev_phy_loss;
  output reg lrx_ev_framing;

  localparam integer CRC_W = 32;
  localparam integer GROUP_W = 8;
  localparam integer GROUPS = (AZD_SCR_W + GROUP_W - 1) / GROUP_W;
  localparam integer GROUP_CNT_W = 4;
  localparam integer DIST_W = 6;
  localparam integer MIS_W = 2;

  // a scrambler-state word this close to the running state is a damaged copy
  // of it, so it is counted as a mismatch but not loaded
  localparam [DIST_W-1:0] SCR_NEAR = 6'd4;
  localparam integer SCR_BAD_LAST_INT = AZD_SCR_BAD_METAFRAMES - 1;
  localparam [MIS_W-1:0] SCR_BAD_LAST = SCR_BAD_LAST_INT[MIS_W-1:0];

  // input register and phy lock

  reg [AZD_WORD_W-1:0] lrx_data_q;
  wire lrx_phy_lock;
  reg lrx_phy_lock_q;

  always @(posedge clk) lrx_data_q <= phy_rx_data;

  azd_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_phy_lock_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(phy_rx_lock),
      .q(lrx_phy_lock)
  );

  // gearbox and block lock

  wire lrx_gb_valid;
  wire [AZD_BLOCK_W-1:0] lrx_gb_block;
  wire lrx_gb_slipped;
  wire lrx_slip;
  wire lrx_blk_locked;
  wire lrx_blk_loss;

  azd_gearbox_rx u_gearbox (
      .clk(clk),
      .rst_n(rst_n),
      .gbr_data(lrx_data_q),
      .gbr_slip(lrx_slip),
      .gbr_valid(lrx_gb_valid),
      .gbr_block(lrx_gb_block),
      .gbr_slipped(lrx_gb_slipped)
  );

  azd_block_lock u_block_lock (
      .clk(clk),
      .rst_n(rst_n),
      .blk_phy_lock(lrx_phy_lock),
      .blk_relock(lm_relock),
      .blk_valid(lrx_gb_valid),
      .blk_header(lrx_gb_block[AZD_FRM_HI:AZD_FRM_LO]),
      .blk_slipped(lrx_gb_slipped),
      .blk_slip(lrx_slip),
      .blk_lock(lrx_blk_locked),
      .blk_ev_loss(lrx_blk_loss)
  );

  // inversion removal and framing-word match

  wire [AZD_WORD_W-1:0] lrx_plain = lrx_gb_block[AZD_WORD_W-1:0] ^
      {AZD_WORD_W{lrx_gb_block[AZD_FRM_INV_BIT]}};
  wire [1:0] lrx_gb_frm = lrx_gb_block[AZD_FRM_HI:AZD_FRM_LO];

  // zero-or-one-hot tree: {more than one bit set, any bit set}
  function automatic [1:0] ones_class;
    input [AZD_WORD_W-1:0] bits;
    reg [AZD_WORD_W-1:0] any;
    reg [AZD_WORD_W-1:0] many;
    integer width;
    integer i;
    begin
      any  = bits;
      many = {AZD_WORD_W{1'b0}};
      for (width = AZD_WORD_W >> 1; width > 0; width = width >> 1) begin
        for (i = 0; i < width; i = i + 1) begin
          many[i] = many[2*i] | many[2*i+1] | (any[2*i] & any[2*i+1]);
          any[i]  = any[2*i] | any[2*i+1];
        end
      end
      ones_class = {many[0], any[0]};
    end
  endfunction

  // A block within one bit of either skip block ({0, 10, skip} or {1, 10,
  // inverted skip}) is removed. With inversion removed that is framing 10 and
  // at most one or all 64 payload bits off, or framing 00 or 11 and none off.
  wire [AZD_WORD_W-1:0] lrx_skip_diff = lrx_plain ^ AZD_SKIP_WORD;
  wire [1:0] lrx_skip_class = ones_class(lrx_skip_diff);
  wire lrx_skip_near = (lrx_gb_frm == AZD_FRM_CTRL) && (!lrx_skip_class[1] || (&lrx_skip_diff));
  wire lrx_skip_frm_err = !(^lrx_gb_frm) && !lrx_skip_class[0];

  reg lrx_valid_s2;
  reg [AZD_WORD_W-1:0] lrx_word_s2;
  reg [1:0] lrx_frm_s2;
  reg lrx_sync_s2;
  reg lrx_skip_s2;
  reg lrx_scram_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_valid_s2 <= 1'b0;
      lrx_frm_s2   <= 2'b00;
      lrx_sync_s2  <= 1'b0;
      lrx_skip_s2  <= 1'b0;
      lrx_scram_s2 <= 1'b0;
    end else begin
      lrx_valid_s2 <= lrx_gb_valid && lrx_blk_locked;
      lrx_frm_s2 <= lrx_gb_frm;
      lrx_sync_s2 <= (lrx_gb_frm == AZD_FRM_CTRL) && (lrx_plain == AZD_SYNC_WORD);
      lrx_skip_s2 <= lrx_skip_near || lrx_skip_frm_err;
      lrx_scram_s2 <= (lrx_gb_frm == AZD_FRM_CTRL) &&
          (lrx_plain[AZD_FTYPE_HI:AZD_FTYPE_LO] == AZD_FTYPE_SCRAM);
    end
  end

  always @(posedge clk) lrx_word_s2 <= lrx_plain;

  // metaframe lock

  wire lrx_fr_valid;
  wire [AZD_WORD_W-1:0] lrx_fr_word;
  wire [1:0] lrx_fr_frm;
  wire lrx_fr_sync;
  wire lrx_fr_scram;
  wire lrx_fr_diag;
  wire lrx_fr_scram_ok;
  wire lrx_fr_pass;
  wire lrx_mf_locked;
  wire lrx_mf_loss;
  wire lrx_skip_drop;

  // block lock falls in the cycle after the relock pulse
  reg lrx_relock_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lrx_relock_q <= 1'b0;
    else lrx_relock_q <= lm_relock;
  end

  azd_mf_lock u_mf_lock (
      .clk(clk),
      .rst_n(rst_n),
      .reg_mf_len(reg_mf_len),
      .mfl_blk_lock(lrx_blk_locked),
      .mfl_relock(lrx_relock_q),
      .mfl_valid(lrx_valid_s2),
      .mfl_word(lrx_word_s2),
      .mfl_frm(lrx_frm_s2),
      .mfl_sync(lrx_sync_s2),
      .mfl_skip(lrx_skip_s2),
      .mfl_scram(lrx_scram_s2),
      .mfl_out_valid(lrx_fr_valid),
      .mfl_out_word(lrx_fr_word),
      .mfl_out_frm(lrx_fr_frm),
      .mfl_out_sync(lrx_fr_sync),
      .mfl_out_scram(lrx_fr_scram),
      .mfl_out_diag(lrx_fr_diag),
      .mfl_out_scram_ok(lrx_fr_scram_ok),
      .mfl_out_pass(lrx_fr_pass),
      .mfl_lock(lrx_mf_locked),
      .mfl_ev_loss(lrx_mf_loss),
      .mfl_ev_skip(lrx_skip_drop)
  );

  // descrambler

  reg [AZD_SCR_W-1:0] lrx_dsc_q;
  reg [MIS_W-1:0] lrx_scr_mis_q;
  wire [AZD_WORD_W-1:0] lrx_keystream;
  wire [AZD_SCR_W-1:0] lrx_dsc_next;

  azd_scrambler u_descrambler (
      .scr_state(lrx_dsc_q),
      .scr_keystream(lrx_keystream),
      .scr_state_next(lrx_dsc_next)
  );

  wire lrx_fr_scrambled = lrx_fr_valid && !lrx_fr_sync && !lrx_fr_scram;
  wire lrx_fr_state_slot = lrx_fr_valid && lrx_fr_scram;
  wire [AZD_SCR_W-1:0] lrx_scr_diff = lrx_fr_word[AZD_SCR_W-1:0] ^ lrx_dsc_q;

  // distance of the received state from the running state
  reg [GROUPS*GROUP_CNT_W-1:0] lrx_group_ones;
  integer g;
  integer b;
  always @* begin
    lrx_group_ones = {GROUPS * GROUP_CNT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (b = 0; b < GROUP_W; b = b + 1) begin
        if (g * GROUP_W + b < AZD_SCR_W)
          lrx_group_ones[g*GROUP_CNT_W+:GROUP_CNT_W] = lrx_group_ones[g*GROUP_CNT_W+:GROUP_CNT_W] +
              {{GROUP_CNT_W - 1{1'b0}}, lrx_scr_diff[g*GROUP_W+b]};
      end
    end
  end

  localparam [DIST_W-GROUP_CNT_W-1:0] PAD = {DIST_W - GROUP_CNT_W{1'b0}};
  wire [DIST_W-1:0] lrx_dist_a = {PAD, lrx_group_ones[0+:GROUP_CNT_W]} +
      {PAD, lrx_group_ones[4+:GROUP_CNT_W]};
  wire [DIST_W-1:0] lrx_dist_b = {PAD, lrx_group_ones[8+:GROUP_CNT_W]} +
      {PAD, lrx_group_ones[12+:GROUP_CNT_W]};
  wire [DIST_W-1:0] lrx_dist_c = {PAD, lrx_group_ones[16+:GROUP_CNT_W]} +
      {PAD, lrx_group_ones[20+:GROUP_CNT_W]};
  wire [DIST_W-1:0] lrx_dist_d = {PAD, lrx_group_ones[24+:GROUP_CNT_W]} +
      {PAD, lrx_group_ones[28+:GROUP_CNT_W]};
  wire [DIST_W-1:0] lrx_scr_dist = (lrx_dist_a + lrx_dist_b) + (lrx_dist_c + lrx_dist_d);

  wire lrx_scr_match = lrx_scr_diff == {AZD_SCR_W{1'b0}};
  wire lrx_scr_near = lrx_scr_dist <= SCR_NEAR;
  wire lrx_scr_load = lrx_fr_state_slot && lrx_fr_scram_ok &&
      (!lrx_fr_pass || !lrx_scr_near || lrx_scr_bad);
  wire lrx_scr_mismatch = lrx_fr_state_slot && lrx_fr_pass && !(lrx_fr_scram_ok && lrx_scr_match);
  wire lrx_scr_good = lrx_fr_state_slot && lrx_fr_pass && lrx_fr_scram_ok && lrx_scr_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_dsc_q <= {AZD_SCR_W{1'b0}};
      lrx_scr_mis_q <= {MIS_W{1'b0}};
      lrx_scr_bad <= 1'b0;
      lrx_ev_scr_bad <= 1'b0;
    end else begin
      if (lrx_scr_load) lrx_dsc_q <= lrx_fr_word[AZD_SCR_W-1:0];
      else if (lrx_fr_scrambled) lrx_dsc_q <= lrx_dsc_next;

      lrx_ev_scr_bad <= 1'b0;
      if (!lrx_mf_locked) begin
        lrx_scr_mis_q <= {MIS_W{1'b0}};
        lrx_scr_bad   <= 1'b0;
      end else if (lrx_scr_good) begin
        lrx_scr_mis_q <= {MIS_W{1'b0}};
        lrx_scr_bad   <= 1'b0;
      end else if (lrx_scr_mismatch) begin
        if (lrx_scr_mis_q == SCR_BAD_LAST) begin
          lrx_scr_bad <= 1'b1;
          lrx_ev_scr_bad <= !lrx_scr_bad;
        end else begin
          lrx_scr_mis_q <= lrx_scr_mis_q + 1'b1;
        end
      end
    end
  end

  // receive bus; lock status delayed to line up with the words

  wire lrx_fr_deliver = lrx_fr_valid && lrx_fr_pass && lrx_mf_locked && !lrx_fr_scram &&
      !lrx_fr_diag;
  reg lrx_blk_lock_d1;
  reg lrx_crc_valid_s4;
  reg lrx_crc_sync_s4;
  reg lrx_crc_diag_s4;
  reg lrx_crc_pass_s4;
  reg [1:0] lrx_frm_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_valid <= 1'b0;
      lrx_ctrl <= 1'b0;
      lrx_bad <= 1'b0;
      lrx_sync <= 1'b0;
      lrx_blk_lock_d1 <= 1'b0;
      lrx_blk_lock <= 1'b0;
      lrx_mf_lock <= 1'b0;
      lrx_crc_valid_s4 <= 1'b0;
      lrx_crc_sync_s4 <= 1'b0;
      lrx_crc_diag_s4 <= 1'b0;
      lrx_crc_pass_s4 <= 1'b0;
      lrx_frm_s4 <= 2'b00;
      lrx_ev_blk_loss <= 1'b0;
      lrx_ev_mf_loss <= 1'b0;
      lrx_ev_skip <= 1'b0;
      lrx_ev_phy_loss <= 1'b0;
      lrx_ev_framing <= 1'b0;
      lrx_phy_lock_q <= 1'b0;
    end else begin
      lrx_valid <= lrx_fr_deliver;
      lrx_ctrl <= lrx_fr_frm == AZD_FRM_CTRL;
      lrx_bad <= !(^lrx_fr_frm);
      lrx_sync <= lrx_fr_deliver && lrx_fr_sync;
      lrx_blk_lock_d1 <= lrx_blk_locked;
      lrx_blk_lock <= lrx_blk_lock_d1;
      lrx_mf_lock <= lrx_mf_locked;
      lrx_crc_valid_s4 <= lrx_fr_valid;
      lrx_crc_sync_s4 <= lrx_fr_sync;
      lrx_crc_diag_s4 <= lrx_fr_diag;
      lrx_crc_pass_s4 <= lrx_fr_pass && lrx_mf_locked;
      lrx_frm_s4 <= lrx_fr_frm;
      lrx_ev_blk_loss <= lrx_blk_loss;
      lrx_ev_mf_loss <= lrx_mf_loss;
      lrx_ev_skip <= lrx_skip_drop;
      lrx_phy_lock_q <= lrx_phy_lock;
      lrx_ev_phy_loss <= lrx_phy_lock_q && !lrx_phy_lock;
      // every block taken while block-locked, whatever its slot, except one removed as a skip
      lrx_ev_framing <= lrx_valid_s2 && !(^lrx_frm_s2) && !lrx_skip_s2;
    end
  end

  always @(posedge clk)
    if (lrx_fr_valid)
      lrx_word <= lrx_fr_word ^ (lrx_fr_scrambled ? lrx_keystream : {AZD_WORD_W{1'b0}});

  // crc32 check of the diagnostic word

  wire [AZD_WORD_W-1:0] lrx_crc_word = lrx_crc_diag_s4 ? {lrx_word[AZD_WORD_W-1:CRC_W], {CRC_W{1'b0}}} :
      lrx_word;
  wire [CRC_W-1:0] lrx_crc_data_term;
  wire [CRC_W-1:0] lrx_crc_state_term;

  reg lrx_crc_valid_s5;
  reg lrx_crc_sync_s5;
  reg lrx_check_s5;
  reg lrx_diag_ok_s5;
  reg [CRC_W-1:0] lrx_crc_data_s5;
  reg [CRC_W-1:0] lrx_crc_field_s5;
  reg [AZD_DIAG_FIELDS_W-1:0] lrx_fields_s5;
  reg [CRC_W-1:0] lrx_crc_q;
  reg lrx_check_s6;
  reg lrx_diag_ok_s6;
  reg [CRC_W-1:0] lrx_crc_field_s6;
  reg [AZD_DIAG_FIELDS_W-1:0] lrx_fields_s6;

  wire [CRC_W-1:0] lrx_crc_base = lrx_crc_sync_s5 ? AZD_CRC32_INIT : lrx_crc_q;

  azd_crc32_64 u_crc32 (
      .crc_data(lrx_crc_word),
      .crc_state(lrx_crc_base),
      .crc_data_term(lrx_crc_data_term),
      .crc_state_term(lrx_crc_state_term)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_crc_valid_s5 <= 1'b0;
      lrx_crc_sync_s5 <= 1'b0;
      lrx_check_s5 <= 1'b0;
      lrx_diag_ok_s5 <= 1'b0;
      lrx_crc_q <= AZD_CRC32_INIT;
      lrx_check_s6 <= 1'b0;
      lrx_diag_ok_s6 <= 1'b0;
      lrx_diag_valid <= 1'b0;
      lrx_diag_fields <= {AZD_DIAG_FIELDS_W{1'b0}};
      lrx_ev_crc32 <= 1'b0;
    end else begin
      lrx_crc_valid_s5 <= lrx_crc_valid_s4;
      lrx_crc_sync_s5 <= lrx_crc_sync_s4;
      lrx_check_s5 <= lrx_crc_valid_s4 && lrx_crc_diag_s4 && lrx_crc_pass_s4;
      lrx_diag_ok_s5 <= (lrx_frm_s4 == AZD_FRM_CTRL) &&
          (lrx_word[AZD_FTYPE_HI:AZD_FTYPE_LO] == AZD_FTYPE_DIAG);
      if (lrx_crc_valid_s5) lrx_crc_q <= lrx_crc_state_term ^ lrx_crc_data_s5;
      lrx_check_s6   <= lrx_check_s5;
      lrx_diag_ok_s6 <= lrx_diag_ok_s5;
      lrx_diag_valid <= lrx_check_s6 && lrx_diag_ok_s6 && (lrx_crc_q == lrx_crc_field_s6);
      lrx_ev_crc32   <= lrx_check_s6 && !(lrx_diag_ok_s6 && (lrx_crc_q == lrx_crc_field_s6));
      if (lrx_check_s6 && lrx_diag_ok_s6 && (lrx_crc_q == lrx_crc_field_s6))
        lrx_diag_fields <= lrx_fields_s6;
    end
  end

  always @(posedge clk) begin
    lrx_crc_data_s5 <= lrx_crc_data_term;
    lrx_crc_field_s5 <= lrx_word[CRC_W-1:0];
    lrx_fields_s5 <= lrx_word[AZD_FTYPE_LO-1:CRC_W];
    lrx_crc_field_s6 <= lrx_crc_field_s5;
    lrx_fields_s6 <= lrx_fields_s5;
  end

endmodule
