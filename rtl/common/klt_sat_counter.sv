module klt_sat_counter #(
    parameter int unsigned Width = 32,
    parameter int unsigned IncW  = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [ IncW-1:0] inc_i,
    input  logic             sub_i,
    input  logic [Width-1:0] sub_value_i,
    output logic [Width-1:0] count_o
);

  logic [  Width:0] sum;
  logic [  Width:0] diff;
  logic [Width-1:0] count_q;

  // a host write subtracts, and an increment in the same cycle is kept
  assign sum  = {1'b0, count_q} + {{(Width + 1 - IncW) {1'b0}}, inc_i};
  assign diff = sum - {1'b0, (sub_i ? sub_value_i : '0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else if (diff[Width]) count_q <= (sub_i && ({1'b0, sub_value_i} > sum)) ? '0 : '1;
    else count_q <= diff[Width-1:0];
  end

  assign count_o = count_q;

endmodule
