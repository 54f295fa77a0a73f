module tb_fifo_ram;

  localparam int unsigned Shapes = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  int unsigned checks[Shapes];
  int unsigned errors[Shapes];
  int unsigned pops[Shapes];
  int unsigned full_seen[Shapes];
  int unsigned total_checks;
  int unsigned total_errors;
  int unsigned seed;

  always #5 clk = !clk;

  // export record queue
  tb_fifo_ram_shape #(
      .Depth(64),
      .Width(256)
  ) u_record (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (run),
      .checks_o(checks[0]),
      .errors_o(errors[0])
  );

  // export snapshot queue
  tb_fifo_ram_shape #(
      .Depth(32),
      .Width(256)
  ) u_snapshot (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (run),
      .checks_o(checks[1]),
      .errors_o(errors[1])
  );

  // histogram update queue
  tb_fifo_ram_shape #(
      .Depth(64),
      .Width(282)
  ) u_hist (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (run),
      .checks_o(checks[2]),
      .errors_o(errors[2])
  );

  // depth that is not a power of two, tiled in rows
  tb_fifo_ram_shape #(
      .Depth(300),
      .Width(20)
  ) u_rows (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (run),
      .checks_o(checks[3]),
      .errors_o(errors[3])
  );

  // just above the flop limit
  tb_fifo_ram_shape #(
      .Depth(20),
      .Width(205)
  ) u_above (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (run),
      .checks_o(checks[4]),
      .errors_o(errors[4])
  );

  // at and below the flop limit, with one cycle of read latency
  tb_fifo_ram_shape #(
      .Depth(16),
      .Width(256)
  ) u_at_limit (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (run),
      .checks_o(checks[5]),
      .errors_o(errors[5])
  );

  tb_fifo_ram_shape #(
      .Depth(6),
      .Width(40)
  ) u_shallow (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (run),
      .checks_o(checks[6]),
      .errors_o(errors[6])
  );

  assign pops[0] = u_record.pops;
  assign pops[1] = u_snapshot.pops;
  assign pops[2] = u_hist.pops;
  assign pops[3] = u_rows.pops;
  assign pops[4] = u_above.pops;
  assign pops[5] = u_at_limit.pops;
  assign pops[6] = u_shallow.pops;
  assign full_seen[0] = u_record.full_seen;
  assign full_seen[1] = u_snapshot.full_seen;
  assign full_seen[2] = u_hist.full_seen;
  assign full_seen[3] = u_rows.full_seen;
  assign full_seen[4] = u_above.full_seen;
  assign full_seen[5] = u_at_limit.full_seen;
  assign full_seen[6] = u_shallow.full_seen;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (20000) @(posedge clk);

    // reset in mid-traffic, then a push in the first cycle after it
    #1 rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (20000) @(posedge clk);
    run = 1'b0;
    repeat (10) @(posedge clk);

    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < Shapes; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
      // every shape must have run, popped and filled up
      if (checks[i] == 0 || pops[i] == 0 || full_seen[i] == 0) total_errors++;
    end
`ifdef KLT_RAM_MACROS
    $display("tiled register files: %0d cycles compared, %0d errors", total_checks, total_errors);
`else
    $display("behavioral arrays: %0d cycles compared, %0d errors", total_checks, total_errors);
`endif
    if (total_errors == 0 && total_checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
