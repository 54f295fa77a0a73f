module tb_export_formal #(
    parameter bit SlowRestart = 1'b1
);
  import klt_pkg::*;

  localparam int unsigned NumRings = 3;
  localparam int unsigned MaxBurst = 4;
  localparam int unsigned Segments = 8;
  localparam int unsigned SegmentCycles = 1500;
  localparam int unsigned DrainCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [2:0] enable = '0;
  logic [2:0][AxiAddrW-1:0] base = '0;
  logic [2:0][4:0] size_log2 = '0;
  logic [2:0][31:0] consumer = '0;
  logic rec_valid = 1'b0;
  logic snap_valid = 1'b0;
  logic alarm_valid = 1'b0;
  logic [7:0] tag = '0;
  logic aw_ready = 1'b0;
  logic w_ready = 1'b0;
  logic b_valid = 1'b0;
  logic [1:0] b_ring = '0;
  logic [1:0] b_resp = '0;
  klt_axi_req_t axi_req;
  klt_ring_status_t [2:0] status;
  logic snap_ready;
  logic [2:0] b_allowed;

  always #5 clk = !clk;

  klt_export_formal #(
      .MaxBurst      (MaxBurst),
      .MaxOutstanding(4),
      .MaxSizeLog2   (6),
      .SlowRestart   (SlowRestart)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (enable),
      .base_i       (base),
      .size_log2_i  (size_log2),
      .consumer_i   (consumer),
      .rec_valid_i  (rec_valid),
      .snap_valid_i (snap_valid),
      .alarm_valid_i(alarm_valid),
      .tag_i        (tag),
      .aw_ready_i   (aw_ready),
      .w_ready_i    (w_ready),
      .b_valid_i    (b_valid),
      .b_ring_i     (b_ring),
      .b_resp_i     (b_resp),
      .axi_req_o    (axi_req),
      .status_o     (status),
      .snap_ready_o (snap_ready),
      .b_allowed_o  (b_allowed)
  );

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned aw_count = 0;
  int unsigned b_count = 0;
  int unsigned aw_beats = 0;
  int unsigned w_beats = 0;
  int unsigned errors_sent = 0;
  logic [2:0] reenable = '0;

  task automatic check(logic ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("[%0t] check failed: %s", $time, what);
    end
  endtask

  task automatic setup_rings();
    for (int r = 0; r < NumRings; r++) begin
      logic [AxiAddrW-1:0] page;
      page = AxiAddrW'($urandom()) << 12;
      size_log2[r] = 5'($urandom_range(0, 6));
      if ($urandom_range(1)) base[r] = page + 4096 - AxiAddrW'($urandom_range(1, 8) * 32);
      else base[r] = page + AxiAddrW'($urandom_range(0, 127) * 32);
      consumer[r] = '0;
    end
  endtask

  // one cycle of host, sources and interconnect
  task automatic cycle(logic drain);
    @(negedge clk);
    for (int r = 0; r < NumRings; r++) begin
      if ($urandom_range(99) < 30)
        consumer[r] = consumer[r] + ((status[r].producer - consumer[r]) >> $urandom_range(0, 2));
      if (drain || reenable[r]) begin
        enable[r]   = 1'b1;
        reenable[r] = 1'b0;
      end else if ($urandom_range(999) < (SlowRestart ? 4 : 40)) begin
        enable[r] = !enable[r];
      end
    end
    rec_valid = !drain && ($urandom_range(99) < 40);
    snap_valid = !drain && ($urandom_range(99) < 20);
    alarm_valid = !drain && ($urandom_range(99) < 5);
    tag = 8'($urandom());
    aw_ready = drain || ($urandom_range(99) < 60);
    w_ready = drain || ($urandom_range(99) < 70);
    #1;
    b_valid = 1'b0;
    if ($urandom_range(99) < 50 && b_allowed != '0) begin
      int unsigned pick;
      pick = $urandom_range(0, 2);
      while (!b_allowed[pick]) pick = (pick + 1) % NumRings;
      b_valid = 1'b1;
      b_ring  = 2'(pick);
      b_resp  = (!drain && $urandom_range(999) < (SlowRestart ? 5 : 30)) ? 2'b10 : 2'b00;
    end
    #1;
    if (SlowRestart) begin
      for (int r = 0; r < NumRings; r++) begin
        if (enable[r] && u_harness.enable_q[r] == 1'b0 &&
            (u_harness.flushing_q[r] || u_harness.flushed_q[r]))
          enable[r] = 1'b0;
      end
      #1;
    end

    // independent checks on the bus
    if (axi_req.aw_valid && aw_ready) begin
      logic [AxiAddrW-1:0] ring_end;
      int unsigned r;
      r = int'(axi_req.aw.id);
      aw_count++;
      aw_beats += int'(axi_req.aw.len) + 1;
      check(r < NumRings, "aw id names a ring");
      if (r < NumRings) begin
        ring_end = base[r] + (AxiAddrW'(1) << (size_log2[r] + 5));
        check(
            axi_req.aw.addr >= base[r] && axi_req.aw.addr + AxiAddrW'((int'(axi_req.aw.len) + 1) * 32) <= ring_end,
            "burst inside its ring");
      end
      check(int'(axi_req.aw.len) < MaxBurst, "burst length");
      check((axi_req.aw.addr[11:0] + 13'((int'(axi_req.aw.len) + 1) * 32)) <= 13'd4096,
            "4 KB boundary");
    end
    if (axi_req.w_valid && w_ready) w_beats++;
    if (b_valid) begin
      b_count++;
      if (b_resp != 2'b00) errors_sent++;

      // an error on a disabled ring, then the ring enabled again at once
      if (!SlowRestart && b_resp != 2'b00 && !enable[b_ring]) reenable[b_ring] = 1'b1;
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int s = 0; s < Segments; s++) begin
      @(negedge clk);
      rst_n = 1'b0;
      rec_valid = 1'b0;
      snap_valid = 1'b0;
      alarm_valid = 1'b0;
      b_valid = 1'b0;
      setup_rings();
      enable = 3'b111;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      aw_count = 0;
      b_count = 0;
      aw_beats = 0;
      w_beats = 0;
      for (int c = 0; c < SegmentCycles; c++) cycle(1'b0);
      if (s % 2 == 1) begin
        // reset in mid-traffic on odd segments, a full drain on even ones
        continue;
      end
      for (int c = 0; c < DrainCycles; c++) cycle(1'b1);
      check(aw_count == b_count, "every burst answered after the drain");
      check(aw_beats == w_beats, "data beats match burst lengths after the drain");
    end

    if (errors == 0 && checks > 0) begin
      $display("%0d checks, %0d error responses sent", checks, errors_sent);
      $display("TEST PASSED");
    end else begin
      $display("%0d checks, %0d errors", checks, errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
