module azd_c2c_top (
    clk,
    rst_n,
    fc_clk,
    fc_rst_n,
    fc_rx_rst_n,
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
    fc_tx_clk,
    fc_tx_data,
    fc_tx_sync,
    fc_rx_clk,
    fc_rx_data,
    fc_rx_sync,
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

  `include "azd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire fc_clk;
  input wire fc_rst_n;
  input wire fc_rx_rst_n;
  output wire [AZD_LANES_C2C*AZD_WORD_W-1:0] phy_tx_data;
  input wire [AZD_LANES_C2C*AZD_WORD_W-1:0] phy_rx_data;
  input wire [AZD_LANES_C2C-1:0] phy_rx_lock;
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
  output wire fc_tx_clk;
  output wire fc_tx_data;
  output wire fc_tx_sync;
  input wire fc_rx_clk;
  input wire fc_rx_data;
  input wire fc_rx_sync;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AZD_APB_ADDR_W-1:0] paddr;
  input wire [AZD_APB_DATA_W-1:0] pwdata;
  output wire [AZD_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // out-of-band flow control, core side on its own reset synchronizer
  wire oob_rst_n;
  wire ofr_cal_valid;
  wire [AZD_OOB_CAL_ENTRIES-1:0] ofr_cal;
  wire ofr_cal_fail;
  wire [AZD_OOB_CAL_ENTRIES-1:0] oft_cal;

  azd_reset_sync u_oob_reset_sync (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(oob_rst_n)
  );

  azd_oob_fc_tx u_oob_fc_tx (
      .rst_n(oob_rst_n),
      .oft_cal(oft_cal),
      .fc_clk(fc_clk),
      .fc_rst_n(fc_rst_n),
      .fc_tx_clk(fc_tx_clk),
      .fc_tx_data(fc_tx_data),
      .fc_tx_sync(fc_tx_sync)
  );

  azd_oob_fc_rx u_oob_fc_rx (
      .clk(clk),
      .rst_n(oob_rst_n),
      .fc_rx_clk(fc_rx_clk),
      .fc_rx_rst_n(fc_rx_rst_n),
      .fc_rx_data(fc_rx_data),
      .fc_rx_sync(fc_rx_sync),
      .ofr_cal_valid(ofr_cal_valid),
      .ofr_cal(ofr_cal),
      .ofr_cal_fail(ofr_cal_fail)
  );

  // no tunnel or doorbell in this build
  /* verilator lint_off PINCONNECTEMPTY */
  azd_core #(
      .BUILD(AZD_BUILD_C2C),
      .LANES(AZD_LANES_C2C)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .phy_tx_data(phy_tx_data),
      .phy_rx_data(phy_rx_data),
      .phy_rx_lock(phy_rx_lock),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(),
      .s_axi_awid({AZD_AXI_ID_W{1'b0}}),
      .s_axi_awaddr({AZD_AXI_ADDR_W{1'b0}}),
      .s_axi_awlen({AZD_AXI_LEN_W{1'b0}}),
      .s_axi_awsize(3'd0),
      .s_axi_awburst(2'd0),
      .s_axi_awlock(1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
      .s_axi_awqos(4'd0),
      .s_axi_wvalid(1'b0),
      .s_axi_wready(),
      .s_axi_wdata({AZD_AXI_DATA_W{1'b0}}),
      .s_axi_wstrb({AZD_AXI_STRB_W{1'b0}}),
      .s_axi_wlast(1'b0),
      .s_axi_bvalid(),
      .s_axi_bready(1'b0),
      .s_axi_bid(),
      .s_axi_bresp(),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(),
      .s_axi_arid({AZD_AXI_ID_W{1'b0}}),
      .s_axi_araddr({AZD_AXI_ADDR_W{1'b0}}),
      .s_axi_arlen({AZD_AXI_LEN_W{1'b0}}),
      .s_axi_arsize(3'd0),
      .s_axi_arburst(2'd0),
      .s_axi_arlock(1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot(3'd0),
      .s_axi_arqos(4'd0),
      .s_axi_rvalid(),
      .s_axi_rready(1'b0),
      .s_axi_rid(),
      .s_axi_rdata(),
      .s_axi_rresp(),
      .s_axi_rlast(),
      .m_axi_awvalid(),
      .m_axi_awready(1'b0),
      .m_axi_awid(),
      .m_axi_awaddr(),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awlock(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awqos(),
      .m_axi_wvalid(),
      .m_axi_wready(1'b0),
      .m_axi_wdata(),
      .m_axi_wstrb(),
      .m_axi_wlast(),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(),
      .m_axi_bid({AZD_AXI_ID_W{1'b0}}),
      .m_axi_bresp(2'd0),
      .m_axi_arvalid(),
      .m_axi_arready(1'b0),
      .m_axi_arid(),
      .m_axi_araddr(),
      .m_axi_arlen(),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arlock(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arqos(),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(),
      .m_axi_rid({AZD_AXI_ID_W{1'b0}}),
      .m_axi_rdata({AZD_AXI_DATA_W{1'b0}}),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .db_tx_valid(1'b0),
      .db_tx_ready(),
      .db_tx_data({AZD_DB_W{1'b0}}),
      .db_rx_valid(),
      .db_rx_ready(1'b0),
      .db_rx_data(),
      .s0_axis_tvalid(s0_axis_tvalid),
      .s0_axis_tready(s0_axis_tready),
      .s0_axis_tdata(s0_axis_tdata),
      .s0_axis_tkeep(s0_axis_tkeep),
      .s0_axis_tlast(s0_axis_tlast),
      .s0_axis_tdest(s0_axis_tdest),
      .s0_chan_space(s0_chan_space),
      .s1_axis_tvalid(s1_axis_tvalid),
      .s1_axis_tready(s1_axis_tready),
      .s1_axis_tdata(s1_axis_tdata),
      .s1_axis_tkeep(s1_axis_tkeep),
      .s1_axis_tlast(s1_axis_tlast),
      .s1_axis_tdest(s1_axis_tdest),
      .s1_chan_space(s1_chan_space),
      .m0_axis_tvalid(m0_axis_tvalid),
      .m0_axis_tready(m0_axis_tready),
      .m0_axis_tdata(m0_axis_tdata),
      .m0_axis_tkeep(m0_axis_tkeep),
      .m0_axis_tlast(m0_axis_tlast),
      .m0_axis_tdest(m0_axis_tdest),
      .m0_axis_tuser(m0_axis_tuser),
      .m0_chan_ready(m0_chan_ready),
      .m1_axis_tvalid(m1_axis_tvalid),
      .m1_axis_tready(m1_axis_tready),
      .m1_axis_tdata(m1_axis_tdata),
      .m1_axis_tkeep(m1_axis_tkeep),
      .m1_axis_tlast(m1_axis_tlast),
      .m1_axis_tdest(m1_axis_tdest),
      .m1_axis_tuser(m1_axis_tuser),
      .m1_chan_ready(m1_chan_ready),
      .ofr_cal_valid(ofr_cal_valid),
      .ofr_cal(ofr_cal),
      .ofr_cal_fail(ofr_cal_fail),
      .oft_cal(oft_cal),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
