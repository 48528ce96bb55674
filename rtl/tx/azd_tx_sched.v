module azd_tx_sched (
    clk,
    rst_n,
    reg_burst_max,
    reg_burst_min,
    reg_burst_min_en,
    reg_quantum,
    fc_xon,
    txq0_rec_bytes,
    txq0_rec_end,
    txq0_rec_sop,
    txq0_rec2_bytes,
    txq0_rec2_end,
    txq1_rec_bytes,
    txq1_rec_end,
    txq1_rec_sop,
    txq1_rec2_bytes,
    txq1_rec2_end,
    sch0_take_valid,
    sch0_take_chan,
    sch0_take_bytes,
    sch0_take_last,
    sch1_take_valid,
    sch1_take_chan,
    sch1_take_bytes,
    sch1_take_last,
    sch0_rd_valid,
    sch0_rd_chan,
    sch0_rd_words,
    sch1_rd_valid,
    sch1_rd_chan,
    sch1_rd_words,
    txq0_rd_data,
    txq0_rd_start,
    txq1_rd_data,
    txq1_rd_start,
    axq_rec_bytes,
    axq_rec_end,
    axq_rec_sop,
    sch_axq_take_valid,
    sch_axq_take_bytes,
    sch_axq_take_last,
    sch_axq_rd_valid,
    sch_axq_rd_words,
    axq_rd_data,
    axc_rec_bytes,
    axc_rec_end,
    axc_rec_sop,
    sch_axc_take_valid,
    sch_axc_take_bytes,
    sch_axc_take_last,
    sch_axc_rd_valid,
    sch_axc_rd_words,
    axc_rd_data,
    sch_ck_valid,
    sch_ck_data,
    sch_ck_start,
    sch_ck_words,
    sch_ck_sop,
    sch_ck_last,
    sch_ck_eop,
    sch_ck_eopb,
    sch_ck_chan,
    pk_ck_pop,
    pk_done_words
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  `include "azd_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENGINES = 2;
  localparam integer SLOTS = AZD_SLICE_CHANNELS + 1;
  localparam integer SLOT_W = 6;
  localparam integer REC_W = 12;
  localparam integer Q_W = 12;
  localparam integer NW_W = 5;
  localparam integer WIN_W = 8;
  localparam integer RND_W = 2;
  localparam integer PROTO_SLOT = AZD_SLICE_CHANNELS;
  localparam integer RR_CHANNELS = AZD_CHANNELS - 1;
  localparam integer BMAX_DEF_B = AZD_BURST_MAX_DEFAULT * 8;
  localparam integer BMM_DEF_B = (AZD_BURST_MAX_DEFAULT - AZD_BURST_MIN_DEFAULT) * 8;
  localparam integer BPM_DEF_B = (AZD_BURST_MAX_DEFAULT + AZD_BURST_MIN_DEFAULT) * 8;
  // data words of a channel between the XOFF gate and the packer output, the budget H of the
  // flow-control headroom in words
  localparam integer HOLD_BEATS = 8;
  localparam integer WIN_WORDS = HOLD_BEATS * AZD_BEAT_WORDS;
  localparam [WIN_W-1:0] WIN_LIMIT = WIN_WORDS[WIN_W-1:0];
  localparam [SLOT_W-1:0] PROTO_S = PROTO_SLOT[SLOT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [AZD_BURST_FIELD_W-1:0] reg_burst_max;
  input wire [AZD_BURST_FIELD_W-1:0] reg_burst_min;
  input wire reg_burst_min_en;
  // the doorbell channel is served by the packer at burst boundaries, so its quantum is unused
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AZD_CHANNELS*Q_W-1:0] reg_quantum;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AZD_CHANNELS-1:0] fc_xon;
  input wire [AZD_SLICE_CHANNELS*REC_W-1:0] txq0_rec_bytes;
  input wire [AZD_SLICE_CHANNELS-1:0] txq0_rec_end;
  input wire [AZD_SLICE_CHANNELS-1:0] txq0_rec_sop;
  input wire [AZD_SLICE_CHANNELS*REC_W-1:0] txq0_rec2_bytes;
  input wire [AZD_SLICE_CHANNELS-1:0] txq0_rec2_end;
  input wire [AZD_SLICE_CHANNELS*REC_W-1:0] txq1_rec_bytes;
  input wire [AZD_SLICE_CHANNELS-1:0] txq1_rec_end;
  input wire [AZD_SLICE_CHANNELS-1:0] txq1_rec_sop;
  input wire [AZD_SLICE_CHANNELS*REC_W-1:0] txq1_rec2_bytes;
  input wire [AZD_SLICE_CHANNELS-1:0] txq1_rec2_end;
  output wire sch0_take_valid;
  output wire [AZD_TDEST_W-1:0] sch0_take_chan;
  output wire [REC_W-1:0] sch0_take_bytes;
  output wire sch0_take_last;
  output wire sch1_take_valid;
  output wire [AZD_TDEST_W-1:0] sch1_take_chan;
  output wire [REC_W-1:0] sch1_take_bytes;
  output wire sch1_take_last;
  output wire sch0_rd_valid;
  output wire [AZD_TDEST_W-1:0] sch0_rd_chan;
  output wire [NW_W-1:0] sch0_rd_words;
  output wire sch1_rd_valid;
  output wire [AZD_TDEST_W-1:0] sch1_rd_chan;
  output wire [NW_W-1:0] sch1_rd_words;
  input wire [AZD_BEAT_W-1:0] txq0_rd_data;
  input wire [AZD_POS_W-1:0] txq0_rd_start;
  input wire [AZD_BEAT_W-1:0] txq1_rd_data;
  input wire [AZD_POS_W-1:0] txq1_rd_start;
  input wire [REC_W-1:0] axq_rec_bytes;
  input wire axq_rec_end;
  input wire axq_rec_sop;
  output wire sch_axq_take_valid;
  output wire [REC_W-1:0] sch_axq_take_bytes;
  output wire sch_axq_take_last;
  output reg sch_axq_rd_valid;
  output reg [NW_W-1:0] sch_axq_rd_words;
  input wire [AZD_BEAT_W-1:0] axq_rd_data;
  input wire [REC_W-1:0] axc_rec_bytes;
  input wire axc_rec_end;
  input wire axc_rec_sop;
  output wire sch_axc_take_valid;
  output wire [REC_W-1:0] sch_axc_take_bytes;
  output wire sch_axc_take_last;
  output reg sch_axc_rd_valid;
  output reg [NW_W-1:0] sch_axc_rd_words;
  input wire [AZD_BEAT_W-1:0] axc_rd_data;
  output wire [ENGINES-1:0] sch_ck_valid;
  output wire [ENGINES*AZD_BEAT_W-1:0] sch_ck_data;
  output wire [ENGINES*AZD_POS_W-1:0] sch_ck_start;
  output wire [ENGINES*NW_W-1:0] sch_ck_words;
  output wire [ENGINES-1:0] sch_ck_sop;
  output wire [ENGINES-1:0] sch_ck_last;
  output wire [ENGINES-1:0] sch_ck_eop;
  output wire [ENGINES*3-1:0] sch_ck_eopb;
  output wire [ENGINES*AZD_CH_W-1:0] sch_ck_chan;
  input wire [ENGINES*2-1:0] pk_ck_pop;
  input wire [ENGINES*NW_W-1:0] pk_done_words;

  genvar ge;
  genvar gs;

  // configuration, sampled so that a change applies from the next burst
  reg [REC_W-1:0] sch_bmax_b_q;
  reg [REC_W-1:0] sch_bmm_b_q;
  reg [REC_W-1:0] sch_bpm_b_q;
  reg sch_min_en_q;
  reg [RR_CHANNELS*Q_W-1:0] sch_quantum_q;
  reg [AZD_CHANNELS-1:0] sch_xon_q;

  wire [REC_W-1:0] sch_bmax_b = {{(REC_W - AZD_BURST_FIELD_W - 3) {1'b0}}, reg_burst_max, 3'b000};
  wire [REC_W-1:0] sch_bmin_b = {{(REC_W - AZD_BURST_FIELD_W - 3) {1'b0}}, reg_burst_min, 3'b000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_bmax_b_q <= BMAX_DEF_B[REC_W-1:0];
      sch_bmm_b_q <= BMM_DEF_B[REC_W-1:0];
      sch_bpm_b_q <= BPM_DEF_B[REC_W-1:0];
      sch_min_en_q <= 1'b0;
      sch_quantum_q <= {RR_CHANNELS * Q_W{1'b0}};
      sch_xon_q <= {AZD_CHANNELS{1'b0}};
    end else begin
      sch_bmax_b_q <= sch_bmax_b;
      sch_bmm_b_q <= sch_bmax_b - sch_bmin_b;
      sch_bpm_b_q <= sch_bmax_b + sch_bmin_b;
      sch_min_en_q <= reg_burst_min_en;
      sch_quantum_q <= reg_quantum[RR_CHANNELS*Q_W-1:0];
      sch_xon_q <= fc_xon;
    end
  end

  // per-engine views: slots 0..31 are the slice channels, slot 32 the protocol channel
  wire [SLOTS*REC_W-1:0] sch_rec_bytes[0:ENGINES-1];
  wire [SLOTS-1:0] sch_rec_end[0:ENGINES-1];
  wire [SLOTS-1:0] sch_rec_sop[0:ENGINES-1];

  assign sch_rec_bytes[0] = {axq_rec_bytes, txq0_rec_bytes};
  assign sch_rec_end[0]   = {axq_rec_end, txq0_rec_end};
  assign sch_rec_sop[0]   = {axq_rec_sop, txq0_rec_sop};
  assign sch_rec_bytes[1] = {axc_rec_bytes, txq1_rec_bytes};
  assign sch_rec_end[1]   = {axc_rec_end, txq1_rec_end};
  assign sch_rec_sop[1]   = {axc_rec_sop, txq1_rec_sop};

  // the record after the head; the protocol queues show their head only
  wire [SLOTS*REC_W-1:0] sch_rec2_bytes[0:ENGINES-1];
  wire [SLOTS-1:0] sch_rec2_end[0:ENGINES-1];
  assign sch_rec2_bytes[0] = {{REC_W{1'b0}}, txq0_rec2_bytes};
  assign sch_rec2_end[0]   = {1'b0, txq0_rec2_end};
  assign sch_rec2_bytes[1] = {{REC_W{1'b0}}, txq1_rec2_bytes};
  assign sch_rec2_end[1]   = {1'b0, txq1_rec2_end};

  wire [ENGINES-1:0] sch_take_valid;
  wire [SLOT_W-1:0] sch_take_slot[0:ENGINES-1];
  wire [REC_W-1:0] sch_take_bytes[0:ENGINES-1];
  wire [ENGINES-1:0] sch_take_last;
  wire [ENGINES-1:0] sch_rd_valid;
  wire [SLOT_W-1:0] sch_rd_slot[0:ENGINES-1];
  wire [NW_W-1:0] sch_rd_words[0:ENGINES-1];
  wire [RND_W-1:0] sch_round[0:ENGINES-1];

  generate
    for (ge = 0; ge < ENGINES; ge = ge + 1) begin : g_eng
      wire [SLOTS*Q_W-1:0] quantum;
      wire [SLOTS-1:0] xon;
      for (gs = 0; gs < AZD_SLICE_CHANNELS; gs = gs + 1) begin : g_slot
        assign quantum[gs*Q_W+:Q_W] = sch_quantum_q[(2*gs+ge)*Q_W+:Q_W];
        assign xon[gs] = sch_xon_q[2*gs+ge];
      end
      assign quantum[PROTO_SLOT*Q_W+:Q_W] = sch_quantum_q[(AZD_CH_AXI_REQ+ge)*Q_W+:Q_W];
      assign xon[PROTO_SLOT] = sch_xon_q[AZD_CH_AXI_REQ+ge];

      wire ck_valid;
      wire [SLOT_W-1:0] ck_slot;
      wire [NW_W-1:0] ck_words;
      wire ck_sop;
      wire ck_last;
      wire ck_eop;
      wire [2:0] ck_eopb;

      azd_tx_sched_engine u_engine (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg_bmax_b    (sch_bmax_b_q),
          .cfg_bmm_b     (sch_bmm_b_q),
          .cfg_bpm_b     (sch_bpm_b_q),
          .cfg_min_en    (sch_min_en_q),
          .cfg_win       (WIN_LIMIT),
          .sch_quantum   (quantum),
          .sch_xon       (xon),
          .sch_rec_bytes (sch_rec_bytes[ge]),
          .sch_rec_end   (sch_rec_end[ge]),
          .sch_rec_sop   (sch_rec_sop[ge]),
          .sch_rec2_bytes(sch_rec2_bytes[ge]),
          .sch_rec2_end  (sch_rec2_end[ge]),
          .sch_take_valid(sch_take_valid[ge]),
          .sch_take_slot (sch_take_slot[ge]),
          .sch_take_bytes(sch_take_bytes[ge]),
          .sch_take_last (sch_take_last[ge]),
          .sch_rd_valid  (sch_rd_valid[ge]),
          .sch_rd_slot   (sch_rd_slot[ge]),
          .sch_rd_words  (sch_rd_words[ge]),
          .sch_ck_valid  (ck_valid),
          .sch_ck_slot   (ck_slot),
          .sch_ck_words  (ck_words),
          .sch_ck_sop    (ck_sop),
          .sch_ck_last   (ck_last),
          .sch_ck_eop    (ck_eop),
          .sch_ck_eopb   (ck_eopb),
          .pk_pop        (pk_ck_pop[ge*2+:2]),
          .pk_done_words (pk_done_words[ge*NW_W+:NW_W]),
          .sch_round     (sch_round[ge]),
          .sch_peer_round(sch_round[1-ge])
      );

      // chunk description waits for the read data
      reg ck_valid_q;
      reg [SLOT_W-1:0] ck_slot_q;
      reg [NW_W-1:0] ck_words_q;
      reg ck_sop_q;
      reg ck_last_q;
      reg ck_eop_q;
      reg [2:0] ck_eopb_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ck_valid_q <= 1'b0;
          ck_slot_q  <= {SLOT_W{1'b0}};
          ck_words_q <= {NW_W{1'b0}};
          ck_sop_q   <= 1'b0;
          ck_last_q  <= 1'b0;
          ck_eop_q   <= 1'b0;
          ck_eopb_q  <= 3'd0;
        end else begin
          ck_valid_q <= ck_valid;
          if (ck_valid) begin
            ck_slot_q  <= ck_slot;
            ck_words_q <= ck_words;
            ck_sop_q   <= ck_sop;
            ck_last_q  <= ck_last;
            ck_eop_q   <= ck_eop;
            ck_eopb_q  <= ck_eopb;
          end
        end
      end

      wire ck_proto = ck_slot_q == PROTO_S;
      wire [AZD_BEAT_W-1:0] queue_data = (ge == 0) ? txq0_rd_data : txq1_rd_data;
      wire [AZD_POS_W-1:0] queue_start = (ge == 0) ? txq0_rd_start : txq1_rd_start;
      wire [AZD_BEAT_W-1:0] proto_data = (ge == 0) ? axq_rd_data : axc_rd_data;
      wire [AZD_CH_W-1:0] slice_chan = {1'b0, ck_slot_q[AZD_TDEST_W-1:0], ge == 1};
      wire [AZD_CH_W-1:0] proto_chan = (ge == 0) ? AZD_CH_AXI_REQ[AZD_CH_W-1:0] : AZD_CH_AXI_RSP[AZD_CH_W-1:0];

      assign sch_ck_valid[ge] = ck_valid_q;
      assign sch_ck_data[ge*AZD_BEAT_W+:AZD_BEAT_W] = ck_proto ? proto_data : queue_data;
      assign sch_ck_start[ge*AZD_POS_W+:AZD_POS_W] = ck_proto ? {AZD_POS_W{1'b0}} : queue_start;
      assign sch_ck_words[ge*NW_W+:NW_W] = ck_words_q;
      assign sch_ck_sop[ge] = ck_sop_q;
      assign sch_ck_last[ge] = ck_last_q;
      assign sch_ck_eop[ge] = ck_eop_q;
      assign sch_ck_eopb[ge*3+:3] = ck_eopb_q;
      assign sch_ck_chan[ge*AZD_CH_W+:AZD_CH_W] = ck_proto ? proto_chan : slice_chan;
    end
  endgenerate

  // queue ports
  wire [ENGINES-1:0] sch_take_q = sch_take_valid & {sch_take_slot[1] != PROTO_S, sch_take_slot[0] != PROTO_S};
  wire [ENGINES-1:0] sch_rd_q = sch_rd_valid & {sch_rd_slot[1] != PROTO_S, sch_rd_slot[0] != PROTO_S};

  assign sch0_take_valid = sch_take_q[0];
  assign sch0_take_chan = sch_take_slot[0][AZD_TDEST_W-1:0];
  assign sch0_take_bytes = sch_take_bytes[0];
  assign sch0_take_last = sch_take_last[0];
  assign sch1_take_valid = sch_take_q[1];
  assign sch1_take_chan = sch_take_slot[1][AZD_TDEST_W-1:0];
  assign sch1_take_bytes = sch_take_bytes[1];
  assign sch1_take_last = sch_take_last[1];
  assign sch0_rd_valid = sch_rd_q[0];
  assign sch0_rd_chan = sch_rd_slot[0][AZD_TDEST_W-1:0];
  assign sch0_rd_words = sch_rd_words[0];
  assign sch1_rd_valid = sch_rd_q[1];
  assign sch1_rd_chan = sch_rd_slot[1][AZD_TDEST_W-1:0];
  assign sch1_rd_words = sch_rd_words[1];

  // protocol source ports; reads are registered like a bank read address
  assign sch_axq_take_valid = sch_take_valid[0] & ~sch_take_q[0];
  assign sch_axq_take_bytes = sch_take_bytes[0];
  assign sch_axq_take_last = sch_take_last[0];
  assign sch_axc_take_valid = sch_take_valid[1] & ~sch_take_q[1];
  assign sch_axc_take_bytes = sch_take_bytes[1];
  assign sch_axc_take_last = sch_take_last[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_axq_rd_valid <= 1'b0;
      sch_axq_rd_words <= {NW_W{1'b0}};
      sch_axc_rd_valid <= 1'b0;
      sch_axc_rd_words <= {NW_W{1'b0}};
    end else begin
      sch_axq_rd_valid <= sch_rd_valid[0] & ~sch_rd_q[0];
      sch_axq_rd_words <= sch_rd_words[0];
      sch_axc_rd_valid <= sch_rd_valid[1] & ~sch_rd_q[1];
      sch_axc_rd_words <= sch_rd_words[1];
    end
  end

endmodule
