module azd_tx_sched_queue_env (
    input clk,
    input rst_n
);
  // packet records of the slice and protocol queues
  (* anyseq *) wire [383:0] txq0_bytes, txq1_bytes, txq0_bytes2, txq1_bytes2;
  (* anyseq *) wire [31:0] txq0_end, txq1_end, txq0_end2, txq1_end2;
  (* anyseq *) wire [11:0] axq_bytes, axc_bytes;
  (* anyseq *) wire axq_end, axc_end;
  wire trigger;

  // a queue leaves reset with the scheduler and shows a write two cycles after it
  reg  first_after_q = 1'b1;
  always @(posedge clk) first_after_q <= !rst_n;
  always @* begin
    if (!rst_n || first_after_q) begin
      assume (txq0_bytes == 0 && txq1_bytes == 0 && txq0_bytes2 == 0 && txq1_bytes2 == 0);
      assume (txq0_end == 0 && txq1_end == 0 && txq0_end2 == 0 && txq1_end2 == 0);
      assume (axq_bytes == 0 && axc_bytes == 0 && !axq_end && !axc_end);
    end
  end

  // the miter built by the proof script, every other input free
  miter u_miter (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .in_txq0_rec_bytes(txq0_bytes),
      .in_txq1_rec_bytes(txq1_bytes),
      .in_txq0_rec2_bytes(txq0_bytes2),
      .in_txq1_rec2_bytes(txq1_bytes2),
      .in_txq0_rec_end(txq0_end),
      .in_txq1_rec_end(txq1_end),
      .in_txq0_rec2_end(txq0_end2),
      .in_txq1_rec2_end(txq1_end2),
      .in_axq_rec_bytes(axq_bytes),
      .in_axc_rec_bytes(axc_bytes),
      .in_axq_rec_end(axq_end),
      .in_axc_rec_end(axc_end),
      .trigger(trigger)
  );
endmodule
