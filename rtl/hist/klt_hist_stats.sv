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
  localparam int unsigned TimeSlices = (StoredTimeW + SliceW - 1) / SliceW;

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

  // forwarding: a read misses the writes of the three slots ahead of it. The source is chosen
  // one stage early, with the copy's RAM among them, so the update stage takes its base from
  // registers under a registered one-hot select.
  localparam int unsigned NumSources = 4;
  localparam int unsigned SourceNew = 0;
  localparam int unsigned SourceOld = 1;
  localparam int unsigned SourceRam = 2;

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
  logic [NumSources-1:0] source;
  logic [NumSources-1:0] neg_source;
  logic [NumSources-1:0] source_q;
  logic [NumSources-1:0] neg_source_q;
  klt_hist_stats_word_t old_word_q;
  count_t old_neg_q;

  assign same_b = b_upd_q && (b_copy_q == a_copy_q) && (b_stream_q == a_stream_q);
  assign same_w = w_valid_q && (w_copy_q == a_copy_q) && (w_stream_q == a_stream_q);
  assign same_x = x_valid_q && (x_copy_q == a_copy_q) && (x_stream_q == a_stream_q);
  assign same_b_neg = b_neg_q && (b_copy_q == a_copy_q) && (b_neg_stream_q == a_neg_stream_q);
  assign same_w_neg = nw_valid_q && (nw_copy_q == a_copy_q) && (nw_stream_q == a_neg_stream_q);
  assign same_x_neg = nx_valid_q && (nx_copy_q == a_copy_q) && (nx_stream_q == a_neg_stream_q);

  // one-hot source: the update ahead, an older write, or the RAM of the slot's copy
  always_comb begin
    source = '0;
    neg_source = '0;
    if (same_b) source[SourceNew] = 1'b1;
    else if (same_w || same_x) source[SourceOld] = 1'b1;
    else if (a_copy_q) source[SourceRam+1] = 1'b1;
    else source[SourceRam] = 1'b1;
    if (same_b_neg) neg_source[SourceNew] = 1'b1;
    else if (same_w_neg || same_x_neg) neg_source[SourceOld] = 1'b1;
    else if (a_copy_q) neg_source[SourceRam+1] = 1'b1;
    else neg_source[SourceRam] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    source_q <= source;
    neg_source_q <= neg_source;
    old_word_q <= same_w ? w_word_q : x_word_q;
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

  // update stage, with the time compares in slices, the lowest first
  function automatic logic time_less(klt_stime_t left, klt_stime_t right);
    logic [TimeSlices*SliceW-1:0] left_wide;
    logic [TimeSlices*SliceW-1:0] right_wide;
    logic less;
    left_wide = (TimeSlices * SliceW)'(left);
    right_wide = (TimeSlices * SliceW)'(right);
    less = 1'b0;
    for (int unsigned slice = 0; slice < TimeSlices; slice++) begin
      less = (left_wide[slice*SliceW+:SliceW] < right_wide[slice*SliceW+:SliceW])
          || ((left_wide[slice*SliceW+:SliceW] == right_wide[slice*SliceW+:SliceW]) && less);
    end
    return less;
  endfunction

  function automatic klt_hist_stats_word_t update_word(klt_hist_stats_word_t stored,
                                                       klt_stime_t latency, klt_log2_t log2);
    klt_hist_stats_word_t word;
    logic [LatSlices*SliceW-1:0] lat_add;
    logic [LogSlices*SliceW-1:0] log_add;
    logic [LatSlices-1:0] lat_carry_in;
    logic [LogSlices-1:0] log_carry_in;
    logic [SliceW:0] sum;

    lat_add = (LatSlices * SliceW)'(latency);
    log_add = (LogSlices * SliceW)'(log2);
    lat_carry_in = {stored.lat_carry, 1'b0};
    log_carry_in = {stored.log_carry, 1'b0};

    word = stored;
    word.count = (stored.count == '1) ? stored.count : stored.count + 1'b1;
    if (time_less(latency, stored.min_lat)) word.min_lat = latency;
    if (time_less(stored.max_lat, latency)) word.max_lat = latency;

    // each slice takes the carry left pending by the previous update, so no chain crosses
    // slices, and the carry out of the top slice is dropped
    for (int unsigned slice = 0; slice < LatSlices; slice++) begin
      sum = {1'b0, stored.lat[slice]} + (SliceW + 1)'(lat_add[slice*SliceW+:SliceW])
          + (SliceW + 1)'(lat_carry_in[slice]);
      word.lat[slice] = sum[SliceW-1:0];
      if (slice < LatSlices - 1) word.lat_carry[slice+1] = sum[SliceW];
    end
    for (int unsigned slice = 0; slice < LogSlices; slice++) begin
      sum = {1'b0, stored.log[slice]} + (SliceW + 1)'(log_add[slice*SliceW+:SliceW])
          + (SliceW + 1)'(log_carry_in[slice]);
      word.log[slice] = sum[SliceW-1:0];
      if (slice < LogSlices - 1) word.log_carry[slice+1] = sum[SliceW];
    end
    return word;
  endfunction

  klt_hist_stats_word_t source_word[NumSources];
  count_t source_neg[NumSources];
  klt_hist_stats_word_t base;
  klt_hist_stats_word_t updated;
  count_t neg_base;
  count_t neg_updated;

  assign source_word[SourceNew] = w_word_q;
  assign source_word[SourceOld] = old_word_q;
  assign source_word[SourceRam] = main_rdata[0];
  assign source_word[SourceRam+1] = main_rdata[1];
  assign source_neg[SourceNew] = nw_count_q;
  assign source_neg[SourceOld] = old_neg_q;
  assign source_neg[SourceRam] = neg_rdata[0];
  assign source_neg[SourceRam+1] = neg_rdata[1];

  always_comb begin
    base = '0;
    neg_base = '0;
    for (int unsigned index = 0; index < NumSources; index++) begin
      if (source_q[index]) base |= source_word[index];
      if (neg_source_q[index]) neg_base |= source_neg[index];
    end
  end

  assign updated = update_word(base, b_latency_q, b_log2_q);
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

  // pending carries are resolved in two steps on the way out: each slice takes its own pending
  // carry first, then the carries that this leaves ripple up slice by slice
  typedef struct packed {
    klt_stats_t stats;
    logic [LatSlices-1:0] lat_carry;
    logic [LogSlices-1:0] log_carry;
  } resolved_t;

  function automatic resolved_t resolve_low(klt_hist_stats_word_t word, count_t neg_count);
    resolved_t result;
    logic [LatSlices-1:0] lat_carry_in;
    logic [LogSlices-1:0] log_carry_in;
    logic [SliceW:0] sum;
    lat_carry_in = {word.lat_carry, 1'b0};
    log_carry_in = {word.log_carry, 1'b0};
    result.stats.count = word.count;
    result.stats.neg_count = neg_count;
    result.stats.min_lat = word.min_lat;
    result.stats.max_lat = word.max_lat;
    for (int unsigned slice = 0; slice < LatSlices; slice++) begin
      sum = {1'b0, word.lat[slice]} + (SliceW + 1)'(lat_carry_in[slice]);
      result.stats.sum_lat[slice*SliceW+:SliceW] = sum[SliceW-1:0];
      result.lat_carry[slice] = sum[SliceW];
    end
    for (int unsigned slice = 0; slice < LogSlices; slice++) begin
      sum = {1'b0, word.log[slice]} + (SliceW + 1)'(log_carry_in[slice]);
      result.stats.sum_log2[slice*SliceW+:SliceW] = sum[SliceW-1:0];
      result.log_carry[slice] = sum[SliceW];
    end
    return result;
  endfunction

  // a slice that carried out in the first step is zero, so it never carries again
  function automatic klt_stats_t resolve_top(resolved_t low);
    klt_stats_t stats;
    logic carry;
    stats = low.stats;
    carry = 1'b0;
    for (int unsigned slice = 1; slice < LatSlices; slice++) begin
      carry = low.lat_carry[slice-1]
          || (carry && (low.stats.sum_lat[(slice-1)*SliceW+:SliceW] == '1));
      stats.sum_lat[slice*SliceW+:SliceW] = low.stats.sum_lat[slice*SliceW+:SliceW]
          + klt_slice_t'(carry);
    end
    carry = 1'b0;
    for (int unsigned slice = 1; slice < LogSlices; slice++) begin
      carry = low.log_carry[slice-1]
          || (carry && (low.stats.sum_log2[(slice-1)*SliceW+:SliceW] == '1));
      stats.sum_log2[slice*SliceW+:SliceW] = low.stats.sum_log2[slice*SliceW+:SliceW]
          + klt_slice_t'(carry);
    end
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
  a_source_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_upd_q || b_live_q |-> $onehot(
      source_q
  ));
  a_neg_source_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_neg_q || b_live_q |-> $onehot(
      neg_source_q
  ));
  a_live_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_i.live |-> !op_i.upd && !op_i.neg);
  a_no_update_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i |-> !op_i.upd && !op_i.neg);
`endif

endmodule
