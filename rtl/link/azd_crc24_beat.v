module azd_crc24_beat (
    clk,
    rst_n,
    crc_adv,
    crc_in_valid,
    crc_in_restart,
    crc_in_data,
    crc_in_ctrl,
    crc_in_seg,
    crc_in_link,
    crc_in_replay,
    crc_in_side,
    crc_out_valid,
    crc_out_data,
    crc_out_ctrl,
    crc_out_seg,
    crc_out_link,
    crc_out_side,
    crc_out_value
);

  // CHECK = 1: a replay-start word restarts the accumulation only when its own CRC24 field matches
  parameter integer CHECK = 0;
  parameter integer SIDE_W = 1;

  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer CRC_W = 24;
  localparam integer WORDS = AZD_BEAT_WORDS;
  localparam integer STEPS = 4;
  localparam integer CHAIN = WORDS / STEPS;
  localparam integer CNT_W = 5;
  localparam integer POWERS = WORDS + 1;

  input wire clk;
  input wire rst_n;
  input wire crc_adv;
  input wire crc_in_valid;
  input wire crc_in_restart;
  input wire [AZD_BEAT_W-1:0] crc_in_data;
  input wire [WORDS-1:0] crc_in_ctrl;
  input wire [WORDS-1:0] crc_in_seg;
  input wire [WORDS-1:0] crc_in_link;
  input wire [WORDS-1:0] crc_in_replay;
  input wire [SIDE_W-1:0] crc_in_side;
  output wire crc_out_valid;
  output wire [AZD_BEAT_W-1:0] crc_out_data;
  output wire [WORDS-1:0] crc_out_ctrl;
  output wire [WORDS-1:0] crc_out_seg;
  output wire [WORDS-1:0] crc_out_link;
  output wire [SIDE_W-1:0] crc_out_side;
  output reg [WORDS*CRC_W-1:0] crc_out_value;

  // serial reference step, msb first
  function automatic [CRC_W-1:0] crc_bits;
    input [CRC_W-1:0] state;
    input [AZD_WORD_W-1:0] word;
    input integer nbits;
    integer b;
    reg feedback;
    begin
      crc_bits = state;
      for (b = AZD_WORD_W - 1; b >= AZD_WORD_W - nbits; b = b - 1) begin
        feedback = crc_bits[CRC_W-1] ^ word[b];
        crc_bits = {crc_bits[CRC_W-2:0], 1'b0} ^ ({CRC_W{feedback}} & AZD_CRC24_POLY);
      end
    end
  endfunction

  // rows of the word input matrix, row r at [r*64 +: 64]
  function automatic [CRC_W*AZD_WORD_W-1:0] input_rows;
    input integer nbits;
    integer r, j;
    reg [CRC_W-1:0] column;
    begin
      input_rows = {CRC_W * AZD_WORD_W{1'b0}};
      for (j = 0; j < nbits; j = j + 1) begin
        column = crc_bits({CRC_W{1'b0}}, {{AZD_WORD_W - 1{1'b0}}, 1'b1} << j, AZD_WORD_W);
        for (r = 0; r < CRC_W; r = r + 1) input_rows[r*AZD_WORD_W+j] = column[r];
      end
    end
  endfunction

  // rows of the state matrix after k zero words, row r at [r*24 +: 24]
  function automatic [CRC_W*CRC_W-1:0] power_rows;
    input integer k;
    integer r, j, n;
    reg [CRC_W-1:0] column;
    begin
      power_rows = {CRC_W * CRC_W{1'b0}};
      for (j = 0; j < CRC_W; j = j + 1) begin
        column = {{CRC_W - 1{1'b0}}, 1'b1} << j;
        for (n = 0; n < k; n = n + 1) column = crc_bits(column, {AZD_WORD_W{1'b0}}, AZD_WORD_W);
        for (r = 0; r < CRC_W; r = r + 1) power_rows[r*CRC_W+j] = column[r];
      end
    end
  endfunction

  function automatic [CRC_W-1:0] state_mul;
    input [CRC_W*CRC_W-1:0] rows;
    input [CRC_W-1:0] state;
    integer r;
    begin
      for (r = 0; r < CRC_W; r = r + 1) state_mul[r] = ^(rows[r*CRC_W+:CRC_W] & state);
    end
  endfunction

  function automatic [CRC_W-1:0] word_mul;
    input [CRC_W*AZD_WORD_W-1:0] rows;
    input [AZD_WORD_W-1:0] word;
    integer r;
    begin
      for (r = 0; r < CRC_W; r = r + 1) word_mul[r] = ^(rows[r*AZD_WORD_W+:AZD_WORD_W] & word);
    end
  endfunction

  localparam [CRC_W*AZD_WORD_W-1:0] IN_ROWS = input_rows(AZD_WORD_W);
  localparam [CRC_W*CRC_W-1:0] STEP_ROWS = power_rows(1);
  localparam [CRC_W-1:0] LINK_BASE = crc_bits(AZD_CRC24_INIT, {AZD_WORD_W{1'b0}}, AZD_WORD_W);

  // word contributions from the zero state
  reg [WORDS*CRC_W-1:0] in_contrib;
  reg [WORDS-1:0] in_restart_ok;
  integer w;

  always @* begin
    for (w = 0; w < WORDS; w = w + 1) begin
      in_contrib[w*CRC_W+:CRC_W] = word_mul(
        IN_ROWS,
        crc_in_ctrl[w] ? {crc_in_data[w*AZD_WORD_W+CRC_W+:AZD_WORD_W-CRC_W], {CRC_W{1'b0}}}
                         : crc_in_data[w*AZD_WORD_W+:AZD_WORD_W]
      );
      if (CHECK != 0)
        in_restart_ok[w] = crc_in_replay[w] &
            ((LINK_BASE ^ in_contrib[w*CRC_W+:CRC_W]) == crc_in_data[w*AZD_WORD_W+:CRC_W]);
      else in_restart_ok[w] = crc_in_replay[w];
    end
  end

  reg s1_valid;
  reg s1_restart;
  reg [AZD_BEAT_W-1:0] s1_data;
  reg [WORDS-1:0] s1_ctrl;
  reg [WORDS-1:0] s1_seg;
  reg [WORDS-1:0] s1_link;
  reg [WORDS-1:0] s1_restart_ok;
  reg [SIDE_W-1:0] s1_side;
  reg [WORDS*CRC_W-1:0] s1_contrib;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (crc_adv) s1_valid <= crc_in_valid;
  end

  always @(posedge clk) begin
    if (crc_adv) begin
      s1_restart <= crc_in_restart;
      s1_data <= crc_in_data;
      s1_ctrl <= crc_in_ctrl;
      s1_seg <= crc_in_seg;
      s1_link <= crc_in_link;
      s1_restart_ok <= in_restart_ok;
      s1_side <= crc_in_side;
      s1_contrib <= in_contrib;
    end
  end

  // accumulation chain, STEPS positions per stage
  genvar c;
  generate
    for (c = 0; c < CHAIN; c = c + 1) begin : g_chain
      wire src_valid;
      wire src_restart;
      wire [AZD_BEAT_W-1:0] src_data;
      wire [WORDS-1:0] src_ctrl;
      wire [WORDS-1:0] src_seg;
      wire [WORDS-1:0] src_link;
      wire [WORDS-1:0] src_restart_ok;
      wire [SIDE_W-1:0] src_side;
      wire [WORDS*CRC_W-1:0] src_contrib;
      wire [CRC_W-1:0] src_part;
      wire src_fresh;
      wire [CNT_W-1:0] src_count;
      wire [WORDS*CRC_W-1:0] src_point;
      wire [WORDS-1:0] src_point_fresh;
      wire [WORDS*CNT_W-1:0] src_point_count;

      if (c == 0) begin : g_src
        assign src_valid = s1_valid;
        assign src_restart = s1_restart;
        assign src_data = s1_data;
        assign src_ctrl = s1_ctrl;
        assign src_seg = s1_seg;
        assign src_link = s1_link;
        assign src_restart_ok = s1_restart_ok;
        assign src_side = s1_side;
        assign src_contrib = s1_contrib;
        assign src_part = {CRC_W{1'b0}};
        assign src_fresh = 1'b0;
        assign src_count = {CNT_W{1'b0}};
        assign src_point = {WORDS * CRC_W{1'b0}};
        assign src_point_fresh = {WORDS{1'b0}};
        assign src_point_count = {WORDS * CNT_W{1'b0}};
      end else begin : g_src
        assign src_valid = g_chain[c-1].valid;
        assign src_restart = g_chain[c-1].restart;
        assign src_data = g_chain[c-1].data;
        assign src_ctrl = g_chain[c-1].ctrl;
        assign src_seg = g_chain[c-1].seg;
        assign src_link = g_chain[c-1].link;
        assign src_restart_ok = g_chain[c-1].g_carry.restart_ok;
        assign src_side = g_chain[c-1].side;
        assign src_contrib = g_chain[c-1].g_carry.contrib;
        assign src_part = g_chain[c-1].part;
        assign src_fresh = g_chain[c-1].fresh;
        assign src_count = g_chain[c-1].count;
        assign src_point = g_chain[c-1].point;
        assign src_point_fresh = g_chain[c-1].point_fresh;
        assign src_point_count = g_chain[c-1].point_count;
      end

      reg [CRC_W-1:0] nxt_part;
      reg nxt_fresh;
      reg [CNT_W-1:0] nxt_count;
      reg [WORDS*CRC_W-1:0] nxt_point;
      reg [WORDS-1:0] nxt_point_fresh;
      reg [WORDS*CNT_W-1:0] nxt_point_count;
      reg [CRC_W-1:0] stepped;
      integer k;

      // data words extend the partial remainder, burst and idle words take it and restart
      always @* begin
        nxt_part = src_part;
        nxt_fresh = src_fresh;
        nxt_count = src_count;
        nxt_point = src_point;
        nxt_point_fresh = src_point_fresh;
        nxt_point_count = src_point_count;
        for (k = c * STEPS; k < (c + 1) * STEPS; k = k + 1) begin
          stepped = state_mul(STEP_ROWS, nxt_part) ^ src_contrib[k*CRC_W+:CRC_W];
          if (src_link[k]) begin
            nxt_point[k*CRC_W+:CRC_W] = LINK_BASE ^ src_contrib[k*CRC_W+:CRC_W];
            nxt_point_fresh[k] = 1'b1;
          end else if (src_seg[k]) begin
            nxt_point[k*CRC_W+:CRC_W] = stepped;
            nxt_point_fresh[k] = nxt_fresh;
            nxt_point_count[k*CNT_W+:CNT_W] = nxt_count;
          end
          // the selects depend on word kinds only, so the remainder passes two mux levels per word
          if (src_seg[k] || (src_link[k] && src_restart_ok[k])) begin
            nxt_part  = AZD_CRC24_INIT;
            nxt_fresh = 1'b1;
          end else if (!src_ctrl[k]) begin
            nxt_part  = stepped;
            nxt_count = nxt_count + 1'b1;
          end
        end
      end

      reg valid;
      reg restart;
      reg [AZD_BEAT_W-1:0] data;
      reg [WORDS-1:0] ctrl;
      reg [WORDS-1:0] seg;
      reg [WORDS-1:0] link;
      reg [SIDE_W-1:0] side;
      reg [CRC_W-1:0] part;
      reg fresh;
      reg [CNT_W-1:0] count;
      reg [WORDS*CRC_W-1:0] point;
      reg [WORDS-1:0] point_fresh;
      reg [WORDS*CNT_W-1:0] point_count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) valid <= 1'b0;
        else if (crc_adv) valid <= src_valid;
      end

      always @(posedge clk) begin
        if (crc_adv) begin
          restart <= src_restart;
          data <= src_data;
          ctrl <= src_ctrl;
          seg <= src_seg;
          link <= src_link;
          side <= src_side;
          part <= nxt_part;
          fresh <= nxt_fresh;
          count <= nxt_count;
          point <= nxt_point;
          point_fresh <= nxt_point_fresh;
          point_count <= nxt_point_count;
        end
      end

      // word contributions for the stages still to come
      if (c < CHAIN - 1) begin : g_carry
        reg [WORDS-1:0] restart_ok;
        reg [WORDS*CRC_W-1:0] contrib;
        always @(posedge clk) begin
          if (crc_adv) begin
            restart_ok <= src_restart_ok;
            contrib <= src_contrib;
          end
        end
      end
    end
  endgenerate

  // running remainder at the start of the beat in the last stage
  reg [CRC_W-1:0] crc_state;
  wire [CRC_W-1:0] crc_base = g_chain[CHAIN-1].restart ? AZD_CRC24_INIT : crc_state;
  wire [POWERS*CRC_W-1:0] crc_products;

  genvar n;
  generate
    for (n = 0; n < POWERS; n = n + 1) begin : g_power
      localparam [CRC_W*CRC_W-1:0] ROWS = power_rows(n);
      assign crc_products[n*CRC_W+:CRC_W] = state_mul(ROWS, crc_base);
    end
  endgenerate

  // carry the remainder into the next beat
  wire [CRC_W-1:0] crc_carry = g_chain[CHAIN-1].part ^
      (g_chain[CHAIN-1].fresh ? {CRC_W{1'b0}} :
                                crc_products[g_chain[CHAIN-1].count*CRC_W+:CRC_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc_state <= AZD_CRC24_INIT;
    else if (crc_adv && g_chain[CHAIN-1].valid) crc_state <= crc_carry;
  end

  // close every control word
  reg [CNT_W-1:0] out_power;
  integer o;
  always @* begin
    for (o = 0; o < WORDS; o = o + 1) begin
      out_power = g_chain[CHAIN-1].point_count[o*CNT_W+:CNT_W] + 1'b1;
      crc_out_value[o*CRC_W+:CRC_W] = g_chain[CHAIN-1].point[o*CRC_W+:CRC_W] ^
          (g_chain[CHAIN-1].point_fresh[o] ? {CRC_W{1'b0}} :
                                            crc_products[out_power*CRC_W+:CRC_W]);
    end
  end

  assign crc_out_valid = g_chain[CHAIN-1].valid;
  assign crc_out_data  = g_chain[CHAIN-1].data;
  assign crc_out_ctrl  = g_chain[CHAIN-1].ctrl;
  assign crc_out_seg   = g_chain[CHAIN-1].seg;
  assign crc_out_link  = g_chain[CHAIN-1].link;
  assign crc_out_side  = g_chain[CHAIN-1].side;

endmodule
