module klt_hist_formal
  import klt_pkg::*;
  import klt_hist_pkg::*;
#(
    parameter int unsigned NumStreams = 2,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned Checks = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  klt_binned_t                  in_i,
    input  logic           [       31:0] snap_timeout_i,
    input  logic                         probe_valid_i,
    input  klt_probe_t                   probe_i,
    input  logic                         scan_ready_i,
    input  logic                         conv_go_i,
    input  logic                         snap_ready_i,
    input  logic                         live_req_valid_i,
    input  logic           [StreamW-1:0] live_req_stream_i,
    input  logic           [StreamW-1:0] track_stream_i,
    input  klt_bin_t                     track_bin_i,
    output logic                         probe_ready_o,
    output logic                         init_done_o,
    output logic                         token_wait_o,
    output logic                         live_wait_o,
    output logic                         track_update_o,
    output logic                         track_probe_o,
    output logic                         track_beat_o,
    output logic                         track_live_o,
    output logic                         swap_o,
    output logic                         drop_o,
    output logic                         snap_valid_o,
    output klt_snap_beat_t               snap_o
);

  function automatic klt_cfg_t small_cfg();
    klt_cfg_t cfg;
    cfg = KltCfgReduced;
    cfg.NumStreams = NumStreams;
    cfg.HistQueueDepth = QueueDepth;
    return cfg;
  endfunction

  localparam klt_cfg_t Cfg = small_cfg();

  typedef logic [CountW-1:0] count_t;

  logic hupd_valid;
  klt_hupd_t hupd;
  logic scan_valid;
  klt_scan_res_t scan;
  logic conv_valid;
  klt_conv_res_t conv;
  logic snap_valid;
  klt_snap_beat_t snap;
  logic live_rsp_valid;
  klt_stats_t live_rsp;
  klt_hist_cnt_t cnt;

  logic snap_rd_valid;
  logic [1:0] snap_rd_rvalid_q;

  klt_hist_engine #(
      .Cfg(Cfg)
  ) u_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid_i),
      .in_i             (in_i),
      .snap_timeout_i   (snap_timeout_i),
      .probe_valid_i    (probe_valid_i),
      .probe_ready_o    (probe_ready_o),
      .probe_i          (probe_i),
      .hupd_valid_o     (hupd_valid),
      .hupd_o           (hupd),
      .scan_valid_o     (scan_valid),
      .scan_ready_i     (scan_ready_i),
      .scan_o           (scan),
      .conv_valid_i     (conv_valid),
      .conv_i           (conv),
      .snap_valid_o     (snap_valid),
      .snap_ready_i     (snap_ready_i),
      .snap_o           (snap),
      .live_req_valid_i (live_req_valid_i),
      .live_req_stream_i(live_req_stream_i),
      .live_rsp_valid_o (live_rsp_valid),
      .live_rsp_o       (live_rsp),
      .init_done_o      (init_done_o),
      .cnt_o            (cnt),
      // percentile snapshot, answered with zeros two cycles after each read
      .snap_rd_valid_o  (snap_rd_valid),
      .snap_rd_stream_o (),
      .snap_rd_rvalid_i (snap_rd_rvalid_q[1]),
      .snap_rd_data_i   ('0)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) snap_rd_rvalid_q <= '0;
    else snap_rd_rvalid_q <= {snap_rd_rvalid_q[0], snap_rd_valid};
  end

  // conversion stand-in: one result per scan result, when conv_go_i allows. Only the stream of
  // the scan result is returned, because the trailer beats that carry the rest are not checked.
  logic conv_pending_q;
  logic [StreamW-1:0] conv_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) conv_pending_q <= 1'b0;
    else if (scan_valid && scan_ready_i) conv_pending_q <= 1'b1;
    else if (conv_go_i) conv_pending_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (scan_valid && scan_ready_i) conv_stream_q <= scan.stream;
  end

  assign conv_valid = conv_pending_q && conv_go_i;

  always_comb begin
    conv = '0;
    conv.scan.stream = conv_stream_q;
  end

  // tracked stream and bin, chosen while in reset
  logic [StreamW-1:0] track_stream_q;
  klt_bin_t track_bin_q;
  logic [WordIdxW-1:0] track_word;
  logic [LaneW-1:0] track_lane;
  logic [StreamW+WordIdxW-2:0] track_index;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_stream_q <= track_stream_i;
      track_bin_q <= track_bin_i;
    end
  end

  assign track_word  = track_bin_q[BinW-1:LaneW];
  assign track_lane  = track_bin_q[LaneW-1:0];
  assign track_index = {track_stream_q, track_word[WordIdxW-1:1]};

  // input side: whether a measurement was accepted is known from the drop counter a cycle later
  logic meas_in;
  logic wanted_in;
  logic bin_in_q;
  logic stream_in_q;
  logic token_in_q;
  logic wanted_in_q;
  logic binned_in_q;
  logic [StreamW-1:0] drop_stream_q;

  assign meas_in = in_valid_i && !in_i.token;
  assign wanted_in = meas_in && ((in_i.bin_en && in_i.stream < StreamW'(NumStreams))
      || (in_i.neg_en && in_i.neg_stream < StreamW'(NumStreams)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_in_q <= 1'b0;
      stream_in_q <= 1'b0;
      token_in_q <= 1'b0;
      wanted_in_q <= 1'b0;
    end else begin
      stream_in_q <= meas_in && in_i.bin_en && (in_i.stream == track_stream_q);
      bin_in_q <= meas_in && in_i.bin_en && (in_i.stream == track_stream_q)
          && (in_i.bin == track_bin_q);
      token_in_q <= in_valid_i && in_i.token;
      wanted_in_q <= wanted_in;
    end
  end

  always_ff @(posedge clk_i) begin
    binned_in_q <= in_i.bin_en && (in_i.stream < StreamW'(NumStreams));
    drop_stream_q <= (in_i.bin_en && (in_i.stream < StreamW'(NumStreams))) ?
        in_i.stream : in_i.neg_stream;
  end

  // accepted updates of the open interval, and the totals of the interval a waiting token closed
  count_t in_bin_q;
  count_t in_stream_q;
  count_t closed_bin_q;
  count_t closed_stream_q;
  logic   closed_q;
  logic   token_wait_q;
  logic   bin_accepted;
  logic   stream_accepted;

  assign bin_accepted = bin_in_q && !cnt.drop;
  assign stream_accepted = stream_in_q && !cnt.drop;

  logic rec_update;
  logic rec_probe;
  logic rec_swap;

  assign rec_update = hupd_valid && (hupd.kind == HupdUpdate);
  assign rec_probe  = hupd_valid && (hupd.kind == HupdProbe);
  assign rec_swap   = hupd_valid && (hupd.kind == HupdSwap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_bin_q <= '0;
      in_stream_q <= '0;
      closed_bin_q <= '0;
      closed_stream_q <= '0;
      closed_q <= 1'b0;
      token_wait_q <= 1'b0;
    end else begin
      if (token_in_q) begin
        in_bin_q <= '0;
        in_stream_q <= '0;
        closed_bin_q <= in_bin_q;
        closed_stream_q <= in_stream_q;
        closed_q <= 1'b1;
      end else begin
        if (bin_accepted) in_bin_q <= in_bin_q + 1'b1;
        if (stream_accepted) in_stream_q <= in_stream_q + 1'b1;
        if (rec_swap) closed_q <= 1'b0;
      end
      if (in_valid_i && in_i.token) token_wait_q <= 1'b1;
      else if (rec_swap) token_wait_q <= 1'b0;
    end
  end

  assign token_wait_o = token_wait_q;

  // output side: tracker records since the last swap record
  count_t out_bin_q;
  count_t out_stream_q;
  count_t out_stream_d1_q;
  count_t out_stream_d2_q;
  logic   rec_stream;
  logic   rec_word;

  assign rec_stream = hupd.stream == track_stream_q;
  assign rec_word   = rec_stream && (hupd.word == track_word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_bin_q <= '0;
      out_stream_q <= '0;
      out_stream_d1_q <= '0;
      out_stream_d2_q <= '0;
    end else begin
      if (rec_swap) begin
        out_bin_q <= '0;
        out_stream_q <= '0;
      end else if (rec_update && rec_stream) begin
        out_stream_q <= out_stream_q + 1'b1;
        if (hupd.bin == track_bin_q) out_bin_q <= out_bin_q + 1'b1;
      end
      out_stream_d1_q <= out_stream_q;
      out_stream_d2_q <= out_stream_d1_q;
    end
  end

  // snapshot of the closed interval, expected from the header beat on
  count_t swap_total_q;
  count_t snap_expect_q;
  logic   beat_taken;

  assign beat_taken = snap_valid && snap_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_total_q  <= '0;
      snap_expect_q <= '0;
    end else begin
      if (rec_swap) swap_total_q <= closed_bin_q;
      if (beat_taken && snap.kind == SnapHeader) snap_expect_q <= swap_total_q;
    end
  end

  // live statistics: one request at a time, for a stream of the configuration
  logic live_wait_q;
  logic [StreamW-1:0] live_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_wait_q   <= 1'b0;
      live_stream_q <= '0;
    end else if (live_req_valid_i) begin
      live_wait_q   <= 1'b1;
      live_stream_q <= live_req_stream_i;
    end else if (live_rsp_valid) begin
      live_wait_q <= 1'b0;
    end
  end

  assign live_wait_o = live_wait_q;

  // probe held while refused
  logic probe_held_q;
  klt_probe_t probe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) probe_held_q <= 1'b0;
    else probe_held_q <= probe_valid_i && !probe_ready_o;
  end

  always_ff @(posedge clk_i) probe_q <= probe_i;

  // environment
  logic env_track;
  logic env_one_token;
  logic env_probe;
  logic env_live;
  logic env_fields;

  assign env_track = track_stream_q < StreamW'(NumStreams);
  assign env_one_token = !(in_valid_i && in_i.token && token_wait_q);
  assign env_probe = (!probe_valid_i || probe_i.stream < StreamW'(NumStreams))
      && (!probe_held_q || (probe_valid_i && probe_i == probe_q));
  assign env_fields = (in_i.latency == '0) && (in_i.log2 == '0) && (in_i.key == '0)
      && (in_i.ts == '0) && (in_i.msg_idx == '0) && (in_i.interval == '0);
  assign env_live = !live_req_valid_i || (!live_wait_q && live_req_stream_i < StreamW'(NumStreams));

  // properties
  count_t word_lane;
  count_t bin_bound;
  count_t stream_bound;
  count_t beat_lane;
  logic   chk_update_word;
  logic   chk_update_count;
  logic   chk_stream_count;
  logic   chk_probe_count;
  logic   chk_no_extra;
  logic   chk_interval_total;
  logic   chk_snapshot;
  logic   chk_live;
  logic   chk_drop;

  assign word_lane = hupd.word_counts[track_lane];
  assign bin_bound = closed_q ? closed_bin_q : in_bin_q;
  assign stream_bound = closed_q ? closed_stream_q : in_stream_q;
  assign beat_lane = snap.data[track_lane*CountW+:CountW];

  assign chk_update_word = !rec_update || (hupd.word == hupd.bin[BinW-1:LaneW]);
  assign chk_update_count = !(rec_update && rec_word)
      || (word_lane == out_bin_q + count_t'(hupd.bin == track_bin_q));
  assign chk_stream_count = !(rec_update && rec_stream) || (hupd.count == out_stream_q + 1'b1);
  assign chk_probe_count = !(rec_probe && rec_word) || (word_lane == out_bin_q);
  assign chk_no_extra = (out_bin_q <= bin_bound) && (out_stream_q <= stream_bound);
  assign chk_interval_total = !rec_swap
      || (closed_q && out_bin_q == closed_bin_q && out_stream_q == closed_stream_q);
  assign chk_snapshot = !(beat_taken && snap.kind == SnapBins && snap.stream == track_stream_q
      && snap.word == track_word) || (beat_lane == snap_expect_q);
  assign chk_live = !(live_rsp_valid && live_stream_q == track_stream_q)
      || (live_rsp.count == out_stream_d2_q);
  assign chk_drop = !cnt.drop || (wanted_in_q && (!binned_in_q || cnt.drop_stream == drop_stream_q));

  assign track_update_o = rec_update && rec_word && (hupd.bin == track_bin_q);
  assign track_probe_o = rec_probe && rec_word;
  assign track_beat_o = beat_taken && snap.kind == SnapBins && snap.stream == track_stream_q
      && snap.word == track_word;
  assign track_live_o = live_rsp_valid && live_stream_q == track_stream_q;
  assign swap_o = rec_swap;
  assign drop_o = cnt.drop;
  assign snap_valid_o = snap_valid;
  assign snap_o = snap;

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assume property (@(posedge clk_i) init_q || !rst_ni);
  assume property (@(posedge clk_i) !rst_ni || env_track);
  assume property (@(posedge clk_i) !rst_ni || env_one_token);
  assume property (@(posedge clk_i) !rst_ni || env_probe);
  assume property (@(posedge clk_i) !rst_ni || env_live);
  assume property (@(posedge clk_i) env_fields);

  // the counts take the solver longest, so they form a shallower task of their own
  if (Checks != 2) begin : g_count_checks
    assert property (@(posedge clk_i) !rst_ni || chk_update_count);
    assert property (@(posedge clk_i) !rst_ni || chk_probe_count);
    assert property (@(posedge clk_i) !rst_ni || chk_no_extra);
    assert property (@(posedge clk_i) !rst_ni || chk_interval_total);
  end

  if (Checks != 1) begin : g_other_checks
    assert property (@(posedge clk_i) !rst_ni || chk_update_word);
    assert property (@(posedge clk_i) !rst_ni || chk_stream_count);
    assert property (@(posedge clk_i) !rst_ni || chk_snapshot);
    assert property (@(posedge clk_i) !rst_ni || chk_live);
    assert property (@(posedge clk_i) !rst_ni || chk_drop);
  end

`else
  // the testbench keeps these
  m_track :
  assume property (@(posedge clk_i) disable iff (!rst_ni) track_stream_q < StreamW'(NumStreams));
  m_one_token :
  assume property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_i.token |-> !token_wait_q);
  m_probe_stream :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_i |-> probe_i.stream < StreamW'(NumStreams));
  m_probe_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_i && !probe_ready_o |=> probe_valid_i && $stable(
      probe_i
  ));
  m_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      live_req_valid_i |-> !live_wait_q && live_req_stream_i < StreamW'(NumStreams));

  a_update_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_update |-> hupd.word == hupd.bin[BinW-1:LaneW]);
  a_update_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_update && rec_word |-> word_lane == out_bin_q + count_t'(hupd.bin == track_bin_q));
  a_stream_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_update && rec_stream |-> hupd.count == out_stream_q + 1'b1);
  a_probe_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_probe && rec_word |-> word_lane == out_bin_q);
  a_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_bin_q <= bin_bound && out_stream_q <= stream_bound);
  a_interval_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_swap |-> closed_q && out_bin_q == closed_bin_q && out_stream_q == closed_stream_q);
  a_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_taken && snap.kind == SnapBins && snap.stream == track_stream_q
      && snap.word == track_word |-> beat_lane == snap_expect_q);
  a_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_rsp_valid && live_stream_q == track_stream_q |-> live_rsp.count == out_stream_d2_q);
  a_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cnt.drop |-> wanted_in_q && (!binned_in_q || cnt.drop_stream == drop_stream_q));
`endif

endmodule
