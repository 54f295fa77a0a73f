module klt_binner
  import klt_pkg::*;
  import klt_binner_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  klt_meas_t   in_i,
    output logic        out_valid_o,
    output klt_binned_t out_o,
    input  logic        rec_valid_i,
    input  klt_record_t rec_i,
    output logic        rec_valid_o,
    output klt_record_t rec_o
);

  // stages from input to result
  localparam int unsigned Latency = CordicSteps + 5;
  localparam int unsigned NormW = Octaves + TimeFracW;
  localparam int unsigned ExpW = 5;
  localparam int unsigned CordW = AngleFracW + 3;
  localparam int unsigned HalfW = (MantFracW + 1) / 2;
  localparam int unsigned FracShift = AngleFracW - Log2FracW - 1;
  localparam int unsigned TopSubBin = (1 << SubBinsLog2) - 1;

  typedef logic signed [CordW-1:0] cord_t;
  typedef logic [ExpW-1:0] exp_t;
  typedef logic [SubBinsLog2-1:0] sub_bin_t;

  // measurement and record delay line
  logic [Latency-1:0] side_valid_q;
  logic [Latency-1:0] side_rec_valid_q;
  klt_meas_t side_meas_q[Latency];
  klt_record_t side_rec_q[Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
      side_rec_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[Latency-2:0], in_valid_i};
      side_rec_valid_q <= {side_rec_valid_q[Latency-2:0], rec_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_meas_q[0] <= in_i;
    side_rec_q[0]  <= rec_i;
    for (int unsigned stage = 1; stage < Latency; stage++) begin
      side_meas_q[stage] <= side_meas_q[stage-1];
      side_rec_q[stage]  <= side_rec_q[stage-1];
    end
  end

  // range check and leading one
  logic [NormW-1:0] value;
  logic underflow;
  logic overflow;
  exp_t exponent;

  assign value = side_meas_q[0].latency[NormW-1:0];
  assign underflow = (side_meas_q[0].latency[LatW-1:TimeFracW] == '0);
  assign overflow = (side_meas_q[0].latency[LatW-1:NormW] != '0);

  always_comb begin
    exponent = '0;
    for (int unsigned bit_index = 0; bit_index < Octaves; bit_index++) begin
      if (value[TimeFracW+bit_index]) exponent = exp_t'(bit_index);
    end
  end

  logic [NormW-1:0] norm_value_q;
  exp_t norm_exp_q;
  logic norm_under_q;
  logic norm_over_q;

  always_ff @(posedge clk_i) begin
    norm_value_q <= value;
    norm_exp_q   <= exponent;
    norm_under_q <= underflow;
    norm_over_q  <= overflow;
  end

  // mantissa in [1,2) with the leading one at the top
  klt_mant_t mantissa;

  assign mantissa = norm_value_q << (exp_t'(Octaves - 1) - norm_exp_q);

  // cordic state, element 0 is x = m + 1, y = m - 1, z = 0
  cord_t cord_x_q[CordicSteps+1];
  cord_t cord_y_q[CordicSteps+1];
  cord_t cord_z_q[CordicSteps+1];
  klt_mant_t mant_q[CordicSteps+1];
  exp_t exp_q[CordicSteps+1];
  logic [CordicSteps:0] under_q;
  logic [CordicSteps:0] over_q;

  always_ff @(posedge clk_i) begin
    cord_x_q[0] <= cord_t'({2'b10, mantissa[MantFracW-1-:AngleFracW]});
    cord_y_q[0] <= cord_t'(mantissa[MantFracW-1-:AngleFracW]);
    cord_z_q[0] <= '0;
    mant_q[0]   <= mantissa;
    exp_q[0]    <= norm_exp_q;
    under_q[0]  <= norm_under_q;
    over_q[0]   <= norm_over_q;
  end

  // vectoring steps drive y to zero
  for (genvar step = 0; step < CordicSteps; step++) begin : g_step
    localparam cord_t Angle = cord_t'(StepAngle[step]);
    logic toward;

    assign toward = !cord_y_q[step][CordW-1];

    always_ff @(posedge clk_i) begin
      if (toward) begin
        cord_x_q[step+1] <= cord_x_q[step] - (cord_y_q[step] >>> StepShift[step]);
        cord_y_q[step+1] <= cord_y_q[step] - (cord_x_q[step] >>> StepShift[step]);
        cord_z_q[step+1] <= cord_z_q[step] + Angle;
      end else begin
        cord_x_q[step+1] <= cord_x_q[step] + (cord_y_q[step] >>> StepShift[step]);
        cord_y_q[step+1] <= cord_y_q[step] + (cord_x_q[step] >>> StepShift[step]);
        cord_z_q[step+1] <= cord_z_q[step] - Angle;
      end
      mant_q[step+1]  <= mant_q[step];
      exp_q[step+1]   <= exp_q[step];
      under_q[step+1] <= under_q[step];
      over_q[step+1]  <= over_q[step];
    end
  end

  // log2 fraction is 2z, clamped to [0,1) because z can end just below zero
  cord_t angle;
  cord_t angle_rounded;
  logic [Log2FracW-1:0] fraction;
  sub_bin_t guess;
  klt_mant_t edge_low;
  klt_mant_t edge_high;

  assign angle = cord_z_q[CordicSteps];
  assign angle_rounded = angle + cord_t'(1 << (FracShift - 1));

  always_comb begin
    if (angle[CordW-1]) begin
      fraction = '0;
      guess = '0;
    end else if (angle[CordW-2:AngleFracW-1] != '0) begin
      fraction = '1;
      guess = sub_bin_t'(TopSubBin);
    end else begin
      fraction = (angle_rounded[CordW-2:AngleFracW-1] != '0) ? '1 :
          angle_rounded[FracShift+:Log2FracW];
      guess = angle[AngleFracW-2-:SubBinsLog2];
    end
  end

  assign edge_low  = SubBinEdge[guess];
  assign edge_high = SubBinEdge[(guess==sub_bin_t'(TopSubBin))?guess : guess+1'b1];

  // edge compare split in halves
  sub_bin_t guess_q;
  logic [Log2FracW-1:0] fraction_q;
  logic top_guess_q;
  logic low_hi_gt_q;
  logic low_hi_eq_q;
  logic low_lo_ge_q;
  logic high_hi_gt_q;
  logic high_hi_eq_q;
  logic high_lo_ge_q;
  exp_t edge_exp_q;
  logic edge_under_q;
  logic edge_over_q;

  always_ff @(posedge clk_i) begin
    guess_q <= guess;
    fraction_q <= fraction;
    top_guess_q <= (guess == sub_bin_t'(TopSubBin));
    low_hi_gt_q <= mant_q[CordicSteps][MantFracW-:HalfW] > edge_low[MantFracW-:HalfW];
    low_hi_eq_q <= mant_q[CordicSteps][MantFracW-:HalfW] == edge_low[MantFracW-:HalfW];
    low_lo_ge_q <= mant_q[CordicSteps][MantFracW-HalfW:0] >= edge_low[MantFracW-HalfW:0];
    high_hi_gt_q <= mant_q[CordicSteps][MantFracW-:HalfW] > edge_high[MantFracW-:HalfW];
    high_hi_eq_q <= mant_q[CordicSteps][MantFracW-:HalfW] == edge_high[MantFracW-:HalfW];
    high_lo_ge_q <= mant_q[CordicSteps][MantFracW-HalfW:0] >= edge_high[MantFracW-HalfW:0];
    edge_exp_q <= exp_q[CordicSteps];
    edge_under_q <= under_q[CordicSteps];
    edge_over_q <= over_q[CordicSteps];
  end

  // corrected sub-bin, bin and log2
  logic at_low_edge;
  logic at_high_edge;
  sub_bin_t sub_bin;
  klt_bin_t bin;
  klt_log2_t log2_value;
  klt_bin_t result_bin_q;
  klt_log2_t result_log2_q;

  assign at_low_edge  = low_hi_gt_q || (low_hi_eq_q && low_lo_ge_q);
  assign at_high_edge = !top_guess_q && (high_hi_gt_q || (high_hi_eq_q && high_lo_ge_q));

  always_comb begin
    if (!at_low_edge) sub_bin = guess_q - 1'b1;
    else if (at_high_edge) sub_bin = guess_q + 1'b1;
    else sub_bin = guess_q;

    if (edge_under_q) begin
      bin = klt_bin_t'(BinUnderflow);
      log2_value = '0;
    end else if (edge_over_q) begin
      bin = klt_bin_t'(BinOverflow);
      log2_value = klt_log2_t'(Octaves) << Log2FracW;
    end else begin
      bin = {edge_exp_q, sub_bin} + 1'b1;
      log2_value = {edge_exp_q, fraction_q};
    end
  end

  always_ff @(posedge clk_i) begin
    result_bin_q  <= bin;
    result_log2_q <= log2_value;
  end

  // outputs
  klt_meas_t meas_out;
  logic binned;

  assign meas_out = side_meas_q[Latency-1];
  assign binned = side_valid_q[Latency-1] && meas_out.bin_en && !meas_out.token;

  assign out_valid_o = side_valid_q[Latency-1];

  always_comb begin
    out_o = '0;
    out_o.token = meas_out.token;
    out_o.apply = meas_out.apply;
    out_o.interval = meas_out.interval;
    out_o.bin_en = meas_out.bin_en && !meas_out.token;
    out_o.stream = meas_out.stream;
    out_o.bin = binned ? result_bin_q : '0;
    out_o.log2 = binned ? result_log2_q : '0;
    out_o.latency = meas_out.latency;
    out_o.neg_en = meas_out.neg_en;
    out_o.neg_stream = meas_out.neg_stream;
    out_o.key = meas_out.key;
    out_o.ts = meas_out.ts;
    out_o.msg_idx = meas_out.msg_idx;
  end

  assign rec_valid_o = side_rec_valid_q[Latency-1];

  always_comb begin
    rec_o = side_rec_q[Latency-1];
    if (binned) rec_o.bin = result_bin_q;
  end

`ifndef SYNTHESIS
  // a binned latency is never negative
  a_bin_nonnegative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.bin_en && !in_i.token |-> !in_i.latency[LatW-1]);
  a_bin_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      binned |-> result_bin_q <= klt_bin_t'(BinOverflow));
  a_log2_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      binned |-> result_log2_q <= (klt_log2_t'(Octaves) << Log2FracW));
`endif

endmodule
