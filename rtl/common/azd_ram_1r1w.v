module azd_ram_1r1w (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter integer DEPTH = 64;
  parameter integer WIDTH = 64;
  parameter integer ADDR_W = 6;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output reg [WIDTH-1:0] rd_data;

`ifdef AZD_ASAP7_MACROS
  // arrays past this size go to register-file macros in the ASAP7 build
  localparam integer FLOP_MAX_BITS = 4096;
  localparam [0:0] USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;
`else
  localparam [0:0] USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef AZD_ASAP7_MACROS
      // fakeregfile_64x64 or fakeregfile_128x64 tiles
      localparam integer TILE_DEPTH = DEPTH <= 64 ? 64 : 128;
      localparam integer TILE_AW = DEPTH <= 64 ? 6 : 7;
      localparam integer TILE_W = 64;
      localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam integer ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
      localparam integer EXT_AW = ADDR_W + TILE_AW + ROW_W;

      // zero-extended so that the tile and row fields always exist
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EXT_AW-1:0] wr_addr_ext = {{(TILE_AW + ROW_W) {1'b0}}, wr_addr};
      wire [EXT_AW-1:0] rd_addr_ext = {{(TILE_AW + ROW_W) {1'b0}}, rd_addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ ROW_W-1:0] wr_row = wr_addr_ext[TILE_AW+:ROW_W];
      wire [ ROW_W-1:0] rd_row = rd_addr_ext[TILE_AW+:ROW_W];
      localparam integer PAD_W = COLS * TILE_W - WIDTH;
      wire [COLS*TILE_W-1:0] wr_data_ext;
      wire [ROWS*COLS*TILE_W-1:0] tile_rd_data;
      reg [ROW_W-1:0] rd_row_q;

      // the tile that was read last keeps its output, so the select holds too
      always @(posedge clk) begin
        if (rd_en) rd_row_q <= rd_row;
      end

      if (PAD_W > 0) begin : g_pad
        assign wr_data_ext = {{PAD_W{1'b0}}, wr_data};
      end else begin : g_no_pad
        assign wr_data_ext = wr_data;
      end

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_wr_en = wr_en && wr_row == row;
        wire tile_rd_en = rd_en && rd_row == row;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 64) begin : g_64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr_ext[TILE_AW-1:0]),
                .rdata_out(tile_rd_data[(row*COLS+col)*TILE_W+:TILE_W]),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr_ext[TILE_AW-1:0]),
                .wdata_in (wr_data_ext[col*TILE_W+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}})
            );
          end else begin : g_128
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr_ext[TILE_AW-1:0]),
                .rdata_out(tile_rd_data[(row*COLS+col)*TILE_W+:TILE_W]),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr_ext[TILE_AW-1:0]),
                .wdata_in (wr_data_ext[col*TILE_W+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}})
            );
          end
        end
      end

      // padding bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLS*TILE_W-1:0] rd_row_data = tile_rd_data[rd_row_q*COLS*TILE_W+:COLS*TILE_W];
      /* verilator lint_on UNUSEDSIGNAL */

      always @* rd_data = rd_row_data[WIDTH-1:0];
`endif
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
      end

      // read returns the old word when the same address is written in the same cycle
      always @(posedge clk) begin
        if (rd_en) rd_data <= mem[rd_addr];
      end
    end
  endgenerate

endmodule
