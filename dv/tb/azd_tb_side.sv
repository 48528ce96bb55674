module azd_tb_side
  import azd_tb_pkg::*;
#(
    parameter int SIDE = 0,
    parameter string NAME = "a",
    parameter int BUILD = AZD_BUILD_D2D,
    parameter int LANES = BUILD == AZD_BUILD_C2C ? AZD_LANES_C2C : AZD_LANES_D2D
) (
    input logic clk,
    input logic rst_n,
    output logic [LANES*AZD_WORD_W-1:0] phy_tx_data,
    input logic [LANES*AZD_WORD_W-1:0] phy_rx_data,
    input logic [LANES-1:0] phy_rx_lock,
    input logic fc_clk,
    input logic fc_rst_n,
    input logic fc_rx_rst_n,
    output logic fc_tx_clk,
    output logic fc_tx_data,
    output logic fc_tx_sync,
    input logic fc_rx_clk,
    input logic fc_rx_data,
    input logic fc_rx_sync
);

  localparam int TxDir = SIDE;
  localparam int RxDir = 1 - SIDE;

  // the core leaves reset at the second edge after rst_n rises
  int   release_count = 0;
  logic dut_active;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) release_count <= 0;
    else if (release_count < 2) release_count <= release_count + 1;
  assign dut_active = release_count >= 2;

  // the same for the out-of-band transmit and receive domains of the C2C build
  int fc_release_count = 0;
  int fc_rx_release_count = 0;
  logic fc_active;
  logic fc_rx_active;
  always @(posedge fc_clk or negedge fc_rst_n)
    if (!fc_rst_n) fc_release_count <= 0;
    else if (fc_release_count < 2) fc_release_count <= fc_release_count + 1;
  always @(posedge fc_rx_clk or negedge fc_rx_rst_n)
    if (!fc_rx_rst_n) fc_rx_release_count <= 0;
    else if (fc_rx_release_count < 2) fc_rx_release_count <= fc_rx_release_count + 1;
  assign fc_active = fc_release_count >= 2;
  assign fc_rx_active = fc_rx_release_count >= 2;

  // ingress streams
  logic s0_tvalid, s0_tready, s0_tlast;
  logic [AZD_AXIS_DATA_W-1:0] s0_tdata;
  logic [AZD_AXIS_KEEP_W-1:0] s0_tkeep;
  logic [AZD_TDEST_W-1:0] s0_tdest;
  logic [AZD_SLICE_CHANNELS-1:0] s0_space;
  logic s1_tvalid, s1_tready, s1_tlast;
  logic [AZD_AXIS_DATA_W-1:0] s1_tdata;
  logic [AZD_AXIS_KEEP_W-1:0] s1_tkeep;
  logic [AZD_TDEST_W-1:0] s1_tdest;
  logic [AZD_SLICE_CHANNELS-1:0] s1_space;

  // egress streams
  logic m0_tvalid, m0_tready, m0_tlast, m0_tuser;
  logic [AZD_AXIS_DATA_W-1:0] m0_tdata;
  logic [AZD_AXIS_KEEP_W-1:0] m0_tkeep;
  logic [AZD_TDEST_W-1:0] m0_tdest;
  logic [AZD_SLICE_CHANNELS-1:0] m0_ready;
  logic m1_tvalid, m1_tready, m1_tlast, m1_tuser;
  logic [AZD_AXIS_DATA_W-1:0] m1_tdata;
  logic [AZD_AXIS_KEEP_W-1:0] m1_tkeep;
  logic [AZD_TDEST_W-1:0] m1_tdest;
  logic [AZD_SLICE_CHANNELS-1:0] m1_ready;

  // axi requester port
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_wlast, s_bvalid, s_bready;
  logic s_arvalid, s_arready, s_rvalid, s_rready, s_rlast;
  logic [AZD_AXI_ID_W-1:0] s_awid, s_bid, s_arid, s_rid;
  logic [AZD_AXI_ADDR_W-1:0] s_awaddr, s_araddr;
  logic [AZD_AXI_LEN_W-1:0] s_awlen, s_arlen;
  logic [2:0] s_awsize, s_arsize;
  logic [1:0] s_awburst, s_arburst, s_bresp, s_rresp;
  logic [AZD_AXI_DATA_W-1:0] s_wdata, s_rdata;
  logic [AZD_AXI_STRB_W-1:0] s_wstrb;
  logic s_awlock, s_arlock;
  logic [3:0] s_awcache, s_arcache, s_awqos, s_arqos;
  logic [2:0] s_awprot, s_arprot;

  // axi completer port
  logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  logic [AZD_AXI_ID_W-1:0] m_awid, m_bid, m_arid, m_rid;
  logic [AZD_AXI_ADDR_W-1:0] m_awaddr, m_araddr;
  logic [AZD_AXI_LEN_W-1:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic [AZD_AXI_DATA_W-1:0] m_wdata, m_rdata;
  logic [AZD_AXI_STRB_W-1:0] m_wstrb;
  logic m_awlock, m_arlock;
  logic [3:0] m_awcache, m_arcache, m_awqos, m_arqos;
  logic [2:0] m_awprot, m_arprot;

  // doorbell and apb
  logic db_tx_valid, db_tx_ready, db_rx_valid, db_rx_ready;
  logic [AZD_DB_W-1:0] db_tx_data, db_rx_data;
  logic psel, penable, pwrite, pready, pslverr, irq;
  logic [AZD_APB_ADDR_W-1:0] paddr;
  logic [AZD_APB_DATA_W-1:0] pwdata, prdata;

`ifndef AZD_TB_C2C
  azd_d2d_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .phy_tx_data(phy_tx_data),
      .phy_rx_data(phy_rx_data),
      .phy_rx_lock(phy_rx_lock),
      .s0_axis_tvalid(s0_tvalid),
      .s0_axis_tready(s0_tready),
      .s0_axis_tdata(s0_tdata),
      .s0_axis_tkeep(s0_tkeep),
      .s0_axis_tlast(s0_tlast),
      .s0_axis_tdest(s0_tdest),
      .s0_chan_space(s0_space),
      .s1_axis_tvalid(s1_tvalid),
      .s1_axis_tready(s1_tready),
      .s1_axis_tdata(s1_tdata),
      .s1_axis_tkeep(s1_tkeep),
      .s1_axis_tlast(s1_tlast),
      .s1_axis_tdest(s1_tdest),
      .s1_chan_space(s1_space),
      .m0_axis_tvalid(m0_tvalid),
      .m0_axis_tready(m0_tready),
      .m0_axis_tdata(m0_tdata),
      .m0_axis_tkeep(m0_tkeep),
      .m0_axis_tlast(m0_tlast),
      .m0_axis_tdest(m0_tdest),
      .m0_axis_tuser(m0_tuser),
      .m0_chan_ready(m0_ready),
      .m1_axis_tvalid(m1_tvalid),
      .m1_axis_tready(m1_tready),
      .m1_axis_tdata(m1_tdata),
      .m1_axis_tkeep(m1_tkeep),
      .m1_axis_tlast(m1_tlast),
      .m1_axis_tdest(m1_tdest),
      .m1_axis_tuser(m1_tuser),
      .m1_chan_ready(m1_ready),
      .s_axi_awvalid(s_awvalid),
      .s_axi_awready(s_awready),
      .s_axi_awid(s_awid),
      .s_axi_awaddr(s_awaddr),
      .s_axi_awlen(s_awlen),
      .s_axi_awsize(s_awsize),
      .s_axi_awburst(s_awburst),
      .s_axi_awlock(s_awlock),
      .s_axi_awcache(s_awcache),
      .s_axi_awprot(s_awprot),
      .s_axi_awqos(s_awqos),
      .s_axi_wvalid(s_wvalid),
      .s_axi_wready(s_wready),
      .s_axi_wdata(s_wdata),
      .s_axi_wstrb(s_wstrb),
      .s_axi_wlast(s_wlast),
      .s_axi_bvalid(s_bvalid),
      .s_axi_bready(s_bready),
      .s_axi_bid(s_bid),
      .s_axi_bresp(s_bresp),
      .s_axi_arvalid(s_arvalid),
      .s_axi_arready(s_arready),
      .s_axi_arid(s_arid),
      .s_axi_araddr(s_araddr),
      .s_axi_arlen(s_arlen),
      .s_axi_arsize(s_arsize),
      .s_axi_arburst(s_arburst),
      .s_axi_arlock(s_arlock),
      .s_axi_arcache(s_arcache),
      .s_axi_arprot(s_arprot),
      .s_axi_arqos(s_arqos),
      .s_axi_rvalid(s_rvalid),
      .s_axi_rready(s_rready),
      .s_axi_rid(s_rid),
      .s_axi_rdata(s_rdata),
      .s_axi_rresp(s_rresp),
      .s_axi_rlast(s_rlast),
      .m_axi_awvalid(m_awvalid),
      .m_axi_awready(m_awready),
      .m_axi_awid(m_awid),
      .m_axi_awaddr(m_awaddr),
      .m_axi_awlen(m_awlen),
      .m_axi_awsize(m_awsize),
      .m_axi_awburst(m_awburst),
      .m_axi_awlock(m_awlock),
      .m_axi_awcache(m_awcache),
      .m_axi_awprot(m_awprot),
      .m_axi_awqos(m_awqos),
      .m_axi_wvalid(m_wvalid),
      .m_axi_wready(m_wready),
      .m_axi_wdata(m_wdata),
      .m_axi_wstrb(m_wstrb),
      .m_axi_wlast(m_wlast),
      .m_axi_bvalid(m_bvalid),
      .m_axi_bready(m_bready),
      .m_axi_bid(m_bid),
      .m_axi_bresp(m_bresp),
      .m_axi_arvalid(m_arvalid),
      .m_axi_arready(m_arready),
      .m_axi_arid(m_arid),
      .m_axi_araddr(m_araddr),
      .m_axi_arlen(m_arlen),
      .m_axi_arsize(m_arsize),
      .m_axi_arburst(m_arburst),
      .m_axi_arlock(m_arlock),
      .m_axi_arcache(m_arcache),
      .m_axi_arprot(m_arprot),
      .m_axi_arqos(m_arqos),
      .m_axi_rvalid(m_rvalid),
      .m_axi_rready(m_rready),
      .m_axi_rid(m_rid),
      .m_axi_rdata(m_rdata),
      .m_axi_rresp(m_rresp),
      .m_axi_rlast(m_rlast),
      .db_tx_valid(db_tx_valid),
      .db_tx_ready(db_tx_ready),
      .db_tx_data(db_tx_data),
      .db_rx_valid(db_rx_valid),
      .db_rx_ready(db_rx_ready),
      .db_rx_data(db_rx_data),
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

  assign fc_tx_clk  = 1'b0;
  assign fc_tx_data = 1'b0;
  assign fc_tx_sync = 1'b0;
  initial if (BUILD != AZD_BUILD_D2D) $fatal(1, "TEST FAILED: D2D side in a bench built for C2C");
`else
  azd_c2c_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fc_clk(fc_clk),
      .fc_rst_n(fc_rst_n),
      .fc_rx_rst_n(fc_rx_rst_n),
      .phy_tx_data(phy_tx_data),
      .phy_rx_data(phy_rx_data),
      .phy_rx_lock(phy_rx_lock),
      .s0_axis_tvalid(s0_tvalid),
      .s0_axis_tready(s0_tready),
      .s0_axis_tdata(s0_tdata),
      .s0_axis_tkeep(s0_tkeep),
      .s0_axis_tlast(s0_tlast),
      .s0_axis_tdest(s0_tdest),
      .s0_chan_space(s0_space),
      .s1_axis_tvalid(s1_tvalid),
      .s1_axis_tready(s1_tready),
      .s1_axis_tdata(s1_tdata),
      .s1_axis_tkeep(s1_tkeep),
      .s1_axis_tlast(s1_tlast),
      .s1_axis_tdest(s1_tdest),
      .s1_chan_space(s1_space),
      .m0_axis_tvalid(m0_tvalid),
      .m0_axis_tready(m0_tready),
      .m0_axis_tdata(m0_tdata),
      .m0_axis_tkeep(m0_tkeep),
      .m0_axis_tlast(m0_tlast),
      .m0_axis_tdest(m0_tdest),
      .m0_axis_tuser(m0_tuser),
      .m0_chan_ready(m0_ready),
      .m1_axis_tvalid(m1_tvalid),
      .m1_axis_tready(m1_tready),
      .m1_axis_tdata(m1_tdata),
      .m1_axis_tkeep(m1_tkeep),
      .m1_axis_tlast(m1_tlast),
      .m1_axis_tdest(m1_tdest),
      .m1_axis_tuser(m1_tuser),
      .m1_chan_ready(m1_ready),
      .fc_tx_clk(fc_tx_clk),
      .fc_tx_data(fc_tx_data),
      .fc_tx_sync(fc_tx_sync),
      .fc_rx_clk(fc_rx_clk),
      .fc_rx_data(fc_rx_data),
      .fc_rx_sync(fc_rx_sync),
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

  // the C2C build has no tunnel and no doorbell, so their models see idle ports
  assign s_awready = 1'b0;
  assign s_wready = 1'b0;
  assign s_bvalid = 1'b0;
  assign s_bid = '0;
  assign s_bresp = '0;
  assign s_arready = 1'b0;
  assign s_rvalid = 1'b0;
  assign s_rid = '0;
  assign s_rdata = '0;
  assign s_rresp = '0;
  assign s_rlast = 1'b0;
  assign m_awvalid = 1'b0;
  assign m_awid = '0;
  assign m_awaddr = '0;
  assign m_awlen = '0;
  assign m_awsize = '0;
  assign m_awburst = '0;
  assign m_awlock = 1'b0;
  assign m_awcache = '0;
  assign m_awprot = '0;
  assign m_awqos = '0;
  assign m_wvalid = 1'b0;
  assign m_wdata = '0;
  assign m_wstrb = '0;
  assign m_wlast = 1'b0;
  assign m_bready = 1'b0;
  assign m_arvalid = 1'b0;
  assign m_arid = '0;
  assign m_araddr = '0;
  assign m_arlen = '0;
  assign m_arsize = '0;
  assign m_arburst = '0;
  assign m_arlock = 1'b0;
  assign m_arcache = '0;
  assign m_arprot = '0;
  assign m_arqos = '0;
  assign m_rready = 1'b0;
  assign db_tx_ready = 1'b0;
  assign db_rx_valid = 1'b0;
  assign db_rx_data = '0;
  initial if (BUILD != AZD_BUILD_C2C) $fatal(1, "TEST FAILED: C2C side in a bench built for D2D");
`endif

  azd_axis_src #(
      .DIR  (TxDir),
      .SLICE(0),
      .NAME ({NAME, ".src0"})
  ) src0 (
      .clk(clk),
      .dut_rst_n(dut_active),
      .tvalid(s0_tvalid),
      .tready(s0_tready),
      .tdata(s0_tdata),
      .tkeep(s0_tkeep),
      .tlast(s0_tlast),
      .tdest(s0_tdest),
      .chan_space(s0_space)
  );

  azd_axis_src #(
      .DIR  (TxDir),
      .SLICE(1),
      .NAME ({NAME, ".src1"})
  ) src1 (
      .clk(clk),
      .dut_rst_n(dut_active),
      .tvalid(s1_tvalid),
      .tready(s1_tready),
      .tdata(s1_tdata),
      .tkeep(s1_tkeep),
      .tlast(s1_tlast),
      .tdest(s1_tdest),
      .chan_space(s1_space)
  );

  azd_axis_sink #(
      .DIR  (RxDir),
      .SLICE(0),
      .NAME ({NAME, ".sink0"})
  ) sink0 (
      .clk(clk),
      .dut_rst_n(dut_active),
      .tvalid(m0_tvalid),
      .tready(m0_tready),
      .tdata(m0_tdata),
      .tkeep(m0_tkeep),
      .tlast(m0_tlast),
      .tdest(m0_tdest),
      .tuser(m0_tuser),
      .chan_ready(m0_ready)
  );

  azd_axis_sink #(
      .DIR  (RxDir),
      .SLICE(1),
      .NAME ({NAME, ".sink1"})
  ) sink1 (
      .clk(clk),
      .dut_rst_n(dut_active),
      .tvalid(m1_tvalid),
      .tready(m1_tready),
      .tdata(m1_tdata),
      .tkeep(m1_tkeep),
      .tlast(m1_tlast),
      .tdest(m1_tdest),
      .tuser(m1_tuser),
      .chan_ready(m1_ready)
  );

  azd_apb_master #(
      .NAME({NAME, ".apb"})
  ) apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  azd_axi_master #(
      .DIR (TxDir),
      .NAME({NAME, ".axi_master"})
  ) axi_master (
      .clk(clk),
      .dut_rst_n(dut_active),
      .awvalid(s_awvalid),
      .awready(s_awready),
      .awid(s_awid),
      .awaddr(s_awaddr),
      .awlen(s_awlen),
      .awsize(s_awsize),
      .awburst(s_awburst),
      .awlock(s_awlock),
      .awcache(s_awcache),
      .awprot(s_awprot),
      .awqos(s_awqos),
      .wvalid(s_wvalid),
      .wready(s_wready),
      .wdata(s_wdata),
      .wstrb(s_wstrb),
      .wlast(s_wlast),
      .bvalid(s_bvalid),
      .bready(s_bready),
      .bid(s_bid),
      .bresp(s_bresp),
      .arvalid(s_arvalid),
      .arready(s_arready),
      .arid(s_arid),
      .araddr(s_araddr),
      .arlen(s_arlen),
      .arsize(s_arsize),
      .arburst(s_arburst),
      .arlock(s_arlock),
      .arcache(s_arcache),
      .arprot(s_arprot),
      .arqos(s_arqos),
      .rvalid(s_rvalid),
      .rready(s_rready),
      .rid(s_rid),
      .rdata(s_rdata),
      .rresp(s_rresp),
      .rlast(s_rlast)
  );

  azd_axi_slave #(
      .DIR (RxDir),
      .NAME({NAME, ".axi_slave"})
  ) axi_slave (
      .clk(clk),
      .dut_rst_n(dut_active),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .awid(m_awid),
      .awaddr(m_awaddr),
      .awlen(m_awlen),
      .awsize(m_awsize),
      .awburst(m_awburst),
      .awlock(m_awlock),
      .awcache(m_awcache),
      .awprot(m_awprot),
      .awqos(m_awqos),
      .wvalid(m_wvalid),
      .wready(m_wready),
      .wdata(m_wdata),
      .wstrb(m_wstrb),
      .wlast(m_wlast),
      .bvalid(m_bvalid),
      .bready(m_bready),
      .bid(m_bid),
      .bresp(m_bresp),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .arid(m_arid),
      .araddr(m_araddr),
      .arlen(m_arlen),
      .arsize(m_arsize),
      .arburst(m_arburst),
      .arlock(m_arlock),
      .arcache(m_arcache),
      .arprot(m_arprot),
      .arqos(m_arqos),
      .rvalid(m_rvalid),
      .rready(m_rready),
      .rid(m_rid),
      .rdata(m_rdata),
      .rresp(m_rresp),
      .rlast(m_rlast)
  );

  azd_db_model #(
      .DIR (TxDir),
      .NAME({NAME, ".doorbell"})
  ) doorbell (
      .clk(clk),
      .dut_rst_n(dut_active),
      .tx_valid(db_tx_valid),
      .tx_ready(db_tx_ready),
      .tx_data(db_tx_data),
      .rx_valid(db_rx_valid),
      .rx_ready(db_rx_ready),
      .rx_data(db_rx_data)
  );

  // reset values while the core is in reset, known values after
  int reset_errors = 0;
  int x_errors = 0;
  bit port_checks = 1;

  function automatic void reset_fail(string what);
    reset_errors++;
    tb_error($sformatf("%s: %s not at its reset value while the core is in reset", NAME, what));
  endfunction

  // flops behind an asynchronous reset that is low from time zero reset at the first clock edge
  bit power_on_edge = 1;
  always @(posedge clk) begin
    if (!port_checks || (power_on_edge && !rst_n)) begin
      if (!rst_n) power_on_edge = 0;
    end else if (!dut_active) begin
      if ({s0_tready, s1_tready, s0_space, s1_space, m0_tvalid, m1_tvalid} != '0)
        reset_fail("packet port ready, valid or chan_space");
      if ({s_awready, s_wready, s_bvalid, s_arready, s_rvalid, m_awvalid, m_wvalid, m_bready, m_arvalid,
           m_rready} != '0)
        reset_fail("AXI ready or valid");
      if ({db_tx_ready, db_rx_valid} != '0) reset_fail("doorbell ready or valid");
      if (irq || pready !== 1'b1 || pslverr != (psel && penable) || prdata != '0)
        reset_fail(
            $sformatf(
            "APB or irq (irq %0d pready %0d pslverr %0d prdata %h)", irq, pready, pslverr, prdata));
      if (phy_tx_data != '0) reset_fail("phy_tx_data");
    end else if ($isunknown(
            {
                       s0_tready,
                       s1_tready,
                       s0_space,
                       s1_space,
                       m0_tvalid,
                       m1_tvalid,
                       s_awready,
                       s_wready,
                       s_bvalid,
                       s_arready,
                       s_rvalid,
                       m_awvalid,
                       m_wvalid,
                       m_bready,
                       m_arvalid,
                       m_rready,
                       db_tx_ready,
                       db_rx_valid,
                       pready,
                       pslverr,
                       irq
                     }
        ) || (m0_tvalid && $isunknown(
            {m0_tlast, m0_tdest, m0_tkeep, m0_tuser}
        )) || (m1_tvalid && $isunknown(
            {m1_tlast, m1_tdest, m1_tkeep, m1_tuser}
        )) || $isunknown(
            phy_tx_data
        )) begin
      x_errors++;
      tb_error($sformatf("%s: unknown value on a control output after reset", NAME));
    end
  end

  // out-of-band pins stay 0 while their own domain is in reset, and are known after
  if (BUILD == AZD_BUILD_C2C) begin : g_fc_checks
    bit fc_power_on = 1;
    always @(fc_clk) begin
      if (!fc_rst_n) fc_power_on = 0;
      if (port_checks && !fc_power_on) begin
        if (fc_release_count < 2 && {fc_tx_data, fc_tx_sync} !== 2'b00)
          reset_fail("FC_DATA or FC_SYNC");
        else if (fc_release_count >= 2 && $isunknown({fc_tx_data, fc_tx_sync})) begin
          x_errors++;
          tb_error($sformatf("%s: unknown value on FC_DATA or FC_SYNC after reset", NAME));
        end
      end
    end
  end

endmodule
