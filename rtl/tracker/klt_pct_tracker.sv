module klt_pct_tracker
  import klt_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       hupd_valid_i,
    input  klt_hupd_t                                                  hupd_i,
    output logic                                                       probe_valid_o,
    input  logic                                                       probe_ready_i,
    output klt_probe_t                                                 probe_o,
    input  klt_pct_cfg_t                                               pct_cfg_i,
    input  klt_thresh_t      [MaxStreams-1:0][NumPctFmt-1:0]           thresh_i,
    input  logic                                                       apply_now_i,
    output logic             [MaxStreams-1:0][NumPctFmt-1:0][BinW-1:0] markers_o,
    output logic                                                       alarm_valid_o,
    output klt_alarm_t                                                 alarm_o,
    output logic             [MaxStreams-1:0][NumPctFmt-1:0]           alarm_set_o,
    input  logic                                                       host_marker_valid_i,
    input  logic             [   StreamW-1:0]                          host_marker_stream_i,
    input  logic             [   PctIdxW-1:0]                          host_marker_pct_i,
    output logic                                                       host_conv_valid_o,
    input  logic                                                       host_conv_ready_i,
    output klt_conv_req_t                                              host_conv_o,
    output klt_tracker_cnt_t                                           cnt_o
);

  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned NumPct = NumPctFmt;
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned LaneW = $clog2(BinsPerWord);
  localparam int unsigned RankIntW = RankW - QFracW;
  localparam int unsigned LastWord = WordsPerStream - 1;
  localparam int unsigned AlarmFifoDepth = 4;

  typedef logic [CountW-1:0] count_t;
  typedef logic [BinsPerWord-1:0][CountW-1:0] lanes_t;
  typedef logic [WordIdxW-1:0] word_t;
  typedef logic [LaneW-1:0] lane_t;

  typedef enum logic [1:0] {
    ItemUpdate = 2'd0,
    ItemProbe  = 2'd1,
    ItemSwap   = 2'd2
  } item_kind_e;

  // fields that travel with an item through every stage
  typedef struct packed {
    item_kind_e kind;
    logic apply;
    logic outside;
    logic [IntervalW-1:0] interval;
    logic [StreamW-1:0] stream;
    klt_bin_t bin;
    count_t count;
    word_t word;
    logic [PctIdxW-1:0] tag;
    klt_key_t key;
    klt_time_t ts;
    logic [MsgIdxW-1:0] msg_idx;
  } item_t;

  typedef struct packed {
    logic [RankIntW-1:0] whole;
    logic [QFracW-1:0]   frac;
  } rank_t;

  // alarm side, per stream and percentile
  typedef struct packed {
    rank_t  rank;
    count_t thr_below;
    count_t hys_below;
  } alarm_state_t;

  // moving marker side, per stream and percentile
  typedef struct packed {
    lanes_t lanes;
    count_t below;
    count_t below_end;
  } window_state_t;

  typedef struct packed {
    logic en;
    logic min_ok;
    logic under_thr;
    logic under_hys;
    klt_bin_t threshold;
  } pct_flags_t;

  // active configuration
  logic cfg_loaded_q;
  logic [NumPct-1:0][QFracW-1:0] q_q;
  klt_thresh_t [NumStreams-1:0][NumPct-1:0] thresh_q;
  logic [NumStreams-1:0][NumPct-1:0] alarm_en_q;
  logic load_cfg;

  assign load_cfg = !cfg_loaded_q || apply_now_i ||
      (hupd_valid_i && hupd_i.kind == HupdSwap && hupd_i.apply);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_loaded_q <= 1'b0;
      q_q <= '0;
      for (int s = 0; s < NumStreams; s++) begin
        alarm_en_q[s] <= '0;
        for (int p = 0; p < NumPct; p++) thresh_q[s][p] <= '0;
      end
    end else if (load_cfg) begin
      cfg_loaded_q <= 1'b1;
      q_q <= pct_cfg_i.q;
      for (int s = 0; s < NumStreams; s++) begin
        alarm_en_q[s] <= pct_cfg_i.alarm_en[s];
        for (int p = 0; p < NumPct; p++) thresh_q[s][p] <= thresh_i[s][p];
      end
    end
  end

  // host marker request
  logic host_req_q;
  logic [StreamW-1:0] host_stream_q;
  logic [PctIdxW-1:0] host_pct_q;
  logic host_busy_q;
  logic host_inject;

  // a request runs in a lane of its own beside the histogram items
  assign host_inject = host_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_req_q <= 1'b0;
      host_busy_q <= 1'b0;
      host_stream_q <= '0;
      host_pct_q <= '0;
    end else begin
      if (host_marker_valid_i && !host_busy_q) begin
        host_req_q <= 1'b1;
        host_busy_q <= 1'b1;
        host_stream_q <= host_marker_stream_i;
        host_pct_q <= host_marker_pct_i;
      end else if (host_inject) begin
        host_req_q <= 1'b0;
      end
      if (host_conv_valid_o && host_conv_ready_i) host_busy_q <= 1'b0;
    end
  end

  // stage 0, classify against the active configuration
  logic in_valid;
  item_t in_item;
  logic in_stream_ok;
  logic [StreamW-1:0] in_stream;
  pct_flags_t [NumPct-1:0] in_flags;

  always_comb begin
    in_item  = '0;
    in_valid = 1'b0;
    if (hupd_valid_i) begin
      in_valid = 1'b1;
      case (hupd_i.kind)
        HupdUpdate: in_item.kind = ItemUpdate;
        HupdProbe: in_item.kind = ItemProbe;
        default: in_item.kind = ItemSwap;
      endcase
      in_item.apply = hupd_i.apply;
      in_item.interval = hupd_i.interval;
      in_item.stream = hupd_i.stream;
      in_item.bin = hupd_i.bin;
      in_item.count = hupd_i.count;
      in_item.word = hupd_i.word;
      in_item.tag = hupd_i.probe_tag;
      in_item.key = hupd_i.key;
      in_item.ts = hupd_i.ts;
      in_item.msg_idx = hupd_i.msg_idx;
    end
  end

  // updates for streams outside the configured range are dropped here
  assign in_stream_ok = (in_item.kind == ItemSwap) || (32'(in_item.stream) < NumStreams);
  assign in_stream = (32'(in_item.stream) < NumStreams) ? in_item.stream : '0;

  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      klt_thresh_t thr;
      thr = thresh_q[in_stream][p];
      in_flags[p].en = thr.enable && alarm_en_q[in_stream][p];
      in_flags[p].min_ok = (in_item.count >= thr.min_count);
      in_flags[p].under_thr = (in_item.bin < thr.threshold);
      in_flags[p].under_hys = (in_item.bin < thr.hysteresis);
      in_flags[p].threshold = thr.threshold;
    end
  end

  // pipeline registers
  localparam int unsigned NumStages = 9;

  logic [NumStages:1] valid_q;
  item_t [NumStages:1] item_q;

  logic [NumPct-1:0][QFracW-1:0] s1_step_q;
  pct_flags_t [NumPct-1:0] s1_flags_q;
  lanes_t s1_counts_q;
  pct_flags_t [NumPct-1:0] s2_flags_q;
  alarm_state_t [NumPct-1:0] s2_alarm_q;
  logic [BinsPerWord/2-1:0][CountW-1:0] s2_pairs_q;
  lanes_t s2_counts_q;
  logic [1:0][CountW-1:0] s3_quads_q;
  lanes_t s3_counts_q;
  count_t s4_sum_q;
  lanes_t s4_counts_q;

  logic [9:3][NumPct-1:0] fired_q;
  klt_bin_t [9:3][NumPct-1:0] threshold_q;
  rank_t [9:3][NumPct-1:0] rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[NumStages-1:1], in_valid && in_stream_ok};
  end

  always_ff @(posedge clk_i) begin
    item_q[1] <= in_item;
    item_q[1].outside <= (32'(in_item.stream) >= NumStreams);
    for (int k = 2; k <= NumStages; k++) item_q[k] <= item_q[k-1];
    s1_step_q   <= q_q;
    s1_flags_q  <= in_flags;
    s1_counts_q <= hupd_i.word_counts;
  end

  // stage 1, rank and threshold counts
  alarm_state_t [NumStreams-1:0][NumPct-1:0] alarm_state_q;
  logic [NumStreams-1:0] alarm_fresh_q;
  count_t [NumStreams-1:0] stream_count_q;
  alarm_state_t [NumPct-1:0] s1_alarm;
  logic s1_update;
  logic s1_swap;
  logic [IndexW-1:0] s1_stream;

  assign s1_update = valid_q[1] && item_q[1].kind == ItemUpdate;
  assign s1_stream = item_q[1].stream[IndexW-1:0];
  assign s1_swap   = valid_q[1] && item_q[1].kind == ItemSwap;

  always_comb begin
    logic fresh;
    fresh = alarm_fresh_q[s1_stream] || item_q[1].outside;
    for (int p = 0; p < NumPct; p++) begin
      logic [QFracW:0] frac_sum;
      frac_sum = '0;
      s1_alarm[p] = fresh ? '0 : alarm_state_q[s1_stream][p];
      if (s1_update) begin
        frac_sum = {1'b0, s1_alarm[p].rank.frac} + {1'b0, s1_step_q[p]};
        s1_alarm[p].rank.frac = frac_sum[QFracW-1:0];
        s1_alarm[p].rank.whole = s1_alarm[p].rank.whole + RankIntW'(frac_sum[QFracW]);
        s1_alarm[p].thr_below = s1_alarm[p].thr_below + CountW'(s1_flags_q[p].under_thr);
        s1_alarm[p].hys_below = s1_alarm[p].hys_below + CountW'(s1_flags_q[p].under_hys);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alarm_fresh_q <= '1;
    end else if (apply_now_i || s1_swap) begin
      alarm_fresh_q <= '1;
    end else if (s1_update) begin
      alarm_fresh_q[s1_stream] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_update) begin
      for (int p = 0; p < NumPct; p++) alarm_state_q[s1_stream][p] <= s1_alarm[p];
      stream_count_q[s1_stream] <= item_q[1].count;
    end
    s2_alarm_q  <= s1_alarm;
    s2_flags_q  <= s1_flags_q;
    s2_counts_q <= s1_counts_q;
    for (int i = 0; i < BinsPerWord / 2; i++) begin
      s2_pairs_q[i] <= s1_counts_q[2*i] + s1_counts_q[2*i+1];
    end
  end

  // stage 2, alarm decision
  logic [NumStreams-1:0][NumPct-1:0] armed_q;
  logic [NumPct-1:0] s2_fire;
  logic [NumPct-1:0] s2_rearm;
  logic s2_update;
  logic [IndexW-1:0] s2_stream;

  assign s2_update = valid_q[2] && item_q[2].kind == ItemUpdate;
  assign s2_stream = item_q[2].stream[IndexW-1:0];

  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      logic frac_nz;
      logic reached;
      frac_nz = (s2_alarm_q[p].rank.frac != '0);
      // count below a bin is under the rank when it is below the rank's ceiling
      reached = (s2_alarm_q[p].thr_below < s2_alarm_q[p].rank.whole) ||
          (s2_alarm_q[p].thr_below == s2_alarm_q[p].rank.whole && frac_nz);
      s2_rearm[p] = (s2_alarm_q[p].hys_below > s2_alarm_q[p].rank.whole) ||
          (s2_alarm_q[p].hys_below == s2_alarm_q[p].rank.whole && !frac_nz);
      s2_fire[p] = s2_update && armed_q[s2_stream][p] && s2_flags_q[p].en &&
          s2_flags_q[p].min_ok && reached;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '1;
      alarm_set_o <= '0;
    end else begin
      alarm_set_o <= '0;
      if (apply_now_i || (valid_q[2] && item_q[2].kind == ItemSwap)) begin
        armed_q <= '1;
      end else if (s2_update) begin
        for (int p = 0; p < NumPct; p++) begin
          if (s2_fire[p]) armed_q[s2_stream][p] <= 1'b0;
          else if (s2_rearm[p]) armed_q[s2_stream][p] <= 1'b1;
        end
      end
      if (s2_update) alarm_set_o[item_q[2].stream] <= s2_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    fired_q[3] <= s2_fire;
    for (int p = 0; p < NumPct; p++) begin
      threshold_q[3][p] <= s2_flags_q[p].threshold;
      rank_q[3][p] <= s2_alarm_q[p].rank;
    end
    for (int k = 4; k <= 9; k++) begin
      fired_q[k] <= fired_q[k-1];
      threshold_q[k] <= threshold_q[k-1];
      rank_q[k] <= rank_q[k-1];
    end
    s3_counts_q   <= s2_counts_q;
    s3_quads_q[0] <= s2_pairs_q[0] + s2_pairs_q[1];
    s3_quads_q[1] <= s2_pairs_q[2] + s2_pairs_q[3];
  end

  // stage 3, probe word total
  always_ff @(posedge clk_i) begin
    s4_counts_q <= s3_counts_q;
    s4_sum_q <= s3_quads_q[0] + s3_quads_q[1];
  end

  // stage 4, marker windows
  window_state_t [NumStreams-1:0][NumPct-1:0] window_state_q;
  word_t [NumStreams-1:0][NumPct-1:0] window_q;
  logic [NumStreams-1:0] window_fresh_q;
  logic [NumStreams-1:0][NumPct-1:0] pending_q;
  window_state_t [NumPct-1:0] s4_state;
  word_t [NumPct-1:0] s4_window;
  logic [NumPct-1:0] s4_answer;
  logic s4_update;
  logic s4_probe;
  logic s4_write;
  logic [IndexW-1:0] s4_stream;

  assign s4_update = valid_q[4] && item_q[4].kind == ItemUpdate;
  assign s4_probe  = valid_q[4] && item_q[4].kind == ItemProbe;
  assign s4_write  = s4_update || s4_probe;
  assign s4_stream = item_q[4].stream[IndexW-1:0];

  always_comb begin
    logic  fresh;
    word_t bin_word;
    lane_t bin_lane;
    fresh = window_fresh_q[s4_stream];
    bin_word = item_q[4].bin[BinW-1:LaneW];
    bin_lane = item_q[4].bin[LaneW-1:0];
    for (int p = 0; p < NumPct; p++) begin
      s4_state[p]  = fresh ? '0 : window_state_q[s4_stream][p];
      s4_window[p] = window_q[s4_stream][p];
      s4_answer[p] = s4_probe && (32'(item_q[4].tag) == p);
      if (s4_update) begin
        if (bin_word < s4_window[p]) begin
          s4_state[p].below = s4_state[p].below + 1'b1;
          s4_state[p].below_end = s4_state[p].below_end + 1'b1;
        end else if (bin_word == s4_window[p]) begin
          s4_state[p].lanes[bin_lane] = s4_state[p].lanes[bin_lane] + 1'b1;
          s4_state[p].below_end = s4_state[p].below_end + 1'b1;
        end
      end else if (s4_answer[p]) begin
        // the answer counts exactly the updates ahead of it, as this state does
        if (item_q[4].word < s4_window[p]) begin
          s4_state[p].below_end = s4_state[p].below;
          s4_state[p].below = s4_state[p].below - s4_sum_q;
        end else begin
          s4_state[p].below = s4_state[p].below_end;
          s4_state[p].below_end = s4_state[p].below_end + s4_sum_q;
        end
        s4_state[p].lanes = s4_counts_q;
        s4_window[p] = item_q[4].word;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_fresh_q <= '1;
      window_q <= '0;
    end else begin
      if (apply_now_i || (valid_q[4] && item_q[4].kind == ItemSwap)) begin
        window_fresh_q <= '1;
      end else if (s4_write) begin
        window_fresh_q[s4_stream] <= 1'b0;
      end
      if (s4_probe) window_q[s4_stream] <= s4_window;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_write) begin
      for (int p = 0; p < NumPct; p++) window_state_q[s4_stream][p] <= s4_state[p];
    end
  end

  // stages 5 to 9: cumulative counts across each window, compared with the rank
  word_t [NumPct-1:0] s9_window;
  lane_t [NumPct-1:0] s9_lane;
  logic  [NumPct-1:0] s9_low;
  logic  [NumPct-1:0] s9_high;
  logic  [NumPct-1:0] s9_zero;

  for (genvar p = 0; p < NumPct; p++) begin : g_window
    klt_pct_window u_window (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (valid_q[4]),
        .lanes_i    (s4_state[p].lanes),
        .below_i    (s4_state[p].below),
        .below_end_i(s4_state[p].below_end),
        .rank_i     (rank_q[4][p]),
        .window_i   (s4_window[p]),
        .window_o   (s9_window[p]),
        .lanes_o    (),
        .cum_o      (),
        .lane_o     (s9_lane[p]),
        .low_o      (s9_low[p]),
        .high_o     (s9_high[p]),
        .zero_o     (s9_zero[p])
    );
  end

  // stage 9, markers, probe wishes and alarm records
  klt_bin_t [NumStreams-1:0][NumPct-1:0] marker_q;
  logic [NumStreams-1:0][NumPct-1:0] wanted_q;
  logic [NumStreams-1:0][NumPct-1:0] up_q;
  logic [NumStreams-1:0][NumPct-1:0] queued_q;
  logic [NumPct-1:0] s9_want;
  logic [NumPct-1:0] s9_up;
  logic [NumPct-1:0] s9_current;
  logic [NumPct-1:0] s9_push;
  logic s9_eval;
  logic s9_swap;
  logic [IndexW-1:0] s9_stream;

  assign s9_eval   = valid_q[9] && (item_q[9].kind == ItemUpdate || item_q[9].kind == ItemProbe);
  assign s9_swap   = valid_q[9] && item_q[9].kind == ItemSwap;
  assign s9_stream = item_q[9].stream[IndexW-1:0];

  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      s9_up[p] = s9_high[p];
      s9_want[p] = !s9_zero[p] && ((s9_low[p] && s9_window[p] != '0) ||
          (s9_high[p] && s9_window[p] != word_t'(LastWord)));
      s9_current[p] = !pending_q[s9_stream][p] && (s9_window[p] == window_q[s9_stream][p]);
      s9_push[p] = s9_eval && s9_current[p] && s9_want[p] && !queued_q[s9_stream][p];
    end
  end

  // probe request queues, one per percentile, each stream at most once
  logic [NumPct-1:0] req_room;
  logic [NumPct-1:0] req_pop_valid;
  logic [NumPct-1:0] req_pop;
  logic [NumPct-1:0][IndexW-1:0] req_stream;
  logic [NumPct-1:0] req_issue;
  logic [PctIdxW-1:0] rr_q;
  logic [NumPct-1:0] pick;
  logic probe_load;

  for (genvar p = 0; p < NumPct; p++) begin : g_req
    klt_fifo #(
        .Width(IndexW),
        .Depth(NumStreams)
    ) u_req_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(s9_push[p]),
        .push_ready_o(req_room[p]),
        .push_data_i (s9_stream),
        .pop_valid_o (req_pop_valid[p]),
        .pop_ready_i (req_pop[p]),
        .pop_data_o  (req_stream[p]),
        .count_o     ()
    );

    assign req_issue[p] = req_pop_valid[p] && wanted_q[req_stream[p]][p] &&
        !pending_q[req_stream[p]][p];
  end

  // round robin among the queue heads that still want a probe
  always_comb begin
    pick = '0;
    for (int k = NumPct - 1; k >= 0; k--) begin
      int unsigned p;
      p = (int'(rr_q) + k) % NumPct;
      if (req_issue[p]) pick = NumPct'(1) << p;
    end
  end

  assign probe_load = !probe_valid_o || probe_ready_i;

  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      // a head that no longer wants a probe is dropped without waiting
      req_pop[p] = req_pop_valid[p] && (!req_issue[p] || (pick[p] && probe_load));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_valid_o <= 1'b0;
      probe_o <= '0;
      rr_q <= '0;
      pending_q <= '0;
      wanted_q <= '0;
      up_q <= '0;
      queued_q <= '0;
      marker_q <= '0;
      markers_o <= '0;
    end else begin
      if (probe_load) probe_valid_o <= 1'b0;

      // answers
      if (s4_probe) pending_q[s4_stream][item_q[4].tag] <= 1'b0;
      if (s4_probe) wanted_q[s4_stream][item_q[4].tag] <= 1'b0;

      // wishes from evaluations of the current window
      if (s9_eval) begin
        for (int p = 0; p < NumPct; p++) begin
          if (!s9_zero[p]) marker_q[s9_stream][p] <= {s9_window[p], s9_lane[p]};
          if (s9_current[p]) begin
            wanted_q[s9_stream][p] <= s9_want[p];
            up_q[s9_stream][p] <= s9_up[p];
          end
          if (s9_push[p]) queued_q[s9_stream][p] <= 1'b1;
        end
      end

      for (int p = 0; p < NumPct; p++) begin
        if (req_pop[p]) queued_q[req_stream[p]][p] <= 1'b0;
        if (pick[p] && probe_load) begin
          probe_valid_o <= 1'b1;
          probe_o.stream <= StreamW'(req_stream[p]);
          probe_o.tag <= PctIdxW'(p);
          probe_o.word <= up_q[req_stream[p]][p] ? window_q[req_stream[p]][p] + 1'b1 :
              window_q[req_stream[p]][p] - 1'b1;
          pending_q[req_stream[p]][p] <= 1'b1;
          wanted_q[req_stream[p]][p] <= 1'b0;
          rr_q <= (p == NumPct - 1) ? '0 : PctIdxW'(p + 1);
        end
      end

      if (s9_swap) begin
        for (int s = 0; s < NumStreams; s++) markers_o[s] <= marker_q[s];
      end
    end
  end

  // host lane, reading the same state at the same stages as an item in the main lane, so it
  // sees every item ahead of the one beside it
  logic [NumStages:1] host_valid_q;
  logic [NumStages:1][StreamW-1:0] host_lane_stream_q;
  logic [NumStages:1][PctIdxW-1:0] host_lane_pct_q;
  logic [NumStages:2] host_lane_outside_q;
  count_t [NumStages:2] host_lane_count_q;
  rank_t [NumStages:2] host_lane_rank_q;
  logic [IndexW-1:0] host_s1_stream;
  logic host_s1_fresh;
  rank_t host_s1_rank;
  logic [IndexW-1:0] host_s4_stream;
  window_state_t host_s4_state;
  word_t host_s4_window;
  word_t host_s9_window;
  lanes_t host_s9_lanes;
  lanes_t host_s9_cum;
  lane_t host_s9_lane;
  logic host_s9_zero;
  logic [IndexW-1:0] host_s9_stream;
  klt_bin_t host_s9_marker;

  assign host_s1_stream = host_lane_stream_q[1][IndexW-1:0];
  assign host_s1_fresh = alarm_fresh_q[host_s1_stream] || (32'(host_lane_stream_q[1]) >= NumStreams);
  assign host_s4_stream = host_lane_stream_q[4][IndexW-1:0];
  assign host_s9_stream = host_lane_stream_q[9][IndexW-1:0];

  // the percentile picks among the mapped entries only
  always_comb begin
    host_s1_rank   = '0;
    host_s4_state  = '0;
    host_s4_window = '0;
    host_s9_marker = '0;
    for (int p = 0; p < NumPct; p++) begin
      if (host_lane_pct_q[1] == PctIdxW'(p)) host_s1_rank = alarm_state_q[host_s1_stream][p].rank;
      if (host_lane_pct_q[4] == PctIdxW'(p)) begin
        if (!window_fresh_q[host_s4_stream]) host_s4_state = window_state_q[host_s4_stream][p];
        host_s4_window = window_q[host_s4_stream][p];
      end
      if (host_lane_pct_q[9] == PctIdxW'(p)) host_s9_marker = marker_q[host_s9_stream][p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) host_valid_q <= '0;
    else host_valid_q <= {host_valid_q[NumStages-1:1], host_inject};
  end

  always_ff @(posedge clk_i) begin
    host_lane_stream_q[1] <= host_stream_q;
    host_lane_pct_q[1] <= host_pct_q;
    for (int k = 2; k <= NumStages; k++) begin
      host_lane_stream_q[k] <= host_lane_stream_q[k-1];
      host_lane_pct_q[k] <= host_lane_pct_q[k-1];
    end

    // stage 1, count and rank
    host_lane_outside_q[2] <= (32'(host_lane_stream_q[1]) >= NumStreams);
    host_lane_count_q[2] <= host_s1_fresh ? '0 : stream_count_q[host_s1_stream];
    host_lane_rank_q[2] <= host_s1_fresh ? '0 : host_s1_rank;
    for (int k = 3; k <= NumStages; k++) begin
      host_lane_outside_q[k] <= host_lane_outside_q[k-1];
      host_lane_count_q[k] <= host_lane_count_q[k-1];
      host_lane_rank_q[k] <= host_lane_rank_q[k-1];
    end
  end

  // stages 5 to 9, the one window asked for
  klt_pct_window u_host_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (host_valid_q[4]),
      .lanes_i    (host_s4_state.lanes),
      .below_i    (host_s4_state.below),
      .below_end_i(host_s4_state.below_end),
      .rank_i     (host_lane_rank_q[4]),
      .window_i   (host_s4_window),
      .window_o   (host_s9_window),
      .lanes_o    (host_s9_lanes),
      .cum_o      (host_s9_cum),
      .lane_o     (host_s9_lane),
      .low_o      (),
      .high_o     (),
      .zero_o     (host_s9_zero)
  );

  // host answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_conv_valid_o <= 1'b0;
      host_conv_o <= '0;
    end else begin
      if (host_conv_ready_i) host_conv_valid_o <= 1'b0;
      if (host_valid_q[9]) begin
        host_conv_valid_o <= 1'b1;
        host_conv_o.stream <= host_lane_stream_q[9];
        host_conv_o.pct <= host_lane_pct_q[9];
        host_conv_o.empty <= (host_lane_count_q[9] == '0) || host_lane_outside_q[9];
        host_conv_o.rank <= host_lane_rank_q[9];
        if (host_s9_zero) begin
          host_conv_o.bin <= host_s9_marker;
          host_conv_o.below <= '0;
          host_conv_o.bin_count <= '0;
        end else begin
          host_conv_o.bin <= {host_s9_window, host_s9_lane};
          host_conv_o.below <= host_s9_cum[host_s9_lane];
          host_conv_o.bin_count <= host_s9_lanes[host_s9_lane];
        end
      end
    end
  end

  // alarm records, one queue per percentile
  klt_alarm_t [NumPct-1:0] record;
  logic [NumPct-1:0] rec_push;
  logic [NumPct-1:0] rec_ready;
  logic [NumPct-1:0] rec_valid;
  logic [NumPct-1:0] rec_pop;
  klt_alarm_t [NumPct-1:0] rec_head;
  logic [PctIdxW-1:0] rec_rr_q;
  logic [1:0] drops;

  always_comb begin
    drops = '0;
    for (int p = 0; p < NumPct; p++) begin
      record[p] = '0;
      record[p].ts = item_q[9].ts;
      record[p].key = item_q[9].key;
      record[p].msg_idx = item_q[9].msg_idx;
      record[p].count = item_q[9].count;
      record[p].marker = {s9_window[p], s9_lane[p]};
      record[p].threshold = threshold_q[9][p];
      record[p].interval = item_q[9].interval;
      record[p].pct = PctIdxW'(p);
      record[p].stream = item_q[9].stream;
      rec_push[p] = valid_q[9] && fired_q[9][p];
      if (rec_push[p] && !rec_ready[p]) drops = drops + 1'b1;
    end
  end

  for (genvar p = 0; p < NumPct; p++) begin : g_rec
    klt_fifo #(
        .Width($bits(klt_alarm_t)),
        .Depth(AlarmFifoDepth)
    ) u_rec_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(rec_push[p]),
        .push_ready_o(rec_ready[p]),
        .push_data_i (record[p]),
        .pop_valid_o (rec_valid[p]),
        .pop_ready_i (rec_pop[p]),
        .pop_data_o  (rec_head[p]),
        .count_o     ()
    );
  end

  always_comb begin
    rec_pop = '0;
    for (int k = NumPct - 1; k >= 0; k--) begin
      int unsigned p;
      p = (int'(rec_rr_q) + k) % NumPct;
      if (rec_valid[p]) rec_pop = NumPct'(1) << p;
    end
  end

  always_comb begin
    alarm_valid_o = 1'b0;
    alarm_o = '0;
    for (int p = 0; p < NumPct; p++) begin
      if (rec_pop[p]) begin
        alarm_valid_o = 1'b1;
        alarm_o = rec_head[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_rr_q <= '0;
    end else begin
      for (int p = 0; p < NumPct; p++) begin
        if (rec_pop[p]) rec_rr_q <= (p == NumPct - 1) ? '0 : PctIdxW'(p + 1);
      end
    end
  end

  assign cnt_o.miss = 1'b0;
  assign cnt_o.alarm = alarm_valid_o;
  assign cnt_o.alarm_drop = 2'(drops);

`ifndef SYNTHESIS
  // probe handshake and ownership
  a_probe_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_o && !probe_ready_i |=> probe_valid_o && $stable(
      probe_o
  ));
  a_probe_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_o |-> 32'(probe_o.stream) < NumStreams && 32'(probe_o.tag) < NumPct);
  a_answer_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_probe |-> pending_q[s4_stream][item_q[4].tag]);
  a_answer_adjacent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_probe |-> item_q[4].word == window_q[s4_stream][item_q[4].tag] + 1'b1 ||
      item_q[4].word == window_q[s4_stream][item_q[4].tag] - 1'b1);
  a_host_one_in_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({host_inject, host_valid_q}));
  a_host_answer_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_valid_q[9] |-> !host_conv_valid_o);
  a_host_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_conv_valid_o && !host_conv_ready_i |=> host_conv_valid_o && $stable(
      host_conv_o
  ));

  // one record leaves per cycle, and a request queue never overflows
  a_one_alarm_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rec_pop));
  a_request_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (s9_push & ~req_room) == '0);
`endif

endmodule
