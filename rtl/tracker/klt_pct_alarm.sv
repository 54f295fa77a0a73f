module klt_pct_alarm
  import klt_pkg::*;
  import klt_pct_pkg::*;
#(
    parameter  int unsigned NumStreams = 64,
    localparam int unsigned NumPct     = NumPctFmt,
    localparam int unsigned IndexW     = (NumStreams > 1) ? $clog2(NumStreams) : 1,
    localparam int unsigned NumSources = klt_pct_thresh_sources(NumStreams)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     apply_now_i,
    input  logic        [    IndexW-1:0]             in_stream_i,
    input  logic                                     s1_update_i,
    input  logic                                     s1_swap_i,
    input  logic                                     s1_outside_i,
    input  logic        [    IndexW-1:0]             s1_stream_i,
    input  logic        [    CountW-1:0]             s1_count_i,
    input  logic        [    NumPct-1:0][QFracW-1:0] step_i,
    input  logic                                     s2_update_i,
    input  logic                                     s2_swap_i,
    input  logic        [    IndexW-1:0]             s2_stream_i,
    input  klt_bin_t                                 s2_bin_i,
    input  logic        [    CountW-1:0]             s2_count_i,
    input  klt_thresh_t [NumSources-1:0][NumPct-1:0] thresh_src_i,
    input  logic        [NumSources-1:0]             thresh_pick_i,
    output klt_rank_t   [    NumPct-1:0]             rank_o,
    output logic        [    NumPct-1:0]             fire_o,
    output logic        [MaxStreams-1:0][NumPct-1:0] alarm_set_o,
    input  logic        [    IndexW-1:0]             host_stream_i,
    input  logic        [   PctIdxW-1:0]             host_pct_i,
    output logic                                     host_fresh_o,
    output klt_rank_t                                host_rank_o,
    output logic                                     host_rank_carry_o,
    output logic        [    CountW-1:0]             host_count_o
);


  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic [RankIntW-1:0] whole;
    logic [QFracW-1:0]   frac;
  } rank_t;

  typedef struct packed {
    count_t thr_below;
    count_t hys_below;
  } below_t;

  // a rank whose fraction carry is not yet added to the whole part
  typedef struct packed {
    logic [RankIntW-1:0] whole;
    logic                carry;
    logic [QFracW-1:0]   frac;
  } split_t;

  // stage 1, the rank of every stream, read in stage 0. Ranks are stored as they leave stage
  // 1, with the fraction carry not yet added, so the store is written from a register.
  localparam int unsigned RankRowW = NumPct * $bits(split_t);

  count_t [NumStreams-1:0] stream_count_q;
  split_t [NumPct-1:0] s1_read;
  split_t [NumPct-1:0] s1_rank;
  logic [NumPct-1:0][RankIntW-1:0] s1_whole_more;
  logic [NumPct-1:0][RankIntW-1:0] s1_whole_less;
  rank_t [NumPct-1:0] s2_rank;
  logic [RankRowW-1:0] rank_rdata;
  logic host_rank_valid;
  logic [RankRowW-1:0] host_rank_row;

  klt_pct_fwd_store #(
      .Depth     (NumStreams),
      .Width     (RankRowW),
      .WriteDelay(1),
      .Flops     (1'b1)
  ) u_ranks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (apply_now_i || s1_swap_i),
      .we_i        (s1_update_i),
      .waddr_i     (s1_stream_i),
      .wdata_i     (RankRowW'(s1_rank)),
      .re_i        (1'b1),
      .raddr_i     (in_stream_i),
      .pick_next_o (),
      .pick_o      (),
      .src_o       (),
      .rdata_o     (rank_rdata),
      .copy_re_i   (1'b0),
      .copy_raddr_i('0),
      .copy_rdata_o(),
      .peek_addr_i (host_stream_i),
      .peek_valid_o(host_rank_valid),
      .peek_data_o (host_rank_row)
  );

  assign s1_read = s1_outside_i ? '0 : rank_rdata;

  // The carry of the fraction add is kept beside the whole part and added by the next add
  // or in stage 2, so the whole part's carry chain never follows the fraction's in one
  // cycle. The whole part plus and less one go with it, so that stage 2 only selects.
  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      logic [QFracW:0] frac_sum;
      split_t base;
      base = s1_read[p];
      frac_sum = {1'b0, base.frac} + {1'b0, step_i[p]};
      s1_rank[p].whole = base.whole + RankIntW'(base.carry);
      s1_rank[p].carry = s1_update_i && frac_sum[QFracW];
      s1_rank[p].frac = s1_update_i ? frac_sum[QFracW-1:0] : base.frac;
      s1_whole_more[p] = base.whole + (base.carry ? RankIntW'(2) : RankIntW'(1));
      s1_whole_less[p] = base.carry ? base.whole : base.whole - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_update_i) stream_count_q[s1_stream_i] <= s1_count_i;
  end

  // stage 2, threshold counts with the configuration read for this update, and the decision
  localparam int unsigned BelowRowW = NumPct * $bits(below_t);

  logic apply_now_q;
  below_t [NumPct-1:0] s2_read;
  logic [BelowRowW-1:0] below_rdata;
  split_t [NumPct-1:0] s2_rank_q;
  logic [NumPct-1:0][RankIntW-1:0] s2_whole_more_q;
  logic [NumPct-1:0][RankIntW-1:0] s2_whole_less_q;
  logic [NumPct-1:0][RankIntW-1:0] s2_less;
  below_t [NumPct-1:0] s2_below;
  logic [NumPct-1:0] s2_disarmed;
  logic [NumPct-1:0] disarmed_next;
  logic [NumPct-1:0] s2_rearm;
  logic [NumPct-1:0] s2_under_thr;
  logic [NumPct-1:0] s2_under_hys;
  logic [NumPct-1:0] s2_armable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) apply_now_q <= 1'b0;
    else apply_now_q <= apply_now_i;
  end

  // the counts are written a cycle after the decision, from a register, to keep the decision
  // off the fanout of the state. The read is made one stage later than the rank's and its
  // clear comes one cycle later, so both halves of the state start the new regime with the
  // same item.
  klt_pct_fwd_store #(
      .Depth     (NumStreams),
      .Width     (BelowRowW),
      .WriteDelay(1),
      .Flops     (1'b1)
  ) u_below (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (apply_now_q || s2_swap_i),
      .we_i        (s2_update_i),
      .waddr_i     (s2_stream_i),
      .wdata_i     (BelowRowW'(s2_below)),
      .re_i        (!s1_outside_i),
      .raddr_i     (s1_stream_i),
      .pick_next_o (),
      .pick_o      (),
      .src_o       (),
      .rdata_o     (below_rdata),
      .copy_re_i   (1'b0),
      .copy_raddr_i('0),
      .copy_rdata_o(),
      .peek_addr_i ('0),
      .peek_valid_o(),
      .peek_data_o ()
  );

  assign s2_read = below_rdata;

  always_ff @(posedge clk_i) begin
    s2_rank_q <= s1_rank;
    s2_whole_more_q <= s1_whole_more;
    s2_whole_less_q <= s1_whole_less;
  end

  // the registered carry picks the whole part and the whole part less one
  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      s2_rank[p].frac = s2_rank_q[p].frac;
      if (s2_rank_q[p].carry) begin
        s2_rank[p].whole = s2_whole_more_q[p];
        s2_less[p] = s2_rank_q[p].whole;
      end else begin
        s2_rank[p].whole = s2_rank_q[p].whole;
        s2_less[p] = s2_whole_less_q[p];
      end
    end
  end

  // every threshold source is compared with the update, and the pick takes one result
  always_comb begin
    s2_under_thr = '0;
    s2_under_hys = '0;
    s2_armable   = '0;
    for (int k = 0; k < NumSources; k++) begin
      for (int p = 0; p < NumPct; p++) begin
        klt_thresh_t thresh;
        thresh = thresh_src_i[k][p];
        s2_under_thr[p] |= thresh_pick_i[k] && (s2_bin_i < thresh.threshold);
        s2_under_hys[p] |= thresh_pick_i[k] && (s2_bin_i < thresh.hysteresis);
        s2_armable[p] |= thresh_pick_i[k] && thresh.enable && (s2_count_i >= thresh.min_count);
      end
    end
  end

  // reached and re-armed are decided against the whole part and the whole part less one,
  // for a count that did or did not take this update
  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      below_t base;
      logic frac_nz;
      logic whole_nz;
      logic under_thr;
      logic under_hys;
      logic thr_lt;
      logic thr_eq;
      logic thr_lt_less;
      logic thr_eq_less;
      logic hys_lt;
      logic hys_eq;
      logic hys_eq_less;
      logic reached;
      count_t thr_next;
      count_t hys_next;
      rank_t rank;
      logic [RankIntW-1:0] less;
      rank = s2_rank[p];
      less = s2_less[p];
      base = s2_read[p];
      frac_nz = (rank.frac != '0);
      whole_nz = (rank.whole != '0);
      under_thr = s2_update_i && s2_under_thr[p];
      under_hys = s2_update_i && s2_under_hys[p];
      thr_lt = klt_pct_less(base.thr_below, rank.whole);
      thr_eq = base.thr_below == rank.whole;
      thr_lt_less = klt_pct_less(base.thr_below, less);
      thr_eq_less = base.thr_below == less;
      hys_lt = klt_pct_less(base.hys_below, rank.whole);
      hys_eq = base.hys_below == rank.whole;
      hys_eq_less = base.hys_below == less;
      if (under_thr) reached = whole_nz && (thr_lt_less || (thr_eq_less && frac_nz));
      else reached = thr_lt || (thr_eq && frac_nz);
      if (under_hys) s2_rearm[p] = !hys_lt || (whole_nz && hys_eq_less && !frac_nz);
      else s2_rearm[p] = !hys_lt && !(hys_eq && frac_nz);
      thr_next = klt_pct_add(base.thr_below, '0, 1'b1);
      hys_next = klt_pct_add(base.hys_below, '0, 1'b1);
      s2_below[p].thr_below = under_thr ? thr_next : base.thr_below;
      s2_below[p].hys_below = under_hys ? hys_next : base.hys_below;
      fire_o[p] = s2_update_i && !s2_disarmed[p] && s2_armable[p] && reached;
      disarmed_next[p] = fire_o[p] || (s2_disarmed[p] && !s2_rearm[p]);
      rank_o[p] = rank;
    end
  end

  // The flags are stored as disarmed, so that a cleared word reads as armed. They are read in
  // stage 1 and written a cycle after the decision, to keep the decision off the stream
  // decode of every stream's flags.
  klt_pct_fwd_store #(
      .Depth     (NumStreams),
      .Width     (NumPct),
      .WriteDelay(1),
      .Flops     (1'b1)
  ) u_disarmed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (apply_now_i || s2_swap_i),
      .we_i        (s2_update_i),
      .waddr_i     (s2_stream_i),
      .wdata_i     (disarmed_next),
      .re_i        (1'b1),
      .raddr_i     (s1_stream_i),
      .pick_next_o (),
      .pick_o      (),
      .src_o       (),
      .rdata_o     (s2_disarmed),
      .copy_re_i   (1'b0),
      .copy_raddr_i('0),
      .copy_rdata_o(),
      .peek_addr_i ('0),
      .peek_valid_o(),
      .peek_data_o ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alarm_set_o <= '0;
    end else begin
      alarm_set_o <= '0;
      if (s2_update_i) alarm_set_o[s2_stream_i] <= fire_o;
    end
  end

  // host lane, the rank and count of one stream and percentile
  always_comb begin
    split_t [NumPct-1:0] row;
    row = host_rank_row;
    host_fresh_o = !host_rank_valid;
    host_count_o = stream_count_q[host_stream_i];
    host_rank_o = '0;
    host_rank_carry_o = 1'b0;
    for (int p = 0; p < NumPct; p++) begin
      if (host_pct_i == PctIdxW'(p)) begin
        host_rank_o = {row[p].whole, row[p].frac};
        host_rank_carry_o = row[p].carry;
      end
    end
  end

`ifndef SYNTHESIS
  function automatic rank_t resolve(split_t split);
    rank_t rank;
    rank.whole = split.whole + RankIntW'(split.carry);
    rank.frac  = split.frac;
    return rank;
  endfunction

  // the selected whole parts are the rank's own and that less one
  for (genvar p = 0; p < NumPct; p++) begin : g_split
    a_split_rank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s2_rank[p] == resolve(
        s2_rank_q[p]
    ) && s2_less[p] == resolve(
        s2_rank_q[p]
    ).whole - 1'b1);
  end

  // the count below the threshold never passes the stream's count
  a_below_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_update_i |-> s2_below[0].thr_below <= s2_count_i);
`endif

endmodule
