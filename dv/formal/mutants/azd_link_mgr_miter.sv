module azd_link_mgr_miter (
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
    dsk_ev_align_loss
);

  `include "azd_defs.vh"
  `include "azd_link.vh"

  parameter int LANES = AZD_LANES_D2D;
  localparam int STATE_W = AZD_DIAG_STATE_HI - AZD_DIAG_STATE_LO + 1;

  input logic clk;
  input logic rst_n;
  input logic reg_link_en;
  input logic reg_retrain;
  input logic rt_retrain_req;
  input logic [LANES-1:0] phy_rx_lock;
  input logic [LANES-1:0] lrx_blk_lock;
  input logic [LANES-1:0] lrx_mf_lock;
  input logic [LANES-1:0] lrx_scr_bad;
  input logic [LANES-1:0] lrx_diag_valid;
  input logic [LANES*AZD_DIAG_FIELDS_W-1:0] lrx_diag_fields;
  input logic ltx_take_nxt;
  input logic ltx_mf_start_nxt;
  input logic dsk_aligned;
  input logic dsk_ev_align_loss;

  // outputs of the original [0] and the mutant [1]
  logic lm_link_up[2];
  logic lm_tx_map8[2];
  logic [LANES-1:0] lm_tx_lanes[2];
  logic lm_rx_map8[2];
  logic [LANES-1:0] lm_rx_lanes[2];
  logic lm_dsk_en[2];
  logic [AZD_DIAG_FIELDS_W-1:0] lm_diag_fields[2];
  logic lm_retry_freeze[2];
  logic lm_peer_reset[2];
  logic lm_relock[2];
  logic [STATE_W-1:0] lm_link_state[2];
  logic [STATE_W-1:0] lm_peer_state[2];
  logic lm_link_fail[2];
  logic [AZD_EPOCH_W-1:0] lm_epoch[2];
  logic [AZD_EPOCH_W-1:0] lm_peer_epoch[2];
  logic [LANES-1:0] lm_rx_health[2];
  logic [LANES-1:0] lm_peer_health[2];
  logic [5:0] lm_events[2];

  `define AZD_LM_PORTS(s) \
      .clk(clk), .rst_n(rst_n), .reg_link_en(reg_link_en), .reg_retrain(reg_retrain), \
      .rt_retrain_req(rt_retrain_req), .phy_rx_lock(phy_rx_lock), .lrx_blk_lock(lrx_blk_lock), \
      .lrx_mf_lock(lrx_mf_lock), .lrx_scr_bad(lrx_scr_bad), .lrx_diag_valid(lrx_diag_valid), \
      .lrx_diag_fields(lrx_diag_fields), .ltx_take_nxt(ltx_take_nxt), \
      .ltx_mf_start_nxt(ltx_mf_start_nxt), .dsk_aligned(dsk_aligned), \
      .dsk_ev_align_loss(dsk_ev_align_loss), .lm_link_up(lm_link_up[s]), \
      .lm_tx_map8(lm_tx_map8[s]), .lm_tx_lanes(lm_tx_lanes[s]), .lm_rx_map8(lm_rx_map8[s]), \
      .lm_rx_lanes(lm_rx_lanes[s]), .lm_dsk_en(lm_dsk_en[s]), .lm_diag_fields(lm_diag_fields[s]), \
      .lm_retry_freeze(lm_retry_freeze[s]), .lm_peer_reset(lm_peer_reset[s]), \
      .lm_relock(lm_relock[s]), .lm_link_state(lm_link_state[s]), \
      .lm_peer_state(lm_peer_state[s]), .lm_link_fail(lm_link_fail[s]), .lm_epoch(lm_epoch[s]), \
      .lm_peer_epoch(lm_peer_epoch[s]), .lm_rx_health(lm_rx_health[s]), \
      .lm_peer_health(lm_peer_health[s]), .lm_ev_link_up(lm_events[s][0]), \
      .lm_ev_link_down(lm_events[s][1]), .lm_ev_degrade(lm_events[s][2]), \
      .lm_ev_retrain(lm_events[s][3]), .lm_ev_link_fail(lm_events[s][4]), \
      .lm_ev_align_loss(lm_events[s][5])

  azd_link_mgr #(.LANES(LANES)) u_orig (`AZD_LM_PORTS(0));
  azd_link_mgr_mut #(.LANES(LANES)) u_mut (`AZD_LM_PORTS(1));

  // common reset in the first cycle, free afterwards
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // every output equal in every cycle
  always_comb begin
    assert (lm_link_up[0] == lm_link_up[1]);
    assert (lm_tx_map8[0] == lm_tx_map8[1]);
    assert (lm_tx_lanes[0] == lm_tx_lanes[1]);
    assert (lm_rx_map8[0] == lm_rx_map8[1]);
    assert (lm_rx_lanes[0] == lm_rx_lanes[1]);
    assert (lm_dsk_en[0] == lm_dsk_en[1]);
    assert (lm_diag_fields[0] == lm_diag_fields[1]);
    assert (lm_retry_freeze[0] == lm_retry_freeze[1]);
    assert (lm_peer_reset[0] == lm_peer_reset[1]);
    assert (lm_relock[0] == lm_relock[1]);
    assert (lm_link_state[0] == lm_link_state[1]);
    assert (lm_peer_state[0] == lm_peer_state[1]);
    assert (lm_link_fail[0] == lm_link_fail[1]);
    assert (lm_epoch[0] == lm_epoch[1]);
    assert (lm_peer_epoch[0] == lm_peer_epoch[1]);
    assert (lm_rx_health[0] == lm_rx_health[1]);
    assert (lm_peer_health[0] == lm_peer_health[1]);
    assert (lm_events[0] == lm_events[1]);
  end

  // inductive strengthening: the copies differ at most in the peer-fresh flag while the
  // manager is off, and the entry into lock clears it in both
  always_comb begin
    assert (u_orig.lm_cap == u_mut.lm_cap);
    assert (u_orig.lm_cap_fields == u_mut.lm_cap_fields);
    assert (u_orig.lm_cycles == u_mut.lm_cycles);
    assert (u_orig.lm_diag_fields == u_mut.lm_diag_fields);
    assert (u_orig.lm_down_cnt == u_mut.lm_down_cnt);
    assert (u_orig.lm_drop_hold == u_mut.lm_drop_hold);
    assert (u_orig.lm_dsk_en == u_mut.lm_dsk_en);
    assert (u_orig.lm_echo == u_mut.lm_echo);
    assert (u_orig.lm_epoch == u_mut.lm_epoch);
    assert (u_orig.lm_epoch_ok == u_mut.lm_epoch_ok);
    assert (u_orig.lm_ev_align_loss == u_mut.lm_ev_align_loss);
    assert (u_orig.lm_ev_degrade == u_mut.lm_ev_degrade);
    assert (u_orig.lm_ev_link_down == u_mut.lm_ev_link_down);
    assert (u_orig.lm_ev_link_fail == u_mut.lm_ev_link_fail);
    assert (u_orig.lm_ev_link_up == u_mut.lm_ev_link_up);
    assert (u_orig.lm_far_down_q == u_mut.lm_far_down_q);
    assert (u_orig.lm_ev_retrain == u_mut.lm_ev_retrain);
    assert (u_orig.lm_link_state == u_mut.lm_link_state);
    assert (u_orig.lm_link_up == u_mut.lm_link_up);
    assert (u_orig.lm_mf_cnt == u_mut.lm_mf_cnt);
    assert (u_orig.lm_order_wait == u_mut.lm_order_wait);
    assert (u_orig.lm_peer_echo == u_mut.lm_peer_echo);
    assert (u_orig.lm_peer_echo_epoch == u_mut.lm_peer_echo_epoch);
    assert (u_orig.lm_peer_health == u_mut.lm_peer_health);
    assert (u_orig.lm_peer_req == u_mut.lm_peer_req);
    assert (u_orig.lm_peer_reset == u_mut.lm_peer_reset);
    assert (u_orig.lm_peer_reset_pend == u_mut.lm_peer_reset_pend);
    assert (u_orig.lm_peer_state == u_mut.lm_peer_state);
    assert (u_orig.lm_peer_v == u_mut.lm_peer_v);
    assert (u_orig.lm_relock == u_mut.lm_relock);
    assert (u_orig.lm_req == u_mut.lm_req);
    assert (u_orig.lm_req_lanes == u_mut.lm_req_lanes);
    assert (u_orig.lm_retry_freeze == u_mut.lm_retry_freeze);
    assert (u_orig.lm_rx_health == u_mut.lm_rx_health);
    assert (u_orig.lm_rx_lanes == u_mut.lm_rx_lanes);
    assert (u_orig.lm_rx_map8 == u_mut.lm_rx_map8);
    assert (u_orig.lm_seen_epoch == u_mut.lm_seen_epoch);
    assert (u_orig.lm_seen_ok == u_mut.lm_seen_ok);
    assert (u_orig.lm_state == u_mut.lm_state);
    assert (u_orig.lm_tx_hold == u_mut.lm_tx_hold);
    assert (u_orig.lm_tx_lanes == u_mut.lm_tx_lanes);
    assert (u_orig.lm_tx_map8 == u_mut.lm_tx_map8);
    assert (u_orig.lm_widen == u_mut.lm_widen);
    assert (u_orig.u_own_order.ord_active_q == u_mut.u_own_order.ord_active_q);
    assert (u_orig.u_own_order.ord_lanes_s1 == u_mut.u_own_order.ord_lanes_s1);
    assert (u_orig.u_own_order.ord_lidx_q == u_mut.u_own_order.ord_lidx_q);
    assert (u_orig.u_own_order.ord_map8_q == u_mut.u_own_order.ord_map8_q);
    assert (u_orig.u_own_order.ord_map8_s1 == u_mut.u_own_order.ord_map8_s1);
    assert (u_orig.u_own_order.ord_prefix_s1 == u_mut.u_own_order.ord_prefix_s1);
    assert (u_orig.u_own_order.ord_psel_q == u_mut.u_own_order.ord_psel_q);
    assert (u_orig.u_own_order.ord_tag_q == u_mut.u_own_order.ord_tag_q);
    assert (u_orig.u_own_order.ord_tag_s1 == u_mut.u_own_order.ord_tag_s1);
    assert (u_orig.u_own_order.ord_total_q == u_mut.u_own_order.ord_total_q);
    assert (u_orig.u_own_order.ord_total_s1 == u_mut.u_own_order.ord_total_s1);
    assert (u_orig.u_peer_order.ord_active_q == u_mut.u_peer_order.ord_active_q);
    assert (u_orig.u_peer_order.ord_lanes_s1 == u_mut.u_peer_order.ord_lanes_s1);
    assert (u_orig.u_peer_order.ord_lidx_q == u_mut.u_peer_order.ord_lidx_q);
    assert (u_orig.u_peer_order.ord_map8_q == u_mut.u_peer_order.ord_map8_q);
    assert (u_orig.u_peer_order.ord_map8_s1 == u_mut.u_peer_order.ord_map8_s1);
    assert (u_orig.u_peer_order.ord_prefix_s1 == u_mut.u_peer_order.ord_prefix_s1);
    assert (u_orig.u_peer_order.ord_psel_q == u_mut.u_peer_order.ord_psel_q);
    assert (u_orig.u_peer_order.ord_tag_q == u_mut.u_peer_order.ord_tag_q);
    assert (u_orig.u_peer_order.ord_tag_s1 == u_mut.u_peer_order.ord_tag_s1);
    assert (u_orig.u_peer_order.ord_total_q == u_mut.u_peer_order.ord_total_q);
    assert (u_orig.u_peer_order.ord_total_s1 == u_mut.u_peer_order.ord_total_s1);
    assert (u_orig.lm_peer_fresh == u_mut.lm_peer_fresh || u_orig.lm_state == 4'd0);
  end

endmodule
