module azd_ctrl_stamp (
    clk,
    rst_n,
    map_tx_adv,
    lm_link_up,
    rt_beat_data,
    rt_beat_ctrl,
    rt_beat_link,
    rt_beat_seq,
    fc_tx_cal,
    rr_ack_seq,
    st_beat_data,
    st_beat_ctrl
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  parameter integer BUILD = AZD_BUILD_D2D;

  localparam integer WORDS = AZD_BEAT_WORDS;
  localparam integer CRC_W = AZD_CW_CRC_HI - AZD_CW_CRC_LO + 1;
  localparam integer CHUNKS = AZD_CAL_WORDS;
  localparam [AZD_CAL_ENTRIES-1:0] CAL_USED = {
    {AZD_CAL_ENTRIES - AZD_CHANNELS{1'b0}}, {AZD_CHANNELS{1'b1}}
  };

  input wire clk;
  input wire rst_n;
  input wire map_tx_adv;
  input wire lm_link_up;
  input wire [AZD_BEAT_W-1:0] rt_beat_data;
  input wire [WORDS-1:0] rt_beat_ctrl;
  input wire rt_beat_link;
  input wire [AZD_SEQ_W-1:0] rt_beat_seq;
  input wire [AZD_CAL_ENTRIES-1:0] fc_tx_cal;
  input wire [AZD_SEQ_W-1:0] rr_ack_seq;
  output reg [AZD_BEAT_W-1:0] st_beat_data;
  output reg [WORDS-1:0] st_beat_ctrl;

  // rotate a one-hot chunk index by another
  function automatic [CHUNKS-1:0] chunk_add;
    input [CHUNKS-1:0] a;
    input [CHUNKS-1:0] b;
    integer i, j;
    begin
      chunk_add = {CHUNKS{1'b0}};
      for (i = 0; i < CHUNKS; i = i + 1)
      for (j = 0; j < CHUNKS; j = j + 1)
      chunk_add[(i+j)%CHUNKS] = chunk_add[(i+j)%CHUNKS] | (a[i] & b[j]);
    end
  endfunction

  localparam [CHUNKS-1:0] CHUNK_ZERO = {{CHUNKS - 1{1'b0}}, 1'b1};
  localparam [CHUNKS-1:0] CHUNK_ONE = {{CHUNKS - 2{1'b0}}, 2'b10};

  // word kinds
  reg [WORDS-1:0] st_burst;
  reg [WORDS-1:0] st_idle;
  reg [WORDS-1:0] st_link;
  reg [WORDS-1:0] st_replay;
  integer i;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      st_burst[i] = rt_beat_ctrl[i] &
          (rt_beat_data[i*AZD_WORD_W+AZD_CW_KIND_LO+1+:2] == AZD_CW_BURST[2:1]);
      st_idle[i] = rt_beat_ctrl[i] & (rt_beat_data[i*AZD_WORD_W+AZD_CW_KIND_LO+:3] == AZD_CW_IDLE);
      st_link[i] = rt_beat_ctrl[i] & (rt_beat_data[i*AZD_WORD_W+AZD_CW_KIND_LO+:3] == AZD_CW_LINK);
      st_replay[i] = st_link[i] &
          (rt_beat_data[i*AZD_WORD_W+AZD_CW_LTYPE_LO+:4] == AZD_LTYPE_REPLAY_START);
    end
  end

  // calendar chunk of every control word, prefix scan of one-hot counts mod 5
  reg [CHUNKS-1:0] st_chunk_base;
  reg [WORDS*CHUNKS-1:0] st_scan;
  reg [WORDS*CHUNKS-1:0] st_scan_next;
  reg [WORDS*CHUNKS-1:0] st_chunk;
  reg [CHUNKS-1:0] st_chunk_carry;
  integer d;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1)
    st_scan[i*CHUNKS+:CHUNKS] = rt_beat_ctrl[i] ? CHUNK_ONE : CHUNK_ZERO;
    for (d = 1; d < WORDS; d = d * 2) begin
      st_scan_next = st_scan;
      for (i = d; i < WORDS; i = i + 1)
      st_scan_next[i*CHUNKS+:CHUNKS] =
          chunk_add(st_scan[i*CHUNKS+:CHUNKS], st_scan[(i-d)*CHUNKS+:CHUNKS]);
      st_scan = st_scan_next;
    end
    st_chunk[0+:CHUNKS] = st_chunk_base;
    for (i = 1; i < WORDS; i = i + 1)
    st_chunk[i*CHUNKS+:CHUNKS] = chunk_add(st_chunk_base, st_scan[(i-1)*CHUNKS+:CHUNKS]);
    st_chunk_carry = chunk_add(st_chunk_base, st_scan[(WORDS-1)*CHUNKS+:CHUNKS]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st_chunk_base <= CHUNK_ZERO;
    else if (map_tx_adv) st_chunk_base <= st_chunk_carry;
  end

  // acknowledge field of every burst and idle word
  reg [WORDS*AZD_SEQ_W-1:0] st_ack;
  wire [AZD_SEQ_W-1:0] st_idle_seq;

  generate
    if (BUILD == AZD_BUILD_C2C) begin : g_close
      // the burst each word closes: prefix scan where burst words open and idle words close
      reg [WORDS-1:0] scan_set;
      reg [WORDS-1:0] scan_open;
      reg [WORDS*AZD_CH_W-1:0] scan_ch;
      reg [WORDS-1:0] next_set;
      reg [WORDS-1:0] next_open;
      reg [WORDS*AZD_CH_W-1:0] next_ch;
      reg carry_open;
      reg [AZD_CH_W-1:0] carry_ch;
      reg before_open;
      reg [AZD_CH_W-1:0] before_ch;
      reg end_open;
      reg [AZD_CH_W-1:0] end_ch;
      integer j, s;

      always @* begin
        for (j = 0; j < WORDS; j = j + 1) begin
          scan_set[j] = st_burst[j] | st_idle[j];
          scan_open[j] = st_burst[j];
          scan_ch[j*AZD_CH_W+:AZD_CH_W] = rt_beat_data[j*AZD_WORD_W+AZD_CW_CHAN_LO+:AZD_CH_W];
        end
        for (s = 1; s < WORDS; s = s * 2) begin
          next_set  = scan_set;
          next_open = scan_open;
          next_ch   = scan_ch;
          for (j = s; j < WORDS; j = j + 1) begin
            if (!scan_set[j]) begin
              next_set[j] = scan_set[j-s];
              next_open[j] = scan_open[j-s];
              next_ch[j*AZD_CH_W+:AZD_CH_W] = scan_ch[(j-s)*AZD_CH_W+:AZD_CH_W];
            end
          end
          scan_set  = next_set;
          scan_open = next_open;
          scan_ch   = next_ch;
        end
        for (j = 0; j < WORDS; j = j + 1) begin
          if (j == 0 || !scan_set[j-1]) begin
            before_open = carry_open;
            before_ch   = carry_ch;
          end else begin
            before_open = scan_open[j-1];
            before_ch   = scan_ch[(j-1)*AZD_CH_W+:AZD_CH_W];
          end
          st_ack[j*AZD_SEQ_W+:AZD_SEQ_W] = before_open ? {1'b1, before_ch} : {AZD_SEQ_W{1'b0}};
        end
        end_open = scan_set[WORDS-1] ? scan_open[WORDS-1] : carry_open;
        end_ch   = scan_set[WORDS-1] ? scan_ch[(WORDS-1)*AZD_CH_W+:AZD_CH_W] : carry_ch;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          carry_open <= 1'b0;
          carry_ch   <= {AZD_CH_W{1'b0}};
        end else if (map_tx_adv) begin
          carry_open <= end_open;
          carry_ch   <= end_ch;
        end
      end

      assign st_idle_seq = {AZD_SEQ_W{1'b0}};

      // sequence and acknowledge numbers exist only with replay
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_numbers = ^{rr_ack_seq, rt_beat_seq};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_close
      always @* st_ack = {WORDS{rr_ack_seq}};
      assign st_idle_seq = rt_beat_seq;
    end
  endgenerate

  // fill the fields
  reg [AZD_BEAT_W-1:0] st_fill;
  reg [AZD_CAL_ENTRIES-1:0] st_cal;
  reg [AZD_CAL_PER_WORD-1:0] st_cal_word;
  integer k, e;

  always @* begin
    st_fill = rt_beat_data;
    // c2c sends its calendar out of band, so the in-band fields go out zero
    st_cal = (BUILD == AZD_BUILD_C2C) ? {AZD_CAL_ENTRIES{1'b0}} : fc_tx_cal & CAL_USED;
    st_cal_word = {AZD_CAL_PER_WORD{1'b0}};
    for (i = 0; i < WORDS; i = i + 1) begin
      if (rt_beat_ctrl[i]) begin
        st_cal_word = {AZD_CAL_PER_WORD{1'b0}};
        for (k = 0; k < CHUNKS; k = k + 1)
        for (e = 0; e < AZD_CAL_PER_WORD; e = e + 1)
        st_cal_word[AZD_CAL_PER_WORD-1-e] = st_cal_word[AZD_CAL_PER_WORD-1-e] |
            (st_chunk[i*CHUNKS+k] & st_cal[k*AZD_CAL_PER_WORD+e]);
        st_fill[i*AZD_WORD_W+AZD_CW_RSTCAL] = (BUILD != AZD_BUILD_C2C) && st_chunk[i*CHUNKS];
        st_fill[i*AZD_WORD_W+AZD_CW_CAL_LO+:AZD_CAL_PER_WORD] = st_cal_word;
        if (!rt_beat_link && (st_burst[i] || st_idle[i]))
          st_fill[i*AZD_WORD_W+AZD_CW_ACK_LO+:AZD_SEQ_W] = st_ack[i*AZD_SEQ_W+:AZD_SEQ_W];
        if (!rt_beat_link && st_idle[i])
          st_fill[i*AZD_WORD_W+AZD_CW_SEQ_LO+:AZD_SEQ_W] = st_idle_seq;
        st_fill[i*AZD_WORD_W+AZD_CW_CRC_LO+:CRC_W] = {CRC_W{1'b0}};
      end
    end
  end

  // a numbered beat folds its sequence number into the crc24 of its burst and idle words
  localparam integer SIDE_W = AZD_SEQ_W + 1;
  wire st_numbered = (BUILD != AZD_BUILD_C2C) && !rt_beat_link;

  reg st_valid_s1;
  reg st_restart_s1;
  reg [SIDE_W-1:0] st_side_s1;
  reg [AZD_BEAT_W-1:0] st_data_s1;
  reg [WORDS-1:0] st_ctrl_s1;
  reg [WORDS-1:0] st_seg_s1;
  reg [WORDS-1:0] st_link_s1;
  reg [WORDS-1:0] st_replay_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st_valid_s1 <= 1'b0;
    else if (map_tx_adv) st_valid_s1 <= 1'b1;
  end

  // the link was down since the last beat was taken
  reg st_link_down_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st_link_down_q <= 1'b1;
    else if (!lm_link_up) st_link_down_q <= 1'b1;
    else if (map_tx_adv) st_link_down_q <= 1'b0;
  end

  always @(posedge clk) begin
    if (map_tx_adv) begin
      // restart with the first beat after link-up, not while the link is down, because the
      // numbered beat planned before a drop is still sent and continues the accumulation.
      // c2c has no link beat to mark a restart; while its link is down the scheduler is held at
      // XOFF and idle words follow the bursts in flight, so the accumulation simply runs on
      st_restart_s1 <= (BUILD != AZD_BUILD_C2C) && lm_link_up && st_link_down_q;
      st_data_s1 <= st_fill;
      st_ctrl_s1 <= rt_beat_ctrl;
      st_seg_s1 <= st_burst | st_idle;
      st_link_s1 <= st_link;
      st_replay_s1 <= st_replay;
      st_side_s1 <= {st_numbered, rt_beat_seq};
    end
  end

  // crc24 of every control word
  wire st_crc_valid;
  wire [AZD_BEAT_W-1:0] st_crc_data;
  wire [WORDS-1:0] st_crc_ctrl;
  wire [WORDS-1:0] st_crc_seg;
  wire [WORDS-1:0] st_crc_link;
  wire [WORDS*CRC_W-1:0] st_crc_value;
  wire [SIDE_W-1:0] st_crc_side;

  azd_crc24_beat #(
      .CHECK (0),
      .SIDE_W(SIDE_W)
  ) u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .crc_adv(map_tx_adv),
      .crc_in_valid(st_valid_s1),
      .crc_in_restart(st_restart_s1),
      .crc_in_data(st_data_s1),
      .crc_in_ctrl(st_ctrl_s1),
      .crc_in_seg(st_seg_s1),
      .crc_in_link(st_link_s1),
      .crc_in_replay(st_replay_s1),
      .crc_in_side(st_side_s1),
      .crc_out_valid(st_crc_valid),
      .crc_out_data(st_crc_data),
      .crc_out_ctrl(st_crc_ctrl),
      .crc_out_seg(st_crc_seg),
      .crc_out_link(st_crc_link),
      .crc_out_side(st_crc_side),
      .crc_out_value(st_crc_value)
  );

  reg [AZD_BEAT_W-1:0] st_out;
  wire [CRC_W-1:0] st_fold = {
    {CRC_W - AZD_SEQ_W{1'b0}}, {AZD_SEQ_W{st_crc_side[AZD_SEQ_W]}} & st_crc_side[AZD_SEQ_W-1:0]
  };

  always @* begin
    st_out = st_crc_data;
    for (i = 0; i < WORDS; i = i + 1) begin
      if (st_crc_seg[i])
        st_out[i*AZD_WORD_W+AZD_CW_CRC_LO+:CRC_W] = st_crc_value[i*CRC_W+:CRC_W] ^ st_fold;
      else if (st_crc_link[i])
        st_out[i*AZD_WORD_W+AZD_CW_CRC_LO+:CRC_W] = st_crc_value[i*CRC_W+:CRC_W];
    end
  end

  // zero beats until the pipeline has filled, so the lanes never see unknown data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_beat_data <= {AZD_BEAT_W{1'b0}};
      st_beat_ctrl <= {WORDS{1'b0}};
    end else if (map_tx_adv && st_crc_valid) begin
      st_beat_data <= st_out;
      st_beat_ctrl <= st_crc_ctrl;
    end
  end

endmodule
