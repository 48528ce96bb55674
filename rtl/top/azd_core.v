module azd_core (
    clk,
    rst_n,
    phy_tx_data,
    phy_rx_data,
    phy_rx_lock,
    s0_axis_tvalid,
    s0_axis_tready,
    s0_axis_tdata,
    s0_axis_tkeep,
    s0_axis_tlast,
    s0_axis_tdest,
    s0_chan_space,
    s1_axis_tvalid,
    s1_axis_tready,
    s1_axis_tdata,
    s1_axis_tkeep,
    s1_axis_tlast,
    s1_axis_tdest,
    s1_chan_space,
    m0_axis_tvalid,
    m0_axis_tready,
    m0_axis_tdata,
    m0_axis_tkeep,
    m0_axis_tlast,
    m0_axis_tdest,
    m0_axis_tuser,
    m0_chan_ready,
    m1_axis_tvalid,
    m1_axis_tready,
    m1_axis_tdata,
    m1_axis_tkeep,
    m1_axis_tlast,
    m1_axis_tdest,
    m1_axis_tuser,
    m1_chan_ready,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    db_tx_valid,
    db_tx_ready,
    db_tx_data,
    db_rx_valid,
    db_rx_ready,
    db_rx_data,
    ofr_cal_valid,
    ofr_cal,
    ofr_cal_fail,
    oft_cal,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq
);

  parameter integer BUILD = 0;
  parameter integer LANES = 16;

  `include "azd_defs.vh"
  `include "azd_link.vh"
  `include "azd_regmap.vh"
  `include "azd_axi_pkt.vh"

  localparam integer SEGS = 3;
  localparam integer SEGN_W = 5;
  localparam integer POOL_W = 10;
  localparam integer CHR_W = 10;
  localparam integer Q_W = 12;
  localparam integer TMO_W = 16;
  localparam integer PROTO_W = 12;
  localparam integer ENGINES = 2;
  localparam integer NW_W = 5;
  localparam integer REC_W = 12;
  localparam integer D2D = (BUILD == AZD_BUILD_D2D) ? 1 : 0;

  input wire clk;
  input wire rst_n;
  output wire [LANES*AZD_WORD_W-1:0] phy_tx_data;
  input wire [LANES*AZD_WORD_W-1:0] phy_rx_data;
  input wire [LANES-1:0] phy_rx_lock;
  input wire s0_axis_tvalid;
  output wire s0_axis_tready;
  input wire [AZD_AXIS_DATA_W-1:0] s0_axis_tdata;
  input wire [AZD_AXIS_KEEP_W-1:0] s0_axis_tkeep;
  input wire s0_axis_tlast;
  input wire [AZD_TDEST_W-1:0] s0_axis_tdest;
  output wire [AZD_SLICE_CHANNELS-1:0] s0_chan_space;
  input wire s1_axis_tvalid;
  output wire s1_axis_tready;
  input wire [AZD_AXIS_DATA_W-1:0] s1_axis_tdata;
  input wire [AZD_AXIS_KEEP_W-1:0] s1_axis_tkeep;
  input wire s1_axis_tlast;
  input wire [AZD_TDEST_W-1:0] s1_axis_tdest;
  output wire [AZD_SLICE_CHANNELS-1:0] s1_chan_space;
  output wire m0_axis_tvalid;
  input wire m0_axis_tready;
  output wire [AZD_AXIS_DATA_W-1:0] m0_axis_tdata;
  output wire [AZD_AXIS_KEEP_W-1:0] m0_axis_tkeep;
  output wire m0_axis_tlast;
  output wire [AZD_TDEST_W-1:0] m0_axis_tdest;
  output wire m0_axis_tuser;
  input wire [AZD_SLICE_CHANNELS-1:0] m0_chan_ready;
  output wire m1_axis_tvalid;
  input wire m1_axis_tready;
  output wire [AZD_AXIS_DATA_W-1:0] m1_axis_tdata;
  output wire [AZD_AXIS_KEEP_W-1:0] m1_axis_tkeep;
  output wire m1_axis_tlast;
  output wire [AZD_TDEST_W-1:0] m1_axis_tdest;
  output wire m1_axis_tuser;
  input wire [AZD_SLICE_CHANNELS-1:0] m1_chan_ready;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [AZD_AXI_ID_W-1:0] s_axi_awid;
  input wire [AZD_AXI_ADDR_W-1:0] s_axi_awaddr;
  input wire [AZD_AXI_LEN_W-1:0] s_axi_awlen;
  input wire [2:0] s_axi_awsize;
  input wire [1:0] s_axi_awburst;
  input wire s_axi_awlock;
  input wire [3:0] s_axi_awcache;
  input wire [2:0] s_axi_awprot;
  input wire [3:0] s_axi_awqos;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [AZD_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [AZD_AXI_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  output wire [AZD_AXI_ID_W-1:0] s_axi_bid;
  output wire [1:0] s_axi_bresp;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  input wire [AZD_AXI_ID_W-1:0] s_axi_arid;
  input wire [AZD_AXI_ADDR_W-1:0] s_axi_araddr;
  input wire [AZD_AXI_LEN_W-1:0] s_axi_arlen;
  input wire [2:0] s_axi_arsize;
  input wire [1:0] s_axi_arburst;
  input wire s_axi_arlock;
  input wire [3:0] s_axi_arcache;
  input wire [2:0] s_axi_arprot;
  input wire [3:0] s_axi_arqos;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  output wire [AZD_AXI_ID_W-1:0] s_axi_rid;
  output wire [AZD_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [AZD_AXI_ID_W-1:0] m_axi_awid;
  output wire [AZD_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [AZD_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire [3:0] m_axi_awqos;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [AZD_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [AZD_AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [AZD_AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [AZD_AXI_ID_W-1:0] m_axi_arid;
  output wire [AZD_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [AZD_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire [3:0] m_axi_arqos;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [AZD_AXI_ID_W-1:0] m_axi_rid;
  input wire [AZD_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire db_tx_valid;
  output wire db_tx_ready;
  input wire [AZD_DB_W-1:0] db_tx_data;
  output wire db_rx_valid;
  input wire db_rx_ready;
  output wire [AZD_DB_W-1:0] db_rx_data;
  input wire ofr_cal_valid;
  input wire [AZD_OOB_CAL_ENTRIES-1:0] ofr_cal;
  input wire ofr_cal_fail;
  output wire [AZD_OOB_CAL_ENTRIES-1:0] oft_cal;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AZD_APB_ADDR_W-1:0] paddr;
  input wire [AZD_APB_DATA_W-1:0] pwdata;
  output wire [AZD_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // reset
  wire core_rst_n;

  azd_reset_sync u_reset_sync (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(core_rst_n)
  );

  // configuration
  wire reg_link_en;
  wire reg_retrain;
  wire reg_burst_min_en;
  wire [AZD_BURST_FIELD_W-1:0] reg_burst_max;
  wire [AZD_BURST_FIELD_W-1:0] reg_burst_short;
  wire [AZD_BURST_FIELD_W-1:0] reg_burst_min;
  wire [AZD_MF_LEN_W-1:0] reg_mf_len;
  wire [AZD_SEQ_W-1:0] reg_unack_limit;
  wire [TMO_W-1:0] reg_retry_timeout;
  wire [TMO_W-1:0] reg_ack_timeout;
  wire [POOL_W-1:0] reg_pool_xoff;
  wire [POOL_W-1:0] reg_pool_xon;
  wire [CHR_W-1:0] reg_share_limit;
  wire [PROTO_W-1:0] reg_proto_xoff;
  wire [PROTO_W-1:0] reg_proto_xon;
  wire [TMO_W-1:0] reg_cal_timeout;
  wire [AZD_CHANNELS*Q_W-1:0] reg_quantum;

  // lane transmit
  // every lane runs the same pacing, so lane 0 stands for all; the disparity is watched by checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] ltx_take_nxt_all;
  wire [LANES-1:0] ltx_mf_start_nxt_all;
  wire [LANES*AZD_DISP_W-1:0] ltx_disparity;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ltx_take_nxt = ltx_take_nxt_all[0];
  wire ltx_mf_start_nxt = ltx_mf_start_nxt_all[0];
  wire map_tx_adv;
  wire [LANES*AZD_WORD_W-1:0] map_lane_word;
  wire [LANES-1:0] map_lane_ctrl;

  // lane receive
  wire [LANES-1:0] lrx_valid;
  wire [LANES*AZD_WORD_W-1:0] lrx_word;
  wire [LANES-1:0] lrx_ctrl;
  wire [LANES-1:0] lrx_bad;
  wire [LANES-1:0] lrx_sync;
  wire [LANES-1:0] lrx_blk_lock;
  wire [LANES-1:0] lrx_mf_lock;
  wire [LANES-1:0] lrx_scr_bad;
  wire [LANES-1:0] lrx_diag_valid;
  wire [LANES*AZD_DIAG_FIELDS_W-1:0] lrx_diag_fields;
  wire [LANES-1:0] lrx_ev_blk_loss;
  wire [LANES-1:0] lrx_ev_mf_loss;
  wire [LANES-1:0] lrx_ev_scr_bad;
  wire [LANES-1:0] lrx_ev_crc32;
  wire [LANES-1:0] lrx_ev_skip;
  wire [LANES-1:0] lrx_ev_phy_loss;
  wire [LANES-1:0] lrx_ev_framing;

  // link manager
  wire lm_link_up;
  wire lm_tx_map8;
  wire [LANES-1:0] lm_tx_lanes;
  wire lm_rx_map8;
  wire [LANES-1:0] lm_rx_lanes;
  wire lm_dsk_en;
  wire [AZD_DIAG_FIELDS_W-1:0] lm_diag_fields;
  wire lm_retry_freeze;
  wire lm_peer_reset;
  wire [1:0] lm_link_state;
  wire [1:0] lm_peer_state;
  wire lm_link_fail;
  wire [AZD_EPOCH_W-1:0] lm_epoch;
  wire [AZD_EPOCH_W-1:0] lm_peer_epoch;
  wire [LANES-1:0] lm_rx_health;
  wire [LANES-1:0] lm_peer_health;
  wire lm_ev_link_up;
  wire lm_ev_link_down;
  wire lm_ev_degrade;
  wire lm_ev_retrain;
  wire lm_ev_link_fail;
  wire lm_ev_align_loss;

  wire lm_relock;

  // deskew
  wire dsk_valid;
  wire [AZD_BEAT_W-1:0] dsk_data;
  wire [AZD_BEAT_WORDS-1:0] dsk_ctrl;
  wire [AZD_BEAT_WORDS-1:0] dsk_bad;
  wire dsk_aligned;
  wire dsk_ev_align_loss;

  // transmit front end
  wire [AZD_SLICE_CHANNELS*REC_W-1:0] txq0_rec_bytes;
  wire [AZD_SLICE_CHANNELS-1:0] txq0_rec_end;
  wire [AZD_SLICE_CHANNELS-1:0] txq0_rec_sop;
  wire [AZD_SLICE_CHANNELS*REC_W-1:0] txq0_rec2_bytes;
  wire [AZD_SLICE_CHANNELS-1:0] txq0_rec2_end;
  wire [AZD_SLICE_CHANNELS*REC_W-1:0] txq1_rec_bytes;
  wire [AZD_SLICE_CHANNELS-1:0] txq1_rec_end;
  wire [AZD_SLICE_CHANNELS-1:0] txq1_rec_sop;
  wire [AZD_SLICE_CHANNELS*REC_W-1:0] txq1_rec2_bytes;
  wire [AZD_SLICE_CHANNELS-1:0] txq1_rec2_end;
  wire sch0_take_valid;
  wire [AZD_TDEST_W-1:0] sch0_take_chan;
  wire [REC_W-1:0] sch0_take_bytes;
  wire sch0_take_last;
  wire sch1_take_valid;
  wire [AZD_TDEST_W-1:0] sch1_take_chan;
  wire [REC_W-1:0] sch1_take_bytes;
  wire sch1_take_last;
  wire sch0_rd_valid;
  wire [AZD_TDEST_W-1:0] sch0_rd_chan;
  wire [NW_W-1:0] sch0_rd_words;
  wire sch1_rd_valid;
  wire [AZD_TDEST_W-1:0] sch1_rd_chan;
  wire [NW_W-1:0] sch1_rd_words;
  // the scheduler knows its own read timing; the queue's read valid serves the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire txq0_rd_valid;
  wire [AZD_BEAT_W-1:0] txq0_rd_data;
  wire [AZD_POS_W-1:0] txq0_rd_start;
  wire txq1_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AZD_BEAT_W-1:0] txq1_rd_data;
  wire [AZD_POS_W-1:0] txq1_rd_start;
  wire [ENGINES-1:0] sch_ck_valid;
  wire [ENGINES*AZD_BEAT_W-1:0] sch_ck_data;
  wire [ENGINES*AZD_POS_W-1:0] sch_ck_start;
  wire [ENGINES*NW_W-1:0] sch_ck_words;
  wire [ENGINES-1:0] sch_ck_sop;
  wire [ENGINES-1:0] sch_ck_last;
  wire [ENGINES-1:0] sch_ck_eop;
  wire [ENGINES*3-1:0] sch_ck_eopb;
  wire [ENGINES*AZD_CH_W-1:0] sch_ck_chan;
  wire [ENGINES*2-1:0] pk_ck_pop;
  wire [ENGINES*NW_W-1:0] pk_done_words;
  wire pk_mg_ready;
  // retry numbers empty beats as well
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AZD_BEAT_W-1:0] pk_beat_data;
  wire [AZD_BEAT_WORDS-1:0] pk_beat_ctrl;
  wire pk_beat_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  // retry and stamp
  wire rt_pk_hold;
  wire [AZD_BEAT_W-1:0] rt_beat_data;
  wire [AZD_BEAT_WORDS-1:0] rt_beat_ctrl;
  wire rt_beat_link;
  wire [AZD_SEQ_W-1:0] rt_beat_seq;
  wire [AZD_SEQ_W-1:0] rr_ack_seq;
  wire rt_retrain_req;
  wire [3:0] rt_attempts;
  wire rt_ev_replay;
  wire rt_ev_ack_timeout;
  wire rr_ev_seq_gap;
  wire [AZD_HDR_GEN_W-1:0] rq_gen;
  wire [AZD_HDR_GEN_W-1:0] rr_far_gen;
  wire rr_fence_pend;
  wire cpl_quiet;
  wire [AZD_BEAT_W-1:0] st_beat_data;
  wire [AZD_BEAT_WORDS-1:0] st_beat_ctrl;

  // receive parse, retry and commit
  wire pc_valid;
  wire [AZD_BEAT_W-1:0] pc_data;
  wire [AZD_BEAT_WORDS-1:0] pc_ctrl;
  wire [AZD_BEAT_WORDS-1:0] pc_good;
  wire [AZD_BEAT_WORDS-1:0] pc_bad;
  wire pc_link;
  wire [3:0] pc_link_type;
  wire [AZD_SEQ_W-1:0] pc_link_seq;
  wire [AZD_SEQ_W-1:0] pc_link_id;
  wire pc_seq_valid;
  wire [AZD_SEQ_W-1:0] pc_seq;
  wire pc_ack_valid;
  wire [AZD_SEQ_W-1:0] pc_ack;
  wire pc_fold_valid;
  wire [AZD_SEQ_W-1:0] pc_fold;
  wire pc_fold_split;
  wire pc_ev_crc24;
  wire pc_ev_unknown;
  wire rr_valid;
  wire [AZD_BEAT_W-1:0] rr_data;
  wire [AZD_BEAT_WORDS-1:0] rr_ctrl;
  wire [AZD_BEAT_WORDS-1:0] rr_good;
  wire [AZD_BEAT_WORDS-1:0] rr_bad;
  wire [AZD_SEQ_W-1:0] rr_seq;
  wire [AZD_POS_W-1:0] rr_first;
  wire rr_resume;
  wire rr_abort;
  wire [AZD_SEQ_W-1:0] cm_commit_seq;
  wire [AZD_POS_W-1:0] cm_commit_pos;
  wire cm_rollback;
  wire cm_guard;
  wire cm_ev_place;

  // commit bus and reassembly
  wire cw_valid;
  wire [AZD_BEAT_W-1:0] cw_data;
  wire [SEGS-1:0] cw_seg_v;
  wire [SEGS*AZD_CH_W-1:0] cw_seg_ch;
  wire [SEGS*AZD_POS_W-1:0] cw_seg_lo;
  wire [SEGS*SEGN_W-1:0] cw_seg_n;
  wire [SEGS-1:0] cw_seg_first;
  wire [SEGS-1:0] cw_seg_sop;
  wire [SEGS-1:0] cw_seg_last;
  wire [SEGS-1:0] cw_seg_eop;
  wire [SEGS*3-1:0] cw_seg_bytes;
  wire [SEGS-1:0] cw_seg_err;
  wire cw_abort;
  wire [AZD_SLICES-1:0] rs_room;
  wire [AZD_SLICES*POOL_W-1:0] rs_pool_used;
  wire [AZD_SLICES*AZD_SLICE_CHANNELS*CHR_W-1:0] rs_ch_rows;
  wire [AZD_SLICES-1:0] rs_ev_rx_pkt;
  wire [AZD_SLICES-1:0] rs_ev_err_pkt;

  // protocol units
  localparam integer PB_W = 14;
  localparam integer RSP_ROWS = 192;
  wire [REC_W-1:0] axq_rec_bytes;
  wire axq_rec_end;
  wire axq_rec_sop;
  wire sch_axq_take_valid;
  wire [REC_W-1:0] sch_axq_take_bytes;
  wire sch_axq_take_last;
  wire sch_axq_rd_valid;
  wire [NW_W-1:0] sch_axq_rd_words;
  wire [AZD_BEAT_W-1:0] axq_rd_data;
  wire [REC_W-1:0] axc_rec_bytes;
  wire axc_rec_end;
  wire axc_rec_sop;
  wire sch_axc_take_valid;
  wire [REC_W-1:0] sch_axc_take_bytes;
  wire sch_axc_take_last;
  wire sch_axc_rd_valid;
  wire [NW_W-1:0] sch_axc_rd_words;
  wire [AZD_BEAT_W-1:0] axc_rd_data;
  wire mg_tx_valid;
  wire [AZD_DB_W-1:0] mg_tx_data;
  wire [1:0] pb_room;
  wire [PB_W-1:0] cpl_req_words;
  wire [PB_W-1:0] msg_rx_words;

  // flow control
  wire [AZD_CAL_ENTRIES-1:0] fc_tx_cal;
  wire [AZD_CHANNELS-1:0] fc_xon;
  wire fc_ev_cal_timeout;

  // counters and interrupts
  localparam integer INC_W = AZD_CNT_INC_W;
  wire [AZD_COUNTERS*INC_W-1:0] cnt_inc;
  wire [AZD_INT_SOURCES-1:0] int_ev;

  // registers
  azd_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk(clk),
      .rst_n(core_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .reg_link_en(reg_link_en),
      .reg_retrain(reg_retrain),
      .reg_burst_min_en(reg_burst_min_en),
      .reg_burst_max(reg_burst_max),
      .reg_burst_short(reg_burst_short),
      .reg_burst_min(reg_burst_min),
      .reg_mf_len(reg_mf_len),
      .reg_unack_limit(reg_unack_limit),
      .reg_retry_timeout(reg_retry_timeout),
      .reg_ack_timeout(reg_ack_timeout),
      .reg_pool_xoff(reg_pool_xoff),
      .reg_pool_xon(reg_pool_xon),
      .reg_share_limit(reg_share_limit),
      .reg_proto_xoff(reg_proto_xoff),
      .reg_proto_xon(reg_proto_xon),
      .reg_cal_timeout(reg_cal_timeout),
      .reg_quantum(reg_quantum),
      .lm_link_state(lm_link_state),
      .lm_peer_state(lm_peer_state),
      .lm_link_fail(lm_link_fail),
      .lm_tx_map8(lm_tx_map8),
      .lm_rx_map8(lm_rx_map8),
      .lm_epoch(lm_epoch),
      .lm_peer_epoch(lm_peer_epoch),
      .rt_attempts(rt_attempts),
      .lm_lane_health(lane_pad(lm_rx_health)),
      .lm_peer_health(lane_pad(lm_peer_health)),
      .lrx_blk_lock(lane_pad(lrx_blk_lock)),
      .lrx_mf_lock(lane_pad(lrx_mf_lock)),
      .rs_pool_used(rs_pool_used),
      .fc_xon(fc_xon),
      .cnt_inc(cnt_inc),
      .int_ev(int_ev)
  );

  function automatic [AZD_LANES_MAX-1:0] lane_pad;
    input [LANES-1:0] lanes;
    begin
      lane_pad = {AZD_LANES_MAX{1'b0}};
      lane_pad[LANES-1:0] = lanes;
    end
  endfunction

  function automatic [INC_W-1:0] one_event;
    input event_bit;
    begin
      one_event = {{INC_W - 1{1'b0}}, event_bit};
    end
  endfunction

  function automatic [INC_W-1:0] two_events;
    input first_bit;
    input second_bit;
    begin
      two_events = one_event(first_bit) + one_event(second_bit);
    end
  endfunction

  // blocks with bad framing on every lane, summed as a tree
  function automatic [INC_W-1:0] lane_sum;
    input [AZD_LANES_MAX-1:0] bits;
    reg [AZD_LANES_MAX*INC_W-1:0] part;
    integer width;
    integer k;
    begin
      for (k = 0; k < AZD_LANES_MAX; k = k + 1) part[k*INC_W+:INC_W] = one_event(bits[k]);
      for (width = AZD_LANES_MAX >> 1; width > 0; width = width >> 1) begin
        for (k = 0; k < width; k = k + 1)
        part[k*INC_W+:INC_W] = part[2*k*INC_W+:INC_W] + part[(2*k+1)*INC_W+:INC_W];
      end
      lane_sum = part[INC_W-1:0];
    end
  endfunction

  // the lane sum is registered so that it does not sit in front of the counter adder
  reg [INC_W-1:0] cnt_framing_q;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) cnt_framing_q <= {INC_W{1'b0}};
    else cnt_framing_q <= lane_sum(lane_pad(lrx_ev_framing));
  end

  // counter increments; other per-lane events count once per cycle
  assign cnt_inc[AZD_CNT_CRC24*INC_W+:INC_W] = one_event(pc_ev_crc24);
  assign cnt_inc[AZD_CNT_FRAMING*INC_W+:INC_W] = cnt_framing_q;
  assign cnt_inc[AZD_CNT_UNKNOWN*INC_W+:INC_W] = two_events(pc_ev_unknown, cm_ev_place);
  assign cnt_inc[AZD_CNT_SEQ_GAP*INC_W+:INC_W] = one_event(rr_ev_seq_gap);
  assign cnt_inc[AZD_CNT_REPLAY*INC_W+:INC_W] = one_event(rt_ev_replay);
  assign cnt_inc[AZD_CNT_ACK_TIMEOUT*INC_W+:INC_W] = one_event(rt_ev_ack_timeout);
  assign cnt_inc[AZD_CNT_RETRAIN*INC_W+:INC_W] = one_event(lm_ev_retrain);
  assign cnt_inc[AZD_CNT_POOL_GUARD*INC_W+:INC_W] = one_event(cm_guard);
  assign cnt_inc[AZD_CNT_BLOCK_LOCK_LOSS*INC_W+:INC_W] = one_event(|lrx_ev_blk_loss);
  assign cnt_inc[AZD_CNT_MF_LOCK_LOSS*INC_W+:INC_W] = one_event(|lrx_ev_mf_loss);
  assign cnt_inc[AZD_CNT_SCRAM_BAD*INC_W+:INC_W] = one_event(|lrx_ev_scr_bad);
  assign cnt_inc[AZD_CNT_CRC32*INC_W+:INC_W] = one_event(|lrx_ev_crc32);
  assign cnt_inc[AZD_CNT_ALIGN_LOSS*INC_W+:INC_W] = one_event(lm_ev_align_loss);
  assign cnt_inc[AZD_CNT_PHY_LOCK_LOSS*INC_W+:INC_W] = one_event(|lrx_ev_phy_loss);
  assign cnt_inc[AZD_CNT_CAL_TIMEOUT*INC_W+:INC_W] = one_event(fc_ev_cal_timeout);
  assign cnt_inc[AZD_CNT_PEER_RESET*INC_W+:INC_W] = one_event(lm_peer_reset);
  assign cnt_inc[AZD_CNT_DEGRADE*INC_W+:INC_W] = one_event(lm_ev_degrade);
  assign cnt_inc[AZD_CNT_OOB_CRC4*INC_W+:INC_W] = one_event((D2D == 0) && ofr_cal_fail);
  assign cnt_inc[AZD_CNT_SKIP_DROP*INC_W+:INC_W] = one_event(|lrx_ev_skip);

  // packets, one count per port and direction
  assign cnt_inc[AZD_CNT_RX_PKTS*INC_W+:INC_W] = two_events(rs_ev_rx_pkt[0], rs_ev_rx_pkt[1]);
  assign cnt_inc[AZD_CNT_TX_PKTS*INC_W+:INC_W] = two_events(
      s0_axis_tvalid & s0_axis_tready & s0_axis_tlast,
      s1_axis_tvalid & s1_axis_tready & s1_axis_tlast
  );
  assign cnt_inc[AZD_CNT_ERR_PKTS*INC_W+:INC_W] = two_events(rs_ev_err_pkt[0], rs_ev_err_pkt[1]);

  assign int_ev[AZD_INT_LINK_DOWN] = lm_ev_link_down;
  assign int_ev[AZD_INT_LINK_UP] = lm_ev_link_up;
  assign int_ev[AZD_INT_DEGRADE] = lm_ev_degrade;
  assign int_ev[AZD_INT_RETRAIN] = lm_ev_retrain;
  assign int_ev[AZD_INT_PEER_RESET] = lm_peer_reset;
  assign int_ev[AZD_INT_LINK_FAIL] = lm_ev_link_fail;
  assign int_ev[AZD_INT_COUNTER] = |cnt_inc[AZD_CNT_RX_PKTS*INC_W-1:0];

  // link manager
  azd_link_mgr #(
      .BUILD(BUILD),
      .LANES(LANES)
  ) u_link_mgr (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_link_en(reg_link_en),
      .reg_retrain(reg_retrain),
      .rt_retrain_req(rt_retrain_req),
      .phy_rx_lock(phy_rx_lock),
      .lrx_blk_lock(lrx_blk_lock),
      .lrx_mf_lock(lrx_mf_lock),
      .lrx_scr_bad(lrx_scr_bad),
      .lrx_diag_valid(lrx_diag_valid),
      .lrx_diag_fields(lrx_diag_fields),
      .ltx_take_nxt(ltx_take_nxt),
      .ltx_mf_start_nxt(ltx_mf_start_nxt),
      .dsk_aligned(dsk_aligned),
      .dsk_ev_align_loss(dsk_ev_align_loss),
      .lm_link_up(lm_link_up),
      .lm_tx_map8(lm_tx_map8),
      .lm_tx_lanes(lm_tx_lanes),
      .lm_rx_map8(lm_rx_map8),
      .lm_rx_lanes(lm_rx_lanes),
      .lm_dsk_en(lm_dsk_en),
      .lm_diag_fields(lm_diag_fields),
      .lm_retry_freeze(lm_retry_freeze),
      .lm_peer_reset(lm_peer_reset),
      .lm_relock(lm_relock),
      .lm_peer_state(lm_peer_state),
      .lm_link_fail(lm_link_fail),
      .lm_epoch(lm_epoch),
      .lm_peer_epoch(lm_peer_epoch),
      .lm_link_state(lm_link_state),
      .lm_rx_health(lm_rx_health),
      .lm_peer_health(lm_peer_health),
      .lm_ev_link_up(lm_ev_link_up),
      .lm_ev_link_down(lm_ev_link_down),
      .lm_ev_degrade(lm_ev_degrade),
      .lm_ev_retrain(lm_ev_retrain),
      .lm_ev_link_fail(lm_ev_link_fail),
      .lm_ev_align_loss(lm_ev_align_loss)
  );

  // lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      azd_lane_tx #(
          .LANE(lane)
      ) u_lane_tx (
          .clk(clk),
          .rst_n(core_rst_n),
          .reg_mf_len(reg_mf_len),
          .lm_diag_fields(lm_diag_fields),
          .map_lane_word(map_lane_word[lane*AZD_WORD_W+:AZD_WORD_W]),
          .map_lane_ctrl(map_lane_ctrl[lane]),
          .ltx_take_nxt(ltx_take_nxt_all[lane]),
          .ltx_mf_start_nxt(ltx_mf_start_nxt_all[lane]),
          .ltx_disparity(ltx_disparity[lane*AZD_DISP_W+:AZD_DISP_W]),
          .phy_tx_data(phy_tx_data[lane*AZD_WORD_W+:AZD_WORD_W])
      );

      azd_lane_rx #(
          .LANE(lane)
      ) u_lane_rx (
          .clk(clk),
          .rst_n(core_rst_n),
          .reg_mf_len(reg_mf_len),
          .phy_rx_data(phy_rx_data[lane*AZD_WORD_W+:AZD_WORD_W]),
          .phy_rx_lock(phy_rx_lock[lane]),
          .lm_relock(lm_relock),
          .lrx_valid(lrx_valid[lane]),
          .lrx_word(lrx_word[lane*AZD_WORD_W+:AZD_WORD_W]),
          .lrx_ctrl(lrx_ctrl[lane]),
          .lrx_bad(lrx_bad[lane]),
          .lrx_sync(lrx_sync[lane]),
          .lrx_blk_lock(lrx_blk_lock[lane]),
          .lrx_mf_lock(lrx_mf_lock[lane]),
          .lrx_scr_bad(lrx_scr_bad[lane]),
          .lrx_diag_valid(lrx_diag_valid[lane]),
          .lrx_diag_fields(lrx_diag_fields[lane*AZD_DIAG_FIELDS_W+:AZD_DIAG_FIELDS_W]),
          .lrx_ev_blk_loss(lrx_ev_blk_loss[lane]),
          .lrx_ev_mf_loss(lrx_ev_mf_loss[lane]),
          .lrx_ev_scr_bad(lrx_ev_scr_bad[lane]),
          .lrx_ev_crc32(lrx_ev_crc32[lane]),
          .lrx_ev_skip(lrx_ev_skip[lane]),
          .lrx_ev_phy_loss(lrx_ev_phy_loss[lane]),
          .lrx_ev_framing(lrx_ev_framing[lane])
      );
    end
  endgenerate

  azd_lane_map_tx #(
      .LANES(LANES)
  ) u_lane_map_tx (
      .clk(clk),
      .rst_n(core_rst_n),
      .st_beat_data(st_beat_data),
      .st_beat_ctrl(st_beat_ctrl),
      .ltx_take_nxt(ltx_take_nxt),
      .ltx_mf_start_nxt(ltx_mf_start_nxt),
      .lm_tx_map8(lm_tx_map8),
      .lm_tx_lanes(lm_tx_lanes),
      .map_tx_adv(map_tx_adv),
      .map_lane_word(map_lane_word),
      .map_lane_ctrl(map_lane_ctrl)
  );

  azd_deskew #(
      .LANES(LANES)
  ) u_deskew (
      .clk(clk),
      .rst_n(core_rst_n),
      .lrx_valid(lrx_valid),
      .lrx_word(lrx_word),
      .lrx_ctrl(lrx_ctrl),
      .lrx_bad(lrx_bad),
      .lrx_sync(lrx_sync),
      .lm_rx_map8(lm_rx_map8),
      .lm_rx_lanes(lm_rx_lanes),
      .lm_dsk_en(lm_dsk_en),
      .dsk_valid(dsk_valid),
      .dsk_data(dsk_data),
      .dsk_ctrl(dsk_ctrl),
      .dsk_bad(dsk_bad),
      .dsk_aligned(dsk_aligned),
      .dsk_ev_align_loss(dsk_ev_align_loss)
  );

  // transmit front end
  azd_tx_queue #(
      .SLICE(0)
  ) u_tx_queue0 (
      .clk(clk),
      .rst_n(core_rst_n),
      .s_axis_tvalid(s0_axis_tvalid),
      .s_axis_tready(s0_axis_tready),
      .s_axis_tdata(s0_axis_tdata),
      .s_axis_tkeep(s0_axis_tkeep),
      .s_axis_tlast(s0_axis_tlast),
      .s_axis_tdest(s0_axis_tdest),
      .txq_chan_space(s0_chan_space),
      .txq_rec_bytes(txq0_rec_bytes),
      .txq_rec_end(txq0_rec_end),
      .txq_rec_sop(txq0_rec_sop),
      .txq_rec2_bytes(txq0_rec2_bytes),
      .txq_rec2_end(txq0_rec2_end),
      .sch_take_valid(sch0_take_valid),
      .sch_take_chan(sch0_take_chan),
      .sch_take_bytes(sch0_take_bytes),
      .sch_take_last(sch0_take_last),
      .sch_rd_valid(sch0_rd_valid),
      .sch_rd_chan(sch0_rd_chan),
      .sch_rd_words(sch0_rd_words),
      .txq_rd_valid(txq0_rd_valid),
      .txq_rd_data(txq0_rd_data),
      .txq_rd_start(txq0_rd_start)
  );

  azd_tx_queue #(
      .SLICE(1)
  ) u_tx_queue1 (
      .clk(clk),
      .rst_n(core_rst_n),
      .s_axis_tvalid(s1_axis_tvalid),
      .s_axis_tready(s1_axis_tready),
      .s_axis_tdata(s1_axis_tdata),
      .s_axis_tkeep(s1_axis_tkeep),
      .s_axis_tlast(s1_axis_tlast),
      .s_axis_tdest(s1_axis_tdest),
      .txq_chan_space(s1_chan_space),
      .txq_rec_bytes(txq1_rec_bytes),
      .txq_rec_end(txq1_rec_end),
      .txq_rec_sop(txq1_rec_sop),
      .txq_rec2_bytes(txq1_rec2_bytes),
      .txq_rec2_end(txq1_rec2_end),
      .sch_take_valid(sch1_take_valid),
      .sch_take_chan(sch1_take_chan),
      .sch_take_bytes(sch1_take_bytes),
      .sch_take_last(sch1_take_last),
      .sch_rd_valid(sch1_rd_valid),
      .sch_rd_chan(sch1_rd_chan),
      .sch_rd_words(sch1_rd_words),
      .txq_rd_valid(txq1_rd_valid),
      .txq_rd_data(txq1_rd_data),
      .txq_rd_start(txq1_rd_start)
  );

  azd_tx_sched u_tx_sched (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_burst_max(reg_burst_max),
      .reg_burst_min(reg_burst_min),
      .reg_burst_min_en(reg_burst_min_en),
      .reg_quantum(reg_quantum),
      .fc_xon(fc_xon),
      .txq0_rec_bytes(txq0_rec_bytes),
      .txq0_rec_end(txq0_rec_end),
      .txq0_rec_sop(txq0_rec_sop),
      .txq0_rec2_bytes(txq0_rec2_bytes),
      .txq0_rec2_end(txq0_rec2_end),
      .txq1_rec_bytes(txq1_rec_bytes),
      .txq1_rec_end(txq1_rec_end),
      .txq1_rec_sop(txq1_rec_sop),
      .txq1_rec2_bytes(txq1_rec2_bytes),
      .txq1_rec2_end(txq1_rec2_end),
      .sch0_take_valid(sch0_take_valid),
      .sch0_take_chan(sch0_take_chan),
      .sch0_take_bytes(sch0_take_bytes),
      .sch0_take_last(sch0_take_last),
      .sch1_take_valid(sch1_take_valid),
      .sch1_take_chan(sch1_take_chan),
      .sch1_take_bytes(sch1_take_bytes),
      .sch1_take_last(sch1_take_last),
      .sch0_rd_valid(sch0_rd_valid),
      .sch0_rd_chan(sch0_rd_chan),
      .sch0_rd_words(sch0_rd_words),
      .sch1_rd_valid(sch1_rd_valid),
      .sch1_rd_chan(sch1_rd_chan),
      .sch1_rd_words(sch1_rd_words),
      .txq0_rd_data(txq0_rd_data),
      .txq0_rd_start(txq0_rd_start),
      .txq1_rd_data(txq1_rd_data),
      .txq1_rd_start(txq1_rd_start),
      .axq_rec_bytes(axq_rec_bytes),
      .axq_rec_end(axq_rec_end),
      .axq_rec_sop(axq_rec_sop),
      .sch_axq_take_valid(sch_axq_take_valid),
      .sch_axq_take_bytes(sch_axq_take_bytes),
      .sch_axq_take_last(sch_axq_take_last),
      .sch_axq_rd_valid(sch_axq_rd_valid),
      .sch_axq_rd_words(sch_axq_rd_words),
      .axq_rd_data(axq_rd_data),
      .axc_rec_bytes(axc_rec_bytes),
      .axc_rec_end(axc_rec_end),
      .axc_rec_sop(axc_rec_sop),
      .sch_axc_take_valid(sch_axc_take_valid),
      .sch_axc_take_bytes(sch_axc_take_bytes),
      .sch_axc_take_last(sch_axc_take_last),
      .sch_axc_rd_valid(sch_axc_rd_valid),
      .sch_axc_rd_words(sch_axc_rd_words),
      .axc_rd_data(axc_rd_data),
      .sch_ck_valid(sch_ck_valid),
      .sch_ck_data(sch_ck_data),
      .sch_ck_start(sch_ck_start),
      .sch_ck_words(sch_ck_words),
      .sch_ck_sop(sch_ck_sop),
      .sch_ck_last(sch_ck_last),
      .sch_ck_eop(sch_ck_eop),
      .sch_ck_eopb(sch_ck_eopb),
      .sch_ck_chan(sch_ck_chan),
      .pk_ck_pop(pk_ck_pop),
      .pk_done_words(pk_done_words)
  );

  azd_burst_pack u_burst_pack (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_burst_short(reg_burst_short),
      .fc_xon_msg(fc_xon[AZD_CH_MSG]),
      .sch_ck_valid(sch_ck_valid),
      .sch_ck_data(sch_ck_data),
      .sch_ck_start(sch_ck_start),
      .sch_ck_words(sch_ck_words),
      .sch_ck_sop(sch_ck_sop),
      .sch_ck_last(sch_ck_last),
      .sch_ck_eop(sch_ck_eop),
      .sch_ck_eopb(sch_ck_eopb),
      .sch_ck_chan(sch_ck_chan),
      .pk_ck_pop(pk_ck_pop),
      .pk_done_words(pk_done_words),
      .mg_tx_valid(mg_tx_valid),
      .mg_tx_data(mg_tx_data),
      .pk_mg_ready(pk_mg_ready),
      .map_tx_adv(map_tx_adv),
      .rt_pk_hold(rt_pk_hold),
      .pk_beat_data(pk_beat_data),
      .pk_beat_ctrl(pk_beat_ctrl),
      .pk_beat_empty(pk_beat_empty)
  );

  // retry
  generate
    if (D2D != 0) begin : g_retry
      wire rr_req_valid;
      wire rr_req_sync;
      wire [AZD_SEQ_W-1:0] rr_req_seq;
      wire [AZD_SEQ_W-1:0] rr_req_id;
      wire rr_retrain;
      wire [3:0] rr_attempts;
      wire rr_peer_ack_valid;

      azd_retry_tx u_retry_tx (
          .clk(clk),
          .rst_n(core_rst_n),
          .map_tx_adv(map_tx_adv),
          .pk_beat_data(pk_beat_data),
          .pk_beat_ctrl(pk_beat_ctrl),
          .rt_pk_hold(rt_pk_hold),
          .rt_beat_data(rt_beat_data),
          .rt_beat_ctrl(rt_beat_ctrl),
          .rt_beat_link(rt_beat_link),
          .rt_beat_seq(rt_beat_seq),
          .pc_valid(pc_valid),
          .pc_ack_valid(rr_peer_ack_valid),
          .pc_ack(pc_ack),
          .pc_link(pc_link),
          .pc_link_type(pc_link_type),
          .pc_link_seq(pc_link_seq),
          .pc_link_id(pc_link_id),
          .rr_req_valid(rr_req_valid),
          .rr_req_sync(rr_req_sync),
          .rr_req_seq(rr_req_seq),
          .rr_req_id(rr_req_id),
          .rr_retrain(rr_retrain),
          .rr_attempts(rr_attempts),
          .lm_link_up(lm_link_up),
          .lm_retry_freeze(lm_retry_freeze),
          .lm_peer_reset(lm_peer_reset),
          .rq_gen(rq_gen),
          .reg_unack_limit(reg_unack_limit),
          .reg_ack_timeout(reg_ack_timeout),
          .rt_retrain_req(rt_retrain_req),
          .rt_attempts(rt_attempts),
          .rt_ev_replay(rt_ev_replay),
          .rt_ev_ack_timeout(rt_ev_ack_timeout)
      );

      azd_retry_rx u_retry_rx (
          .clk(clk),
          .rst_n(core_rst_n),
          .pc_valid(pc_valid),
          .pc_data(pc_data),
          .pc_ctrl(pc_ctrl),
          .pc_good(pc_good),
          .pc_bad(pc_bad),
          .pc_link(pc_link),
          .pc_link_type(pc_link_type),
          .pc_link_seq(pc_link_seq),
          .pc_link_id(pc_link_id),
          .pc_seq_valid(pc_seq_valid),
          .pc_seq(pc_seq),
          .pc_ack_valid(pc_ack_valid),
          .pc_fold_valid(pc_fold_valid),
          .pc_fold(pc_fold),
          .pc_fold_split(pc_fold_split),
          .cm_commit_seq(cm_commit_seq),
          .cm_commit_pos(cm_commit_pos),
          .cm_rollback(cm_rollback),
          .cm_guard(cm_guard),
          .lm_link_up(lm_link_up),
          .lm_retry_freeze(lm_retry_freeze),
          .lm_peer_reset(lm_peer_reset),
          .reg_retry_timeout(reg_retry_timeout),
          .rr_valid(rr_valid),
          .rr_data(rr_data),
          .rr_ctrl(rr_ctrl),
          .rr_good(rr_good),
          .rr_bad(rr_bad),
          .rr_seq(rr_seq),
          .rr_first(rr_first),
          .rr_resume(rr_resume),
          .rr_abort(rr_abort),
          .rr_ack_seq(rr_ack_seq),
          .rr_peer_ack_valid(rr_peer_ack_valid),
          .rr_req_valid(rr_req_valid),
          .rr_req_sync(rr_req_sync),
          .rr_req_seq(rr_req_seq),
          .rr_req_id(rr_req_id),
          .rr_retrain(rr_retrain),
          .rr_attempts(rr_attempts),
          .rr_far_gen(rr_far_gen),
          .rr_fence_pend(rr_fence_pend),
          .cpl_quiet(cpl_quiet),
          .rr_ev_seq_gap(rr_ev_seq_gap)
      );
    end else begin : g_no_retry
      assign rt_pk_hold = 1'b0;
      assign rt_beat_data = pk_beat_data;
      assign rt_beat_ctrl = pk_beat_ctrl;
      assign rt_beat_link = 1'b0;
      assign rt_beat_seq = {AZD_SEQ_W{1'b0}};
      assign rr_ack_seq = {AZD_SEQ_W{1'b0}};
      assign rt_retrain_req = 1'b0;
      assign rt_attempts = 4'd0;
      assign rt_ev_replay = 1'b0;
      assign rt_ev_ack_timeout = 1'b0;
      assign rr_ev_seq_gap = 1'b0;
      assign rr_far_gen = {AZD_HDR_GEN_W{1'b0}};
      assign rr_fence_pend = 1'b0;
      assign rr_valid = pc_valid;
      assign rr_data = pc_data;
      assign rr_ctrl = pc_ctrl;
      assign rr_good = pc_good;
      assign rr_bad = pc_bad;
      assign rr_seq = {AZD_SEQ_W{1'b0}};
      assign rr_first = {AZD_POS_W{1'b0}};
      assign rr_resume = 1'b0;
      assign rr_abort = 1'b0;

      // numbering, link words and the retry settings have no user without replay
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_fold = ^{pc_fold_valid, pc_fold, pc_fold_split};
      wire unused_retry = ^{reg_unack_limit, reg_retry_timeout, reg_ack_timeout, lm_retry_freeze,
          pc_link, pc_link_type, pc_link_seq, pc_link_id, pc_seq_valid, pc_seq, pc_ack_valid,
          pc_ack, cm_commit_seq, cm_commit_pos, cm_rollback, rq_gen, cpl_quiet};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  azd_ctrl_stamp #(
      .BUILD(BUILD)
  ) u_ctrl_stamp (
      .clk(clk),
      .rst_n(core_rst_n),
      .map_tx_adv(map_tx_adv),
      .lm_link_up(lm_link_up),
      .rt_beat_data(rt_beat_data),
      .rt_beat_ctrl(rt_beat_ctrl),
      .rt_beat_link(rt_beat_link),
      .rt_beat_seq(rt_beat_seq),
      .fc_tx_cal(fc_tx_cal),
      .rr_ack_seq(rr_ack_seq),
      .st_beat_data(st_beat_data),
      .st_beat_ctrl(st_beat_ctrl)
  );

  // receive
  azd_rx_parse #(
      .BUILD(BUILD)
  ) u_rx_parse (
      .clk(clk),
      .rst_n(core_rst_n),
      .lm_link_up(lm_link_up),
      .dsk_valid(dsk_valid),
      .dsk_data(dsk_data),
      .dsk_ctrl(dsk_ctrl),
      .dsk_bad(dsk_bad),
      .pc_valid(pc_valid),
      .pc_data(pc_data),
      .pc_ctrl(pc_ctrl),
      .pc_good(pc_good),
      .pc_bad(pc_bad),
      .pc_link(pc_link),
      .pc_link_type(pc_link_type),
      .pc_link_seq(pc_link_seq),
      .pc_link_id(pc_link_id),
      .pc_seq_valid(pc_seq_valid),
      .pc_seq(pc_seq),
      .pc_ack_valid(pc_ack_valid),
      .pc_ack(pc_ack),
      .pc_fold_valid(pc_fold_valid),
      .pc_fold(pc_fold),
      .pc_fold_split(pc_fold_split),
      .pc_ev_crc24(pc_ev_crc24),
      .pc_ev_unknown(pc_ev_unknown)
  );

  azd_rx_commit #(
      .BUILD(BUILD)
  ) u_rx_commit (
      .clk(clk),
      .rst_n(core_rst_n),
      .rr_valid(rr_valid),
      .rr_data(rr_data),
      .rr_ctrl(rr_ctrl),
      .rr_good(rr_good),
      .rr_bad(rr_bad),
      .rr_seq(rr_seq),
      .rr_first(rr_first),
      .rr_resume(rr_resume),
      .rr_abort(rr_abort),
      .lm_peer_reset(lm_peer_reset),
      .lm_link_up(lm_link_up),
      .rs_room(rs_room),
      .pb_room(pb_room),
      .cw_valid(cw_valid),
      .cw_data(cw_data),
      .cw_seg_v(cw_seg_v),
      .cw_seg_ch(cw_seg_ch),
      .cw_seg_lo(cw_seg_lo),
      .cw_seg_n(cw_seg_n),
      .cw_seg_first(cw_seg_first),
      .cw_seg_sop(cw_seg_sop),
      .cw_seg_last(cw_seg_last),
      .cw_seg_eop(cw_seg_eop),
      .cw_seg_bytes(cw_seg_bytes),
      .cw_seg_err(cw_seg_err),
      .cw_abort(cw_abort),
      .cm_commit_seq(cm_commit_seq),
      .cm_commit_pos(cm_commit_pos),
      .cm_rollback(cm_rollback),
      .cm_guard(cm_guard),
      .cm_ev_place(cm_ev_place)
  );

  azd_rx_reasm #(
      .SLICE(0)
  ) u_rx_reasm0 (
      .clk(clk),
      .rst_n(core_rst_n),
      .cw_valid(cw_valid),
      .cw_data(cw_data),
      .cw_seg_v(cw_seg_v),
      .cw_seg_ch(cw_seg_ch),
      .cw_seg_lo(cw_seg_lo),
      .cw_seg_n(cw_seg_n),
      .cw_seg_first(cw_seg_first),
      .cw_seg_sop(cw_seg_sop),
      .cw_seg_last(cw_seg_last),
      .cw_seg_eop(cw_seg_eop),
      .cw_seg_bytes(cw_seg_bytes),
      .cw_seg_err(cw_seg_err),
      .cw_abort(cw_abort),
      .rs_room(rs_room[0]),
      .rs_pool_used(rs_pool_used[0*POOL_W+:POOL_W]),
      .rs_ch_rows(rs_ch_rows[0*AZD_SLICE_CHANNELS*CHR_W+:AZD_SLICE_CHANNELS*CHR_W]),
      .chan_ready(m0_chan_ready),
      .m_axis_tvalid(m0_axis_tvalid),
      .m_axis_tready(m0_axis_tready),
      .m_axis_tdata(m0_axis_tdata),
      .m_axis_tkeep(m0_axis_tkeep),
      .m_axis_tlast(m0_axis_tlast),
      .m_axis_tdest(m0_axis_tdest),
      .m_axis_tuser(m0_axis_tuser),
      .rs_ev_rx_pkt(rs_ev_rx_pkt[0]),
      .rs_ev_err_pkt(rs_ev_err_pkt[0])
  );

  azd_rx_reasm #(
      .SLICE(1)
  ) u_rx_reasm1 (
      .clk(clk),
      .rst_n(core_rst_n),
      .cw_valid(cw_valid),
      .cw_data(cw_data),
      .cw_seg_v(cw_seg_v),
      .cw_seg_ch(cw_seg_ch),
      .cw_seg_lo(cw_seg_lo),
      .cw_seg_n(cw_seg_n),
      .cw_seg_first(cw_seg_first),
      .cw_seg_sop(cw_seg_sop),
      .cw_seg_last(cw_seg_last),
      .cw_seg_eop(cw_seg_eop),
      .cw_seg_bytes(cw_seg_bytes),
      .cw_seg_err(cw_seg_err),
      .cw_abort(cw_abort),
      .rs_room(rs_room[1]),
      .rs_pool_used(rs_pool_used[1*POOL_W+:POOL_W]),
      .rs_ch_rows(rs_ch_rows[1*AZD_SLICE_CHANNELS*CHR_W+:AZD_SLICE_CHANNELS*CHR_W]),
      .chan_ready(m1_chan_ready),
      .m_axis_tvalid(m1_axis_tvalid),
      .m_axis_tready(m1_axis_tready),
      .m_axis_tdata(m1_axis_tdata),
      .m_axis_tkeep(m1_axis_tkeep),
      .m_axis_tlast(m1_axis_tlast),
      .m_axis_tdest(m1_axis_tdest),
      .m_axis_tuser(m1_axis_tuser),
      .rs_ev_rx_pkt(rs_ev_rx_pkt[1]),
      .rs_ev_err_pkt(rs_ev_err_pkt[1])
  );

  // protocol units of the D2D build
  generate
    if (D2D != 0) begin : g_proto
      wire cpl_pq_wr_valid;
      wire cpl_pq_wr_ready;
      wire [AZD_BEAT_W-1:0] cpl_pq_wr_data;
      wire [NW_W-1:0] cpl_pq_wr_words;
      wire cpl_pq_wr_last;
      wire [NW_W-1:0] rsp_rd_avail;
      wire [AZD_BEAT_W-1:0] rsp_rd_data;
      wire [NW_W-1:0] rsp_rd_pop;
      wire rsp_flush;
      wire [AZD_HDR_TAG_W-1:0] rsp_tag;
      // the response buffer is reserved by the requester, so its room and fill are not used
      /* verilator lint_off UNUSEDSIGNAL */
      wire rsp_room;
      wire [PB_W-1:0] rsp_words;
      wire [AZD_BEAT_WORDS-1:0] rsp_rd_eop;
      /* verilator lint_on UNUSEDSIGNAL */

      azd_axi_cpl u_axi_cpl (
          .clk(clk),
          .rst_n(core_rst_n),
          .cw_valid(cw_valid),
          .cw_data(cw_data),
          .cw_seg_v(cw_seg_v),
          .cw_seg_ch(cw_seg_ch),
          .cw_seg_lo(cw_seg_lo),
          .cw_seg_n(cw_seg_n),
          .cw_seg_first(cw_seg_first),
          .cw_seg_sop(cw_seg_sop),
          .cw_seg_last(cw_seg_last),
          .cw_seg_eop(cw_seg_eop),
          .cw_seg_err(cw_seg_err),
          .cw_abort(cw_abort),
          .cpl_room(pb_room[0]),
          .cpl_req_words(cpl_req_words),
          .lm_peer_reset(lm_peer_reset),
          .lm_epoch(lm_epoch),
          .lm_peer_epoch(lm_peer_epoch),
          .rr_far_gen(rr_far_gen),
          .rr_fence_pend(rr_fence_pend),
          .cpl_quiet(cpl_quiet),
          .m_axi_awvalid(m_axi_awvalid),
          .m_axi_awready(m_axi_awready),
          .m_axi_awid(m_axi_awid),
          .m_axi_awaddr(m_axi_awaddr),
          .m_axi_awlen(m_axi_awlen),
          .m_axi_awsize(m_axi_awsize),
          .m_axi_awburst(m_axi_awburst),
          .m_axi_awlock(m_axi_awlock),
          .m_axi_awcache(m_axi_awcache),
          .m_axi_awprot(m_axi_awprot),
          .m_axi_awqos(m_axi_awqos),
          .m_axi_wvalid(m_axi_wvalid),
          .m_axi_wready(m_axi_wready),
          .m_axi_wdata(m_axi_wdata),
          .m_axi_wstrb(m_axi_wstrb),
          .m_axi_wlast(m_axi_wlast),
          .m_axi_bvalid(m_axi_bvalid),
          .m_axi_bready(m_axi_bready),
          .m_axi_bid(m_axi_bid),
          .m_axi_bresp(m_axi_bresp),
          .m_axi_arvalid(m_axi_arvalid),
          .m_axi_arready(m_axi_arready),
          .m_axi_arid(m_axi_arid),
          .m_axi_araddr(m_axi_araddr),
          .m_axi_arlen(m_axi_arlen),
          .m_axi_arsize(m_axi_arsize),
          .m_axi_arburst(m_axi_arburst),
          .m_axi_arlock(m_axi_arlock),
          .m_axi_arcache(m_axi_arcache),
          .m_axi_arprot(m_axi_arprot),
          .m_axi_arqos(m_axi_arqos),
          .m_axi_rvalid(m_axi_rvalid),
          .m_axi_rready(m_axi_rready),
          .m_axi_rid(m_axi_rid),
          .m_axi_rdata(m_axi_rdata),
          .m_axi_rresp(m_axi_rresp),
          .m_axi_rlast(m_axi_rlast),
          .pq_wr_valid(cpl_pq_wr_valid),
          .pq_wr_ready(cpl_pq_wr_ready),
          .pq_wr_data(cpl_pq_wr_data),
          .pq_wr_words(cpl_pq_wr_words),
          .pq_wr_last(cpl_pq_wr_last)
      );

      azd_msg u_msg (
          .clk(clk),
          .rst_n(core_rst_n),
          .cw_valid(cw_valid),
          .cw_data(cw_data),
          .cw_seg_v(cw_seg_v),
          .cw_seg_ch(cw_seg_ch),
          .cw_seg_lo(cw_seg_lo),
          .cw_seg_n(cw_seg_n),
          .cw_seg_first(cw_seg_first),
          .cw_seg_sop(cw_seg_sop),
          .cw_seg_last(cw_seg_last),
          .cw_seg_eop(cw_seg_eop),
          .cw_seg_err(cw_seg_err),
          .cw_abort(cw_abort),
          .msg_room(pb_room[1]),
          .msg_rx_words(msg_rx_words),
          .lm_peer_reset(lm_peer_reset),
          .db_tx_valid(db_tx_valid),
          .db_tx_ready(db_tx_ready),
          .db_tx_data(db_tx_data),
          .mg_tx_valid(mg_tx_valid),
          .mg_tx_data(mg_tx_data),
          .pk_mg_ready(pk_mg_ready),
          .db_rx_valid(db_rx_valid),
          .db_rx_ready(db_rx_ready),
          .db_rx_data(db_rx_data)
      );

      azd_axi_req u_axi_req (
          .clk(clk),
          .rst_n(core_rst_n),
          .s_axi_awvalid(s_axi_awvalid),
          .s_axi_awready(s_axi_awready),
          .s_axi_awid(s_axi_awid),
          .s_axi_awaddr(s_axi_awaddr),
          .s_axi_awlen(s_axi_awlen),
          .s_axi_awsize(s_axi_awsize),
          .s_axi_awburst(s_axi_awburst),
          .s_axi_awlock(s_axi_awlock),
          .s_axi_awcache(s_axi_awcache),
          .s_axi_awprot(s_axi_awprot),
          .s_axi_awqos(s_axi_awqos),
          .s_axi_wvalid(s_axi_wvalid),
          .s_axi_wready(s_axi_wready),
          .s_axi_wdata(s_axi_wdata),
          .s_axi_wstrb(s_axi_wstrb),
          .s_axi_wlast(s_axi_wlast),
          .s_axi_bvalid(s_axi_bvalid),
          .s_axi_bready(s_axi_bready),
          .s_axi_bid(s_axi_bid),
          .s_axi_bresp(s_axi_bresp),
          .s_axi_arvalid(s_axi_arvalid),
          .s_axi_arready(s_axi_arready),
          .s_axi_arid(s_axi_arid),
          .s_axi_araddr(s_axi_araddr),
          .s_axi_arlen(s_axi_arlen),
          .s_axi_arsize(s_axi_arsize),
          .s_axi_arburst(s_axi_arburst),
          .s_axi_arlock(s_axi_arlock),
          .s_axi_arcache(s_axi_arcache),
          .s_axi_arprot(s_axi_arprot),
          .s_axi_arqos(s_axi_arqos),
          .s_axi_rvalid(s_axi_rvalid),
          .s_axi_rready(s_axi_rready),
          .s_axi_rid(s_axi_rid),
          .s_axi_rdata(s_axi_rdata),
          .s_axi_rresp(s_axi_rresp),
          .s_axi_rlast(s_axi_rlast),
          .lm_link_up(lm_link_up),
          .lm_link_fail(lm_link_fail),
          .lm_peer_reset(lm_peer_reset),
          .lm_epoch(lm_epoch),
          .lm_peer_epoch(lm_peer_epoch),
          .axq_rec_bytes(axq_rec_bytes),
          .axq_rec_end(axq_rec_end),
          .axq_rec_sop(axq_rec_sop),
          .sch_axq_take_valid(sch_axq_take_valid),
          .sch_axq_take_bytes(sch_axq_take_bytes),
          .sch_axq_take_last(sch_axq_take_last),
          .sch_axq_rd_valid(sch_axq_rd_valid),
          .sch_axq_rd_words(sch_axq_rd_words),
          .axq_rd_data(axq_rd_data),
          .pb_rd_avail(rsp_rd_avail),
          .pb_rd_data(rsp_rd_data),
          .pb_rd_pop(rsp_rd_pop),
          .pb_flush(rsp_flush),
          .pb_tag(rsp_tag),
          .rq_gen(rq_gen)
      );

      azd_proto_rxbuf #(
          .CHANNEL(AZD_CH_AXI_RSP),
          .ROWS(RSP_ROWS),
          .TAG_CHECK(1)
      ) u_rsp_buf (
          .clk(clk),
          .rst_n(core_rst_n),
          .cw_valid(cw_valid),
          .cw_data(cw_data),
          .cw_seg_v(cw_seg_v),
          .cw_seg_ch(cw_seg_ch),
          .cw_seg_lo(cw_seg_lo),
          .cw_seg_n(cw_seg_n),
          .cw_seg_first(cw_seg_first),
          .cw_seg_sop(cw_seg_sop),
          .cw_seg_last(cw_seg_last),
          .cw_seg_eop(cw_seg_eop),
          .cw_seg_err(cw_seg_err),
          .cw_abort(cw_abort),
          .pb_room(rsp_room),
          .pb_words(rsp_words),
          .pb_rd_avail(rsp_rd_avail),
          .pb_rd_data(rsp_rd_data),
          .pb_rd_eop(rsp_rd_eop),
          .pb_rd_pop(rsp_rd_pop),
          .pb_flush(rsp_flush),
          .pb_tag(rsp_tag)
      );

      azd_proto_txq u_rsp_txq (
          .clk(clk),
          .rst_n(core_rst_n),
          .pq_wr_valid(cpl_pq_wr_valid),
          .pq_wr_ready(cpl_pq_wr_ready),
          .pq_wr_data(cpl_pq_wr_data),
          .pq_wr_words(cpl_pq_wr_words),
          .pq_wr_last(cpl_pq_wr_last),
          .pq_rec_bytes(axc_rec_bytes),
          .pq_rec_end(axc_rec_end),
          .pq_rec_sop(axc_rec_sop),
          .sch_take_valid(sch_axc_take_valid),
          .sch_take_bytes(sch_axc_take_bytes),
          .sch_take_last(sch_axc_take_last),
          .sch_rd_valid(sch_axc_rd_valid),
          .sch_rd_words(sch_axc_rd_words),
          .pq_rd_data(axc_rd_data)
      );
    end else begin : g_no_proto
      assign s_axi_awready = 1'b0;
      assign s_axi_wready = 1'b0;
      assign s_axi_bvalid = 1'b0;
      assign s_axi_bid = {AZD_AXI_ID_W{1'b0}};
      assign s_axi_bresp = 2'b00;
      assign s_axi_arready = 1'b0;
      assign s_axi_rvalid = 1'b0;
      assign s_axi_rid = {AZD_AXI_ID_W{1'b0}};
      assign s_axi_rdata = {AZD_AXI_DATA_W{1'b0}};
      assign s_axi_rresp = 2'b00;
      assign s_axi_rlast = 1'b0;
      assign m_axi_awvalid = 1'b0;
      assign m_axi_awid = {AZD_AXI_ID_W{1'b0}};
      assign m_axi_awaddr = {AZD_AXI_ADDR_W{1'b0}};
      assign m_axi_awlen = {AZD_AXI_LEN_W{1'b0}};
      assign m_axi_awsize = 3'd0;
      assign m_axi_awburst = 2'b00;
      assign m_axi_awlock = 1'b0;
      assign m_axi_awcache = 4'd0;
      assign m_axi_awprot = 3'd0;
      assign m_axi_awqos = 4'd0;
      assign m_axi_wvalid = 1'b0;
      assign m_axi_wdata = {AZD_AXI_DATA_W{1'b0}};
      assign m_axi_wstrb = {AZD_AXI_STRB_W{1'b0}};
      assign m_axi_wlast = 1'b0;
      assign m_axi_bready = 1'b0;
      assign m_axi_arvalid = 1'b0;
      assign m_axi_arid = {AZD_AXI_ID_W{1'b0}};
      assign m_axi_araddr = {AZD_AXI_ADDR_W{1'b0}};
      assign m_axi_arlen = {AZD_AXI_LEN_W{1'b0}};
      assign m_axi_arsize = 3'd0;
      assign m_axi_arburst = 2'b00;
      assign m_axi_arlock = 1'b0;
      assign m_axi_arcache = 4'd0;
      assign m_axi_arprot = 3'd0;
      assign m_axi_arqos = 4'd0;
      assign m_axi_rready = 1'b0;
      assign db_tx_ready = 1'b0;
      assign db_rx_valid = 1'b0;
      assign db_rx_data = {AZD_DB_W{1'b0}};
      assign mg_tx_valid = 1'b0;
      assign mg_tx_data = {AZD_DB_W{1'b0}};
      assign pb_room = 2'b11;
      assign cpl_req_words = {PB_W{1'b0}};
      assign msg_rx_words = {PB_W{1'b0}};
      assign axq_rec_bytes = {REC_W{1'b0}};
      assign axq_rec_end = 1'b0;
      assign axq_rec_sop = 1'b0;
      assign axq_rd_data = {AZD_BEAT_W{1'b0}};
      assign axc_rec_bytes = {REC_W{1'b0}};
      assign axc_rec_end = 1'b0;
      assign axc_rec_sop = 1'b0;
      assign axc_rd_data = {AZD_BEAT_W{1'b0}};
      assign rq_gen = {AZD_HDR_GEN_W{1'b0}};
      assign cpl_quiet = 1'b1;

      // the tunnel and doorbell ports have no user in the C2C build
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_proto = ^{db_rx_ready, db_tx_data, db_tx_valid, m_axi_arready, m_axi_awready,
          m_axi_bid, m_axi_bresp, m_axi_bvalid, m_axi_rdata, m_axi_rid, m_axi_rlast, m_axi_rresp,
          m_axi_rvalid, m_axi_wready, pk_mg_ready, s_axi_araddr, s_axi_arburst, s_axi_arcache,
          s_axi_arid, s_axi_arlen, s_axi_arlock, s_axi_arprot, s_axi_arqos, s_axi_arsize,
          s_axi_arvalid, s_axi_awaddr, s_axi_awburst, s_axi_awcache, s_axi_awid, s_axi_awlen,
          s_axi_awlock, s_axi_awprot, s_axi_awqos, s_axi_awsize, s_axi_awvalid, s_axi_bready,
          s_axi_rready, s_axi_wdata, s_axi_wlast, s_axi_wstrb, s_axi_wvalid, sch_axc_rd_valid,
          sch_axc_rd_words, sch_axc_take_bytes, sch_axc_take_last, sch_axc_take_valid,
          sch_axq_rd_valid, sch_axq_rd_words, sch_axq_take_bytes, sch_axq_take_last,
          sch_axq_take_valid, rr_far_gen, rr_fence_pend};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // flow control
  azd_fc #(
      .BUILD(BUILD)
  ) u_fc (
      .clk(clk),
      .rst_n(core_rst_n),
      .lm_link_up(lm_link_up),
      .reg_pool_xoff(reg_pool_xoff),
      .reg_pool_xon(reg_pool_xon),
      .reg_share_limit(reg_share_limit),
      .reg_proto_xoff(reg_proto_xoff),
      .reg_proto_xon(reg_proto_xon),
      .reg_cal_timeout(reg_cal_timeout),
      .rs_pool_used(rs_pool_used),
      .rs_ch_rows(rs_ch_rows),
      .cpl_req_words(proto_sat(cpl_req_words)),
      .msg_rx_words(proto_sat(msg_rx_words)),
      .pc_valid(pc_valid),
      .pc_data(pc_data),
      .pc_ctrl(pc_ctrl),
      .pc_good(pc_good),
      .pc_bad(pc_bad),
      .ofr_cal_valid(ofr_cal_valid),
      .ofr_cal(ofr_cal),
      .ofr_cal_fail(ofr_cal_fail),
      .fc_tx_cal(fc_tx_cal),
      .fc_xon(fc_xon),
      .fc_ev_cal_timeout(fc_ev_cal_timeout)
  );

  // buffer fill held at the largest threshold value, so a full request buffer stays at XOFF
  function automatic [PROTO_W-1:0] proto_sat;
    input [PB_W-1:0] words;
    begin
      proto_sat = (words[PB_W-1:PROTO_W] != 0) ? {PROTO_W{1'b1}} : words[PROTO_W-1:0];
    end
  endfunction

  // out-of-band calendar to send: own receive state of the packet channels
  assign oft_cal = fc_tx_cal[AZD_OOB_CAL_ENTRIES-1:0];

endmodule
