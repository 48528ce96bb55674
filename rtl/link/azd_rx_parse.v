module azd_rx_parse (
    clk,
    rst_n,
    lm_link_up,
    dsk_valid,
    dsk_data,
    dsk_ctrl,
    dsk_bad,
    pc_valid,
    pc_data,
    pc_ctrl,
    pc_good,
    pc_bad,
    pc_link,
    pc_link_type,
    pc_link_seq,
    pc_link_id,
    pc_seq_valid,
    pc_seq,
    pc_ack_valid,
    pc_ack,
    pc_fold_valid,
    pc_fold,
    pc_fold_split,
    pc_ev_crc24,
    pc_ev_unknown
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  parameter integer BUILD = AZD_BUILD_D2D;

  localparam integer WORDS = AZD_BEAT_WORDS;
  localparam integer CRC_W = AZD_CW_CRC_HI - AZD_CW_CRC_LO + 1;
  localparam integer LTYPE_W = AZD_CW_LTYPE_HI - AZD_CW_LTYPE_LO + 1;
  localparam integer EOPF_W = AZD_CW_EOPF_HI - AZD_CW_EOPF_LO + 1;
  localparam integer CHAN_FIELD_W = AZD_CW_CHAN_HI - AZD_CW_CHAN_LO + 1;

  input wire clk;
  input wire rst_n;
  input wire lm_link_up;
  input wire dsk_valid;
  input wire [AZD_BEAT_W-1:0] dsk_data;
  input wire [WORDS-1:0] dsk_ctrl;
  input wire [WORDS-1:0] dsk_bad;
  output reg pc_valid;
  output reg [AZD_BEAT_W-1:0] pc_data;
  output reg [WORDS-1:0] pc_ctrl;
  output reg [WORDS-1:0] pc_good;
  output reg [WORDS-1:0] pc_bad;
  output reg pc_link;
  output reg [LTYPE_W-1:0] pc_link_type;
  output reg [AZD_SEQ_W-1:0] pc_link_seq;
  output reg [AZD_SEQ_W-1:0] pc_link_id;
  output reg pc_seq_valid;
  output reg [AZD_SEQ_W-1:0] pc_seq;
  output reg pc_ack_valid;
  output reg [AZD_SEQ_W-1:0] pc_ack;
  output reg pc_fold_valid;
  output reg [AZD_SEQ_W-1:0] pc_fold;
  output reg pc_fold_split;
  output reg pc_ev_crc24;
  output reg pc_ev_unknown;

  // decode of every word as received
  reg [WORDS-1:0] pc_hdr_ctrl;
  reg [WORDS-1:0] pc_seg_kind;
  reg [WORDS-1:0] pc_link_kind;
  reg [WORDS-1:0] pc_replay;
  reg [WORDS-1:0] pc_unknown;
  reg [AZD_WORD_W-1:0] pc_word;
  reg [EOPF_W-1:0] pc_eopf;
  reg [LTYPE_W-1:0] pc_ltype;
  reg pc_eopf_reserved;
  reg pc_ltype_unknown;
  reg pc_chan_unknown;
  integer i;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      pc_word = dsk_data[i*AZD_WORD_W+:AZD_WORD_W];
      pc_eopf = pc_word[AZD_CW_EOPF_HI:AZD_CW_EOPF_LO];
      pc_ltype = pc_word[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO];
      pc_hdr_ctrl[i] = dsk_ctrl[i] & ~dsk_bad[i];
      pc_seg_kind[i] = pc_hdr_ctrl[i] & pc_word[AZD_CW_KIND_HI] &
          (pc_word[AZD_CW_KIND_HI:AZD_CW_KIND_LO] != AZD_CW_LINK);
      pc_link_kind[i] = pc_hdr_ctrl[i] & (pc_word[AZD_CW_KIND_HI:AZD_CW_KIND_LO] == AZD_CW_LINK);
      pc_replay[i] = pc_link_kind[i] & (pc_ltype == AZD_LTYPE_REPLAY_START);
      pc_eopf_reserved = ~pc_eopf[AZD_EOPF_EOP] & (pc_eopf[AZD_EOPF_EOP-1:1] != 2'b00);
      pc_ltype_unknown = (pc_ltype != AZD_LTYPE_IDLE) && (pc_ltype != AZD_LTYPE_RETRY_REQ) &&
          (pc_ltype != AZD_LTYPE_REPLAY_START) && (pc_ltype != AZD_LTYPE_SEQ_SYNC);
      pc_chan_unknown = pc_word[AZD_CW_KIND_HI-1] &
          (pc_word[AZD_CW_CHAN_HI:AZD_CW_CHAN_LO] >= AZD_CHANNELS[CHAN_FIELD_W-1:0]);
      pc_unknown[i] = pc_hdr_ctrl[i] & (~pc_word[AZD_CW_KIND_HI] |
          (pc_seg_kind[i] & (pc_eopf_reserved | pc_chan_unknown)) |
          (pc_link_kind[i] & pc_ltype_unknown));
    end
  end

  // crc24 engine, a good replay-start word restarts the accumulation
  localparam integer SIDE_W = 2 * WORDS;

  wire pc_crc_valid;
  wire [AZD_BEAT_W-1:0] pc_crc_data;
  wire [WORDS-1:0] pc_crc_ctrl;
  wire [WORDS-1:0] pc_crc_seg;
  wire [WORDS-1:0] pc_crc_link;
  wire [SIDE_W-1:0] pc_crc_side;
  wire [WORDS*CRC_W-1:0] pc_crc_value;

  azd_crc24_beat #(
      .CHECK (1),
      .SIDE_W(SIDE_W)
  ) u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .crc_adv(1'b1),
      .crc_in_valid(dsk_valid),
      .crc_in_restart(~lm_link_up),
      .crc_in_data(dsk_data),
      .crc_in_ctrl(pc_hdr_ctrl),
      .crc_in_seg(pc_seg_kind),
      .crc_in_link(pc_link_kind),
      .crc_in_replay(pc_replay),
      .crc_in_side({pc_unknown, dsk_bad}),
      .crc_out_valid(pc_crc_valid),
      .crc_out_data(pc_crc_data),
      .crc_out_ctrl(pc_crc_ctrl),
      .crc_out_seg(pc_crc_seg),
      .crc_out_link(pc_crc_link),
      .crc_out_side(pc_crc_side),
      .crc_out_value(pc_crc_value)
  );

  // check every control word; in D2D the low bits of a burst or idle word's remainder carry the
  // sequence number of its beat, which the retry receiver compares with its count
  localparam integer FOLD_W = (BUILD == AZD_BUILD_C2C) ? 0 : AZD_SEQ_W;

  wire [WORDS-1:0] pc_framing = pc_crc_side[0+:WORDS];
  wire [WORDS-1:0] pc_form_unknown = pc_crc_side[WORDS+:WORDS];
  wire [WORDS-1:0] pc_checked = pc_crc_seg | pc_crc_link;
  reg [WORDS-1:0] pc_crc_ok;
  reg [CRC_W-1:0] pc_syndrome;
  reg [WORDS*AZD_SEQ_W-1:0] pc_word_fold;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      pc_syndrome = pc_crc_value[i*CRC_W+:CRC_W] ^ pc_crc_data[i*AZD_WORD_W+AZD_CW_CRC_LO+:CRC_W];
      if (pc_crc_seg[i]) begin
        pc_crc_ok[i] = pc_syndrome[CRC_W-1:FOLD_W] == {CRC_W - FOLD_W{1'b0}};
        pc_word_fold[i*AZD_SEQ_W+:AZD_SEQ_W] = (FOLD_W != 0) ? pc_syndrome[AZD_SEQ_W-1:0] :
                                                                {AZD_SEQ_W{1'b0}};
      end else begin
        pc_crc_ok[i] = pc_syndrome == {CRC_W{1'b0}};
        pc_word_fold[i*AZD_SEQ_W+:AZD_SEQ_W] = {AZD_SEQ_W{1'b0}};
      end
    end
  end

  wire [WORDS-1:0] pc_crc_fail = pc_checked & ~pc_crc_ok;
  wire [WORDS-1:0] pc_word_good = pc_checked & pc_crc_ok & ~pc_form_unknown;
  wire [WORDS-1:0] pc_word_unknown = (pc_crc_ctrl & ~pc_checked) | (pc_checked & pc_crc_ok & pc_form_unknown);

  reg pc_valid_s1;
  reg [AZD_BEAT_W-1:0] pc_data_s1;
  reg [WORDS-1:0] pc_ctrl_s1;
  reg [WORDS-1:0] pc_good_s1;
  reg [WORDS-1:0] pc_bad_s1;
  reg [WORDS-1:0] pc_good_link_s1;
  reg [WORDS-1:0] pc_good_idle_s1;
  reg [WORDS-1:0] pc_good_close_s1;
  reg [WORDS*AZD_SEQ_W-1:0] pc_fold_s1;
  reg pc_crc24_s1;
  reg pc_unknown_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_valid_s1   <= 1'b0;
      pc_crc24_s1   <= 1'b0;
      pc_unknown_s1 <= 1'b0;
    end else begin
      pc_valid_s1   <= pc_crc_valid;
      pc_crc24_s1   <= pc_crc_valid & (|pc_crc_fail);
      pc_unknown_s1 <= pc_crc_valid & (|pc_word_unknown);
    end
  end

  always @(posedge clk) begin
    pc_data_s1 <= pc_crc_data;
    pc_ctrl_s1 <= pc_crc_ctrl;
    pc_good_s1 <= pc_word_good;
    pc_bad_s1 <= pc_framing | pc_crc_fail | pc_word_unknown;
    pc_good_link_s1 <= pc_word_good & pc_crc_link;
    for (i = 0; i < WORDS; i = i + 1) begin
      pc_good_idle_s1[i] <= pc_word_good[i] & pc_crc_seg[i] &
          ~pc_crc_data[i*AZD_WORD_W+AZD_CW_KIND_HI-1];
    end
    pc_good_close_s1 <= pc_word_good & pc_crc_seg;
    pc_fold_s1 <= pc_word_fold;
  end

  // beat summaries: first good link word, first good idle word, last good burst or idle word
  reg pc_link_any;
  reg [AZD_WORD_W-1:0] pc_link_word;
  reg pc_idle_any;
  reg [AZD_WORD_W-1:0] pc_idle_word;
  reg pc_close_any;
  reg [AZD_WORD_W-1:0] pc_close_word;
  reg [WORDS-1:0] pc_link_first;
  reg [WORDS-1:0] pc_idle_first;
  reg [WORDS-1:0] pc_close_last;
  reg [WORDS-1:0] pc_link_seen;
  reg [WORDS-1:0] pc_idle_seen;
  reg [WORDS-1:0] pc_close_seen;
  reg [WORDS-1:0] pc_close_first;
  reg [WORDS-1:0] pc_close_after;
  reg [AZD_SEQ_W-1:0] pc_fold_first;
  reg pc_fold_differs;

  always @* begin
    pc_link_seen  = pc_good_link_s1;
    pc_idle_seen  = pc_good_idle_s1;
    pc_close_seen = pc_good_close_s1;
    for (i = 1; i < WORDS; i = i * 2) begin
      pc_link_seen  = pc_link_seen | (pc_link_seen << i);
      pc_idle_seen  = pc_idle_seen | (pc_idle_seen << i);
      pc_close_seen = pc_close_seen | (pc_close_seen >> i);
    end
    pc_link_first  = pc_good_link_s1 & ~(pc_link_seen << 1);
    pc_idle_first  = pc_good_idle_s1 & ~(pc_idle_seen << 1);
    pc_close_last  = pc_good_close_s1 & ~(pc_close_seen >> 1);
    pc_close_after = pc_good_close_s1;
    for (i = 1; i < WORDS; i = i * 2) pc_close_after = pc_close_after | (pc_close_after << i);
    pc_close_first = pc_good_close_s1 & ~(pc_close_after << 1);
    pc_link_word   = {AZD_WORD_W{1'b0}};
    pc_idle_word   = {AZD_WORD_W{1'b0}};
    pc_close_word  = {AZD_WORD_W{1'b0}};
    for (i = 0; i < WORDS; i = i + 1) begin
      pc_link_word = pc_link_word | ({AZD_WORD_W{pc_link_first[i]}} &
                                     pc_data_s1[i*AZD_WORD_W+:AZD_WORD_W]);
      pc_idle_word = pc_idle_word | ({AZD_WORD_W{pc_idle_first[i]}} &
                                     pc_data_s1[i*AZD_WORD_W+:AZD_WORD_W]);
      pc_close_word = pc_close_word | ({AZD_WORD_W{pc_close_last[i]}} &
                                       pc_data_s1[i*AZD_WORD_W+:AZD_WORD_W]);
    end
    // every burst and idle word of one beat carries the same number
    pc_fold_first = {AZD_SEQ_W{1'b0}};
    for (i = 0; i < WORDS; i = i + 1)
    pc_fold_first = pc_fold_first | ({AZD_SEQ_W{pc_close_first[i]}} &
                                     pc_fold_s1[i*AZD_SEQ_W+:AZD_SEQ_W]);
    pc_fold_differs = 1'b0;
    for (i = 0; i < WORDS; i = i + 1)
    pc_fold_differs = pc_fold_differs |
        (pc_good_close_s1[i] & (pc_fold_s1[i*AZD_SEQ_W+:AZD_SEQ_W] != pc_fold_first));
    pc_link_any  = |pc_good_link_s1;
    pc_idle_any  = |pc_good_idle_s1;
    pc_close_any = |pc_good_close_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_valid <= 1'b0;
      pc_link <= 1'b0;
      pc_seq_valid <= 1'b0;
      pc_ack_valid <= 1'b0;
      pc_fold_valid <= 1'b0;
      pc_fold_split <= 1'b0;
      pc_ev_crc24 <= 1'b0;
      pc_ev_unknown <= 1'b0;
    end else begin
      pc_valid <= pc_valid_s1;
      pc_link <= pc_valid_s1 & pc_link_any;
      pc_seq_valid <= pc_valid_s1 & pc_idle_any;
      pc_ack_valid <= pc_valid_s1 & pc_close_any;
      pc_fold_valid <= pc_valid_s1 & pc_close_any & (FOLD_W != 0);
      pc_fold_split <= pc_valid_s1 & pc_fold_differs;
      pc_ev_crc24 <= pc_crc24_s1;
      pc_ev_unknown <= pc_unknown_s1;
    end
  end

  always @(posedge clk) begin
    pc_data <= pc_data_s1;
    pc_ctrl <= pc_ctrl_s1;
    pc_good <= pc_good_s1;
    pc_bad <= pc_bad_s1;
    pc_link_type <= pc_link_word[AZD_CW_LTYPE_HI:AZD_CW_LTYPE_LO];
    pc_link_seq <= pc_link_word[AZD_CW_SEQ_HI:AZD_CW_SEQ_LO];
    pc_link_id <= pc_link_word[AZD_CW_REQID_HI:AZD_CW_REQID_LO];
    pc_seq <= pc_idle_word[AZD_CW_SEQ_HI:AZD_CW_SEQ_LO];
    pc_ack <= pc_close_word[AZD_CW_ACK_HI:AZD_CW_ACK_LO];
    pc_fold <= pc_fold_first;
  end

endmodule
