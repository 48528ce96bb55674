module azd_lane_tx_chk (
    input logic clk,
    input logic rst_n,
    input logic [8:0] disparity,
    input logic [1:0] framing,
    input logic adv,
    input logic payload_take,
    input logic take_nxt,
    input logic mf_start_nxt
);

  localparam int DispBound = 96;
  localparam int CadenceCycles = 67;
  localparam int CadenceTakes = 64;

  // The core reset comes through a synchronizer that holds an unknown value
  // until its first clock edge, so nothing is checked before a reset is seen.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // running disparity
  a_disparity_bound :
  assert property ($signed(
      disparity
  ) <= $signed(
      9'(DispBound)
  ) && $signed(
      disparity
  ) >= -$signed(
      9'(DispBound)
  ));

  a_framing_valid :
  assert property (framing == 2'b01 || framing == 2'b10);

  // gearbox cadence
  a_no_double_gap :
  assert property (!adv |=> adv);

  int window_cycles;
  int window_takes;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_cycles <= 0;
      window_takes  <= 0;
    end else if (window_cycles == CadenceCycles - 1) begin
      window_cycles <= 0;
      window_takes  <= 0;
    end else begin
      window_cycles <= window_cycles + 1;
      window_takes  <= window_takes + int'(adv);
    end
  end

  a_takes_per_window :
  assert property (window_cycles == CadenceCycles - 1 |-> window_takes + int'(adv) == CadenceTakes);

  // take prediction
  a_take_nxt_ahead :
  assert property (take_nxt |=> payload_take);

  a_take_predicted :
  assert property (payload_take |-> $past(take_nxt));

  a_mf_start_with_take :
  assert property (mf_start_nxt |-> take_nxt);

endmodule

bind azd_lane_tx azd_lane_tx_chk u_lane_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .disparity(ltx_disparity),
    .framing(ltx_framed_s4[AZD_BLOCK_W-2:AZD_WORD_W]),
    .adv(ltx_adv_q),
    .payload_take(ltx_adv_q && (ltx_kind_q == KIND_PAYLOAD)),
    .take_nxt(ltx_take_nxt),
    .mf_start_nxt(ltx_mf_start_nxt)
);
