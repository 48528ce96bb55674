module azd_apb_master
  import azd_tb_pkg::*;
#(
    parameter string NAME = "apb"
) (
    input logic clk,
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [AZD_APB_ADDR_W-1:0] paddr,
    output logic [AZD_APB_DATA_W-1:0] pwdata,
    input logic [AZD_APB_DATA_W-1:0] prdata,
    input logic pready,
    input logic pslverr
);

  int errors;
  bit busy;

  initial begin
    errors = 0;
    busy = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
  end

  // setup phase starts in the current cycle, so a caller can place it right after a reset edge
  task automatic access_now(input bit write, input bit [AZD_APB_ADDR_W-1:0] address,
                            input bit [AZD_APB_DATA_W-1:0] wdata,
                            output bit [AZD_APB_DATA_W-1:0] rdata, output bit slverr);
    while (busy) @(posedge clk);
    busy = 1;
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= address;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1;
    do @(posedge clk); while (!pready);
    rdata  = prdata;
    slverr = pslverr;
    psel <= 0;
    penable <= 0;
    pwrite <= 0;
    busy = 0;
  endtask

  task automatic write(input bit [AZD_APB_ADDR_W-1:0] address,
                       input bit [AZD_APB_DATA_W-1:0] wdata);
    bit [AZD_APB_DATA_W-1:0] rdata;
    bit slverr;
    @(posedge clk);
    access_now(1, address, wdata, rdata, slverr);
    if (slverr) begin
      errors++;
      tb_error($sformatf("%s: PSLVERR on write of %h to %h", NAME, wdata, address));
    end
  endtask

  task automatic read(input bit [AZD_APB_ADDR_W-1:0] address,
                      output bit [AZD_APB_DATA_W-1:0] rdata);
    bit slverr;
    @(posedge clk);
    access_now(0, address, '0, rdata, slverr);
    if (slverr) begin
      errors++;
      tb_error($sformatf("%s: PSLVERR on read of %h", NAME, address));
    end
  endtask

  task automatic read_err(input bit [AZD_APB_ADDR_W-1:0] address,
                          output bit [AZD_APB_DATA_W-1:0] rdata, output bit slverr);
    @(posedge clk);
    access_now(0, address, '0, rdata, slverr);
  endtask

  // read until (value & mask) == expected or the cycle limit passes
  task automatic poll(input bit [AZD_APB_ADDR_W-1:0] address, input bit [AZD_APB_DATA_W-1:0] mask,
                      input bit [AZD_APB_DATA_W-1:0] expected, input int max_cycles,
                      output bit found);
    bit [AZD_APB_DATA_W-1:0] rdata;
    int spent;
    found = 0;
    spent = 0;
    while (!found && spent < max_cycles) begin
      read(address, rdata);
      found = (rdata & mask) == expected;
      spent += 2;
      if (!found) repeat (16) @(posedge clk);
      spent += 16;
    end
  endtask

endmodule
