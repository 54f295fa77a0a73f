module klt_hist_stats
  import klt_pkg::*;
  import klt_hist_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  klt_hist_op_t               op_i,
    output logic         [ CountW-1:0] count_o,
    output logic                       live_valid_o,
    output klt_stats_t                 live_o,
    input  logic                       scan_copy_i,
    input  logic         [StreamW-1:0] scan_stream_i,
    output klt_stats_t                 scan_stats_o,
    input  logic                       scan_clear_i
);

  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned SliceW = 32;
  localparam int unsigned LatHighW = StoredTimeW - SliceW;
  localparam int unsigned StreamIdxW = (NumStreams > 1) ? $clog2(NumStreams) : 1;

  typedef logic [SliceW-1:0] slice_t;
  typedef logic [StreamIdxW-1:0] stream_idx_t;

  // statistics per copy and stream, sums in 32-bit slices
  logic [CountW-1:0] count_q[2][NumStreams];
  logic [CountW-1:0] neg_count_q[2][NumStreams];
  klt_stime_t min_q[2][NumStreams];
  klt_stime_t max_q[2][NumStreams];
  slice_t sum_lat0_q[2][NumStreams];
  slice_t sum_lat1_q[2][NumStreams];
  slice_t sum_lat2_q[2][NumStreams];
  slice_t sum_log0_q[2][NumStreams];
  slice_t sum_log1_q[2][NumStreams];

  // pipeline registers of the read-modify-write stages
  logic b_upd_q;
  logic b_neg_q;
  logic b_copy_q;
  logic [StreamW-1:0] b_stream_q;
  logic [StreamW-1:0] b_neg_stream_q;
  klt_stime_t b_latency_q;
  klt_log2_t b_log2_q;
  logic b_forward_q;
  logic b_forward_neg_q;
  logic [CountW-1:0] b_count_q;
  logic [CountW-1:0] b_neg_count_q;
  klt_stime_t b_min_q;
  klt_stime_t b_max_q;
  slice_t b_lat0_q;
  slice_t b_log0_q;
  logic [CountW-1:0] w_count_q;
  logic [CountW-1:0] w_neg_count_q;
  klt_stime_t w_min_q;
  klt_stime_t w_max_q;
  slice_t w_lat0_q;
  slice_t w_log0_q;
  logic c_upd_q;
  logic c_copy_q;
  logic [StreamW-1:0] c_stream_q;
  logic c_lat_carry_q;
  logic c_log_carry_q;
  logic [LatHighW-1:0] c_lat_high_q;
  logic c_forward_q;
  slice_t c_lat1_q;
  slice_t c_log1_q;
  slice_t w_lat1_q;
  slice_t w_log1_q;
  logic d_upd_q;
  logic d_copy_q;
  logic [StreamW-1:0] d_stream_q;
  logic d_carry_q;
  logic d_forward_q;
  slice_t d_lat2_q;
  slice_t w_lat2_q;

  // every slice is read one stage ahead of its update, and the write of the slot just
  // ahead is forwarded, so the update stage sees no wide read mux
  logic same_b;
  logic same_b_neg;

  assign same_b = b_upd_q && op_i.upd && (b_copy_q == op_i.copy) && (b_stream_q == op_i.stream);
  assign same_b_neg = b_neg_q && op_i.neg && (b_copy_q == op_i.copy)
      && (b_neg_stream_q == op_i.neg_stream);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_upd_q <= 1'b0;
      b_neg_q <= 1'b0;
    end else begin
      b_upd_q <= op_i.upd;
      b_neg_q <= op_i.neg;
    end
  end

  always_ff @(posedge clk_i) begin
    b_copy_q <= op_i.copy;
    b_stream_q <= op_i.stream;
    b_neg_stream_q <= op_i.neg_stream;
    b_latency_q <= op_i.latency;
    b_log2_q <= op_i.log2;
    b_forward_q <= same_b;
    b_forward_neg_q <= same_b_neg;
    b_count_q <= count_q[op_i.copy][stream_idx_t'(op_i.stream)];
    b_neg_count_q <= neg_count_q[op_i.copy][stream_idx_t'(op_i.neg_stream)];
    b_min_q <= min_q[op_i.copy][stream_idx_t'(op_i.stream)];
    b_max_q <= max_q[op_i.copy][stream_idx_t'(op_i.stream)];
    b_lat0_q <= sum_lat0_q[op_i.copy][stream_idx_t'(op_i.stream)];
    b_log0_q <= sum_log0_q[op_i.copy][stream_idx_t'(op_i.stream)];
  end

  // stage b: counts, extremes, low slices
  logic [CountW-1:0] count_now;
  logic [CountW-1:0] neg_now;
  klt_stime_t min_now;
  klt_stime_t max_now;
  slice_t lat0_now;
  slice_t log0_now;
  logic [CountW-1:0] count_new;
  logic [CountW-1:0] neg_new;
  klt_stime_t min_new;
  klt_stime_t max_new;
  logic [SliceW:0] lat0_sum;
  logic [SliceW:0] log0_sum;
  logic min_hi_lt;
  logic min_hi_eq;
  logic min_lo_lt;
  logic max_hi_gt;
  logic max_hi_eq;
  logic max_lo_gt;

  assign count_now = b_forward_q ? w_count_q : b_count_q;
  assign neg_now   = b_forward_neg_q ? w_neg_count_q : b_neg_count_q;
  assign min_now   = b_forward_q ? w_min_q : b_min_q;
  assign max_now   = b_forward_q ? w_max_q : b_max_q;
  assign lat0_now  = b_forward_q ? w_lat0_q : b_lat0_q;
  assign log0_now  = b_forward_q ? w_log0_q : b_log0_q;

  // 56-bit compares as two halves side by side
  assign min_hi_lt = b_latency_q[StoredTimeW-1:SliceW] < min_now[StoredTimeW-1:SliceW];
  assign min_hi_eq = b_latency_q[StoredTimeW-1:SliceW] == min_now[StoredTimeW-1:SliceW];
  assign min_lo_lt = b_latency_q[SliceW-1:0] < min_now[SliceW-1:0];
  assign max_hi_gt = b_latency_q[StoredTimeW-1:SliceW] > max_now[StoredTimeW-1:SliceW];
  assign max_hi_eq = b_latency_q[StoredTimeW-1:SliceW] == max_now[StoredTimeW-1:SliceW];
  assign max_lo_gt = b_latency_q[SliceW-1:0] > max_now[SliceW-1:0];

  assign count_new = (count_now == '1) ? count_now : count_now + 1'b1;
  assign neg_new   = (neg_now == '1) ? neg_now : neg_now + 1'b1;
  assign min_new   = (min_hi_lt || (min_hi_eq && min_lo_lt)) ? b_latency_q : min_now;
  assign max_new   = (max_hi_gt || (max_hi_eq && max_lo_gt)) ? b_latency_q : max_now;
  assign lat0_sum  = {1'b0, lat0_now} + {1'b0, b_latency_q[SliceW-1:0]};
  assign log0_sum  = {1'b0, log0_now} + (SliceW + 1)'(b_log2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_upd_q <= 1'b0;
      count_o <= '0;
    end else begin
      c_upd_q <= b_upd_q;
      count_o <= count_new;
    end
  end

  // read ahead for stage c
  logic same_c;

  assign same_c = c_upd_q && b_upd_q && (c_copy_q == b_copy_q) && (c_stream_q == b_stream_q);

  always_ff @(posedge clk_i) begin
    w_count_q <= count_new;
    w_neg_count_q <= neg_new;
    w_min_q <= min_new;
    w_max_q <= max_new;
    w_lat0_q <= lat0_sum[SliceW-1:0];
    w_log0_q <= log0_sum[SliceW-1:0];
    c_copy_q <= b_copy_q;
    c_stream_q <= b_stream_q;
    c_lat_carry_q <= lat0_sum[SliceW];
    c_log_carry_q <= log0_sum[SliceW];
    c_lat_high_q <= b_latency_q[StoredTimeW-1:SliceW];
    c_forward_q <= same_c;
    c_lat1_q <= sum_lat1_q[b_copy_q][stream_idx_t'(b_stream_q)];
    c_log1_q <= sum_log1_q[b_copy_q][stream_idx_t'(b_stream_q)];
  end

  // stage c: middle slices
  logic [SliceW:0] lat1_sum;
  logic [SliceW:0] log1_sum;

  assign lat1_sum = {1'b0, c_forward_q ? w_lat1_q : c_lat1_q} + (SliceW + 1)'(c_lat_high_q)
      + (SliceW + 1)'(c_lat_carry_q);
  assign log1_sum = {1'b0, c_forward_q ? w_log1_q : c_log1_q} + (SliceW + 1)'(c_log_carry_q);

  logic same_d;

  assign same_d = d_upd_q && c_upd_q && (d_copy_q == c_copy_q) && (d_stream_q == c_stream_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) d_upd_q <= 1'b0;
    else d_upd_q <= c_upd_q;
  end

  always_ff @(posedge clk_i) begin
    w_lat1_q <= lat1_sum[SliceW-1:0];
    w_log1_q <= log1_sum[SliceW-1:0];
    d_copy_q <= c_copy_q;
    d_stream_q <= c_stream_q;
    d_carry_q <= lat1_sum[SliceW];
    d_forward_q <= same_d;
    d_lat2_q <= sum_lat2_q[c_copy_q][stream_idx_t'(c_stream_q)];
  end

  // stage d: top slice
  slice_t lat2_new;

  assign lat2_new = (d_forward_q ? w_lat2_q : d_lat2_q) + slice_t'(d_carry_q);

  always_ff @(posedge clk_i) begin
    w_lat2_q <= lat2_new;
  end

  // storage: the scan clears only the finished copy, updates only touch the current one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int copy = 0; copy < 2; copy++) begin
        for (int stream = 0; stream < NumStreams; stream++) begin
          count_q[copy][stream] <= '0;
          neg_count_q[copy][stream] <= '0;
          min_q[copy][stream] <= '1;
          max_q[copy][stream] <= '0;
          sum_lat0_q[copy][stream] <= '0;
          sum_lat1_q[copy][stream] <= '0;
          sum_lat2_q[copy][stream] <= '0;
          sum_log0_q[copy][stream] <= '0;
          sum_log1_q[copy][stream] <= '0;
        end
      end
    end else begin
      if (b_upd_q) begin
        count_q[b_copy_q][stream_idx_t'(b_stream_q)] <= count_new;
        min_q[b_copy_q][stream_idx_t'(b_stream_q)] <= min_new;
        max_q[b_copy_q][stream_idx_t'(b_stream_q)] <= max_new;
        sum_lat0_q[b_copy_q][stream_idx_t'(b_stream_q)] <= lat0_sum[SliceW-1:0];
        sum_log0_q[b_copy_q][stream_idx_t'(b_stream_q)] <= log0_sum[SliceW-1:0];
      end
      if (b_neg_q) neg_count_q[b_copy_q][stream_idx_t'(b_neg_stream_q)] <= neg_new;
      if (c_upd_q) begin
        sum_lat1_q[c_copy_q][stream_idx_t'(c_stream_q)] <= lat1_sum[SliceW-1:0];
        sum_log1_q[c_copy_q][stream_idx_t'(c_stream_q)] <= log1_sum[SliceW-1:0];
      end
      if (d_upd_q) sum_lat2_q[d_copy_q][stream_idx_t'(d_stream_q)] <= lat2_new;
      if (scan_clear_i) begin
        count_q[scan_copy_i][stream_idx_t'(scan_stream_i)] <= '0;
        neg_count_q[scan_copy_i][stream_idx_t'(scan_stream_i)] <= '0;
        min_q[scan_copy_i][stream_idx_t'(scan_stream_i)] <= '1;
        max_q[scan_copy_i][stream_idx_t'(scan_stream_i)] <= '0;
        sum_lat0_q[scan_copy_i][stream_idx_t'(scan_stream_i)] <= '0;
        sum_lat1_q[scan_copy_i][stream_idx_t'(scan_stream_i)] <= '0;
        sum_lat2_q[scan_copy_i][stream_idx_t'(scan_stream_i)] <= '0;
        sum_log0_q[scan_copy_i][stream_idx_t'(scan_stream_i)] <= '0;
        sum_log1_q[scan_copy_i][stream_idx_t'(scan_stream_i)] <= '0;
      end
    end
  end

  // live read: each slice is taken one stage after its own update
  logic [3:0] live_q;
  logic live_copy_q[4];
  logic [StreamW-1:0] live_stream_q[4];
  klt_stats_t live_acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      live_valid_o <= 1'b0;
    end else begin
      live_q <= {live_q[2:0], op_i.live};
      live_valid_o <= live_q[3];
    end
  end

  always_ff @(posedge clk_i) begin
    live_copy_q[0]   <= op_i.copy;
    live_stream_q[0] <= op_i.live_stream;
    for (int stage = 1; stage < 4; stage++) begin
      live_copy_q[stage]   <= live_copy_q[stage-1];
      live_stream_q[stage] <= live_stream_q[stage-1];
    end
    if (live_q[1]) begin
      live_acc_q.count <= count_q[live_copy_q[1]][stream_idx_t'(live_stream_q[1])];
      live_acc_q.neg_count <= neg_count_q[live_copy_q[1]][stream_idx_t'(live_stream_q[1])];
      live_acc_q.min_lat <= min_q[live_copy_q[1]][stream_idx_t'(live_stream_q[1])];
      live_acc_q.max_lat <= max_q[live_copy_q[1]][stream_idx_t'(live_stream_q[1])];
      live_acc_q.sum_lat[SliceW-1:0] <= sum_lat0_q[live_copy_q[1]][stream_idx_t'(live_stream_q[1])];
      live_acc_q.sum_log2[SliceW-1:0] <= sum_log0_q[live_copy_q[1]][stream_idx_t'(live_stream_q[1])];
    end
    if (live_q[2]) begin
      live_acc_q.sum_lat[2*SliceW-1:SliceW]  <= sum_lat1_q[live_copy_q[2]][stream_idx_t'(live_stream_q[2])];
      live_acc_q.sum_log2[2*SliceW-1:SliceW] <= sum_log1_q[live_copy_q[2]][stream_idx_t'(live_stream_q[2])];
    end
    if (live_q[3]) begin
      live_acc_q.sum_lat[3*SliceW-1:2*SliceW] <= sum_lat2_q[live_copy_q[3]][stream_idx_t'(live_stream_q[3])];
    end
  end

  assign live_o = live_acc_q;

  // scan read of the finished copy
  always_comb begin
    scan_stats_o.count = count_q[scan_copy_i][stream_idx_t'(scan_stream_i)];
    scan_stats_o.neg_count = neg_count_q[scan_copy_i][stream_idx_t'(scan_stream_i)];
    scan_stats_o.min_lat = min_q[scan_copy_i][stream_idx_t'(scan_stream_i)];
    scan_stats_o.max_lat = max_q[scan_copy_i][stream_idx_t'(scan_stream_i)];
    scan_stats_o.sum_lat = {
      sum_lat2_q[scan_copy_i][stream_idx_t'(scan_stream_i)],
      sum_lat1_q[scan_copy_i][stream_idx_t'(scan_stream_i)],
      sum_lat0_q[scan_copy_i][stream_idx_t'(scan_stream_i)]
    };
    scan_stats_o.sum_log2 = {
      sum_log1_q[scan_copy_i][stream_idx_t'(scan_stream_i)],
      sum_log0_q[scan_copy_i][stream_idx_t'(scan_stream_i)]
    };
  end

`ifndef SYNTHESIS
  // the scan never clears the copy that is being updated
  a_clear_other_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_clear_i |-> !(b_upd_q && b_copy_q == scan_copy_i) && !(c_upd_q && c_copy_q == scan_copy_i)
      && !(d_upd_q && d_copy_q == scan_copy_i));
`endif

endmodule
