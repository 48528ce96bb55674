module azd_burst_pack (
    clk,
    rst_n,
    reg_burst_short,
    fc_xon_msg,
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
    pk_done_words,
    mg_tx_valid,
    mg_tx_data,
    pk_mg_ready,
    map_tx_adv,
    rt_pk_hold,
    pk_beat_data,
    pk_beat_ctrl,
    pk_beat_empty
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  `include "azd_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENGINES = 2;
  localparam integer WORDS_W = 5;
  localparam integer FIFO_CNT_W = 4;
  localparam integer BUF_WORDS = 3 * AZD_BEAT_WORDS;
  localparam integer BUF_LAST = BUF_WORDS - 1;
  localparam integer POS_W = 6;
  localparam integer GAP_MAX = 63;
  localparam integer TAG_W = 2;
  localparam integer RING_ROWS = 4;
  localparam integer RING_WORDS = RING_ROWS * AZD_BEAT_WORDS;
  localparam integer ROW_W = 2;
  localparam [POS_W-1:0] BEAT_P = AZD_BEAT_WORDS[POS_W-1:0];
  localparam [POS_W-1:0] BEAT2_P = 2 * BEAT_P;
  localparam [POS_W-1:0] BUF_LAST_P = BUF_LAST[POS_W-1:0];
  localparam [POS_W-1:0] BURST_SHORT_DEF = AZD_BURST_SHORT_DEFAULT[POS_W-1:0];
  localparam integer ROT_SEL = 4;
  localparam [ROT_SEL-1:0] ROT_NONE = 4'b0001;
  localparam [RING_ROWS-1:0] HEAD_FIRST = 4'b0001;

  // chunk description fields
  localparam integer M_WORDS_LO = 0;
  localparam integer M_START_LO = 5;
  localparam integer M_SOP = 9;
  localparam integer M_LAST = 10;
  localparam integer M_EOP = 11;
  localparam integer M_EOPB_LO = 12;
  localparam integer M_CHAN_LO = 15;
  localparam integer META_W = 22;

  // segment sources; a data word is tagged with its source, a control word with 1 unless it is
  // a plain idle word
  localparam [1:0] SRC_E0 = 2'd0;
  localparam [1:0] SRC_E1 = 2'd1;
  localparam [1:0] SRC_NONE = 2'd3;
  localparam [TAG_W-1:0] TAG_NONE = 2'd0;
  localparam [TAG_W-1:0] TAG_FULL = 2'd1;
  localparam [TAG_W-1:0] TAG_MSG = 2'd3;

  // placeholder fields of a control word: kind, EOP_Format, channel
  localparam integer CW_W = 3 + 4 + AZD_CH_W;
  localparam [CW_W-1:0] IDLE_CW = {AZD_CW_IDLE, AZD_EOPF_NONE, {AZD_CH_W{1'b0}}};
  localparam [3:0] MSG_EOPF = 4'b1000;
  localparam [AZD_WORD_W-1:0] IDLE_WORD = {AZD_CW_IDLE, {(AZD_WORD_W - 3) {1'b0}}};
  localparam integer CW_BURST_BIT = AZD_CW_KIND_HI - 1;

  input wire clk;
  input wire rst_n;
  input wire [AZD_BURST_FIELD_W-1:0] reg_burst_short;
  input wire fc_xon_msg;
  input wire [ENGINES-1:0] sch_ck_valid;
  input wire [ENGINES*AZD_BEAT_W-1:0] sch_ck_data;
  input wire [ENGINES*AZD_POS_W-1:0] sch_ck_start;
  input wire [ENGINES*WORDS_W-1:0] sch_ck_words;
  input wire [ENGINES-1:0] sch_ck_sop;
  input wire [ENGINES-1:0] sch_ck_last;
  input wire [ENGINES-1:0] sch_ck_eop;
  input wire [ENGINES*3-1:0] sch_ck_eopb;
  input wire [ENGINES*AZD_CH_W-1:0] sch_ck_chan;
  output reg [ENGINES*2-1:0] pk_ck_pop;
  output reg [ENGINES*WORDS_W-1:0] pk_done_words;
  input wire mg_tx_valid;
  input wire [AZD_DB_W-1:0] mg_tx_data;
  output wire pk_mg_ready;
  input wire map_tx_adv;
  input wire rt_pk_hold;
  output wire [AZD_BEAT_W-1:0] pk_beat_data;
  output wire [AZD_BEAT_WORDS-1:0] pk_beat_ctrl;
  output wire pk_beat_empty;

  genvar ge;
  integer i;

  function [AZD_WORD_W-1:0] ctrl_word;
    input [2:0] kind;
    input [3:0] eopf;
    input [AZD_CH_W-1:0] chan;
    begin
      ctrl_word = {AZD_WORD_W{1'b0}};
      ctrl_word[AZD_CW_KIND_HI:AZD_CW_KIND_LO] = kind;
      ctrl_word[AZD_CW_EOPF_HI:AZD_CW_EOPF_LO] = eopf;
      ctrl_word[AZD_CW_CHAN_LO+:AZD_CH_W] = chan;
    end
  endfunction

  function [3:0] eop_format;
    input eop;
    input [2:0] bytes;
    begin
      eop_format = eop ? {1'b1, bytes} : AZD_EOPF_NONE;
    end
  endfunction

  // configuration and message channel flow control
  reg [POS_W-1:0] pk_burst_short_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pk_burst_short_q <= BURST_SHORT_DEF;
    else pk_burst_short_q <= reg_burst_short;
  end

  // chunk fifos, one per engine, each giving one chunk per cycle
  wire [FIFO_CNT_W-1:0] pk_cnt[0:ENGINES-1];
  // the count of whole bursts is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIFO_CNT_W-1:0] pk_bursts[0:ENGINES-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [META_W-1:0] pk_head[0:ENGINES-1];
  wire [AZD_BEAT_W-1:0] pk_head_data[0:ENGINES-1];
  reg [ENGINES-1:0] pk_pop;

  generate
    for (ge = 0; ge < ENGINES; ge = ge + 1) begin : g_fifo
      wire [META_W-1:0] wr_meta = {
        sch_ck_chan[ge*AZD_CH_W+:AZD_CH_W],
        sch_ck_eopb[ge*3+:3],
        sch_ck_eop[ge],
        sch_ck_last[ge],
        sch_ck_sop[ge],
        sch_ck_start[ge*AZD_POS_W+:AZD_POS_W],
        sch_ck_words[ge*WORDS_W+:WORDS_W]
      };

      azd_burst_pack_fifo u_fifo (
          .clk         (clk),
          .rst_n       (rst_n),
          .pk_wr       (sch_ck_valid[ge]),
          .pk_wr_data  (sch_ck_data[ge*AZD_BEAT_W+:AZD_BEAT_W]),
          .pk_wr_meta  (wr_meta),
          .pk_wr_last  (sch_ck_last[ge]),
          .pk_pop      (pk_pop[ge]),
          .pk_cnt      (pk_cnt[ge]),
          .pk_bursts   (pk_bursts[ge]),
          .pk_head     (pk_head[ge]),
          .pk_head_data(pk_head_data[ge])
      );
    end
  endgenerate

  // plan state: buffer fill after the placement in flight, before its emission
  reg [POS_W-1:0] pk_fill_q;
  reg [POS_W-1:0] pk_gap_q;
  reg pk_open_q;
  reg pk_open_engine_q;
  reg pk_pend_q;
  reg [3:0] pk_pend_eopf_q;
  reg pk_emit_q;
  reg pk_turn_q;
  reg [1:0] pk_out_cnt_q;

  // the ring holds its head row while a message is merged ahead of it
  wire pk_adv = map_tx_adv & ~rt_pk_hold;
  reg [1:0] mm_phase_q;
  reg [1:0] mm_span_q;
  wire mm_insert;
  wire pk_ring_adv = pk_adv & ((mm_phase_q == 2'd0) ? ~mm_insert : (mm_phase_q == mm_span_q));

  function [POS_W-1:0] sat_add;
    input [POS_W-1:0] a;
    input [POS_W-1:0] b;
    reg [POS_W:0] s;
    begin
      s = {1'b0, a} + {1'b0, b};
      sat_add = s[POS_W] ? GAP_MAX[POS_W-1:0] : s[POS_W-1:0];
    end
  endfunction

  // the emission in flight
  wire pk_fill_lt = pk_fill_q < BEAT_P;
  wire [POS_W-1:0] pk_fill_in = !pk_emit_q ? pk_fill_q : (pk_fill_lt ? {POS_W{1'b0}} : pk_fill_q - BEAT_P);
  wire [POS_W-1:0] pk_gap_in = (pk_emit_q && pk_fill_lt) ? sat_add(
      pk_gap_q, BEAT_P - pk_fill_q
  ) : pk_gap_q;
  wire pk_pend_in = pk_pend_q && !(pk_emit_q && pk_fill_lt);

  wire [1:0] pk_out_cnt_d = pk_out_cnt_q - {1'b0, pk_ring_adv} + {1'b0, pk_emit_q};
  wire pk_emit_d = pk_out_cnt_d < 2'd2;
  // with two beats waiting at the output the buffer has two rows of the ring
  wire [POS_W-1:0] pk_buf_last = pk_emit_d ? BUF_LAST_P : BEAT2_P - 1'b1;
  // a burst control word is placed only in the first row of the buffer
  wire [POS_W-1:0] pk_lim = BEAT_P;

  // slot a; a burst may start with its first chunk, since the scheduler sends the rest in
  // the following cycles
  wire [ENGINES-1:0] pk_avail_a;
  assign pk_avail_a[0] = pk_cnt[0] != 0;
  assign pk_avail_a[1] = pk_cnt[1] != 0;

  reg [1:0] a_src;
  reg a_cont;
  reg a_start;
  reg a_pad;
  reg [POS_W-1:0] a_pad_words;
  reg [META_W-1:0] a_meta;
  reg [POS_W-1:0] a_words;
  reg [POS_W-1:0] a_ctrl_pos;
  reg [POS_W-1:0] a_data_pos;
  reg [POS_W-1:0] pk_fill_a;
  reg [POS_W-1:0] pk_gap_a;
  reg pk_open_a;
  reg pk_open_engine_a;
  reg pk_pend_a;
  reg [3:0] pk_pend_eopf_a;
  reg pk_turn_a;
  reg [ENGINES-1:0] took_a;
  reg [3:0] a_eopf;

  // slot b
  reg [1:0] b_src;
  reg b_cont;
  reg b_start;
  reg b_pad;
  reg [POS_W-1:0] b_pad_words;
  reg [META_W-1:0] b_meta;
  reg [POS_W-1:0] b_words;
  reg [POS_W-1:0] b_ctrl_pos;
  reg [POS_W-1:0] b_data_pos;
  reg [POS_W-1:0] pk_fill_d;
  reg [POS_W-1:0] pk_gap_d;
  reg pk_open_d;
  reg pk_open_engine_d;
  reg pk_pend_d;
  reg [3:0] pk_pend_eopf_d;
  reg pk_turn_d;
  reg [ENGINES-1:0] took_b;
  reg [3:0] b_eopf;
  reg [ENGINES-1:0] avail_b;

  reg [POS_W:0] len;
  reg [POS_W-1:0] room;

  always @* begin
    // slot a: continue the open burst, else start one, else pad toward BurstShort
    a_src = SRC_NONE;
    a_cont = 1'b0;
    a_start = 1'b0;
    a_pad = 1'b0;
    a_pad_words = (pk_gap_in < pk_burst_short_q) ? pk_burst_short_q - pk_gap_in : {POS_W{1'b0}};
    if (pk_open_q) a_src = {1'b0, pk_open_engine_q};
    else if (pk_avail_a[pk_turn_q]) a_src = {1'b0, pk_turn_q};
    else if (pk_avail_a[!pk_turn_q]) a_src = {1'b0, !pk_turn_q};
    a_meta = (a_src == SRC_E1) ? pk_head[1] : pk_head[0];
    a_words = {1'b0, a_meta[M_WORDS_LO+:WORDS_W]};
    room = pk_buf_last - pk_fill_in;
    if (pk_open_q) begin
      a_cont = (pk_cnt[pk_open_engine_q] != 0) && (a_words <= room);
      len = {1'b0, a_words};
      a_ctrl_pos = pk_fill_in;
      a_data_pos = pk_fill_in;
    end else begin
      len = {1'b0, a_pad_words} + {1'b0, a_words} + 1'b1;
      a_ctrl_pos = pk_fill_in + a_pad_words;
      a_data_pos = a_ctrl_pos + 1'b1;
      if ((a_src != SRC_NONE) && (pk_fill_in < pk_lim)) begin
        if ((len <= {1'b0, room}) && (a_ctrl_pos < pk_lim)) a_start = 1'b1;
        else if ((a_pad_words != 0) && (room != 0)) a_pad = 1'b1;
      end
    end
    a_eopf = eop_format(a_meta[M_EOP], a_meta[M_EOPB_LO+:3]);
    took_a[0] = (a_cont || a_start) && (a_src == SRC_E0);
    took_a[1] = (a_cont || a_start) && (a_src == SRC_E1);

    pk_fill_a = pk_fill_in;
    pk_gap_a = pk_gap_in;
    pk_open_a = pk_open_q;
    pk_open_engine_a = pk_open_engine_q;
    pk_pend_a = pk_pend_in;
    pk_pend_eopf_a = pk_pend_eopf_q;
    pk_turn_a = pk_turn_q;
    if (a_cont || a_start) begin
      pk_fill_a = pk_fill_in + len[POS_W-1:0];
      pk_gap_a = a_cont ? sat_add(pk_gap_in, a_words) : a_words;
      pk_open_a = !a_meta[M_LAST];
      pk_open_engine_a = a_src[0];
      pk_pend_a = a_meta[M_LAST];
      pk_pend_eopf_a = a_eopf;
      if (a_start) pk_turn_a = !a_src[0];
    end else if (a_pad) begin
      pk_fill_a = pk_fill_in + ((a_pad_words < room) ? a_pad_words : room);
      pk_gap_a  = sat_add(pk_gap_in, (a_pad_words < room) ? a_pad_words : room);
      pk_pend_a = 1'b0;
    end

    // slot b, only after a continuation or a start in slot a
    avail_b[0] = !took_a[0] && pk_avail_a[0];
    avail_b[1] = !took_a[1] && pk_avail_a[1];
    b_src = SRC_NONE;
    b_cont = 1'b0;
    b_start = 1'b0;
    b_pad = 1'b0;
    b_pad_words = (pk_gap_a < pk_burst_short_q) ? pk_burst_short_q - pk_gap_a : {POS_W{1'b0}};
    if (a_cont || a_start) begin
      if (pk_open_a) b_src = {1'b0, pk_open_engine_a};
      else if (avail_b[pk_turn_a]) b_src = {1'b0, pk_turn_a};
      else if (avail_b[!pk_turn_a]) b_src = {1'b0, !pk_turn_a};
    end
    b_meta = b_src[0] ? pk_head[1] : pk_head[0];
    b_words = {1'b0, b_meta[M_WORDS_LO+:WORDS_W]};
    room = pk_buf_last - pk_fill_a;
    if (pk_open_a) begin
      b_cont = (b_src != SRC_NONE) && !took_a[pk_open_engine_a] && (pk_cnt[pk_open_engine_a] != 0) && (b_words <= room);
      len = {1'b0, b_words};
      b_ctrl_pos = pk_fill_a;
      b_data_pos = pk_fill_a;
    end else begin
      len = {1'b0, b_pad_words} + {1'b0, b_words} + 1'b1;
      b_ctrl_pos = pk_fill_a + b_pad_words;
      b_data_pos = b_ctrl_pos + 1'b1;
      if ((b_src != SRC_NONE) && (pk_fill_a < pk_lim)) begin
        if ((len <= {1'b0, room}) && (b_pad_words == 0)) b_start = 1'b1;
        else if ((b_pad_words != 0) && (room != 0)) b_pad = 1'b1;
      end
    end
    b_eopf = eop_format(b_meta[M_EOP], b_meta[M_EOPB_LO+:3]);
    took_b[0] = (b_cont || b_start) && (b_src == SRC_E0);
    took_b[1] = (b_cont || b_start) && (b_src == SRC_E1);

    pk_fill_d = pk_fill_a;
    pk_gap_d = pk_gap_a;
    pk_open_d = pk_open_a;
    pk_open_engine_d = pk_open_engine_a;
    pk_pend_d = pk_pend_a;
    pk_pend_eopf_d = pk_pend_eopf_a;
    pk_turn_d = pk_turn_a;
    if (b_cont || b_start) begin
      pk_fill_d = pk_fill_a + len[POS_W-1:0];
      pk_gap_d = b_cont ? sat_add(pk_gap_a, b_words) : b_words;
      pk_open_d = !b_meta[M_LAST];
      pk_open_engine_d = b_src[0];
      pk_pend_d = b_meta[M_LAST];
      pk_pend_eopf_d = b_eopf;
      if (b_start) begin
        pk_turn_d = !b_src[0];
      end
    end else if (b_pad) begin
      pk_fill_d = pk_fill_a + ((b_pad_words < room) ? b_pad_words : room);
      pk_gap_d  = sat_add(pk_gap_a, (b_pad_words < room) ? b_pad_words : room);
      pk_pend_d = 1'b0;
    end

    pk_pop = took_a | took_b;
  end

  wire a_place = a_cont | a_start;
  wire b_place = b_cont | b_start;
  wire a_path = a_src[0];
  wire b_path = b_src[0];
  wire [AZD_POS_W-1:0] a_start_bank = a_meta[M_START_LO+:AZD_POS_W];
  wire [AZD_POS_W-1:0] b_start_bank = b_meta[M_START_LO+:AZD_POS_W];
  wire [AZD_POS_W-1:0] a_rot = a_start_bank - a_data_pos[AZD_POS_W-1:0];
  wire [AZD_POS_W-1:0] b_rot = b_start_bank - b_data_pos[AZD_POS_W-1:0];
  wire [AZD_CH_W-1:0] a_chan = a_meta[M_CHAN_LO+:AZD_CH_W];
  wire [AZD_CH_W-1:0] b_chan = b_meta[M_CHAN_LO+:AZD_CH_W];
  wire a_sop = a_meta[M_SOP];
  wire b_sop = b_meta[M_SOP];
  wire [3:0] a_open_eopf = ((a_pad_words == 0) && pk_pend_in) ? pk_pend_eopf_q : AZD_EOPF_NONE;
  wire [3:0] b_open_eopf = ((b_pad_words == 0) && pk_pend_a) ? pk_pend_eopf_a : AZD_EOPF_NONE;
  wire [TAG_W-1:0] a_tag = {a_src[0], ~a_src[0]};
  wire [TAG_W-1:0] b_tag = {b_src[0], ~b_src[0]};

  // placement registers, one set per slot and one rotation per path
  reg [1:0] pa_valid_q;
  reg [1:0] pa_has_ctrl_q;
  reg [1:0] pa_close_q;
  reg [1:0] pa_path_q;
  reg [POS_W-1:0] pa_ctrl_pos_q[0:1];
  reg [POS_W-1:0] pa_data_pos_q[0:1];
  reg [POS_W-1:0] pa_data_end_q[0:1];
  reg [CW_W-1:0] pa_cw_q[0:1];
  reg [3:0] pa_close_eopf_q[0:1];
  reg [TAG_W-1:0] pa_tag_q[0:1];
  reg [ROT_SEL-1:0] pa_rot_lo_q[0:ENGINES-1];
  reg [ROT_SEL-1:0] pa_rot_hi_q[0:ENGINES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_fill_q <= {POS_W{1'b0}};
      pk_gap_q <= GAP_MAX[POS_W-1:0];
      pk_open_q <= 1'b0;
      pk_open_engine_q <= 1'b0;
      pk_pend_q <= 1'b0;
      pk_pend_eopf_q <= AZD_EOPF_NONE;
      pk_emit_q <= 1'b1;
      pk_turn_q <= 1'b0;
      pk_out_cnt_q <= 2'd1;
      pa_valid_q <= 2'b00;
      pa_has_ctrl_q <= 2'b00;
      pa_close_q <= 2'b00;
      pa_path_q <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        pa_ctrl_pos_q[i]  <= {POS_W{1'b0}};
        pa_data_pos_q[i]  <= {POS_W{1'b0}};
        pa_data_end_q[i]  <= {POS_W{1'b0}};
        pa_cw_q[i]    <= IDLE_CW;
        pa_close_eopf_q[i] <= AZD_EOPF_NONE;
        pa_tag_q[i]   <= TAG_NONE;
        pa_rot_lo_q[i] <= ROT_NONE;
        pa_rot_hi_q[i] <= ROT_NONE;
      end
    end else begin
      pk_fill_q <= pk_fill_d;
      pk_gap_q <= pk_gap_d;
      pk_open_q <= pk_open_d;
      pk_open_engine_q <= pk_open_engine_d;
      pk_pend_q <= pk_pend_d;
      pk_pend_eopf_q <= pk_pend_eopf_d;
      pk_emit_q <= pk_emit_d;
      pk_turn_q <= pk_turn_d;
      pk_out_cnt_q <= pk_out_cnt_d;

      pa_valid_q <= {b_place, a_place};
      pa_has_ctrl_q <= {b_start, a_start};
      pa_close_q <= {b_meta[M_LAST], a_meta[M_LAST]};
      pa_path_q <= {b_path, a_path};
      pa_ctrl_pos_q[0] <= a_ctrl_pos;
      pa_ctrl_pos_q[1] <= b_ctrl_pos;
      pa_data_pos_q[0] <= a_data_pos;
      pa_data_pos_q[1] <= b_data_pos;
      pa_data_end_q[0] <= a_data_pos + a_words;
      pa_data_end_q[1] <= b_data_pos + b_words;
      pa_cw_q[0] <= {2'b11, a_sop, a_open_eopf, a_chan};
      pa_cw_q[1] <= {2'b11, b_sop, b_open_eopf, b_chan};
      pa_close_eopf_q[0] <= a_eopf;
      pa_close_eopf_q[1] <= b_eopf;
      pa_tag_q[0] <= a_tag;
      pa_tag_q[1] <= b_tag;
      for (i = 0; i < ENGINES; i = i + 1) begin
        if (b_place && (b_path == i[0])) begin
          pa_rot_lo_q[i] <= ROT_NONE << b_rot[1:0];
          pa_rot_hi_q[i] <= ROT_NONE << b_rot[3:2];
        end else begin
          pa_rot_lo_q[i] <= ROT_NONE << a_rot[1:0];
          pa_rot_hi_q[i] <= ROT_NONE << a_rot[3:2];
        end
      end
    end
  end

  // chunk pops reach the scheduler as credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pk_ck_pop <= {ENGINES * 2{1'b0}};
    else pk_ck_pop <= {1'b0, pk_pop[1], 1'b0, pk_pop[0]};
  end

  // rotation: word j of a path is chunk word (j + rot) mod 16, in two four-way stages. Their
  // selects are registered one-hot, so that each stage maps to a plain and-or.
  wire [AZD_BEAT_W-1:0] pk_path_data[0:ENGINES-1];
  generate
    for (ge = 0; ge < ENGINES; ge = ge + 1) begin : g_rot
      wire [2*AZD_BEAT_W-1:0] rot_in = {2{pk_head_data[ge]}};
      reg [AZD_BEAT_W-1:0] rot_lo;
      reg [AZD_BEAT_W-1:0] rot_hi;
      wire [2*AZD_BEAT_W-1:0] rot_lo_pair = {2{rot_lo}};
      integer k;
      always @* begin
        rot_lo = {AZD_BEAT_W{1'b0}};
        for (k = 0; k < ROT_SEL; k = k + 1)
        rot_lo = rot_lo | ({AZD_BEAT_W{pa_rot_lo_q[ge][k]}} & rot_in[k*AZD_WORD_W+:AZD_BEAT_W]);
      end
      always @* begin
        rot_hi = {AZD_BEAT_W{1'b0}};
        for (k = 0; k < ROT_SEL; k = k + 1)
        rot_hi = rot_hi | ({AZD_BEAT_W{pa_rot_hi_q[ge][k]}} & rot_lo_pair[ROT_SEL*k*AZD_WORD_W+:AZD_BEAT_W]);
      end
      assign pk_path_data[ge] = rot_hi;
    end
  endgenerate

  // word enables of each slot over the 48 buffer positions
  reg [BUF_WORDS-1:0] pk_mask_data[0:1];
  reg [BUF_WORDS-1:0] pk_mask_ctrl[0:1];
  reg [BUF_WORDS-1:0] pk_mask_close[0:1];
  integer s;
  always @* begin
    for (s = 0; s < 2; s = s + 1) begin
      for (i = 0; i < BUF_WORDS; i = i + 1) begin
        pk_mask_data[s][i] = pa_valid_q[s] && (i[POS_W-1:0] >= pa_data_pos_q[s]) && (i[POS_W-1:0] < pa_data_end_q[s]);
        pk_mask_ctrl[s][i] = pa_valid_q[s] && pa_has_ctrl_q[s] && (i[POS_W-1:0] == pa_ctrl_pos_q[s]);
        pk_mask_close[s][i] = pa_valid_q[s] && pa_close_q[s] && (i[POS_W-1:0] == pa_data_end_q[s]);
      end
    end
  end

  // ring of four beat rows: the head row is the output, emitted rows follow it, and the
  // packing buffer is the rest from the base row
  reg [RING_ROWS-1:0] pk_head_q;
  reg [ROW_W-1:0] pk_base_row_q;
  // a control word is stored in the data flops as its placeholder, every other field zero
  reg [AZD_WORD_W-1:0] pk_ring_q[0:RING_WORDS-1];
  reg [RING_WORDS-1:0] pk_ring_ctl_q;
  reg [TAG_W-1:0] pk_ring_tag_q[0:RING_WORDS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_head_q <= HEAD_FIRST;
      pk_base_row_q <= {{(ROW_W - 1) {1'b0}}, 1'b1};
    end else begin
      if (pk_ring_adv) pk_head_q <= {pk_head_q[RING_ROWS-2:0], pk_head_q[RING_ROWS-1]};
      if (pk_emit_q) pk_base_row_q <= pk_base_row_q + 1'b1;
    end
  end

  genvar gr;
  genvar gw;
  generate
    for (gr = 0; gr < RING_ROWS; gr = gr + 1) begin : g_row
      // buffer row of this ring row, three when it holds an emitted beat
      wire [ROW_W-1:0] buf_row = gr[ROW_W-1:0] - pk_base_row_q;
      wire consume = pk_ring_adv && pk_head_q[gr];
      reg [AZD_BEAT_WORDS-1:0] row_data[0:1];
      reg [AZD_BEAT_WORDS-1:0] row_ctrl[0:1];
      reg [AZD_BEAT_WORDS-1:0] row_close[0:1];
      integer k;
      always @* begin
        for (k = 0; k < 2; k = k + 1) begin
          case (buf_row)
            0: begin
              row_data[k]  = pk_mask_data[k][0+:AZD_BEAT_WORDS];
              row_ctrl[k]  = pk_mask_ctrl[k][0+:AZD_BEAT_WORDS];
              row_close[k] = pk_mask_close[k][0+:AZD_BEAT_WORDS];
            end
            1: begin
              row_data[k]  = pk_mask_data[k][AZD_BEAT_WORDS+:AZD_BEAT_WORDS];
              row_ctrl[k]  = pk_mask_ctrl[k][AZD_BEAT_WORDS+:AZD_BEAT_WORDS];
              row_close[k] = pk_mask_close[k][AZD_BEAT_WORDS+:AZD_BEAT_WORDS];
            end
            2: begin
              row_data[k]  = pk_mask_data[k][2*AZD_BEAT_WORDS+:AZD_BEAT_WORDS];
              row_ctrl[k]  = pk_mask_ctrl[k][2*AZD_BEAT_WORDS+:AZD_BEAT_WORDS];
              row_close[k] = pk_mask_close[k][2*AZD_BEAT_WORDS+:AZD_BEAT_WORDS];
            end
            default: begin
              row_data[k]  = {AZD_BEAT_WORDS{1'b0}};
              row_ctrl[k]  = {AZD_BEAT_WORDS{1'b0}};
              row_close[k] = {AZD_BEAT_WORDS{1'b0}};
            end
          endcase
        end
      end

      for (gw = 0; gw < AZD_BEAT_WORDS; gw = gw + 1) begin : g_word
        localparam integer W = gr * AZD_BEAT_WORDS + gw;
        wire load_path0 = (row_data[0][gw] && !pa_path_q[0]) || (row_data[1][gw] && !pa_path_q[1]);
        wire load_path1 = (row_data[0][gw] && pa_path_q[0]) || (row_data[1][gw] && pa_path_q[1]);
        wire load_ctrl = row_close[1][gw] || row_ctrl[1][gw] || row_close[0][gw] || row_ctrl[0][gw] || consume;
        reg [CW_W-1:0] cw_fields;
        reg cw_full;
        always @* begin
          if (row_close[1][gw]) begin
            cw_fields = {AZD_CW_IDLE, pa_close_eopf_q[1], {AZD_CH_W{1'b0}}};
            cw_full   = pa_close_eopf_q[1] != AZD_EOPF_NONE;
          end else if (row_ctrl[1][gw]) begin
            cw_fields = pa_cw_q[1];
            cw_full   = 1'b1;
          end else if (row_close[0][gw]) begin
            cw_fields = {AZD_CW_IDLE, pa_close_eopf_q[0], {AZD_CH_W{1'b0}}};
            cw_full   = pa_close_eopf_q[0] != AZD_EOPF_NONE;
          end else if (row_ctrl[0][gw]) begin
            cw_fields = pa_cw_q[0];
            cw_full   = 1'b1;
          end else begin
            cw_fields = IDLE_CW;
            cw_full   = 1'b0;
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pk_ring_q[W] <= IDLE_WORD;
            pk_ring_ctl_q[W] <= 1'b1;
            pk_ring_tag_q[W] <= TAG_NONE;
          end else if (load_path0 || load_path1) begin
            pk_ring_q[W] <= load_path1 ? pk_path_data[1][gw*AZD_WORD_W+:AZD_WORD_W] :
                pk_path_data[0][gw*AZD_WORD_W+:AZD_WORD_W];
            pk_ring_ctl_q[W] <= 1'b0;
            pk_ring_tag_q[W] <= row_data[1][gw] ? pa_tag_q[1] : pa_tag_q[0];
          end else if (load_ctrl) begin
            pk_ring_q[W] <= ctrl_word(
                cw_fields[CW_W-1-:3], cw_fields[AZD_CH_W+:4], cw_fields[AZD_CH_W-1:0]
            );
            pk_ring_ctl_q[W] <= 1'b1;
            pk_ring_tag_q[W] <= {1'b0, cw_full};
          end
        end
      end
    end
  endgenerate

  // head row of the ring
  reg [AZD_BEAT_W-1:0] pk_head_word;
  reg [AZD_BEAT_WORDS-1:0] pk_head_ctl;
  reg [AZD_BEAT_WORDS*TAG_W-1:0] pk_head_tag;
  integer r;
  always @* begin
    pk_head_word = {AZD_BEAT_W{1'b0}};
    pk_head_ctl  = {AZD_BEAT_WORDS{1'b0}};
    pk_head_tag  = {(AZD_BEAT_WORDS * TAG_W) {1'b0}};
    for (r = 0; r < RING_ROWS; r = r + 1) begin
      for (i = 0; i < AZD_BEAT_WORDS; i = i + 1) begin
        pk_head_word[i*AZD_WORD_W+:AZD_WORD_W] = pk_head_word[i*AZD_WORD_W+:AZD_WORD_W] |
            ({AZD_WORD_W{pk_head_q[r]}} & pk_ring_q[r*AZD_BEAT_WORDS+i]);
        pk_head_ctl[i] = pk_head_ctl[i] | (pk_head_q[r] & pk_ring_ctl_q[r*AZD_BEAT_WORDS+i]);
        pk_head_tag[i*TAG_W+:TAG_W] = pk_head_tag[i*TAG_W+:TAG_W] |
            ({TAG_W{pk_head_q[r]}} & pk_ring_tag_q[r*AZD_BEAT_WORDS+i]);
      end
    end
  end

  // message merge at the output: a message burst goes in front of the first control word of
  // the head row that may open a burst, and the ring holds the row until its rest follows
  // whole beats later, in its own positions, so no word of the row moves within a beat
  reg pk_msg_v_q;
  reg [AZD_DB_W-1:0] pk_msg_q;
  reg pk_msg_xon_q;
  reg [AZD_POS_W-1:0] mm_pos_q;
  reg [POS_W-1:0] mm_gap_q;

  // the message takes whole beats until the word after it is BurstShort past its control word
  wire [POS_W:0] mm_span_sum = {1'b0, pk_burst_short_q} + AZD_BEAT_WORDS[POS_W:0];
  wire [1:0] mm_span = mm_span_sum[POS_W] ? 2'd3 : mm_span_sum[5:4];
  wire mm_last_phase = (mm_phase_q == 2'd0) || (mm_phase_q == mm_span_q);

  // the message and XON state change only when a beat leaves, so the beat shown holds still
  assign pk_mg_ready = ~pk_msg_v_q & pk_adv & mm_last_phase;

  reg [AZD_BEAT_WORDS-1:0] mm_burst;
  reg [AZD_BEAT_WORDS-1:0] mm_elig;
  reg mm_near;
  reg mm_far;
  reg [AZD_POS_W-1:0] mm_pos;
  reg mm_any;
  integer j;
  always @* begin
    for (i = 0; i < AZD_BEAT_WORDS; i = i + 1)
    mm_burst[i] = pk_head_ctl[i] && pk_head_word[i*AZD_WORD_W+CW_BURST_BIT];

    // a burst control word may always open a burst; an idle word only BurstShort after the
    // last one
    for (i = 0; i < AZD_BEAT_WORDS; i = i + 1) begin
      mm_near = 1'b0;
      mm_far  = 1'b0;
      for (j = 0; j < i; j = j + 1) begin
        if (mm_burst[j]) begin
          if ({1'b0, pk_burst_short_q} + j[POS_W:0] >= i[POS_W:0]) mm_near = 1'b1;
          else mm_far = 1'b1;
        end
      end
      mm_elig[i] = pk_head_ctl[i] &&
          (mm_burst[i] || (!mm_near && (mm_far || ({1'b0, mm_gap_q} + i[POS_W:0] >= {1'b0, pk_burst_short_q}))));
    end

    mm_any = 1'b0;
    mm_pos = {AZD_POS_W{1'b0}};
    for (i = AZD_BEAT_WORDS - 1; i >= 0; i = i - 1) begin
      if (mm_elig[i]) begin
        mm_any = 1'b1;
        mm_pos = i[AZD_POS_W-1:0];
      end
    end
  end

  assign mm_insert = (mm_phase_q == 2'd0) && pk_msg_v_q && pk_msg_xon_q && mm_any;
  wire [AZD_POS_W-1:0] mm_pos_cur = (mm_phase_q == 2'd0) ? mm_pos : mm_pos_q;

  // positions of the message burst word, the message and the closing word. The last two
  // carry into the next beat when the burst word is near the end of a beat.
  wire [AZD_BEAT_WORDS-1:0] mm_at = {{(AZD_BEAT_WORDS - 1) {1'b0}}, 1'b1} << mm_pos_cur;
  wire [2*AZD_BEAT_WORDS-1:0] mm_at1 = {{AZD_BEAT_WORDS{1'b0}}, mm_at} << 1;
  wire [2*AZD_BEAT_WORDS-1:0] mm_at2 = {{AZD_BEAT_WORDS{1'b0}}, mm_at} << 2;
  reg [AZD_BEAT_WORDS-1:0] mm_from;
  reg [AZD_BEAT_WORDS-1:0] mm_cw;
  reg [AZD_BEAT_WORDS-1:0] mm_msg;
  reg [AZD_BEAT_WORDS-1:0] mm_close;
  always @* begin
    mm_from[0] = mm_at[0];
    for (i = 1; i < AZD_BEAT_WORDS; i = i + 1) mm_from[i] = mm_from[i-1] | mm_at[i];
    if (mm_phase_q == 2'd0) begin
      mm_cw    = mm_at;
      mm_msg   = mm_at1[AZD_BEAT_WORDS-1:0];
      mm_close = mm_at2[AZD_BEAT_WORDS-1:0];
    end else if (mm_phase_q == 2'd1) begin
      mm_cw    = {AZD_BEAT_WORDS{1'b0}};
      mm_msg   = mm_at1[2*AZD_BEAT_WORDS-1:AZD_BEAT_WORDS];
      mm_close = mm_at2[2*AZD_BEAT_WORDS-1:AZD_BEAT_WORDS];
    end else begin
      mm_cw    = {AZD_BEAT_WORDS{1'b0}};
      mm_msg   = {AZD_BEAT_WORDS{1'b0}};
      mm_close = {AZD_BEAT_WORDS{1'b0}};
    end
  end

  // merged beat
  wire mm_rest = (mm_phase_q != 2'd0) && (mm_phase_q == mm_span_q);
  reg [AZD_BEAT_W-1:0] mm_out_word;
  reg [AZD_BEAT_WORDS-1:0] mm_out_ctl;
  reg [AZD_BEAT_WORDS*TAG_W-1:0] mm_out_tag;
  reg [AZD_WORD_W-1:0] mm_word;
  always @* begin
    for (i = 0; i < AZD_BEAT_WORDS; i = i + 1) begin
      mm_out_word[i*AZD_WORD_W+:AZD_WORD_W] = pk_head_word[i*AZD_WORD_W+:AZD_WORD_W];
      mm_out_ctl[i] = pk_head_ctl[i];
      mm_out_tag[i*TAG_W+:TAG_W] = pk_head_tag[i*TAG_W+:TAG_W];

      // the message opens in place of the row word, taking over what that word closed
      mm_word = ctrl_word(AZD_CW_IDLE, AZD_EOPF_NONE, {AZD_CH_W{1'b0}});
      if (mm_cw[i])
        mm_word = ctrl_word(
          AZD_CW_BURST_SOP, pk_head_word[i*AZD_WORD_W+AZD_CW_EOPF_LO+:4], AZD_CH_MSG[AZD_CH_W-1:0]
        );
      if (mm_close[i]) mm_word = ctrl_word(AZD_CW_IDLE, MSG_EOPF, {AZD_CH_W{1'b0}});
      if (mm_msg[i]) mm_word = pk_msg_q;

      if (mm_rest && mm_from[i]) begin
        // the rest of the held row; its first control word now closes nothing
        if (mm_at[i]) begin
          mm_out_word[i*AZD_WORD_W+AZD_CW_EOPF_LO+:4] = AZD_EOPF_NONE;
          mm_out_tag[i*TAG_W+:TAG_W] = mm_burst[i] ? TAG_FULL : TAG_NONE;
        end
      end else if ((mm_phase_q != 2'd0) || (mm_insert && mm_from[i])) begin
        mm_out_word[i*AZD_WORD_W+:AZD_WORD_W] = mm_word;
        mm_out_ctl[i] = !mm_msg[i];
        mm_out_tag[i*TAG_W+:TAG_W] = mm_msg[i] ? TAG_MSG : ((mm_cw[i] || mm_close[i]) ? TAG_FULL : TAG_NONE);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mm_phase_q <= 2'd0;
      mm_span_q <= 2'd1;
      mm_pos_q <= {AZD_POS_W{1'b0}};
      pk_msg_v_q <= 1'b0;
      pk_msg_q <= {AZD_DB_W{1'b0}};
      pk_msg_xon_q <= 1'b0;
    end else if (pk_adv) begin
      if (mm_insert) begin
        mm_phase_q <= 2'd1;
        mm_span_q  <= mm_span;
        mm_pos_q   <= mm_pos;
      end else if (mm_last_phase) begin
        mm_phase_q <= 2'd0;
      end else begin
        mm_phase_q <= mm_phase_q + 1'b1;
      end
      if (mm_insert) pk_msg_v_q <= 1'b0;
      else if (mg_tx_valid && pk_mg_ready) pk_msg_v_q <= 1'b1;
      if (mg_tx_valid && pk_mg_ready) pk_msg_q <= mg_tx_data;
      pk_msg_xon_q <= fc_xon_msg;
    end
  end

  // words since the last burst control word that left, for idle words that may open a burst
  reg  [POS_W-1:0] mm_gap_d;
  wire [  POS_W:0] mm_gap_sum = {1'b0, mm_gap_q} + {1'b0, BEAT_P};
  always @* begin
    mm_gap_d = mm_gap_sum[POS_W] ? GAP_MAX[POS_W-1:0] : mm_gap_sum[POS_W-1:0];
    for (i = 0; i < AZD_BEAT_WORDS; i = i + 1)
    if (mm_out_ctl[i] && mm_out_word[i*AZD_WORD_W+CW_BURST_BIT])
      mm_gap_d = AZD_BEAT_WORDS[POS_W-1:0] - 1'b1 - i[POS_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mm_gap_q <= GAP_MAX[POS_W-1:0];
    else if (pk_adv) mm_gap_q <= mm_gap_d;
  end

  // packer output
  wire [AZD_BEAT_W-1:0] pk_out_data = mm_out_word;
  wire [AZD_BEAT_WORDS-1:0] pk_out_ctrl = mm_out_ctl;
  wire [AZD_BEAT_WORDS*TAG_W-1:0] pk_out_tag = mm_out_tag;

  // words of one source in a beat, summed as a tree
  function [WORDS_W-1:0] tag_count;
    input [AZD_BEAT_WORDS*TAG_W-1:0] tags;
    input [AZD_BEAT_WORDS-1:0] ctrl;
    input [TAG_W-1:0] tag;
    reg [AZD_BEAT_WORDS*WORDS_W-1:0] sum;
    integer lvl;
    integer k;
    integer n;
    begin
      for (k = 0; k < AZD_BEAT_WORDS; k = k + 1)
      sum[k*WORDS_W+:WORDS_W] = {{(WORDS_W - 1) {1'b0}}, !ctrl[k] && (tags[k*TAG_W+:TAG_W] == tag)};
      n = AZD_BEAT_WORDS;
      for (lvl = 0; lvl < 4; lvl = lvl + 1) begin
        n = n >> 1;
        for (k = 0; k < n; k = k + 1)
        sum[k*WORDS_W+:WORDS_W] = sum[2*k*WORDS_W+:WORDS_W] + sum[(2*k+1)*WORDS_W+:WORDS_W];
      end
      tag_count = sum[WORDS_W-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pk_done_words <= {ENGINES * WORDS_W{1'b0}};
    else
      pk_done_words <= pk_adv ? {tag_count(
          pk_out_tag, pk_out_ctrl, 2'd2
      ), tag_count(
          pk_out_tag, pk_out_ctrl, 2'd1
      )} : {ENGINES * WORDS_W{1'b0}};
  end

  reg pk_out_empty;
  always @* begin
    pk_out_empty = 1'b1;
    for (i = 0; i < AZD_BEAT_WORDS; i = i + 1)
    if (!pk_out_ctrl[i] || (pk_out_tag[i*TAG_W+:TAG_W] != TAG_NONE)) pk_out_empty = 1'b0;
  end

  assign pk_beat_data  = pk_out_data;
  assign pk_beat_ctrl  = pk_out_ctrl;
  assign pk_beat_empty = pk_out_empty;

endmodule
