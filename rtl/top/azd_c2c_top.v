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
      .clk(clk),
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

  azd_core #(
      .BUILD(AZD_BUILD_C2C),
      .LANES(AZD_LANES_C2C)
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

endmodule
