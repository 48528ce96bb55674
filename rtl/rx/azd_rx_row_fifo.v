module azd_rx_row_fifo (
    clk,
    rst_n,
    push,
    push_row,
    pop,
    head_row,
    head_v
);

  // shared constants, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "azd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [AZD_POOL_ROW_W-1:0] push_row;
  input wire pop;
  output wire [AZD_POOL_ROW_W-1:0] head_row;
  output wire head_v;

  reg [AZD_POOL_ROW_W-1:0] rf_wr_ptr;
  reg [AZD_POOL_ROW_W-1:0] rf_rd_ptr;
  reg [AZD_POOL_ROW_W:0] rf_ram_cnt;
  reg rf_fetch_q;
  reg rf_out0_v;
  reg rf_out1_v;
  reg [AZD_POOL_ROW_W-1:0] rf_out0;
  reg [AZD_POOL_ROW_W-1:0] rf_out1;
  wire [AZD_POOL_ROW_W-1:0] rf_ram_q;
  wire [1:0] rf_held;
  wire rf_fetch;

  assign head_row = rf_out0;
  assign head_v   = rf_out0_v;

  // two output entries cover the read latency so one row can leave per cycle
  assign rf_held  = {1'b0, rf_out0_v} + {1'b0, rf_out1_v} + {1'b0, rf_fetch_q} - {1'b0, pop};
  assign rf_fetch = (rf_ram_cnt != 0) && (rf_held < 2'd2);

  azd_ram_1r1w #(
      .DEPTH (AZD_POOL_ROWS),
      .WIDTH (AZD_POOL_ROW_W),
      .ADDR_W(AZD_POOL_ROW_W)
  ) rf_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(rf_wr_ptr),
      .wr_data(push_row),
      .rd_en  (rf_fetch),
      .rd_addr(rf_rd_ptr),
      .rd_data(rf_ram_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_wr_ptr  <= {AZD_POOL_ROW_W{1'b0}};
      rf_rd_ptr  <= {AZD_POOL_ROW_W{1'b0}};
      rf_ram_cnt <= {(AZD_POOL_ROW_W + 1) {1'b0}};
      rf_fetch_q <= 1'b0;
    end else begin
      if (push) rf_wr_ptr <= rf_wr_ptr + 1'b1;
      if (rf_fetch) rf_rd_ptr <= rf_rd_ptr + 1'b1;
      rf_ram_cnt <= rf_ram_cnt + {{AZD_POOL_ROW_W{1'b0}}, push} - {{AZD_POOL_ROW_W{1'b0}}, rf_fetch};
      rf_fetch_q <= rf_fetch;
    end
  end

  // output entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_out0_v <= 1'b0;
      rf_out1_v <= 1'b0;
      rf_out0   <= {AZD_POOL_ROW_W{1'b0}};
      rf_out1   <= {AZD_POOL_ROW_W{1'b0}};
    end else begin
      case ({
        pop, rf_fetch_q
      })
        2'b00: ;
        2'b01: begin
          if (!rf_out0_v) begin
            rf_out0_v <= 1'b1;
            rf_out0   <= rf_ram_q;
          end else begin
            rf_out1_v <= 1'b1;
            rf_out1   <= rf_ram_q;
          end
        end
        2'b10: begin
          rf_out0_v <= rf_out1_v;
          rf_out0   <= rf_out1;
          rf_out1_v <= 1'b0;
        end
        default: begin
          if (rf_out1_v) begin
            rf_out0 <= rf_out1;
            rf_out1 <= rf_ram_q;
          end else begin
            rf_out0 <= rf_ram_q;
          end
        end
      endcase
    end
  end

endmodule
