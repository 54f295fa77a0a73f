module klt_pct_tracker
  import klt_pkg::*;
  import klt_pct_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             hupd_valid_i,
    input  klt_hupd_t                                        hupd_i,
    output logic                                             probe_valid_o,
    input  logic                                             probe_ready_i,
    output klt_probe_t                                       probe_o,
    input  klt_tb_out_t                                      tb_i,
    input  logic                                             apply_now_i,
    input  logic                                             cfg_wr_valid_i,
    output logic                                             cfg_wr_ready_o,
    input  klt_cfg_wr_t                                      cfg_wr_i,
    input  logic                                             cfg_rd_valid_i,
    output logic                                             cfg_rd_ready_o,
    input  klt_cfg_addr_t                                    cfg_rd_addr_i,
    output logic                                             cfg_rd_rvalid_o,
    output logic             [          31:0]                cfg_rd_rdata_o,
    input  logic                                             snap_rd_valid_i,
    input  logic             [   StreamW-1:0]                snap_rd_stream_i,
    output logic                                             snap_rd_rvalid_o,
    output klt_pct_snap_t                                    snap_rd_data_o,
    output logic                                             alarm_valid_o,
    output klt_alarm_t                                       alarm_o,
    output logic             [MaxStreams-1:0][NumPctFmt-1:0] alarm_set_o,
    input  logic                                             host_marker_valid_i,
    input  logic             [   StreamW-1:0]                host_marker_stream_i,
    input  logic             [   PctIdxW-1:0]                host_marker_pct_i,
    output logic                                             host_conv_valid_o,
    input  logic                                             host_conv_ready_i,
    output klt_conv_req_t                                    host_conv_o,
    output klt_tracker_cnt_t                                 cnt_o
);

  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned NumPct = NumPctFmt;
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned LastWord = WordsPerStream - 1;
  localparam int unsigned AlarmFifoDepth = 4;
  localparam int unsigned NumThreshSources = klt_pct_thresh_sources(NumStreams);
  localparam int unsigned ProbesInFlight = 4;
  localparam logic [NumPct-1:0][QFracW-1:0] PctQReset = {24'hffbe77, 24'hfd70a4, 24'h800000};

  typedef klt_pct_count_t count_t;
  typedef klt_pct_lanes_t lanes_t;
  typedef klt_pct_word_t word_t;
  typedef klt_pct_lane_t lane_t;
  typedef klt_pct_rank_t rank_t;
  typedef klt_pct_window_t window_state_t;
  typedef klt_pct_row_t row_t;

  typedef enum logic [1:0] {
    ItemUpdate = 2'd0,
    ItemProbe  = 2'd1,
    ItemSwap   = 2'd2
  } item_kind_e;

  // fields that travel with an item through every stage
  typedef struct packed {
    item_kind_e kind;
    logic apply;
    logic [NumPct-1:0] replace;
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

  // stage 0, classify
  klt_thresh_t [NumPct-1:0] s2_thresh;
  klt_thresh_t [NumThreshSources-1:0][NumPct-1:0] s2_thresh_src;
  logic [NumThreshSources-1:0] s2_thresh_pick;
  logic [NumPct-1:0][QFracW-1:0] q_active;
  logic [NumPct-1:0] q_change;
  logic in_lookup;
  logic in_swap_apply;
  logic in_valid;
  item_t in_item;
  logic in_stream_ok;
  logic [IndexW-1:0] in_stream;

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
      for (int p = 0; p < NumPct; p++) begin
        in_item.replace[p] = hupd_i.kind == HupdSwap && hupd_i.apply && q_change[p];
      end
      in_item.interval = hupd_i.interval;
      in_item.stream = hupd_i.stream;
      in_item.bin = hupd_i.bin;
      in_item.count = hupd_i.count;
      in_item.word = (hupd_i.kind == HupdUpdate) ? hupd_i.bin[BinW-1:LaneW] : hupd_i.word;
      in_item.tag = hupd_i.probe_tag;
      in_item.key = hupd_i.key;
      in_item.ts = hupd_i.ts;
      in_item.msg_idx = hupd_i.msg_idx;
    end
  end

  // updates for streams outside the configured range are dropped here
  assign in_stream_ok = (in_item.kind == ItemSwap) || (32'(in_item.stream) < NumStreams);
  assign in_stream = (32'(in_item.stream) < NumStreams) ? in_item.stream[IndexW-1:0] : '0;


  assign in_lookup = in_valid && in_item.kind == ItemUpdate && in_stream_ok;
  assign in_swap_apply = in_valid && in_item.kind == ItemSwap && in_item.apply;

  // percentiles and thresholds, shadowed for the host and applied at swaps

  klt_pct_cfg #(
      .Cfg   (Cfg),
      .QReset(PctQReset)
  ) u_cfg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tb_i           (tb_i),
      .apply_now_i    (apply_now_i),
      .cfg_wr_valid_i (cfg_wr_valid_i),
      .cfg_wr_ready_o (cfg_wr_ready_o),
      .cfg_wr_i       (cfg_wr_i),
      .cfg_rd_valid_i (cfg_rd_valid_i),
      .cfg_rd_ready_o (cfg_rd_ready_o),
      .cfg_rd_addr_i  (cfg_rd_addr_i),
      .cfg_rd_rvalid_o(cfg_rd_rvalid_o),
      .cfg_rd_rdata_o (cfg_rd_rdata_o),
      .lookup_valid_i (in_lookup),
      .lookup_stream_i(in_stream),
      .swap_apply_i   (in_swap_apply),
      .thresh_o       (s2_thresh),
      .thresh_src_o   (s2_thresh_src),
      .thresh_pick_o  (s2_thresh_pick),
      .q_o            (q_active),
      .q_change_o     (q_change)
  );


  // pipeline registers
  localparam int unsigned NumStages = 9;

  logic [NumStages:1] valid_q;
  item_t [NumStages:1] item_q;

  logic [NumPct-1:0][QFracW-1:0] s1_step_q;
  lanes_t s1_counts_q;
  logic [BinsPerWord/2-1:0][CountW-1:0] s2_pairs_q;
  lanes_t s2_counts_q;
  logic [1:0][CountW-1:0] s3_quads_q;
  lanes_t s3_counts_q;
  count_t s4_sum_q;
  count_t s4_sum_less_q;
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
    s1_step_q   <= q_active;
    s1_counts_q <= hupd_i.word_counts;
  end

  // stages 1 and 2, ranks, threshold counts and the alarm decision
  logic s1_update;
  logic s1_swap;
  logic s2_update;
  logic s2_swap;
  logic [NumPct-1:0] s2_fire;
  rank_t [NumPct-1:0] s2_rank;
  logic [IndexW-1:0] host_rank_stream;
  logic [PctIdxW-1:0] host_rank_pct;
  logic host_rank_fresh;
  rank_t host_rank;
  count_t host_count;

  assign s1_update = valid_q[1] && item_q[1].kind == ItemUpdate;
  assign s1_swap   = valid_q[1] && item_q[1].kind == ItemSwap;
  assign s2_update = valid_q[2] && item_q[2].kind == ItemUpdate;
  assign s2_swap   = valid_q[2] && item_q[2].kind == ItemSwap;

  klt_pct_alarm #(
      .NumStreams(NumStreams)
  ) u_alarm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apply_now_i  (apply_now_i),
      .in_stream_i  (in_stream),
      .s1_update_i  (s1_update),
      .s1_swap_i    (s1_swap),
      .s1_outside_i (item_q[1].outside),
      .s1_stream_i  (item_q[1].stream[IndexW-1:0]),
      .s1_count_i   (item_q[1].count),
      .step_i       (s1_step_q),
      .s2_update_i  (s2_update),
      .s2_swap_i    (s2_swap),
      .s2_stream_i  (item_q[2].stream[IndexW-1:0]),
      .s2_bin_i     (item_q[2].bin),
      .s2_count_i   (item_q[2].count),
      .thresh_src_i (s2_thresh_src),
      .thresh_pick_i(s2_thresh_pick),
      .rank_o       (s2_rank),
      .fire_o       (s2_fire),
      .alarm_set_o  (alarm_set_o),
      .host_stream_i(host_rank_stream),
      .host_pct_i   (host_rank_pct),
      .host_fresh_o (host_rank_fresh),
      .host_rank_o  (host_rank),
      .host_count_o (host_count)
  );

  always_ff @(posedge clk_i) begin
    s2_counts_q <= s1_counts_q;
    for (int i = 0; i < BinsPerWord / 2; i++) begin
      s2_pairs_q[i] <= s1_counts_q[2*i] + s1_counts_q[2*i+1];
    end
    fired_q[3] <= s2_fire;
    for (int p = 0; p < NumPct; p++) begin
      threshold_q[3][p] <= s2_thresh[p].threshold;
      rank_q[3][p] <= s2_rank[p];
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
    s4_sum_less_q <= s3_quads_q[0] + s3_quads_q[1] - 1'b1;
  end

  // stage 4, marker windows, with the state of every stream in a ram
  localparam int unsigned RowW = NumPct * $bits(window_state_t);
  localparam int unsigned RamLatency = klt_ram_latency(NumStreams, RowW);
  localparam int unsigned ReadStage = 4 - RamLatency;
  localparam int unsigned HostFwdDepth = RamLatency + 1;

  word_t [NumStreams-1:0][NumPct-1:0] window_q;
  logic [NumStreams-1:0][NumPct-1:0] placed_q;
  logic [NumStreams-1:0] window_fresh_q;
  logic [NumStreams-1:0][WordsPerStream-1:0] occupied_q;
  logic [NumPct-1:0] replace_now;
  logic [NumPct-1:0] replace;
  logic restart;
  logic ram_re;
  logic [IndexW-1:0] ram_raddr;
  logic [RowW-1:0] ram_rdata;
  row_t s4_read;
  window_state_t [NumPct-1:0] s4_state;
  word_t [NumPct-1:0] s4_window;
  logic [NumPct-1:0] s4_place;
  logic [NumPct-1:0] s4_take;
  logic s4_update;
  logic s4_probe;
  logic s4_write;
  logic [IndexW-1:0] s4_stream;
  logic [PctIdxW-1:0] s4_tag;
  logic [NumPct-1:0] s4_skip;

  assign s4_update = valid_q[4] && item_q[4].kind == ItemUpdate;
  assign s4_probe = valid_q[4] && item_q[4].kind == ItemProbe;
  assign s4_write = s4_update || s4_probe;
  assign s4_stream = item_q[4].stream[IndexW-1:0];
  assign s4_tag = item_q[4].tag;

  // a new percentile fraction drops the marker, and the next sample places it again
  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      replace_now[p] = apply_now_i && q_change[p];
      replace[p] = replace_now[p] ||
          (valid_q[4] && item_q[4].kind == ItemSwap && item_q[4].replace[p]);
    end
  end

  assign ram_re = valid_q[ReadStage] && item_q[ReadStage].kind != ItemSwap;
  assign ram_raddr = item_q[ReadStage].stream[IndexW-1:0];

  klt_ram_1r1w #(
      .Depth(NumStreams),
      .Width(RowW)
  ) u_window_ram (
      .clk_i  (clk_i),
      .we_i   (s4_write),
      .waddr_i(s4_stream),
      .wdata_i(RowW'(s4_state)),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // read-modify-write forwarding of the writes a read can miss, one deeper for the host lane
  logic [HostFwdDepth:1] fwd_valid_q;
  logic [HostFwdDepth:1][IndexW-1:0] fwd_stream_q;
  row_t [HostFwdDepth:1] fwd_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fwd_valid_q <= '0;
    else fwd_valid_q <= HostFwdDepth'({fwd_valid_q, s4_write});
  end

  always_ff @(posedge clk_i) begin
    fwd_stream_q[1] <= s4_stream;
    fwd_row_q[1] <= s4_state;
    for (int k = 2; k <= HostFwdDepth; k++) begin
      fwd_stream_q[k] <= fwd_stream_q[k-1];
      fwd_row_q[k] <= fwd_row_q[k-1];
    end
  end

  // stage 3, the forwarding matches and the stream's flop state are found a cycle early,
  // to keep the compares and wide muxes out of stage 4
  logic same_prev_q;
  logic [RamLatency:0] source_q;
  word_t [NumPct-1:0] look_window_q;
  logic [NumPct-1:0] look_placed_q;
  logic [WordsPerStream-1:0] look_occupied_q;
  logic [IndexW-1:0] s3_stream;

  assign s3_stream = item_q[3].stream[IndexW-1:0];

  always_ff @(posedge clk_i) begin
    logic [RamLatency:1] hit;
    logic fresh;
    hit[1] = s4_write && (s4_stream == s3_stream);
    for (int k = 2; k <= RamLatency; k++) begin
      hit[k] = fwd_valid_q[k-1] && (fwd_stream_q[k-1] == s3_stream);
    end
    fresh = restart || (window_fresh_q[s3_stream] && !hit[1]);

    // one-hot source of the stage 4 state: the ram, a forwarded write, or none for zero
    source_q <= '0;
    if (!fresh) begin
      source_q[0] <= 1'b1;
      for (int k = RamLatency; k >= 1; k--) begin
        if (hit[k]) source_q <= (RamLatency + 1)'(1) << k;
      end
    end
    same_prev_q <= hit[1];
    look_window_q <= window_q[s3_stream];
    look_placed_q <= placed_q[s3_stream];
    look_occupied_q <= occupied_q[s3_stream];
  end

  // what the previous cycle changed after that read
  logic restart_q;
  logic [NumPct-1:0] replaced_q;
  logic prev_update_q;
  word_t prev_word_q;
  word_t [NumPct-1:0] prev_window_q;
  logic [NumPct-1:0] prev_placed_q;
  logic same_prev;
  word_t [NumPct-1:0] cur_window;
  logic [NumPct-1:0] cur_placed;
  logic [WordsPerStream-1:0] cur_occupied;

  assign restart = apply_now_i || (valid_q[4] && item_q[4].kind == ItemSwap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q  <= 1'b0;
      replaced_q <= '0;
    end else begin
      restart_q  <= restart;
      replaced_q <= replace;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_update_q <= s4_update;
    prev_word_q   <= item_q[4].bin[BinW-1:LaneW];
    prev_window_q <= s4_window;
    prev_placed_q <= cur_placed | s4_place;
  end

  assign same_prev = same_prev_q;

  always_comb begin
    s4_read = source_q[0] ? row_t'(ram_rdata) : '0;
    for (int k = 1; k <= RamLatency; k++) begin
      if (source_q[k]) s4_read = s4_read | fwd_row_q[k];
    end
  end

  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      cur_window[p] = same_prev ? prev_window_q[p] : look_window_q[p];
      cur_placed[p] = (same_prev ? prev_placed_q[p] : look_placed_q[p]) && !replaced_q[p];
    end
    cur_occupied = look_occupied_q;
    if (same_prev && prev_update_q) cur_occupied[prev_word_q] = 1'b1;
    if (restart_q) cur_occupied = '0;
  end

  // every word a taken answer or update passes over must be empty in this interval
  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      logic [WordsPerStream-1:0] between;
      for (int k = 0; k < WordsPerStream; k++) begin
        between[k] = (word_t'(k) > cur_window[p] && word_t'(k) < item_q[4].word) ||
            (word_t'(k) < cur_window[p] && word_t'(k) > item_q[4].word);
      end
      s4_skip[p] = (cur_occupied & between) == '0;
    end
  end

  // the two shifted counts of the answered percentile, ahead of the decision
  window_state_t [NumPct-1:0] s4_base;
  count_t shift_up_end;
  count_t shift_down_below;

  always_comb begin
    s4_base = s4_read;
    shift_up_end = s4_base[32'(s4_tag)%NumPct].below_end + s4_sum_q;
    shift_down_below = s4_base[32'(s4_tag)%NumPct].below - s4_sum_q;
  end

  always_comb begin
    word_t bin_word;
    lane_t bin_lane;
    bin_word = item_q[4].bin[BinW-1:LaneW];
    bin_lane = item_q[4].bin[LaneW-1:0];
    for (int p = 0; p < NumPct; p++) begin
      rank_t rank;
      logic  rank_nz;
      logic  beyond_up;
      logic  beyond_down;
      logic  beyond_down_after;
      logic  pass_up;
      logic  pass_down;
      logic  jump_up;
      logic  jump_down;
      rank = rank_q[4][p];
      rank_nz = (rank.whole != '0) || (rank.frac != '0);
      s4_state[p] = s4_base[p];
      s4_window[p] = cur_window[p];
      s4_place[p] = s4_update && !cur_placed[p];
      s4_take[p] = 1'b0;

      // the percentile lies above the window, or below it
      beyond_up = (s4_base[p].below_end < rank.whole) ||
          (s4_base[p].below_end == rank.whole && rank.frac != '0);
      beyond_down = rank_nz && ((s4_base[p].below > rank.whole) ||
          (s4_base[p].below == rank.whole && rank.frac == '0));
      pass_up = s4_skip[p] && (item_q[4].word > cur_window[p]);
      pass_down = s4_skip[p] && (item_q[4].word < cur_window[p]);

      // an update below the window raises the count below by one before the compare
      beyond_down_after = rank_nz && ((s4_base[p].below >= rank.whole) ||
          (s4_base[p].below + 1'b1 == rank.whole && rank.frac == '0));
      jump_up = cur_placed[p] && pass_up && beyond_up;
      jump_down = cur_placed[p] && pass_down && beyond_down_after;

      if (s4_place[p]) begin
        // the stream's only sample, so the window is exact at its word
        s4_state[p] = '0;
        s4_state[p].lanes[bin_lane] = CountW'(1);
        s4_state[p].below_end = CountW'(1);
        s4_window[p] = bin_word;
      end else if (s4_update && (jump_up || jump_down)) begin
        // the update's own word is the next occupied one toward the percentile, so the window
        // moves there at once, counted from the word the engine sends with the update
        if (jump_down) begin
          s4_state[p].below = s4_base[p].below - s4_sum_less_q;
          s4_state[p].below_end = s4_base[p].below + 1'b1;
        end else begin
          s4_state[p].below = s4_base[p].below_end;
          s4_state[p].below_end = s4_base[p].below_end + s4_sum_q;
        end
        s4_state[p].lanes = s4_counts_q;
        s4_window[p] = bin_word;
      end else if (s4_update) begin
        if (bin_word < cur_window[p]) begin
          s4_state[p].below = s4_base[p].below + 1'b1;
          s4_state[p].below_end = s4_base[p].below_end + 1'b1;
        end else if (bin_word == cur_window[p]) begin
          s4_state[p].lanes[bin_lane] = s4_base[p].lanes[bin_lane] + 1'b1;
          s4_state[p].below_end = s4_base[p].below_end + 1'b1;
        end
      end else if (s4_probe && s4_tag == PctIdxW'(p)) begin
        // only the next occupied word toward the percentile is taken, the rest of a run is dropped
        s4_take[p] = cur_placed[p] && ((pass_up && beyond_up) || (pass_down && beyond_down));
        if (s4_take[p] && pass_down) begin
          s4_state[p].below_end = s4_base[p].below;
          s4_state[p].below = shift_down_below;
        end else if (s4_take[p]) begin
          s4_state[p].below = s4_base[p].below_end;
          s4_state[p].below_end = shift_up_end;
        end
        if (s4_take[p]) begin
          s4_state[p].lanes = s4_counts_q;
          s4_window[p] = item_q[4].word;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_fresh_q <= '1;
      window_q <= '0;
      placed_q <= '0;
      occupied_q <= '0;
    end else begin
      if (restart) begin
        window_fresh_q <= '1;
        occupied_q <= '0;
      end else begin
        if (s4_write) window_fresh_q[s4_stream] <= 1'b0;
        if (s4_update) occupied_q[s4_stream][item_q[4].bin[BinW-1:LaneW]] <= 1'b1;
      end
      if (s4_write) window_q[s4_stream] <= s4_window;
      for (int p = 0; p < NumPct; p++) begin
        if (replace[p]) begin
          for (int s = 0; s < NumStreams; s++) placed_q[s][p] <= 1'b0;
        end else if (s4_place[p]) begin
          placed_q[s4_stream][p] <= 1'b1;
        end
      end
    end
  end

  // stage 5, whether a taken answer leaves the percentile still beyond the window
  logic s5_answer_q;
  logic s5_take_q;
  logic s5_down_q;
  logic [IndexW-1:0] s5_stream_q;
  logic [PctIdxW-1:0] s5_tag_q;
  count_t s5_below_q;
  count_t s5_below_end_q;
  rank_t s5_rank_q;
  logic s5_stop;
  logic s5_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s5_answer_q <= 1'b0;
    else s5_answer_q <= s4_probe;
  end

  always_ff @(posedge clk_i) begin
    int unsigned p;
    p = 32'(s4_tag) % NumPct;
    s5_take_q <= s4_take[p];
    s5_down_q <= (item_q[4].word < cur_window[p]);
    s5_stream_q <= s4_stream;
    s5_tag_q <= s4_tag;
    s5_below_q <= shift_down_below;
    s5_below_end_q <= shift_up_end;
    s5_rank_q <= rank_q[4][p];
  end

  always_comb begin
    logic still;
    if (s5_down_q) begin
      still = (s5_rank_q.whole != '0 || s5_rank_q.frac != '0) &&
          ((s5_below_q > s5_rank_q.whole) ||
          (s5_below_q == s5_rank_q.whole && s5_rank_q.frac == '0));
    end else begin
      still = (s5_below_end_q < s5_rank_q.whole) ||
          (s5_below_end_q == s5_rank_q.whole && s5_rank_q.frac != '0);
    end
    s5_stop = s5_answer_q && (!s5_take_q || !still);
    s5_go   = s5_answer_q && s5_take_q && still;
  end

  // stages 5 to 9: cumulative counts across each window, compared with the rank
  word_t [NumPct-1:0] s9_window;
  lane_t [NumPct-1:0] s9_lane;
  logic  [NumPct-1:0] s9_low;
  logic  [NumPct-1:0] s9_high;
  logic  [NumPct-1:0] s9_zero;

  // a swap reads no row and carries whatever the ram last gave, so only updates and probe
  // answers count as window items
  for (genvar p = 0; p < NumPct; p++) begin : g_window
    klt_pct_window u_window (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (s4_write),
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
  logic [NumPct-1:0] s9_wish;
  logic s9_eval;
  logic s9_swap;
  logic [IndexW-1:0] s9_stream;

  assign s9_eval   = valid_q[9] && (item_q[9].kind == ItemUpdate || item_q[9].kind == ItemProbe);
  assign s9_swap   = valid_q[9] && item_q[9].kind == ItemSwap;
  assign s9_stream = item_q[9].stream[IndexW-1:0];

  // a wish counts only while its window is still the marker's
  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      s9_wish[p] = !s9_zero[p] && placed_q[s9_stream][p] &&
          (s9_window[p] == window_q[s9_stream][p]) &&
          ((s9_low[p] && s9_window[p] != '0) ||
          (s9_high[p] && s9_window[p] != word_t'(LastWord)));
    end
  end

  klt_pct_probe #(
      .NumStreams(NumStreams),
      .InFlight  (ProbesInFlight)
  ) u_probe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .occupied_i     (occupied_q),
      .wish_valid_i   (s9_eval),
      .wish_stream_i  (s9_stream),
      .wish_i         (s9_wish),
      .wish_up_i      (s9_high),
      .wish_window_i  (s9_window),
      .answer_valid_i (s4_probe),
      .answer_stream_i(s4_stream),
      .answer_pct_i   (s4_tag),
      .stop_valid_i   (s5_stop),
      .stop_stream_i  (s5_stream_q),
      .stop_pct_i     (s5_tag_q),
      .stop_up_i      (!s5_down_q),
      .go_valid_i     (s5_go),
      .go_stream_i    (s5_stream_q),
      .go_pct_i       (s5_tag_q),
      .cancel_i       (replace),
      .probe_valid_o  (probe_valid_o),
      .probe_ready_i  (probe_ready_i),
      .probe_o        (probe_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_q <= '0;
    end else if (s9_eval) begin
      for (int p = 0; p < NumPct; p++) begin
        if (!s9_zero[p]) marker_q[s9_stream][p] <= {s9_window[p], s9_lane[p]};
      end
    end
  end

  // markers and q of each finished interval, read by the scan one stream at a time
  klt_pct_snapshot #(
      .NumStreams(NumStreams),
      .QReset    (PctQReset)
  ) u_snapshot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .swap_i     (in_valid && in_item.kind == ItemSwap),
      .q_i        (q_active),
      .capture_i  (s9_swap),
      .markers_i  (marker_q),
      .rd_valid_i (snap_rd_valid_i),
      .rd_stream_i(snap_rd_stream_i),
      .rd_rvalid_o(snap_rd_rvalid_o),
      .rd_data_o  (snap_rd_data_o)
  );

  // host marker requests
  klt_pct_host #(
      .NumStreams(NumStreams),
      .RamLatency(RamLatency)
  ) u_host (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .marker_valid_i (host_marker_valid_i),
      .marker_stream_i(host_marker_stream_i),
      .marker_pct_i   (host_marker_pct_i),
      .conv_valid_o   (host_conv_valid_o),
      .conv_ready_i   (host_conv_ready_i),
      .conv_o         (host_conv_o),
      .rank_stream_o  (host_rank_stream),
      .rank_pct_o     (host_rank_pct),
      .rank_fresh_i   (host_rank_fresh),
      .rank_i         (host_rank),
      .count_i        (host_count),
      .restart_i      (restart),
      .window_fresh_i (window_fresh_q),
      .window_i       (window_q),
      .prev_window_i  (prev_window_q),
      .write_i        (s4_write),
      .write_stream_i (s4_stream),
      .fwd_valid_i    (fwd_valid_q),
      .fwd_stream_i   (fwd_stream_q),
      .fwd_row_i      (fwd_row_q),
      .marker_i       (marker_q),
      .busy_o         ()
  );

  // alarm records
  klt_alarm_t [NumPct-1:0] record;
  logic [NumPct-1:0] rec_push;
  logic [1:0] drops;

  always_comb begin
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
    end
  end

  klt_pct_records #(
      .Depth(AlarmFifoDepth)
  ) u_records (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (rec_push),
      .record_i     (record),
      .alarm_valid_o(alarm_valid_o),
      .alarm_o      (alarm_o),
      .drops_o      (drops)
  );

  assign cnt_o.miss = 1'b0;
  assign cnt_o.alarm = alarm_valid_o;
  assign cnt_o.alarm_drop = drops;

`ifndef SYNTHESIS
  // probe handshake and answers
  a_probe_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_o && !probe_ready_i |=> probe_valid_o && $stable(
      probe_o
  ));
  a_probe_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_o |-> 32'(probe_o.stream) < NumStreams && 32'(probe_o.tag) < NumPct);
  a_answer_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_probe |-> 32'(s4_tag) < NumPct);

  // the early reads and the forwarding give what a direct read would
  row_t [NumStreams-1:0] shadow_rows;

  always_ff @(posedge clk_i) begin
    if (s4_write) shadow_rows[s4_stream] <= s4_state;
  end

  a_source_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(source_q));
  a_window_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[4] && item_q[4].kind != ItemSwap && source_q != '0 |->
      s4_base == shadow_rows[s4_stream]);
  a_fresh_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[4] |-> (source_q == '0) == window_fresh_q[s4_stream]);
  a_flops_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[4] |-> cur_window == window_q[s4_stream] && cur_placed == placed_q[s4_stream] &&
      cur_occupied == occupied_q[s4_stream]);

  // the host lane's reads of the same state, checked against the same reference
  a_host_window_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_host.valid_q[4] && u_host.source_q != '0 |-> u_host.s4_read == shadow_rows[u_host.s4_stream]);
  a_host_fresh_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_host.valid_q[4] |-> (u_host.source_q == '0) == window_fresh_q[u_host.s4_stream]);
  a_host_flops_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_host.valid_q[4] && 32'(u_host.pct_q[4]) < NumPct |->
      u_host.s4_window == window_q[u_host.s4_stream][32'(u_host.pct_q[4])%NumPct]);
`endif

endmodule
