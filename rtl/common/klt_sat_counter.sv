module klt_sat_counter #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned IncW  = 1,
    localparam int unsigned Bytes = Width / 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [ IncW-1:0] inc_i,
    input  logic [Bytes-1:0] sub_i,
    input  logic [Width-1:0] sub_value_i,
    output logic [Width-1:0] count_o
);

  localparam int unsigned SumW = Width + 2;
  localparam int unsigned LowW = SumW / 3;
  localparam int unsigned MidW = (SumW - LowW) / 2;
  localparam int unsigned HighW = SumW - LowW - MidW;
  localparam int unsigned HighLsb = LowW + MidW;

  logic [SumW-1:0] total_q;
  logic [Width-1:0] count;
  logic [SumW-1:0] count_term;
  logic [SumW-1:0] inc_term;
  logic [Width-1:0] sub_bytes;
  logic [SumW-1:0] sub_term;
  logic [SumW-1:0] save_sum;
  logic [SumW-1:0] save_carry;
  logic [LowW:0] low;
  logic [MidW:0] mid_plain;
  logic [MidW:0] mid_carry;
  logic [MidW:0] mid;
  logic [HighW-1:0] high_plain;
  logic [HighW-1:0] high_carry;
  logic [SumW-1:0] total;

  // the register keeps the raw sum and the clamp is applied on the way out, so the clamp runs
  // beside the write gating at the start of the cycle instead of after the carry chain
  assign count = total_q[SumW-1] ? '0 : (total_q[Width] ? '1 : total_q[Width-1:0]);

  // a write subtracts the bytes it enables, with one enable flop per byte to keep their fanout
  // off the carry chain
  always_comb begin
    for (int byte_index = 0; byte_index < int'(Bytes); byte_index++) begin
      sub_bytes[8*byte_index+:8] = sub_value_i[8*byte_index+:8] & {8{sub_i[byte_index]}};
    end
  end

  // count + inc - sub as one add, the subtrahend inverted with its +1 as the carry in
  assign count_term = {2'b00, count};
  assign inc_term = {{(SumW - IncW) {1'b0}}, inc_i};
  assign sub_term = ~{2'b00, sub_bytes};
  assign save_sum = count_term ^ inc_term ^ sub_term;
  assign save_carry = {
    (count_term[SumW-2:0] & inc_term[SumW-2:0]) | (count_term[SumW-2:0] & sub_term[SumW-2:0]) |
        (inc_term[SumW-2:0] & sub_term[SumW-2:0]),
    1'b1
  };

  // carry select in three blocks, the upper two summed for both carries in (a - ~b is a + b + 1)
  // and picked in turn, so the loop through the clamp holds a third of the carry chain
  assign low = {1'b0, save_sum[LowW-1:0]} + {1'b0, save_carry[LowW-1:0]};
  assign mid_plain = {1'b0, save_sum[HighLsb-1:LowW]} + {1'b0, save_carry[HighLsb-1:LowW]};
  assign mid_carry = {1'b0, save_sum[HighLsb-1:LowW]} - {1'b1, ~save_carry[HighLsb-1:LowW]};
  assign high_plain = save_sum[SumW-1:HighLsb] + save_carry[SumW-1:HighLsb];
  assign high_carry = save_sum[SumW-1:HighLsb] - ~save_carry[SumW-1:HighLsb];
  assign mid = low[LowW] ? mid_carry : mid_plain;
  assign total = {mid[MidW] ? high_carry : high_plain, mid[MidW-1:0], low[LowW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) total_q <= '0;
    else total_q <= total;
  end

  assign count_o = count;

endmodule
