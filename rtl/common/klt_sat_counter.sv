module klt_sat_counter #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned IncW  = 1,
    localparam int unsigned Bytes = Width / 8,
    localparam int unsigned LowW  = Width / 2,
    localparam int unsigned HighW = Width - LowW
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [ IncW-1:0] inc_i,
    input  logic [Bytes-1:0] sub_i,
    input  logic [Width-1:0] sub_value_i,
    output logic [ LowW-1:0] low_o,
    output logic [HighW-1:0] high_o,
    output logic             carry_o
);

  localparam int unsigned LowSumW = LowW + 2;
  localparam int unsigned HighSumW = HighW + 2;

  // The count is (high_q + carry_q) * 2^LowW + low_q. The carry out of the low half is
  // registered and added to the high half one cycle later, so no cycle holds the whole carry
  // chain. A borrow of the low half is taken at once by a second high sum, to keep one flop.
  logic [LowW-1:0] low_q;
  logic [HighW-1:0] high_q;
  logic carry_q;

  logic [Width-1:0] sub_bytes;
  logic [LowSumW-1:0] low_sum;
  logic low_borrow;
  logic low_carry;
  logic [HighSumW-1:0] high_term;
  logic [HighSumW-1:0] sub_term;
  logic [HighSumW-1:0] carry_term;
  logic [HighSumW-1:0] high_sum_bits;
  logic [HighSumW-2:0] high_majority;
  logic [HighSumW-1:0] high_less;
  logic [HighSumW-1:0] high_same;
  logic same_at_max;
  logic same_at_minus_one;
  logic overflow;
  logic underflow;
  logic high_to_zero;

  // a write subtracts the bytes it enables
  always_comb begin
    for (int byte_index = 0; byte_index < int'(Bytes); byte_index++) begin
      sub_bytes[8*byte_index+:8] = sub_value_i[8*byte_index+:8] & {8{sub_i[byte_index]}};
    end
  end

  // low half, a carry and a borrow out
  assign low_sum = {2'b00, low_q} + LowSumW'(inc_i) - {2'b00, sub_bytes[LowW-1:0]};
  assign low_borrow = low_sum[LowSumW-1];
  assign low_carry = !low_sum[LowSumW-1] && low_sum[LowW];

  // high half with the registered carry, summed with and without the borrow
  assign high_term = {2'b00, high_q};
  assign sub_term = {2'b11, ~sub_bytes[Width-1:LowW]};
  assign carry_term = HighSumW'(carry_q);
  assign high_sum_bits = high_term ^ sub_term ^ carry_term;
  assign high_majority = (high_term[HighSumW-2:0] & sub_term[HighSumW-2:0]) |
      (high_term[HighSumW-2:0] & carry_term[HighSumW-2:0]) |
      (sub_term[HighSumW-2:0] & carry_term[HighSumW-2:0]);
  assign high_less = high_sum_bits + {high_majority, 1'b0};
  assign high_same = high_sum_bits + {high_majority, 1'b1};

  // clamp, decided from the two halves apart
  assign same_at_max = (high_same == HighSumW'({HighW{1'b1}}));
  assign same_at_minus_one = (high_same == '1);
  assign overflow = low_carry && same_at_max;
  assign underflow = low_borrow ? high_less[HighSumW-1] :
      (high_same[HighSumW-1] && !(low_carry && same_at_minus_one));
  assign high_to_zero = low_carry && same_at_minus_one;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else if (overflow) begin
      low_q   <= '1;
      high_q  <= '1;
      carry_q <= 1'b0;
    end else if (underflow) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else begin
      low_q   <= low_sum[LowW-1:0];
      high_q  <= high_to_zero ? '0 : (low_borrow ? high_less[HighW-1:0] : high_same[HighW-1:0]);
      carry_q <= low_carry && !high_to_zero;
    end
  end

  assign low_o   = low_q;
  assign high_o  = high_q;
  assign carry_o = carry_q;

`ifndef SYNTHESIS
  logic [Width:0] count_now;
  logic signed [Width+2:0] count_next;

  assign count_now = Width'({1'b0, high_q} + (HighW + 1)'(carry_q)) * (Width + 1)'(2 ** LowW) +
      (Width + 1)'(low_q);
  always_comb begin
    count_next = (Width + 3)'(count_now) + (Width + 3)'(inc_i) - (Width + 3)'(sub_bytes);
    if (count_next < 0) count_next = '0;
    else if (count_next > (Width + 3)'({Width{1'b1}})) count_next = (Width + 3)'({Width{1'b1}});
  end

  initial begin
    if (IncW > LowW) $error("an increment must fit the low half");
    if (Width % 8 != 0) $error("the count must be whole bytes");
  end

  // the high half and its pending carry never pass the largest count
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(carry_q && (&high_q)));
  // every cycle gives clamp(count + inc - sub, 0, 2^Width - 1)
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> $past(
      count_next
  ) == (Width + 3)'(count_now));
`endif

endmodule
