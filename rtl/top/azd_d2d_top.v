module azd_d2d_top (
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
  output wire [AZD_LANES_D2D*AZD_WORD_W-1:0] phy_tx_data;
  input wire [AZD_LANES_D2D*AZD_WORD_W-1:0] phy_rx_data;
  input wire [AZD_LANES_D2D-1:0] phy_rx_lock;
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
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AZD_APB_ADDR_W-1:0] paddr;
  input wire [AZD_APB_DATA_W-1:0] pwdata;
  output wire [AZD_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // the out-of-band calendar belongs to the C2C build
  /* verilator lint_off PINCONNECTEMPTY */
  azd_core #(
      .BUILD(AZD_BUILD_D2D),
      .LANES(AZD_LANES_D2D)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .phy_tx_data(phy_tx_data),
      .phy_rx_data(phy_rx_data),
      .phy_rx_lock(phy_rx_lock),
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
      .db_tx_valid(db_tx_valid),
      .db_tx_ready(db_tx_ready),
      .db_tx_data(db_tx_data),
      .db_rx_valid(db_rx_valid),
      .db_rx_ready(db_rx_ready),
      .db_rx_data(db_rx_data),
      .ofr_cal_valid(1'b0),
      .ofr_cal({AZD_OOB_CAL_ENTRIES{1'b0}}),
      .ofr_cal_fail(1'b0),
      .oft_cal(),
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
