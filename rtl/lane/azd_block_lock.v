module azd_block_lock (
    clk,
    rst_n,
    blk_phy_lock,
    blk_relock,
    blk_valid,
    blk_header,
    blk_slipped,
    blk_slip,
    blk_lock,
    blk_ev_loss
);
  `include "azd_defs.vh"
  `include "azd_link.vh"

  localparam integer CNT_W = 7;
  localparam integer GOOD_LAST_INT = AZD_BLK_LOCK_GOOD - 1;
  localparam [CNT_W-1:0] GOOD_LAST = GOOD_LAST_INT[CNT_W-1:0];
  localparam [CNT_W-1:0] BAD_LIMIT = AZD_BLK_UNLOCK_BAD[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire blk_phy_lock;
  input wire blk_relock;
  input wire blk_valid;
  input wire [1:0] blk_header;
  input wire blk_slipped;
  output reg blk_slip;
  output reg blk_lock;
  output reg blk_ev_loss;

  reg [CNT_W-1:0] blk_good_q;
  reg [AZD_BLK_UNLOCK_WINDOW-1:0] blk_history_q;
  reg [CNT_W-1:0] blk_bad_q;
  reg blk_wait_q;

  // framing 01 or 10
  wire blk_header_bad = !(^blk_header);

  // invalid headers among the last 64 blocks, this one included
  wire [CNT_W-1:0] blk_bad_next = blk_bad_q + {{CNT_W - 1{1'b0}}, blk_header_bad} -
      {{CNT_W - 1{1'b0}}, blk_history_q[AZD_BLK_UNLOCK_WINDOW-1]};

  // blocks already in flight when a slip is asked for are skipped until the
  // gearbox reports the slip done
  wire blk_check = blk_valid && !blk_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_good_q <= {CNT_W{1'b0}};
      blk_history_q <= {AZD_BLK_UNLOCK_WINDOW{1'b0}};
      blk_bad_q <= {CNT_W{1'b0}};
      blk_wait_q <= 1'b0;
      blk_slip <= 1'b0;
      blk_lock <= 1'b0;
      blk_ev_loss <= 1'b0;
    end else if (!blk_phy_lock) begin
      blk_good_q <= {CNT_W{1'b0}};
      blk_wait_q <= 1'b0;
      blk_slip <= 1'b0;
      blk_lock <= 1'b0;
      blk_ev_loss <= blk_lock;
    end else begin
      blk_slip <= 1'b0;
      blk_ev_loss <= 1'b0;
      if (blk_slipped) blk_wait_q <= 1'b0;

      if (blk_check && !blk_lock) begin
        if (blk_header_bad) begin
          blk_good_q <= {CNT_W{1'b0}};
          blk_slip   <= 1'b1;
          blk_wait_q <= 1'b1;
        end else if (blk_good_q == GOOD_LAST) begin
          blk_good_q <= {CNT_W{1'b0}};
          blk_lock <= 1'b1;
          blk_history_q <= {AZD_BLK_UNLOCK_WINDOW{1'b0}};
          blk_bad_q <= {CNT_W{1'b0}};
        end else begin
          blk_good_q <= blk_good_q + 1'b1;
        end
      end

      if (blk_check && blk_lock) begin
        blk_history_q <= {blk_history_q[AZD_BLK_UNLOCK_WINDOW-2:0], blk_header_bad};
        blk_bad_q <= blk_bad_next;
        if (blk_bad_next >= BAD_LIMIT) begin
          blk_lock <= 1'b0;
          blk_ev_loss <= 1'b1;
          blk_slip <= 1'b1;
          blk_wait_q <= 1'b1;
        end
      end

      // A commanded relock is not a loss event. The hunt starts from the
      // present gearbox position.
      if (blk_relock) begin
        blk_good_q  <= {CNT_W{1'b0}};
        blk_lock    <= 1'b0;
        blk_ev_loss <= 1'b0;
      end
    end
  end

endmodule
