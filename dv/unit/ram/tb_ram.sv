module tb_ram;

  localparam int unsigned Shapes = 7;

  logic clk = 1'b0;
  logic run = 1'b0;
  int unsigned checks[Shapes];
  int unsigned errors[Shapes];
  int unsigned total_checks;
  int unsigned total_errors;
  int unsigned seed;

  always #5 clk = !clk;

  tb_ram_shape #(
      .Depth(64),
      .Width(32)
  ) u_small (
      .clk_i   (clk),
      .run_i   (run),
      .checks_o(checks[0]),
      .errors_o(errors[0])
  );

  tb_ram_shape #(
      .Depth(300),
      .Width(100)
  ) u_rows (
      .clk_i   (clk),
      .run_i   (run),
      .checks_o(checks[1]),
      .errors_o(errors[1])
  );

  tb_ram_shape #(
      .Depth(64),
      .Width(200)
  ) u_64 (
      .clk_i   (clk),
      .run_i   (run),
      .checks_o(checks[2]),
      .errors_o(errors[2])
  );

  tb_ram_shape #(
      .Depth(20),
      .Width(300)
  ) u_32 (
      .clk_i   (clk),
      .run_i   (run),
      .checks_o(checks[3]),
      .errors_o(errors[3])
  );

  tb_ram_shape #(
      .Depth(4096),
      .Width(256)
  ) u_deep (
      .clk_i   (clk),
      .run_i   (run),
      .checks_o(checks[4]),
      .errors_o(errors[4])
  );

  tb_ram_shape #(
      .Depth  (256),
      .Width  (64),
      .OnePort(1'b1)
  ) u_one_port (
      .clk_i   (clk),
      .run_i   (run),
      .checks_o(checks[5]),
      .errors_o(errors[5])
  );

  tb_ram_shape #(
      .Depth  (48),
      .Width  (90),
      .OnePort(1'b1)
  ) u_one_port_small (
      .clk_i   (clk),
      .run_i   (run),
      .checks_o(checks[6]),
      .errors_o(errors[6])
  );

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (3) @(posedge clk);
    run = 1'b1;
    repeat (60000) @(posedge clk);
    run = 1'b0;
    repeat (5) @(posedge clk);
    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < Shapes; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
      if (checks[i] == 0) total_errors++;
    end
`ifdef KLT_RAM_MACROS
    $display("tiled register files: %0d reads compared, %0d errors", total_checks, total_errors);
`else
    $display("behavioral arrays: %0d reads compared, %0d errors", total_checks, total_errors);
`endif
    if (total_errors == 0 && total_checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
