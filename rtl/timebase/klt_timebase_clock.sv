module klt_timebase_clock
  import klt_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  klt_tb_cfg_t                     cfg_i,
    input  logic                            len_switch_i,
    output klt_time_t                       now_o,
    output logic        [TimeW-1:TimeFracW] next_o,
    output klt_key_t                        tap_o,
    output logic        [             31:0] half_incr_o,
    output logic        [     StepCntW-1:0] step_cnt_o,
    output logic signed [        TimeW-1:0] step_offset_o,
    output klt_time_t                       step_at_o,
    output logic                            step_restart_o,
    output logic                            step_in_flight_o,
    output logic                            step_pending_o,
    output logic                            slew_pending_o,
    output logic                            slew_active_o,
    output logic        [             31:0] incr_clamped_o
);

  localparam int unsigned SliceW = 24;
  localparam int unsigned AccW = 4 * SliceW;
  localparam int unsigned AccFracW = 32;
  localparam int unsigned PubLsb = AccFracW - TimeFracW;
  localparam int unsigned SlewSumW = IncrW + 2;
  localparam int unsigned StepPublishDelay = 5;
  localparam int unsigned HoldW = 8;
  // a step fires no earlier than 135 cycles after its arm or a length switch, both of which
  // reach this counter one cycle late, so that its schedule computed ahead is ready in time
  localparam int unsigned StepHoldCycles = 133;

  // 2.56 ns in 8.32, rounded
  localparam logic [IncrW-1:0] IncrReset = 40'd10995116278;

  typedef logic [AccW-1:0] acc_t;

  // increment plus a signed slew offset, with the bits above 31 selected by
  // the low carry so that no carry chain is longer than 32 bits
  function automatic logic signed [SlewSumW-1:0] slewed_sum(logic [IncrW-1:0] incr,
                                                            logic signed [31:0] offset);
    logic [32:0] low;
    logic [SlewSumW-33:0] high;
    low  = {1'b0, incr[31:0]} + {1'b0, offset};
    high = (SlewSumW - 32)'(incr[IncrW-1:32]) - (SlewSumW - 32)'(offset[31]);
    return signed'({low[32] ? high + 1'b1 : high, low[31:0]});
  endfunction

  // The sum is zero or negative only for a narrow increment, and then the carry of the low
  // word tells it: a negative offset must not carry past 2^32, and a positive one must give 0.
  function automatic logic stalls(logic [IncrW-1:0] incr, logic signed [31:0] offset);
    logic [32:0] low;
    logic narrow;
    low = {1'b0, incr[31:0]} + {1'b0, offset};
    narrow = (incr[IncrW-1:32] == '0);
    if (offset[31]) return narrow && (!low[32] || (low[31:0] == '0));
    else return narrow && (low == '0);
  endfunction

  // scheduled times are reached when the time less the schedule is not negative
  function automatic logic reaches(klt_time_t now, klt_time_t at);
    klt_time_t diff;
    diff = now - at;
    return !diff[TimeW-1];
  endfunction

  // increment, step and slew state
  acc_t go_incr_q;
  acc_t idle_incr_q;
  logic [SliceW-1:0] low_incr_q;
  logic go_clamp_q;
  logic idle_clamp_q;
  logic [31:0] clamp_count_q;

  logic step_pending_q;
  logic signed [TimeW-1:0] step_offset_q;
  klt_time_t step_at_q;
  logic step_reached_q;
  logic [HoldW-1:0] step_hold_q;
  logic [StepPublishDelay-1:0] step_delay_q;
  logic step_in_flight_q;
  logic step_go;

  logic slew_late_q;
  logic signed [31:0] slew_late_offset_q;
  logic [31:0] slew_late_rest_q;
  logic slew_late_nonzero_q;
  logic slew_late_long_q;
  klt_time_t slew_late_at_q;
  logic signed [31:0] slew_held_offset_q;
  logic [31:0] slew_held_rest_q;
  logic slew_held_nonzero_q;
  logic slew_held_long_q;
  klt_time_t slew_held_at_q;
  logic slew_pending_q;
  logic slew_ready_q;
  logic signed [31:0] slew_offset_q;
  logic slew_active_q;
  logic [31:0] slew_left_q;

  logic slew_arm;
  logic slew_go;
  logic slew_active;
  logic slew_active_next;
  logic slew_pending_next;
  logic slew_reached_next;
  logic slew_ready_next;
  logic signed [31:0] fire_offset;
  logic [31:0] fire_rest;
  logic fire_nonzero;
  logic fire_long;
  logic fresh_nonzero;

  // candidate increments for the next cycle
  acc_t incr_next;
  acc_t slewed_next;
  acc_t fire_next;
  acc_t fresh_next;
  acc_t go_next;
  acc_t idle_next;
  logic incr_clamp_next;
  logic slewed_clamp_next;
  logic fire_clamp_next;
  logic fresh_clamp_next;
  logic go_clamp_next;
  logic idle_clamp_next;

  // the interval length is taken by the schedule
  logic unused_len;
  assign unused_len = ^cfg_i.interval_len;

  acc_t increment;
  acc_t step_addend;
  logic clamped;
  klt_time_t coherent_time;

  // The arms arrive registered, so a step is decided in the cycle it fires from a compare
  // registered one cycle before.
  assign step_go = step_pending_q && !cfg_i.step_arm && !len_switch_i && (step_hold_q == '0) &&
      step_reached_q;

  // The slew fields are held from a copy one cycle behind the arm, so that the arm itself drives
  // few loads. A slew armed in the cycle before its firing takes the late copy.
  assign slew_arm = cfg_i.slew_arm;
  assign fire_offset = slew_late_q ? slew_late_offset_q : slew_held_offset_q;
  assign fire_rest = slew_late_q ? slew_late_rest_q : slew_held_rest_q;
  assign fire_nonzero = slew_late_q ? slew_late_nonzero_q : slew_held_nonzero_q;
  assign fire_long = slew_late_q ? slew_late_long_q : slew_held_long_q;
  assign fresh_nonzero = (cfg_i.slew_cycles != '0);

  // The slew is decided a cycle ahead, and a new arm in the firing cycle only blocks it. A slew
  // armed in the cycle before is compared against the incoming time, to keep the earliest
  // firing two cycles after the arm.
  assign slew_go = slew_ready_q && !slew_arm;
  assign slew_active = slew_go ? fire_nonzero : slew_active_q;
  assign slew_pending_next = slew_arm || (slew_pending_q && !slew_go);
  assign slew_reached_next = slew_arm ? reaches(
      coherent_time, cfg_i.slew_at
  ) : (slew_late_q ? reaches(
      coherent_time, slew_late_at_q
  ) : reaches(
      coherent_time, slew_held_at_q
  ));
  assign slew_ready_next = slew_pending_next && slew_reached_next;

  always_comb begin
    slew_active_next = slew_active_q;
    if (slew_go) slew_active_next = fire_long;
    else if (slew_active_q && slew_left_q == 32'd1) slew_active_next = 1'b0;
  end

  // increment sums for every slew the next cycle can see
  assign incr_next = (cfg_i.incr == '0) ? AccW'(1) : AccW'(cfg_i.incr);
  assign incr_clamp_next = (cfg_i.incr == '0);
  assign slewed_clamp_next = stalls(cfg_i.incr, slew_offset_q);
  assign slewed_next = slewed_clamp_next ? AccW'(1) : unsigned'(AccW'(slewed_sum(
      cfg_i.incr, slew_offset_q
  )));
  assign fire_clamp_next = stalls(cfg_i.incr, fire_offset);
  assign fire_next = fire_clamp_next ? AccW'(1) : unsigned'(AccW'(slewed_sum(
      cfg_i.incr, fire_offset
  )));
  assign fresh_clamp_next = stalls(cfg_i.incr, cfg_i.slew_offset);
  assign fresh_next = fresh_clamp_next ? AccW'(1) : unsigned'(AccW'(slewed_sum(
      cfg_i.incr, cfg_i.slew_offset
  )));

  // increment with and without a firing slew
  always_comb begin
    if (slew_arm) begin
      go_next = fresh_nonzero ? fresh_next : incr_next;
      go_clamp_next = fresh_nonzero ? fresh_clamp_next : incr_clamp_next;
    end else begin
      go_next = fire_nonzero ? fire_next : incr_next;
      go_clamp_next = fire_nonzero ? fire_clamp_next : incr_clamp_next;
    end
  end

  always_comb begin
    if (!slew_active_next) begin
      idle_next = incr_next;
      idle_clamp_next = incr_clamp_next;
    end else if (slew_go) begin
      idle_next = fire_next;
      idle_clamp_next = fire_clamp_next;
    end else begin
      idle_next = slewed_next;
      idle_clamp_next = slewed_clamp_next;
    end
  end

  // The low slice takes its own register, chosen by the slew decision a cycle ahead, so that
  // only an arm in the firing cycle selects it in front of the accumulator. It holds a value
  // no other register holds, which keeps synthesis from merging it into the wide choice.
  assign increment[SliceW-1:0] = slew_arm ? idle_incr_q[SliceW-1:0] : low_incr_q;
  assign increment[AccW-1:SliceW] = slew_go ? go_incr_q[AccW-1:SliceW] : idle_incr_q[AccW-1:SliceW];
  assign clamped = slew_go ? go_clamp_q : idle_clamp_q;

  assign step_addend = step_go ? {step_offset_q, {(AccW - TimeW) {1'b0}}} : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_incr_q <= AccW'(IncrReset);
      idle_incr_q <= AccW'(IncrReset);
      low_incr_q <= IncrReset[SliceW-1:0];
      go_clamp_q <= 1'b0;
      idle_clamp_q <= 1'b0;
      clamp_count_q <= '0;
    end else begin
      go_incr_q <= go_next;
      idle_incr_q <= idle_next;
      low_incr_q <= slew_ready_next ? go_next[SliceW-1:0] : idle_next[SliceW-1:0];
      go_clamp_q <= go_clamp_next;
      idle_clamp_q <= idle_clamp_next;
      if (clamped && clamp_count_q != '1) clamp_count_q <= clamp_count_q + 1'b1;
    end
  end

  // step scheduling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_pending_q <= 1'b0;
      step_offset_q <= '0;
      step_at_q <= '0;
      step_reached_q <= 1'b0;
      step_hold_q <= '0;
      step_delay_q <= '0;
      step_in_flight_q <= 1'b0;
    end else begin
      if (cfg_i.step_arm) begin
        step_pending_q <= 1'b1;
        step_offset_q <= cfg_i.step_offset;
        step_at_q <= cfg_i.step_at;
      end else if (step_go) begin
        step_pending_q <= 1'b0;
      end
      step_reached_q <= reaches(coherent_time, step_at_q);

      if (cfg_i.step_arm || len_switch_i) begin
        step_hold_q <= HoldW'(StepHoldCycles);
      end else if (step_hold_q != '0) begin
        step_hold_q <= step_hold_q - 1'b1;
      end

      step_delay_q <= {step_delay_q[StepPublishDelay-2:0], step_go};
      step_in_flight_q <= step_go || (step_delay_q != '0);
    end
  end

  // slew scheduling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slew_late_q <= 1'b0;
      slew_late_offset_q <= '0;
      slew_late_rest_q <= '0;
      slew_late_nonzero_q <= 1'b0;
      slew_late_long_q <= 1'b0;
      slew_late_at_q <= '0;
      slew_held_offset_q <= '0;
      slew_held_rest_q <= '0;
      slew_held_nonzero_q <= 1'b0;
      slew_held_long_q <= 1'b0;
      slew_held_at_q <= '0;
      slew_pending_q <= 1'b0;
      slew_ready_q <= 1'b0;
      slew_offset_q <= '0;
      slew_active_q <= 1'b0;
      slew_left_q <= '0;
    end else begin
      slew_late_q <= slew_arm;
      slew_late_offset_q <= cfg_i.slew_offset;
      slew_late_rest_q <= cfg_i.slew_cycles - 1'b1;
      slew_late_nonzero_q <= fresh_nonzero;
      slew_late_long_q <= (cfg_i.slew_cycles > 32'd1);
      slew_late_at_q <= cfg_i.slew_at;

      if (slew_late_q) begin
        slew_held_offset_q <= slew_late_offset_q;
        slew_held_rest_q <= slew_late_rest_q;
        slew_held_nonzero_q <= slew_late_nonzero_q;
        slew_held_long_q <= slew_late_long_q;
        slew_held_at_q <= slew_late_at_q;
      end

      slew_pending_q <= slew_pending_next;
      slew_ready_q   <= slew_ready_next;
      slew_active_q  <= slew_active_next;

      if (slew_go) begin
        slew_offset_q <= fire_offset;
        slew_left_q   <= fire_rest;
      end else if (slew_active_q) begin
        slew_left_q <= slew_left_q - 1'b1;
      end
    end
  end

  // split accumulator, each slice one cycle behind the one below, with the
  // increment and step delayed alike; 24-bit slices keep the three-input add
  // and its carry within one cycle
  logic [SliceW-1:0] slice0_q;
  logic [SliceW-1:0] slice1_q;
  logic [SliceW-1:0] slice2_q;
  logic [SliceW-1:0] slice3_q;
  logic [1:0] carry0_q;
  logic [1:0] carry1_q;
  logic [1:0] carry2_q;
  logic [SliceW-1:PubLsb] slice0_d1_q;
  logic [SliceW-1:PubLsb] slice0_d2_q;
  logic [SliceW-1:PubLsb] slice0_d3_q;
  logic [SliceW-1:0] slice1_d1_q;
  logic [SliceW-1:0] slice1_d2_q;
  logic [SliceW-1:0] slice2_d1_q;
  logic [SliceW-1:0] addend1_q;
  logic [SliceW-1:0] addend2_d1_q;
  logic [SliceW-1:0] addend2_q;
  logic [SliceW-1:0] addend3_d1_q;
  logic [SliceW-1:0] addend3_d2_q;
  logic [SliceW-1:0] addend3_q;
  logic [SliceW-1:0] step1_q;
  logic [SliceW-1:0] step2_d1_q;
  logic [SliceW-1:0] step2_q;
  logic [SliceW-1:0] step3_d1_q;
  logic [SliceW-1:0] step3_d2_q;
  logic [SliceW-1:0] step3_q;
  logic [SliceW+1:0] sum0;
  logic [SliceW+1:0] sum1;
  logic [SliceW+1:0] sum2;
  logic [SliceW-1:0] sum3;

  assign sum0 = (SliceW + 2)'(slice0_q) + (SliceW + 2)'(increment[SliceW-1:0]) +
      (SliceW + 2)'(step_addend[SliceW-1:0]);
  assign sum1 = (SliceW + 2)'(slice1_q) + (SliceW + 2)'(addend1_q) + (SliceW + 2)'(step1_q) +
      (SliceW + 2)'(carry0_q);
  assign sum2 = (SliceW + 2)'(slice2_q) + (SliceW + 2)'(addend2_q) + (SliceW + 2)'(step2_q) +
      (SliceW + 2)'(carry1_q);
  assign sum3 = slice3_q + addend3_q + step3_q + SliceW'(carry2_q);

  assign coherent_time = {slice3_q, slice2_d1_q, slice1_d2_q, slice0_d3_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice0_q <= '0;
      slice1_q <= '0;
      slice2_q <= '0;
      slice3_q <= '0;
      carry0_q <= '0;
      carry1_q <= '0;
      carry2_q <= '0;
      slice0_d1_q <= '0;
      slice0_d2_q <= '0;
      slice0_d3_q <= '0;
      slice1_d1_q <= '0;
      slice1_d2_q <= '0;
      slice2_d1_q <= '0;
      addend1_q <= '0;
      addend2_d1_q <= '0;
      addend2_q <= '0;
      addend3_d1_q <= '0;
      addend3_d2_q <= '0;
      addend3_q <= '0;
      step1_q <= '0;
      step2_d1_q <= '0;
      step2_q <= '0;
      step3_d1_q <= '0;
      step3_d2_q <= '0;
      step3_q <= '0;
    end else begin
      {carry0_q, slice0_q} <= sum0;
      {carry1_q, slice1_q} <= sum1;
      {carry2_q, slice2_q} <= sum2;
      slice3_q <= sum3;
      slice0_d1_q <= slice0_q[SliceW-1:PubLsb];
      slice0_d2_q <= slice0_d1_q;
      slice0_d3_q <= slice0_d2_q;
      slice1_d1_q <= slice1_q;
      slice1_d2_q <= slice1_d1_q;
      slice2_d1_q <= slice2_q;
      addend1_q <= increment[2*SliceW-1:SliceW];
      addend2_d1_q <= increment[3*SliceW-1:2*SliceW];
      addend2_q <= addend2_d1_q;
      addend3_d1_q <= increment[AccW-1:3*SliceW];
      addend3_d2_q <= addend3_d1_q;
      addend3_q <= addend3_d2_q;
      step1_q <= step_addend[2*SliceW-1:SliceW];
      step2_d1_q <= step_addend[3*SliceW-1:2*SliceW];
      step2_q <= step2_d1_q;
      step3_d1_q <= step_addend[AccW-1:3*SliceW];
      step3_d2_q <= step3_d1_q;
      step3_q <= step3_d2_q;
    end
  end

  // publication and half increment
  klt_time_t now_q;
  klt_key_t tap_q;
  logic [StepCntW-1:0] step_cnt_q;
  logic [3:0][31:0] half_incr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      tap_q <= '0;
      step_cnt_q <= '0;
      half_incr_q <= '0;
    end else begin
      now_q <= coherent_time;
      tap_q <= tap_q + 32'd2;
      if (step_delay_q[StepPublishDelay-2]) step_cnt_q <= step_cnt_q + 1'b1;
      half_incr_q[0] <= increment[AccFracW+TimeFracW:AccFracW-TimeFracW+1];
      half_incr_q[1] <= half_incr_q[0];
      half_incr_q[2] <= half_incr_q[1];
      half_incr_q[3] <= half_incr_q[2];
    end
  end

  assign now_o = now_q;
  assign next_o = coherent_time[TimeW-1:TimeFracW];
  assign tap_o = tap_q;
  assign half_incr_o = half_incr_q[3];
  assign step_cnt_o = step_cnt_q;
  assign step_offset_o = step_offset_q;
  assign step_at_o = step_at_q;
  assign step_restart_o = step_delay_q[StepPublishDelay-1];
  assign step_in_flight_o = step_in_flight_q;
  assign step_pending_o = (step_pending_q && !step_go) || cfg_i.step_arm;
  assign slew_pending_o = (slew_pending_q && !slew_go) || slew_arm;
  assign slew_active_o = slew_active;
  assign incr_clamped_o = clamp_count_q;

`ifndef SYNTHESIS
  a_time_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) increment != '0 && !increment[AccW-1]);
  a_slew_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slew_active_q && !slew_go |-> slew_left_q != '0);
  a_slew_ready_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slew_ready_q |-> slew_pending_q);
  a_low_increment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      low_incr_q == (slew_ready_q ? go_incr_q[SliceW-1:0] : idle_incr_q[SliceW-1:0]));
  a_one_step_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_go |-> step_delay_q == '0);
`endif

endmodule
