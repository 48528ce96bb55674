module azd_link_mgr (
    clk,
    rst_n,
    reg_link_en,
    reg_retrain,
    rt_retrain_req,
    phy_rx_lock,
    lrx_blk_lock,
    lrx_mf_lock,
    lrx_scr_bad,
    lrx_diag_valid,
    lrx_diag_fields,
    ltx_take_nxt,
    ltx_mf_start_nxt,
    dsk_aligned,
    dsk_ev_align_loss,
    lm_link_up,
    lm_tx_map8,
    lm_tx_lanes,
    lm_rx_map8,
    lm_rx_lanes,
    lm_dsk_en,
    lm_diag_fields,
    lm_retry_freeze,
    lm_peer_reset,
    lm_relock,
    lm_link_state,
    lm_peer_state,
    lm_link_fail,
    lm_epoch,
    lm_peer_epoch,
    lm_rx_health,
    lm_peer_health,
    lm_ev_link_up,
    lm_ev_link_down,
    lm_ev_degrade,
    lm_ev_retrain,
    lm_ev_link_fail,
    lm_ev_align_loss
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  parameter integer BUILD = AZD_BUILD_D2D;
  parameter integer LANES = (BUILD == AZD_BUILD_C2C) ? AZD_LANES_C2C : AZD_LANES_D2D;

  localparam integer CNT_W = AZD_LANE_ID_W + 1;
  localparam integer MAP8_LANES = AZD_LANES_C2C;
  localparam integer HEALTH_W = AZD_DIAG_HEALTH_HI - AZD_DIAG_HEALTH_LO + 1;
  localparam integer STATE_W = AZD_DIAG_STATE_HI - AZD_DIAG_STATE_LO + 1;
  localparam integer FIELD_LO = AZD_DIAG_PEER_EPOCH_LO;
  localparam DEGRADE_EN = (BUILD == AZD_BUILD_D2D) && (LANES > MAP8_LANES);
  localparam FAR_FAIL_EN = (BUILD == AZD_BUILD_D2D);

  // bring-up timing, in metaframes of the own transmitter unless noted
  localparam integer SETTLE_MF = 16;
  localparam integer ALIGN_MF = 4;
  localparam integer DEGRADE_MF = 8;
  localparam integer TX_HOLD_MF = 2;
  localparam integer DROP_MF = 6;
  localparam integer MF_CNT_W = 5;
  localparam integer GRACE_CYCLES = 128;
  localparam integer GRACE_W = 8;
  localparam integer ORDER_DELAY = 3;

  // receive states
  localparam integer ST_W = 4;
  localparam [ST_W-1:0] ST_OFF = 4'd0;
  localparam [ST_W-1:0] ST_LOCK = 4'd1;
  localparam [ST_W-1:0] ST_DESKEW = 4'd2;
  localparam [ST_W-1:0] ST_EXCHANGE = 4'd3;
  localparam [ST_W-1:0] ST_UP = 4'd4;
  localparam [ST_W-1:0] ST_DEGRADE = 4'd5;
  localparam [ST_W-1:0] ST_ALOSS = 4'd6;
  localparam [ST_W-1:0] ST_RETRAIN = 4'd7;
  localparam integer DOWN_W = 6;
  localparam [ST_W-1:0] ST_FAIL = 4'd8;

  input wire clk;
  input wire rst_n;
  input wire reg_link_en;
  input wire reg_retrain;
  input wire rt_retrain_req;
  input wire [LANES-1:0] phy_rx_lock;
  input wire [LANES-1:0] lrx_blk_lock;
  input wire [LANES-1:0] lrx_mf_lock;
  input wire [LANES-1:0] lrx_scr_bad;
  input wire [LANES-1:0] lrx_diag_valid;
  input wire [LANES*AZD_DIAG_FIELDS_W-1:0] lrx_diag_fields;
  input wire ltx_take_nxt;
  input wire ltx_mf_start_nxt;
  input wire dsk_aligned;
  input wire dsk_ev_align_loss;
  output reg lm_link_up;
  output reg lm_tx_map8;
  output reg [LANES-1:0] lm_tx_lanes;
  output reg lm_rx_map8;
  output reg [LANES-1:0] lm_rx_lanes;
  output reg lm_dsk_en;
  output reg [AZD_DIAG_FIELDS_W-1:0] lm_diag_fields;
  output reg lm_retry_freeze;
  output reg lm_peer_reset;
  output reg lm_relock;
  output reg [STATE_W-1:0] lm_link_state;
  output reg [STATE_W-1:0] lm_peer_state;
  output wire lm_link_fail;
  output reg [AZD_EPOCH_W-1:0] lm_epoch;
  output wire [AZD_EPOCH_W-1:0] lm_peer_epoch;
  output reg [LANES-1:0] lm_rx_health;
  output reg [LANES-1:0] lm_peer_health;
  output reg lm_ev_link_up;
  output reg lm_ev_link_down;
  output reg lm_ev_degrade;
  output reg lm_ev_retrain;
  output reg lm_ev_link_fail;
  output reg lm_ev_align_loss;

  integer p;

  wire lm_mf_tick = ltx_take_nxt && ltx_mf_start_nxt;
  wire [LANES-1:0] lm_all_lanes = {LANES{1'b1}};

  // lane health
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lm_rx_health <= {LANES{1'b0}};
    else lm_rx_health <= phy_rx_lock & lrx_blk_lock & lrx_mf_lock & ~lrx_scr_bad;
  end

  // diagnostic fields from the lowest lane whose word passed
  reg lm_diag_any;
  reg [AZD_DIAG_FIELDS_W-1:0] lm_diag_sel;
  always @* begin
    lm_diag_any = 1'b0;
    lm_diag_sel = {AZD_DIAG_FIELDS_W{1'b0}};
    for (p = LANES - 1; p >= 0; p = p - 1) begin
      if (lrx_diag_valid[p]) begin
        lm_diag_any = 1'b1;
        lm_diag_sel = lrx_diag_fields[p*AZD_DIAG_FIELDS_W+:AZD_DIAG_FIELDS_W];
      end
    end
  end

  reg lm_cap;
  reg [AZD_DIAG_FIELDS_W-1:0] lm_cap_fields;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_cap <= 1'b0;
      lm_cap_fields <= {AZD_DIAG_FIELDS_W{1'b0}};
    end else begin
      lm_cap <= lm_diag_any;
      if (lm_diag_any) lm_cap_fields <= lm_diag_sel;
    end
  end

  // the 8-lane build has no use for the upper health bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HEALTH_W-1:0] lm_cap_health = lm_cap_fields[AZD_DIAG_HEALTH_HI-FIELD_LO:AZD_DIAG_HEALTH_LO-FIELD_LO];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STATE_W-1:0] lm_cap_state = lm_cap_fields[AZD_DIAG_STATE_HI-FIELD_LO:AZD_DIAG_STATE_LO-FIELD_LO];
  wire lm_cap_req = lm_cap_fields[AZD_DIAG_MAP_REQ-FIELD_LO];
  wire lm_cap_echo = lm_cap_fields[AZD_DIAG_MAP_ECHO-FIELD_LO];
  wire [AZD_EPOCH_W-1:0] lm_cap_epoch = lm_cap_fields[AZD_DIAG_EPOCH_HI-FIELD_LO:AZD_DIAG_EPOCH_LO-FIELD_LO];
  wire [AZD_EPOCH_W-1:0] lm_cap_echo_epoch =
      lm_cap_fields[AZD_DIAG_PEER_EPOCH_HI-FIELD_LO:AZD_DIAG_PEER_EPOCH_LO-FIELD_LO];
  wire lm_cap_ok = (lm_cap_state == AZD_LSTATE_ALIGNED) || (lm_cap_state == AZD_LSTATE_UP);

  // peer view
  reg lm_peer_v;
  reg lm_peer_fresh;
  reg lm_peer_req;
  reg lm_peer_echo;
  reg [AZD_EPOCH_W-1:0] lm_peer_echo_epoch;
  reg [AZD_EPOCH_W-1:0] lm_seen_epoch;
  reg lm_seen_ok;
  reg [ST_W-1:0] lm_state;
  reg [ST_W-1:0] lm_state_nxt;

  // status for the registers; in D2D a far side that reports DOWN once its epoch has been seen is in
  // FAIL or was reset, and the link counts as failed here too, so that the tunnel ends its transactions
  wire lm_far_down = FAR_FAIL_EN && lm_seen_ok && (lm_peer_state == AZD_LSTATE_DOWN);
  reg lm_far_down_q;
  assign lm_link_fail = (lm_state == ST_FAIL) || lm_far_down;
  assign lm_peer_epoch = lm_seen_epoch;

  wire lm_enter_lock;
  reg lm_peer_reset_pend;
  reg [DOWN_W-1:0] lm_down_cnt;
  wire lm_down_long = (lm_down_cnt == {DOWN_W{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lm_down_cnt <= {DOWN_W{1'b0}};
    else if (lm_link_up) lm_down_cnt <= {DOWN_W{1'b0}};
    else if (!lm_down_long) lm_down_cnt <= lm_down_cnt + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_peer_v <= 1'b0;
      lm_peer_fresh <= 1'b0;
      lm_peer_state <= AZD_LSTATE_DOWN;
      lm_peer_req <= 1'b0;
      lm_peer_echo <= 1'b0;
      lm_peer_echo_epoch <= {AZD_EPOCH_W{1'b0}};
      lm_peer_health <= {LANES{1'b0}};
      lm_seen_epoch <= {AZD_EPOCH_W{1'b0}};
      lm_seen_ok <= 1'b0;
      lm_peer_reset_pend <= 1'b0;
      lm_peer_reset <= 1'b0;
    end else begin
      // the peer reset is reported only once the link has been down for longer than the
      // receive pipeline, so no beat of the old epoch is still on its way to the commit stage
      lm_peer_reset <= lm_peer_reset_pend && lm_down_long;
      if (lm_peer_reset_pend && lm_down_long) lm_peer_reset_pend <= 1'b0;
      if (lm_cap) begin
        lm_peer_v <= 1'b1;
        lm_peer_state <= lm_cap_state;
        lm_peer_req <= lm_cap_req;
        lm_peer_echo <= lm_cap_echo;
        lm_peer_echo_epoch <= lm_cap_echo_epoch;
        lm_peer_health <= lm_cap_health[LANES-1:0];
        // the epoch counts only once the peer has adopted it
        if (lm_cap_ok) begin
          lm_seen_epoch <= lm_cap_epoch;
          lm_seen_ok <= 1'b1;
          if (lm_seen_ok && (lm_cap_epoch != lm_seen_epoch)) lm_peer_reset_pend <= 1'b1;
        end
      end
      if (lm_enter_lock) lm_peer_fresh <= 1'b0;
      else if (lm_cap) lm_peer_fresh <= 1'b1;
    end
  end

  // lowest eight healthy lanes, own and as reported by the peer
  wire [LANES-1:0] lm_low8_own;
  wire [CNT_W-1:0] lm_healthy_total;
  wire [LANES-1:0] lm_low8_peer;
  wire [CNT_W-1:0] lm_peer_total;
  wire lm_peer_req_q;
  wire lm_own_tag_unused;
  wire [LANES*AZD_LANE_ID_W-1:0] lm_own_lidx_unused;
  wire [LANES*AZD_LANE_ID_W-1:0] lm_own_psel_unused;
  wire lm_own_map8_unused;
  wire [LANES*AZD_LANE_ID_W-1:0] lm_peer_lidx_unused;
  wire [LANES*AZD_LANE_ID_W-1:0] lm_peer_psel_unused;
  wire lm_peer_map8_unused;

  azd_lane_order #(
      .LANES(LANES)
  ) u_own_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .ord_lanes   (lm_rx_health),
      .ord_map8    (1'b1),
      .ord_tag     (1'b0),
      .ord_active_q(lm_low8_own),
      .ord_lidx_q  (lm_own_lidx_unused),
      .ord_psel_q  (lm_own_psel_unused),
      .ord_map8_q  (lm_own_map8_unused),
      .ord_tag_q   (lm_own_tag_unused),
      .ord_total_q (lm_healthy_total)
  );

  azd_lane_order #(
      .LANES(LANES)
  ) u_peer_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .ord_lanes   (lm_peer_health),
      .ord_map8    (1'b1),
      .ord_tag     (lm_peer_req),
      .ord_active_q(lm_low8_peer),
      .ord_lidx_q  (lm_peer_lidx_unused),
      .ord_psel_q  (lm_peer_psel_unused),
      .ord_map8_q  (lm_peer_map8_unused),
      .ord_tag_q   (lm_peer_req_q),
      .ord_total_q (lm_peer_total)
  );

  // transmit map: follow the peer's request at a metaframe start, echo it at once
  reg lm_echo;
  reg [MF_CNT_W-1:0] lm_tx_hold;
  wire lm_tx_adopt8 = DEGRADE_EN && lm_peer_v && lm_peer_req_q && !lm_echo &&
      (lm_peer_total >= MAP8_LANES[CNT_W-1:0]);
  wire lm_tx_widen = DEGRADE_EN && lm_peer_v && !lm_peer_req_q && lm_echo;
  wire lm_tx_change = lm_mf_tick && (lm_tx_adopt8 || lm_tx_widen);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_tx_map8 <= !DEGRADE_EN;
      lm_tx_lanes <= lm_all_lanes;
      lm_echo <= 1'b0;
      lm_tx_hold <= {MF_CNT_W{1'b0}};
    end else if (!reg_link_en) begin
      lm_tx_map8 <= !DEGRADE_EN;
      lm_tx_lanes <= lm_all_lanes;
      lm_echo <= 1'b0;
      lm_tx_hold <= {MF_CNT_W{1'b0}};
    end else begin
      if (lm_tx_change) begin
        lm_tx_map8 <= lm_tx_adopt8;
        lm_tx_lanes <= lm_tx_adopt8 ? lm_low8_peer : lm_all_lanes;
        lm_echo <= lm_tx_adopt8;
        lm_tx_hold <= TX_HOLD_MF[MF_CNT_W-1:0];
      end else if (lm_mf_tick && (lm_tx_hold != {MF_CNT_W{1'b0}})) begin
        lm_tx_hold <= lm_tx_hold - 1'b1;
      end
    end
  end

  // receive side
  reg lm_req;
  reg [LANES-1:0] lm_req_lanes;
  reg lm_widen;
  reg lm_epoch_ok;
  reg [MF_CNT_W-1:0] lm_mf_cnt;
  reg [GRACE_W-1:0] lm_cycles;
  reg [1:0] lm_order_wait;
  reg [MF_CNT_W-1:0] lm_drop_hold;

  wire lm_active_bad = ((lm_rx_lanes & ~lm_rx_health) != {LANES{1'b0}});
  wire lm_req_bad = ((lm_req_lanes & ~lm_rx_health) != {LANES{1'b0}});
  wire lm_all_healthy = (lm_rx_health == lm_all_lanes);
  wire lm_low8_ok = (lm_healthy_total >= MAP8_LANES[CNT_W-1:0]);
  wire lm_enough = DEGRADE_EN ? lm_low8_ok : lm_all_healthy;
  wire lm_caught_up = lm_peer_fresh && (!DEGRADE_EN || (lm_peer_echo == lm_req));
  wire lm_peer_aligned = (lm_peer_state == AZD_LSTATE_ALIGNED) || (lm_peer_state == AZD_LSTATE_UP);
  wire lm_peer_ok = lm_caught_up && lm_peer_aligned && (lm_peer_echo_epoch == lm_epoch);
  wire lm_settled = (lm_mf_cnt >= SETTLE_MF[MF_CNT_W-1:0]);
  wire lm_order_ready = (lm_order_wait == ORDER_DELAY[1:0]);
  wire lm_retrain_cmd = reg_retrain || rt_retrain_req;

  // lane status seen on entering lock can still predate a relock, so lock decides after a dwell
  wire lm_dwell_done = (lm_cycles == {GRACE_W{1'b1}});

  // decisions taken in the lock state
  reg lm_lock_go16;
  reg lm_lock_go8;
  reg lm_lock_drop_req;
  reg lm_lock_req8;
  reg lm_lock_fail;
  always @* begin
    lm_lock_go16 = 1'b0;
    lm_lock_go8 = 1'b0;
    lm_lock_drop_req = 1'b0;
    lm_lock_req8 = 1'b0;
    lm_lock_fail = 1'b0;
    // the far side is needed to go on, not to give up
    if ((lm_state == ST_LOCK) && lm_dwell_done && lm_order_ready) begin
      if (lm_req) begin
        if (lm_req_bad || lm_widen) lm_lock_drop_req = 1'b1;
        else lm_lock_go8 = lm_caught_up;
      end else if (lm_all_healthy) begin
        lm_lock_go16 = lm_caught_up;
      end else if (lm_settled) begin
        if (DEGRADE_EN && lm_low8_ok) lm_lock_req8 = lm_caught_up && (lm_drop_hold == {MF_CNT_W{1'b0}});
        else lm_lock_fail = 1'b1;
      end
    end
  end

  always @* begin
    lm_state_nxt = lm_state;
    case (lm_state)
      ST_OFF: lm_state_nxt = ST_LOCK;
      ST_LOCK: begin
        if (lm_lock_go16 || lm_lock_go8) lm_state_nxt = ST_DESKEW;
        else if (lm_lock_fail) lm_state_nxt = ST_FAIL;
      end
      ST_FAIL: if (lm_order_ready && lm_enough) lm_state_nxt = ST_LOCK;
      ST_DESKEW: begin
        if (lm_active_bad || !lm_caught_up || lm_retrain_cmd || dsk_ev_align_loss ||
            (lm_mf_cnt == ALIGN_MF[MF_CNT_W-1:0]))
          lm_state_nxt = ST_RETRAIN;
        else if (dsk_aligned) lm_state_nxt = ST_EXCHANGE;
      end
      ST_EXCHANGE: begin
        if (lm_active_bad || !dsk_aligned || lm_retrain_cmd) lm_state_nxt = ST_RETRAIN;
        else if (lm_epoch_ok && lm_peer_ok && !lm_peer_reset_pend) lm_state_nxt = ST_UP;
      end
      ST_UP: begin
        if (lm_active_bad) lm_state_nxt = (DEGRADE_EN && !lm_rx_map8) ? ST_DEGRADE : ST_RETRAIN;
        else if (dsk_ev_align_loss || !dsk_aligned) lm_state_nxt = ST_ALOSS;
        else if (lm_retrain_cmd) lm_state_nxt = ST_RETRAIN;
        else if (!lm_peer_ok || lm_peer_reset_pend) lm_state_nxt = ST_EXCHANGE;
      end
      ST_DEGRADE: begin
        if (lm_retrain_cmd || dsk_ev_align_loss || (lm_mf_cnt == DEGRADE_MF[MF_CNT_W-1:0]))
          lm_state_nxt = ST_RETRAIN;
        else if (lm_req ? lm_req_bad : (lm_order_ready && !lm_low8_ok)) lm_state_nxt = ST_RETRAIN;
        else if (lm_req && lm_dsk_en && dsk_aligned) lm_state_nxt = ST_UP;
      end
      ST_ALOSS: begin
        if (lm_active_bad) lm_state_nxt = (DEGRADE_EN && !lm_rx_map8) ? ST_DEGRADE : ST_RETRAIN;
        else if (lm_retrain_cmd || (lm_cycles == GRACE_CYCLES[GRACE_W-1:0]))
          lm_state_nxt = ST_RETRAIN;
      end
      ST_RETRAIN: lm_state_nxt = ST_LOCK;
      default: lm_state_nxt = ST_OFF;
    endcase
    if (!reg_link_en) lm_state_nxt = ST_OFF;
  end

  wire lm_state_change = (lm_state_nxt != lm_state);
  wire lm_to_degrade = lm_state_change && (lm_state_nxt == ST_DEGRADE);
  wire lm_to_retrain = lm_state_change && (lm_state_nxt == ST_RETRAIN);
  wire lm_degrade_req = (lm_state == ST_DEGRADE) && !lm_req && lm_order_ready && lm_low8_ok;
  wire lm_adopt_epoch = (lm_state == ST_EXCHANGE) && !lm_epoch_ok && lm_cap;

  assign lm_enter_lock = lm_state_change && (lm_state_nxt == ST_LOCK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_state <= ST_OFF;
      lm_req <= 1'b0;
      lm_req_lanes <= {LANES{1'b0}};
      lm_widen <= 1'b0;
      lm_mf_cnt <= {MF_CNT_W{1'b0}};
      lm_cycles <= {GRACE_W{1'b0}};
      lm_order_wait <= 2'd0;
      lm_drop_hold <= {MF_CNT_W{1'b0}};
      lm_rx_map8 <= !DEGRADE_EN;
      lm_rx_lanes <= lm_all_lanes;
      lm_dsk_en <= 1'b0;
    end else begin
      lm_state <= lm_state_nxt;

      // metaframe and cycle timers restart in every state
      if (lm_state_change) lm_mf_cnt <= {MF_CNT_W{1'b0}};
      else if (lm_mf_tick && (lm_mf_cnt != {MF_CNT_W{1'b1}})) lm_mf_cnt <= lm_mf_cnt + 1'b1;
      if (lm_state_change) lm_cycles <= {GRACE_W{1'b0}};
      else if (!lm_dwell_done) lm_cycles <= lm_cycles + 1'b1;

      // the healthy-lane order lags the health by its pipeline
      if (lm_state_change || lm_lock_drop_req || lm_lock_req8) lm_order_wait <= 2'd0;
      else if (!lm_order_ready) lm_order_wait <= lm_order_wait + 1'b1;

      // an automatic retrain keeps an 8-lane map, a requested one widens it
      if (lm_state == ST_OFF) lm_widen <= 1'b1;
      else if (reg_retrain) lm_widen <= 1'b1;
      else if (lm_lock_req8 || lm_lock_go8 || lm_lock_go16) lm_widen <= 1'b0;

      // a dropped request is held for DROP_MF metaframes before a new one, because the far
      // transmitter can still adopt the old one, and only its echo after that shows it has seen the drop
      if (lm_state_nxt == ST_OFF) lm_drop_hold <= {MF_CNT_W{1'b0}};
      else if (lm_lock_drop_req) lm_drop_hold <= DROP_MF[MF_CNT_W-1:0];
      else if (lm_mf_tick && (lm_drop_hold != {MF_CNT_W{1'b0}})) lm_drop_hold <= lm_drop_hold - 1'b1;

      // map request
      if (lm_state_nxt == ST_OFF || lm_lock_drop_req) begin
        lm_req <= 1'b0;
      end else if (lm_lock_req8 || lm_degrade_req) begin
        lm_req <= 1'b1;
        lm_req_lanes <= lm_low8_own;
      end

      // deskew set and enable
      if (lm_lock_go8 || lm_lock_go16) begin
        lm_rx_map8  <= lm_lock_go8 || !DEGRADE_EN;
        lm_rx_lanes <= lm_lock_go8 ? lm_req_lanes : lm_all_lanes;
        lm_dsk_en   <= 1'b1;
      end else if ((lm_state == ST_DEGRADE) && !lm_state_change && lm_req && lm_caught_up) begin
        lm_rx_map8  <= 1'b1;
        lm_rx_lanes <= lm_req_lanes;
        lm_dsk_en   <= 1'b1;
      end else if (lm_to_retrain || lm_to_degrade || (lm_state_nxt == ST_OFF)) begin
        lm_dsk_en <= 1'b0;
      end
    end
  end

  // reset epoch, settled once after the own reset from the first good word in exchange
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_epoch_ok <= 1'b0;
      lm_epoch <= {AZD_EPOCH_W{1'b0}};
    end else if (lm_adopt_epoch) begin
      lm_epoch_ok <= 1'b1;
      lm_epoch <= lm_cap_echo_epoch + 1'b1;
    end
  end

  // reported state and diagnostic fields; FAIL reports DOWN like a reset, because the far side
  // ends its tunnel transactions on either
  reg [STATE_W-1:0] lm_report;
  always @* begin
    case (lm_state)
      ST_EXCHANGE: lm_report = lm_epoch_ok ? AZD_LSTATE_ALIGNED : AZD_LSTATE_DOWN;
      ST_UP, ST_DEGRADE, ST_ALOSS: lm_report = AZD_LSTATE_UP;
      ST_FAIL: lm_report = AZD_LSTATE_DOWN;
      default: lm_report = lm_epoch_ok ? AZD_LSTATE_RETRAIN : AZD_LSTATE_DOWN;
    endcase
  end

  // while the 8-lane map is requested the health field carries that map
  wire [LANES-1:0] lm_health_lanes = lm_req ? lm_req_lanes : lm_rx_health;
  wire [HEALTH_W-1:0] lm_health_field;
  generate
    if (LANES < HEALTH_W) begin : g_health_pad
      assign lm_health_field = {{(HEALTH_W - LANES) {1'b0}}, lm_health_lanes};
    end else begin : g_health_full
      assign lm_health_field = lm_health_lanes;
    end
  endgenerate

  wire lm_link_up_nxt = (lm_state_nxt == ST_UP) || (lm_state_nxt == ST_DEGRADE) ||
      (lm_state_nxt == ST_ALOSS);

  wire lm_tx_freeze = lm_peer_v && ((lm_tx_lanes & ~lm_peer_health) != {LANES{1'b0}});
  wire lm_tx_pending = (lm_tx_hold != {MF_CNT_W{1'b0}}) || lm_tx_adopt8 || lm_tx_widen;
  wire lm_rx_pending = (lm_state == ST_DEGRADE) || (lm_state == ST_ALOSS) || (lm_req != lm_peer_echo);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_diag_fields <= {AZD_DIAG_FIELDS_W{1'b0}};
      lm_link_state <= AZD_LSTATE_DOWN;
      lm_link_up <= 1'b0;
      lm_retry_freeze <= 1'b0;
      lm_relock <= 1'b0;
      lm_ev_link_up <= 1'b0;
      lm_ev_link_down <= 1'b0;
      lm_ev_degrade <= 1'b0;
      lm_ev_retrain <= 1'b0;
      lm_ev_link_fail <= 1'b0;
      lm_ev_align_loss <= 1'b0;
      lm_far_down_q <= 1'b0;
    end else begin
      lm_diag_fields <= {lm_health_field, lm_report, lm_req, lm_echo, lm_epoch, lm_seen_epoch};
      lm_link_state <= lm_report;
      lm_link_up <= lm_link_up_nxt;
      lm_retry_freeze <= DEGRADE_EN && (lm_active_bad || lm_tx_freeze || lm_tx_pending || lm_rx_pending);
      lm_relock <= lm_to_retrain;
      lm_ev_link_up <= lm_link_up_nxt && !lm_link_up;
      lm_ev_link_down <= !lm_link_up_nxt && lm_link_up;
      lm_ev_degrade <= lm_degrade_req || lm_lock_req8 || (lm_tx_change && lm_tx_adopt8);
      lm_ev_retrain <= lm_to_retrain;
      lm_far_down_q <= lm_far_down;
      lm_ev_link_fail <= (lm_state_change && (lm_state_nxt == ST_FAIL) && !lm_far_down) ||
          (lm_far_down && !lm_far_down_q && (lm_state != ST_FAIL));
      lm_ev_align_loss <= dsk_ev_align_loss;
    end
  end

endmodule
