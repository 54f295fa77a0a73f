module klt_convert
  import klt_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        scan_valid_i,
    output logic                        scan_ready_o,
    input  klt_scan_res_t               scan_i,
    output logic                        res_valid_o,
    output klt_conv_res_t               res_o,
    input  logic                        host_valid_i,
    output logic                        host_ready_o,
    input  klt_conv_req_t               host_i,
    output logic                        host_rsp_valid_o,
    output klt_conv_val_t               host_rsp_o,
    input  logic                        res_rd_valid_i,
    input  logic          [       11:0] res_rd_addr_i,
    input  logic          [ResTagW-1:0] res_rd_tag_i,
    output logic                        res_rd_rvalid_o,
    output logic          [ResTagW-1:0] res_rd_rtag_o,
    output logic          [       31:0] res_rd_data_o
);

  localparam int unsigned NumPct = NumPctFmt;
  localparam int unsigned JobsPerScan = NumPct + 1;
  localparam int unsigned JobIdxW = $clog2(JobsPerScan);
  localparam int unsigned FlightDepth = 4;

  // divider widths
  localparam int unsigned QuotW = 24;
  localparam int unsigned RemW = CountW + 1;
  localparam int unsigned DividendW = 64;

  // rotation widths and schedule
  localparam int unsigned FracW = 22;
  localparam int unsigned XyW = FracW + 3;
  localparam int unsigned ZW = FracW + 2;
  localparam int unsigned NumRot = 18;
  localparam int unsigned IntW = 6;
  localparam int unsigned MaxOctave = 30;

  // shift index i of each rotation, with 4 and 13 repeated for convergence
  localparam int unsigned RotShift[NumRot] = '{
      1,
      2,
      3,
      4,
      4,
      5,
      6,
      7,
      8,
      9,
      10,
      11,
      12,
      13,
      13,
      14,
      15,
      16
  };

  // atanh_b(2^-i) = log2((1 + 2^-i) / (1 - 2^-i)) / 2, in units of 2^-22
  localparam logic [ZW-1:0] RotAngle[NumRot] = '{
      24'd3323907,
      24'd1545529,
      24'd760365,
      24'd378687,
      24'd378687,
      24'd189159,
      24'd94556,
      24'd47275,
      24'd23637,
      24'd11819,
      24'd5909,
      24'd2955,
      24'd1477,
      24'd739,
      24'd739,
      24'd369,
      24'd185,
      24'd92
  };

  // product of 1 / sqrt(1 - 2^-2i) over the schedule, in units of 2^-22
  localparam logic [XyW-1:0] RotGain = 25'd5064610;


  typedef struct packed {
    logic host;
    logic [JobIdxW-1:0] idx;
    logic gmean;
    logic empty;
    klt_bin_t bin;
    klt_rank_t rank;
    logic [CountW-1:0] below;
    logic [CountW-1:0] divisor;
    logic [DividendW-1:0] log2_sum;
  } raw_job_t;

  // what a job carries past the divider
  typedef struct packed {
    logic host;
    logic [JobIdxW-1:0] idx;
    logic gmean;
    logic empty;
    logic underflow;
    logic overflow;
    logic frac_one;
    logic frac_zero;
    klt_bin_t bin;
  } tag_t;

  // a scan result in hand is issued as four jobs
  logic scan_busy_q;
  klt_scan_res_t scan_q;
  logic [JobIdxW-1:0] scan_idx_q;
  logic flight_ready;
  logic flight_valid;
  klt_scan_res_t flight_head;
  logic flight_pop;
  logic scan_take;
  logic grant_scan;
  logic grant_host;
  logic host_first_q;

  assign scan_ready_o = !scan_busy_q && flight_ready;
  assign scan_take = scan_valid_i && scan_ready_o;

  klt_fifo #(
      .Width($bits(klt_scan_res_t)),
      .Depth(FlightDepth)
  ) u_flight (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(scan_take),
      .push_ready_o(flight_ready),
      .push_data_i (scan_i),
      .pop_valid_o (flight_valid),
      .pop_ready_i (flight_pop),
      .pop_data_o  (flight_head),
      .count_o     ()
  );

  // the two requesters alternate when both wait
  always_comb begin
    grant_scan = 1'b0;
    grant_host = 1'b0;
    if (scan_busy_q && host_valid_i) begin
      grant_host = host_first_q;
      grant_scan = !host_first_q;
    end else begin
      grant_scan = scan_busy_q;
      grant_host = host_valid_i;
    end
  end

  assign host_ready_o = grant_host;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_busy_q  <= 1'b0;
      scan_idx_q   <= '0;
      host_first_q <= 1'b0;
    end else begin
      if (scan_take) begin
        scan_busy_q <= 1'b1;
        scan_idx_q  <= '0;
      end else if (grant_scan) begin
        scan_idx_q <= scan_idx_q + 1'b1;
        if (scan_idx_q == JobIdxW'(JobsPerScan - 1)) scan_busy_q <= 1'b0;
      end
      if (scan_busy_q && host_valid_i) host_first_q <= !host_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_take) scan_q <= scan_i;
  end

  // stage 1, the granted job
  logic job_valid_q;
  raw_job_t job_q;
  raw_job_t job_next;

  always_comb begin
    klt_pct_res_t pct;
    job_next = '0;
    pct = scan_q.pct[0];
    for (int p = 1; p < NumPct; p++) begin
      if (32'(scan_idx_q) == p + 1) pct = scan_q.pct[p];
    end
    if (grant_host) begin
      job_next.host = 1'b1;
      job_next.idx = '0;
      job_next.empty = host_i.empty;
      job_next.bin = host_i.bin;
      job_next.rank = host_i.rank;
      job_next.below = host_i.below;
      job_next.divisor = host_i.bin_count;
    end else begin
      job_next.idx   = scan_idx_q;
      job_next.empty = (scan_q.stats.count == '0);
      if (scan_idx_q == '0) begin
        job_next.gmean = 1'b1;
        job_next.divisor = scan_q.stats.count;
        job_next.log2_sum = scan_q.stats.sum_log2;
      end else begin
        job_next.bin = pct.bin;
        job_next.rank = pct.rank;
        job_next.below = pct.below;
        job_next.divisor = pct.bin_count;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_valid_q <= 1'b0;
    else job_valid_q <= grant_host || grant_scan;
  end

  always_ff @(posedge clk_i) begin
    job_q <= job_next;
  end

  // stage 2, distance of the rank into the bin and range of the mean
  logic prep_valid_q;
  raw_job_t prep_q;
  logic signed [CountW:0] prep_whole_q;
  logic prep_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prep_valid_q <= 1'b0;
    else prep_valid_q <= job_valid_q;
  end

  always_ff @(posedge clk_i) begin
    prep_q <= job_q;
    prep_whole_q <= $signed({1'b0, job_q.rank[RankW-1:QFracW]}) - $signed({1'b0, job_q.below});
    prep_sat_q <= (job_q.log2_sum[DividendW-1:CountW+QuotW] != '0) ||
        (job_q.log2_sum[CountW+QuotW-1:QuotW] >= job_q.divisor);
  end

  // stage 3, special cases and divider operands
  logic div_in_valid;
  tag_t div_in_tag;
  logic [DividendW-1:0] div_in_dividend;
  logic [CountW-1:0] div_in_divisor;

  always_comb begin
    logic frac_nz;
    logic nonpositive;
    frac_nz = (prep_q.rank[QFracW-1:0] != '0);
    nonpositive = prep_whole_q[CountW] || (prep_whole_q == '0 && !frac_nz);
    div_in_valid = prep_valid_q;
    div_in_tag = '0;
    div_in_tag.host = prep_q.host;
    div_in_tag.idx = prep_q.idx;
    div_in_tag.gmean = prep_q.gmean;
    div_in_tag.empty = prep_q.empty;
    div_in_tag.bin = prep_q.bin;
    div_in_dividend = '0;
    div_in_divisor = prep_q.divisor;
    if (prep_q.gmean) begin
      div_in_tag.overflow = prep_sat_q;
      div_in_dividend = prep_q.log2_sum;
    end else begin
      div_in_tag.underflow = (prep_q.bin == klt_bin_t'(BinUnderflow));
      div_in_tag.overflow = (prep_q.bin >= klt_bin_t'(BinOverflow));
      div_in_tag.frac_zero = nonpositive || (prep_q.divisor == '0);
      div_in_tag.frac_one = !div_in_tag.frac_zero &&
          (prep_whole_q >= $signed({1'b0, prep_q.divisor}));
      div_in_dividend = {
        {(DividendW - CountW - QuotW) {1'b0}}, prep_whole_q[CountW-1:0], prep_q.rank[QFracW-1:0]
      };
    end
    // keep the divider inside its range where the result is not used
    if (div_in_tag.empty || div_in_tag.overflow || div_in_tag.frac_zero || div_in_tag.frac_one) begin
      div_in_dividend = '0;
      div_in_divisor  = CountW'(1);
    end
  end

  // A remainder lies in [-divisor, divisor), so a divider stage adds modulo 2^RemW and drops the
  // bit shifted out. Its carries come from a parallel prefix, because the sign of each remainder
  // decides the next stage and a ripple through all its bits does not fit in the cycle.
  function automatic logic [RemW-1:0] div_step(logic [RemW-1:0] shifted, logic [CountW-1:0] divisor,
                                               logic subtract);
    logic [RemW-1:0] operand;
    logic [RemW-1:0] propagate;
    logic [RemW-1:0] group_generate;
    logic [RemW-1:0] group_propagate;
    operand = {1'b0, divisor} ^ {RemW{subtract}};
    propagate = shifted ^ operand;
    group_generate = shifted & operand;
    group_propagate = propagate;
    group_generate[0] = group_generate[0] | (propagate[0] & subtract);
    for (int span = 1; span < RemW; span = 2 * span) begin
      for (int i = RemW - 1; i >= span; i--) begin
        group_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-span]);
        group_propagate[i] = group_propagate[i] & group_propagate[i-span];
      end
    end
    return propagate ^ {group_generate[RemW-2:0], subtract};
  endfunction

  // linear vectoring divider, one quotient bit per stage
  logic [QuotW:0] div_valid_q;
  tag_t [QuotW:0] div_tag_q;
  logic signed [RemW-1:0] div_rem_q[QuotW+1];
  logic [QuotW:0][QuotW-1:0] div_low_q;
  logic [QuotW:0][CountW-1:0] div_divisor_q;
  logic [QuotW:0][QuotW-1:0] div_digits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) div_valid_q <= '0;
    else div_valid_q <= {div_valid_q[QuotW-1:0], div_in_valid};
  end

  always_ff @(posedge clk_i) begin
    div_tag_q[0] <= div_in_tag;
    div_rem_q[0] <= $signed(RemW'(div_in_dividend[DividendW-1:QuotW]));
    div_low_q[0] <= div_in_dividend[QuotW-1:0];
    div_divisor_q[0] <= div_in_divisor;
    div_digits_q[0] <= '0;
    for (int k = 1; k <= QuotW; k++) begin
      logic subtract;
      subtract = !div_rem_q[k-1][RemW-1];
      div_rem_q[k] <= $signed(
          div_step(
              {div_rem_q[k-1][RemW-2:0], div_low_q[k-1][QuotW-1]}, div_divisor_q[k-1], subtract
          )
      );
      div_low_q[k] <= {div_low_q[k-1][QuotW-2:0], 1'b0};
      div_digits_q[k] <= {div_digits_q[k-1][QuotW-2:0], subtract};
      div_tag_q[k] <= div_tag_q[k-1];
      div_divisor_q[k] <= div_divisor_q[k-1];
    end
  end

  // quotient from the signed digits, with one step back for a negative remainder
  logic [QuotW-1:0] quotient;
  assign quotient = {div_digits_q[QuotW][QuotW-2:0], 1'b1} - QuotW'(div_rem_q[QuotW][RemW-1]);

  // log2 value split into octave and fraction
  logic exp_valid_q;
  tag_t exp_tag_q;
  logic [IntW-1:0] exp_octave_q;
  logic [FracW-1:0] exp_frac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) exp_valid_q <= 1'b0;
    else exp_valid_q <= div_valid_q[QuotW];
  end

  always_ff @(posedge clk_i) begin
    tag_t tag;
    logic [BinW-1:0] steps;
    logic [QuotW-1:0] fraction;
    tag = div_tag_q[QuotW];
    if (tag.gmean) begin
      // quotient carries the 18 fraction bits of the summed log2 values
      exp_octave_q <= quotient[QuotW-1:Log2FracW];
      exp_frac_q   <= {quotient[Log2FracW-1:0], (FracW - Log2FracW)'(0)};
      if (quotient[QuotW-1:Log2FracW] >= IntW'(MaxOctave)) tag.overflow = 1'b1;
    end else begin
      // 32 log2 = (bin - 1) + fraction of the bin, or the bin's upper edge
      steps = tag.frac_one ? tag.bin : tag.bin - 1'b1;
      fraction = (tag.frac_one || tag.frac_zero) ? '0 : quotient;
      exp_octave_q <= IntW'(steps[BinW-1:SubBinsLog2]);
      exp_frac_q   <= {steps[SubBinsLog2-1:0], fraction[QuotW-1:QuotW-(FracW-SubBinsLog2)]};
      if (steps[BinW-1:SubBinsLog2] >= (BinW - SubBinsLog2)'(MaxOctave)) tag.overflow = 1'b1;
    end
    exp_tag_q <= tag;
  end

  // binary hyperbolic rotation from x = gain, y = 0 towards 2^fraction
  logic [NumRot:0] rot_valid_q;
  tag_t [NumRot:0] rot_tag_q;
  logic [NumRot:0][IntW-1:0] rot_octave_q;
  logic signed [XyW-1:0] rot_x_q[NumRot+1];
  logic signed [XyW-1:0] rot_y_q[NumRot+1];
  logic signed [ZW-1:0] rot_z_q[NumRot+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rot_valid_q <= '0;
    else rot_valid_q <= {rot_valid_q[NumRot-1:0], exp_valid_q};
  end

  always_ff @(posedge clk_i) begin
    rot_tag_q[0] <= exp_tag_q;
    rot_octave_q[0] <= exp_octave_q;
    rot_x_q[0] <= RotGain;
    rot_y_q[0] <= '0;
    rot_z_q[0] <= $signed(ZW'(exp_frac_q));
    for (int k = 1; k <= NumRot; k++) begin
      logic negative;
      negative = rot_z_q[k-1][ZW-1];
      if (negative) begin
        rot_x_q[k] <= rot_x_q[k-1] - (rot_y_q[k-1] >>> RotShift[k-1]);
        rot_y_q[k] <= rot_y_q[k-1] - (rot_x_q[k-1] >>> RotShift[k-1]);
        rot_z_q[k] <= rot_z_q[k-1] + RotAngle[k-1];
      end else begin
        rot_x_q[k] <= rot_x_q[k-1] + (rot_y_q[k-1] >>> RotShift[k-1]);
        rot_y_q[k] <= rot_y_q[k-1] + (rot_x_q[k-1] >>> RotShift[k-1]);
        rot_z_q[k] <= rot_z_q[k-1] - RotAngle[k-1];
      end
      rot_tag_q[k] <= rot_tag_q[k-1];
      rot_octave_q[k] <= rot_octave_q[k-1];
    end
  end

  // x + y is 2^fraction
  logic sum_valid_q;
  tag_t sum_tag_q;
  logic [IntW-1:0] sum_octave_q;
  logic [XyW-1:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sum_valid_q <= 1'b0;
    else sum_valid_q <= rot_valid_q[NumRot];
  end

  always_ff @(posedge clk_i) begin
    sum_tag_q <= rot_tag_q[NumRot];
    sum_octave_q <= rot_octave_q[NumRot];
    sum_q <= rot_x_q[NumRot] + rot_y_q[NumRot];
  end

  // shift by the octave into 30.16 ns and apply the flags
  logic out_valid_q;
  tag_t out_tag_q;
  klt_conv_val_t out_val_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_q <= 1'b0;
    else out_valid_q <= sum_valid_q;
  end

  always_ff @(posedge clk_i) begin
    logic [ValueW+FracW-TimeFracW:0] wide;
    klt_conv_val_t val;
    wide = (ValueW + FracW - TimeFracW + 1)'(sum_q) << sum_octave_q;
    val = '0;
    val.value = wide[ValueW+FracW-TimeFracW-1:FracW-TimeFracW];
    // 2^fraction can round up to 2.0, which just passes 2^30 in the top octave
    if (wide[ValueW+FracW-TimeFracW]) val.value = '1;
    if (sum_tag_q.empty) begin
      val = '0;
      val.empty = 1'b1;
    end else if (sum_tag_q.underflow) begin
      val = '0;
      val.underflow = 1'b1;
    end else if (sum_tag_q.overflow) begin
      val.value = '1;
      val.overflow = 1'b1;
    end
    out_val_q <= val;
    out_tag_q <= sum_tag_q;
  end

  // collect the four values of a scan result
  klt_conv_val_t gmean_q;
  klt_conv_val_t [NumPct-2:0] pct_q;
  logic out_scan;
  logic out_last;

  assign out_scan   = out_valid_q && !out_tag_q.host;
  assign out_last   = out_scan && out_tag_q.idx == JobIdxW'(JobsPerScan - 1);
  assign flight_pop = out_last;

  always_ff @(posedge clk_i) begin
    if (out_scan) begin
      if (out_tag_q.idx == '0) gmean_q <= out_val_q;
      else pct_q[out_tag_q.idx-1'b1] <= out_val_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o <= 1'b0;
      res_o <= '0;
      host_rsp_valid_o <= 1'b0;
      host_rsp_o <= '0;
    end else begin
      res_valid_o <= out_last;
      if (out_last) begin
        res_o.scan <= flight_head;
        res_o.gmean <= gmean_q;
        res_o.pct_value[NumPct-2:0] <= pct_q[NumPct-2:0];
        res_o.pct_value[NumPct-1] <= out_val_q;
      end
      host_rsp_valid_o <= out_valid_q && out_tag_q.host;
      if (out_valid_q && out_tag_q.host) host_rsp_o <= out_val_q;
    end
  end

  // results ram, read by the host
  klt_convert_results #(
      .Cfg(Cfg)
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .res_valid_i(res_valid_o),
      .res_i      (res_o),
      .rd_valid_i (res_rd_valid_i),
      .rd_addr_i  (res_rd_addr_i),
      .rd_tag_i   (res_rd_tag_i),
      .rd_rvalid_o(res_rd_rvalid_o),
      .rd_rtag_o  (res_rd_rtag_o),
      .rd_data_o  (res_rd_data_o)
  );

`ifndef SYNTHESIS
  // handshakes and ordering
  a_scan_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_valid_i && !scan_ready_o |=> scan_valid_i);
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_scan && grant_host));
  a_flight_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_last |-> flight_valid);
  a_divider_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      div_valid_q[QuotW] |-> div_digits_q[QuotW][QuotW-1]);
  a_rotation_converged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rot_valid_q[NumRot] |-> rot_z_q[NumRot] < 256 && rot_z_q[NumRot] > -256);
`endif

endmodule
