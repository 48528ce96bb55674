module tb;

  localparam int CYCLES = 20000;
  localparam int CHECKS = 7;

  logic clk = 1'b0;
  int seed;
  int errors[CHECKS];
  int reads[CHECKS];

  always #5 clk = ~clk;

  // reassembly pool bank: four 128-deep tiles
  tb_ram_1r1w_check #(
      .DEPTH (512),
      .WIDTH (64),
      .ADDR_W(9)
  ) u_pool (
      .clk   (clk),
      .errors(errors[0]),
      .reads (reads[0])
  );

  // deskew lane: two 64-deep tiles side by side
  tb_ram_1r1w_check #(
      .DEPTH (64),
      .WIDTH (67),
      .ADDR_W(6)
  ) u_deskew (
      .clk   (clk),
      .errors(errors[1]),
      .reads (reads[1])
  );

  // depth that is not a multiple of the tile, with a wide address
  tb_ram_1r1w_check #(
      .DEPTH (300),
      .WIDTH (20),
      .ADDR_W(10)
  ) u_odd (
      .clk   (clk),
      .errors(errors[2]),
      .reads (reads[2])
  );

  // replay buffer: four wide tiles and a narrow one
  tb_ram_1rw_check #(
      .DEPTH (256),
      .WIDTH (1040),
      .ADDR_W(8)
  ) u_replay (
      .clk   (clk),
      .errors(errors[3]),
      .reads (reads[3])
  );

  // shallow single-port array
  tb_ram_1rw_check #(
      .DEPTH (64),
      .WIDTH (100),
      .ADDR_W(6)
  ) u_shallow (
      .clk   (clk),
      .errors(errors[4]),
      .reads (reads[4])
  );

  // deep single-port array in three rows
  tb_ram_1rw_check #(
      .DEPTH (600),
      .WIDTH (64),
      .ADDR_W(10)
  ) u_deep (
      .clk   (clk),
      .errors(errors[5]),
      .reads (reads[5])
  );

  // narrow remainder only
  tb_ram_1rw_check #(
      .DEPTH (256),
      .WIDTH (24),
      .ADDR_W(8)
  ) u_narrow (
      .clk   (clk),
      .errors(errors[6]),
      .reads (reads[6])
  );

  initial begin
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (CYCLES) @(posedge clk);
    total = 0;
    for (int i = 0; i < CHECKS; i++) begin
      total += errors[i];
      if (reads[i] < CYCLES / 4) begin
        $display("TEST FAILED: checker %0d made only %0d reads", i, reads[i]);
        $fatal(1);
      end
    end
    if (total != 0) begin
      $display("TEST FAILED: %0d read mismatches", total);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
