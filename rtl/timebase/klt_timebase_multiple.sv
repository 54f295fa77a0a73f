module klt_timebase_multiple #(
    parameter int unsigned NsW  = 64,
    parameter int unsigned LenW = 34
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    input  logic [ NsW-1:0] base_i,
    input  logic [LenW-1:0] len_i,
    output logic            ready_o,
    output logic [LenW-1:0] len_o,
    output logic [ NsW-1:0] first_o,
    output logic [ NsW-1:0] second_o,
    output logic [ NsW-1:0] first_next_o
);

  localparam int unsigned SplitW = 17;
  localparam int unsigned WordW = 32;
  localparam int unsigned CountW = $clog2(NsW);
  localparam int unsigned GapW = LenW + 2;

  typedef enum logic [2:0] {
    StateIdle,
    StateDivide,
    StateSubtract,
    StateAddLow,
    StateAddHigh,
    StateWrap,
    StateReady
  } state_e;

  state_e state_q;
  logic [LenW-1:0] len_q;
  logic [NsW-1:0] base_q;
  logic [NsW-1:0] dividend_q;
  logic [LenW-1:0] remainder_q;
  logic [GapW-1:0] gap_q;
  logic [GapW-1:0] gap_twice_q;
  logic gap_borrow_q;
  logic gap_twice_borrow_q;
  logic [CountW-1:0] count_q;
  logic phase_q;
  logic [SplitW:0] low_q;
  logic first_carry_q;
  logic second_carry_q;
  logic first_wrap_q;
  logic second_wrap_q;
  logic [NsW-1:0] first_sum_q;
  logic [NsW-1:0] second_sum_q;
  logic [NsW-1:0] first_q;
  logic [NsW-1:0] second_q;
  logic [LenW:0] partial;
  logic [LenW-SplitW:0] high;
  logic [WordW:0] first_low;
  logic [WordW:0] second_low;
  logic [NsW-WordW:0] first_high;
  logic [NsW-WordW:0] second_high;
  logic [NsW-1:0] first_wrapped;
  logic [NsW-1:0] second_wrapped;
  logic wrap;

  assign partial = {remainder_q, dividend_q[NsW-1]};
  assign high = partial[LenW:SplitW] - (LenW - SplitW + 1)'(len_q[LenW-1:SplitW]) -
      (LenW - SplitW + 1)'(low_q[SplitW]);

  // both multiples as base plus a gap, the carries out of the top word marking a wrap
  assign first_low = {1'b0, base_q[WordW-1:0]} + {1'b0, gap_q[WordW-1:0]};
  assign second_low = {1'b0, base_q[WordW-1:0]} + {1'b0, gap_twice_q[WordW-1:0]};
  assign first_high = {1'b0, base_q[NsW-1:WordW]} + (NsW - WordW + 1)'(gap_q[GapW-1:WordW]) +
      (NsW - WordW + 1)'(first_carry_q);
  assign second_high = {1'b0, base_q[NsW-1:WordW]} +
      (NsW - WordW + 1)'(gap_twice_q[GapW-1:WordW]) + (NsW - WordW + 1)'(second_carry_q);

  // 2^64 counts as the multiple 0, and the one after it is the length itself
  assign first_wrapped = first_wrap_q ? '0 : first_sum_q;
  assign second_wrapped = first_wrap_q ? NsW'(len_q) : (second_wrap_q ? '0 : second_sum_q);
  assign wrap = (state_q == StateWrap);

  // The top dividend bit is taken into the remainder at the start. It is below any length of
  // two or more, and a length of one leaves no remainder, so the first quotient step is skipped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      len_q <= '0;
      base_q <= '0;
      dividend_q <= '0;
      remainder_q <= '0;
      gap_q <= '0;
      gap_twice_q <= '0;
      gap_borrow_q <= 1'b0;
      gap_twice_borrow_q <= 1'b0;
      count_q <= '0;
      phase_q <= 1'b0;
      low_q <= '0;
      first_carry_q <= 1'b0;
      second_carry_q <= 1'b0;
      first_wrap_q <= 1'b0;
      second_wrap_q <= 1'b0;
      first_sum_q <= '0;
      second_sum_q <= '0;
    end else if (start_i) begin
      len_q <= len_i;
      base_q <= base_i;
      dividend_q <= base_i << 1;
      remainder_q <= LenW'(base_i[NsW-1] && (len_i != LenW'(1)));
      count_q <= '0;
      phase_q <= 1'b0;
      state_q <= StateDivide;
    end else begin
      unique case (state_q)
        // one quotient bit in two cycles, the low half of the subtraction first
        StateDivide: begin
          if (!phase_q) begin
            low_q <= {1'b0, partial[SplitW-1:0]} - {1'b0, len_q[SplitW-1:0]};
          end else begin
            remainder_q <= high[LenW-SplitW] ? partial[LenW-1:0] :
                {high[LenW-SplitW-1:0], low_q[SplitW-1:0]};
            dividend_q <= dividend_q << 1;
            count_q <= count_q + 1'b1;
            if (count_q == CountW'(NsW - 2)) state_q <= StateSubtract;
          end
          phase_q <= !phase_q;
        end
        // the gaps are subtracted a word at a time, the upper bits only when they are added
        StateSubtract: begin
          {gap_borrow_q, gap_q[WordW-1:0]} <= {1'b0, len_q[WordW-1:0]} -
              {1'b0, remainder_q[WordW-1:0]};
          {gap_twice_borrow_q, gap_twice_q[WordW-1:0]} <= {1'b0, len_q[WordW-2:0], 1'b0} -
              {1'b0, remainder_q[WordW-1:0]};
          state_q <= StateAddLow;
        end
        StateAddLow: begin
          {first_carry_q, first_sum_q[WordW-1:0]} <= first_low;
          {second_carry_q, second_sum_q[WordW-1:0]} <= second_low;
          gap_q[GapW-1:WordW] <= (GapW - WordW)'(len_q[LenW-1:WordW]) -
              (GapW - WordW)'(remainder_q[LenW-1:WordW]) - (GapW - WordW)'(gap_borrow_q);
          gap_twice_q[GapW-1:WordW] <= (GapW - WordW)'(len_q[LenW-1:WordW-1]) -
              (GapW - WordW)'(remainder_q[LenW-1:WordW]) - (GapW - WordW)'(gap_twice_borrow_q);
          state_q <= StateAddHigh;
        end
        StateAddHigh: begin
          {first_wrap_q, first_sum_q[NsW-1:WordW]} <= first_high;
          {second_wrap_q, second_sum_q[NsW-1:WordW]} <= second_high;
          state_q <= StateWrap;
        end
        StateWrap:  state_q <= StateReady;
        StateReady: ;
        StateIdle:  ;
        default:    ;
      endcase
    end
  end

  // The multiples are loaded on leaving the wrap state even when a start comes in that cycle,
  // because they are read only when ready, and this keeps the start off the next value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      second_q <= '0;
    end else if (wrap) begin
      first_q  <= first_wrapped;
      second_q <= second_wrapped;
    end
  end

  assign ready_o  = (state_q == StateReady);
  assign len_o    = len_q;
  assign first_o  = first_q;
  assign second_o = second_q;
  assign first_next_o = wrap ? first_wrapped : first_q;

`ifndef SYNTHESIS
  logic [ NsW-1:0] first_gap;
  logic [GapW-1:0] gap_expected;
  logic [GapW-1:0] gap_twice_expected;
  assign gap_expected = GapW'(len_q) - GapW'(remainder_q);
  assign gap_twice_expected = {1'b0, len_q, 1'b0} - GapW'(remainder_q);
  assign first_gap = first_q - base_q;

  a_remainder_below_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateDivide && len_q != '0 |-> remainder_q < len_q);
  a_first_above_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_o && len_q != '0 |-> first_gap != '0 && first_gap <= NsW'(len_q));
  a_second_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_o && len_q != '0 && second_q != '0 |-> second_q - first_q == NsW'(len_q));
  a_gap_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateAddHigh |-> gap_q == gap_expected && gap_twice_q == gap_twice_expected);
  a_next_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> first_q == $past(first_next_o));
`endif

endmodule
