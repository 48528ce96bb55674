module azd_ram_1rw (
    clk,
    en,
    wr,
    addr,
    wr_data,
    rd_data
);

  parameter integer DEPTH = 256;
  parameter integer WIDTH = 64;
  parameter integer ADDR_W = 8;

  input wire clk;
  input wire en;
  input wire wr;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wr_data;
  output reg [WIDTH-1:0] rd_data;

`ifdef AZD_ASAP7_MACROS
  // arrays past this size go to single-port macros in the ASAP7 build
  localparam integer FLOP_MAX_BITS = 4096;
  localparam [0:0] USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;
`else
  localparam [0:0] USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef AZD_ASAP7_MACROS
      // fakeram7_64x256 tiles for shallow arrays, fakeram7_256x256 otherwise,
      // and a fakeram7_256x32 column for a narrow remainder
      localparam integer TILE_DEPTH = DEPTH <= 64 ? 64 : 256;
      localparam integer TILE_AW = DEPTH <= 64 ? 6 : 8;
      localparam integer TILE_W = 256;
      localparam integer NARROW_W = 32;
      localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam integer WIDE_COLS = WIDTH / TILE_W;
      localparam integer REM_W = WIDTH - WIDE_COLS * TILE_W;
      localparam [0:0] NARROW_LAST = TILE_DEPTH == 256 && REM_W > 0 && REM_W <= NARROW_W;
      localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam integer ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
      localparam integer EXT_AW = ADDR_W + TILE_AW + ROW_W;
      localparam integer PAD_W = COLS * TILE_W - WIDTH;

      // the address is zero-extended so that the tile and row fields always
      // exist, and a narrow last tile leaves the data padding unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EXT_AW-1:0] addr_ext = {{(TILE_AW + ROW_W) {1'b0}}, addr};
      wire [COLS*TILE_W-1:0] wr_data_ext;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROW_W-1:0] row_sel = addr_ext[TILE_AW+:ROW_W];
      wire [ROWS*COLS*TILE_W-1:0] tile_rd_data;
      reg [ROW_W-1:0] rd_row_q;

      if (PAD_W > 0) begin : g_pad
        assign wr_data_ext = {{PAD_W{1'b0}}, wr_data};
      end else begin : g_no_pad
        assign wr_data_ext = wr_data;
      end

      // the tile that was read last keeps its output, so the select holds too
      always @(posedge clk) begin
        if (en && !wr) rd_row_q <= row_sel;
      end

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_en = en && row_sel == row;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          localparam integer BASE = (row * COLS + col) * TILE_W;

          if (NARROW_LAST && col == WIDE_COLS) begin : g_256x32
            fakeram7_256x32 u_tile (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (wr),
                .addr_in(addr_ext[TILE_AW-1:0]),
                .wd_in  (wr_data_ext[col*TILE_W+:NARROW_W]),
                .rd_out (tile_rd_data[BASE+:NARROW_W])
            );
            assign tile_rd_data[BASE+NARROW_W+:TILE_W-NARROW_W] = {(TILE_W - NARROW_W) {1'b0}};
          end else if (TILE_DEPTH == 64) begin : g_64x256
            fakeram7_64x256 u_tile (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (wr),
                .addr_in(addr_ext[TILE_AW-1:0]),
                .wd_in  (wr_data_ext[col*TILE_W+:TILE_W]),
                .rd_out (tile_rd_data[BASE+:TILE_W])
            );
          end else begin : g_256x256
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (wr),
                .addr_in(addr_ext[TILE_AW-1:0]),
                .wd_in  (wr_data_ext[col*TILE_W+:TILE_W]),
                .rd_out (tile_rd_data[BASE+:TILE_W])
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
        if (en && wr) mem[addr] <= wr_data;
      end

      always @(posedge clk) begin
        if (en && !wr) rd_data <= mem[addr];
      end
    end
  endgenerate

endmodule
