module azd_rx_reasm (
    clk,
    rst_n,
    cw_valid,
    cw_data,
    cw_seg_v,
    cw_seg_ch,
    cw_seg_lo,
    cw_seg_n,
    cw_seg_first,
    cw_seg_sop,
    cw_seg_last,
    cw_seg_eop,
    cw_seg_bytes,
    cw_seg_err,
    cw_abort,
    rs_room,
    rs_pool_used,
    rs_ch_rows,
    chan_ready,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tdest,
    m_axis_tuser,
    rs_ev_rx_pkt,
    rs_ev_err_pkt
);

  parameter integer SLICE = 0;

  // shared constants, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SEGS = 3;
  localparam integer LCH_W = AZD_TDEST_W;
  localparam integer ROW_W = AZD_POOL_ROW_W;
  localparam integer SLOT_W = 2;
  localparam [SLOT_W-1:0] SLOT_SPAN = 2'd3;
  localparam integer ID_W = ROW_W + SLOT_W;
  localparam integer NW_W = 7;
  localparam integer DESC_W = 17;
  localparam integer SEGN_W = AZD_POS_W + 1;
  localparam integer REFS_W = ROW_W + 2;
  localparam integer CHR_W = ROW_W + 1;

  input wire clk;
  input wire rst_n;
  input wire cw_valid;
  input wire [AZD_BEAT_W-1:0] cw_data;
  input wire [SEGS-1:0] cw_seg_v;
  input wire [SEGS*AZD_CH_W-1:0] cw_seg_ch;
  input wire [SEGS*AZD_POS_W-1:0] cw_seg_lo;
  input wire [SEGS*SEGN_W-1:0] cw_seg_n;
  input wire [SEGS-1:0] cw_seg_first;
  input wire [SEGS-1:0] cw_seg_sop;
  input wire [SEGS-1:0] cw_seg_last;
  input wire [SEGS-1:0] cw_seg_eop;
  input wire [SEGS*3-1:0] cw_seg_bytes;
  input wire [SEGS-1:0] cw_seg_err;
  input wire cw_abort;
  output wire rs_room;
  output wire [ROW_W:0] rs_pool_used;
  output reg [AZD_SLICE_CHANNELS*CHR_W-1:0] rs_ch_rows;
  input wire [AZD_SLICE_CHANNELS-1:0] chan_ready;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [AZD_AXIS_DATA_W-1:0] m_axis_tdata;
  output wire [AZD_AXIS_KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [AZD_TDEST_W-1:0] m_axis_tdest;
  output wire m_axis_tuser;
  output wire rs_ev_rx_pkt;
  output wire rs_ev_err_pkt;

  // input register
  reg [AZD_BEAT_W-1:0] rs_in_data;
  reg [SEGS-1:0] rs_in_sv;
  reg [SEGS*LCH_W-1:0] rs_in_lc;
  reg [SEGS*AZD_POS_W-1:0] rs_in_lo;
  reg [SEGS*SEGN_W-1:0] rs_in_n;
  reg [SEGS-1:0] rs_in_first;
  reg [SEGS-1:0] rs_in_sop;
  reg [SEGS-1:0] rs_in_last;
  reg [SEGS-1:0] rs_in_eop;
  reg [SEGS*3-1:0] rs_in_bytes;
  reg [SEGS-1:0] rs_in_err;
  reg rs_in_abort;
  reg [SEGS-1:0] rs_in_sv_nxt;
  reg [SEGS*LCH_W-1:0] rs_in_lc_nxt;

  // open burst and packet state
  reg rs_ob_v;
  reg [LCH_W-1:0] rs_ob_lc;
  reg [ROW_W-1:0] rs_ob_row0;
  reg [AZD_POS_W-1:0] rs_ob_bank;
  reg [NW_W-1:0] rs_ob_words;
  reg rs_ob_has;
  reg [AZD_POS_W-1:0] rs_ob_end;
  reg rs_ob_cp;
  reg [AZD_SLICE_CHANNELS-1:0] rs_pk_open;
  reg [AZD_SLICE_CHANNELS-1:0] rs_pk_err;

  // newest row
  reg rs_nw_v;
  reg [ROW_W-1:0] rs_nw_row;
  reg [SLOT_W:0] rs_nw_sused;

  // ingest results
  reg rs_merge;
  reg rs_need_row;
  reg [ROW_W-1:0] rs_cur_row;
  reg [AZD_BEAT_WORDS-1:0] rs_wmask;
  reg [2:0] rs_inc;
  reg [SLOT_W:0] rs_snext;
  reg [SEGS-1:0] rs_app;
  reg [SEGS-1:0] rs_app_span;
  reg [SEGS*SLOT_W-1:0] rs_app_slot;
  reg [SEGS*LCH_W-1:0] rs_app_lc;
  reg [SEGS*DESC_W-1:0] rs_app_desc;
  reg [SEGS*ID_W-1:0] rs_app_id;
  reg [SEGS-1:0] rs_ref;
  reg [SEGS*LCH_W-1:0] rs_ref_lc;
  reg rs_t_ob_v;
  reg [LCH_W-1:0] rs_t_ob_lc;
  reg rs_t_ob_here;
  reg rs_t_ob_prior;
  reg [AZD_POS_W-1:0] rs_t_ob_bank;
  reg [NW_W-1:0] rs_t_ob_words;
  reg rs_t_ob_has;
  reg [AZD_POS_W-1:0] rs_t_ob_end;
  reg rs_t_ob_cp;
  reg [1:0] rs_t_ob_port;
  reg [AZD_SLICE_CHANNELS-1:0] rs_t_open;
  reg [AZD_SLICE_CHANNELS-1:0] rs_t_err;
  reg [AZD_SLICE_CHANNELS-1:0] rs_t_close;
  reg rs_t_cont;
  reg rs_t_errf;
  reg [LCH_W-1:0] rs_t_lc;
  reg [SEGN_W-1:0] rs_t_n;
  reg [AZD_POS_W-1:0] rs_t_lo;
  reg [SEGN_W:0] rs_t_hi;
  wire rs_alloc;

  // append stage
  reg [SEGS-1:0] rs_ap_v;
  reg [SEGS*LCH_W-1:0] rs_ap_lc;
  reg [SEGS*ID_W-1:0] rs_ap_id;
  reg [SEGS*DESC_W-1:0] rs_ap_desc;
  reg [AZD_SLICE_CHANNELS-1:0] rs_ap_close;

  // row references per channel
  reg rs_rd_a_v;
  reg rs_rd_b_v;
  reg [LCH_W-1:0] rs_rd_lc;
  reg [REFS_W-1:0] rs_refs[0:AZD_SLICE_CHANNELS-1];

  wire [ROW_W-1:0] rs_pool_row;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire rs_pool_avail;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rs_bf_v;
  wire [LCH_W-1:0] rs_bf_ch;
  wire [ROW_W-1:0] rs_bf_row;
  wire [ROW_W-1:0] rs_bf_next;
  wire [DESC_W-1:0] rs_bf_desc;
  wire rs_bf_pop;
  wire rs_bf_close;
  wire [AZD_BEAT_WORDS-1:0] rs_rd_en;
  wire [AZD_BEAT_WORDS*ROW_W-1:0] rs_rd_addr;
  wire [AZD_BEAT_W-1:0] rs_rd_data;
  wire rs_dec_a_v;
  wire [ROW_W-1:0] rs_dec_a_row;
  wire rs_dec_b_v;
  wire [ROW_W-1:0] rs_dec_b_row;
  wire [LCH_W-1:0] rs_dec_lc;

  integer k;
  integer i;
  genvar g;

  // keep only packet channels of this slice
  always @* begin
    for (k = 0; k < SEGS; k = k + 1) begin
      rs_in_sv_nxt[k] = cw_valid && cw_seg_v[k] && !cw_seg_ch[k*AZD_CH_W+AZD_CH_W-1] &&
          (cw_seg_ch[k*AZD_CH_W] == SLICE[0]);
      rs_in_lc_nxt[k*LCH_W+:LCH_W] = cw_seg_ch[k*AZD_CH_W+1+:LCH_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_in_sv <= {SEGS{1'b0}};
      rs_in_lc <= {(SEGS * LCH_W) {1'b0}};
      rs_in_lo <= {(SEGS * AZD_POS_W) {1'b0}};
      rs_in_n <= {(SEGS * SEGN_W) {1'b0}};
      rs_in_first <= {SEGS{1'b0}};
      rs_in_sop <= {SEGS{1'b0}};
      rs_in_last <= {SEGS{1'b0}};
      rs_in_eop <= {SEGS{1'b0}};
      rs_in_bytes <= {(SEGS * 3) {1'b0}};
      rs_in_err <= {SEGS{1'b0}};
      rs_in_abort <= 1'b0;
    end else begin
      rs_in_sv <= rs_in_sv_nxt;
      rs_in_lc <= rs_in_lc_nxt;
      rs_in_lo <= cw_seg_lo;
      rs_in_n <= cw_seg_n;
      rs_in_first <= cw_seg_first;
      rs_in_sop <= cw_seg_sop;
      rs_in_last <= cw_seg_last;
      rs_in_eop <= cw_seg_eop;
      rs_in_bytes <= cw_seg_bytes;
      rs_in_err <= cw_seg_err;
      rs_in_abort <= cw_abort;
    end
  end

  always @(posedge clk) begin
    rs_in_data <= cw_data;
  end

  // segment walk in stream order
  always @* begin
    rs_merge = rs_in_sv[0] && !rs_in_first[0] && rs_ob_v && rs_ob_has &&
        (rs_ob_end != {AZD_POS_W{1'b0}}) && (rs_in_n[0+:SEGN_W] != {SEGN_W{1'b0}});
    rs_need_row = 1'b0;
    rs_wmask = {AZD_BEAT_WORDS{1'b0}};
    rs_inc = 3'd0;
    rs_snext = rs_merge ? rs_nw_sused : {(SLOT_W + 1) {1'b0}};
    rs_app = {SEGS{1'b0}};
    rs_app_span = {SEGS{1'b0}};
    rs_app_slot = {(SEGS * SLOT_W) {1'b0}};
    rs_app_lc = {(SEGS * LCH_W) {1'b0}};
    rs_app_desc = {(SEGS * DESC_W) {1'b0}};
    rs_ref = {SEGS{1'b0}};
    rs_ref_lc = {(SEGS * LCH_W) {1'b0}};
    rs_t_ob_v = rs_ob_v;
    rs_t_ob_lc = rs_ob_lc;
    rs_t_ob_here = 1'b0;
    rs_t_ob_prior = rs_ob_has && !(rs_merge && (rs_ob_row0 == rs_nw_row));
    rs_t_ob_bank = rs_ob_bank;
    rs_t_ob_words = rs_ob_words;
    rs_t_ob_has = rs_ob_has;
    rs_t_ob_end = rs_ob_end;
    rs_t_ob_cp = rs_ob_cp;
    rs_t_ob_port = 2'd0;
    rs_t_open = rs_pk_open;
    rs_t_err = rs_pk_err;
    rs_t_close = {AZD_SLICE_CHANNELS{1'b0}};
    rs_t_cont = 1'b0;
    rs_t_errf = 1'b0;
    rs_t_lc = {LCH_W{1'b0}};
    rs_t_n = {SEGN_W{1'b0}};
    rs_t_lo = {AZD_POS_W{1'b0}};
    rs_t_hi = {(SEGN_W + 1) {1'b0}};
    for (k = 0; k < SEGS; k = k + 1) begin
      if (rs_in_sv[k]) begin
        rs_t_lc = rs_in_lc[k*LCH_W+:LCH_W];
        rs_t_n = rs_in_n[k*SEGN_W+:SEGN_W];
        rs_t_lo = rs_in_lo[k*AZD_POS_W+:AZD_POS_W];
        rs_t_cont = !rs_in_first[k] && rs_t_ob_v;

        // burst opening and packet state
        if (!rs_t_cont) begin
          rs_t_ob_lc = rs_t_lc;
          rs_t_ob_cp = rs_in_sop[k] && rs_t_open[rs_t_lc];
          if (rs_in_sop[k]) begin
            rs_t_open[rs_t_lc] = 1'b1;
            rs_t_err[rs_t_lc]  = 1'b0;
          end else if (!rs_t_open[rs_t_lc]) begin
            rs_t_open[rs_t_lc] = 1'b1;
            rs_t_err[rs_t_lc]  = 1'b1;
          end
          rs_t_ob_has   = 1'b0;
          rs_t_ob_here  = 1'b0;
          rs_t_ob_prior = 1'b0;
          rs_t_ob_words = {NW_W{1'b0}};
          rs_t_ob_bank  = rs_t_lo;
        end
        rs_t_ob_v = 1'b1;
        rs_t_ob_port = k[1:0];

        // words of this segment
        if (rs_t_n != {SEGN_W{1'b0}}) begin
          rs_need_row = 1'b1;
          if (!(rs_merge && (k == 0))) begin
            rs_inc = rs_inc + 3'd1;
            rs_ref[k] = 1'b1;
            rs_ref_lc[k*LCH_W+:LCH_W] = rs_t_lc;
          end
          if (!rs_t_ob_has) begin
            rs_t_ob_has  = 1'b1;
            rs_t_ob_here = 1'b1;
            rs_t_ob_bank = rs_t_lo;
          end
          rs_t_ob_words = rs_t_ob_words + {{(NW_W - SEGN_W) {1'b0}}, rs_t_n};
          rs_t_hi = {1'b0, rs_t_lo} + {1'b0, rs_t_n};
          rs_t_ob_end = rs_t_hi[AZD_POS_W-1:0];
          for (i = 0; i < AZD_BEAT_WORDS; i = i + 1) begin
            if ((i >= rs_t_lo) && (i < rs_t_hi)) rs_wmask[i] = 1'b1;
          end
        end

        // burst closing
        if (rs_in_last[k]) begin
          rs_t_errf = rs_t_err[rs_t_lc] | rs_in_err[k];
          if (rs_in_eop[k]) begin
            rs_t_open[rs_t_lc] = 1'b0;
            rs_t_err[rs_t_lc]  = 1'b0;
          end else begin
            rs_t_err[rs_t_lc] = rs_t_errf;
          end
          if ((rs_t_ob_words != {NW_W{1'b0}}) || rs_in_eop[k] || rs_t_ob_cp) begin
            rs_app[k] = 1'b1;
            rs_app_lc[k*LCH_W+:LCH_W] = rs_t_lc;
            rs_app_desc[k*DESC_W+:DESC_W] = {
              rs_t_ob_cp,
              rs_t_errf & rs_in_eop[k],
              rs_in_eop[k],
              rs_in_bytes[k*3+:3],
              rs_t_ob_words,
              rs_t_ob_has ? rs_t_ob_bank : {AZD_POS_W{1'b0}}
            };
            if (rs_t_ob_prior) begin
              rs_app_span[k] = 1'b1;
            end else begin
              rs_app_slot[k*SLOT_W+:SLOT_W] = rs_snext[SLOT_W-1:0];
              rs_snext = rs_snext + 1'b1;
              if (rs_t_ob_words == {NW_W{1'b0}}) begin
                rs_need_row = 1'b1;
                rs_inc = rs_inc + 3'd1;
                rs_ref[k] = 1'b1;
                rs_ref_lc[k*LCH_W+:LCH_W] = rs_t_lc;
              end
            end
          end
          rs_t_ob_v = 1'b0;
        end
      end
    end

    // abort: the open burst ends its packet with the error flag, every other
    // open packet is closed behind the data it already has in the pool
    if (rs_in_abort) begin
      if (rs_t_ob_v) begin
        rs_app[rs_t_ob_port] = 1'b1;
        rs_app_lc[rs_t_ob_port*LCH_W+:LCH_W] = rs_t_ob_lc;
        rs_app_desc[rs_t_ob_port*DESC_W+:DESC_W] = {
          rs_t_ob_cp,
          1'b1,
          1'b1,
          3'd0,
          rs_t_ob_words,
          rs_t_ob_has ? rs_t_ob_bank : {AZD_POS_W{1'b0}}
        };
        if (rs_t_ob_prior) begin
          rs_app_span[rs_t_ob_port] = 1'b1;
        end else begin
          rs_app_slot[rs_t_ob_port*SLOT_W+:SLOT_W] = rs_snext[SLOT_W-1:0];
          rs_snext = rs_snext + 1'b1;
          if (rs_t_ob_words == {NW_W{1'b0}}) begin
            rs_need_row = 1'b1;
            rs_inc = rs_inc + 3'd1;
            rs_ref[rs_t_ob_port] = 1'b1;
            rs_ref_lc[rs_t_ob_port*LCH_W+:LCH_W] = rs_t_ob_lc;
          end
        end
        rs_t_open[rs_t_ob_lc] = 1'b0;
        rs_t_err[rs_t_ob_lc] = 1'b0;
        rs_t_ob_v = 1'b0;
      end
      rs_t_close = rs_t_open;
      rs_t_open  = {AZD_SLICE_CHANNELS{1'b0}};
      rs_t_err   = {AZD_SLICE_CHANNELS{1'b0}};
    end
  end

  // row choice: a beat that resumes a burst cut short inside a row goes back
  // into that row, so a burst always crosses rows at bank 0
  assign rs_alloc = rs_need_row & ~rs_merge;

  always @* begin
    rs_cur_row = rs_merge ? rs_nw_row : rs_pool_row;
    for (k = 0; k < SEGS; k = k + 1) begin
      rs_app_id[k*ID_W+:ID_W] = rs_app_span[k] ? {rs_ob_row0, SLOT_SPAN} :
          {rs_cur_row, rs_app_slot[k*SLOT_W+:SLOT_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_ob_v <= 1'b0;
      rs_ob_lc <= {LCH_W{1'b0}};
      rs_ob_row0 <= {ROW_W{1'b0}};
      rs_ob_bank <= {AZD_POS_W{1'b0}};
      rs_ob_words <= {NW_W{1'b0}};
      rs_ob_has <= 1'b0;
      rs_ob_end <= {AZD_POS_W{1'b0}};
      rs_ob_cp <= 1'b0;
      rs_pk_open <= {AZD_SLICE_CHANNELS{1'b0}};
      rs_pk_err <= {AZD_SLICE_CHANNELS{1'b0}};
      rs_nw_v <= 1'b0;
      rs_nw_row <= {ROW_W{1'b0}};
      rs_nw_sused <= {(SLOT_W + 1) {1'b0}};
    end else begin
      rs_ob_v  <= rs_t_ob_v;
      rs_ob_lc <= rs_t_ob_lc;
      if (rs_t_ob_here) rs_ob_row0 <= rs_cur_row;
      rs_ob_bank <= rs_t_ob_bank;
      rs_ob_words <= rs_t_ob_words;
      rs_ob_has <= rs_t_ob_has;
      rs_ob_end <= rs_t_ob_end;
      rs_ob_cp <= rs_t_ob_cp;
      rs_pk_open <= rs_t_open;
      rs_pk_err <= rs_t_err;
      if (rs_alloc) begin
        rs_nw_v   <= 1'b1;
        rs_nw_row <= rs_pool_row;
      end
      if (rs_alloc || rs_merge) rs_nw_sused <= rs_snext;
    end
  end

  // append stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_ap_v <= {SEGS{1'b0}};
      rs_ap_lc <= {(SEGS * LCH_W) {1'b0}};
      rs_ap_id <= {(SEGS * ID_W) {1'b0}};
      rs_ap_desc <= {(SEGS * DESC_W) {1'b0}};
      rs_ap_close <= {AZD_SLICE_CHANNELS{1'b0}};
    end else begin
      rs_ap_v <= rs_app;
      rs_ap_lc <= rs_app_lc;
      rs_ap_id <= rs_app_id;
      rs_ap_desc <= rs_app_desc;
      rs_ap_close <= rs_t_close;
    end
  end

  // word banks
  generate
    for (g = 0; g < AZD_BEAT_WORDS; g = g + 1) begin : g_bank
      azd_ram_1r1w #(
          .DEPTH (AZD_POOL_ROWS),
          .WIDTH (AZD_WORD_W),
          .ADDR_W(ROW_W)
      ) rs_bank_ram (
          .clk    (clk),
          .wr_en  (rs_wmask[g] & (rs_alloc | rs_merge)),
          .wr_addr(rs_cur_row),
          .wr_data(rs_in_data[g*AZD_WORD_W+:AZD_WORD_W]),
          .rd_en  (rs_rd_en[g]),
          .rd_addr(rs_rd_addr[g*ROW_W+:ROW_W]),
          .rd_data(rs_rd_data[g*AZD_WORD_W+:AZD_WORD_W])
      );
    end
  endgenerate

  azd_rx_rowpool rs_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .rp_alloc    (rs_alloc),
      .rp_row      (rs_pool_row),
      .rp_avail    (rs_pool_avail),
      .rp_inc_v    ((rs_alloc | rs_merge) & (rs_inc != 3'd0)),
      .rp_inc_row  (rs_cur_row),
      .rp_inc_fresh(rs_alloc),
      .rp_inc_n    (rs_inc),
      .rp_dec_a_v  (rs_dec_a_v),
      .rp_dec_a_row(rs_dec_a_row),
      .rp_dec_b_v  (rs_dec_b_v),
      .rp_dec_b_row(rs_dec_b_row),
      .rs_pool_used(rs_pool_used),
      .rs_room     (rs_room)
  );

  azd_rx_lists rs_lists (
      .clk       (clk),
      .rst_n     (rst_n),
      .ap_v      (rs_ap_v),
      .ap_ch     (rs_ap_lc),
      .ap_id     (rs_ap_id),
      .ap_desc   (rs_ap_desc),
      .ap_close  (rs_ap_close),
      .rn_we     (rs_alloc & rs_nw_v),
      .rn_addr   (rs_nw_row),
      .rn_data   (rs_pool_row),
      .chan_ready(chan_ready),
      .bf_pop    (rs_bf_pop),
      .bf_v      (rs_bf_v),
      .bf_ch     (rs_bf_ch),
      .bf_row    (rs_bf_row),
      .bf_next   (rs_bf_next),
      .bf_desc   (rs_bf_desc),
      .bf_close  (rs_bf_close)
  );

  azd_rx_egress rs_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .bf_v         (rs_bf_v),
      .bf_ch        (rs_bf_ch),
      .bf_row       (rs_bf_row),
      .bf_next      (rs_bf_next),
      .bf_desc      (rs_bf_desc),
      .bf_close     (rs_bf_close),
      .bf_pop       (rs_bf_pop),
      .rn_we        (rs_alloc & rs_nw_v),
      .rn_addr      (rs_nw_row),
      .rn_data      (rs_pool_row),
      .eg_rd_en     (rs_rd_en),
      .eg_rd_addr   (rs_rd_addr),
      .eg_rd_data   (rs_rd_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .eg_dec_a_v   (rs_dec_a_v),
      .eg_dec_a_row (rs_dec_a_row),
      .eg_dec_b_v   (rs_dec_b_v),
      .eg_dec_b_row (rs_dec_b_row),
      .eg_dec_ch    (rs_dec_lc),
      .rs_ev_rx_pkt (rs_ev_rx_pkt),
      .rs_ev_err_pkt(rs_ev_err_pkt)
  );

  // row references per channel, counted as the pool counts them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_rd_a_v <= 1'b0;
      rs_rd_b_v <= 1'b0;
      rs_rd_lc  <= {LCH_W{1'b0}};
    end else begin
      rs_rd_a_v <= rs_dec_a_v;
      rs_rd_b_v <= rs_dec_b_v;
      rs_rd_lc  <= rs_dec_lc;
    end
  end

  always @* begin : ch_rows_sat
    integer ch;
    for (ch = 0; ch < AZD_SLICE_CHANNELS; ch = ch + 1) begin
      rs_ch_rows[ch*CHR_W+:CHR_W] = rs_refs[ch][REFS_W-1:CHR_W] != 0 ?
          {CHR_W{1'b1}} : rs_refs[ch][CHR_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin : ch_refs
    integer ch;
    if (!rst_n) begin
      for (ch = 0; ch < AZD_SLICE_CHANNELS; ch = ch + 1) rs_refs[ch] <= {REFS_W{1'b0}};
    end else begin
      for (ch = 0; ch < AZD_SLICE_CHANNELS; ch = ch + 1) begin
        rs_refs[ch] <= rs_refs[ch]
            + {{(REFS_W - 1) {1'b0}}, (rs_ref[0] && (rs_ref_lc[0*LCH_W+:LCH_W] == ch[LCH_W-1:0]))}
            + {{(REFS_W - 1) {1'b0}}, (rs_ref[1] && (rs_ref_lc[1*LCH_W+:LCH_W] == ch[LCH_W-1:0]))}
            + {{(REFS_W - 1) {1'b0}}, (rs_ref[2] && (rs_ref_lc[2*LCH_W+:LCH_W] == ch[LCH_W-1:0]))}
            - {{(REFS_W - 1) {1'b0}}, (rs_rd_a_v && (rs_rd_lc == ch[LCH_W-1:0]))}
            - {{(REFS_W - 1) {1'b0}}, (rs_rd_b_v && (rs_rd_lc == ch[LCH_W-1:0]))};
      end
    end
  end

endmodule
