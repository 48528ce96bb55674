module azd_msg (
    clk,
    rst_n,
    cw_valid,
    cw_data,
    cw_seg_v,
    cw_seg_ch,
    cw_seg_lo,
    cw_seg_n,
    cw_seg_first,
    cw_seg_sop,
    cw_seg_last,
    cw_seg_eop,
    cw_seg_err,
    cw_abort,
    msg_room,
    msg_rx_words,
    lm_peer_reset,
    db_tx_valid,
    db_tx_ready,
    db_tx_data,
    mg_tx_valid,
    mg_tx_data,
    pk_mg_ready,
    db_rx_valid,
    db_rx_ready,
    db_rx_data
);

  `include "azd_defs.vh"

  localparam integer SEGS = 3;
  localparam integer N_W = AZD_POS_W + 1;
  localparam integer CNT_W = 14;

  input wire clk;
  input wire rst_n;
  input wire cw_valid;
  input wire [AZD_BEAT_W-1:0] cw_data;
  input wire [SEGS-1:0] cw_seg_v;
  input wire [SEGS*AZD_CH_W-1:0] cw_seg_ch;
  input wire [SEGS*AZD_POS_W-1:0] cw_seg_lo;
  input wire [SEGS*N_W-1:0] cw_seg_n;
  input wire [SEGS-1:0] cw_seg_first;
  input wire [SEGS-1:0] cw_seg_sop;
  // a message is one word, so burst ends and error flags carry nothing for it
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SEGS-1:0] cw_seg_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SEGS-1:0] cw_seg_eop;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SEGS-1:0] cw_seg_err;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cw_abort;
  output wire msg_room;
  output wire [CNT_W-1:0] msg_rx_words;
  input wire lm_peer_reset;
  input wire db_tx_valid;
  output reg db_tx_ready;
  input wire [AZD_DB_W-1:0] db_tx_data;
  output reg mg_tx_valid;
  output reg [AZD_DB_W-1:0] mg_tx_data;
  input wire pk_mg_ready;
  output reg db_rx_valid;
  input wire db_rx_ready;
  output reg [AZD_DB_W-1:0] db_rx_data;

  // send register, handed to the packer's message slot
  wire mg_take = db_tx_valid && db_tx_ready;
  wire mg_give = mg_tx_valid && pk_mg_ready;
  wire mg_full_next = (mg_tx_valid && !mg_give) || mg_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_tx_valid <= 1'b0;
      mg_tx_data  <= {AZD_DB_W{1'b0}};
      db_tx_ready <= 1'b0;
    end else begin
      mg_tx_valid <= mg_full_next;
      if (mg_take) mg_tx_data <= db_tx_data;
      db_tx_ready <= !mg_full_next;
    end
  end

  // receive buffer, one message per word
  wire mr_valid;
  wire [AZD_DB_W-1:0] mr_head;
  wire mr_pop = mr_valid && (!db_rx_valid || db_rx_ready) && !lm_peer_reset;

  azd_msg_rxbuf #(
      .DEPTH(AZD_MSG_DEPTH)
  ) u_msg_buf (
      .clk(clk),
      .rst_n(rst_n),
      .cw_valid(cw_valid),
      .cw_data(cw_data),
      .cw_seg_v(cw_seg_v),
      .cw_seg_ch(cw_seg_ch),
      .cw_seg_lo(cw_seg_lo),
      .cw_seg_n(cw_seg_n),
      .cw_seg_first(cw_seg_first),
      .cw_seg_sop(cw_seg_sop),
      .cw_seg_eop(cw_seg_eop),
      .cw_abort(cw_abort),
      .mb_room(msg_room),
      .mb_words(msg_rx_words),
      .mb_rd_valid(mr_valid),
      .mb_rd_data(mr_head),
      .mb_rd_pop(mr_pop),
      .mb_flush(lm_peer_reset)
  );

  // receive register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_rx_valid <= 1'b0;
      db_rx_data  <= {AZD_DB_W{1'b0}};
    end else if (mr_pop) begin
      db_rx_valid <= 1'b1;
      db_rx_data  <= mr_head;
    end else if (db_rx_ready) begin
      db_rx_valid <= 1'b0;
    end
  end

endmodule
