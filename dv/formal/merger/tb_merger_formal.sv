module tb_merger_formal #(
    parameter bit Strict = 1'b0,
    parameter int unsigned SkewCycles = 8,
    parameter int unsigned MaxDelay = 40
);
  import klt_pkg::*;

  localparam int unsigned NumPorts = 2;
  localparam int unsigned PipeColumns = 8;
  localparam int unsigned Cycles = 6000;
  localparam int unsigned ResetEvery = 500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  klt_key_t tap = 32'hffff_f000;
  logic boundary = 1'b0;
  logic [NumPorts-1:0] ev_valid = '0;
  klt_key_t [NumPorts-1:0] ev_key = '0;
  klt_key_t [NumPorts-1:0] watermark = '0;
  logic track = 1'b0;
  logic [NumPorts-1:0] ev_ready;
  logic out_valid;
  klt_merged_t out;
  logic tracked_out;

  always #5 clk = !clk;

  klt_merger_formal #(
      .NumPorts   (NumPorts),
      .SkewCycles (SkewCycles),
      .ScrubPeriod(16),
      .Strict     (Strict),
      .Bound      (8),
      .Window     (32'h2000_0000)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tap_i        (tap),
      .boundary_i   (boundary),
      .ev_valid_i   (ev_valid),
      .ev_key_i     (ev_key),
      .watermark_i  (watermark),
      .track_i      (track),
      .ev_ready_o   (ev_ready),
      .out_valid_o  (out_valid),
      .out_o        (out),
      .tracked_out_o(tracked_out)
  );

  function automatic logic key_lt(klt_key_t a, klt_key_t b);
    klt_key_t diff;
    diff = a - b;
    return diff[31];
  endfunction

  typedef struct {
    klt_key_t key;
    int unsigned events;
    longint commit_at;
  } frame_t;

  // port models: open frames, committed events, events expected at the output
  frame_t frames[NumPorts][$];
  klt_key_t committed[NumPorts][$];
  klt_key_t expected[NumPorts][$];
  longint last_commit[NumPorts];
  longint cycle = 0;
  longint run = 0;
  logic token_pending = 1'b0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned released = 0;
  int unsigned late = 0;
  int unsigned tracked = 0;
  logic generate_on = 1'b1;

  task automatic check(logic ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("[%0d] check failed: %s", cycle, what);
    end
  endtask

  task automatic clear_models();
    for (int p = 0; p < NumPorts; p++) begin
      frames[p].delete();
      committed[p].delete();
      expected[p].delete();
      last_commit[p] = cycle;
      watermark[p]   = tap - PipeColumns;
    end
    ev_valid = '0;
    token_pending = 1'b0;
    boundary = 1'b0;
  endtask

  // inputs of one cycle, from the models
  task automatic drive();
    for (int p = 0; p < NumPorts; p++) begin
      klt_key_t candidate;
      while (frames[p].size() != 0 && frames[p][0].commit_at <= cycle) begin
        for (int e = 0; e < frames[p][0].events; e++) committed[p].push_back(frames[p][0].key);
        void'(frames[p].pop_front());
      end
      if (generate_on && run > 2 && $urandom_range(99) < 8) begin
        frame_t frame;
        frame.key = tap;
        frame.events = $urandom_range(1, 3);
        frame.commit_at = cycle +
            (($urandom_range(9) == 0) ? $urandom_range(2, MaxDelay) : $urandom_range(2, 6));
        if (frame.commit_at < last_commit[p]) frame.commit_at = last_commit[p];
        last_commit[p] = frame.commit_at;
        frames[p].push_back(frame);
      end
      ev_valid[p] = (committed[p].size() != 0) && run > 0;
      ev_key[p]   = ev_valid[p] ? committed[p][0] : tap;

      candidate   = tap - PipeColumns;
      if (committed[p].size() > 1 && key_lt(committed[p][1], candidate))
        candidate = committed[p][1];
      if (!ev_valid[p] && committed[p].size() != 0 && key_lt(committed[p][0], candidate))
        candidate = committed[p][0];
      if (frames[p].size() != 0 && key_lt(frames[p][0].key, candidate))
        candidate = frames[p][0].key;
      if (key_lt(watermark[p], candidate)) watermark[p] = candidate;
    end
    boundary = generate_on && run > 2 && !token_pending && $urandom_range(99) < 3;
    if (boundary) token_pending = 1'b1;
    track = ($urandom_range(99) < 5);
  endtask

  // released items against the port models
  task automatic observe();
    if (out_valid && out.token) begin
      check(token_pending, "token released without a boundary");
      token_pending = 1'b0;
    end else if (out_valid) begin
      int unsigned port;
      port = int'(out.event_data.port);
      released++;
      if (out.late) late++;
      check(port < NumPorts, "port number");
      if (port < NumPorts) begin
        check(expected[port].size() != 0, "event released twice or never taken");
        if (expected[port].size() != 0) begin
          check(out.event_data.key == expected[port][0], "port order");
          void'(expected[port].pop_front());
        end
      end
    end
    if (tracked_out) tracked++;
    for (int p = 0; p < NumPorts; p++) begin
      if (ev_valid[p] && ev_ready[p]) begin
        expected[p].push_back(committed[p][0]);
        void'(committed[p].pop_front());
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clear_models();

    for (int c = 0; c < Cycles; c++) begin
      @(negedge clk);
      cycle++;
      tap = tap + 32'd2;

      // reset in mid-traffic
      if (c % ResetEvery == 0 || (c % ResetEvery) == 1) begin
        rst_n = 1'b0;
        run   = 0;
        clear_models();
        continue;
      end
      rst_n = 1'b1;
      generate_on = (c < Cycles - 300);
      drive();
      #1;
      observe();
      run++;
    end

    for (int p = 0; p < NumPorts; p++) begin
      check(expected[p].size() == 0 && committed[p].size() == 0 && frames[p].size() == 0,
            "events left after the drain");
    end
    if (Strict) check(late == 0, "late event without a lagging port");
    else check(late != 0, "no late event exercised");

    if (errors == 0 && checks > 0 && released > 0 && tracked > 0) begin
      $display("%0d checks, %0d released, %0d late, %0d tracked", checks, released, late, tracked);
      $display("TEST PASSED");
    end else begin
      $display("%0d checks, %0d errors, %0d released, %0d tracked", checks, errors, released,
               tracked);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
