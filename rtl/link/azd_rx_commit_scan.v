module azd_rx_commit_scan (
    clk,
    rst_n,
    rr_valid,
    rr_data,
    rr_ctrl,
    rr_good,
    rr_bad,
    rr_seq,
    rr_first,
    rr_resume,
    rr_abort,
    lm_peer_reset,
    cs_valid,
    cs_abort,
    cs_resume,
    cs_seq,
    cs_first,
    cs_data,
    cs_err,
    cs_place,
    cs_data0,
    cs_closed,
    cs_close_pos,
    cs_close_eopf,
    cs_open,
    cs_open_lo,
    cs_open_ch,
    cs_open_sop,
    cs_ack0,
    cs_drop_ch,
    cs_drop_all,
    cs_last_err
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer WORDS = AZD_BEAT_WORDS;
  localparam integer EOPF_W = AZD_CW_EOPF_HI - AZD_CW_EOPF_LO + 1;
  localparam integer SLOTS = 3;
  localparam integer N_W = AZD_POS_W + 1;

  input wire clk;
  input wire rst_n;
  input wire rr_valid;
  input wire [AZD_BEAT_W-1:0] rr_data;
  input wire [WORDS-1:0] rr_ctrl;
  input wire [WORDS-1:0] rr_good;
  input wire [WORDS-1:0] rr_bad;
  input wire [AZD_SEQ_W-1:0] rr_seq;
  input wire [AZD_POS_W-1:0] rr_first;
  input wire rr_resume;
  input wire rr_abort;
  input wire lm_peer_reset;
  output reg cs_valid;
  output reg cs_abort;
  output reg cs_resume;
  output reg [AZD_SEQ_W-1:0] cs_seq;
  output reg [AZD_POS_W-1:0] cs_first;
  output reg [AZD_BEAT_W-1:0] cs_data;
  output reg cs_err;
  output reg cs_place;
  output reg cs_data0;
  output reg [SLOTS-1:0] cs_closed;
  output reg [SLOTS*AZD_POS_W-1:0] cs_close_pos;
  output reg [SLOTS*EOPF_W-1:0] cs_close_eopf;
  output reg [SLOTS-1:1] cs_open;
  output reg [SLOTS*N_W-1:N_W] cs_open_lo;
  output reg [SLOTS*AZD_CH_W-1:AZD_CH_W] cs_open_ch;
  output reg [SLOTS-1:1] cs_open_sop;
  output reg [AZD_SEQ_W-1:0] cs_ack0;
  output reg [AZD_PKT_CHANNELS-1:0] cs_drop_ch;
  output reg cs_drop_all;
  output reg cs_last_err;

  function automatic [WORDS-1:0] upto;
    input [WORDS-1:0] v;
    integer s;
    begin
      upto = v;
      for (s = 1; s < WORDS; s = s * 2) upto = upto | (upto << s);
    end
  endfunction

  function automatic [WORDS-1:0] first_one;
    input [WORDS-1:0] v;
    begin
      first_one = v & ~(upto(v) << 1);
    end
  endfunction

  function automatic [AZD_POS_W-1:0] encode;
    input [WORDS-1:0] onehot;
    integer p;
    begin
      encode = {AZD_POS_W{1'b0}};
      for (p = 0; p < WORDS; p = p + 1)
      encode = encode | ({AZD_POS_W{onehot[p]}} & p[AZD_POS_W-1:0]);
    end
  endfunction

  // word classes from the first word to process
  reg [WORDS-1:0] cs_skip;
  reg [WORDS-1:0] cs_burst;
  reg [WORDS-1:0] cs_idle;
  reg [WORDS-1:0] cs_link;
  reg [WORDS-1:0] cs_word;
  reg [WORDS-1:0] cs_bad;
  reg [2:0] cs_kind;
  integer i, s;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      cs_skip[i] = i < rr_first;
      cs_kind = rr_data[i*AZD_WORD_W+AZD_CW_KIND_LO+:3];
      cs_burst[i] = ~cs_skip[i] & rr_ctrl[i] & rr_good[i] & (cs_kind[2:1] == AZD_CW_BURST[2:1]);
      cs_idle[i] = ~cs_skip[i] & rr_ctrl[i] & rr_good[i] & (cs_kind == AZD_CW_IDLE);
      cs_link[i] = ~cs_skip[i] & rr_ctrl[i] & rr_good[i] & (cs_kind == AZD_CW_LINK);
      cs_word[i] = ~cs_skip[i] & ~rr_ctrl[i] & ~rr_bad[i];
      cs_bad[i] = ~cs_skip[i] & (rr_bad[i] | (rr_ctrl[i] & ~rr_good[i]));
    end
  end

  // data after an idle word and before the next burst word belongs to no burst
  reg [WORDS-1:0] cs_scan_set;
  reg [WORDS-1:0] cs_scan_idle;
  reg [WORDS-1:0] cs_next_set;
  reg [WORDS-1:0] cs_next_idle;
  reg [WORDS-1:0] cs_orphan;

  // a failed word ends the idle stretch too, since the data after it has an unknown owner
  always @* begin
    cs_scan_set  = cs_burst | cs_idle | cs_bad;
    cs_scan_idle = cs_idle;
    for (s = 1; s < WORDS; s = s * 2) begin
      cs_next_set  = cs_scan_set | (cs_scan_set << s);
      cs_next_idle = cs_scan_idle;
      for (i = s; i < WORDS; i = i + 1) if (!cs_scan_set[i]) cs_next_idle[i] = cs_scan_idle[i-s];
      cs_scan_set  = cs_next_set;
      cs_scan_idle = cs_next_idle;
    end
    cs_orphan = cs_word & (cs_scan_idle << 1);
  end

  // burst words in order, a third one has no segment
  wire [WORDS-1:0] cs_first_burst = first_one(cs_burst);
  wire [WORDS-1:0] cs_second_burst = first_one(cs_burst & ~cs_first_burst);
  wire [WORDS-1:0] cs_extra_burst = cs_burst & ~cs_first_burst & ~cs_second_burst;
  wire cs_all_link = &(cs_link | cs_skip);
  wire [WORDS-1:0] cs_err_words = cs_bad | cs_orphan | cs_extra_burst | (cs_link & {WORDS{~cs_all_link}});

  reg cs_valid_s1;
  reg cs_abort_s1;
  reg cs_resume_s1;
  reg [AZD_SEQ_W-1:0] cs_seq_s1;
  reg [AZD_POS_W-1:0] cs_first_s1;
  reg [AZD_BEAT_W-1:0] cs_data_s1;
  reg [WORDS-1:0] cs_close_s1;
  reg [WORDS-1:0] cs_word_s1;
  reg [WORDS-1:0] cs_err_s1;
  reg cs_place_s1;
  reg [WORDS-1:0] cs_burst1_s1;
  reg [WORDS-1:0] cs_burst2_s1;
  reg [WORDS-1:0] cs_after1_s1;
  reg [WORDS-1:0] cs_after2_s1;
  reg [WORDS-1:0] cs_bursts_s1;

  // a beat of link words only is left out, it neither commits nor carries data, and beats
  // still in flight at a peer reset belong to the old epoch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_valid_s1 <= 1'b0;
      cs_abort_s1 <= 1'b0;
    end else begin
      cs_valid_s1 <= rr_valid & ~cs_all_link & ~lm_peer_reset;
      cs_abort_s1 <= rr_abort;
    end
  end

  always @(posedge clk) begin
    cs_resume_s1 <= rr_resume;
    cs_seq_s1 <= rr_seq;
    cs_first_s1 <= rr_first;
    cs_data_s1 <= rr_data;
    cs_close_s1 <= cs_burst | cs_idle;
    cs_word_s1 <= cs_word;
    cs_err_s1 <= cs_err_words;
    cs_place_s1 <= |(cs_orphan | cs_extra_burst);
    cs_burst1_s1 <= cs_first_burst;
    cs_burst2_s1 <= cs_second_burst;
    cs_after1_s1 <= upto(cs_first_burst) << 1;
    cs_after2_s1 <= upto(cs_second_burst) << 1;
    cs_bursts_s1 <= cs_burst;
  end

  // closing words of the three slots, cut at the first error
  wire [WORDS-1:0] cs_clean = ~upto(cs_err_s1);
  wire [WORDS-1:0] cs_close0 = first_one(cs_close_s1);
  wire [WORDS-1:0] cs_close1 = first_one(cs_close_s1 & cs_after1_s1);
  wire [WORDS-1:0] cs_close2 = first_one(cs_close_s1 & cs_after2_s1);
  wire [WORDS-1:0] cs_before0 = ~upto(cs_close0);
  reg [EOPF_W-1:0] cs_eopf0;
  reg [EOPF_W-1:0] cs_eopf1;
  reg [EOPF_W-1:0] cs_eopf2;
  reg [AZD_CH_W-1:0] cs_ch1;
  reg [AZD_CH_W-1:0] cs_ch2;
  reg cs_sop1;
  reg cs_sop2;

  always @* begin
    cs_eopf0 = {EOPF_W{1'b0}};
    cs_eopf1 = {EOPF_W{1'b0}};
    cs_eopf2 = {EOPF_W{1'b0}};
    cs_ch1   = {AZD_CH_W{1'b0}};
    cs_ch2   = {AZD_CH_W{1'b0}};
    cs_sop1  = 1'b0;
    cs_sop2  = 1'b0;
    for (i = 0; i < WORDS; i = i + 1) begin
      cs_eopf0 = cs_eopf0 | ({EOPF_W{cs_close0[i]}} & cs_data_s1[i*AZD_WORD_W+AZD_CW_EOPF_LO+:EOPF_W]);
      cs_eopf1 = cs_eopf1 | ({EOPF_W{cs_close1[i]}} & cs_data_s1[i*AZD_WORD_W+AZD_CW_EOPF_LO+:EOPF_W]);
      cs_eopf2 = cs_eopf2 | ({EOPF_W{cs_close2[i]}} & cs_data_s1[i*AZD_WORD_W+AZD_CW_EOPF_LO+:EOPF_W]);
      cs_ch1 = cs_ch1 | ({AZD_CH_W{cs_burst1_s1[i]}} & cs_data_s1[i*AZD_WORD_W+AZD_CW_CHAN_LO+:AZD_CH_W]);
      cs_ch2 = cs_ch2 | ({AZD_CH_W{cs_burst2_s1[i]}} & cs_data_s1[i*AZD_WORD_W+AZD_CW_CHAN_LO+:AZD_CH_W]);
      cs_sop1 = cs_sop1 | (cs_burst1_s1[i] & cs_data_s1[i*AZD_WORD_W+AZD_CW_SOP]);
      cs_sop2 = cs_sop2 | (cs_burst2_s1[i] & cs_data_s1[i*AZD_WORD_W+AZD_CW_SOP]);
    end
  end

  // c2c: what the words from the first error on name, and whether two errors meet with no good
  // burst or idle word between them
  wire [WORDS-1:0] cs_dropped = upto(cs_err_s1);
  reg [AZD_PKT_CHANNELS-1:0] cs_named;
  reg [AZD_SEQ_W-1:0] cs_ack_w;
  reg [AZD_CH_W-1:0] cs_ch_w;
  reg [AZD_SEQ_W-1:0] cs_ack_first;
  reg [WORDS-1:0] cs_ev_set;
  reg [WORDS-1:0] cs_ev_err;
  reg [WORDS-1:0] cs_ev_set_n;
  reg [WORDS-1:0] cs_ev_err_n;

  always @* begin
    cs_named = {AZD_PKT_CHANNELS{1'b0}};
    cs_ack_first = {AZD_SEQ_W{1'b0}};
    for (i = 0; i < WORDS; i = i + 1) begin
      cs_ack_w = cs_data_s1[i*AZD_WORD_W+AZD_CW_ACK_LO+:AZD_SEQ_W];
      cs_ch_w  = cs_data_s1[i*AZD_WORD_W+AZD_CW_CHAN_LO+:AZD_CH_W];
      if (cs_dropped[i] && cs_bursts_s1[i] && !cs_ch_w[AZD_CH_W-1])
        cs_named[cs_ch_w[AZD_CH_W-2:0]] = 1'b1;
      if (cs_dropped[i] && cs_close_s1[i] && cs_ack_w[AZD_SEQ_W-1] && !cs_ack_w[AZD_CH_W-1])
        cs_named[cs_ack_w[AZD_CH_W-2:0]] = 1'b1;
      if (cs_close0[i]) cs_ack_first = cs_ack_w;
    end

    // for each word, the kind of the nearest earlier event, error or good closing word
    cs_ev_set = cs_err_s1 | cs_close_s1;
    cs_ev_err = cs_err_s1;
    for (s = 1; s < WORDS; s = s * 2) begin
      cs_ev_set_n = cs_ev_set | (cs_ev_set << s);
      cs_ev_err_n = cs_ev_err;
      for (i = s; i < WORDS; i = i + 1) if (!cs_ev_set[i]) cs_ev_err_n[i] = cs_ev_err[i-s];
      cs_ev_set = cs_ev_set_n;
      cs_ev_err = cs_ev_err_n;
    end
  end

  always @(posedge clk) begin
    cs_ack0 <= cs_ack_first;
    cs_drop_ch <= cs_named;
    cs_drop_all <= |(cs_err_s1 & (cs_ev_err << 1) & (cs_ev_set << 1));
    cs_last_err <= cs_ev_err[WORDS-1] & cs_ev_set[WORDS-1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_valid <= 1'b0;
      cs_abort <= 1'b0;
    end else begin
      cs_valid <= cs_valid_s1 & ~lm_peer_reset;
      cs_abort <= cs_abort_s1;
    end
  end

  always @(posedge clk) begin
    cs_resume <= cs_resume_s1;
    cs_seq <= cs_seq_s1;
    cs_first <= cs_first_s1;
    cs_data <= cs_data_s1;
    cs_err <= |cs_err_s1;
    cs_place <= cs_place_s1;
    cs_data0 <= |(cs_word_s1 & cs_before0 & cs_clean);
    cs_closed <= {|(cs_close2 & cs_clean), |(cs_close1 & cs_clean), |(cs_close0 & cs_clean)};
    cs_close_pos <= {encode(cs_close2), encode(cs_close1), encode(cs_close0)};
    cs_close_eopf <= {cs_eopf2, cs_eopf1, cs_eopf0};
    cs_open <= {|(cs_burst2_s1 & cs_clean), |(cs_burst1_s1 & cs_clean)};
    cs_open_lo <= {{1'b0, encode(cs_burst2_s1)} + 1'b1, {1'b0, encode(cs_burst1_s1)} + 1'b1};
    cs_open_ch <= {cs_ch2, cs_ch1};
    cs_open_sop <= {cs_sop2, cs_sop1};
  end

endmodule
