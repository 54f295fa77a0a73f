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
    output logic [ NsW-1:0] second_o
);

  localparam int unsigned SplitW = 17;
  localparam int unsigned CountW = $clog2(NsW);

  typedef enum logic [2:0] {
    StateIdle,
    StateDivide,
    StateSubtract,
    StateAddLow,
    StateAddHigh,
    StateNextLow,
    StateNextHigh,
    StateReady
  } state_e;

  state_e state_q;
  logic [LenW-1:0] len_q;
  logic [NsW-1:0] base_q;
  logic [NsW-1:0] dividend_q;
  logic [LenW-1:0] remainder_q;
  logic [LenW-1:0] gap_q;
  logic [CountW-1:0] count_q;
  logic phase_q;
  logic [SplitW:0] low_q;
  logic carry_q;
  logic [NsW-1:0] first_q;
  logic [NsW-1:0] second_q;
  logic [LenW:0] partial;
  logic [LenW-SplitW:0] high;
  logic [SplitW:0] gap_low;
  logic [LenW-SplitW-1:0] gap_high;
  logic [LenW-SplitW-1:0] gap_high_borrow;

  assign partial = {remainder_q, dividend_q[NsW-1]};
  assign high = partial[LenW:SplitW] - (LenW - SplitW + 1)'(len_q[LenW-1:SplitW]) -
      (LenW - SplitW + 1)'(low_q[SplitW]);

  // length less remainder, the upper half chosen by the borrow of the lower
  assign gap_low = {1'b0, len_q[SplitW-1:0]} - {1'b0, remainder_q[SplitW-1:0]};
  assign gap_high = len_q[LenW-1:SplitW] - remainder_q[LenW-1:SplitW];
  assign gap_high_borrow = gap_high - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      len_q <= '0;
      base_q <= '0;
      dividend_q <= '0;
      remainder_q <= '0;
      gap_q <= '0;
      count_q <= '0;
      phase_q <= 1'b0;
      low_q <= '0;
      carry_q <= 1'b0;
      first_q <= '0;
      second_q <= '0;
    end else if (start_i) begin
      len_q <= len_i;
      base_q <= base_i;
      dividend_q <= base_i;
      remainder_q <= '0;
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
            if (count_q == CountW'(NsW - 1)) state_q <= StateSubtract;
          end
          phase_q <= !phase_q;
        end
        StateSubtract: begin
          gap_q <= {
            gap_low[SplitW] ? gap_high_borrow[LenW-SplitW-1:0] : gap_high[LenW-SplitW-1:0],
            gap_low[SplitW-1:0]
          };
          state_q <= StateAddLow;
        end
        StateAddLow: begin
          {carry_q, first_q[31:0]} <= {1'b0, base_q[31:0]} + {1'b0, gap_q[31:0]};
          state_q <= StateAddHigh;
        end
        StateAddHigh: begin
          first_q[NsW-1:32] <= base_q[NsW-1:32] + (NsW - 32)'(gap_q[LenW-1:32]) +
              (NsW - 32)'(carry_q);
          state_q <= StateNextLow;
        end
        StateNextLow: begin
          {carry_q, second_q[31:0]} <= {1'b0, first_q[31:0]} + {1'b0, len_q[31:0]};
          state_q <= StateNextHigh;
        end
        StateNextHigh: begin
          second_q[NsW-1:32] <= first_q[NsW-1:32] + (NsW - 32)'(len_q[LenW-1:32]) +
              (NsW - 32)'(carry_q);
          state_q <= StateReady;
        end
        default: ;
      endcase
    end
  end

  assign ready_o  = (state_q == StateReady);
  assign len_o    = len_q;
  assign first_o  = first_q;
  assign second_o = second_q;

`ifndef SYNTHESIS
  a_remainder_below_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateDivide && len_q != '0 |-> remainder_q < len_q);
  a_first_above_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o && len_q != '0 && $rose(
      ready_o
  ) |-> first_q > base_q);
`endif

endmodule
