module klt_timebase
  import klt_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           pps_i,
    input  klt_tb_cfg_t    cfg_i,
    input  logic           apply_pending_i,
    output klt_tb_out_t    tb_o,
    output klt_tb_status_t status_o
);

  localparam int unsigned SliceW = 24;
  localparam int unsigned AccW = 4 * SliceW;
  localparam int unsigned AccFracW = 32;
  localparam int unsigned PubLsb = AccFracW - TimeFracW;
  localparam int unsigned SlewSumW = IncrW + 2;
  localparam int unsigned LenW = 34;
  localparam int unsigned SplitW = 17;
  localparam int unsigned NsW = TimeW - TimeFracW;
  localparam int unsigned DivCountW = $clog2(NsW);
  localparam int unsigned SinceW = $clog2(Cfg.MinBoundaryCycles + 1);
  localparam int PpsStages = 2;
  localparam int unsigned StepPublishDelay = 5;
  // a step fires no earlier than this many cycles after its arm or a length switch, so that its
  // schedule computed ahead is ready when the step becomes visible
  localparam int unsigned StepHoldCycles = 133;

  // 2.56 ns in 8.32, rounded
  localparam logic [IncrW-1:0] IncrReset = 40'd10995116278;

  typedef logic [AccW-1:0] acc_t;
  typedef logic [NsW-1:0] ns_t;

  typedef enum logic [2:0] {
    SchedIdle,
    SchedDivide,
    SchedSubtract,
    SchedAddLow,
    SchedAddHigh
  } sched_state_e;

  // effective increment
  logic [IncrW-1:0] incr_in_q;
  logic [IncrW-1:0] incr_q;
  logic signed [SlewSumW-1:0] slewed_incr_q;
  logic signed [SlewSumW-1:0] armed_incr_q;
  logic slew_first_q;
  logic slew_active_q;
  acc_t increment;
  acc_t step_addend;

  // An increment that would not advance the time is replaced by one unit and counted. Each
  // candidate is checked as it is registered, so the choice below stays a plain select.
  logic incr_clamp_q;
  logic slewed_clamp_q;
  logic armed_clamp_q;
  logic clamped;
  logic [31:0] clamp_count_q;

  // the first slewed cycle takes the armed offset, later ones the captured copy
  assign increment = !slew_active_q ? AccW'(incr_q) :
      (slew_first_q ? unsigned'(AccW'(armed_incr_q)) : unsigned'(AccW'(slewed_incr_q)));
  assign clamped = !slew_active_q ? incr_clamp_q : (slew_first_q ? armed_clamp_q : slewed_clamp_q);

  // scheduled step and slew
  logic step_pending_q;
  logic signed [TimeW-1:0] step_offset_q;
  klt_time_t step_at_q;
  logic step_go_q;
  logic [StepPublishDelay-1:0] step_delay_q;
  logic slew_pending_q;
  logic signed [31:0] slew_armed_offset_q;
  logic signed [31:0] slew_offset_q;
  logic [31:0] slew_armed_magnitude_q;
  logic [31:0] slew_magnitude_q;
  logic [31:0] slew_armed_rest_q;
  logic slew_armed_nonzero_q;
  logic [31:0] slew_left_q;
  klt_time_t slew_at_q;
  logic step_fire;
  logic slew_fire;
  logic [7:0] step_hold_q;
  logic step_in_flight;
  logic step_in_flight_q;
  logic len_switch;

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

  // The increment plus the offset is zero or negative only for a negative offset whose
  // magnitude reaches the increment, so the clamp is a compare against the negated offset
  // beside the sum.
  function automatic logic stalls(logic [IncrW-1:0] incr, logic signed [31:0] offset,
                                  logic [31:0] magnitude);
    logic narrow;
    narrow = (incr[IncrW-1:32] == '0);
    if (offset[31]) return narrow && (incr[31:0] <= magnitude);
    else return narrow && (incr[31:0] == '0) && (offset == '0);
  endfunction

  logic signed [SlewSumW-1:0] slewed_next;
  logic signed [SlewSumW-1:0] armed_next;

  logic slewed_stalls;
  logic armed_stalls;

  assign slewed_next = slewed_sum(incr_in_q, slew_offset_q);
  assign armed_next = slewed_sum(incr_in_q, slew_armed_offset_q);
  assign slewed_stalls = stalls(incr_in_q, slew_offset_q, slew_magnitude_q);
  assign armed_stalls = stalls(incr_in_q, slew_armed_offset_q, slew_armed_magnitude_q);

  assign step_addend = step_go_q ? {step_offset_q, {(AccW - TimeW) {1'b0}}} : '0;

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
  klt_time_t coherent_time;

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

  // step and slew scheduling
  assign step_fire = step_pending_q && !cfg_i.step_arm && !len_switch && (step_hold_q == '0) &&
      (coherent_time >= step_at_q);
  // the same as step_go_q or any step_delay_q bit, from a flop of its own to keep the OR off
  // the lead start
  assign step_in_flight = step_in_flight_q;
  assign slew_fire = slew_pending_q && !cfg_i.slew_arm && (coherent_time >= slew_at_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      incr_in_q <= IncrReset;
      incr_q <= IncrReset;
      slewed_incr_q <= SlewSumW'(IncrReset);
      armed_incr_q <= SlewSumW'(IncrReset);
      incr_clamp_q <= 1'b0;
      slewed_clamp_q <= 1'b0;
      armed_clamp_q <= 1'b0;
      clamp_count_q <= '0;
      slew_first_q <= 1'b0;
      step_pending_q <= 1'b0;
      step_offset_q <= '0;
      step_at_q <= '0;
      step_go_q <= 1'b0;
      step_in_flight_q <= 1'b0;
      step_delay_q <= '0;
      step_hold_q <= '0;
      slew_pending_q <= 1'b0;
      slew_armed_offset_q <= '0;
      slew_armed_magnitude_q <= '0;
      slew_magnitude_q <= '0;
      slew_armed_rest_q <= '0;
      slew_armed_nonzero_q <= 1'b0;
      slew_offset_q <= '0;
      slew_left_q <= '0;
      slew_at_q <= '0;
      slew_active_q <= 1'b0;
    end else begin
      incr_in_q <= cfg_i.incr;
      incr_q <= (incr_in_q == '0) ? IncrW'(1) : incr_in_q;
      incr_clamp_q <= (incr_in_q == '0);
      slewed_incr_q <= slewed_stalls ? SlewSumW'(1) : slewed_next;
      slewed_clamp_q <= slewed_stalls;
      armed_incr_q <= armed_stalls ? SlewSumW'(1) : armed_next;
      armed_clamp_q <= armed_stalls;
      if (clamped && clamp_count_q != '1) clamp_count_q <= clamp_count_q + 1'b1;
      slew_first_q <= slew_fire;

      if (cfg_i.step_arm) begin
        step_pending_q <= 1'b1;
        step_offset_q <= cfg_i.step_offset;
        step_at_q <= cfg_i.step_at;
      end else if (step_fire) begin
        step_pending_q <= 1'b0;
      end
      step_go_q <= step_fire;
      step_in_flight_q <= step_fire || step_go_q || (step_delay_q[StepPublishDelay-2:0] != '0);
      if (cfg_i.step_arm || len_switch) begin
        step_hold_q <= 8'(StepHoldCycles);
      end else if (step_hold_q != '0) begin
        step_hold_q <= step_hold_q - 1'b1;
      end
      step_delay_q <= {step_delay_q[StepPublishDelay-2:0], step_go_q};

      if (cfg_i.slew_arm) begin
        slew_pending_q <= 1'b1;
        slew_armed_offset_q <= cfg_i.slew_offset;
        slew_armed_rest_q <= cfg_i.slew_cycles - 1'b1;
        slew_armed_nonzero_q <= (cfg_i.slew_cycles != '0);
        slew_at_q <= cfg_i.slew_at;
      end else if (slew_fire) begin
        slew_pending_q <= 1'b0;
      end

      // the count is loaded in the first active cycle, to keep it off the compare
      // a slew fires no earlier than two cycles after its arm, when the magnitude is ready
      slew_armed_magnitude_q <= 32'(-slew_armed_offset_q);

      if (slew_fire) begin
        slew_offset_q <= slew_armed_offset_q;
        slew_magnitude_q <= slew_armed_magnitude_q;
        slew_active_q <= slew_armed_nonzero_q;
      end else if (slew_active_q && slew_first_q) begin
        slew_left_q <= slew_armed_rest_q;
        if (slew_armed_rest_q == '0) slew_active_q <= 1'b0;
      end else if (slew_active_q) begin
        slew_left_q <= slew_left_q - 1'b1;
        if (slew_left_q == 32'd1) slew_active_q <= 1'b0;
      end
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

  // boundary schedule: next multiple of the interval length, recomputed by a
  // serial remainder after a step unless it was computed ahead
  logic [LenW-1:0] len_q;
  logic [LenW-1:0] cfg_len_q;
  logic [LenW-1:0] restart_len;
  sched_state_e sched_state_q;
  ns_t dividend_q;
  ns_t base_q;
  logic [LenW-1:0] remainder_q;
  logic [LenW-1:0] gap_q;
  logic [DivCountW-1:0] div_count_q;
  logic add_carry_q;
  ns_t next_boundary_q;
  logic next_valid_q;
  logic [LenW:0] partial;
  logic div_phase_q;
  logic [SplitW:0] div_low_q;
  logic [LenW-SplitW:0] div_high;
  logic [LenW-1:0] gap_diff;
  logic restart;
  logic reached;
  logic reached_q;

  // A new length is held back while its first multiples are computed from the time of the
  // change, and takes effect only when they are ready. A step in flight starts the computation
  // again, because it moves the time the multiples were taken from.
  logic lead_active_q;
  logic lead_start;
  logic lead_ready;
  logic [LenW-1:0] lead_len;
  ns_t lead_first;
  ns_t lead_second;
  logic lead_first_above;
  logic lead_second_above;
  logic lead_take;

  assign lead_start = (cfg_i.interval_len != cfg_len_q) || (lead_active_q && step_in_flight);
  assign len_switch = lead_active_q && lead_ready && !lead_start;
  assign lead_first_above = lead_first > now_q[TimeW-1:TimeFracW];
  assign lead_second_above = lead_second > now_q[TimeW-1:TimeFracW];
  assign lead_take = len_switch && (lead_len != '0) && (lead_first_above || lead_second_above);

  klt_timebase_multiple #(
      .NsW (NsW),
      .LenW(LenW)
  ) u_lead (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (lead_start),
      .base_i  (now_q[TimeW-1:TimeFracW]),
      .len_i   (cfg_i.interval_len),
      .ready_o (lead_ready),
      .len_o   (lead_len),
      .first_o (lead_first),
      .second_o(lead_second)
  );

  // The schedule after a pending step is computed ahead, from the step's own time plus its
  // offset. The step fires within an increment of that time and lands a few increments above it,
  // so the next boundary is the first multiple above that sum or the one after it.
  typedef enum logic [3:0] {
    PredIdle,
    PredCmpLow,
    PredCmpMid,
    PredCmpHigh,
    PredSumLow,
    PredSumMid,
    PredSumHigh,
    PredDivide,
    PredSubtract,
    PredAddLow,
    PredAddHigh,
    PredNextLow,
    PredNextHigh,
    PredReady
  } pred_state_e;

  pred_state_e pred_state_q;
  klt_time_t pred_now_q;
  klt_time_t pred_at_q;
  logic pred_borrow_q;
  ns_t pred_base_q;
  logic pred_carry_q;
  ns_t pred_dividend_q;
  logic [LenW-1:0] pred_remainder_q;
  logic [LenW-1:0] pred_gap_q;
  logic [DivCountW-1:0] pred_count_q;
  logic pred_phase_q;
  logic [SplitW:0] pred_low_q;
  ns_t pred_boundary_q;
  ns_t pred_after_q;
  logic [LenW:0] pred_partial;
  logic [LenW-SplitW:0] pred_high;
  logic pred_first;
  logic pred_second;
  logic pred_take;
  // set in the cycle after a predicted schedule is loaded, so that a boundary of the old schedule
  // reached just before does not advance it
  logic fresh_q;

  assign partial = {remainder_q, dividend_q[NsW-1]};
  assign div_high = partial[LenW:SplitW] - (LenW - SplitW + 1)'(len_q[LenW-1:SplitW]) -
      (LenW - SplitW + 1)'(div_low_q[SplitW]);
  assign gap_diff = LenW'(split_sub({1'b0, len_q}, remainder_q));
  assign restart = step_delay_q[StepPublishDelay-1] || (len_switch && !lead_take);
  assign restart_len = len_switch ? lead_len : len_q;
  // the schedule acts on the registered compare, one cycle after the boundary
  assign reached = next_valid_q && !reached_q &&
      (coherent_time[TimeW-1:TimeFracW] >= next_boundary_q);

  assign pred_partial = {pred_remainder_q, pred_dividend_q[NsW-1]};
  assign pred_high = pred_partial[LenW:SplitW] - (LenW - SplitW + 1)'(len_q[LenW-1:SplitW]) -
      (LenW - SplitW + 1)'(pred_low_q[SplitW]);
  assign pred_first = pred_boundary_q > now_q[TimeW-1:TimeFracW];
  assign pred_second = pred_after_q > now_q[TimeW-1:TimeFracW];
  assign pred_take = step_delay_q[StepPublishDelay-1] && (len_q != '0) &&
      (pred_state_q == PredReady) && (pred_first || pred_second);

  // A new arm or length restarts the prediction, and a step restart ends it. The prediction
  // starts from the later of the step time and the time at the restart, because a step armed
  // with a time already reached fires at the end of its hold.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_state_q <= PredIdle;
      pred_now_q <= '0;
      pred_at_q <= '0;
      pred_borrow_q <= 1'b0;
      pred_base_q <= '0;
      pred_carry_q <= 1'b0;
      pred_dividend_q <= '0;
      pred_remainder_q <= '0;
      pred_gap_q <= '0;
      pred_count_q <= '0;
      pred_phase_q <= 1'b0;
      pred_low_q <= '0;
      pred_boundary_q <= '0;
      pred_after_q <= '0;
    end else if (cfg_i.step_arm || len_switch) begin
      pred_now_q   <= now_q;
      pred_state_q <= PredCmpLow;
    end else if (step_delay_q[StepPublishDelay-1]) begin
      pred_state_q <= PredIdle;
    end else begin
      case (pred_state_q)
        // step time below the time at the restart, as a borrow over three words
        PredCmpLow: begin
          pred_borrow_q <= step_at_q[31:0] < pred_now_q[31:0];
          pred_state_q  <= PredCmpMid;
        end
        PredCmpMid: begin
          pred_borrow_q <= (step_at_q[63:32] < pred_now_q[63:32]) ||
              ((step_at_q[63:32] == pred_now_q[63:32]) && pred_borrow_q);
          pred_state_q <= PredCmpHigh;
        end
        PredCmpHigh: begin
          logic earlier;
          earlier = (step_at_q[TimeW-1:64] < pred_now_q[TimeW-1:64]) ||
              ((step_at_q[TimeW-1:64] == pred_now_q[TimeW-1:64]) && pred_borrow_q);
          pred_at_q <= earlier ? pred_now_q : step_at_q;
          pred_state_q <= PredSumLow;
        end
        PredSumLow: begin
          // only the carry of the fraction is needed
          logic fraction_carry;
          fraction_carry = pred_at_q[TimeFracW-1:0] > ~step_offset_q[TimeFracW-1:0];
          {pred_carry_q, pred_base_q[15:0]} <= {1'b0, pred_at_q[31:16]} +
              {1'b0, step_offset_q[31:16]} + 17'(fraction_carry);
          pred_state_q <= PredSumMid;
        end
        PredSumMid: begin
          {pred_carry_q, pred_base_q[47:16]} <= {1'b0, pred_at_q[63:32]} +
              {1'b0, step_offset_q[63:32]} + 33'(pred_carry_q);
          pred_state_q <= PredSumHigh;
        end
        PredSumHigh: begin
          logic [NsW-49:0] high_sum;
          high_sum = pred_at_q[TimeW-1:64] + step_offset_q[TimeW-1:64] +
              (TimeW - 64)'(pred_carry_q);
          pred_base_q[NsW-1:48] <= high_sum;
          pred_dividend_q <= {high_sum, pred_base_q[47:0]};
          pred_remainder_q <= '0;
          pred_count_q <= '0;
          pred_phase_q <= 1'b0;
          pred_state_q <= PredDivide;
        end
        // one quotient bit in two cycles, as in the schedule's own remainder
        PredDivide: begin
          if (!pred_phase_q) begin
            pred_low_q <= {1'b0, pred_partial[SplitW-1:0]} - {1'b0, len_q[SplitW-1:0]};
          end else begin
            pred_remainder_q <= pred_high[LenW-SplitW] ? pred_partial[LenW-1:0] :
                {pred_high[LenW-SplitW-1:0], pred_low_q[SplitW-1:0]};
            pred_dividend_q <= pred_dividend_q << 1;
            pred_count_q <= pred_count_q + 1'b1;
            if (pred_count_q == DivCountW'(NsW - 1)) pred_state_q <= PredSubtract;
          end
          pred_phase_q <= !pred_phase_q;
        end
        PredSubtract: begin
          pred_gap_q   <= LenW'(split_sub({1'b0, len_q}, pred_remainder_q));
          pred_state_q <= PredAddLow;
        end
        PredAddLow: begin
          {pred_carry_q, pred_boundary_q[31:0]} <= {1'b0, pred_base_q[31:0]} +
              {1'b0, pred_gap_q[31:0]};
          pred_state_q <= PredAddHigh;
        end
        PredAddHigh: begin
          pred_boundary_q[NsW-1:32] <= pred_base_q[NsW-1:32] + (NsW - 32)'(pred_gap_q[LenW-1:32]) +
              (NsW - 32)'(pred_carry_q);
          pred_state_q <= PredNextLow;
        end
        PredNextLow: begin
          {pred_carry_q, pred_after_q[31:0]} <= {1'b0, pred_boundary_q[31:0]} + {1'b0, len_q[31:0]};
          pred_state_q <= PredNextHigh;
        end
        PredNextHigh: begin
          pred_after_q[NsW-1:32] <= pred_boundary_q[NsW-1:32] + (NsW - 32)'(len_q[LenW-1:32]) +
              (NsW - 32)'(pred_carry_q);
          pred_state_q <= PredReady;
        end
        default: ;
      endcase
    end
  end

  // a - b over LenW + 1 bits, the upper half chosen by the borrow of the lower
  function automatic logic [LenW:0] split_sub(logic [LenW:0] a, logic [LenW-1:0] b);
    logic [SplitW:0] low;
    logic [LenW-SplitW:0] high;
    logic [LenW-SplitW:0] high_borrow;
    low = {1'b0, a[SplitW-1:0]} - {1'b0, b[SplitW-1:0]};
    high = a[LenW:SplitW] - (LenW - SplitW + 1)'(b[LenW-1:SplitW]);
    high_borrow = a[LenW:SplitW] - (LenW - SplitW + 1)'(b[LenW-1:SplitW]) - 1'b1;
    return {low[SplitW] ? high_borrow : high, low[SplitW-1:0]};
  endfunction

  // minimum spacing, counted in cycles since the last accepted boundary
  logic [SinceW-1:0] since_q;
  logic accept;
  logic boundary_q;
  logic [IntervalW-1:0] interval_q;
  logic [IntervalW-1:0] interval_next_q;
  logic [31:0] skipped_q;
  logic [31:0] skipped_next_q;

  assign accept = reached && (since_q >= SinceW'(Cfg.MinBoundaryCycles - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q <= '0;
      cfg_len_q <= '0;
      lead_active_q <= 1'b0;
      sched_state_q <= SchedIdle;
      dividend_q <= '0;
      base_q <= '0;
      remainder_q <= '0;
      gap_q <= '0;
      div_count_q <= '0;
      div_phase_q <= 1'b0;
      div_low_q <= '0;
      add_carry_q <= 1'b0;
      next_boundary_q <= '0;
      next_valid_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      cfg_len_q <= cfg_i.interval_len;
      if (len_switch) len_q <= lead_len;
      if (lead_start) lead_active_q <= 1'b1;
      else if (len_switch) lead_active_q <= 1'b0;
      fresh_q <= pred_take || lead_take;
      if (pred_take) begin
        next_boundary_q <= pred_first ? pred_boundary_q : pred_after_q;
        next_valid_q <= 1'b1;
        sched_state_q <= SchedIdle;
      end else if (lead_take) begin
        next_boundary_q <= lead_first_above ? lead_first : lead_second;
        next_valid_q <= 1'b1;
        sched_state_q <= SchedIdle;
      end else if (restart) begin
        next_valid_q <= 1'b0;
        dividend_q <= now_q[TimeW-1:TimeFracW];
        base_q <= now_q[TimeW-1:TimeFracW];
        remainder_q <= '0;
        div_count_q <= '0;
        div_phase_q <= 1'b0;
        sched_state_q <= (restart_len != '0) ? SchedDivide : SchedIdle;
      end else if (reached_q && !fresh_q && sched_state_q == SchedIdle) begin
        next_valid_q <= 1'b0;
        base_q <= next_boundary_q;
        gap_q <= len_q;
        sched_state_q <= SchedAddLow;
      end else begin
        case (sched_state_q)
          // one quotient bit in two cycles, the low half of the subtraction first
          SchedDivide: begin
            if (!div_phase_q) begin
              div_low_q <= {1'b0, partial[SplitW-1:0]} - {1'b0, len_q[SplitW-1:0]};
            end else begin
              remainder_q <= div_high[LenW-SplitW] ? partial[LenW-1:0] :
                  {div_high[LenW-SplitW-1:0], div_low_q[SplitW-1:0]};
              dividend_q <= dividend_q << 1;
              div_count_q <= div_count_q + 1'b1;
              if (div_count_q == DivCountW'(NsW - 1)) sched_state_q <= SchedSubtract;
            end
            div_phase_q <= !div_phase_q;
          end
          SchedSubtract: begin
            gap_q <= gap_diff;
            sched_state_q <= SchedAddLow;
          end
          SchedAddLow: begin
            {add_carry_q, next_boundary_q[31:0]} <= {1'b0, base_q[31:0]} + {1'b0, gap_q[31:0]};
            sched_state_q <= SchedAddHigh;
          end
          SchedAddHigh: begin
            next_boundary_q[NsW-1:32] <= base_q[NsW-1:32] + (NsW - 32)'(gap_q[LenW-1:32]) +
                (NsW - 32)'(add_carry_q);
            next_valid_q <= 1'b1;
            sched_state_q <= SchedIdle;
          end
          SchedIdle: ;
          default:   ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= SinceW'(Cfg.MinBoundaryCycles);
      reached_q <= 1'b0;
      boundary_q <= 1'b0;
      interval_q <= '0;
      interval_next_q <= 32'd1;
      skipped_q <= '0;
      skipped_next_q <= 32'd1;
    end else begin
      reached_q  <= reached;
      boundary_q <= accept;
      if (accept) begin
        since_q <= '0;
        interval_q <= interval_next_q;
      end else if (since_q != SinceW'(Cfg.MinBoundaryCycles)) begin
        since_q <= since_q + 1'b1;
      end
      if (reached && !accept && (skipped_q != '1)) skipped_q <= skipped_next_q;

      // incremented copies ready for the next boundary, which is at least two cycles away
      interval_next_q <= interval_q + 1'b1;
      skipped_next_q  <= skipped_q + 1'b1;
    end
  end

  // pps capture, compensated for the synchronizer by a delayed copy of the time
  logic pps_sync;
  logic pps_prev_q;
  klt_time_t [PpsStages-1:0] now_hist_q;
  klt_time_t pps_time_q;
  logic [31:0] pps_count_q;

  klt_sync #(
      .Stages(PpsStages)
  ) u_pps_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pps_i),
      .q_o   (pps_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_prev_q  <= 1'b0;
      now_hist_q  <= '0;
      pps_time_q  <= '0;
      pps_count_q <= '0;
    end else begin
      pps_prev_q <= pps_sync;
      now_hist_q[0] <= now_q;
      for (int i = 1; i < PpsStages; i++) now_hist_q[i] <= now_hist_q[i-1];
      if (pps_sync && !pps_prev_q) begin
        pps_time_q  <= now_hist_q[PpsStages-1];
        pps_count_q <= pps_count_q + 1'b1;
      end
    end
  end

  // outputs
  assign tb_o.now = now_q;
  assign tb_o.tap = tap_q;
  assign tb_o.half_incr = half_incr_q[3];
  assign tb_o.step_cnt = step_cnt_q;
  assign tb_o.boundary = boundary_q;
  assign tb_o.token.key = tap_q;
  assign tb_o.token.time_at = now_q;
  assign tb_o.token.interval = interval_q;
  assign tb_o.token.apply = apply_pending_i;

  assign status_o.pps_time = pps_time_q;
  assign status_o.pps_count = pps_count_q;
  assign status_o.step_pending = step_pending_q;
  assign status_o.slew_pending = slew_pending_q;
  assign status_o.slew_active = slew_active_q;
  assign status_o.interval = interval_q;
  assign status_o.boundaries_skipped = skipped_q;
  assign status_o.incr_clamped = clamp_count_q;

`ifndef SYNTHESIS
  a_tap_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> tb_o.tap == $past(
      tb_o.tap
  ) + 32'd2);
  a_boundary_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_o.boundary |=> !tb_o.boundary);
  a_boundary_needs_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reached |-> len_q != '0);
  a_boundary_at_multiple :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |=> tb_o.now[TimeW-1:TimeFracW] >= $past(
      next_boundary_q
  ));
  a_remainder_below_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_state_q == SchedDivide |-> remainder_q < len_q);
  a_time_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) increment != '0 && !increment[AccW-1]);
  a_slew_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slew_active_q && !slew_first_q |-> slew_left_q != '0);
`endif

endmodule
