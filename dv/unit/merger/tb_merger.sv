module tb_merger;
  import klt_pkg::*;

  localparam klt_cfg_t Cfg = KltCfgFull;
  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned SkewColumns = 2 * Cfg.MergerSkewCycles;
  localparam int unsigned WmDepth = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  klt_tb_out_t tb_out;
  logic [NumPorts-1:0] ev_valid;
  logic [NumPorts-1:0] ev_ready;
  klt_event_t [NumPorts-1:0] ev;
  klt_key_t [NumPorts-1:0] watermark;
  logic out_valid;
  klt_merged_t out;
  klt_merger_cnt_t cnt;

  always #1 clk = !clk;

  klt_merger #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tb_i       (tb_out),
      .ev_valid_i (ev_valid),
      .ev_ready_o (ev_ready),
      .ev_i       (ev),
      .watermark_i(watermark),
      .out_valid_o(out_valid),
      .out_o      (out),
      .cnt_o      (cnt)
  );

  // reference order of two released items, modulo 2^32 keys
  function automatic logic key_lt(klt_key_t a, klt_key_t b);
    klt_key_t diff;
    diff = a - b;
    return diff[31];
  endfunction

  typedef struct {
    klt_key_t key;
    int unsigned count;
    longint commit_at;
  } frame_t;

  typedef struct {
    klt_key_t key;
    logic [IntervalW-1:0] interval;
  } token_ref_t;

  // port models
  klt_event_t fifo[NumPorts][$];
  klt_event_t expect_q[NumPorts][$];
  longint push_cycle[NumPorts][$];
  frame_t pending[NumPorts][$];
  klt_key_t wm[NumPorts];
  longint last_commit[NumPorts];
  int unsigned id_count[NumPorts];
  logic [NumPorts-1:0] drv_valid;
  logic [NumPorts-1:0] drv_ready;

  // tokens
  token_ref_t tokens[$];
  logic token_outstanding;
  logic [IntervalW-1:0] next_interval;

  // checking state
  longint cycle;
  int unsigned checks;
  int unsigned errors;
  logic prev_valid;
  klt_key_t prev_key;
  logic prev_token;
  int unsigned prev_port;
  logic [MsgIdxW-1:0] msg_count;
  int unsigned released;
  int unsigned late_seen;
  int unsigned late_other_port;
  int unsigned skew_seen;
  int unsigned tokens_seen;
  int unsigned tie_seen;
  int unsigned max_latency;
  longint first_out;
  longint last_out;
  int unsigned idle_in_span;
  int unsigned run_idle;
  int unsigned max_run_busy;
  int unsigned run_busy;

  // stimulus knobs
  string test;
  int seed;
  int start_permille;
  int tie_permille;
  int min_delay;
  int max_delay;
  int max_msgs;
  int token_period;
  logic generate_on;
  logic backlog;
  logic gap_jump;
  logic stuck_port0;
  logic latency_check;
  logic line_rate;
  longint next_start[NumPorts];
  logic long_gap[NumPorts];
  logic expect_no_late;
  int unsigned late_limit_port;

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("[%0d] check failed: %s", cycle, what);
    end
  endtask

  task automatic clear_models();
    for (int p = 0; p < NumPorts; p++) begin
      fifo[p].delete();
      expect_q[p].delete();
      push_cycle[p].delete();
      pending[p].delete();
      wm[p] = tb_out.tap - WmDepth;
      last_commit[p] = cycle;
    end
    tokens.delete();
    token_outstanding = 1'b0;
    prev_valid = 1'b0;
    msg_count = '0;
    drv_valid = '0;
    drv_ready = '0;
  endtask

  function automatic logic [IntervalW-1:0] interval_of(klt_key_t key);
    logic [IntervalW-1:0] value;
    value = '0;
    foreach (tokens[i]) if (!key_lt(key, tokens[i].key)) value = tokens[i].interval;
    return value;
  endfunction

  // one released item against the order, the port queues and the counters
  task automatic check_output();
    klt_event_t  got;
    int unsigned port;
    got  = out.event_data;
    port = int'(got.port);
    check(cnt.late == (out_valid && !out.token && out.late), "late counter pulse");
    if (cnt.skew_excluded) skew_seen++;
    if (!out_valid) return;
    released++;
    if (out.token) begin
      tokens_seen++;
      check(got.kind == KindToken, "token kind");
      check(tokens.size() > 0 && got.key == tokens[$].key, "token key");
      check(tokens.size() > 0 && out.interval == tokens[$].interval, "token interval");
      check(!out.late, "token never late");
      check(out.msg_idx == msg_count, "token message index");
      if (prev_valid) check(prev_token || key_lt(prev_key, got.key), "token after smaller keys");
      token_outstanding = 1'b0;
      prev_valid = 1'b1;
      prev_key = got.key;
      prev_token = 1'b1;
      return;
    end
    check(out.msg_idx == msg_count, "message index");
    msg_count++;
    check(expect_q[port].size() > 0, "release with nothing committed");
    if (expect_q[port].size() == 0) return;
    check(got == expect_q[port][0], "event content and per-port order");
    void'(expect_q[port].pop_front());
    if (latency_check && push_cycle[port].size() > 0) begin
      int unsigned latency;
      latency = int'(cycle - push_cycle[port][0]);
      if (latency > max_latency) max_latency = latency;
    end
    if (push_cycle[port].size() > 0) void'(push_cycle[port].pop_front());
    if (out.late) begin
      late_seen++;
      if (port != late_limit_port) late_other_port++;
      return;
    end
    check(out.interval == interval_of(got.key), "interval of the event key");
    if (prev_valid) begin
      if (prev_token) begin
        check(!key_lt(got.key, prev_key), "event after token has key >= token key");
      end else begin
        check(!key_lt(got.key, prev_key), "keys in order");
        if (got.key == prev_key) begin
          check(port >= prev_port, "equal keys in port order");
          if (port != prev_port) tie_seen++;
        end
      end
    end
    prev_valid = 1'b1;
    prev_key   = got.key;
    prev_token = 1'b0;
    prev_port  = port;
  endtask

  task automatic commit_frame(input int p, input frame_t frame);
    for (int m = 0; m < frame.count; m++) begin
      klt_event_t e;
      e = '0;
      e.kind = klt_kind_e'($urandom_range(1, 5));
      e.port = PortW'(p);
      e.rule = RuleW'($urandom);
      e.line_b = 1'($urandom);
      e.channel = ChannelW'($urandom);
      e.session = SessionW'($urandom);
      e.seq = {$urandom, $urandom};
      e.order_id = {32'(p), 32'(id_count[p])};
      e.key = frame.key;
      e.ts = {16'(cycle), 32'($urandom), 32'($urandom)};
      e.step_cnt = StepCntW'($urandom);
      e.stream_a = StreamW'($urandom);
      id_count[p]++;
      fifo[p].push_back(e);
      expect_q[p].push_back(e);
      push_cycle[p].push_back(cycle);
    end
  endtask

  // frames start, wait for their verdict, commit; the watermark is the oldest pending key
  task automatic step_ports();
    logic tie_start;
    tie_start = ($urandom_range(999) < tie_permille);
    for (int p = 0; p < NumPorts; p++) begin
      klt_key_t floor_key;
      logic start;
      start = tie_start || $urandom_range(999) < start_permille;
      // back-to-back 64-byte frames: one start every 10 or 11 cycles
      if (line_rate) begin
        start = (cycle >= next_start[p]);
        if (start) begin
          next_start[p] = next_start[p] + (long_gap[p] ? 11 : 10);
          long_gap[p]   = !long_gap[p];
        end
      end
      if (generate_on && start) begin
        frame_t frame;
        int delay;
        delay = $urandom_range(max_delay, min_delay);
        if (stuck_port0 && p == 0 && $urandom_range(99) < 3) delay = Cfg.MergerSkewCycles + 316;
        frame.key = tb_out.tap;
        frame.count = $urandom_range(max_msgs, 1);
        frame.commit_at = cycle + delay;
        if (frame.commit_at <= last_commit[p]) frame.commit_at = last_commit[p] + 1;
        last_commit[p] = frame.commit_at;
        pending[p].push_back(frame);
      end
      if (backlog && generate_on) begin
        frame_t frame;
        frame.key = tb_out.tap;
        frame.count = 1;
        frame.commit_at = cycle;
        commit_frame(p, frame);
      end
      while (pending[p].size() > 0 && pending[p][0].commit_at <= cycle) begin
        commit_frame(p, pending[p][0]);
        void'(pending[p].pop_front());
      end
      floor_key = (pending[p].size() > 0) ? pending[p][0].key : tb_out.tap - WmDepth;
      if (!key_lt(floor_key, wm[p])) wm[p] = floor_key;
    end
  endtask

  task automatic step_token();
    if (token_period == 0 || token_outstanding || !generate_on) begin
      tb_out.boundary = 1'b0;
      return;
    end
    if ($urandom_range(token_period - 1) == 0) begin
      token_ref_t t;
      t.key = tb_out.tap;
      t.interval = next_interval;
      next_interval++;
      tokens.push_back(t);
      tb_out.boundary = 1'b1;
      tb_out.token.key = t.key;
      tb_out.token.time_at = {16'(cycle), 64'(cycle)};
      tb_out.token.interval = t.interval;
      tb_out.token.apply = 1'($urandom);
      token_outstanding = 1'b1;
    end else begin
      tb_out.boundary = 1'b0;
    end
  endtask

  task automatic drive();
    for (int p = 0; p < NumPorts; p++) begin
      drv_valid[p] = (fifo[p].size() > 0);
      ev_valid[p]  = drv_valid[p];
      ev[p]        = drv_valid[p] ? fifo[p][0] : klt_event_t'($urandom);
      watermark[p] = wm[p];
    end
    drv_ready = ev_ready;
  endtask

  // one cycle: account for the last edge, check, then drive the next
  task automatic tick();
    @(negedge clk);
    cycle++;
    for (int p = 0; p < NumPorts; p++) begin
      if (drv_valid[p] && drv_ready[p]) void'(fifo[p].pop_front());
    end
    if (rst_n) check_output();
    if (out_valid) begin
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
      run_busy++;
      if (run_busy > max_run_busy) max_run_busy = run_busy;
    end else begin
      run_busy = 0;
    end
    tb_out.tap = tb_out.tap + (gap_jump ? 32'h0800_0000 : 32'd2);
    if (gap_jump) prev_valid = 1'b0;
    if (rst_n) begin
      step_ports();
      step_token();
    end
    drive();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic drain(input int limit);
    int   waited;
    logic busy;
    generate_on = 1'b0;
    backlog = 1'b0;
    waited = 0;
    do begin
      tick();
      waited++;
      busy = token_outstanding;
      for (int p = 0; p < NumPorts; p++) begin
        if (expect_q[p].size() > 0 || pending[p].size() > 0) busy = 1'b1;
      end
    end while (busy && waited < limit);
    check(!busy, "everything released after the watermarks pass");
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_models();
    drive();
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      check(ev_ready == '0, "no event accepted in reset");
      check(!out_valid, "no release in reset");
      tb_out.tap = tb_out.tap + 2;
      for (int p = 0; p < NumPorts; p++) wm[p] = tb_out.tap - WmDepth;
      drive();
    end
    rst_n = 1'b1;
  endtask

  // the first cycle after reset carries an event on port 3
  task automatic first_cycle_event();
    frame_t frame;
    frame.key = tb_out.tap - 2;
    frame.count = 1;
    frame.commit_at = cycle;
    commit_frame(3, frame);
    drive();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    errors = 0;
    released = 0;
    late_seen = 0;
    late_other_port = 0;
    skew_seen = 0;
    tokens_seen = 0;
    tie_seen = 0;
    max_latency = 0;
    first_out = -1;
    last_out = 0;
    max_run_busy = 0;
    run_busy = 0;
    next_interval = 1;
    tb_out = '0;
    tb_out.tap = $urandom;
    for (int p = 0; p < NumPorts; p++) id_count[p] = 0;
    start_permille = 40;
    tie_permille = 10;
    min_delay = 5;
    max_delay = 40;
    max_msgs = 3;
    token_period = 0;
    generate_on = 1'b1;
    backlog = 1'b0;
    gap_jump = 1'b0;
    stuck_port0 = 1'b0;
    latency_check = 1'b0;
    line_rate = 1'b0;
    expect_no_late = 1'b1;
    late_limit_port = 0;
    clear_models();
    drive();

    do_reset(5);
    case (test)
      "basic": begin
        start_permille = 40;
        token_period   = 400;
        run(20000);
        drain(2000);
      end
      "ties": begin
        tie_permille = 40;
        start_permille = 10;
        max_msgs = 2;
        max_delay = 8;
        min_delay = 8;
        run(10000);
        drain(2000);
        check(tie_seen > 100, "ties between ports were exercised");
      end
      "skew": begin
        stuck_port0 = 1'b1;
        expect_no_late = 1'b0;
        run(20000);
        drain(3000);
        check(late_seen > 0, "a lagging port produced late events");
        check(late_other_port == 0, "late events only from the lagging port");
        check(skew_seen > 0, "skew exclusions counted");
      end
      "gap": begin
        run(3000);
        drain(2000);
        gap_jump = 1'b1;
        run(24);
        gap_jump = 1'b0;
        generate_on = 1'b1;
        run(5000);
        drain(2000);
      end
      "token": begin
        token_period   = 60;
        start_permille = 40;
        run(20000);
        drain(2000);
        check(tokens_seen > 100, "tokens released");
      end
      "fullload": begin
        // a frame every 10.5 cycles per port, verdict 22 cycles after the start
        line_rate = 1'b1;
        for (int p = 0; p < NumPorts; p++) begin
          next_start[p] = cycle + longint'($urandom_range(10));
          long_gap[p]   = 1'($urandom);
        end
        tie_permille = 0;
        min_delay = 22;
        max_delay = 22;
        max_msgs = 1;
        latency_check = 1'b1;
        run(10000);
        // then every port in phase, so eight frames commit in the same cycle
        for (int p = 0; p < NumPorts; p++) begin
          next_start[p] = cycle + 1;
          long_gap[p]   = 1'b0;
        end
        run(10000);
        drain(2000);
        $display("full load: %0d events, commit to release at most %0d cycles", released,
                 max_latency);
        check(max_latency <= 16, "commit to release within 16 cycles at full load");
        // backlog: every port holds events, so only the free slot may interrupt the output
        latency_check = 1'b0;
        line_rate = 1'b0;
        generate_on = 1'b1;
        backlog = 1'b1;
        first_out = -1;
        start_permille = 0;
        max_run_busy = 0;
        run(3000);
        drain(30000);
        $display("backlog: longest run of releases %0d cycles", max_run_busy);
        check(max_run_busy == Cfg.ScrubPeriod - 1, "one release per cycle but one slot in 256");
      end
      "reset": begin
        start_permille = 40;
        token_period   = 300;
        for (int r = 0; r < 4; r++) begin
          run(3000 + r * 500);
          do_reset(2 + r);
          first_cycle_event();
        end
        run(3000);
        drain(2000);
      end
      default: begin
        $display("unknown test %s", test);
        errors++;
      end
    endcase

    if (expect_no_late) check(late_seen == 0, "no late events without a lagging port");
    if (expect_no_late) check(skew_seen == 0, "no skew exclusion without a lagging port");
    $display("test %s: %0d released, %0d late, %0d tokens, %0d ties, %0d checks, %0d errors", test,
             released, late_seen, tokens_seen, tie_seen, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
