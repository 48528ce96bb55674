module azd_axi_master
  import azd_tb_pkg::*;
  import azd_ref_pkg::*;
#(
    parameter int DIR = 0,
    parameter string NAME = "axi_master"
) (
    input logic clk,
    output logic awvalid,
    input logic awready,
    output logic [AZD_AXI_ID_W-1:0] awid,
    output logic [AZD_AXI_ADDR_W-1:0] awaddr,
    output logic [AZD_AXI_LEN_W-1:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic wvalid,
    input logic wready,
    output logic [AZD_AXI_DATA_W-1:0] wdata,
    output logic [AZD_AXI_STRB_W-1:0] wstrb,
    output logic wlast,
    input logic bvalid,
    output logic bready,
    input logic [AZD_AXI_ID_W-1:0] bid,
    input logic [1:0] bresp,
    output logic arvalid,
    input logic arready,
    output logic [AZD_AXI_ID_W-1:0] arid,
    output logic [AZD_AXI_ADDR_W-1:0] araddr,
    output logic [AZD_AXI_LEN_W-1:0] arlen,
    output logic [2:0] arsize,
    output logic [1:0] arburst,
    input logic rvalid,
    output logic rready,
    input logic [AZD_AXI_ID_W-1:0] rid,
    input logic [AZD_AXI_DATA_W-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast
);

  localparam int BeatBytes = AZD_AXI_DATA_W / 8;
  localparam bit [2:0] FullSize = 3'd6;
  localparam bit [1:0] Incr = 2'b01;

  int errors;
  longint unsigned writes;
  longint unsigned reads;
  bit expect_slverr;

  initial begin
    errors = 0;
    writes = 0;
    reads = 0;
    expect_slverr = 0;
    awvalid = 0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = FullSize;
    awburst = Incr;
    wvalid = 0;
    wdata = '0;
    wstrb = '0;
    wlast = 0;
    bready = 0;
    arvalid = 0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = FullSize;
    arburst = Incr;
    rready = 0;
  end

  function automatic void fail(string what);
    errors++;
    tb_error($sformatf("%s: %s", NAME, what));
  endfunction

  // full-width incrementing write of random data, recorded in the reference model on OKAY
  task automatic write(input int id, input longint unsigned address, input int beats);
    bit [AZD_AXI_DATA_W-1:0] beat_data[$];
    for (int b = 0; b < beats; b++) beat_data.push_back({16{$urandom}});
    @(posedge clk);
    awvalid <= 1;
    awid <= AZD_AXI_ID_W'(id);
    awaddr <= AZD_AXI_ADDR_W'(address);
    awlen <= AZD_AXI_LEN_W'(beats - 1);
    do @(posedge clk); while (!awready);
    awvalid <= 0;
    for (int b = 0; b < beats; b++) begin
      wvalid <= 1;
      wdata  <= beat_data[b];
      wstrb  <= '1;
      wlast  <= b == beats - 1;
      do @(posedge clk); while (!wready);
    end
    wvalid <= 0;
    wlast  <= 0;
    bready <= 1;
    do @(posedge clk); while (!bvalid);
    bready <= 0;
    if (bid != AZD_AXI_ID_W'(id)) fail($sformatf("BID %0d for write id %0d", bid, id));
    if (bresp == 2'b00) begin
      for (int b = 0; b < beats; b++)
      for (int i = 0; i < BeatBytes; i++)
      refm.axi_write(DIR, address + b * BeatBytes + i, beat_data[b][8*i+:8]);
    end else if (!expect_slverr) fail($sformatf("BRESP %0d for write id %0d", bresp, id));
    writes++;
  endtask

  task automatic read(input int id, input longint unsigned address, input int beats);
    @(posedge clk);
    arvalid <= 1;
    arid <= AZD_AXI_ID_W'(id);
    araddr <= AZD_AXI_ADDR_W'(address);
    arlen <= AZD_AXI_LEN_W'(beats - 1);
    do @(posedge clk); while (!arready);
    arvalid <= 0;
    rready  <= 1;
    for (int b = 0; b < beats; b++) begin
      do @(posedge clk); while (!rvalid);
      if (rid != AZD_AXI_ID_W'(id)) fail($sformatf("RID %0d for read id %0d", rid, id));
      if (rlast != (b == beats - 1))
        fail($sformatf("RLAST %0d on beat %0d of %0d", rlast, b, beats));
      if (rresp != 2'b00) begin
        if (!expect_slverr) fail($sformatf("RRESP %0d for read id %0d", rresp, id));
      end else
        for (int i = 0; i < BeatBytes; i++)
        if (rdata[8*i+:8] != refm.axi_read(DIR, address + b * BeatBytes + i))
          fail($sformatf(
               "read id %0d address %h beat %0d byte %0d: %h, expected %h",
               id,
               address,
               b,
               i,
               rdata[8*i+:8],
               refm.axi_read(
                   DIR, address + b * BeatBytes + i
               )
               ));
    end
    rready <= 0;
    reads++;
  endtask

endmodule
