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

  // stage 1, the rank of every stream, read in stage 0 beside the write of the item ahead
  rank_t [NumStreams-1:0][NumPct-1:0] rank_q;
  logic [NumStreams-1:0] rank_fresh_q;
  count_t [NumStreams-1:0] stream_count_q;
  rank_t [NumPct-1:0] look_rank_q;
  split_t [NumPct-1:0] prev_rank_q;
  logic rank_same_q;
  logic rank_look_fresh_q;
  split_t [NumPct-1:0] s1_rank;
  logic [NumPct-1:0][RankIntW-1:0] s1_whole_more;
  logic [NumPct-1:0][RankIntW-1:0] s1_whole_less;

  // ranks are written in stage 2, once the carry is added, and reads take that pending
  // write in its place
  logic rank_we_q;
  logic [IndexW-1:0] rank_waddr_q;
  rank_t [NumPct-1:0] s2_rank;
  rank_t [NumPct-1:0] rank_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rank_we_q <= 1'b0;
    else rank_we_q <= s1_update_i;
  end

  always_ff @(posedge clk_i) begin
    rank_waddr_q <= s1_stream_i;
  end

  always_ff @(posedge clk_i) begin
    logic same;
    same = s1_update_i && (s1_stream_i == in_stream_i);
    if (rank_we_q && rank_waddr_q == in_stream_i) look_rank_q <= s2_rank;
    else look_rank_q <= rank_q[in_stream_i];
    rank_same_q <= same;
    rank_look_fresh_q <= apply_now_i || s1_swap_i || (rank_fresh_q[in_stream_i] && !same);
    prev_rank_q <= s1_rank;
  end

  // The carry of the fraction add is kept beside the whole part and added by the next add
  // or in stage 2, so the whole part's carry chain never follows the fraction's in one
  // cycle. The whole part plus and less one go with it, so that stage 2 only selects.
  always_comb begin
    logic fresh;
    fresh = rank_look_fresh_q || s1_outside_i;
    for (int p = 0; p < NumPct; p++) begin
      logic [QFracW:0] frac_sum;
      split_t base;
      if (fresh) base = '0;
      else if (rank_same_q) base = prev_rank_q[p];
      else base = {look_rank_q[p].whole, 1'b0, look_rank_q[p].frac};
      frac_sum = {1'b0, base.frac} + {1'b0, step_i[p]};
      s1_rank[p].whole = base.whole + RankIntW'(base.carry);
      s1_rank[p].carry = s1_update_i && frac_sum[QFracW];
      s1_rank[p].frac = s1_update_i ? frac_sum[QFracW-1:0] : base.frac;
      s1_whole_more[p] = base.whole + (base.carry ? RankIntW'(2) : RankIntW'(1));
      s1_whole_less[p] = base.carry ? base.whole : base.whole - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_fresh_q <= '1;
    end else if (apply_now_i || s1_swap_i) begin
      rank_fresh_q <= '1;
    end else if (s1_update_i) begin
      rank_fresh_q[s1_stream_i] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_we_q) rank_q[rank_waddr_q] <= s2_rank;
    if (s1_update_i) stream_count_q[s1_stream_i] <= s1_count_i;
  end

  // stage 2, threshold counts with the configuration read for this update, and the decision
  below_t [NumStreams-1:0][NumPct-1:0] below_q;
  logic [NumStreams-1:0] below_fresh_q;
  logic apply_now_q;
  below_t [NumPct-1:0] look_below_q;
  below_t [NumPct-1:0] prev_below_q;
  logic below_same_q;
  logic below_look_fresh_q;
  split_t [NumPct-1:0] s2_rank_q;
  logic [NumPct-1:0][RankIntW-1:0] s2_whole_more_q;
  logic [NumPct-1:0][RankIntW-1:0] s2_whole_less_q;
  logic [NumPct-1:0][RankIntW-1:0] s2_less;
  below_t [NumPct-1:0] s2_below;
  logic [NumStreams-1:0][NumPct-1:0] armed_q;
  logic [NumPct-1:0] s2_rearm;
  logic [NumPct-1:0] s2_under_thr;
  logic [NumPct-1:0] s2_under_hys;
  logic [NumPct-1:0] s2_armable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) apply_now_q <= 1'b0;
    else apply_now_q <= apply_now_i;
  end

  // the counts are written a cycle after the decision, from a register, to keep the decision
  // off the fanout of the state; the read takes that pending write in its place
  logic below_we_q;
  logic [IndexW-1:0] below_waddr_q;
  below_t [NumPct-1:0] below_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) below_we_q <= 1'b0;
    else below_we_q <= s2_update_i;
  end

  always_ff @(posedge clk_i) begin
    below_waddr_q <= s2_stream_i;
    below_wdata_q <= s2_below;
  end

  // the same read one stage later, restarted one cycle later, so both halves of the state
  // start the new regime with the same item
  always_ff @(posedge clk_i) begin
    logic same;
    same = s2_update_i && (s2_stream_i == s1_stream_i);
    if (below_we_q && below_waddr_q == s1_stream_i) look_below_q <= below_wdata_q;
    else look_below_q <= below_q[s1_stream_i];
    below_same_q <= same;
    below_look_fresh_q <= apply_now_q || s2_swap_i ||
        (below_fresh_q[s1_stream_i] && !same) || s1_outside_i;
    prev_below_q <= s2_below;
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
      base = below_look_fresh_q ? '0 : (below_same_q ? prev_below_q[p] : look_below_q[p]);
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
      fire_o[p] = s2_update_i && armed_q[s2_stream_i][p] && s2_armable[p] && reached;
      rank_o[p] = rank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_fresh_q <= '1;
    end else if (apply_now_q || s2_swap_i) begin
      below_fresh_q <= '1;
    end else if (s2_update_i) begin
      below_fresh_q[s2_stream_i] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (below_we_q) below_q[below_waddr_q] <= below_wdata_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '1;
      alarm_set_o <= '0;
    end else begin
      alarm_set_o <= '0;
      if (apply_now_i || s2_swap_i) begin
        armed_q <= '1;
      end else if (s2_update_i) begin
        for (int p = 0; p < NumPct; p++) begin
          if (fire_o[p]) armed_q[s2_stream_i][p] <= 1'b0;
          else if (s2_rearm[p]) armed_q[s2_stream_i][p] <= 1'b1;
        end
      end
      if (s2_update_i) alarm_set_o[s2_stream_i] <= fire_o;
    end
  end

  // host lane, the rank and count of one stream and percentile
  always_comb begin
    host_fresh_o = rank_fresh_q[host_stream_i];
    host_count_o = stream_count_q[host_stream_i];
    host_rank_o = '0;
    rank_row = (rank_we_q && rank_waddr_q == host_stream_i) ? s2_rank : rank_q[host_stream_i];
    for (int p = 0; p < NumPct; p++) begin
      if (host_pct_i == PctIdxW'(p)) host_rank_o = rank_row[p];
    end
  end

`ifndef SYNTHESIS
  function automatic rank_t resolve(split_t split);
    rank_t rank;
    rank.whole = split.whole + RankIntW'(split.carry);
    rank.frac  = split.frac;
    return rank;
  endfunction

  rank_t [NumPct-1:0] prev_rank;

  always_comb begin
    for (int p = 0; p < NumPct; p++) prev_rank[p] = resolve(prev_rank_q[p]);
  end

  // the early reads give what a direct read would
  a_rank_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_update_i && !s1_outside_i |-> rank_look_fresh_q == rank_fresh_q[s1_stream_i] &&
      (rank_look_fresh_q || (rank_same_q ? prev_rank : look_rank_q) ==
      ((rank_we_q && rank_waddr_q == s1_stream_i) ? s2_rank : rank_q[s1_stream_i])));
  a_below_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_update_i |-> below_look_fresh_q == below_fresh_q[s2_stream_i] &&
      (below_look_fresh_q || (below_same_q ? prev_below_q : look_below_q) ==
      ((below_we_q && below_waddr_q == s2_stream_i) ? below_wdata_q : below_q[s2_stream_i])));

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
