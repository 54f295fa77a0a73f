module klt_pct_window
  import klt_pkg::*;
#(
    localparam int unsigned LaneW = $clog2(BinsPerWord)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    valid_i,
    input  logic      [BinsPerWord-1:0][CountW-1:0] lanes_i,
    input  logic      [     CountW-1:0]             below_i,
    input  logic      [     CountW-1:0]             below_end_i,
    input  klt_rank_t                               rank_i,
    input  logic      [   WordIdxW-1:0]             window_i,
    output logic      [   WordIdxW-1:0]             window_o,
    output logic      [BinsPerWord-1:0][CountW-1:0] lanes_o,
    output logic      [BinsPerWord-1:0][CountW-1:0] cum_o,
    output logic      [      LaneW-1:0]             lane_o,
    output logic                                    low_o,
    output logic                                    high_o,
    output logic                                    zero_o
);

  localparam int unsigned Depth = 5;

  typedef logic [BinsPerWord-1:0][CountW-1:0] lanes_t;
  typedef logic [BinsPerWord:0][CountW-1:0] sums_t;

  logic [4:1] valid_q;
  logic [Depth:1][WordIdxW-1:0] window_q;
  lanes_t [Depth:1] lanes_q;
  logic [CountW-1:0] below_q;
  logic [CountW-1:0] below_end_q;
  klt_rank_t rank_q;
  logic [CountW:0] ceil_q[2:4];
  sums_t part1_q;
  sums_t part2_q;
  sums_t cum_q;
  logic [BinsPerWord-1:0][CountW-1:0] cum_out_q;
  logic [BinsPerWord:0] under_q;
  logic zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[3:1], valid_i};
  end

  always_ff @(posedge clk_i) begin
    window_q[1] <= window_i;
    lanes_q[1] <= lanes_i;
    below_q <= below_i;
    below_end_q <= below_end_i;
    rank_q <= rank_i;
    for (int k = 2; k <= Depth; k++) begin
      window_q[k] <= window_q[k-1];
      lanes_q[k]  <= lanes_q[k-1];
    end

    // rank ceiling
    ceil_q[2]  <= {1'b0, rank_q[RankW-1:QFracW]} + (CountW + 1)'(rank_q[QFracW-1:0] != '0);
    ceil_q[3]  <= ceil_q[2];
    ceil_q[4]  <= ceil_q[3];

    // level 1: entry k holds below plus lanes 0 to k-1 where ready
    part1_q[0] <= below_q;
    part1_q[1] <= below_q + lanes_q[1][0];
    part1_q[2] <= lanes_q[1][1];
    part1_q[3] <= lanes_q[1][1] + lanes_q[1][2];
    part1_q[4] <= lanes_q[1][3];
    part1_q[5] <= lanes_q[1][3] + lanes_q[1][4];
    part1_q[6] <= lanes_q[1][5];
    part1_q[7] <= lanes_q[1][5] + lanes_q[1][6];
    part1_q[8] <= below_end_q;

    // level 2
    part2_q[0] <= part1_q[0];
    part2_q[1] <= part1_q[1];
    part2_q[2] <= part1_q[1] + part1_q[2];
    part2_q[3] <= part1_q[1] + part1_q[3];
    part2_q[4] <= part1_q[4];
    part2_q[5] <= part1_q[5];
    part2_q[6] <= part1_q[5] + part1_q[6];
    part2_q[7] <= part1_q[5] + part1_q[7];
    part2_q[8] <= part1_q[8];

    // level 3
    cum_q[0]   <= part2_q[0];
    cum_q[1]   <= part2_q[1];
    cum_q[2]   <= part2_q[2];
    cum_q[3]   <= part2_q[3];
    cum_q[4]   <= part2_q[3] + part2_q[4];
    cum_q[5]   <= part2_q[3] + part2_q[5];
    cum_q[6]   <= part2_q[3] + part2_q[6];
    cum_q[7]   <= part2_q[3] + part2_q[7];
    cum_q[8]   <= part2_q[8];

    // entry k is the count below lane k
    for (int k = 0; k <= BinsPerWord; k++) under_q[k] <= ({1'b0, cum_q[k]} < ceil_q[4]);
    cum_out_q <= cum_q[BinsPerWord-1:0];
    zero_q <= (ceil_q[4] == '0);
  end

  // the marker lane, or the window edge the percentile lies beyond
  always_comb begin
    low_o  = !under_q[0];
    high_o = under_q[0] && under_q[BinsPerWord];
    lane_o = '1;
    if (low_o) begin
      lane_o = '0;
    end else if (!high_o) begin
      for (int k = BinsPerWord - 1; k >= 0; k--) begin
        if (!under_q[k+1]) lane_o = LaneW'(k);
      end
    end
  end

  assign window_o = window_q[Depth];
  assign lanes_o = lanes_q[Depth];
  assign cum_o = cum_out_q;
  assign zero_o = zero_q;

`ifndef SYNTHESIS
  // the window's counts are ordered and the sums never wrap
  a_below_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> below_q <= below_end_q);
  a_cum_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[4] |-> cum_q[BinsPerWord] >= cum_q[BinsPerWord-1] && cum_q[1] >= cum_q[0]);
`endif

endmodule
