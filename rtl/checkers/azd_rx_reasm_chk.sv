module azd_rx_reasm_chk (
    input logic clk,
    input logic rst_n,
    input logic m_tvalid,
    input logic m_tready,
    input logic [1023:0] m_tdata,
    input logic [127:0] m_tkeep,
    input logic m_tlast,
    input logic [4:0] m_tdest,
    input logic m_tuser,
    input logic [9:0] pool_used,
    input logic alloc,
    input logic avail,
    input logic merge,
    input logic [3:0] merge_lo,
    input logic [3:0] ob_end,
    input logic ob_v,
    input logic [2:0] in_sv,
    input logic [2:0] in_first,
    input logic [2:0] snext,
    input logic [2:0] app,
    input logic abort,
    input logic [6:0] ob_words,
    input logic [4:0] in_n0
);

  localparam int PoolRows = 512;
  localparam int SpanSlot = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // egress stream
  a_hold_while_stalled :
  assert property (m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tkeep
  ) && $stable(
      m_tlast
  ) && $stable(
      m_tdest
  ) && $stable(
      m_tuser
  ));

  a_keep_contiguous :
  assert property (m_tvalid |-> (m_tkeep & (m_tkeep + 128'd1)) == '0);

  a_whole_words_before_last :
  assert property (m_tvalid && !m_tlast |-> m_tkeep != '0 && ($countones(m_tkeep) % 8) == 0);

  a_user_only_on_last :
  assert property (m_tvalid && m_tuser |-> m_tlast);

  // pool
  a_pool_bound :
  assert property (pool_used <= PoolRows);

  a_no_overflow :
  assert property (alloc |-> avail);

  a_slots_fit :
  assert property (snext <= SpanSlot);

  // commit bus contract: bursts continue contiguously, one open burst at a time
  a_merge_contiguous :
  assert property (merge |-> merge_lo == ob_end);

  a_continue_first_segment_only :
  assert property (in_sv[2:1] == (in_sv[2:1] & in_first[2:1]));

  a_open_before_new :
  assert property (in_sv[0] && in_first[0] |-> !ob_v);

  a_burst_length :
  assert property (in_sv[0] && !in_first[0] && ob_v |-> 8'(ob_words) + 8'(in_n0) < 8'd128);

  c_merge :
  cover property (merge);
  c_three_appends :
  cover property (app == 3'b111);
  c_abort_open :
  cover property (abort && ob_v);
  c_pool_full :
  cover property (pool_used >= PoolRows - 4);

endmodule

bind azd_rx_reasm azd_rx_reasm_chk u_rx_reasm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_tvalid(m_axis_tvalid),
    .m_tready(m_axis_tready),
    .m_tdata(m_axis_tdata),
    .m_tkeep(m_axis_tkeep),
    .m_tlast(m_axis_tlast),
    .m_tdest(m_axis_tdest),
    .m_tuser(m_axis_tuser),
    .pool_used(rs_pool_used),
    .alloc(rs_alloc),
    .avail(rs_pool_avail),
    .merge(rs_merge),
    .merge_lo(rs_in_lo[3:0]),
    .ob_end(rs_ob_end),
    .ob_v(rs_ob_v),
    .in_sv(rs_in_sv),
    .in_first(rs_in_first),
    .snext(rs_snext),
    .app(rs_app),
    .abort(rs_in_abort),
    .ob_words(rs_ob_words),
    .in_n0(rs_in_n[4:0])
);
