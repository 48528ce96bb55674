module azd_axi_slave
  import azd_tb_pkg::*;
#(
    parameter string NAME = "axi_slave"
) (
    input logic clk,
    input logic dut_rst_n,
    input logic awvalid,
    output logic awready,
    input logic [AZD_AXI_ID_W-1:0] awid,
    input logic [AZD_AXI_ADDR_W-1:0] awaddr,
    input logic [AZD_AXI_LEN_W-1:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic wvalid,
    output logic wready,
    input logic [AZD_AXI_DATA_W-1:0] wdata,
    input logic [AZD_AXI_STRB_W-1:0] wstrb,
    input logic wlast,
    output logic bvalid,
    input logic bready,
    output logic [AZD_AXI_ID_W-1:0] bid,
    output logic [1:0] bresp,
    input logic arvalid,
    output logic arready,
    input logic [AZD_AXI_ID_W-1:0] arid,
    input logic [AZD_AXI_ADDR_W-1:0] araddr,
    input logic [AZD_AXI_LEN_W-1:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    output logic rvalid,
    input logic rready,
    output logic [AZD_AXI_ID_W-1:0] rid,
    output logic [AZD_AXI_DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast
);

  localparam int BeatBytes = AZD_AXI_DATA_W / 8;

  int ready_permille;
  bit [7:0] memory[longint unsigned];
  longint unsigned aw_address[$];
  int aw_id[$];
  int aw_beats[$];
  int w_beat;
  int b_pending[$];
  longint unsigned ar_address[$];
  int ar_id[$];
  int ar_beats[$];
  int r_beat;
  longint unsigned writes;
  longint unsigned reads;
  int errors;

  initial begin
    ready_permille = 1000;
    w_beat = 0;
    r_beat = 0;
    writes = 0;
    reads = 0;
    errors = 0;
    awready = 0;
    wready = 0;
    bvalid = 0;
    bid = '0;
    bresp = '0;
    arready = 0;
    rvalid = 0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 0;
  end

  function automatic bit [AZD_AXI_DATA_W-1:0] read_beat(longint unsigned address);
    bit [AZD_AXI_DATA_W-1:0] value;
    for (int i = 0; i < BeatBytes; i++)
    value[8*i+:8] = memory.exists(address + i) ? memory[address+i] : 8'h00;
    return value;
  endfunction

  always @(posedge clk) begin
    if (dut_rst_n) begin
      if (awvalid && awready) begin
        aw_address.push_back(longint'(awaddr));
        aw_id.push_back(int'(awid));
        aw_beats.push_back(int'(awlen) + 1);
        if (awsize != 3'd6 || awburst != 2'b01) begin
          errors++;
          tb_error($sformatf("%s: unexpected AWSIZE %0d AWBURST %0d", NAME, awsize, awburst));
        end
      end
      if (wvalid && wready) begin
        if (aw_address.size() == 0) begin
          errors++;
          tb_error($sformatf("%s: write data before its address", NAME));
        end else begin
          for (int i = 0; i < BeatBytes; i++)
          if (wstrb[i]) memory[aw_address[0]+w_beat*BeatBytes+i] = wdata[8*i+:8];
          w_beat++;
          if (wlast != (w_beat == aw_beats[0])) begin
            errors++;
            tb_error($sformatf("%s: WLAST %0d on beat %0d of %0d", NAME, wlast, w_beat, aw_beats[0]
                     ));
          end
          if (w_beat == aw_beats[0]) begin
            b_pending.push_back(aw_id[0]);
            void'(aw_address.pop_front());
            void'(aw_id.pop_front());
            void'(aw_beats.pop_front());
            w_beat = 0;
            writes++;
          end
        end
      end
      if (bvalid && bready) bvalid <= 0;
      if ((!bvalid || bready) && b_pending.size() > 0 && !(bvalid && !bready)) begin
        bvalid <= 1;
        bid <= AZD_AXI_ID_W'(b_pending.pop_front());
        bresp <= 2'b00;
      end
      if (arvalid && arready) begin
        ar_address.push_back(longint'(araddr));
        ar_id.push_back(int'(arid));
        ar_beats.push_back(int'(arlen) + 1);
      end
      if (!rvalid || rready) begin
        if (ar_address.size() > 0 && $urandom_range(999) < ready_permille) begin
          rvalid <= 1;
          rid <= AZD_AXI_ID_W'(ar_id[0]);
          rdata <= read_beat(ar_address[0] + r_beat * BeatBytes);
          rresp <= 2'b00;
          rlast <= r_beat + 1 == ar_beats[0];
          r_beat++;
          if (r_beat == ar_beats[0]) begin
            void'(ar_address.pop_front());
            void'(ar_id.pop_front());
            void'(ar_beats.pop_front());
            r_beat = 0;
            reads++;
          end
        end else rvalid <= 0;
      end
    end else begin
      bvalid <= 0;
      rvalid <= 0;
      b_pending.delete();
      aw_address.delete();
      aw_id.delete();
      aw_beats.delete();
      ar_address.delete();
      ar_id.delete();
      ar_beats.delete();
      w_beat = 0;
      r_beat = 0;
    end
    awready <= $urandom_range(999) < ready_permille;
    wready  <= $urandom_range(999) < ready_permille;
    arready <= $urandom_range(999) < ready_permille;
  end

endmodule
