module azd_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    reg_link_en,
    reg_retrain,
    reg_burst_min_en,
    reg_burst_max,
    reg_burst_short,
    reg_burst_min,
    reg_mf_len,
    reg_unack_limit,
    reg_retry_timeout,
    reg_ack_timeout,
    reg_pool_xoff,
    reg_pool_xon,
    reg_share_limit,
    reg_proto_xoff,
    reg_proto_xon,
    reg_cal_timeout,
    reg_quantum,
    lm_link_state,
    lm_peer_state,
    lm_link_fail,
    lm_tx_map8,
    lm_rx_map8,
    lm_epoch,
    lm_peer_epoch,
    rt_attempts,
    lm_lane_health,
    lm_peer_health,
    lrx_blk_lock,
    lrx_mf_lock,
    rs_pool_used,
    fc_xon,
    cnt_inc,
    int_ev
);

  parameter integer BUILD = 0;

  // shared constants, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  `include "azd_link.vh"
  `include "azd_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = AZD_APB_DATA_W;
  localparam integer AW = AZD_APB_ADDR_W;
  localparam integer BW = AZD_BURST_FIELD_W;
  localparam integer POOL_W = AZD_POOL_ROW_W + 1;
  localparam integer Q_W = 12;
  localparam integer TMO_W = 16;
  localparam integer THR_W = 12;
  localparam integer CNT_IDX_W = 5;
  localparam integer Q_IDX_W = 7;
  localparam IS_D2D = (BUILD == AZD_BUILD_D2D);

  // field positions beyond those of the shared map
  localparam integer BUILD_C2C = 0;
  localparam integer BUILD_LANES_LO = 8;
  localparam integer BUILD_LANES_W = 5;
  localparam integer POOL_XOFF_LO = 0;
  localparam integer POOL_XON_LO = 16;
  localparam integer PROTO_XOFF_LO = 0;
  localparam integer PROTO_XON_LO = 16;
  localparam integer LS_STATE_LO = 0;
  localparam integer LS_PEER_STATE_LO = 2;
  localparam integer LS_TX_MAP8 = 4;
  localparam integer LS_RX_MAP8 = 5;
  localparam integer LS_LINK_FAIL = 6;
  localparam integer LS_EPOCH_LO = 8;
  localparam integer LS_PEER_EPOCH_LO = 12;
  localparam integer LS_ATTEMPTS_LO = 16;
  localparam integer POOL_USED1_LO = 16;
  localparam integer XON2_W = AZD_CHANNELS - 2 * DW;
  // counters 0 to 18 are error events and raise the counter interrupt
  localparam integer ERR_COUNTERS = AZD_CNT_RX_PKTS;
  localparam integer INC_W = AZD_CNT_INC_W;

  // reset values per build
  localparam [7:0] UNACK_RESET = AZD_UNACK_LIMIT_DEFAULT[7:0];
  localparam [TMO_W-1:0] RETRY_TMO_RESET = 16'd512;
  localparam [TMO_W-1:0] ACK_TMO_RESET = 16'd1024;
  localparam [POOL_W-1:0] POOL_XOFF_RESET = IS_D2D ? AZD_POOL_XOFF_D2D[POOL_W-1:0] :
      AZD_POOL_XOFF_C2C[POOL_W-1:0];
  localparam [POOL_W-1:0] POOL_XON_RESET = IS_D2D ? AZD_POOL_XON_D2D[POOL_W-1:0] :
      AZD_POOL_XON_C2C[POOL_W-1:0];
  localparam [POOL_W-1:0] SHARE_RESET = AZD_SHARE_LIMIT_DEFAULT[POOL_W-1:0];
  localparam [THR_W-1:0] PROTO_XOFF_RESET = IS_D2D ? AZD_PROTO_XOFF_D2D[THR_W-1:0] : 12'd0;
  localparam [THR_W-1:0] PROTO_XON_RESET = IS_D2D ? AZD_PROTO_XON_D2D[THR_W-1:0] : 12'd0;
  localparam [TMO_W-1:0] CAL_TMO_RESET = IS_D2D ? 16'd64 : 16'd288;
  localparam [Q_W-1:0] QUANTUM_RESET = 12'd256;
  localparam [BUILD_LANES_W-1:0] BUILD_LANES =
      IS_D2D ? AZD_LANES_D2D[BUILD_LANES_W-1:0] : AZD_LANES_C2C[BUILD_LANES_W-1:0];
  localparam [DW-1:0] CNT_MAX = {DW{1'b1}};
  localparam integer CNT_SPAN_I = 4 * AZD_COUNTERS;
  localparam integer Q_SPAN_I = 4 * AZD_CHANNELS;
  localparam [AW-1:0] CNT_SPAN = CNT_SPAN_I[AW-1:0];
  localparam [AW-1:0] Q_SPAN = Q_SPAN_I[AW-1:0];

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AW-1:0] paddr;
  input wire [DW-1:0] pwdata;
  output wire [DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output reg irq;
  output reg reg_link_en;
  output reg reg_retrain;
  output reg reg_burst_min_en;
  output reg [BW-1:0] reg_burst_max;
  output reg [BW-1:0] reg_burst_short;
  output reg [BW-1:0] reg_burst_min;
  output reg [AZD_MF_LEN_W-1:0] reg_mf_len;
  output reg [7:0] reg_unack_limit;
  output reg [TMO_W-1:0] reg_retry_timeout;
  output reg [TMO_W-1:0] reg_ack_timeout;
  output reg [POOL_W-1:0] reg_pool_xoff;
  output reg [POOL_W-1:0] reg_pool_xon;
  output reg [POOL_W-1:0] reg_share_limit;
  output reg [THR_W-1:0] reg_proto_xoff;
  output reg [THR_W-1:0] reg_proto_xon;
  output reg [TMO_W-1:0] reg_cal_timeout;
  output wire [AZD_CHANNELS*Q_W-1:0] reg_quantum;
  input wire [1:0] lm_link_state;
  input wire [1:0] lm_peer_state;
  input wire lm_link_fail;
  input wire lm_tx_map8;
  input wire lm_rx_map8;
  input wire [AZD_EPOCH_W-1:0] lm_epoch;
  input wire [AZD_EPOCH_W-1:0] lm_peer_epoch;
  input wire [3:0] rt_attempts;
  input wire [AZD_LANES_MAX-1:0] lm_lane_health;
  input wire [AZD_LANES_MAX-1:0] lm_peer_health;
  input wire [AZD_LANES_MAX-1:0] lrx_blk_lock;
  input wire [AZD_LANES_MAX-1:0] lrx_mf_lock;
  input wire [AZD_SLICES*POOL_W-1:0] rs_pool_used;
  input wire [AZD_CHANNELS-1:0] fc_xon;
  input wire [AZD_COUNTERS*INC_W-1:0] cnt_inc;
  input wire [AZD_INT_SOURCES-1:0] int_ev;

  reg [Q_W-1:0] reg_q[0:AZD_CHANNELS-1];
  reg [DW-1:0] reg_cnt[0:AZD_COUNTERS-1];
  reg [AZD_MF_LEN_W-1:0] reg_mf_field;
  reg [7:0] reg_unack_field;
  reg [AZD_INT_SOURCES-1:0] reg_int_status;
  reg [AZD_INT_SOURCES-1:0] reg_int_enable;
  reg [AZD_COUNTERS-1:0] reg_cnt_clr;
  reg [DW-1:0] reg_rd;
  reg reg_rd_err;
  wire reg_access;
  wire reg_wr;
  wire [AW-1:0] reg_cnt_off;
  wire [AW-1:0] reg_q_off;
  wire reg_is_cnt;
  wire reg_is_q;
  wire [CNT_IDX_W-1:0] reg_cnt_idx;
  wire [Q_IDX_W-1:0] reg_q_idx;

  integer i;
  genvar g;

  // every access completes in its first access cycle, and fails in reset
  assign pready = 1'b1;
  assign reg_access = psel & penable;
  // the deskew tells metaframes apart by timing only above the minimum length
  wire [AZD_MF_LEN_W-1:0] reg_mf_even = {pwdata[AZD_MF_LEN_W-1:1], 1'b0};
  wire reg_wr_err = pwrite && (paddr == AZD_REG_METAFRAME) &&
      (reg_mf_even < AZD_MF_LEN_REG_MIN[AZD_MF_LEN_W-1:0]);

  assign pslverr = reg_access & (reg_rd_err | reg_wr_err | ~rst_n);
  assign prdata = (reg_access & ~reg_rd_err & rst_n) ? reg_rd : {DW{1'b0}};
  assign reg_wr = reg_access & pwrite & ~reg_rd_err & ~reg_wr_err;

  // counter and quantum windows
  assign reg_cnt_off = paddr - AZD_REG_CNT_BASE;
  assign reg_q_off = paddr - AZD_REG_QUANTUM_BASE;
  assign reg_cnt_idx = reg_cnt_off[2+:CNT_IDX_W];
  assign reg_q_idx = reg_q_off[2+:Q_IDX_W];
  assign reg_is_cnt = (paddr[1:0] == 2'b00) && (paddr >= AZD_REG_CNT_BASE) &&
      (reg_cnt_off < CNT_SPAN);
  assign reg_is_q = (paddr[1:0] == 2'b00) && (paddr >= AZD_REG_QUANTUM_BASE) &&
      (reg_q_off < Q_SPAN);

  generate
    for (g = 0; g < AZD_CHANNELS; g = g + 1) begin : g_q
      assign reg_quantum[g*Q_W+:Q_W] = reg_q[g];
    end
  endgenerate

  // read mux
  always @* begin
    reg_rd = {DW{1'b0}};
    reg_rd_err = 1'b0;
    if (reg_is_cnt) begin
      reg_rd = reg_cnt[reg_cnt_idx];
    end else if (reg_is_q) begin
      reg_rd[Q_W-1:0] = reg_q[reg_q_idx];
    end else begin
      case (paddr)
        AZD_REG_ID: reg_rd = AZD_ID_VALUE;
        AZD_REG_BUILD: begin
          reg_rd[BUILD_C2C] = !IS_D2D;
          reg_rd[BUILD_LANES_LO+:BUILD_LANES_W] = BUILD_LANES;
        end
        AZD_REG_CTRL: begin
          reg_rd[AZD_CTRL_LINK_EN] = reg_link_en;
          reg_rd[AZD_CTRL_BURST_MIN_EN] = reg_burst_min_en;
        end
        AZD_REG_BURST: begin
          reg_rd[AZD_BURST_MAX_LO+:BW]   = reg_burst_max;
          reg_rd[AZD_BURST_SHORT_LO+:BW] = reg_burst_short;
          reg_rd[AZD_BURST_MIN_LO+:BW]   = reg_burst_min;
        end
        AZD_REG_METAFRAME: reg_rd[AZD_MF_LEN_W-1:0] = reg_mf_field;
        AZD_REG_RETRY: reg_rd[7:0] = reg_unack_field;
        AZD_REG_RETRY_TIMEOUT: reg_rd[TMO_W-1:0] = reg_retry_timeout;
        AZD_REG_ACK_TIMEOUT: reg_rd[TMO_W-1:0] = reg_ack_timeout;
        AZD_REG_POOL_THRESH: begin
          reg_rd[POOL_XOFF_LO+:POOL_W] = reg_pool_xoff;
          reg_rd[POOL_XON_LO+:POOL_W]  = reg_pool_xon;
        end
        AZD_REG_SHARE_LIMIT: reg_rd[POOL_W-1:0] = reg_share_limit;
        AZD_REG_PROTO_THRESH: begin
          reg_rd[PROTO_XOFF_LO+:THR_W] = reg_proto_xoff;
          reg_rd[PROTO_XON_LO+:THR_W]  = reg_proto_xon;
        end
        AZD_REG_CAL_TIMEOUT: reg_rd[TMO_W-1:0] = reg_cal_timeout;
        AZD_REG_LINK_STATUS: begin
          reg_rd[LS_STATE_LO+:2] = lm_link_state;
          reg_rd[LS_PEER_STATE_LO+:2] = lm_peer_state;
          reg_rd[LS_TX_MAP8] = lm_tx_map8;
          reg_rd[LS_RX_MAP8] = lm_rx_map8;
          reg_rd[LS_LINK_FAIL] = lm_link_fail;
          reg_rd[LS_EPOCH_LO+:AZD_EPOCH_W] = lm_epoch;
          reg_rd[LS_PEER_EPOCH_LO+:AZD_EPOCH_W] = lm_peer_epoch;
          reg_rd[LS_ATTEMPTS_LO+:4] = rt_attempts;
        end
        AZD_REG_LANE_STATUS: reg_rd = {lm_peer_health, lm_lane_health};
        AZD_REG_LANE_LOCK: reg_rd = {lrx_mf_lock, lrx_blk_lock};
        AZD_REG_POOL_STATUS: begin
          reg_rd[POOL_W-1:0] = rs_pool_used[0+:POOL_W];
          reg_rd[POOL_USED1_LO+:POOL_W] = rs_pool_used[POOL_W+:POOL_W];
        end
        AZD_REG_XON_STATUS0: reg_rd = fc_xon[DW-1:0];
        AZD_REG_XON_STATUS1: reg_rd = fc_xon[2*DW-1:DW];
        AZD_REG_XON_STATUS2: reg_rd[XON2_W-1:0] = fc_xon[AZD_CHANNELS-1:2*DW];
        AZD_REG_INT_STATUS: reg_rd[AZD_INT_SOURCES-1:0] = reg_int_status;
        AZD_REG_INT_ENABLE: reg_rd[AZD_INT_SOURCES-1:0] = reg_int_enable;
        default: reg_rd_err = 1'b1;
      endcase
    end
  end

  // configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_link_en <= 1'b1;
      reg_retrain <= 1'b0;
      reg_burst_min_en <= 1'b1;
      reg_burst_max <= AZD_BURST_MAX_DEFAULT[BW-1:0];
      reg_burst_short <= AZD_BURST_SHORT_DEFAULT[BW-1:0];
      reg_burst_min <= AZD_BURST_MIN_DEFAULT[BW-1:0];
      reg_mf_field <= AZD_MF_LEN_DEFAULT[AZD_MF_LEN_W-1:0];
      reg_unack_field <= UNACK_RESET;
      reg_retry_timeout <= RETRY_TMO_RESET;
      reg_ack_timeout <= ACK_TMO_RESET;
      reg_pool_xoff <= POOL_XOFF_RESET;
      reg_pool_xon <= POOL_XON_RESET;
      reg_share_limit <= SHARE_RESET;
      reg_proto_xoff <= PROTO_XOFF_RESET;
      reg_proto_xon <= PROTO_XON_RESET;
      reg_cal_timeout <= CAL_TMO_RESET;
      for (i = 0; i < AZD_CHANNELS; i = i + 1) reg_q[i] <= QUANTUM_RESET;
    end else begin
      reg_retrain <= reg_wr && (paddr == AZD_REG_CTRL) && pwdata[AZD_CTRL_RETRAIN] && reg_link_en;
      if (reg_wr) begin
        if (reg_is_q) reg_q[reg_q_idx] <= pwdata[Q_W-1:0];
        case (paddr)
          AZD_REG_CTRL: begin
            reg_link_en <= pwdata[AZD_CTRL_LINK_EN];
            reg_burst_min_en <= pwdata[AZD_CTRL_BURST_MIN_EN];
          end
          AZD_REG_BURST: begin
            reg_burst_max   <= pwdata[AZD_BURST_MAX_LO+:BW];
            reg_burst_short <= pwdata[AZD_BURST_SHORT_LO+:BW];
            reg_burst_min   <= pwdata[AZD_BURST_MIN_LO+:BW];
          end
          AZD_REG_METAFRAME: reg_mf_field <= pwdata[AZD_MF_LEN_W-1:0];
          AZD_REG_RETRY: reg_unack_field <= pwdata[7:0];
          AZD_REG_RETRY_TIMEOUT: reg_retry_timeout <= pwdata[TMO_W-1:0];
          AZD_REG_ACK_TIMEOUT: reg_ack_timeout <= pwdata[TMO_W-1:0];
          AZD_REG_POOL_THRESH: begin
            reg_pool_xoff <= pwdata[POOL_XOFF_LO+:POOL_W];
            reg_pool_xon  <= pwdata[POOL_XON_LO+:POOL_W];
          end
          AZD_REG_SHARE_LIMIT: reg_share_limit <= pwdata[POOL_W-1:0];
          AZD_REG_PROTO_THRESH: begin
            reg_proto_xoff <= pwdata[PROTO_XOFF_LO+:THR_W];
            reg_proto_xon  <= pwdata[PROTO_XON_LO+:THR_W];
          end
          AZD_REG_CAL_TIMEOUT: reg_cal_timeout <= pwdata[TMO_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // the link takes the metaframe length and the unacknowledged limit only
  // while it is disabled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mf_len <= AZD_MF_LEN_DEFAULT[AZD_MF_LEN_W-1:0];
      reg_unack_limit <= UNACK_RESET;
    end else if (!reg_link_en) begin
      reg_mf_len <= reg_mf_field;
      reg_unack_limit <= reg_unack_field;
    end
  end

  // counters: a write clears, an event in the same cycle is still counted
  always @* begin
    for (i = 0; i < AZD_COUNTERS; i = i + 1) begin
      reg_cnt_clr[i] = reg_wr && reg_is_cnt && (reg_cnt_idx == i[CNT_IDX_W-1:0]);
    end
  end

  reg [INC_W-1:0] reg_cnt_inc;
  reg [DW:0] reg_cnt_sum;
  reg [DW-1:0] reg_cnt_nx[0:AZD_COUNTERS-1];
  wire reg_cnt_err_any = |cnt_inc[ERR_COUNTERS*INC_W-1:0];

  always @* begin
    for (i = 0; i < AZD_COUNTERS; i = i + 1) begin
      reg_cnt_inc = cnt_inc[i*INC_W+:INC_W];
      reg_cnt_sum = {1'b0, reg_cnt[i]} + {{(DW + 1 - INC_W) {1'b0}}, reg_cnt_inc};
      if (reg_cnt_clr[i]) reg_cnt_nx[i] = {{(DW - INC_W) {1'b0}}, reg_cnt_inc};
      else if (reg_cnt_sum[DW]) reg_cnt_nx[i] = CNT_MAX;
      else reg_cnt_nx[i] = reg_cnt_sum[DW-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < AZD_COUNTERS; i = i + 1) reg_cnt[i] <= {DW{1'b0}};
    end else begin
      for (i = 0; i < AZD_COUNTERS; i = i + 1) reg_cnt[i] <= reg_cnt_nx[i];
    end
  end

  // interrupts: status set by events, cleared by writing ones
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_int_status <= {AZD_INT_SOURCES{1'b0}};
      reg_int_enable <= {AZD_INT_SOURCES{1'b0}};
      irq <= 1'b0;
    end else begin
      reg_int_status <= (reg_int_status &
          ~((reg_wr && (paddr == AZD_REG_INT_STATUS)) ? pwdata[AZD_INT_SOURCES-1:0] :
            {AZD_INT_SOURCES{1'b0}})) | int_ev |
          ({{(AZD_INT_SOURCES - 1) {1'b0}}, reg_cnt_err_any} << AZD_INT_COUNTER);
      if (reg_wr && (paddr == AZD_REG_INT_ENABLE)) reg_int_enable <= pwdata[AZD_INT_SOURCES-1:0];
      irq <= |(reg_int_status & reg_int_enable);
    end
  end

endmodule
