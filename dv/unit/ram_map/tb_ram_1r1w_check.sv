module tb_ram_1r1w_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = 6
) (
    input  logic clk,
    output int   errors,
    output int   reads
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  azd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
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

  // addresses cluster near the last read to provoke same-address collisions
  function automatic logic [ADDR_W-1:0] random_addr(logic [ADDR_W-1:0] near);
    if ($urandom_range(3) == 0) return near;
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    model_known = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    // fill so that every read is defined
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wr_en = 1'b1;
      wr_addr = ADDR_W'(a);
      wr_data = random_word();
      model_mem[a] = wr_data;
    end
    forever begin
      @(negedge clk);
      if (model_known && rd_data !== model_rd) begin
        errors++;
        if (errors < 5)
          $display("1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, model_rd);
      end
      wr_en   = $urandom_range(1);
      rd_en   = $urandom_range(2) != 0;
      rd_addr = random_addr(rd_addr);
      wr_addr = random_addr(rd_addr);
      wr_data = random_word();
      // read-before-write in the model gives the old word on a collision
      if (rd_en) begin
        model_rd = model_mem[rd_addr];
        model_known = 1'b1;
        reads++;
      end
      if (wr_en) model_mem[wr_addr] = wr_data;
    end
  end

endmodule
