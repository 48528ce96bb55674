module azd_tx_queue (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tdest,
    txq_chan_space,
    txq_rec_bytes,
    txq_rec_end,
    txq_rec_sop,
    txq_rec2_bytes,
    txq_rec2_end,
    sch_take_valid,
    sch_take_chan,
    sch_take_bytes,
    sch_take_last,
    sch_rd_valid,
    sch_rd_chan,
    sch_rd_words,
    txq_rd_valid,
    txq_rd_data,
    txq_rd_start
);

  // the slice index is read by the bound checker only
  /* verilator lint_off UNUSEDPARAM */
  parameter integer SLICE = 0;

  // shared definitions, most of them unused here
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CH = AZD_SLICE_CHANNELS;
  localparam integer BANKS = AZD_BEAT_WORDS;
  localparam integer ROWS = AZD_TXQ_CH_ROWS;
  localparam integer CH_WORDS = ROWS * BANKS;
  localparam integer PTR_W = $clog2(CH_WORDS);
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer CNT_W = $clog2(CH_WORDS + 1);
  localparam integer RAM_DEPTH = CH * ROWS;
  localparam integer RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam integer REC_W = 12;
  localparam integer RECS = 6;
  localparam integer RECN_W = 3;
  localparam integer NW_W = 5;
  localparam integer BYTES_W = 8;
  localparam integer ROOM_LIMIT = CH_WORDS - BANKS;
  localparam integer ROW_LIMIT = ROWS - 1;
  localparam [CNT_W-1:0] ROOM_MAX = ROOM_LIMIT[CNT_W-1:0];
  localparam integer SPACE_LIMIT = CH_WORDS - 2 * BANKS;
  localparam integer SPACE_RECS = RECS - 1;
  localparam [RECN_W-1:0] RECS_N = RECS[RECN_W-1:0];
  localparam [CNT_W-1:0] SPACE_MAX = SPACE_LIMIT[CNT_W-1:0];
  localparam [RECN_W-1:0] SPACE_RECS_N = SPACE_RECS[RECN_W-1:0];
  localparam [PTR_W:0] CH_WORDS_P = CH_WORDS[PTR_W:0];
  localparam [ROW_W-1:0] ROW_LAST = ROW_LIMIT[ROW_W-1:0];
  localparam [RAM_ADDR_W-1:0] ROWS_A = ROWS[RAM_ADDR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [AZD_AXIS_DATA_W-1:0] s_axis_tdata;
  input wire [AZD_AXIS_KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [AZD_TDEST_W-1:0] s_axis_tdest;
  output wire [CH-1:0] txq_chan_space;
  output wire [CH*REC_W-1:0] txq_rec_bytes;
  output wire [CH-1:0] txq_rec_end;
  output wire [CH-1:0] txq_rec_sop;
  output wire [CH*REC_W-1:0] txq_rec2_bytes;
  output wire [CH-1:0] txq_rec2_end;
  input wire sch_take_valid;
  input wire [AZD_TDEST_W-1:0] sch_take_chan;
  input wire [REC_W-1:0] sch_take_bytes;
  input wire sch_take_last;
  input wire sch_rd_valid;
  input wire [AZD_TDEST_W-1:0] sch_rd_chan;
  input wire [NW_W-1:0] sch_rd_words;
  output reg txq_rd_valid;
  output wire [AZD_BEAT_W-1:0] txq_rd_data;
  output reg [AZD_POS_W-1:0] txq_rd_start;

  genvar gc;
  genvar gb;
  integer i;

  // reset gate, no transfer is taken while in reset
  reg txq_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) txq_run_q <= 1'b0;
    else txq_run_q <= 1'b1;
  end

  // per-channel accept state
  reg [CNT_W-1:0] txq_used_q[0:CH-1];
  reg [PTR_W-1:0] txq_wr_ptr_q[0:CH-1];
  reg [PTR_W-1:0] txq_rd_ptr_q[0:CH-1];
  reg [CH-1:0] txq_acc_open_q;
  reg [RECN_W-1:0] txq_rec_alloc_q[0:CH-1];
  reg [CH-1:0] txq_space_q;
  wire [CH-1:0] txq_room;

  generate
    for (gc = 0; gc < CH; gc = gc + 1) begin : g_room
      assign txq_room[gc] = (txq_used_q[gc] <= ROOM_MAX) &&
          (txq_acc_open_q[gc] || (txq_rec_alloc_q[gc] < RECS_N));
    end
  endgenerate

  // the space flag is registered and keeps one spare transfer of room, so a source that
  // sends one transfer per flag it sampled never sees TREADY drop
  assign txq_chan_space = txq_space_q;
  assign s_axis_tready  = txq_run_q & txq_room[s_axis_tdest];

  wire txq_acc = s_axis_tvalid & s_axis_tready;

  // tkeep is contiguous from byte 0, so counts come from its thermometer edges: bit b of the
  // count is set where a run of 2^b ones ends inside an aligned block of 2^(b+1)
  function [BYTES_W-1:0] therm_count;
    input [AZD_AXIS_KEEP_W-1:0] therm;
    integer b;
    integer m;
    begin
      therm_count = {BYTES_W{1'b0}};
      therm_count[BYTES_W-1] = therm[AZD_AXIS_KEEP_W-1];
      for (b = 0; b < BYTES_W - 1; b = b + 1) begin
        for (m = 0; m < (AZD_AXIS_KEEP_W >> (b + 1)); m = m + 1) begin
          if (therm[m*(2<<b)+(1<<b)-1] && !therm[(m+1)*(2<<b)-1]) therm_count[b] = 1'b1;
        end
      end
    end
  endfunction

  // words in the transfer, from the first byte of each word
  reg [AZD_AXIS_KEEP_W-1:0] txq_word_therm;
  always @* begin
    txq_word_therm = {AZD_AXIS_KEEP_W{1'b0}};
    for (i = 0; i < BANKS; i = i + 1) txq_word_therm[i] = s_axis_tkeep[8*i];
  end
  // a word count never passes 16, so the upper bits stay clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BYTES_W-1:0] txq_acc_count = therm_count(txq_word_therm);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NW_W-1:0] txq_acc_words = txq_acc_count[NW_W-1:0];

  // write stage
  reg txq_wr_v_q;
  reg [AZD_TDEST_W-1:0] txq_wr_chan_q;
  reg [NW_W-1:0] txq_wr_words_q;
  reg txq_wr_last_q;
  reg [PTR_W-1:0] txq_wr_start_q;
  reg [AZD_AXIS_DATA_W-1:0] txq_wr_data_q;
  reg [AZD_AXIS_KEEP_W-1:0] txq_wr_keep_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_wr_v_q <= 1'b0;
      txq_wr_chan_q <= {AZD_TDEST_W{1'b0}};
      txq_wr_words_q <= {NW_W{1'b0}};
      txq_wr_last_q <= 1'b0;
      txq_wr_start_q <= {PTR_W{1'b0}};
    end else begin
      txq_wr_v_q <= txq_acc;
      if (txq_acc) begin
        txq_wr_chan_q  <= s_axis_tdest;
        txq_wr_words_q <= txq_acc_words;
        txq_wr_last_q  <= s_axis_tlast;
        txq_wr_start_q <= txq_wr_ptr_q[s_axis_tdest];
      end
    end
  end

  always @(posedge clk) begin
    if (txq_acc) begin
      txq_wr_data_q <= s_axis_tdata;
      txq_wr_keep_q <= s_axis_tkeep;
    end
  end

  wire [BYTES_W-1:0] txq_wr_bytes = therm_count(txq_wr_keep_q);

  // read request stage
  reg txq_rq_v_q;
  reg [AZD_TDEST_W-1:0] txq_rq_chan_q;
  reg [NW_W-1:0] txq_rq_words_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_rq_v_q <= 1'b0;
      txq_rq_chan_q <= {AZD_TDEST_W{1'b0}};
      txq_rq_words_q <= {NW_W{1'b0}};
    end else begin
      txq_rq_v_q <= sch_rd_valid;
      if (sch_rd_valid) begin
        txq_rq_chan_q  <= sch_rd_chan;
        txq_rq_words_q <= sch_rd_words;
      end
    end
  end

  wire [PTR_W-1:0] txq_rq_ptr = txq_rd_ptr_q[txq_rq_chan_q];

  // pointer, occupancy and record-slot bookkeeping
  function [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] ptr;
    input [NW_W-1:0] words;
    reg [PTR_W:0] sum;
    begin
      sum = {1'b0, ptr} + {{(PTR_W + 1 - NW_W) {1'b0}}, words};
      if (sum >= CH_WORDS_P) sum = sum - CH_WORDS_P;
      ptr_add = sum[PTR_W-1:0];
    end
  endfunction

  generate
    for (gc = 0; gc < CH; gc = gc + 1) begin : g_acc
      wire acc_here = txq_acc && (s_axis_tdest == gc);
      wire rd_here = txq_rq_v_q && (txq_rq_chan_q == gc);
      wire pop_here = sch_take_valid && sch_take_last && (sch_take_chan == gc);
      wire new_rec = acc_here && !txq_acc_open_q[gc];
      wire [CNT_W-1:0] used_d = txq_used_q[gc] +
          {{(CNT_W - NW_W) {1'b0}}, acc_here ? txq_acc_words : {NW_W{1'b0}}} -
          {{(CNT_W - NW_W) {1'b0}}, rd_here ? txq_rq_words_q : {NW_W{1'b0}}};
      wire [RECN_W-1:0] alloc_d = txq_rec_alloc_q[gc] + {{(RECN_W - 1) {1'b0}}, new_rec} -
          {{(RECN_W - 1) {1'b0}}, pop_here};
      wire open_d = acc_here ? !s_axis_tlast : txq_acc_open_q[gc];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          txq_used_q[gc] <= {CNT_W{1'b0}};
          txq_wr_ptr_q[gc] <= {PTR_W{1'b0}};
          txq_rd_ptr_q[gc] <= {PTR_W{1'b0}};
          txq_acc_open_q[gc] <= 1'b0;
          txq_rec_alloc_q[gc] <= {RECN_W{1'b0}};
          txq_space_q[gc] <= 1'b0;
        end else begin
          txq_used_q[gc] <= used_d;
          if (acc_here) txq_wr_ptr_q[gc] <= ptr_add(txq_wr_ptr_q[gc], txq_acc_words);
          txq_acc_open_q[gc] <= open_d;
          if (rd_here) txq_rd_ptr_q[gc] <= ptr_add(txq_rd_ptr_q[gc], txq_rq_words_q);
          txq_rec_alloc_q[gc] <= alloc_d;
          txq_space_q[gc] <= txq_run_q && (used_d <= SPACE_MAX) && (alloc_d < SPACE_RECS_N);
        end
      end
    end
  endgenerate

  // packet-length records, head first
  generate
    for (gc = 0; gc < CH; gc = gc + 1) begin : g_rec
      reg [REC_W-1:0] rec_bytes_q[0:RECS-1];
      reg [RECS-1:0] rec_end_q;
      reg [RECN_W-1:0] rec_count_q;
      reg started_q;
      reg [REC_W-1:0] rec_bytes_d[0:RECS-1];
      reg [RECS-1:0] rec_end_d;
      reg [RECN_W-1:0] rec_count_d;
      reg started_d;
      integer k;
      wire take_here = sch_take_valid && (sch_take_chan == gc);
      wire write_here = txq_wr_v_q && (txq_wr_chan_q == gc);

      always @* begin
        for (k = 0; k < RECS; k = k + 1) rec_bytes_d[k] = rec_bytes_q[k];
        rec_end_d   = rec_end_q;
        rec_count_d = rec_count_q;
        started_d   = started_q;

        // scheduler takes a burst from the head packet
        if (take_here && sch_take_last) begin
          for (k = 0; k < RECS - 1; k = k + 1) rec_bytes_d[k] = rec_bytes_q[k+1];
          rec_bytes_d[RECS-1] = {REC_W{1'b0}};
          rec_end_d = {1'b0, rec_end_q[RECS-1:1]};
          rec_count_d = rec_count_q - 1'b1;
          started_d = 1'b0;
        end else if (take_here) begin
          rec_bytes_d[0] = rec_bytes_q[0] - sch_take_bytes;
          started_d = 1'b1;
        end

        // written data joins the open tail or opens a record
        if (write_here) begin
          if ((rec_count_d != 0) && !rec_end_d[rec_count_d-1]) begin
            rec_bytes_d[rec_count_d-1] = rec_bytes_d[rec_count_d-1] + {{(REC_W - BYTES_W) {1'b0}}, txq_wr_bytes};
            rec_end_d[rec_count_d-1] = txq_wr_last_q;
          end else begin
            rec_bytes_d[rec_count_d] = {{(REC_W - BYTES_W) {1'b0}}, txq_wr_bytes};
            rec_end_d[rec_count_d] = txq_wr_last_q;
            rec_count_d = rec_count_d + 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (k = 0; k < RECS; k = k + 1) rec_bytes_q[k] <= {REC_W{1'b0}};
          rec_end_q   <= {RECS{1'b0}};
          rec_count_q <= {RECN_W{1'b0}};
          started_q   <= 1'b0;
        end else begin
          for (k = 0; k < RECS; k = k + 1) rec_bytes_q[k] <= rec_bytes_d[k];
          rec_end_q   <= rec_end_d;
          rec_count_q <= rec_count_d;
          started_q   <= started_d;
        end
      end

      assign txq_rec_bytes[gc*REC_W+:REC_W] = rec_bytes_q[0];
      assign txq_rec_end[gc] = rec_end_q[0];
      assign txq_rec_sop[gc] = !started_q;
      assign txq_rec2_bytes[gc*REC_W+:REC_W] = rec_bytes_q[1];
      assign txq_rec2_end[gc] = rec_end_q[1];
    end
  endgenerate

  // word banks
  wire [ROW_W-1:0] txq_wr_row = txq_wr_start_q[PTR_W-1:AZD_POS_W];
  wire [AZD_POS_W-1:0] txq_wr_off = txq_wr_start_q[AZD_POS_W-1:0];
  wire [ROW_W-1:0] txq_rq_row = txq_rq_ptr[PTR_W-1:AZD_POS_W];
  wire [AZD_POS_W-1:0] txq_rq_off = txq_rq_ptr[AZD_POS_W-1:0];

  function [ROW_W-1:0] row_next;
    input [ROW_W-1:0] row;
    begin
      row_next = (row == ROW_LAST) ? {ROW_W{1'b0}} : row + 1'b1;
    end
  endfunction

  function [RAM_ADDR_W-1:0] ram_addr;
    input [AZD_TDEST_W-1:0] chan;
    input [ROW_W-1:0] row;
    begin
      ram_addr = {{(RAM_ADDR_W - AZD_TDEST_W) {1'b0}}, chan} * ROWS_A + {{(RAM_ADDR_W - ROW_W) {1'b0}}, row};
    end
  endfunction

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      // bank gb holds word (gb - offset) of the transfer, one row on when it wrapped
      wire [AZD_POS_W-1:0] wr_idx = gb[AZD_POS_W-1:0] - txq_wr_off;
      wire wr_en = txq_wr_v_q && ({1'b0, wr_idx} < txq_wr_words_q);
      wire [ROW_W-1:0] wr_row = (gb < txq_wr_off) ? row_next(txq_wr_row) : txq_wr_row;
      wire [ROW_W-1:0] rd_row = (gb < txq_rq_off) ? row_next(txq_rq_row) : txq_rq_row;
      wire [AZD_WORD_W-1:0] rd_word;

      azd_ram_1r1w #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (AZD_WORD_W),
          .ADDR_W(RAM_ADDR_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(ram_addr(txq_wr_chan_q, wr_row)),
          .wr_data(txq_wr_data_q[wr_idx*AZD_WORD_W+:AZD_WORD_W]),
          .rd_en  (txq_rq_v_q),
          .rd_addr(ram_addr(txq_rq_chan_q, rd_row)),
          .rd_data(rd_word)
      );

      assign txq_rd_data[gb*AZD_WORD_W+:AZD_WORD_W] = rd_word;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_rd_valid <= 1'b0;
      txq_rd_start <= {AZD_POS_W{1'b0}};
    end else begin
      txq_rd_valid <= txq_rq_v_q;
      if (txq_rq_v_q) txq_rd_start <= txq_rq_off;
    end
  end

endmodule
