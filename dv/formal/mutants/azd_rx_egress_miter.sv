module azd_rx_egress_miter (
    clk,
    rst_n,
    bf_v,
    bf_ch,
    bf_row,
    bf_next,
    bf_desc,
    bf_close,
    rn_we,
    rn_addr,
    rn_data,
    eg_rd_data,
    m_axis_tready
);

  `include "azd_defs.vh"

  // 0 compares the stream payload only while tvalid is high
  parameter bit STRICT = 1'b0;

  localparam int LCH_W = AZD_TDEST_W;
  localparam int ROW_W = AZD_POOL_ROW_W;
  localparam int DESC_W = 17;

  input logic clk;
  input logic rst_n;
  input logic bf_v;
  input logic [LCH_W-1:0] bf_ch;
  input logic [ROW_W-1:0] bf_row;
  input logic [ROW_W-1:0] bf_next;
  input logic [DESC_W-1:0] bf_desc;
  input logic bf_close;
  input logic rn_we;
  input logic [ROW_W-1:0] rn_addr;
  input logic [ROW_W-1:0] rn_data;
  input logic [AZD_BEAT_W-1:0] eg_rd_data;
  input logic m_axis_tready;

  // outputs of the original [0] and the mutant [1]
  logic bf_pop[2];
  logic [AZD_BEAT_WORDS-1:0] eg_rd_en[2];
  logic [AZD_BEAT_WORDS*ROW_W-1:0] eg_rd_addr[2];
  logic m_axis_tvalid[2];
  logic [AZD_AXIS_DATA_W-1:0] m_axis_tdata[2];
  logic [AZD_AXIS_KEEP_W-1:0] m_axis_tkeep[2];
  logic m_axis_tlast[2];
  logic [AZD_TDEST_W-1:0] m_axis_tdest[2];
  logic m_axis_tuser[2];
  logic eg_dec_a_v[2];
  logic [ROW_W-1:0] eg_dec_a_row[2];
  logic eg_dec_b_v[2];
  logic [ROW_W-1:0] eg_dec_b_row[2];
  logic [LCH_W-1:0] eg_dec_ch[2];
  logic [1:0] rs_events[2];

  `define AZD_EG_PORTS(s) \
      .clk(clk), .rst_n(rst_n), .bf_v(bf_v), .bf_ch(bf_ch), .bf_row(bf_row), .bf_next(bf_next), \
      .bf_desc(bf_desc), .bf_close(bf_close), .bf_pop(bf_pop[s]), .rn_we(rn_we), \
      .rn_addr(rn_addr), .rn_data(rn_data), .eg_rd_en(eg_rd_en[s]), .eg_rd_addr(eg_rd_addr[s]), \
      .eg_rd_data(eg_rd_data), .m_axis_tvalid(m_axis_tvalid[s]), .m_axis_tready(m_axis_tready), \
      .m_axis_tdata(m_axis_tdata[s]), .m_axis_tkeep(m_axis_tkeep[s]), \
      .m_axis_tlast(m_axis_tlast[s]), .m_axis_tdest(m_axis_tdest[s]), \
      .m_axis_tuser(m_axis_tuser[s]), .eg_dec_a_v(eg_dec_a_v[s]), \
      .eg_dec_a_row(eg_dec_a_row[s]), .eg_dec_b_v(eg_dec_b_v[s]), \
      .eg_dec_b_row(eg_dec_b_row[s]), .eg_dec_ch(eg_dec_ch[s]), \
      .rs_ev_rx_pkt(rs_events[s][0]), .rs_ev_err_pkt(rs_events[s][1])

  azd_rx_egress u_orig (`AZD_EG_PORTS(0));
  azd_rx_egress_mut u_mut (`AZD_EG_PORTS(1));

  // common reset in the first cycle, free afterwards
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // every output equal in every cycle, unless STRICT is clear the stream payload only while valid
  always_comb begin
    assert (bf_pop[0] == bf_pop[1]);
    assert (eg_rd_en[0] == eg_rd_en[1]);
    assert (eg_rd_addr[0] == eg_rd_addr[1]);
    assert (m_axis_tvalid[0] == m_axis_tvalid[1]);
    if (STRICT || m_axis_tvalid[0]) begin
      assert (m_axis_tdata[0] == m_axis_tdata[1]);
      assert (m_axis_tkeep[0] == m_axis_tkeep[1]);
    end
    assert (m_axis_tlast[0] == m_axis_tlast[1]);
    assert (m_axis_tdest[0] == m_axis_tdest[1]);
    assert (m_axis_tuser[0] == m_axis_tuser[1]);
    assert (eg_dec_a_v[0] == eg_dec_a_v[1]);
    assert (eg_dec_a_row[0] == eg_dec_a_row[1]);
    assert (eg_dec_b_v[0] == eg_dec_b_v[1]);
    assert (eg_dec_b_row[0] == eg_dec_b_row[1]);
    assert (eg_dec_ch[0] == eg_dec_ch[1]);
    assert (rs_events[0] == rs_events[1]);
  end

  // inductive strengthening: the copies differ at most in a keep count or keep mask that
  // travels without its valid bit
  always_comb begin
    assert (u_orig.eg_act == u_mut.eg_act);
    assert (u_orig.eg_bank == u_mut.eg_bank);
    assert (u_orig.eg_bytes == u_mut.eg_bytes);
    assert (u_orig.eg_ch == u_mut.eg_ch);
    assert (u_orig.eg_cp == u_mut.eg_cp);
    assert (u_orig.eg_d1_dest == u_mut.eg_d1_dest);
    assert (u_orig.eg_d1_last == u_mut.eg_d1_last);
    assert (u_orig.eg_d1_rot == u_mut.eg_d1_rot);
    assert (u_orig.eg_d1_user == u_mut.eg_d1_user);
    assert (u_orig.eg_d1_v == u_mut.eg_d1_v);
    assert (u_orig.eg_d2_data == u_mut.eg_d2_data);
    assert (u_orig.eg_d2_dest == u_mut.eg_d2_dest);
    assert (u_orig.eg_d2_last == u_mut.eg_d2_last);
    assert (u_orig.eg_d2_rot == u_mut.eg_d2_rot);
    assert (u_orig.eg_d2_user == u_mut.eg_d2_user);
    assert (u_orig.eg_d2_v == u_mut.eg_d2_v);
    assert (u_orig.eg_eop == u_mut.eg_eop);
    assert (u_orig.eg_err == u_mut.eg_err);
    assert (u_orig.eg_n_ram == u_mut.eg_n_ram);
    assert (u_orig.eg_norow == u_mut.eg_norow);
    assert (u_orig.eg_nrow == u_mut.eg_nrow);
    assert (u_orig.eg_rem == u_mut.eg_rem);
    assert (u_orig.eg_row == u_mut.eg_row);
    assert (u_orig.m_axis_tdata == u_mut.m_axis_tdata);
    assert (u_orig.m_axis_tdest == u_mut.m_axis_tdest);
    assert (u_orig.m_axis_tlast == u_mut.m_axis_tlast);
    assert (u_orig.m_axis_tuser == u_mut.m_axis_tuser);
    assert (u_orig.m_axis_tvalid == u_mut.m_axis_tvalid);
    assert (u_orig.rs_ev_err_pkt == u_mut.rs_ev_err_pkt);
    assert (u_orig.rs_ev_rx_pkt == u_mut.rs_ev_rx_pkt);
    assert (u_orig.eg_d1_kcnt == u_mut.eg_d1_kcnt || !u_orig.eg_d1_v);
    assert (u_orig.eg_d2_kcnt == u_mut.eg_d2_kcnt || !u_orig.eg_d2_v);
    assert (u_orig.m_axis_tkeep == u_mut.m_axis_tkeep || !u_orig.m_axis_tvalid);
    assert (u_orig.eg_rn_ram.rd_data == u_mut.eg_rn_ram.rd_data);
    assert (u_orig.eg_rn_ram.rd_en == u_mut.eg_rn_ram.rd_en);
    assert (u_orig.eg_rn_ram.rd_addr == u_mut.eg_rn_ram.rd_addr);
  end

  // both next-row rams take the same writes from the same state, so a read of one address
  // returns the same row in both; a read address that differs fails above first
  always_comb assume (u_orig.eg_rn_ram.rd_value == u_mut.eg_rn_ram.rd_value);

endmodule
