module klt_hist_stats
  import klt_pkg::*;
  import klt_hist_pkg::*;
#(
    parameter  klt_cfg_t    Cfg        = KltCfgFull,
    localparam int unsigned StreamIdxW = (Cfg.NumStreams > 1) ? $clog2(Cfg.NumStreams) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_i,
    input  logic         [StreamIdxW-1:0] sweep_stream_i,
    input  klt_hist_op_t                  op_i,
    output logic         [    CountW-1:0] count_o,
    output logic                          live_valid_o,
    output klt_stats_t                    live_o,
    input  logic                          scan_copy_i,
    input  logic                          scan_read_i,
    input  logic         [   StreamW-1:0] scan_stream_i,
    output klt_stats_t                    scan_stats_o,
    input  logic                          scan_clear_i
);

  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned StatsWordW = $bits(klt_hist_stats_word_t);
  localparam int unsigned MainLatency = klt_ram_latency(NumStreams, StatsWordW);
  localparam int unsigned NegLatency = klt_ram_latency(NumStreams, CountW);

  typedef logic [StreamIdxW-1:0] index_t;
  typedef logic [CountW-1:0] count_t;

  // slot registers, one stage after the read is issued
  logic a_upd_q;
  logic a_neg_q;
  logic a_live_q;
  logic a_copy_q;
  logic [StreamW-1:0] a_stream_q;
  logic [StreamW-1:0] a_neg_stream_q;
  klt_stime_t a_latency_q;
  klt_log2_t a_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_upd_q  <= 1'b0;
      a_neg_q  <= 1'b0;
      a_live_q <= 1'b0;
    end else begin
      a_upd_q  <= op_i.upd;
      a_neg_q  <= op_i.neg;
      a_live_q <= op_i.live;
    end
  end

  always_ff @(posedge clk_i) begin
    a_copy_q <= op_i.copy;
    a_stream_q <= op_i.stream;
    a_neg_stream_q <= op_i.neg_stream;
    a_latency_q <= op_i.latency;
    a_log2_q <= op_i.log2;
  end

  // one RAM per copy for the statistics and one for the negative counts, so that the scan
  // reads and clears the finished copy while updates use the current one
  klt_hist_stats_word_t main_rdata[2];
  count_t neg_rdata[2];
  logic w_valid_q;
  logic w_copy_q;
  logic [StreamW-1:0] w_stream_q;
  klt_hist_stats_word_t w_word_q;
  logic nw_valid_q;
  logic nw_copy_q;
  logic [StreamW-1:0] nw_stream_q;
  count_t nw_count_q;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic main_we;
    logic main_re;
    index_t main_waddr;
    index_t main_raddr;
    klt_hist_stats_word_t main_wdata;
    klt_hist_stats_word_t main_ram_rdata;
    logic neg_we;
    logic neg_re;
    index_t neg_waddr;
    index_t neg_raddr;
    count_t neg_wdata;
    count_t neg_ram_rdata;
    logic upd_we;
    logic neg_upd_we;
    logic clear_we;

    assign upd_we = w_valid_q && (w_copy_q == 1'(copy));
    assign neg_upd_we = nw_valid_q && (nw_copy_q == 1'(copy));
    assign clear_we = scan_clear_i && (scan_copy_i == 1'(copy));

    // write priority: init sweep, update, scan clear
    assign main_we = init_i || upd_we || clear_we;
    assign main_waddr = init_i ? sweep_stream_i :
        (upd_we ? index_t'(w_stream_q) : index_t'(scan_stream_i));
    assign main_wdata = (!init_i && upd_we) ? w_word_q : StatsCleared;
    assign main_re = ((op_i.upd || op_i.live) && (op_i.copy == 1'(copy)))
        || (scan_read_i && (scan_copy_i == 1'(copy)));
    assign main_raddr = (op_i.copy == 1'(copy)) ? index_t'(op_i.stream) : index_t'(scan_stream_i);

    assign neg_we = init_i || neg_upd_we || clear_we;
    assign neg_waddr = init_i ? sweep_stream_i :
        (neg_upd_we ? index_t'(nw_stream_q) : index_t'(scan_stream_i));
    assign neg_wdata = (!init_i && neg_upd_we) ? nw_count_q : '0;
    assign neg_re = ((op_i.neg || op_i.live) && (op_i.copy == 1'(copy)))
        || (scan_read_i && (scan_copy_i == 1'(copy)));
    assign neg_raddr = (op_i.copy == 1'(copy)) ? index_t'(op_i.neg_stream) :
        index_t'(scan_stream_i);

    klt_ram_1r1w #(
        .Depth(NumStreams),
        .Width(StatsWordW)
    ) u_main_ram (
        .clk_i  (clk_i),
        .we_i   (main_we),
        .waddr_i(main_waddr),
        .wdata_i(main_wdata),
        .re_i   (main_re),
        .raddr_i(main_raddr),
        .rdata_o(main_ram_rdata)
    );

    klt_ram_1r1w #(
        .Depth(NumStreams),
        .Width(CountW)
    ) u_neg_ram (
        .clk_i  (clk_i),
        .we_i   (neg_we),
        .waddr_i(neg_waddr),
        .wdata_i(neg_wdata),
        .re_i   (neg_re),
        .raddr_i(neg_raddr),
        .rdata_o(neg_ram_rdata)
    );

    // a one-cycle RAM gets a register so that every read returns two cycles after issue
    if (MainLatency == 1) begin : g_main_pad
      always_ff @(posedge clk_i) main_rdata[copy] <= main_ram_rdata;
    end else begin : g_main_direct
      assign main_rdata[copy] = main_ram_rdata;
    end

    if (NegLatency == 1) begin : g_neg_pad
      always_ff @(posedge clk_i) neg_rdata[copy] <= neg_ram_rdata;
    end else begin : g_neg_direct
      assign neg_rdata[copy] = neg_ram_rdata;
    end

`ifndef SYNTHESIS
    a_clear_not_updated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clear_we |-> !upd_we && !neg_upd_we && !init_i);
`endif
  end

  // forwarding: a read misses the writes of the three slots ahead of it. The match is found
  // one stage early, and the two older entries are merged then, so the update stage picks
  // from three registered words.
  logic b_upd_q;
  logic b_neg_q;
  logic b_live_q;
  logic b_copy_q;
  logic [StreamW-1:0] b_stream_q;
  logic [StreamW-1:0] b_neg_stream_q;
  klt_stime_t b_latency_q;
  klt_log2_t b_log2_q;
  logic x_valid_q;
  logic x_copy_q;
  logic [StreamW-1:0] x_stream_q;
  klt_hist_stats_word_t x_word_q;
  logic nx_valid_q;
  logic nx_copy_q;
  logic [StreamW-1:0] nx_stream_q;
  count_t nx_count_q;

  logic same_b;
  logic same_w;
  logic same_x;
  logic same_b_neg;
  logic same_w_neg;
  logic same_x_neg;
  logic forward_new_q;
  logic forward_old_q;
  klt_hist_stats_word_t old_word_q;
  logic forward_new_neg_q;
  logic forward_old_neg_q;
  count_t old_neg_q;

  assign same_b = b_upd_q && (b_copy_q == a_copy_q) && (b_stream_q == a_stream_q);
  assign same_w = w_valid_q && (w_copy_q == a_copy_q) && (w_stream_q == a_stream_q);
  assign same_x = x_valid_q && (x_copy_q == a_copy_q) && (x_stream_q == a_stream_q);
  assign same_b_neg = b_neg_q && (b_copy_q == a_copy_q) && (b_neg_stream_q == a_neg_stream_q);
  assign same_w_neg = nw_valid_q && (nw_copy_q == a_copy_q) && (nw_stream_q == a_neg_stream_q);
  assign same_x_neg = nx_valid_q && (nx_copy_q == a_copy_q) && (nx_stream_q == a_neg_stream_q);

  always_ff @(posedge clk_i) begin
    forward_new_q <= same_b;
    forward_old_q <= same_w || same_x;
    old_word_q <= same_w ? w_word_q : x_word_q;
    forward_new_neg_q <= same_b_neg;
    forward_old_neg_q <= same_w_neg || same_x_neg;
    old_neg_q <= same_w_neg ? nw_count_q : nx_count_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_upd_q  <= 1'b0;
      b_neg_q  <= 1'b0;
      b_live_q <= 1'b0;
    end else begin
      b_upd_q  <= a_upd_q;
      b_neg_q  <= a_neg_q;
      b_live_q <= a_live_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_copy_q <= a_copy_q;
    b_stream_q <= a_stream_q;
    b_neg_stream_q <= a_neg_stream_q;
    b_latency_q <= a_latency_q;
    b_log2_q <= a_log2_q;
  end

  // update stage
  klt_hist_stats_word_t base;
  klt_hist_stats_word_t updated;
  count_t neg_base;
  count_t neg_updated;
  logic [SliceW:0] lat0_sum;
  logic [SliceW:0] lat1_sum;
  logic [SliceW:0] log0_sum;
  logic min_hi_lt;
  logic min_hi_eq;
  logic min_lo_lt;
  logic max_hi_gt;
  logic max_hi_eq;
  logic max_lo_gt;

  assign base = forward_new_q ? w_word_q : (forward_old_q ? old_word_q : main_rdata[b_copy_q]);
  assign neg_base = forward_new_neg_q ? nw_count_q :
      (forward_old_neg_q ? old_neg_q : neg_rdata[b_copy_q]);

  // 56-bit compares as two halves side by side
  assign min_hi_lt = b_latency_q[StoredTimeW-1:SliceW] < base.min_lat[StoredTimeW-1:SliceW];
  assign min_hi_eq = b_latency_q[StoredTimeW-1:SliceW] == base.min_lat[StoredTimeW-1:SliceW];
  assign min_lo_lt = b_latency_q[SliceW-1:0] < base.min_lat[SliceW-1:0];
  assign max_hi_gt = b_latency_q[StoredTimeW-1:SliceW] > base.max_lat[StoredTimeW-1:SliceW];
  assign max_hi_eq = b_latency_q[StoredTimeW-1:SliceW] == base.max_lat[StoredTimeW-1:SliceW];
  assign max_lo_gt = b_latency_q[SliceW-1:0] > base.max_lat[SliceW-1:0];

  // each slice takes the carry left pending by the previous update, so no chain crosses slices
  assign lat0_sum = {1'b0, base.lat0} + (SliceW + 1)'(b_latency_q[SliceW-1:0]);
  assign lat1_sum = {1'b0, base.lat1} + (SliceW + 1)'(b_latency_q[StoredTimeW-1:SliceW])
      + (SliceW + 1)'(base.lat1_carry);
  assign log0_sum = {1'b0, base.log0} + (SliceW + 1)'(b_log2_q);

  always_comb begin
    updated = base;
    updated.count = (base.count == '1) ? base.count : base.count + 1'b1;
    if (min_hi_lt || (min_hi_eq && min_lo_lt)) updated.min_lat = b_latency_q;
    if (max_hi_gt || (max_hi_eq && max_lo_gt)) updated.max_lat = b_latency_q;
    updated.lat0 = lat0_sum[SliceW-1:0];
    updated.lat1_carry = lat0_sum[SliceW];
    updated.lat1 = lat1_sum[SliceW-1:0];
    updated.lat2_carry = lat1_sum[SliceW];
    updated.lat2 = base.lat2 + klt_slice_t'(base.lat2_carry);
    updated.log0 = log0_sum[SliceW-1:0];
    updated.log1_carry = log0_sum[SliceW];
    updated.log1 = base.log1 + klt_slice_t'(base.log1_carry);
  end

  assign neg_updated = (neg_base == '1) ? neg_base : neg_base + 1'b1;

  // write stage, then one more stage kept for forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q  <= 1'b0;
      x_valid_q  <= 1'b0;
      nw_valid_q <= 1'b0;
      nx_valid_q <= 1'b0;
    end else begin
      w_valid_q  <= b_upd_q;
      x_valid_q  <= w_valid_q;
      nw_valid_q <= b_neg_q;
      nx_valid_q <= nw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    w_copy_q <= b_copy_q;
    w_stream_q <= b_stream_q;
    w_word_q <= updated;
    x_copy_q <= w_copy_q;
    x_stream_q <= w_stream_q;
    x_word_q <= w_word_q;
    nw_copy_q <= b_copy_q;
    nw_stream_q <= b_neg_stream_q;
    nw_count_q <= neg_updated;
    nx_copy_q <= nw_copy_q;
    nx_stream_q <= nw_stream_q;
    nx_count_q <= nw_count_q;
  end

  assign count_o = w_word_q.count;

  // pending carries are resolved in two steps on the way out: the middle slices first, then the
  // top slice with the carries left for it
  typedef struct packed {
    klt_stats_t stats;
    logic [1:0] top_carry;
  } resolved_t;

  function automatic resolved_t resolve_low(klt_hist_stats_word_t word, count_t neg_count);
    resolved_t result;
    logic [SliceW:0] middle;
    klt_slice_t log_high;
    middle = {1'b0, word.lat1} + (SliceW + 1)'(word.lat1_carry);
    log_high = word.log1 + klt_slice_t'(word.log1_carry);
    result.stats.count = word.count;
    result.stats.neg_count = neg_count;
    result.stats.min_lat = word.min_lat;
    result.stats.max_lat = word.max_lat;
    result.stats.sum_lat = {word.lat2, middle[SliceW-1:0], word.lat0};
    result.stats.sum_log2 = {log_high, word.log0};
    result.top_carry = 2'(word.lat2_carry) + 2'(middle[SliceW]);
    return result;
  endfunction

  function automatic klt_stats_t resolve_top(resolved_t low);
    klt_stats_t stats;
    stats = low.stats;
    stats.sum_lat[3*SliceW-1:2*SliceW] = low.stats.sum_lat[3*SliceW-1:2*SliceW]
        + klt_slice_t'(low.top_carry);
    return stats;
  endfunction

  // live read, taken at the update stage with the same forwarding
  logic [3:0] live_q;
  klt_hist_stats_word_t live_word_q;
  count_t live_neg_q;
  resolved_t live_low_q;
  klt_stats_t live_full_q;
  klt_stats_t live_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= '0;
    else live_q <= {live_q[2:0], b_live_q};
  end

  always_ff @(posedge clk_i) begin
    if (b_live_q) begin
      live_word_q <= base;
      live_neg_q  <= neg_base;
    end
    if (live_q[0]) live_low_q <= resolve_low(live_word_q, live_neg_q);
    if (live_q[1]) live_full_q <= resolve_top(live_low_q);
    if (live_q[2]) live_out_q <= live_full_q;
  end

  assign live_valid_o = live_q[3];
  assign live_o = live_out_q;

  // scan read of the finished copy, to which no update is in flight
  logic [3:0] scan_pipe_q;
  klt_hist_stats_word_t scan_word_q;
  count_t scan_neg_q;
  resolved_t scan_low_q;
  klt_stats_t scan_stats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scan_pipe_q <= '0;
    else scan_pipe_q <= {scan_pipe_q[2:0], scan_read_i};
  end

  always_ff @(posedge clk_i) begin
    if (scan_pipe_q[1]) begin
      scan_word_q <= main_rdata[scan_copy_i];
      scan_neg_q  <= neg_rdata[scan_copy_i];
    end
    if (scan_pipe_q[2]) scan_low_q <= resolve_low(scan_word_q, scan_neg_q);
    if (scan_pipe_q[3]) scan_stats_q <= resolve_top(scan_low_q);
  end

  assign scan_stats_o = scan_stats_q;

`ifndef SYNTHESIS
  // updates and live reads use the current copy, which the scan never reads
  a_scan_other_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_read_i && (op_i.upd || op_i.neg || op_i.live) |-> op_i.copy != scan_copy_i);
  a_live_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_i.live |-> !op_i.upd && !op_i.neg);
  a_no_update_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i |-> !op_i.upd && !op_i.neg);
`endif

endmodule
