module klt_pct_host
  import klt_pkg::*;
  import klt_pct_pkg::*;
#(
    parameter  int unsigned NumStreams = 64,
    parameter  int unsigned RamLatency = 2,
    localparam int unsigned NumPct     = NumPctFmt,
    localparam int unsigned IndexW     = (NumStreams > 1) ? $clog2(NumStreams) : 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        marker_valid_i,
    input  logic           [   StreamW-1:0]             marker_stream_i,
    input  logic           [   PctIdxW-1:0]             marker_pct_i,
    output logic                                        conv_valid_o,
    input  logic                                        conv_ready_i,
    output klt_conv_req_t                               conv_o,
    output logic           [    IndexW-1:0]             rank_stream_o,
    output logic           [   PctIdxW-1:0]             rank_pct_o,
    input  logic                                        rank_fresh_i,
    input  klt_pct_rank_t                               rank_i,
    input  logic                                        rank_carry_i,
    input  klt_pct_count_t                              count_i,
    input  klt_pct_word_t  [NumStreams-1:0][NumPct-1:0] window_i,
    input  klt_pct_word_t  [    NumPct-1:0]             prev_window_i,
    input  logic                                        write_i,
    input  logic           [    IndexW-1:0]             write_stream_i,
    output logic                                        read_valid_o,
    output logic           [    IndexW-1:0]             read_stream_o,
    input  klt_pct_row_t                                row_i,
    input  klt_bin_t       [NumStreams-1:0][NumPct-1:0] marker_i,
    output logic                                        busy_o
);

  localparam int unsigned NumStages = 9;
  localparam int unsigned ReadStage = 4 - RamLatency;

  // one request at a time, in a lane of its own beside the histogram items
  logic req_q;
  logic busy_q;
  logic [StreamW-1:0] req_stream_q;
  logic [PctIdxW-1:0] req_pct_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
      busy_q <= 1'b0;
      req_stream_q <= '0;
      req_pct_q <= '0;
    end else begin
      if (marker_valid_i && !busy_q) begin
        req_q <= 1'b1;
        busy_q <= 1'b1;
        req_stream_q <= marker_stream_i;
        req_pct_q <= marker_pct_i;
      end else if (req_q) begin
        req_q <= 1'b0;
      end
      if (conv_valid_o && conv_ready_i) busy_q <= 1'b0;
    end
  end

  assign busy_o = busy_q;

  // the lane reads the same state at the same stages as an item in the main lane, so it sees
  // every item ahead of the one beside it
  logic [NumStages:1] valid_q;
  logic [NumStages:1][StreamW-1:0] stream_q;
  logic [NumStages:1][PctIdxW-1:0] pct_q;
  logic [NumStages:2] outside_q;
  klt_pct_count_t [NumStages:2] count_q;
  klt_pct_rank_t [NumStages:2] rank_q;
  logic rank_carry_q;
  logic [IndexW-1:0] s3_stream;
  klt_pct_word_t s3_window;
  logic same_prev_q;
  klt_pct_word_t look_window_q;
  logic [IndexW-1:0] s4_stream;
  klt_pct_row_t s4_read;
  klt_pct_window_t s4_state;
  klt_pct_word_t s4_window;
  klt_pct_word_t s9_window;
  klt_pct_lanes_t s9_lanes;
  klt_pct_lanes_t s9_cum;
  klt_pct_lane_t s9_lane;
  logic s9_zero;
  logic [IndexW-1:0] s9_stream;
  klt_bin_t s9_marker;
  logic s1_fresh;

  assign rank_stream_o = stream_q[1][IndexW-1:0];
  assign rank_pct_o = pct_q[1];
  assign s1_fresh = rank_fresh_i || (32'(stream_q[1]) >= NumStreams);
  assign s3_stream = stream_q[3][IndexW-1:0];
  assign s4_stream = stream_q[4][IndexW-1:0];
  assign s9_stream = stream_q[9][IndexW-1:0];

  // the percentile picks among the mapped entries only
  always_comb begin
    s3_window = '0;
    s4_state  = '0;
    s4_window = '0;
    s9_marker = '0;
    for (int p = 0; p < NumPct; p++) begin
      if (pct_q[3] == PctIdxW'(p)) s3_window = window_i[s3_stream][p];
      if (pct_q[4] == PctIdxW'(p)) begin
        s4_state  = s4_read[p];
        s4_window = same_prev_q ? prev_window_i[p] : look_window_q;
      end
      if (pct_q[9] == PctIdxW'(p)) s9_marker = marker_i[s9_stream][p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[NumStages-1:1], req_q};
  end

  always_ff @(posedge clk_i) begin
    stream_q[1] <= req_stream_q;
    pct_q[1] <= req_pct_q;
    for (int k = 2; k <= NumStages; k++) begin
      stream_q[k] <= stream_q[k-1];
      pct_q[k] <= pct_q[k-1];
    end

    // stage 1, count and rank
    outside_q[2] <= (32'(stream_q[1]) >= NumStreams);
    count_q[2] <= s1_fresh ? '0 : count_i;
    rank_q[2] <= s1_fresh ? '0 : rank_i;
    rank_carry_q <= !s1_fresh && rank_carry_i;
    for (int k = 3; k <= NumStages; k++) begin
      outside_q[k] <= outside_q[k-1];
      count_q[k] <= count_q[k-1];
      rank_q[k] <= rank_q[k-1];
    end

    // stage 2, the fraction carry the rank is stored with
    rank_q[3].whole <= rank_q[2].whole + RankIntW'(rank_carry_q);
  end

  // the window row comes from the store's copy for this lane, read so that it returns in
  // stage 4
  assign read_valid_o = valid_q[ReadStage];
  assign read_stream_o = stream_q[ReadStage][IndexW-1:0];
  assign s4_read = row_i;

  // stage 3, the window flops, as in the main lane
  always_ff @(posedge clk_i) begin
    same_prev_q   <= write_i && (write_stream_i == s3_stream);
    look_window_q <= s3_window;
  end

  // stages 5 to 9, the one window asked for
  klt_pct_window u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_q[4]),
      .lanes_i    (s4_state.lanes),
      .below_i    (s4_state.below),
      .below_end_i(s4_state.below_end),
      .rank_i     (rank_q[4]),
      .window_i   (s4_window),
      .window_o   (s9_window),
      .lanes_o    (s9_lanes),
      .cum_o      (s9_cum),
      .lane_o     (s9_lane),
      .low_o      (),
      .high_o     (),
      .zero_o     (s9_zero)
  );

  // answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_valid_o <= 1'b0;
      conv_o <= '0;
    end else begin
      if (conv_ready_i) conv_valid_o <= 1'b0;
      if (valid_q[9]) begin
        conv_valid_o <= 1'b1;
        conv_o.stream <= stream_q[9];
        conv_o.pct <= pct_q[9];
        conv_o.empty <= (count_q[9] == '0) || outside_q[9];
        conv_o.rank <= rank_q[9];
        if (s9_zero) begin
          conv_o.bin <= s9_marker;
          conv_o.below <= '0;
          conv_o.bin_count <= '0;
        end else begin
          conv_o.bin <= {s9_window, s9_lane};
          conv_o.below <= s9_cum[s9_lane];
          conv_o.bin_count <= s9_lanes[s9_lane];
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_one_in_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({req_q, valid_q}));
  a_answer_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[9] |-> !conv_valid_o);
  a_answer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      conv_valid_o && !conv_ready_i |=> conv_valid_o && $stable(
      conv_o
  ));
`endif

endmodule
