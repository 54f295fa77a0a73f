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
  logic host_rank_carry;
  count_t host_count;

  assign s1_update = valid_q[1] && item_q[1].kind == ItemUpdate;
  assign s1_swap   = valid_q[1] && item_q[1].kind == ItemSwap;
  assign s2_update = valid_q[2] && item_q[2].kind == ItemUpdate;
  assign s2_swap   = valid_q[2] && item_q[2].kind == ItemSwap;

  klt_pct_alarm #(
      .NumStreams(NumStreams)
  ) u_alarm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apply_now_i      (apply_now_i),
      .in_stream_i      (in_stream),
      .s1_update_i      (s1_update),
      .s1_swap_i        (s1_swap),
      .s1_outside_i     (item_q[1].outside),
      .s1_stream_i      (item_q[1].stream[IndexW-1:0]),
      .s1_count_i       (item_q[1].count),
      .step_i           (s1_step_q),
      .s2_update_i      (s2_update),
      .s2_swap_i        (s2_swap),
      .s2_stream_i      (item_q[2].stream[IndexW-1:0]),
      .s2_bin_i         (item_q[2].bin),
      .s2_count_i       (item_q[2].count),
      .thresh_src_i     (s2_thresh_src),
      .thresh_pick_i    (s2_thresh_pick),
      .rank_o           (s2_rank),
      .fire_o           (s2_fire),
      .alarm_set_o      (alarm_set_o),
      .host_stream_i    (host_rank_stream),
      .host_pct_i       (host_rank_pct),
      .host_fresh_o     (host_rank_fresh),
      .host_rank_o      (host_rank),
      .host_rank_carry_o(host_rank_carry),
      .host_count_o     (host_count)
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

  // stages 4 and 5, marker windows, with the state of every stream in a ram
  localparam int unsigned RowW = NumPct * $bits(window_state_t);
  localparam int unsigned RamLatency = klt_ram_latency(NumStreams, RowW);
  localparam int unsigned ReadStage = 4 - RamLatency;

  word_t [NumStreams-1:0][NumPct-1:0] window_q;
  logic [NumStreams-1:0][NumPct-1:0] placed_q;
  logic [NumStreams-1:0][WordsPerStream-1:0] occupied_q;
  word_t [NumPct-1:0] prev_window_q;
  logic host_read_valid;
  logic [IndexW-1:0] host_read_stream;
  row_t host_row;
  logic [NumPct-1:0] replace;
  window_state_t [NumPct-1:0] s4_state;
  word_t [NumPct-1:0] s4_window;
  logic s4_update;
  logic s4_probe;
  logic s4_write;
  logic [IndexW-1:0] s4_stream;
  logic [PctIdxW-1:0] s4_tag;
  logic s5_stop;
  logic s5_go;
  logic [IndexW-1:0] s5_stream;
  logic [PctIdxW-1:0] s5_tag;
  logic s5_up;

  assign s4_update = valid_q[4] && item_q[4].kind == ItemUpdate;
  assign s4_probe = valid_q[4] && item_q[4].kind == ItemProbe;
  assign s4_write = s4_update || s4_probe;
  assign s4_stream = item_q[4].stream[IndexW-1:0];
  assign s4_tag = item_q[4].tag;

  klt_pct_marker #(
      .NumStreams(NumStreams)
  ) u_marker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apply_now_i       (apply_now_i),
      .q_change_i        (q_change),
      .read_valid_i      (valid_q[ReadStage] && item_q[ReadStage].kind != ItemSwap),
      .read_stream_i     (item_q[ReadStage].stream[IndexW-1:0]),
      .look_stream_i     (item_q[3].stream[IndexW-1:0]),
      .update_i          (s4_update),
      .probe_i           (s4_probe),
      .swap_i            (valid_q[4] && item_q[4].kind == ItemSwap),
      .swap_replace_i    (item_q[4].replace),
      .stream_i          (s4_stream),
      .bin_i             (item_q[4].bin),
      .word_i            (item_q[4].word),
      .tag_i             (s4_tag),
      .sum_i             (s4_sum_q),
      .sum_less_i        (s4_sum_less_q),
      .counts_i          (s4_counts_q),
      .rank_i            (rank_q[4]),
      .state_o           (s4_state),
      .window_o          (s4_window),
      .replace_o         (replace),
      .windows_o         (window_q),
      .placed_o          (placed_q),
      .occupied_o        (occupied_q),
      .prev_window_o     (prev_window_q),
      .host_read_valid_i (host_read_valid),
      .host_read_stream_i(host_read_stream),
      .host_row_o        (host_row),
      .stop_o            (s5_stop),
      .go_o              (s5_go),
      .answer_stream_o   (s5_stream),
      .answer_tag_o      (s5_tag),
      .answer_up_o       (s5_up)
  );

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
      .stop_stream_i  (s5_stream),
      .stop_pct_i     (s5_tag),
      .stop_up_i      (s5_up),
      .go_valid_i     (s5_go),
      .go_stream_i    (s5_stream),
      .go_pct_i       (s5_tag),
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
      .rank_carry_i   (host_rank_carry),
      .count_i        (host_count),
      .window_i       (window_q),
      .prev_window_i  (prev_window_q),
      .write_i        (s4_write),
      .write_stream_i (s4_stream),
      .read_valid_o   (host_read_valid),
      .read_stream_o  (host_read_stream),
      .row_i          (host_row),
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

  // the host lane's read of the window flops
  a_host_flops_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_host.valid_q[4] && 32'(u_host.pct_q[4]) < NumPct |->
      u_host.s4_window == window_q[u_host.s4_stream][32'(u_host.pct_q[4])%NumPct]);
`endif

endmodule
