// RAM wrapper testbench

module tb_ram;

  // Declare the model imports, which the shared C sources of every testbench link against
  `include "msl_model.svh"

  localparam int FLOP_LIMIT = 4096;
  localparam int MIN_CHECKS = 500;

  bit clk = 0;
  int unsigned seed;
  int cycles;
  int errors;

  always #1 clk = ~clk;

  // One-port wrappers: flops, then each macro shape, with split rows and columns
  ram_1p_check #(
      .WIDTH(16),
      .DEPTH(64),
      .ID   (0)
  ) u_1p_flop (
      .clk (clk),
      .seed(seed)
  );

  ram_1p_check #(
      .WIDTH(100),
      .DEPTH(50),
      .ID   (1)
  ) u_1p_64x256 (
      .clk (clk),
      .seed(seed)
  );

  ram_1p_check #(
      .WIDTH(300),
      .DEPTH(200),
      .ID   (2)
  ) u_1p_256x256_cols (
      .clk (clk),
      .seed(seed)
  );

  ram_1p_check #(
      .WIDTH(40),
      .DEPTH(400),
      .ID   (3)
  ) u_1p_256x256_rows (
      .clk (clk),
      .seed(seed)
  );

  ram_1p_check #(
      .WIDTH(10),
      .DEPTH(600),
      .ID   (4)
  ) u_1p_2048x39 (
      .clk (clk),
      .seed(seed)
  );

  ram_1p_check #(
      .WIDTH(50),
      .DEPTH(3000),
      .ID   (5)
  ) u_1p_2048x39_rows (
      .clk (clk),
      .seed(seed)
  );

  // One-read one-write wrappers
  ram_1r1w_check #(
      .WIDTH(32),
      .DEPTH(64),
      .ID   (10)
  ) u_1r1w_flop (
      .clk (clk),
      .seed(seed)
  );

  ram_1r1w_check #(
      .WIDTH(150),
      .DEPTH(32),
      .ID   (11)
  ) u_1r1w_32x46 (
      .clk (clk),
      .seed(seed)
  );

  ram_1r1w_check #(
      .WIDTH(70),
      .DEPTH(60),
      .ID   (12)
  ) u_1r1w_64x64 (
      .clk (clk),
      .seed(seed)
  );

  ram_1r1w_check #(
      .WIDTH(50),
      .DEPTH(300),
      .ID   (13)
  ) u_1r1w_128x64_rows (
      .clk (clk),
      .seed(seed)
  );

  // Report one checker and add its errors
  task automatic score(string name, int width, int depth, int checked, int failures);
    string branch = (width * depth > FLOP_LIMIT) ? "macro" : "flop";
    $display("%s: %0dx%0d, %s branch, %0d reads checked, %0d errors", name, depth, width, branch,
             checked, failures);
    errors += failures;
    if (checked < MIN_CHECKS) begin
      $display("ERROR %s: only %0d reads checked", name, checked);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    errors = 0;
`ifndef MSL_ASAP7_MACROS
    $display("ERROR the wrappers were compiled without MSL_ASAP7_MACROS");
    errors++;
`endif
    $display("running %0d cycles of random traffic, seed %0d", cycles, seed);
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    score("u_1p_flop", 16, 64, u_1p_flop.checked, u_1p_flop.errors);
    score("u_1p_64x256", 100, 50, u_1p_64x256.checked, u_1p_64x256.errors);
    score("u_1p_256x256_cols", 300, 200, u_1p_256x256_cols.checked, u_1p_256x256_cols.errors);
    score("u_1p_256x256_rows", 40, 400, u_1p_256x256_rows.checked, u_1p_256x256_rows.errors);
    score("u_1p_2048x39", 10, 600, u_1p_2048x39.checked, u_1p_2048x39.errors);
    score("u_1p_2048x39_rows", 50, 3000, u_1p_2048x39_rows.checked, u_1p_2048x39_rows.errors);
    score("u_1r1w_flop", 32, 64, u_1r1w_flop.checked, u_1r1w_flop.errors);
    score("u_1r1w_32x46", 150, 32, u_1r1w_32x46.checked, u_1r1w_32x46.errors);
    score("u_1r1w_64x64", 70, 60, u_1r1w_64x64.checked, u_1r1w_64x64.errors);
    score("u_1r1w_128x64_rows", 50, 300, u_1r1w_128x64_rows.checked, u_1r1w_128x64_rows.errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
