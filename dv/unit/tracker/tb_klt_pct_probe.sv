module tb_klt_pct_probe;
  import klt_pkg::*;

  localparam int NumStreams = 64;
  localparam int NumPct = NumPctFmt;
  localparam int IndexW = $clog2(NumStreams);
  localparam int InFlight = 4;
  localparam int Stream = 37;
  localparam int Pct = 1;
  localparam int Window = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.28 clk = ~clk;

  logic [NumStreams-1:0][WordsPerStream-1:0] occupied;
  logic wish_valid;
  logic [NumPct-1:0] wish;
  logic [NumPct-1:0] wish_up;
  logic answer_valid;
  logic stop_valid;
  logic go_valid;
  logic [NumPct-1:0] cancel;
  logic [WordIdxW-1:0] window = WordIdxW'(Window);
  logic probe_valid;
  logic probe_ready;
  klt_probe_t probe;

  klt_pct_probe #(
      .NumStreams(NumStreams),
      .InFlight  (InFlight)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .occupied_i     (occupied),
      .wish_valid_i   (wish_valid),
      .wish_stream_i  (IndexW'(Stream)),
      .wish_i         (wish),
      .wish_up_i      (wish_up),
      .wish_window_i  ({NumPct{window}}),
      .answer_valid_i (answer_valid),
      .answer_stream_i(IndexW'(Stream)),
      .answer_pct_i   (PctIdxW'(Pct)),
      .stop_valid_i   (stop_valid),
      .stop_stream_i  (IndexW'(Stream)),
      .stop_pct_i     (PctIdxW'(Pct)),
      .stop_up_i      (1'b1),
      .go_valid_i     (go_valid),
      .go_stream_i    (IndexW'(Stream)),
      .go_pct_i       (PctIdxW'(Pct)),
      .cancel_i       (cancel),
      .probe_valid_o  (probe_valid),
      .probe_ready_i  (probe_ready),
      .probe_o        (probe)
  );

  // probes taken, answers owed and the last cycle a probe may still arrive
  int cycle = 0;
  int stall_from = -1;
  int stall_to = -1;
  int stalled = 0;
  int taken = 0;
  int owed = 0;
  int most_owed = 0;
  int last_allowed = -1;
  int errors = 0;

  assign probe_ready = !(cycle >= stall_from && cycle <= stall_to);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && probe_valid) begin
      if (probe.stream != StreamW'(Stream) || probe.tag != PctIdxW'(Pct)) begin
        $error("probe for stream %0d tag %0d", probe.stream, probe.tag);
        errors++;
      end
      if (last_allowed >= 0 && cycle > last_allowed) begin
        $error("probe in cycle %0d after the run was withdrawn (last %0d)", cycle, last_allowed);
        errors++;
      end
      if (probe_ready) taken++;
      else stalled++;
    end
    if (rst_n) owed <= owed + int'(probe_valid && probe_ready) - int'(answer_valid);
    if (owed > most_owed) most_owed = owed;
    if (owed > InFlight) begin
      $error("%0d probes outstanding", owed);
      errors++;
    end
  end

  // a probe held by backpressure stays unchanged while it is presented
  bit held = 1'b0;
  klt_probe_t held_probe;

  always @(posedge clk) begin
    if (rst_n && held && probe_valid && probe != held_probe) begin
      $error("probe changed in cycle %0d while held", cycle);
      errors++;
    end
    held <= rst_n && probe_valid && !probe_ready;
    held_probe <= probe;
  end

  task automatic quiet();
    wish_valid   = 1'b0;
    wish         = '0;
    wish_up      = '1;
    answer_valid = 1'b0;
    stop_valid   = 1'b0;
    go_valid     = 1'b0;
    cancel       = '0;
  endtask

  task automatic tick(int n = 1);
    repeat (n) begin
      @(negedge clk);
      quiet();
    end
  endtask

  task automatic start_run();
    @(negedge clk);
    quiet();
    wish_valid = 1'b1;
    wish[Pct]  = 1'b1;
  endtask

  // end the run, then answer every probe still owed
  task automatic drain();
    @(negedge clk);
    quiet();
    cancel[Pct] = 1'b1;
    tick(8);
    while (owed > 0) begin
      @(negedge clk);
      quiet();
      answer_valid = 1'b1;
      @(negedge clk);
      quiet();
    end
    tick(4);
    last_allowed = -1;
  endtask

  function automatic void expect_taken(int expected, string what);
    if (taken != expected) begin
      $error("%s: %0d probes, %0d expected", what, taken, expected);
      errors++;
    end
  endfunction

  // Probes of the new run from the turn on, and the old run's probes still unanswered. After a
  // turn the new run goes down, so a probe above the window belongs to the old run.
  int turn_cycle = -1;
  bit turn_down = 1'b0;
  int old_left = 0;
  int after_turn = 0;
  int first_word = -1;

  always @(posedge clk) begin
    if (rst_n && probe_valid && turn_cycle >= 0 && cycle >= turn_cycle) begin
      if (!turn_down || int'(probe.word) < Window) begin
        if (old_left > 0) begin
          $error("probe for word %0d in cycle %0d with %0d probes of the old run unanswered",
                 probe.word, cycle, old_left);
          errors++;
        end
        if (probe_ready) begin
          if (after_turn == 0) first_word = int'(probe.word);
          after_turn++;
        end
      end else begin
        if (cycle > turn_cycle + 1 && !held) begin
          $error("probe of the turned run for word %0d in cycle %0d", probe.word, cycle);
          errors++;
        end
        if (probe_ready) old_left++;
      end
    end
    if (rst_n && answer_valid && old_left > 0) old_left--;
  end

  // no port shows the pick, so the trigger reads the unit's own pick state
  function automatic bit burst_pick();
    return dut.pick_valid && dut.pick == {IndexW'(Stream), PctIdxW'(Pct)} &&
        dut.flight_q[Stream][Pct] == 2 && dut.burst_q[Stream][Pct];
  endfunction

  int pick_after = -1;
  int pick_cycle = -1;
  int answer_cycle = -1;

  always @(posedge clk) begin
    if (answer_cycle >= 0 && pick_cycle < 0 && burst_pick()) pick_cycle = cycle;
  end

  // A wish in the other direction lag cycles after a pick made with two probes outstanding under
  // a burst, with probe_ready low for length cycles from start cycles after the wish. Once the
  // pick's delay after the answer is known, the wish and the stall go by that delay, which lets
  // them come before the pick.
  task automatic turn_under_pick(int lag, int start = 0, int length = 0);
    int turn_at;
    taken = 0;
    stalled = 0;
    start_run();
    tick(30);
    expect_taken(1, "before the answer");
    answer_valid = 1'b1;
    go_valid = 1'b1;
    answer_cycle = cycle;
    pick_cycle = -1;
    turn_at = -1;
    if (pick_after >= 0) begin
      turn_at = answer_cycle + pick_after + 1 + lag;
      if (length > 0) begin
        stall_from = turn_at + start;
        stall_to   = stall_from + length - 1;
      end
    end
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      quiet();
      if (turn_at >= 0 ? cycle == turn_at : burst_pick()) break;
    end
    if (turn_at < 0) begin
      if (!burst_pick()) begin
        $error("lag %0d: no pick with two probes outstanding", lag);
        errors++;
      end
      pick_after = cycle - answer_cycle - 1;
      tick(lag);
    end else if (cycle != turn_at) begin
      $error("lag %0d: turn in cycle %0d, %0d planned", lag, cycle, turn_at);
      errors++;
    end
    wish_valid = 1'b1;
    wish[Pct] = 1'b1;
    wish_up[Pct] = 1'b0;
    turn_cycle = cycle;
    turn_down = 1'b1;
    old_left = owed;
    after_turn = 0;
    first_word = -1;

    // the old run's probes go unanswered for a while, then each is answered
    tick(20);
    if (owed < 2) begin
      $error("lag %0d: %0d probes outstanding after the turn", lag, owed);
      errors++;
    end
    for (int left = owed; left > 0; left--) begin
      answer_valid = 1'b1;
      tick(3);
    end
    tick(30);
    $display("lag %2d, ready low %0d from %2d: pick %0d, turn %0d after the answer, %0d held", lag,
             length, start, pick_cycle < 0 ? -1 : pick_cycle - answer_cycle,
             turn_cycle - answer_cycle, stalled);
    if (lag + (length > 0 ? start : 0) >= 0 && pick_cycle != answer_cycle + pick_after + 1) begin
      $error("lag %0d: pick %0d cycles after the answer, %0d before", lag,
             pick_cycle - answer_cycle, pick_after + 1);
      errors++;
    end
    if (old_left != 0) begin
      $error("lag %0d: %0d probes of the old run left unanswered", lag, old_left);
      errors++;
    end
    if (after_turn != 1) begin
      $error("lag %0d: %0d probes after the turn, one expected", lag, after_turn);
      errors++;
    end else if (first_word != Window - 1) begin
      $error("lag %0d: first probe of the turned run for word %0d, %0d expected", lag, first_word,
             Window - 1);
      errors++;
    end
    turn_cycle = -1;
    turn_down = 1'b0;
    answer_cycle = -1;
    stall_from = -1;
    stall_to = -1;
    drain();
  endtask

  // an answer, and the go of the marker that takes it in the next cycle, as in the tracker
  task automatic answer_with_go();
    answer_valid = 1'b1;
    tick();
    go_valid = 1'b1;
  endtask

  // words 41 to 43 hold samples. Run 1 goes up from word 40 and ends on no word beyond 43 with
  // the probes for 42 and 43 unanswered. Run 2 starts up from word 41, and the answers for 42
  // (lag cycles after the start) and for 43 are taken with a go.
  task automatic inherit_go(int lag);
    int old_owed;
    taken = 0;
    occupied[Stream] = '0;
    for (int word = 41; word <= 43; word++) occupied[Stream][word] = 1'b1;

    // run 1
    window = WordIdxW'(40);
    start_run();
    tick(30);
    expect_taken(1, "run 1 before the answer");
    answer_with_go();
    tick(30);
    expect_taken(3, "run 1 after the first answer");
    old_owed = 2;

    // run 2, with the old answers coming in turn
    window   = WordIdxW'(41);
    if (lag < 0) begin
      old_owed--;
      answer_with_go();
    end
    wish_valid = 1'b1;
    wish[Pct]  = 1'b1;
    turn_cycle = cycle;
    old_left   = old_owed;
    after_turn = 0;
    first_word = -1;
    if (lag >= 0) begin
      tick(lag);
      old_owed--;
      answer_with_go();
    end
    tick(30);
    if (after_turn != 0) begin
      $error("lag %0d: %0d probes of run 2 with %0d of run 1 outstanding", lag, after_turn,
             old_owed);
      errors++;
    end
    answer_with_go();
    tick(30);
    if (after_turn != 1) begin
      $error("lag %0d: %0d probes of run 2 after the old answers, one expected", lag, after_turn);
      errors++;
    end else if (first_word != 42) begin
      $error("lag %0d: first probe of run 2 for word %0d, 42 expected", lag, first_word);
      errors++;
    end

    // the answer of run 2's own probe goes on
    answer_with_go();
    tick(30);
    if (after_turn != 2) begin
      $error("lag %0d: %0d probes of run 2 after its own answer, two expected", lag, after_turn);
      errors++;
    end
    turn_cycle = -1;
    drain();
    occupied[Stream] = '1;
    window = WordIdxW'(Window);
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED, %0d errors", errors);
      $fatal(1);
    end
  endtask

  initial begin
    occupied = '0;
    occupied[Stream] = '1;
    quiet();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    tick(2);

    if ($test$plusargs("test=turn")) begin
      int stalled_total;
      for (int lag = 0; lag <= 2; lag++) turn_under_pick(lag);
      turn_under_pick(-1);

      // backpressure from the cycle before the turn or from the turn itself
      stalled_total = 0;
      for (int lag = -1; lag <= 2; lag++) begin
        for (int start = -1; start <= 0; start++) begin
          for (int length = 1; length <= 3; length++) begin
            turn_under_pick(lag, start, length);
            stalled_total += stalled;
          end
        end
      end
      if (stalled_total == 0) begin
        $error("no probe was held by backpressure around a turn");
        errors++;
      end
      finish_test();
    end

    if ($test$plusargs("test=inherit")) begin
      for (int lag = -1; lag <= 2; lag++) inherit_go(lag);
      inherit_go(10);
      finish_test();
    end

    // a run with no answer sends one probe
    taken = 0;
    start_run();
    tick(30);
    expect_taken(1, "single start");
    drain();

    // a withdrawal in each cycle of the pick pipeline; a probe pushed in the cycle of the
    // stop itself arrives a cycle later and is allowed
    for (int delay = 1; delay <= 6; delay++) begin
      int stop_cycle;
      taken = 0;
      start_run();
      tick(delay);
      stop_valid   = 1'b1;
      stop_cycle   = cycle;
      last_allowed = stop_cycle + 1;
      tick(20);
      if (taken > 1) begin
        $error("stop after %0d cycles: %0d probes", delay, taken);
        errors++;
      end
      drain();
    end

    // once the run goes on, four are outstanding and an answer frees exactly one more
    taken = 0;
    start_run();
    tick(30);
    expect_taken(1, "before the answer");
    answer_valid = 1'b1;
    go_valid = 1'b1;
    tick(30);
    expect_taken(1 + InFlight, "after the first answer");
    answer_valid = 1'b1;
    tick(30);
    expect_taken(2 + InFlight, "at three outstanding");
    if (most_owed != InFlight) begin
      $error("%0d outstanding at most, %0d expected", most_owed, InFlight);
      errors++;
    end
    drain();

    finish_test();
  end

endmodule
