module tb_ram_1rw_check #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = 8
) (
    input  logic clk,
    output int   errors,
    output int   reads
);

  logic              en;
  logic              wr;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;

  azd_ram_1rw #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .en     (en),
      .wr     (wr),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  // the macro branch must be the one under test
  wire macro_row_q = u_dut.g_macro.rd_row_q[0];

  logic [WIDTH-1:0] model_mem[DEPTH];
  logic [WIDTH-1:0] model_rd;
  logic model_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    model_known = 1'b0;
    en = 1'b0;
    wr = 1'b0;
    addr = '0;
    wr_data = '0;
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en = 1'b1;
      wr = 1'b1;
      addr = ADDR_W'(a);
      wr_data = random_word();
      model_mem[a] = wr_data;
    end
    forever begin
      @(negedge clk);
      if (model_known && rd_data !== model_rd) begin
        errors++;
        if (errors < 5)
          $display("1rw %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, model_rd);
      end
      en = $urandom_range(3) != 0;
      wr = $urandom_range(1);
      if ($urandom_range(3) != 0) addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      if (en && wr) model_mem[addr] = wr_data;
      if (en && !wr) begin
        model_rd = model_mem[addr];
        model_known = 1'b1;
        reads++;
      end
    end
  end

endmodule
