module azd_axi_hs_chk #(
    parameter int AW_W = 79,
    parameter int W_W  = 577,
    parameter int B_W  = 8,
    parameter int R_W  = 521
) (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic [AW_W-1:0] aw,
    input logic wvalid,
    input logic wready,
    input logic [W_W-1:0] w,
    input logic bvalid,
    input logic bready,
    input logic [B_W-1:0] b,
    input logic arvalid,
    input logic arready,
    input logic [AW_W-1:0] ar,
    input logic rvalid,
    input logic rready,
    input logic [R_W-1:0] r
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a transfer once offered holds still until taken
  a_aw_hold :
  assert property (awvalid && !awready |=> awvalid && $stable(aw));

  a_w_hold :
  assert property (wvalid && !wready |=> wvalid && $stable(w));

  a_b_hold :
  assert property (bvalid && !bready |=> bvalid && $stable(b));

  a_ar_hold :
  assert property (arvalid && !arready |=> arvalid && $stable(ar));

  a_r_hold :
  assert property (rvalid && !rready |=> rvalid && $stable(r));

endmodule
