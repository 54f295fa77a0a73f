module klt_timebase_clock
  import klt_pkg::*;
  import klt_timebase_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  klt_tb_cfg_t                     cfg_i,
    input  logic                            len_switch_i,
    input  logic                            slew_arm_next_i,
    output klt_time_t                       now_o,
    output logic        [TimeW-1:TimeFracW] next_o,
    output ahead_t                          ahead_o,
    output klt_key_t                        tap_o,
    output logic        [             31:0] half_incr_o,
    output logic        [     StepCntW-1:0] step_cnt_o,
    output logic signed [        TimeW-1:0] step_offset_o,
    output klt_time_t                       step_at_o,
    output logic                            step_restart_o,
    output logic                            step_in_flight_next_o,
    output logic                            step_pending_o,
    output logic                            slew_pending_o,
    output logic                            slew_active_o,
    output logic        [             31:0] incr_clamped_o
);

  localparam int unsigned SliceW = 24;
  localparam int unsigned AccW = 4 * SliceW;
  localparam int unsigned AccFracW = 32;
  localparam int unsigned PubLsb = AccFracW - TimeFracW;
  localparam int unsigned OffsetHighW = 32 - SliceW;
  localparam int unsigned StepPublishDelay = 5;
  localparam int unsigned HoldW = 8;
  // a step fires no earlier than 135 cycles after its arm or a length switch, both of which
  // reach this counter one cycle late, so that its schedule computed ahead is ready in time
  localparam int unsigned StepHoldCycles = 133;
  // a slew fires no earlier than 4 cycles after its arm, which reaches this counter one cycle
  // late, so that its compare and increment sums are registered before the firing cycle
  localparam int unsigned SlewHoldW = 2;
  localparam int unsigned SlewHoldCycles = 2;
  localparam int unsigned SlewHalfW = 16;

  // 2.56 ns in 8.32, rounded
  localparam logic [IncrW-1:0] IncrReset = 40'd10995116278;

  typedef logic [AccW-1:0] acc_t;

  // Increment plus a signed slew offset, split at the first slice. Only the low slice and the
  // clamp are formed in the cycle before use, and the upper bits are added a cycle later from the
  // registered carry, so that no carry chain is longer than a slice.
  typedef struct packed {
    logic [SliceW-1:0] low;
    logic carry;
    logic [OffsetHighW-1:0] offset_high;
    logic clamp;
  } incr_part_t;

  // The sum is zero or negative only for a narrow increment, and then the carry of the low
  // word tells it: a negative offset must not carry past 2^32, and a positive one must give 0.
  function automatic incr_part_t slewed_part(logic [IncrW-1:0] incr, logic signed [31:0] offset);
    incr_part_t part;
    logic [SliceW:0] low;
    logic [OffsetHighW:0] high_plain;
    logic [OffsetHighW:0] high_carried;
    logic carry;
    logic zero;
    logic narrow;
    low = {1'b0, incr[SliceW-1:0]} + {1'b0, offset[SliceW-1:0]};
    high_plain = {1'b0, incr[31:SliceW]} + {1'b0, offset[31:SliceW]};
    high_carried = {1'b0, incr[31:SliceW]} + {1'b0, offset[31:SliceW]} + 1'b1;
    carry = low[SliceW] ? high_carried[OffsetHighW] : high_plain[OffsetHighW];
    zero = (low[SliceW-1:0] == '0) &&
        (low[SliceW] ? high_carried[OffsetHighW-1:0] == '0 : high_plain[OffsetHighW-1:0] == '0);
    narrow = (incr[IncrW-1:32] == '0);
    if (offset[31]) part.clamp = narrow && (!carry || zero);
    else part.clamp = narrow && !carry && zero;
    part.low = part.clamp ? SliceW'(1) : low[SliceW-1:0];
    part.carry = !part.clamp && low[SliceW];
    part.offset_high = offset[31:SliceW];
    return part;
  endfunction

  // A scheduled time is compared with the time two cycles ahead in three words, and the flags are
  // registered, so that the reach is decided from registers a cycle later.
  typedef struct packed {
    logic   fraction_above;
    logic   low_not_below;
    reach_t reach;
  } at_reach_t;

  localparam at_reach_t AtReachLevel = '{
      fraction_above: 1'b0,
      low_not_below: 1'b1,
      reach: ReachLevel
  };

  function automatic at_reach_t at_reach_of(klt_time_t at, ahead_t later,
                                            logic [TimeFracW-1:0] fraction);
    at_reach_t flags;
    flags.fraction_above = at[TimeFracW-1:0] > fraction;
    flags.low_not_below = at[TimeFracW+ReachWordW-1:TimeFracW] >= later.low;
    flags.reach = reach_of(at[TimeW-1:TimeFracW], later);
    return flags;
  endfunction

  // scheduled times are reached when the time less the schedule is not negative
  function automatic logic at_reached(at_reach_t flags);
    logic borrow;
    borrow = flags.fraction_above ? flags.low_not_below : flags.reach.low_above;
    return !(borrow ? flags.reach.high_not_below : flags.reach.high_above);
  endfunction

  // increment, step and slew state
  incr_part_t go_incr_q;
  incr_part_t idle_incr_q;
  logic [SliceW-1:0] incr_high_q;
  logic [31:0] clamp_count_q;

  logic step_pending_q;
  logic signed [TimeW-1:0] step_offset_q;
  klt_time_t step_at_q;
  klt_time_t step_at_next;
  at_reach_t step_reach_q;
  logic step_reached_q;
  logic [HoldW-1:0] step_hold_q;
  logic [StepPublishDelay-1:0] step_delay_q;
  logic step_go;

  logic slew_pending_q;
  logic [SlewHoldW-1:0] slew_hold_q;
  logic slew_due_q;
  logic slew_reached_q;
  klt_time_t slew_at_q;
  klt_time_t slew_at_next;
  at_reach_t slew_reach_q;
  logic signed [31:0] slew_armed_offset_q;
  logic [31:0] slew_armed_rest_q;
  logic slew_armed_nonzero_q;
  logic slew_armed_long_q;
  logic signed [31:0] slew_offset_q;
  logic slew_active_q;
  logic [31:0] slew_left_q;

  logic slew_arm;
  logic slew_go;
  logic slew_active;
  logic slew_active_next;
  logic slew_pending_next;
  logic [SlewHoldW-1:0] slew_hold_next;

  // candidate increments for the next cycle
  incr_part_t incr_next;
  incr_part_t slewed_next;
  incr_part_t fire_next;
  incr_part_t idle_next;

  // the interval length is taken by the schedule
  logic unused_len;
  assign unused_len = ^cfg_i.interval_len;

  acc_t increment;
  acc_t step_addend;
  logic clamped;
  klt_time_t coherent_time;
  ahead_t ahead;
  logic [TimeFracW-1:0] ahead_fraction;

  // The arms arrive registered, so a step is decided in the cycle it fires from a compare
  // registered one cycle before.
  assign step_go = step_pending_q && !cfg_i.step_arm && !len_switch_i && (step_hold_q == '0) &&
      step_reached_q;

  // The slew decision is taken from two registers. An arm in the firing cycle blocks it through
  // the due flag, which sees the arm a cycle early on its way into the configuration register.
  assign slew_arm = cfg_i.slew_arm;
  assign slew_go = slew_due_q && slew_reached_q;
  assign slew_active = slew_go ? slew_armed_nonzero_q : slew_active_q;
  assign slew_pending_next = slew_arm || (slew_pending_q && !slew_go);

  always_comb begin
    slew_hold_next = slew_hold_q;
    if (slew_arm) slew_hold_next = SlewHoldW'(SlewHoldCycles);
    else if (slew_hold_q != '0) slew_hold_next = slew_hold_q - 1'b1;
  end

  always_comb begin
    slew_active_next = slew_active_q;
    if (slew_go) slew_active_next = slew_armed_long_q;
    else if (slew_active_q && slew_left_q == 32'd1) slew_active_next = 1'b0;
  end

  // increment sums, plain, with the active slew and with the armed one
  assign incr_next   = slewed_part(cfg_i.incr, '0);
  assign slewed_next = slewed_part(cfg_i.incr, slew_offset_q);
  assign fire_next   = slewed_part(cfg_i.incr, slew_armed_offset_q);

  always_comb begin
    if (!slew_active_next) idle_next = incr_next;
    else if (slew_go) idle_next = fire_next;
    else idle_next = slewed_next;
  end

  // increment of this cycle, upper bits completed from the registered carry
  incr_part_t chosen;

  assign chosen = slew_go ? go_incr_q : idle_incr_q;
  assign increment[SliceW-1:0] = chosen.low;
  assign increment[2*SliceW-1:SliceW] = chosen.clamp ? '0 : incr_high_q +
      {{(SliceW - OffsetHighW) {chosen.offset_high[OffsetHighW-1]}}, chosen.offset_high} +
      SliceW'(chosen.carry);
  assign increment[AccW-1:2*SliceW] = '0;
  assign clamped = chosen.clamp;

  assign step_addend = step_go ? {step_offset_q, {(AccW - TimeW) {1'b0}}} : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_incr_q <= '{low: IncrReset[SliceW-1:0], default: '0};
      idle_incr_q <= '{low: IncrReset[SliceW-1:0], default: '0};
      incr_high_q <= SliceW'(IncrReset[IncrW-1:SliceW]);
      clamp_count_q <= '0;
    end else begin
      go_incr_q   <= fire_next;
      idle_incr_q <= idle_next;
      incr_high_q <= SliceW'(cfg_i.incr[IncrW-1:SliceW]);
      if (clamped && clamp_count_q != '1) clamp_count_q <= clamp_count_q + 1'b1;
    end
  end

  // step scheduling
  assign step_at_next = cfg_i.step_arm ? cfg_i.step_at : step_at_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_pending_q <= 1'b0;
      step_offset_q <= '0;
      step_at_q <= '0;
      step_reach_q <= AtReachLevel;
      step_reached_q <= 1'b0;
      step_hold_q <= '0;
      step_delay_q <= '0;
    end else begin
      if (cfg_i.step_arm) begin
        step_pending_q <= 1'b1;
        step_offset_q <= cfg_i.step_offset;
        step_at_q <= cfg_i.step_at;
      end else if (step_go) begin
        step_pending_q <= 1'b0;
      end
      step_reach_q   <= at_reach_of(step_at_next, ahead, ahead_fraction);
      step_reached_q <= at_reached(step_reach_q);

      if (cfg_i.step_arm || len_switch_i) begin
        step_hold_q <= HoldW'(StepHoldCycles);
      end else if (step_hold_q != '0) begin
        step_hold_q <= step_hold_q - 1'b1;
      end

      step_delay_q <= {step_delay_q[StepPublishDelay-2:0], step_go};
    end
  end

  // slew scheduling
  assign slew_at_next = slew_arm ? cfg_i.slew_at : slew_at_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slew_pending_q <= 1'b0;
      slew_hold_q <= '0;
      slew_due_q <= 1'b0;
      slew_reached_q <= 1'b0;
      slew_at_q <= '0;
      slew_reach_q <= AtReachLevel;
      slew_armed_offset_q <= '0;
      slew_armed_rest_q <= '0;
      slew_armed_nonzero_q <= 1'b0;
      slew_armed_long_q <= 1'b0;
      slew_offset_q <= '0;
      slew_active_q <= 1'b0;
      slew_left_q <= '0;
    end else begin
      // a slew of zero cycles adds nothing to the increment it fires with
      if (slew_arm) begin
        slew_at_q <= cfg_i.slew_at;
        slew_armed_offset_q <= (cfg_i.slew_cycles != '0) ? cfg_i.slew_offset : '0;
        slew_armed_rest_q <= cfg_i.slew_cycles - 1'b1;
        slew_armed_nonzero_q <= (cfg_i.slew_cycles != '0);
        slew_armed_long_q <= (cfg_i.slew_cycles > 32'd1);
      end

      slew_pending_q <= slew_pending_next;
      slew_hold_q <= slew_hold_next;
      slew_due_q <= slew_pending_next && (slew_hold_next == '0) && !slew_arm_next_i;
      slew_reach_q <= at_reach_of(slew_at_next, ahead, ahead_fraction);
      slew_reached_q <= at_reached(slew_reach_q);
      slew_active_q <= slew_active_next;

      if (slew_go) begin
        slew_offset_q <= slew_armed_offset_q;
        slew_left_q   <= slew_armed_rest_q;
      end else if (slew_active_q) begin
        // the count is decremented in halves, the upper one only on a borrow, to keep the
        // active flag off a 32-bit carry chain
        slew_left_q[SlewHalfW-1:0] <= slew_left_q[SlewHalfW-1:0] - 1'b1;
        if (slew_left_q[SlewHalfW-1:0] == '0) begin
          slew_left_q[31:SlewHalfW] <= slew_left_q[31:SlewHalfW] - 1'b1;
        end
      end
    end
  end

  // split accumulator, each slice one cycle behind the one below, with the
  // increment and step delayed alike; 24-bit slices keep the three-input add
  // and its carry within one cycle, and the increment ends in the second slice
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
  assign sum2 = (SliceW + 2)'(slice2_q) + (SliceW + 2)'(step2_q) + (SliceW + 2)'(carry1_q);
  assign sum3 = slice3_q + step3_q + SliceW'(carry2_q);

  assign coherent_time = {slice3_q, slice2_d1_q, slice1_d2_q, slice0_d3_q};

  // The time two cycles ahead has every slice in a register but the top one, whose sum is still
  // being formed, so its upper word is passed as one carry-save row over the sum's inputs.
  logic [ReachWordW-1:0] upper_slices;
  logic [ReachWordW-1:0] upper_step;
  logic [ReachWordW-1:0] upper_carry;
  logic [ReachWordW-2:0] upper_majority;

  assign upper_slices = {slice3_q, slice2_q[SliceW-1:2*ReachWordW-2*SliceW]};
  assign upper_step = {step3_q, (3 * SliceW - 2 * ReachWordW)'(0)};
  assign upper_carry = ReachWordW'({carry2_q, (3 * SliceW - 2 * ReachWordW)'(0)});
  assign upper_majority = (upper_slices[ReachWordW-2:0] & upper_step[ReachWordW-2:0]) |
      (upper_slices[ReachWordW-2:0] & upper_carry[ReachWordW-2:0]) |
      (upper_step[ReachWordW-2:0] & upper_carry[ReachWordW-2:0]);
  assign ahead.high_sum = upper_slices ^ upper_step ^ upper_carry;
  assign ahead.high_carry = {upper_majority, 1'b0};
  assign ahead.low = {slice2_q[2*ReachWordW-2*SliceW-1:0], slice1_d1_q[SliceW-1:AccFracW-SliceW]};
  assign ahead_fraction = {slice1_d1_q[AccFracW-SliceW-1:0], slice0_d2_q};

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
  assign ahead_o = ahead;
  assign tap_o = tap_q;
  assign half_incr_o = half_incr_q[3];
  assign step_cnt_o = step_cnt_q;
  assign step_offset_o = step_offset_q;
  assign step_at_o = step_at_q;
  assign step_restart_o = step_delay_q[StepPublishDelay-1];
  assign step_in_flight_next_o = step_go || (step_delay_q != '0);
  assign step_pending_o = (step_pending_q && !step_go) || cfg_i.step_arm;
  assign slew_pending_o = (slew_pending_q && !slew_go) || slew_arm;
  assign slew_active_o = slew_active;
  assign incr_clamped_o = clamp_count_q;

`ifndef SYNTHESIS
  klt_time_t ahead_time;
  assign ahead_time = {ahead.high_sum + ahead.high_carry, ahead.low, ahead_fraction};

  // scheduled times are reached when the time less the schedule is not negative
  function automatic logic reaches(klt_time_t now, klt_time_t at);
    klt_time_t diff;
    diff = now - at;
    return !diff[TimeW-1];
  endfunction

  a_ahead_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> coherent_time == $past(
      ahead_time
  ));
  a_step_reached :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> step_reached_q == $past(
      reaches(coherent_time, step_at_q)
  ));
  a_slew_reached :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> slew_reached_q == $past(
      reaches(coherent_time, slew_at_q)
  ));
  a_time_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) increment != '0 && !increment[AccW-1]);
  a_slew_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slew_active_q && !slew_go |-> slew_left_q != '0);
  a_slew_due_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slew_due_q |-> slew_pending_q);
  a_slew_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slew_arm |=> !slew_go [* SlewHoldCycles]);
  a_slew_arm_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slew_arm |-> !slew_go);
  a_slew_go_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slew_go |-> slew_pending_q && slew_hold_q == '0);
  a_one_step_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_go |-> step_delay_q == '0);
`endif

endmodule
