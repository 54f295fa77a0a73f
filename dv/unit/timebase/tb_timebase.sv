module tb_timebase;
  import klt_pkg::*;

  localparam klt_cfg_t Cfg = KltCfgFull;
  localparam int unsigned MinCycles = Cfg.MinBoundaryCycles;
  localparam logic [IncrW-1:0] IncrReset = 40'd10995116278;
  localparam longint unsigned NsPerMs = 64'd1_000_000;
  localparam longint unsigned NsPerS = 64'd1_000_000_000;
  localparam logic signed [31:0] QuarterNs = 32'sd1073741824;

  // reference pipeline depths of the time base as specified
  localparam int unsigned ChangeLag = 4;
  localparam int unsigned StepCntLag = 5;
  localparam int unsigned ScheduleCycles = 132;
  localparam int unsigned PredictLag = 140;
  localparam int unsigned StepHold = 135;
  localparam int unsigned LeadCycles = 134;
  localparam int unsigned FlightCycles = 6;
  localparam int unsigned PredictCycles = 1;
  localparam int unsigned NextCycles = 4;
  localparam int unsigned PpsLag = 3;
  localparam int unsigned HistDepth = 16;

  typedef logic [95:0] acc_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pps = 1'b0;
  logic apply_pending = 1'b0;
  klt_tb_cfg_t cfg;
  klt_tb_out_t tb_out;
  klt_tb_status_t status;

  always #5 clk = !clk;

  klt_timebase #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pps_i          (pps),
      .cfg_i          (cfg),
      .apply_pending_i(apply_pending),
      .tb_o           (tb_out),
      .status_o       (status)
  );

  int unsigned checks;
  int unsigned errors;
  int unsigned boundaries_seen;
  int unsigned skips_seen;
  int unsigned steps_seen;
  int unsigned pps_seen;
  string test_name;
  int unsigned seed;

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // reference model, advanced once per cycle at the falling edge
  longint cycle;
  acc_t model_acc;
  acc_t incr_hist[HistDepth];
  acc_t step_hist[HistDepth];
  logic go_hist[HistDepth];
  logic [IncrW-1:0] prev_incr;
  logic [IncrW-1:0] older_incr;
  logic prev_step_arm;
  logic prev_slew_arm;
  klt_tb_cfg_t prev_cfg;
  logic [33:0] prev_len;
  logic prev_pps;
  logic prev_apply;

  logic step_pending;
  logic signed [TimeW-1:0] step_offset;
  klt_time_t step_at;
  logic slew_pending;
  logic signed [31:0] slew_armed_offset;
  logic [31:0] slew_armed_cycles;
  klt_time_t slew_at;
  logic signed [31:0] slew_offset;
  longint slew_end;
  longint slew_hold_until;
  longint slew_fired;
  klt_time_t slew_fired_now;
  klt_time_t slew_prior_now;
  longint step_fired;
  int unsigned slews_seen;
  int unsigned slews_beside_step;
  int unsigned slews_on_visible;
  logic [StepCntW-1:0] step_count;

  logic sched_on;
  longint unsigned next_boundary;
  logic [33:0] sched_len;
  longint valid_from;
  longint last_pulse;
  logic expect_boundary;
  logic [IntervalW-1:0] interval;
  logic [31:0] skipped;
  logic [31:0] clamp_count;
  int unsigned clamps_seen;
  longint unsigned next_multiple_prev;
  longint pred_start;
  klt_time_t pred_now;
  longint fired_start;
  klt_time_t fired_now;
  klt_time_t fired_at;
  logic signed [TimeW-1:0] fired_offset;
  longint hold_until;
  int unsigned predicted_seen;
  logic lead_active;
  longint lead_start;
  logic [33:0] lead_len;
  longint unsigned lead_base;
  int unsigned lead_taken;
  int unsigned late_seen;
  int unsigned late_boundaries;

  longint pps_capture_at;
  klt_time_t pps_expect;
  klt_time_t now_hist[HistDepth];
  logic [31:0] pps_count;

  function automatic acc_t sext_time(logic signed [TimeW-1:0] value);
    return {value, 16'h0};
  endfunction

  // multiples counted modulo 2^64, where 2^64 is the multiple 0
  function automatic longint unsigned next_multiple(longint unsigned t, logic [33:0] len);
    logic [65:0] product;
    product = 66'(t / 64'(len) + 1) * 66'(len);
    return (product[65:64] != 0) ? 64'd0 : product[63:0];
  endfunction

  // a scheduled time is reached when the time less it, as a signed 64.16 value, is not negative
  function automatic logic time_reached(klt_time_t now, klt_time_t at);
    klt_time_t diff;
    diff = now - at;
    return !diff[79];
  endfunction

  function automatic logic ns_above(longint unsigned x, longint unsigned t);
    longint unsigned diff;
    diff = t - x;
    return diff[63];
  endfunction

  task automatic model_reset();
    cycle = 0;
    model_acc = '0;
    for (int i = 0; i < HistDepth; i++) begin
      incr_hist[i] = '0;
      step_hist[i] = '0;
      go_hist[i] = 1'b0;
      now_hist[i] = '0;
    end
    prev_incr = IncrReset;
    older_incr = IncrReset;
    prev_step_arm = 1'b0;
    prev_slew_arm = 1'b0;
    prev_len = '0;
    prev_pps = 1'b0;
    prev_apply = 1'b0;
    step_pending = 1'b0;
    slew_pending = 1'b0;
    slew_offset = '0;
    slew_end = -1;
    slew_hold_until = 0;
    slew_fired = -1;
    slew_fired_now = '0;
    slew_prior_now = '0;
    step_fired = -1;
    step_count = '0;
    sched_on = 1'b0;
    next_boundary = 0;
    sched_len = '0;
    valid_from = 0;
    last_pulse = -1;
    expect_boundary = 1'b0;
    interval = '0;
    skipped = '0;
    clamp_count = '0;
    pred_start = -100000;
    pred_now = '0;
    fired_start = -100000;
    fired_now = '0;
    fired_at = '0;
    fired_offset = '0;
    hold_until = 0;
    lead_active = 1'b0;
    lead_start = 0;
    lead_len = '0;
    lead_base = 0;
    pps_capture_at = -1;
    pps_expect = '0;
    pps_count = '0;
  endtask

  function automatic int unsigned slot(longint n);
    return int'(n % HistDepth);
  endfunction

  // compare the outputs of this cycle, then advance the model by one cycle
  task automatic model_cycle();
    klt_time_t now;
    acc_t inc;
    acc_t delta;
    logic step_go;
    logic slew_go;
    logic restart;
    logic step_restart;
    logic reached;
    logic accept;
    logic in_flight;
    logic lead_restart;
    logic switch_now;
    logic lead_fits;
    longint unsigned lead_pick;
    longint unsigned now_ns;
    longint unsigned next_ns;
    acc_t next_acc;

    now = model_acc[95:16];
    now_hist[slot(cycle)] = now;

    // published values
    if (cycle >= StepCntLag && go_hist[slot(cycle-StepCntLag)]) step_count++;
    check(tb_out.now == now, $sformatf("now %h expected %h", tb_out.now, now));
    check(tb_out.tap == klt_key_t'(2 * cycle), $sformatf("tap %h", tb_out.tap));
    check(tb_out.half_incr == (cycle >= ChangeLag ? incr_hist[slot(cycle-ChangeLag)][48:17] : 32'h0),
          $sformatf("half_incr %h", tb_out.half_incr));
    check(tb_out.step_cnt == step_count, $sformatf("step_cnt %0d expected %0d", tb_out.step_cnt,
                                                   step_count));
    check(tb_out.boundary == expect_boundary, $sformatf("boundary %0b expected %0b",
                                                        tb_out.boundary, expect_boundary));
    if (expect_boundary) begin
      boundaries_seen++;
      $display("cycle %0d: boundary %0d at %0d ns", cycle, interval, now[79:16]);
      check(tb_out.token.key == klt_key_t'(2 * cycle), "token key");
      check(tb_out.token.time_at == now, "token time");
      check(tb_out.token.interval == interval, $sformatf("token interval %0d expected %0d",
                                                         tb_out.token.interval, interval));
      check(tb_out.token.apply == prev_apply, "token apply");
      check(!ns_above(next_multiple_prev, tb_out.now[79:16]), "boundary before its multiple");
      if (cycle >= 1 && !ns_above(next_multiple_prev, now_hist[slot(cycle-1)][79:16]) &&
          !(cycle >= StepCntLag && go_hist[slot(cycle-StepCntLag)])) begin
        late_boundaries++;
        $display("cycle %0d: boundary at %0d ns reached in an earlier cycle", cycle,
                 next_multiple_prev);
      end
    end
    check(status.interval == interval, "status interval");
    check(status.incr_clamped == clamp_count, $sformatf("clamped %0d expected %0d",
                                                        status.incr_clamped, clamp_count));
    check(status.boundaries_skipped == skipped, $sformatf("skipped %0d expected %0d",
                                                          status.boundaries_skipped, skipped));
    if (cycle == pps_capture_at) begin
      pps_count++;
      pps_seen++;
    end
    if (pps_capture_at >= 0 && cycle >= pps_capture_at) begin
      check(status.pps_time == pps_expect, $sformatf("pps time %h expected %h", status.pps_time,
                                                     pps_expect));
    end
    check(status.pps_count == pps_count, "pps count");

    // step and slew decisions of this cycle
    step_go = step_pending && !prev_step_arm && time_reached(now, step_at) &&
        (cycle >= hold_until);
    // the fired step keeps its own schedule, whatever an arm in the next cycles brings
    if (step_go) begin
      steps_seen++;
      step_fired = cycle;
      fired_start = pred_start;
      fired_now = pred_now;
      fired_at = step_at;
      fired_offset = step_offset;
    end
    if (prev_step_arm) begin
      step_pending = 1'b1;
      step_offset = prev_cfg.step_offset;
      step_at = prev_cfg.step_at;
    end else if (step_go) begin
      step_pending = 1'b0;
    end
    // a slew armed in cycle a fires no earlier than cycle a + 4
    slew_go = slew_pending && !prev_slew_arm && time_reached(now, slew_at) &&
        (cycle >= slew_hold_until);
    if (slew_go) begin
      slew_offset = slew_armed_offset;
      slew_end = cycle + longint'(slew_armed_cycles) - 1;
      slew_fired = cycle;
      slew_fired_now = now;
      slew_prior_now = now_hist[slot(cycle-1)];
      slews_seen++;
      if (step_go) slews_beside_step++;
      if (cycle >= StepCntLag && go_hist[slot(cycle-StepCntLag)]) slews_on_visible++;
    end
    if (prev_slew_arm) begin
      slew_pending = 1'b1;
      slew_hold_until = cycle + 3;
      slew_armed_offset = prev_cfg.slew_offset;
      slew_armed_cycles = prev_cfg.slew_cycles;
      slew_at = prev_cfg.slew_at;
    end else if (slew_go) begin
      slew_pending = 1'b0;
    end

    check(status.step_pending == step_pending, "step pending");
    check(status.slew_pending == slew_pending, "slew pending");
    check(status.slew_active == (cycle <= slew_end), "slew active");

    // increment used in this cycle, from the setting two cycles before
    inc = {56'h0, older_incr};
    if (cycle <= slew_end) inc = inc + {{64{slew_offset[31]}}, slew_offset};
    if ($signed(inc) <= 0) begin
      inc = 1;
      if (clamp_count != '1) clamp_count++;
      clamps_seen++;
    end
    incr_hist[slot(cycle)] = inc;
    step_hist[slot(cycle)] = step_go ? sext_time(step_offset) : '0;
    go_hist[slot(cycle)] = step_go;

    delta = '0;
    if (cycle >= ChangeLag) delta = incr_hist[slot(cycle-ChangeLag)] + step_hist[slot(cycle-ChangeLag)];
    next_acc = model_acc + delta;

    // boundary schedule
    now_ns = now[79:16];
    next_ns = next_acc[95:32];
    step_restart = cycle >= StepCntLag && go_hist[slot(cycle-StepCntLag)];
    in_flight = 1'b0;
    for (int k = 0; k < FlightCycles; k++) begin
      if (cycle >= k && go_hist[slot(cycle-k)]) in_flight = 1'b1;
    end

    // a new length takes effect once its first multiples are computed
    lead_restart = (cfg.interval_len != prev_len) || (lead_active && in_flight);
    switch_now = lead_active && !lead_restart && (cycle == lead_start + LeadCycles);
    lead_fits = 1'b0;
    lead_pick = 0;
    if (switch_now && lead_len != 0) begin
      longint unsigned first;
      longint unsigned second;
      first = next_multiple(lead_base, lead_len);
      second = next_multiple(first, lead_len);
      lead_fits = ns_above(first, now_ns) || ns_above(second, now_ns);
      lead_pick = ns_above(first, now_ns) ? first : second;
    end
    if (lead_restart) begin
      lead_active = 1'b1;
      lead_start = cycle;
      lead_len = cfg.interval_len;
      lead_base = now_ns;
    end else if (switch_now) begin
      lead_active = 1'b0;
    end
    restart = step_restart || (switch_now && !lead_fits);
    reached = sched_on && (cycle >= valid_from) && !ns_above(next_boundary, next_ns);
    accept = reached && (last_pulse < 0 || (cycle + 1 - last_pulse) >= MinCycles);
    expect_boundary = accept;
    next_multiple_prev = next_boundary;
    if (accept) begin
      last_pulse = cycle + 1;
      interval++;
    end
    if (reached && !accept) begin
      $display("cycle %0d: boundary at %0d ns skipped", cycle + 1, next_ns);
      skipped++;
      skips_seen++;
    end
    if (switch_now && lead_fits) begin
      sched_len = lead_len;
      sched_on = 1'b1;
      next_boundary = lead_pick;
      valid_from = cycle + PredictCycles + (reached ? 1 : 0);
      lead_taken++;
    end else if (restart) begin
      if (switch_now) begin
        sched_len = lead_len;
        if (lead_len != 0) late_seen++;
      end
      sched_on = (sched_len != 0);
      if (sched_on) begin
        next_boundary = next_multiple(now_ns, sched_len);
        valid_from = cycle + ScheduleCycles;
        // a step whose schedule was computed ahead from its own time, or the time of the arm or
        // of the length switch when that is later, plus its offset
        if (step_restart && cycle - fired_start >= PredictLag) begin
          acc_t landing;
          longint unsigned first;
          longint unsigned second;
          landing = {time_reached(fired_now, fired_at) ? fired_now : fired_at, 16'h0} +
              sext_time(fired_offset);
          first = next_multiple(landing[95:32], sched_len);
          second = next_multiple(first, sched_len);
          if (ns_above(first, now_ns) || ns_above(second, now_ns)) begin
            next_boundary = ns_above(first, now_ns) ? first : second;
            valid_from = cycle + PredictCycles + (reached ? 1 : 0);
            predicted_seen++;
          end else begin
            late_seen++;
          end
        end else if (step_restart) begin
          late_seen++;
        end
      end
    end else if (reached) begin
      next_boundary = next_multiple(next_boundary, sched_len);
      valid_from = cycle + NextCycles;
    end

    // pps: first sample high at the end of this cycle
    if (pps && !prev_pps) begin
      pps_capture_at = cycle + PpsLag;
      pps_expect = now;
    end

    if (cfg.step_arm || switch_now) begin
      pred_start = cycle;
      pred_now = now;
      hold_until = cycle + StepHold;
    end
    prev_pps = pps;
    prev_apply = apply_pending;
    older_incr = prev_incr;
    prev_incr = cfg.incr;
    prev_step_arm = cfg.step_arm;
    prev_slew_arm = cfg.slew_arm;
    prev_len = cfg.interval_len;
    prev_cfg = cfg;
    model_acc = next_acc;
    cycle++;
  endtask

  always @(negedge clk) begin
    if (!rst_n) model_reset();
    else model_cycle();
  end

  // stimulus helpers, all changes just after the rising edge
  task automatic wait_cycles(input longint n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic arm_step(input logic signed [TimeW-1:0] offset, input klt_time_t at);
    cfg.step_offset = offset;
    cfg.step_at = at;
    cfg.step_arm = 1'b1;
    wait_cycles(1);
    cfg.step_arm = 1'b0;
  endtask

  task automatic arm_slew(input logic signed [31:0] offset, input logic [31:0] cycles,
                          input klt_time_t at);
    cfg.slew_offset = offset;
    cfg.slew_cycles = cycles;
    cfg.slew_at = at;
    cfg.slew_arm = 1'b1;
    wait_cycles(1);
    cfg.slew_arm = 1'b0;
  endtask

  task automatic pps_pulse(input int unsigned width);
    pps = 1'b1;
    wait_cycles(width);
    pps = 1'b0;
  endtask

  function automatic klt_time_t ns(input longint unsigned value);
    return {value, 16'h0};
  endfunction

  // step so that the time lands shortly before a given value
  task automatic step_to(input longint unsigned target_ns, input longint unsigned before_ns);
    klt_time_t now;
    now = tb_out.now;
    arm_step(signed'(ns(target_ns - before_ns) - now - ns(64'd10)), now);
    wait_cycles(8);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    wait_cycles(cycles);
    rst_n = 1'b1;
  endtask

  // tests
  task automatic test_basic();
    wait_cycles(20000);
    cfg.incr = 40'd13743895347;  // 3.2 ns
    wait_cycles(5000);
    cfg.incr = IncrReset + 40'd4295;  // about +1 ppm
    pps_pulse(3);
    wait_cycles(7777);
    pps_pulse(1);
    wait_cycles(1000);
    cfg.incr = 40'hff_ffff_ffff;
    wait_cycles(3);
    cfg.incr = 40'd1;
    wait_cycles(3);
    cfg.incr = IncrReset;
    wait_cycles(20000);
    pps_pulse(100);
    wait_cycles(500);
  endtask

  task automatic test_long();
    real ideal;
    real seen;
    wait_cycles(2_000_000);
    seen = real'(tb_out.now) / 65536.0;
    ideal = real'(cycle - ChangeLag) * 2.56;
    $display("after %0d cycles: time %.6f ns, ideal %.6f ns, error %.3e ns", cycle, seen, ideal,
             seen - ideal);
    check(seen - ideal < 1.0e-3 && seen - ideal > -1.0e-3, "drift against 2.56 ns per cycle");
  endtask

  task automatic test_step();
    wait_cycles(100);
    arm_step(signed'(ns(NsPerS)), ns(64'd1000));
    wait_cycles(600);
    check(tb_out.now > ns(NsPerS), "forward step applied");
    arm_step(-signed'(ns(NsPerMs / 2)), tb_out.now + ns(64'd500));
    wait_cycles(600);
    // at a time already reached
    arm_step(signed'(ns(64'd77)) + 80'sd12345, ns(64'd5));
    wait_cycles(200);
    // a second arm replaces the first
    arm_step(signed'(ns(64'd1000)), tb_out.now + ns(64'd200));
    wait_cycles(10);
    arm_step(-signed'(ns(64'd3)), tb_out.now + ns(64'd100));
    wait_cycles(200);
    // arm in the cycle the pending step would fire
    arm_step(signed'(ns(64'd1)), tb_out.now + ns(64'd20));
    wait_cycles(6);
    arm_step(signed'(ns(64'd2)), tb_out.now + ns(64'd40));
    wait_cycles(200);
    arm_step(-signed'(ns(64'd10)), '0);
    wait_cycles(200);
    check(steps_seen == 6, $sformatf("steps applied %0d", steps_seen));
  endtask

  task automatic test_slew();
    wait_cycles(50);
    arm_slew(32'sd4295, 32'd1000, ns(64'd500));
    wait_cycles(2000);
    arm_slew(-32'sd100000, 32'd1, tb_out.now + ns(64'd100));
    wait_cycles(300);
    arm_slew(32'sd7, 32'd0, tb_out.now);
    wait_cycles(100);
    arm_slew(32'sd1000, 32'd500, tb_out.now + ns(64'd10));
    wait_cycles(100);
    arm_slew(-32'sd2000, 32'd300, tb_out.now + ns(64'd10));
    wait_cycles(100);
    cfg.incr = IncrReset + 40'd999;
    wait_cycles(1000);
    arm_slew(32'sd5, 32'd10, tb_out.now + ns(64'd30));
    arm_step(signed'(ns(64'd1000)), tb_out.now + ns(64'd20));
    wait_cycles(200);
    cfg.incr = IncrReset;
    wait_cycles(100);
  endtask

  // a slew armed with a time already reached fires four cycles after its arm, a later one when
  // its time is reached
  task automatic test_slew_hold();
    longint armed;
    wait_cycles(50);
    armed = cycle;
    arm_slew(32'sd1000, 32'd20, tb_out.now);
    wait_cycles(2);
    check(status.slew_pending && !status.slew_active, "slew held after its arm");
    wait_cycles(10);
    check(slew_fired == armed + 4, $sformatf(
          "slew fired in cycle %0d, armed in %0d", slew_fired, armed));
    wait_cycles(50);
    armed = cycle;
    arm_slew(-32'sd3000, 32'd30, tb_out.now + ns(64'd200));
    wait_cycles(20);
    check(status.slew_pending && slews_seen == 1, "slew waits for its time");
    wait_cycles(150);
    check(slews_seen == 2 && slew_fired > armed + 70, $sformatf(
          "slew fired in cycle %0d, armed in %0d", slew_fired, armed));
    armed = cycle;
    arm_slew(32'sd77, 32'd1, tb_out.now - ns(64'd1000));
    wait_cycles(10);
    check(slews_seen == 3 && slew_fired == armed + 4, "slew armed for a time behind");
  endtask

  // an arm inside the hold replaces the held slew and starts the hold again, also in the cycle
  // before the held slew would fire
  task automatic test_slew_rearm();
    longint armed;
    wait_cycles(50);
    arm_slew(32'sd500, 32'd10, tb_out.now);
    wait_cycles(1);
    armed = cycle;
    arm_slew(-32'sd700, 32'd12, tb_out.now);
    wait_cycles(10);
    check(slews_seen == 1 && slew_fired == armed + 4 && slew_offset == -32'sd700, $sformatf(
          "rearmed slew fired in cycle %0d, armed in %0d", slew_fired, armed));
    wait_cycles(50);
    arm_slew(32'sd900, 32'd10, tb_out.now);
    wait_cycles(2);
    armed = cycle;
    arm_slew(32'sd300, 32'd5, tb_out.now);
    wait_cycles(10);
    check(slews_seen == 2 && slew_fired == armed + 4 && slew_offset == 32'sd300, $sformatf(
          "slew armed in the last held cycle fired in %0d, armed in %0d", slew_fired, armed));
    repeat (20) begin
      arm_slew(signed'(32'($urandom_range(0, 20000)) - 32'd10000), 32'($urandom_range(0, 8)),
               tb_out.now + ns(64'($urandom_range(0, 12))));
      wait_cycles($urandom_range(0, 6));
    end
    wait_cycles(100);
  endtask

  // a pending slew replaced long before its time never fires
  task automatic test_slew_replace();
    klt_time_t first_at;
    wait_cycles(50);
    first_at = tb_out.now + ns(64'd1000);
    arm_slew(32'sd2000, 32'd100, first_at);
    wait_cycles(100);
    arm_slew(-32'sd2500, 32'd50, tb_out.now + ns(64'd100));
    wait_cycles(100);
    check(slews_seen == 1 && slew_offset == -32'sd2500, "replacing slew fired");
    wait_cycles(400);
    check(time_reached(tb_out.now, first_at), "time of the replaced slew reached");
    check(slews_seen == 1 && !status.slew_pending && !status.slew_active,
          "replaced slew never fires");
  endtask

  // a slew that fires during another ends it, a slew of zero cycles too
  task automatic test_slew_overlap();
    longint armed;
    wait_cycles(50);
    arm_slew(32'sd3000, 32'd1000, tb_out.now);
    wait_cycles(100);
    armed = cycle;
    arm_slew(-32'sd5000, 32'd200, tb_out.now);
    check(status.slew_active, "first slew active across the arm");
    wait_cycles(10);
    check(slews_seen == 2 && slew_fired == armed + 4 && slew_end == armed + 203, $sformatf(
          "second slew fired in cycle %0d, ends in %0d", slew_fired, slew_end));
    check(status.slew_active, "second slew active");
    wait_cycles(50);
    armed = cycle;
    arm_slew(32'sd123, 32'd0, tb_out.now);
    wait_cycles(2);
    check(status.slew_active && status.slew_pending, "active slew held across the arm");
    wait_cycles(6);
    check(slews_seen == 3 && slew_end == armed + 3, "slew of zero cycles ends the active one");
    check(!status.slew_active, "no slew active after a slew of zero cycles");
    arm_slew(32'sd400, 32'd300, tb_out.now + ns(64'd50));
    wait_cycles(100);
    arm_slew(-32'sd400, 32'd1, tb_out.now + ns(64'd50));
    wait_cycles(100);
    check(slews_seen == 5 && !status.slew_active, "slew of one cycle ends the active one");
  endtask

  // a slew fires at the first passing of its time and not again when a backward step brings the
  // time past it a second time
  task automatic test_slew_step_back();
    klt_time_t at;
    logic below;
    wait_cycles(50);
    at = tb_out.now + ns(64'd500);
    arm_slew(32'sd20000, 32'd100, at);
    wait_cycles(100);
    arm_step(-signed'(ns(64'd2000)), tb_out.now);
    wait_cycles(StepHold + StepCntLag);
    below = !time_reached(tb_out.now, at);
    check(below && slews_seen == 1 && slew_fired < step_fired, $sformatf(
          "slew fired in cycle %0d, step in %0d, time below the slew's time after the step %0b",
          slew_fired, step_fired, below));
    check(!time_reached(slew_prior_now, at) && time_reached(slew_fired_now, at),
          "slew not fired at the first passing");
    wait_cycles(1500);
    check(time_reached(tb_out.now, at), "time not past the slew's time again");
    check(slews_seen == 1 && !status.slew_pending && !status.slew_active,
          "slew fired again at the second passing");
  endtask

  // a step armed with its time reached in the firing cycle of a backward step, which takes the
  // time back below it during the hold, waits until the time reaches it again, and the first
  // step keeps the schedule computed ahead for it, which a boundary reached 50 ns after the step
  // shows, accepted or skipped
  task automatic test_step_over_step();
    localparam longint unsigned Length = 100_000;
    klt_time_t at;
    longint armed;
    longint unsigned visible_ns;
    longint unsigned multiple;
    cfg.interval_len = 34'(Length);
    wait_until(3 * Length);
    boundaries_seen = 0;
    skips_seen = 0;
    predicted_seen = 0;

    armed = cycle;
    visible_ns = tb_out.now[79:16] + 358;
    multiple = visible_ns / Length * Length;
    if (visible_ns - multiple < 2000) multiple -= Length;
    arm_step(signed'(ns(multiple - 50)) - signed'(ns(visible_ns)), tb_out.now);
    wait_cycles(StepHold - 1);
    at = tb_out.now;
    arm_step(signed'(ns(64'd3)), at);
    wait_cycles(StepHold + 10);
    check(steps_seen == 1 && step_fired == armed + StepHold && status.step_pending,
          "first step not fired on time");
    check(boundaries_seen + skips_seen == 1, $sformatf(
          "boundaries reached after the first step %0d", boundaries_seen + skips_seen));
    wait_cycles(Length / 2);
    check(steps_seen == 2 && step_fired > armed + 2 * StepHold + 500, $sformatf(
          "second step fired in cycle %0d, the earlier step in %0d", step_fired, armed + StepHold));
    check(predicted_seen == 2, $sformatf("steps with a schedule computed ahead %0d",
                                         predicted_seen));
    check(late_seen == 0, $sformatf("serial schedules %0d", late_seen));
    check(late_boundaries == 0, $sformatf("late boundaries %0d", late_boundaries));
  endtask

  // a pending slew whose time a forward step jumps over fires in the cycle the step becomes
  // visible, or four cycles after its arm when the step comes inside the hold
  task automatic test_slew_step_forward();
    klt_time_t at;
    longint armed;
    wait_cycles(50);
    at = tb_out.now + ns(64'd100_000);
    arm_slew(32'sd10000, 32'd200, at);
    wait_cycles(20);
    arm_step(signed'(ns(64'd200_000)), tb_out.now);
    wait_cycles(StepHold + 20);
    check(slews_seen == 1 && slew_fired == step_fired + StepCntLag, $sformatf(
          "slew fired in cycle %0d, step visible in %0d", slew_fired, step_fired + StepCntLag));
    check(!time_reached(slew_prior_now, at) && slew_fired_now - at > ns(64'd90_000),
          "slew time not jumped over");

    wait_cycles(300);
    arm_step(signed'(ns(64'd200_000)), tb_out.now);
    wait_cycles(StepHold + 1);
    at = tb_out.now + ns(64'd50_000);
    armed = cycle;
    arm_slew(-32'sd10000, 32'd200, at);
    wait_cycles(20);
    check(slews_seen == 2 && slew_fired == armed + 4 && step_fired + StepCntLag < slew_fired,
          $sformatf("slew armed in cycle %0d fired in %0d, step visible in %0d", armed, slew_fired,
                    step_fired + StepCntLag));
    check(time_reached(slew_fired_now, at), "slew fired before its time");
  endtask

  // a step and a slew firing in the same cycle, and slews whose hold ends in the cycle in which
  // a step becomes visible
  task automatic test_slew_step_same();
    longint armed;
    longint slew_armed;
    klt_time_t at;
    klt_time_t start;
    klt_time_t moved;
    acc_t rate;
    wait_cycles(50);
    armed = cycle;
    arm_step(signed'(ns(64'd1000)), tb_out.now);
    wait_cycles(StepHold - 5);
    arm_slew(QuarterNs, 32'd100, tb_out.now);
    wait_cycles(7);
    check(steps_seen == 1 && slews_seen == 1 && step_fired == armed + StepHold &&
          slew_fired == step_fired, $sformatf("step fired in cycle %0d, slew in %0d", step_fired,
                                             slew_fired));
    start = tb_out.now;
    wait_cycles(1);
    moved = tb_out.now - start - ns(64'd1000);
    rate = ({56'h0, IncrReset} + {{64{QuarterNs[31]}}, QuarterNs}) >> 16;
    check(moved >= rate[79:0] && moved <= rate[79:0] + 1, $sformatf(
          "time moved by %0d/65536 ns beside the step, slewed increment %0d/65536 ns", moved,
          rate[79:0]));
    wait_cycles(200);

    armed = cycle;
    arm_step(-signed'(ns(64'd1000)), tb_out.now);
    wait_cycles(StepHold);
    at = tb_out.now;
    slew_armed = cycle;
    arm_slew(32'sd20000, 32'd50, at);
    wait_cycles(20);
    check(steps_seen == 2 && step_fired == armed + StepHold &&
          slew_armed + 4 == step_fired + StepCntLag && slews_seen == 1 && status.slew_pending,
          "slew fired on the time before a backward step");
    wait_cycles(600);
    check(slews_seen == 2 && slew_fired > step_fired + StepCntLag + 300 &&
          !time_reached(slew_prior_now, at) && time_reached(slew_fired_now, at), $sformatf(
          "slew fired in cycle %0d, backward step visible in %0d", slew_fired,
          step_fired + StepCntLag));

    armed = cycle;
    arm_step(signed'(ns(64'd1000)), tb_out.now);
    wait_cycles(StepHold);
    at = tb_out.now + ns(64'd500);
    slew_armed = cycle;
    arm_slew(-32'sd20000, 32'd50, at);
    wait_cycles(20);
    check(steps_seen == 3 && slews_seen == 3 && step_fired == armed + StepHold &&
          slew_armed + 4 == step_fired + StepCntLag && slew_fired == step_fired + StepCntLag &&
          !time_reached(slew_prior_now, at), $sformatf(
          "slew fired in cycle %0d, forward step visible in %0d", slew_fired,
          step_fired + StepCntLag));
  endtask

  // steps with slews armed soon after them for times near the step's own time or its landing,
  // and each step armed only once the one before is visible
  task automatic test_slew_step_random();
    cfg.interval_len = 34'(64'd250_000);
    wait_cycles(200);
    for (int i = 0; i < 300; i++) begin
      longint unsigned at_ns;
      longint offset_ns;
      while (step_pending || cycle <= step_fired + StepCntLag) wait_cycles(1);
      at_ns = tb_out.now[79:16] + 64'($urandom_range(0, 600));
      offset_ns = longint'($urandom_range(0, 4000)) - 2000;
      arm_step(signed'(ns(64'(offset_ns))) + 80'($urandom_range(0, 65535)), ns(at_ns));
      wait_cycles($urandom_range(0, 200));
      arm_slew(signed'(32'($urandom_range(0, 200000)) - 32'd100000), 32'($urandom_range(0, 400)),
               ns(at_ns + 64'(offset_ns) + 64'($urandom_range(0, 1200)) - 64'd600) +
               80'($urandom_range(0, 65535)));
      wait_cycles($urandom_range(150, 1500));
    end
    $display("slew step random: %0d steps, %0d slews", steps_seen, slews_seen);
    $display("slews beside a step %0d, where a step becomes visible %0d", slews_beside_step,
             slews_on_visible);
    check(steps_seen == 300 && slews_seen > 200, $sformatf(
          "%0d steps and %0d slews fired", steps_seen, slews_seen));
  endtask

  // scheduled times with the integer nanoseconds of the time and a fraction above, at or below
  // its own: with the reset increment now(1603) is 4093.44 ns, now(1604) is exactly 4096 ns and
  // now(1605) is 4098.56 ns
  task automatic test_reach_fraction();
    localparam int Cases = 4;
    klt_time_t ats[Cases] = '{80'h1000_8000, 80'h1000_0000, 80'h1000_0001, 80'h0FFF_FFFF};
    longint fires[Cases] = '{1605, 1604, 1605, 1604};
    longint armed;
    for (int i = 0; i < Cases; i++) begin
      apply_reset(2);
      while (cycle < 1000) wait_cycles(1);
      cfg.slew_offset = QuarterNs;
      cfg.slew_cycles = 32'd20;
      cfg.slew_at = ats[i];
      cfg.slew_arm = 1'b1;
      arm_step(signed'(ns(64'd100)), ats[i]);
      cfg.slew_arm = 1'b0;
      wait_cycles(700);
      check(step_fired == fires[i] && slew_fired == fires[i], $sformatf(
            "time %h: step fired in cycle %0d, slew in %0d, expected %0d", ats[i], step_fired,
            slew_fired, fires[i]));
    end

    // 2^31 ns and more behind with equal upper words still counts as reached
    arm_step(signed'(ns(64'h9000_0000)), '0);
    wait_cycles(StepHold + 10);
    armed = cycle;
    arm_step(signed'(ns(64'd5)), ns(64'h1000_0000));
    wait_cycles(StepHold + 10);
    check(steps_seen == Cases + 2 && step_fired == armed + StepHold, $sformatf(
          "step for a time 2^31 ns behind fired in cycle %0d, armed in %0d", step_fired, armed));
  endtask

  // increments that would stop or reverse the time: a slew that cancels the increment exactly,
  // one larger than the increment, and an increment of zero
  task automatic test_clamp();
    wait_cycles(100);
    cfg.incr = 40'd3_000_000_000;
    wait_cycles(20);
    arm_slew(-32'sd2_000_000_000, 32'd50, tb_out.now + ns(64'd20));
    wait_cycles(150);
    check(clamps_seen == 0, $sformatf("clamped cycles %0d, expected none", clamps_seen));
    cfg.incr = 40'd2_147_483_648;
    wait_cycles(20);
    arm_slew(-32'sd2_147_483_648, 32'd40, tb_out.now + ns(64'd20));
    wait_cycles(150);
    check(clamps_seen == 40, $sformatf("clamped cycles %0d, expected 40", clamps_seen));
    cfg.incr = 40'd1_000_000_000;
    wait_cycles(20);
    arm_slew(-32'sd2_000_000_000, 32'd10, tb_out.now + ns(64'd20));
    wait_cycles(200);
    check(clamps_seen == 50, $sformatf("clamped cycles %0d, expected 50", clamps_seen));
    cfg.incr = '0;
    wait_cycles(25);
    cfg.incr = IncrReset;
    wait_cycles(200);
    check(clamps_seen == 75, $sformatf("clamped cycles %0d, expected 75", clamps_seen));
  endtask

  task automatic test_pps();
    for (int i = 0; i < 12; i++) begin
      wait_cycles(100 + 37 * i);
      pps_pulse(1 + (i % 4));
    end
    arm_step(signed'(ns(NsPerS)), '0);
    pps_pulse(2);
    wait_cycles(40);
    check(pps_seen == 13, $sformatf("pps captures %0d", pps_seen));
  endtask

  task automatic wait_spacing();
    wait_cycles(MinCycles + 10);
  endtask

  task automatic test_boundary();
    // 1 ms from time zero, three boundaries
    cfg.interval_len = 34'(NsPerMs);
    wait_cycles(1_200_000);
    check(boundaries_seen == 3, $sformatf("1 ms boundaries %0d", boundaries_seen));
    // 10 s, reached by stepping close to the multiples
    cfg.interval_len = 34'(10 * NsPerS);
    wait_spacing();
    step_to(10 * NsPerS, 20000);
    wait_cycles(9000);
    wait_spacing();
    step_to(20 * NsPerS, 30000);
    apply_pending = 1'b1;
    wait_cycles(13000);
    apply_pending = 1'b0;
    check(boundaries_seen == 5, $sformatf("10 s boundaries %0d", boundaries_seen));
    wait_spacing();
    // 7.3 s and 1.234567 ms
    cfg.interval_len = 34'(64'd7_300_000_000);
    wait_cycles(100);
    step_to(64'd21_900_000_000, 1000);
    wait_cycles(1000);
    check(boundaries_seen == 6, $sformatf("7.3 s boundaries %0d", boundaries_seen));
    wait_spacing();
    cfg.interval_len = 34'(64'd1_234_567);
    wait_cycles(1_000_000);
    check(boundaries_seen >= 8, $sformatf("1.234567 ms boundaries %0d", boundaries_seen));
    // disabled
    cfg.interval_len = '0;
    wait_cycles(10);
    boundaries_seen = 0;
    wait_cycles(500_000);
    check(boundaries_seen == 0, $sformatf("boundaries while disabled %0d", boundaries_seen));
  endtask

  task automatic test_step_boundary();
    step_to(5 * NsPerMs, 2000);
    wait_cycles(StepHold + 5);
    cfg.interval_len = 34'(NsPerMs);
    wait_cycles(2000);
    check(boundaries_seen == 1, "boundary at 5 ms");
    // backward step right after an accepted boundary: the same multiple comes
    // again within the minimum spacing, is skipped, and the interval runs on
    arm_step(-signed'(ns(64'd100_000)), '0);
    wait_cycles(60000);
    check(skips_seen == 1, $sformatf("skipped %0d", skips_seen));
    wait_cycles(420000);
    check(boundaries_seen == 2, $sformatf("boundary at 6 ms, seen %0d", boundaries_seen));
    wait_spacing();
    // forward step across two multiples: one boundary at the step
    arm_step(signed'(ns(64'd1_500_000)), '0);
    wait_cycles(1000);
    check(boundaries_seen == 3, "boundary at a forward crossing");
    wait_cycles(400000);
    check(boundaries_seen == 4, $sformatf("boundary after a forward step, seen %0d",
                                          boundaries_seen));
    // forward step that lands just before the next multiple, close to the last boundary
    step_to(10 * NsPerMs, 3000);
    wait_cycles(3000);
    check(skips_seen == 2, $sformatf("skipped %0d", skips_seen));
    // a step during the remainder computation restarts it
    arm_step(signed'(ns(64'd50)), '0);
    wait_cycles(30);
    arm_step(signed'(ns(64'd60)), '0);
    wait_cycles(500_000);
    check(boundaries_seen == 5, $sformatf("boundaries %0d", boundaries_seen));
  endtask

  // steps armed 2,000 ns ahead that land 30 to 320 ns below a multiple, inside the time that a
  // serial remainder takes, so that only a schedule computed ahead makes the boundary on time
  task automatic test_step_predicted();
    longint unsigned before_ns[4] = '{30, 100, 200, 320};
    cfg.interval_len = 34'(10 * NsPerMs);
    wait_cycles(10);
    foreach (before_ns[i]) begin
      longint unsigned at_ns;
      longint unsigned multiple;
      wait_spacing();
      at_ns = tb_out.now[79:16] + 2000;
      multiple = (at_ns / (10 * NsPerMs) + 1) * (10 * NsPerMs);
      arm_step(signed'(ns(multiple - before_ns[i] - at_ns)), ns(at_ns));
      wait_cycles(1200);
    end
    check(predicted_seen == 4, $sformatf("steps with a schedule computed ahead %0d", predicted_seen));
    check(boundaries_seen == 4, $sformatf("boundaries %0d", boundaries_seen));
  endtask

  // steps armed 0 to 3,000 ns ahead that land near the next multiple, among slews, length
  // changes and resets, so that schedules computed ahead meet the serial ones
  task automatic test_step_random();
    int unsigned r;
    for (int i = 0; i < 300; i++) begin
      wait_cycles($urandom_range(100, 3000));
      r = $urandom_range(0, 99);
      if (r < 60) begin
        longint unsigned lead;
        longint unsigned at_ns;
        longint unsigned landing;
        lead = $urandom_range(0, 3000);
        at_ns = tb_out.now[79:16] + lead;
        landing = next_multiple(at_ns, sched_len) + 64'($urandom_range(0, 700)) - 64'd500;
        if (sched_len == 0) landing = at_ns + 1000;
        arm_step(signed'(ns(landing)) - signed'(ns(at_ns)) + 80'($urandom_range(0, 65535)), ns(at_ns));
      end else if (r < 70) begin
        arm_slew(signed'(32'($urandom_range(0, 200000)) - 32'd100000),
                 32'($urandom_range(0, 3000)), tb_out.now + ns(64'($urandom_range(0, 400))));
      end else if (r < 85) begin
        cfg.interval_len = 34'(64'($urandom_range(1, 4)) * 64'd250_000 + 64'($urandom_range(0, 999)));
      end else if (r < 88) begin
        apply_reset($urandom_range(1, 4));
      end else begin
        pps_pulse($urandom_range(1, 5));
      end
    end
    $display("step random: %0d boundaries, %0d skipped, %0d steps, %0d computed ahead",
             boundaries_seen, skips_seen, steps_seen, predicted_seen);
    check(predicted_seen > 20, $sformatf("steps with a schedule computed ahead %0d", predicted_seen));
  endtask

  // step armed 3,000 ns ahead, so that it lands at the target with its schedule computed ahead
  task automatic move_to(input longint unsigned target_ns);
    longint unsigned at_ns;
    at_ns = tb_out.now[79:16] + 3000;
    arm_step(signed'(ns(target_ns)) - signed'(ns(at_ns)), ns(at_ns));
    wait_cycles(1400);
  endtask

  task automatic wait_until(input longint unsigned target_ns);
    while (tb_out.now[79:16] < target_ns) wait_cycles(1);
  endtask

  // length changes written shortly before a boundary of the old length, shortly before a
  // multiple of the new length, and while boundaries are disabled
  task automatic test_length_lead();
    cfg.interval_len = 34'(10 * NsPerMs);
    wait_cycles(300);
    move_to(20 * NsPerMs - 20_000);
    wait_spacing();
    boundaries_seen = 0;
    lead_taken = 0;
    move_to(20 * NsPerMs - 2_000);
    wait_until(20 * NsPerMs - 150);
    cfg.interval_len = 34'(7 * NsPerMs);
    wait_cycles(400);
    check(boundaries_seen == 1, $sformatf("old boundary during the change, seen %0d",
                                          boundaries_seen));
    wait_spacing();
    move_to(20 * NsPerMs - 2_000);
    wait_until(20 * NsPerMs - 100);
    cfg.interval_len = 34'(5 * NsPerMs);
    wait_cycles(400);
    check(boundaries_seen == 1, $sformatf("multiple of the new length before the switch, seen %0d",
                                          boundaries_seen));
    move_to(25 * NsPerMs - 20_000);
    wait_cycles(9000);
    check(boundaries_seen == 2, $sformatf("boundary of the new length, seen %0d", boundaries_seen));
    wait_spacing();
    cfg.interval_len = '0;
    wait_cycles(300);
    move_to(45 * NsPerMs - 2_000);
    wait_until(45 * NsPerMs - 100);
    cfg.interval_len = 34'(NsPerMs);
    wait_cycles(400);
    move_to(46 * NsPerMs - 1_000);
    wait_cycles(1000);
    check(boundaries_seen == 3, $sformatf("boundaries after enabling, seen %0d", boundaries_seen));
    check(lead_taken == 3, $sformatf("lengths taken with their schedule ready %0d", lead_taken));
    check(late_seen == 0, $sformatf("serial schedules %0d", late_seen));
    check(late_boundaries == 0, $sformatf("late boundaries %0d", late_boundaries));
  endtask

  // steps armed fewer cycles ahead than their schedule takes, one with a time already reached
  task automatic test_step_late();
    longint unsigned at_ns;
    cfg.interval_len = 34'(10 * NsPerMs);
    wait_cycles(300);
    move_to(30 * NsPerMs - 20_000);
    wait_spacing();
    boundaries_seen = 0;
    predicted_seen = 0;
    at_ns = tb_out.now[79:16] + 100;
    arm_step(signed'(ns(40 * NsPerMs - 200)) - signed'(ns(at_ns)), ns(at_ns));
    wait_cycles(600);
    check(boundaries_seen == 1, $sformatf("boundary after a late arm, seen %0d", boundaries_seen));
    wait_spacing();
    arm_step(signed'(ns(50 * NsPerMs - 400)) - signed'(tb_out.now), ns(64'd5));
    wait_cycles(600);
    check(boundaries_seen == 2, $sformatf("boundary after an arm with a time reached, seen %0d",
                                          boundaries_seen));
    check(predicted_seen == 2, $sformatf("steps with a schedule computed ahead %0d", predicted_seen));
    check(late_seen == 0, $sformatf("serial schedules %0d", late_seen));
    check(late_boundaries == 0, $sformatf("late boundaries %0d", late_boundaries));
  endtask

  // The time is placed just below the 2^64 ns wrap. With 800,000 ns the last multiple below the
  // wrap is 18,446,744,073,708,800,000, so the interval that ends at the wrap lasts 751,616 ns.
  task automatic test_wrap();
    localparam longint unsigned WrapLen = 64'd800_000;
    localparam longint unsigned LastMultiple = 64'd18_446_744_073_708_800_000;
    localparam longint unsigned Wrap = 64'd0;
    int unsigned clamps_before;
    cfg.interval_len = 34'(WrapLen);
    wait_cycles(300);

    // boundaries at the last multiple, at the wrap and at the first multiple after it
    move_to(LastMultiple - 64'd3_000);
    check(predicted_seen == 1, $sformatf("schedule computed ahead %0d", predicted_seen));
    wait_cycles(2000);
    check(boundaries_seen == 1, $sformatf("boundary at the last multiple, seen %0d",
                                          boundaries_seen));
    pps_pulse(2);
    wait_until(Wrap - 64'd500);
    pps_pulse(1);
    wait_cycles(400);
    check(boundaries_seen == 2 && skips_seen == 0, $sformatf(
          "boundary at the wrap, seen %0d, skipped %0d", boundaries_seen, skips_seen));
    check(tb_out.now[79:16] < 64'd2_000, "time wrapped to zero");
    wait_cycles(320_000);
    check(boundaries_seen == 3, $sformatf("boundary after the wrap, seen %0d", boundaries_seen));

    // a step and a slew scheduled after the wrap, armed before it, so only a signed
    // compare holds them until the time wraps
    wait_spacing();
    move_to(Wrap - 64'd20_000);
    steps_seen = 0;
    clamps_before = clamps_seen;
    arm_step(signed'(ns(64'd100)), ns(64'd3_000));
    arm_slew(-32'sd400_000, 32'd500, ns(64'd1_000));
    wait_cycles(1000);
    check(status.step_pending && status.slew_pending, "step and slew held until the wrap");
    pps_pulse(3);
    wait_until(Wrap - 64'd100);
    pps_pulse(1);
    wait_cycles(3000);
    check(steps_seen == 1 && !status.step_pending, $sformatf("step after the wrap, seen %0d",
                                                              steps_seen));
    check(!status.slew_pending && !status.slew_active, "slew after the wrap");
    check(clamps_seen == clamps_before, "no clamped increments");

    // a new length whose first multiple is the wrap, requested 100 ns before it, so that the
    // multiple after it is taken
    wait_spacing();
    move_to(Wrap - 64'd3_000);
    lead_taken = 0;
    wait_until(Wrap - 64'd100);
    cfg.interval_len = 34'(64'd700_000);
    wait_cycles(400);
    check(lead_taken == 1, $sformatf("length taken with its schedule ready %0d", lead_taken));

    // a backward step from just after the wrap to just below the last multiple of 700,000 ns
    wait_spacing();
    move_to(64'd18_446_744_073_709_000_000 - 64'd1_000);
    wait_cycles(1000);
    check(late_seen == 0, $sformatf("serial schedules %0d", late_seen));
    check(late_boundaries == 0, $sformatf("late boundaries %0d", late_boundaries));
    $display("wrap: %0d boundaries, %0d skipped, %0d computed ahead, %0d pps", boundaries_seen,
             skips_seen, predicted_seen, pps_seen);
  endtask

  // interval lengths of about MinBoundaryCycles cycles put consecutive
  // boundaries exactly at and one below the minimum spacing
  task automatic test_spacing();
    cfg.interval_len = 34'(64'd671_089);
    wait_cycles(1_600_000);
    check(boundaries_seen >= 5 && skips_seen == 0, $sformatf("671089 ns: %0d boundaries, %0d skipped",
                                                             boundaries_seen, skips_seen));
    cfg.interval_len = 34'(64'd671_088);
    wait_cycles(2_000_000);
    check(skips_seen >= 1, $sformatf("671088 ns: %0d skipped", skips_seen));
  endtask

  task automatic test_reset();
    cfg.interval_len = 34'(NsPerMs);
    arm_slew(32'sd400, 32'd100000, ns(64'd1000));
    arm_step(signed'(ns(64'd999_000)), ns(64'd200));
    wait_cycles(3000);
    pps = 1'b1;
    apply_reset(5);
    wait_cycles(10);
    pps = 1'b0;
    wait_cycles(400_000);
    check(boundaries_seen == 2, $sformatf("boundary after reset, seen %0d", boundaries_seen));
    arm_step(signed'(ns(64'd1_000_000)), '0);
    wait_cycles(StepHold + 2);
    apply_reset(1);
    wait_cycles(2000);
    check(steps_seen == 2, "step count");
  endtask

  task automatic test_random();
    int unsigned r;
    for (int i = 0; i < 400; i++) begin
      wait_cycles($urandom_range(200, 6000));
      r = $urandom_range(0, 99);
      if (r < 20) begin
        arm_step(signed'(ns(64'($urandom_range(0, 3_000_000)))) - signed'(ns(64'd1_500_000))
                 + 80'($urandom_range(0, 65535)), tb_out.now + ns(64'($urandom_range(0, 400))));
      end else if (r < 35) begin
        arm_slew(signed'(32'($urandom_range(0, 200000)) - 32'd100000),
                 32'($urandom_range(0, 3000)), tb_out.now + ns(64'($urandom_range(0, 400))));
      end else if (r < 45) begin
        cfg.incr = IncrReset + 40'($urandom_range(0, 20000)) - 40'd10000;
      end else if (r < 55) begin
        cfg.interval_len = 34'(64'($urandom_range(1, 4)) * 64'd250_000 + 64'($urandom_range(0, 999)));
      end else if (r < 70) begin
        pps_pulse($urandom_range(1, 5));
      end else if (r < 80) begin
        apply_pending = !apply_pending;
      end else if (r < 82) begin
        apply_reset($urandom_range(1, 4));
      end else if (r < 90) begin
        step_to(next_boundary, $urandom_range(0, 2000));
      end
    end
    $display("random: %0d boundaries, %0d skipped, %0d steps, %0d pps", boundaries_seen,
             skips_seen, steps_seen, pps_seen);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cfg = '0;
    cfg.incr = IncrReset;
    checks = 0;
    errors = 0;
    boundaries_seen = 0;
    skips_seen = 0;
    steps_seen = 0;
    slews_seen = 0;
    slews_beside_step = 0;
    slews_on_visible = 0;
    clamps_seen = 0;
    predicted_seen = 0;
    lead_taken = 0;
    late_seen = 0;
    late_boundaries = 0;
    pps_seen = 0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    case (test_name)
      "basic": test_basic();
      "long": test_long();
      "step": test_step();
      "slew": test_slew();
      "slew_hold": test_slew_hold();
      "slew_rearm": test_slew_rearm();
      "slew_replace": test_slew_replace();
      "slew_overlap": test_slew_overlap();
      "slew_step_back": test_slew_step_back();
      "slew_step_forward": test_slew_step_forward();
      "slew_step_same": test_slew_step_same();
      "step_over_step": test_step_over_step();
      "slew_step_random": test_slew_step_random();
      "reach_fraction": test_reach_fraction();
      "pps": test_pps();
      "clamp": test_clamp();
      "boundary": test_boundary();
      "step_boundary": test_step_boundary();
      "spacing": test_spacing();
      "step_predicted": test_step_predicted();
      "step_random": test_step_random();
      "length_lead": test_length_lead();
      "step_late": test_step_late();
      "reset": test_reset();
      "random": test_random();
      "wrap": test_wrap();
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    wait_cycles(10);
    $display("%0d checks, %0d errors, %0d boundaries, %0d skipped", checks, errors,
             boundaries_seen, skips_seen);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
