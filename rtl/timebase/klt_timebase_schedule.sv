module klt_timebase_schedule
  import klt_pkg::*;
  import klt_timebase_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic        [             33:0] len_i,
    input  logic        [             33:0] len_next_i,
    input  logic                            step_arm_i,
    input  logic signed [        TimeW-1:0] step_offset_i,
    input  klt_time_t                       step_at_i,
    input  logic        [TimeW-1:TimeFracW] now_i,
    input  klt_time_t                       now_prev_i,
    input  logic        [TimeW-1:TimeFracW] next_i,
    input  ahead_t                          ahead_i,
    input  logic                            step_restart_i,
    input  logic                            step_in_flight_next_i,
    output logic                            len_switch_o,
    output logic                            boundary_o,
    output logic        [    IntervalW-1:0] interval_o,
    output logic        [             31:0] skipped_o
);

  localparam int unsigned LenW = 34;
  localparam int unsigned NsW = TimeW - TimeFracW;
  localparam int unsigned WordW = 32;
  localparam int unsigned SinceW = $clog2(Cfg.MinBoundaryCycles + 1);
  localparam int unsigned LeadW = 8;
  // the change reaches the lead one cycle after it is presented, so the count is one short
  // of the 134 cycles between the change and the switch
  localparam int unsigned LeadCycles = 133;

  typedef logic [NsW-1:0] ns_t;

  typedef enum logic [1:0] {
    AdvanceIdle,
    AdvanceHigh,
    AdvanceLoad
  } advance_state_e;

  typedef enum logic [2:0] {
    PredIdle,
    PredCmpLow,
    PredCmpMid,
    PredCmpHigh,
    PredSumLow,
    PredSumMid,
    PredSumHigh,
    PredWait
  } pred_state_e;

  ns_t now_ns;
  ns_t prev_ns;
  ns_t next_ns;

  assign now_ns  = now_i;
  assign prev_ns = now_prev_i[TimeW-1:TimeFracW];
  assign next_ns = next_i;

  // A new length is held back while its first multiples are computed from the time of the
  // change, and takes effect only when they are ready. A step in flight starts the computation
  // again, because it moves the time the multiples were taken from. The length, the step flag
  // and the time all arrive one cycle late here, so the whole lead runs one cycle behind.
  // The start and the switch are decided a cycle ahead and registered, because each of them
  // loads a whole multiple or the length.
  logic [LenW-1:0] len_q;
  logic len_nonzero_q;
  logic lead_active_q;
  logic [LeadW-1:0] lead_count_q;
  logic lead_active_next;
  logic [LeadW-1:0] lead_count_next;
  logic lead_start_next;
  logic len_switch_next;
  logic lead_start_q;
  logic len_switch_q;
  logic lead_ready;
  logic [LenW-1:0] lead_len;
  ns_t lead_first;
  ns_t lead_second;
  ns_t lead_first_next;
  reach_t lead_first_reach;
  reach_t lead_second_reach;
  reach_t lead_first_reach_q;
  reach_t lead_second_reach_q;
  logic lead_first_above_q;
  logic lead_second_above_q;
  logic lead_take_q;
  logic lead_serial_q;
  logic switch_reach_q;
  ns_t lead_choice_q;
  reach_t lead_choice_reach_q;
  logic lead_choice_first_q;
  logic lead_take;

  always_comb begin
    lead_active_next = lead_active_q;
    if (lead_start_q) lead_active_next = 1'b1;
    else if (len_switch_q) lead_active_next = 1'b0;
    lead_count_next = lead_count_q;
    if (lead_start_q) lead_count_next = LeadW'(LeadCycles);
    else if (lead_count_q != '0) lead_count_next = lead_count_q - 1'b1;
  end

  assign lead_start_next = (len_next_i != len_i) || (lead_active_next && step_in_flight_next_i);
  assign len_switch_next = lead_active_next && (lead_count_next == '0) && !lead_start_next;
  assign lead_take = lead_take_q;

  klt_timebase_multiple #(
      .NsW (NsW),
      .LenW(LenW)
  ) u_lead (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (lead_start_q),
      .base_i      (prev_ns),
      .len_i       (len_i),
      .ready_o     (lead_ready),
      .len_o       (lead_len),
      .first_o     (lead_first),
      .second_o    (lead_second),
      .first_next_o(lead_first_next)
  );

  // Each multiple is compared with the time two cycles ahead, so that whether it lies above the
  // time is known from registers once the multiple has been steady for two cycles.
  assign lead_first_reach  = reach_of(lead_first, ahead_i);
  assign lead_second_reach = reach_of(lead_second, ahead_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q <= '0;
      len_nonzero_q <= 1'b0;
      lead_active_q <= 1'b0;
      lead_count_q <= '0;
      lead_start_q <= 1'b0;
      len_switch_q <= 1'b0;
      lead_take_q <= 1'b0;
      lead_serial_q <= 1'b0;
      switch_reach_q <= 1'b0;
      lead_choice_q <= '0;
      lead_first_reach_q <= ReachLevel;
      lead_second_reach_q <= ReachLevel;
      lead_first_above_q <= 1'b0;
      lead_second_above_q <= 1'b0;
      lead_choice_reach_q <= ReachLevel;
      lead_choice_first_q <= 1'b0;
    end else begin
      if (len_switch_q) begin
        len_q <= lead_len;
        len_nonzero_q <= (lead_len != '0);
      end
      lead_active_q <= lead_active_next;
      lead_count_q <= lead_count_next;
      lead_start_q <= lead_start_next;
      len_switch_q <= len_switch_next;
      // The multiples are chosen and checked a cycle ahead, so the switch loads a register.
      // They are steady by then, because the lead is ready two cycles before its switch, just
      // in time for the flags that tell whether each lies above the time of the switch cycle.
      // The switch is also split into the take of the lead, the serial start and a copy for the
      // boundary compare, each a register of its own, to keep them off the switch fan-out.
      lead_first_reach_q <= lead_first_reach;
      lead_second_reach_q <= lead_second_reach;
      lead_first_above_q <= lies_above(lead_first_reach_q);
      lead_second_above_q <= lies_above(lead_second_reach_q);
      lead_take_q <= len_switch_next && (lead_len != '0) &&
          (lead_first_above_q || lead_second_above_q);
      lead_serial_q <= len_switch_next && (lead_len != '0) && !lead_first_above_q &&
          !lead_second_above_q;
      switch_reach_q <= len_switch_next;
      lead_choice_q <= lead_first_above_q ? lead_first : lead_second;
      lead_choice_reach_q <= lead_first_above_q ? lead_first_reach : lead_second_reach;
      lead_choice_first_q <= lead_first_above_q;
    end
  end

  // The schedule after a pending step is computed ahead, from the step's start time plus its
  // offset. The step fires within an increment of that time and lands a few increments above
  // it, so the next boundary is the first multiple above that sum or the one after it.
  pred_state_e pred_state_q;
  klt_time_t pred_now_q;
  klt_time_t pred_at_q;
  logic pred_borrow_q;
  logic pred_carry_q;
  logic [47:0] pred_base_q;
  logic [NsW-49:0] pred_high;
  logic pred_ready;
  logic [LenW-1:0] pred_len;
  ns_t pred_first;
  ns_t pred_second;
  ns_t pred_first_next;
  reach_t pred_first_reach;
  reach_t pred_second_reach;
  reach_t pred_first_reach_q;
  reach_t pred_second_reach_q;
  logic pred_first_above_q;
  logic pred_second_above_q;
  ns_t pred_choice_q;
  logic pred_take;

  assign pred_high = pred_at_q[TimeW-1:64] + step_offset_i[TimeW-1:64] +
      (TimeW - 64)'(pred_carry_q);

  klt_timebase_multiple #(
      .NsW (NsW),
      .LenW(LenW)
  ) u_pred (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (pred_state_q == PredSumHigh),
      .base_i      ({pred_high, pred_base_q}),
      .len_i       (len_q),
      .ready_o     (pred_ready),
      .len_o       (pred_len),
      .first_o     (pred_first),
      .second_o    (pred_second),
      .first_next_o(pred_first_next)
  );

  assign pred_first_reach  = reach_of(pred_first, ahead_i);
  assign pred_second_reach = reach_of(pred_second, ahead_i);

  // the lead and the prediction are read two cycles or more after they are ready
  logic unused_next;
  assign unused_next = ^{lead_first_next, pred_first_next};

  // The choice between the two multiples is made every cycle into a register, so the restart
  // that takes it only enables the load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_first_reach_q <= ReachLevel;
      pred_second_reach_q <= ReachLevel;
      pred_first_above_q <= 1'b0;
      pred_second_above_q <= 1'b0;
      pred_choice_q <= '0;
    end else begin
      pred_first_reach_q <= pred_first_reach;
      pred_second_reach_q <= pred_second_reach;
      pred_first_above_q <= lies_above(pred_first_reach_q);
      pred_second_above_q <= lies_above(pred_second_reach_q);
      pred_choice_q <= lies_above(pred_first_reach_q) ? pred_first : pred_second;
    end
  end

  assign pred_take = step_restart_i && len_nonzero_q && pred_ready &&
      (pred_first_above_q || pred_second_above_q);

  // An arm or a length switch restarts the prediction, from the time of the cycle it was
  // presented in, and a step restart ends a prediction that waits. An arm that comes after its
  // step has fired starts the prediction of the next step at once and is not ended by the
  // restart. The fired step still takes its own multiples then, because a new start reaches the
  // multiple no earlier than seven cycles after the arm, and the restart is five after the firing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_state_q <= PredIdle;
      pred_now_q <= '0;
      pred_at_q <= '0;
      pred_borrow_q <= 1'b0;
      pred_carry_q <= 1'b0;
      pred_base_q <= '0;
    end else if (step_arm_i || len_switch_q) begin
      pred_now_q   <= now_prev_i;
      pred_state_q <= PredCmpLow;
    end else if (step_restart_i && pred_state_q == PredWait) begin
      pred_state_q <= PredIdle;
    end else begin
      case (pred_state_q)
        // borrow of the time less the step time, over three words
        PredCmpLow: begin
          pred_borrow_q <= pred_now_q[31:0] < step_at_i[31:0];
          pred_state_q  <= PredCmpMid;
        end
        PredCmpMid: begin
          pred_borrow_q <= (pred_now_q[63:32] < step_at_i[63:32]) ||
              ((pred_now_q[63:32] == step_at_i[63:32]) && pred_borrow_q);
          pred_state_q <= PredCmpHigh;
        end
        // start from the time when the step time is already reached, else from the step time
        PredCmpHigh: begin
          logic borrow;
          logic behind;
          borrow = (pred_now_q[TimeW-2:64] < step_at_i[TimeW-2:64]) ||
              ((pred_now_q[TimeW-2:64] == step_at_i[TimeW-2:64]) && pred_borrow_q);
          behind = pred_now_q[TimeW-1] ^ step_at_i[TimeW-1] ^ borrow;
          pred_at_q <= behind ? step_at_i : pred_now_q;
          pred_state_q <= PredSumLow;
        end
        PredSumLow: begin
          // only the carry of the fraction is needed
          logic fraction_carry;
          fraction_carry = pred_at_q[TimeFracW-1:0] > ~step_offset_i[TimeFracW-1:0];
          {pred_carry_q, pred_base_q[15:0]} <= {1'b0, pred_at_q[31:16]} +
              {1'b0, step_offset_i[31:16]} + 17'(fraction_carry);
          pred_state_q <= PredSumMid;
        end
        PredSumMid: begin
          {pred_carry_q, pred_base_q[47:16]} <= {1'b0, pred_at_q[63:32]} +
              {1'b0, step_offset_i[63:32]} + 33'(pred_carry_q);
          pred_state_q <= PredSumHigh;
        end
        PredSumHigh: pred_state_q <= PredWait;
        PredWait: ;
        default: ;
      endcase
    end
  end

  // serial multiple, for a step whose schedule was not computed ahead and for a length whose
  // multiples the time passed during its lead; both start one cycle late from the older time
  logic step_serial_q;
  logic serial_wait_q;
  logic serial_start;
  logic serial_ready;
  logic [LenW-1:0] serial_len;
  ns_t serial_first;
  ns_t serial_second;
  ns_t serial_first_next;
  reach_t serial_first_reach;
  reach_t serial_first_reach_q;
  logic serial_take;

  assign serial_start = step_serial_q || lead_serial_q;
  assign serial_take  = serial_wait_q && serial_ready && !serial_start;

  klt_timebase_multiple #(
      .NsW (NsW),
      .LenW(LenW)
  ) u_serial (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (serial_start),
      .base_i      (prev_ns),
      .len_i       (len_switch_q ? lead_len : len_q),
      .ready_o     (serial_ready),
      .len_o       (serial_len),
      .first_o     (serial_first),
      .second_o    (serial_second),
      .first_next_o(serial_first_next)
  );

  // the serial multiple can be taken in its first ready cycle, so it is compared as it is loaded
  assign serial_first_reach = reach_of(serial_first_next, ahead_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) serial_first_reach_q <= ReachLevel;
    else serial_first_reach_q <= serial_first_reach;
  end

  // Next boundary. Every candidate is decided from flags registered a cycle before, and each
  // load of the boundary takes the flags of the value it loads, so that the reach of the next
  // cycle is known from registers as well.
  advance_state_e advance_state_q;
  ns_t next_boundary_q;
  reach_t next_reach_q;
  reach_t hold_reach;
  logic next_valid_q;
  logic advance_carry_q;
  logic [WordW-1:0] advance_low_q;
  logic [NsW-WordW:0] advance_high;
  ns_t advance_value_q;
  reach_t advance_reach;
  logic fresh_q;
  logic reached;
  logic reached_q;
  logic reach_next;
  logic reach_lead;
  logic reach_serial;

  assign advance_high = {1'b0, next_boundary_q[NsW-1:WordW]} +
      (NsW - WordW + 1)'(len_q[LenW-1:WordW]) + (NsW - WordW + 1)'(advance_carry_q);

  assign hold_reach = reach_of(next_boundary_q, ahead_i);
  assign advance_reach = reach_of(advance_value_q, ahead_i);

  assign reach_next = next_valid_q && !switch_reach_q && !lies_above(next_reach_q);
  assign reach_lead = lead_take && !lies_above(lead_choice_reach_q);
  assign reach_serial = serial_take && !lies_above(serial_first_reach_q);
  assign reached = !reached_q && (reach_next || reach_lead || reach_serial);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_state_q <= AdvanceIdle;
      next_boundary_q <= '0;
      next_reach_q <= ReachLevel;
      next_valid_q <= 1'b0;
      advance_carry_q <= 1'b0;
      advance_low_q <= '0;
      advance_value_q <= '0;
      step_serial_q <= 1'b0;
      serial_wait_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      step_serial_q <= 1'b0;
      fresh_q <= pred_take;
      next_reach_q <= hold_reach;
      if (lead_take) begin
        next_boundary_q <= lead_choice_q;
        next_reach_q <= lead_choice_first_q ? lead_first_reach : lead_second_reach;
        next_valid_q <= 1'b1;
        serial_wait_q <= 1'b0;
        advance_state_q <= AdvanceIdle;
      end else if (len_switch_q) begin
        next_valid_q <= 1'b0;
        serial_wait_q <= serial_start;
        advance_state_q <= AdvanceIdle;
      end else if (pred_take) begin
        next_boundary_q <= pred_choice_q;
        next_reach_q <= pred_first_above_q ? pred_first_reach : pred_second_reach;
        next_valid_q <= 1'b1;
        serial_wait_q <= 1'b0;
        advance_state_q <= AdvanceIdle;
      end else if (step_restart_i) begin
        next_valid_q <= 1'b0;
        step_serial_q <= len_nonzero_q;
        serial_wait_q <= 1'b0;
        advance_state_q <= AdvanceIdle;
      end else if (serial_start) begin
        serial_wait_q <= 1'b1;
      end else if (serial_take) begin
        next_boundary_q <= serial_first;
        next_reach_q <= serial_first_reach;
        next_valid_q <= 1'b1;
        serial_wait_q <= 1'b0;
      end else if (reached_q && !fresh_q && !serial_wait_q && advance_state_q == AdvanceIdle) begin
        next_valid_q <= 1'b0;
        {advance_carry_q, advance_low_q} <= {1'b0, next_boundary_q[WordW-1:0]} +
            {1'b0, len_q[WordW-1:0]};
        advance_state_q <= AdvanceHigh;
      end else begin
        case (advance_state_q)
          // a carry out of the top word is the wrap, whose multiple is 0
          AdvanceHigh: begin
            advance_value_q <= advance_high[NsW-WordW] ? '0 :
                {advance_high[NsW-WordW-1:0], advance_low_q};
            advance_state_q <= AdvanceLoad;
          end
          AdvanceLoad: begin
            next_boundary_q <= advance_value_q;
            next_reach_q <= advance_reach;
            next_valid_q <= 1'b1;
            advance_state_q <= AdvanceIdle;
          end
          AdvanceIdle: ;
          default: ;
        endcase
      end
    end
  end

  // Minimum spacing, counted in cycles since the last accepted boundary. Whether the count has
  // reached the spacing is kept as a flag of its own for the next cycle, to keep the compare off
  // the accept.
  logic [SinceW-1:0] since_q;
  logic since_ready_q;
  logic accept;
  logic boundary_q;
  logic [IntervalW-1:0] interval_q;
  logic [IntervalW-1:0] interval_next_q;
  logic [31:0] skipped_q;
  logic [31:0] skipped_next_q;

  assign accept = reached && since_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= SinceW'(Cfg.MinBoundaryCycles);
      since_ready_q <= 1'b1;
      reached_q <= 1'b0;
      boundary_q <= 1'b0;
      interval_q <= '0;
      interval_next_q <= 32'd1;
      skipped_q <= '0;
      skipped_next_q <= 32'd1;
    end else begin
      reached_q <= reached;
      boundary_q <= accept;
      since_ready_q <= !accept && (since_q >= SinceW'(Cfg.MinBoundaryCycles - 2));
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

  assign len_switch_o = len_switch_q;
  assign boundary_o = boundary_q;
  assign interval_o = interval_q;
  assign skipped_o = skipped_q;

`ifndef SYNTHESIS
  // x lies above t when t - x is negative modulo 2^64
  function automatic logic above(ns_t x, ns_t t);
    ns_t diff;
    diff = t - x;
    return diff[NsW-1];
  endfunction

  ns_t reached_boundary;
  assign reached_boundary = reach_lead ? lead_choice_q : (reach_serial ? serial_first :
      next_boundary_q);

  a_lead_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      len_switch_q == (lead_active_q && lead_count_q == '0 && !lead_start_q));
  a_lead_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> lead_start_q == ((len_i != $past(
      len_i
  )) || (lead_active_q && $past(
      step_in_flight_next_i
  ))));
  a_boundary_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boundary_o |=> !boundary_o);
  a_boundary_needs_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reached |-> (len_switch_q ? lead_len : len_q) != '0);
  a_boundary_at_multiple :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> !above(
      $past(reached_boundary), now_ns
  ));
  a_lead_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) len_switch_q |-> lead_ready);
  a_lead_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) len_switch_q |-> $stable(
      lead_first
  ) && $stable(
      lead_second
  ));
  a_serial_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) serial_start |-> !serial_wait_q);
  a_serial_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) serial_wait_q |-> serial_len == len_q);
  a_serial_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) serial_take |-> above(
      serial_second, serial_first
  ));
  a_prediction_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_state_q == PredWait |-> pred_len == len_q);
  a_lead_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      len_switch_next |-> lead_first_above_q == above(
      lead_first, now_ns
  ) && lead_second_above_q == above(
      lead_second, now_ns
  ));
  a_lead_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lead_take |-> lies_above(
      lead_choice_reach_q
  ) == above(
      lead_choice_q, next_ns
  ));
  a_prediction_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_restart_i |-> pred_first_above_q == above(
      pred_first, now_ns
  ) && pred_second_above_q == above(
      pred_second, now_ns
  ) && pred_choice_q == (pred_first_above_q ? pred_first : pred_second));
  a_serial_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lies_above(
      serial_first_reach_q
  ) == above(
      serial_first, next_ns
  ));
  a_next_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lies_above(
      next_reach_q
  ) == above(
      next_boundary_q, next_ns
  ));
  a_since_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_ready_q == (since_q >= SinceW'(Cfg.MinBoundaryCycles - 1)));
  a_length_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) len_nonzero_q == (len_q != '0));
  a_prediction_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_restart_i |-> pred_ready);
  a_prediction_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_in_flight_next_i |-> pred_state_q != PredSumHigh);
`endif

endmodule
