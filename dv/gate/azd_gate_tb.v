`timescale 1ps / 1ps

module azd_gate_tb;

  `include "azd_defs.vh"
  `include "azd_regmap.vh"

  localparam integer LANES = AZD_LANES_C2C;
  localparam integer HALF_PERIOD = 1389;
  localparam integer FC_HALF_PERIOD = 5556;
  localparam integer RESET_CYCLES = 8;
  localparam integer KNOWN_LIMIT = 2;
  localparam integer RUN_CYCLES = 600;
  localparam [31:0] ID_VALUE = 32'h415A_4432;

  reg clk = 1'b0;
  reg fc_clk = 1'b0;
  reg rst_n = 1'b1;
  reg fc_rst_n = 1'b1;
  reg fc_rx_rst_n = 1'b1;

  always #HALF_PERIOD clk = ~clk;
  always #FC_HALF_PERIOD fc_clk = ~fc_clk;

  // lanes and out-of-band pins looped back to the same adapter
  wire [LANES*AZD_WORD_W-1:0] phy_tx_data;
  wire fc_tx_clk;
  wire fc_tx_data;
  wire fc_tx_sync;

  wire s0_axis_tready;
  wire [AZD_SLICE_CHANNELS-1:0] s0_chan_space;
  wire s1_axis_tready;
  wire [AZD_SLICE_CHANNELS-1:0] s1_chan_space;
  wire m0_axis_tvalid;
  wire [AZD_AXIS_DATA_W-1:0] m0_axis_tdata;
  wire [AZD_AXIS_KEEP_W-1:0] m0_axis_tkeep;
  wire m0_axis_tlast;
  wire [AZD_TDEST_W-1:0] m0_axis_tdest;
  wire m0_axis_tuser;
  wire m1_axis_tvalid;
  wire [AZD_AXIS_DATA_W-1:0] m1_axis_tdata;
  wire [AZD_AXIS_KEEP_W-1:0] m1_axis_tkeep;
  wire m1_axis_tlast;
  wire [AZD_TDEST_W-1:0] m1_axis_tdest;
  wire m1_axis_tuser;

  reg psel = 1'b0;
  reg penable = 1'b0;
  reg [AZD_APB_ADDR_W-1:0] paddr = {AZD_APB_ADDR_W{1'b0}};
  wire [AZD_APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  azd_c2c_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fc_clk(fc_clk),
      .fc_rst_n(fc_rst_n),
      .fc_rx_rst_n(fc_rx_rst_n),
      .phy_tx_data(phy_tx_data),
      .phy_rx_data(phy_tx_data),
      .phy_rx_lock({LANES{1'b1}}),
      .s0_axis_tvalid(1'b0),
      .s0_axis_tready(s0_axis_tready),
      .s0_axis_tdata({AZD_AXIS_DATA_W{1'b0}}),
      .s0_axis_tkeep({AZD_AXIS_KEEP_W{1'b0}}),
      .s0_axis_tlast(1'b0),
      .s0_axis_tdest({AZD_TDEST_W{1'b0}}),
      .s0_chan_space(s0_chan_space),
      .s1_axis_tvalid(1'b0),
      .s1_axis_tready(s1_axis_tready),
      .s1_axis_tdata({AZD_AXIS_DATA_W{1'b0}}),
      .s1_axis_tkeep({AZD_AXIS_KEEP_W{1'b0}}),
      .s1_axis_tlast(1'b0),
      .s1_axis_tdest({AZD_TDEST_W{1'b0}}),
      .s1_chan_space(s1_chan_space),
      .m0_axis_tvalid(m0_axis_tvalid),
      .m0_axis_tready(1'b1),
      .m0_axis_tdata(m0_axis_tdata),
      .m0_axis_tkeep(m0_axis_tkeep),
      .m0_axis_tlast(m0_axis_tlast),
      .m0_axis_tdest(m0_axis_tdest),
      .m0_axis_tuser(m0_axis_tuser),
      .m0_chan_ready({AZD_SLICE_CHANNELS{1'b1}}),
      .m1_axis_tvalid(m1_axis_tvalid),
      .m1_axis_tready(1'b1),
      .m1_axis_tdata(m1_axis_tdata),
      .m1_axis_tkeep(m1_axis_tkeep),
      .m1_axis_tlast(m1_axis_tlast),
      .m1_axis_tdest(m1_axis_tdest),
      .m1_axis_tuser(m1_axis_tuser),
      .m1_chan_ready({AZD_SLICE_CHANNELS{1'b1}}),
      .fc_tx_clk(fc_tx_clk),
      .fc_tx_data(fc_tx_data),
      .fc_tx_sync(fc_tx_sync),
      .fc_rx_clk(fc_tx_clk),
      .fc_rx_data(fc_tx_data),
      .fc_rx_sync(fc_tx_sync),
      .psel(psel),
      .penable(penable),
      .pwrite(1'b0),
      .paddr(paddr),
      .pwdata({AZD_APB_DATA_W{1'b0}}),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // control outputs of the core clock, stream side fields only while valid
  wire [2*AZD_SLICE_CHANNELS+6:0] core_control = {
    s0_axis_tready,
    s0_chan_space,
    s1_axis_tready,
    s1_chan_space,
    m0_axis_tvalid,
    m1_axis_tvalid,
    pready,
    pslverr,
    irq
  };
  wire m0_fields_unknown = m0_axis_tvalid &&
      (^{m0_axis_tkeep, m0_axis_tlast, m0_axis_tdest, m0_axis_tuser} === 1'bx);
  wire m1_fields_unknown = m1_axis_tvalid &&
      (^{m1_axis_tkeep, m1_axis_tlast, m1_axis_tdest, m1_axis_tuser} === 1'bx);

  integer errors = 0;
  integer checked = 0;
  integer fc_checked = 0;
  integer core_edges = 0;
  integer fc_edges = 0;
  reg core_armed = 1'b0;
  reg fc_armed = 1'b0;

  // edges of each clock since its reset was released
  always @(posedge clk or negedge rst_n)
    if (!rst_n) core_edges <= 0;
    else core_edges <= core_edges + 1;

  always @(posedge fc_clk or negedge fc_rst_n)
    if (!fc_rst_n) fc_edges <= 0;
    else fc_edges <= fc_edges + 1;

  always @(negedge clk) begin
    if (core_armed && rst_n && core_edges >= KNOWN_LIMIT) begin
      checked = checked + 1;
      if (^core_control === 1'bx || ^phy_tx_data === 1'bx || m0_fields_unknown ||
          m1_fields_unknown) begin
        errors = errors + 1;
        if (errors <= 10)
          $display(
              "cycle %0d after reset: unknown control output, stream %b lanes %b",
              core_edges,
              core_control,
              ^phy_tx_data
          );
      end
    end
  end

  always @(negedge fc_clk) begin
    if (fc_armed && fc_rst_n && fc_edges >= KNOWN_LIMIT) begin
      fc_checked = fc_checked + 1;
      if (^{fc_tx_clk, fc_tx_data, fc_tx_sync} === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10)
          $display(
              "fc_clk edge %0d after reset: unknown out-of-band output %b",
              fc_edges,
              {
                fc_tx_clk, fc_tx_data, fc_tx_sync
              }
          );
      end
    end
  end

  task apb_read;
    input [AZD_APB_ADDR_W-1:0] address;
    output [AZD_APB_DATA_W-1:0] data;
    begin
      @(posedge clk);
      #1;
      psel  = 1'b1;
      paddr = address;
      @(posedge clk);
      #1;
      penable = 1'b1;
      @(posedge clk);
      while (pready !== 1'b1) @(posedge clk);
      data = prdata;
      if (pslverr !== 1'b0) begin
        errors = errors + 1;
        $display("APB read of %h: pslverr %b", address, pslverr);
      end
      #1;
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  reg [AZD_APB_DATA_W-1:0] value;

  initial begin
    // every flop starts unknown; all three resets asserted together, then released
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    fc_rst_n = 1'b0;
    fc_rx_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge fc_clk);
    #(HALF_PERIOD / 3);
    rst_n = 1'b1;
    fc_rst_n = 1'b1;
    fc_rx_rst_n = 1'b1;
    core_armed = 1'b1;
    fc_armed = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);

    // registers read back over APB
    apb_read(AZD_REG_ID, value);
    if (value !== ID_VALUE) begin
      errors = errors + 1;
      $display("ID reads %h, expected %h", value, ID_VALUE);
    end
    apb_read(AZD_REG_BUILD, value);
    if (value[0] !== 1'b1 || value[12:8] !== LANES[4:0]) begin
      errors = errors + 1;
      $display("BUILD reads %h, expected C2C with %0d lanes", value, LANES);
    end
    repeat (4) @(posedge clk);

    $display("%0d core cycles and %0d fc_clk cycles checked from cycle %0d after reset", checked,
             fc_checked, KNOWN_LIMIT);
    if (checked < RUN_CYCLES - KNOWN_LIMIT || fc_checked == 0) begin
      errors = errors + 1;
      $display("too few cycles checked");
    end
    if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
