module klt_hist_scan
  import klt_pkg::*;
  import klt_hist_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull,
    parameter int unsigned RamLatency = 2,
    parameter int unsigned IndexW = 12
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  klt_hist_copy_t               copy_i,
    output logic                         busy_o,
    output logic                         rd_valid_o,
    output logic                         rd_bank_o,
    output logic           [ IndexW-1:0] rd_index_o,
    input  klt_hist_word_t [        1:0] rdata_i,
    output logic                         wr_valid_o,
    output logic                         wr_bank_o,
    output logic           [ IndexW-1:0] wr_index_o,
    output logic                         stats_read_o,
    output logic           [StreamW-1:0] stats_stream_o,
    input  klt_stats_t                   stats_i,
    output logic                         stats_clear_o,
    output logic                         pct_rd_valid_o,
    output logic           [StreamW-1:0] pct_rd_stream_o,
    input  logic                         pct_rd_rvalid_i,
    input  klt_pct_snap_t                pct_rd_data_i,
    output logic                         scan_valid_o,
    input  logic                         scan_ready_i,
    output klt_scan_res_t                scan_o,
    input  logic                         conv_valid_i,
    input  klt_conv_res_t                conv_i,
    output logic                         snap_valid_o,
    input  logic                         snap_ready_i,
    output klt_snap_beat_t               snap_o,
    input  logic           [       31:0] snap_timeout_i,
    output logic                         truncated_o,
    output logic           [        1:0] misses_o
);

  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned HalfCountW = CountW / 2;
  localparam int unsigned ProductW = HalfCountW + QFracW;
  localparam int unsigned HalfQW = QFracW / 2;
  localparam int unsigned PartialW = HalfCountW + HalfQW;
  localparam int unsigned BeatW = $bits(klt_snap_beat_t);
  localparam int unsigned LastWord = WordsPerStream - 1;
  localparam int unsigned ByteW = 8;
  localparam int unsigned BytesPerHalf = HalfCountW / ByteW;
  localparam int unsigned BytePartialW = ByteW + HalfQW;
  localparam int unsigned SearchStages = 6;
  localparam int unsigned CumLowW = 17;
  localparam int unsigned CumHighW = CumW - CumLowW;
  localparam int unsigned RankStages = 7;
  localparam int unsigned StatsWait = StatsReadDelay + RankStages - RamLatency - SearchStages - 1;
  localparam int unsigned StatsWaitW = $clog2(StatsWait + 1);

  typedef enum logic [2:0] {
    ScanIdle,
    ScanHeader,
    ScanPct,
    ScanStats,
    ScanRead,
    ScanWait,
    ScanTrailer,
    ScanEnd
  } scan_state_e;

  typedef logic [CumW-1:0] cum_t;

  scan_state_e state_q;
  logic [StreamW-1:0] stream_q;
  logic [WordIdxW-1:0] word_q;
  logic [2:0] trailer_q;
  logic [StatsWaitW-1:0] stats_wait_q;
  klt_hist_copy_t copy_q;
  logic truncated_q;
  logic [31:0] stall_q;
  klt_conv_res_t conv_q;
  klt_pct_snap_t pct_q;
  logic pct_asked_q;
  logic conv_have_q;
  logic scan_valid_q;
  klt_scan_res_t scan_q;

  // snapshot beat queue
  logic fifo_push;
  logic fifo_push_ready;
  klt_snap_beat_t fifo_beat;
  logic fifo_pop_valid;
  logic [BeatW-1:0] fifo_pop_data;
  logic [FifoCountW-1:0] fifo_count;
  logic truncate;
  logic beat_room;

  klt_fifo #(
      .Width(BeatW),
      .Depth(FifoDepth)
  ) u_snap_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (truncate),
      .push_valid_i(fifo_push),
      .push_ready_o(fifo_push_ready),
      .push_data_i (fifo_beat),
      .pop_valid_o (fifo_pop_valid),
      .pop_ready_i (snap_ready_i),
      .pop_data_o  (fifo_pop_data),
      .count_o     (fifo_count)
  );

  // reads in flight toward the return stage
  logic [RamLatency-1:0] ret_valid_q;
  logic [WordIdxW-1:0] ret_word_q[RamLatency];
  logic [1:0] in_flight;
  logic read_issue;
  logic ret_valid;
  logic [WordIdxW-1:0] ret_word;

  always_comb begin
    in_flight = '0;
    for (int unsigned stage = 0; stage < RamLatency; stage++) in_flight += 2'(ret_valid_q[stage]);
  end

  assign beat_room = (FifoCountW + 1)'(fifo_count) + (FifoCountW + 1)'(in_flight)
      < (FifoCountW + 1)'(FifoDepth);
  assign read_issue = (state_q == ScanRead) && (truncated_q || beat_room);
  assign ret_valid = ret_valid_q[RamLatency-1];
  assign ret_word = ret_word_q[RamLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ret_valid_q <= '0;
    else ret_valid_q <= RamLatency'({ret_valid_q, read_issue});
  end

  always_ff @(posedge clk_i) begin
    ret_word_q[0] <= word_q;
    for (int unsigned stage = 1; stage < RamLatency; stage++)
    ret_word_q[stage] <= ret_word_q[stage-1];
  end

  assign rd_valid_o = read_issue;
  assign rd_bank_o  = word_q[0];
  assign rd_index_o = IndexW'({stream_q, word_q[WordIdxW-1:1]});

  // every word read is written back as zero
  klt_hist_word_t ret_data;

  assign ret_data   = rdata_i[ret_word[0]];
  assign wr_valid_o = ret_valid;
  assign wr_bank_o  = ret_word[0];
  assign wr_index_o = IndexW'({stream_q, ret_word[WordIdxW-1:1]});

  // rank = N * q from 8 x 12 partial products, summed to 16 x 12 ones a stage later
  logic [NumPctFmt-1:0][1:0][CountW-1:0] rank_count_q;
  logic [NumPctFmt-1:0][1:0][1:0][BytesPerHalf-1:0][BytePartialW-1:0] byte_partial_q;
  logic [NumPctFmt-1:0][1:0][1:0][PartialW-1:0] partial_q;
  logic [NumPctFmt-1:0][ProductW-1:0] product_low_q;
  logic [NumPctFmt-1:0][ProductW-1:0] product_high_q;
  logic [NumPctFmt-1:0][QFracW:0] rank_mid_q;
  logic [NumPctFmt-1:0][HalfCountW-1:0] rank_low_q;
  logic [NumPctFmt-1:0][HalfCountW-1:0] rank_top_q;
  klt_rank_t [NumPctFmt-1:0] rank_q;
  cum_t [NumPctFmt-1:0] rank_ceil_q;

  assign stats_stream_o = stream_q;
  assign stats_read_o   = (state_q == ScanStats) && (stats_wait_q == StatsWaitW'(StatsWait));

  always_ff @(posedge clk_i) begin
    // each multiplier gets its own copy of the count, zeroed where its part of q is zero. The
    // product is the same, and the copies differ, so synthesis cannot merge them back into one
    // register whose fanout slows every multiplier.
    for (int p = 0; p < NumPctFmt; p++) begin
      for (int part = 0; part < 2; part++) begin
        rank_count_q[p][part] <= (pct_q.q[p][part*HalfQW+:HalfQW] != '0) ? stats_i.count : '0;
      end
    end
    for (int p = 0; p < NumPctFmt; p++) begin
      for (int half = 0; half < 2; half++) begin
        for (int part = 0; part < 2; part++) begin
          for (int b = 0; b < BytesPerHalf; b++) begin
            byte_partial_q[p][half][part][b] <= rank_count_q[p][part][half*HalfCountW+b*ByteW+:ByteW]
                * pct_q.q[p][part*HalfQW+:HalfQW];
          end
          partial_q[p][half][part] <= PartialW'(byte_partial_q[p][half][part][0])
              + (PartialW'(byte_partial_q[p][half][part][1]) << ByteW);
        end
      end
      product_low_q[p] <= {
        (ProductW - HalfQW)'(partial_q[p][0][0][PartialW-1:HalfQW])
            + (ProductW - HalfQW)'(partial_q[p][0][1]),
        partial_q[p][0][0][HalfQW-1:0]
      };
      product_high_q[p] <= {
        (ProductW - HalfQW)'(partial_q[p][1][0][PartialW-1:HalfQW])
            + (ProductW - HalfQW)'(partial_q[p][1][1]),
        partial_q[p][1][0][HalfQW-1:0]
      };
      rank_low_q[p] <= product_low_q[p][HalfCountW-1:0];
      rank_mid_q[p] <= (QFracW + 1)'(product_low_q[p][ProductW-1:HalfCountW])
          + (QFracW + 1)'(product_high_q[p][QFracW-1:0]);
      rank_top_q[p] <= product_high_q[p][ProductW-1:QFracW];
      rank_q[p] <= {
        rank_top_q[p] + HalfCountW'(rank_mid_q[p][QFracW]), rank_mid_q[p][QFracW-1:0], rank_low_q[p]
      };
      rank_ceil_q[p] <= cum_t'(rank_q[p][RankW-1:QFracW]) + cum_t'(rank_q[p][QFracW-1:0] != '0);
    end
  end

  // percentile search: pair sums, half-word prefixes, word prefixes, running sum
  logic [SearchStages-1:0] valid_q;
  logic [SearchStages-1:0] first_q;
  logic [SearchStages-1:0] last_q;
  logic [WordIdxW-1:0] word_pipe_q[SearchStages];
  logic [BinsPerWord-1:0][CountW-1:0] lanes_q[SearchStages];
  cum_t [BinsPerWord/2-1:0] pair_q;
  cum_t [BinsPerWord-1:0] half_prefix_q;
  cum_t [BinsPerWord-1:0] prefix_q;
  logic [BinsPerWord-1:0][CumLowW:0] low_lane_q;
  logic [BinsPerWord-1:0][CumHighW-1:0] prefix_high_q;
  logic [CumLowW-1:0] cum_low_q;
  logic [CumLowW-1:0] low_before_q;
  logic low_carry_q;
  logic [CumHighW-1:0] cum_high_q;
  cum_t [BinsPerWord-1:0] cum_lane_q;
  cum_t cum_before_q;

  // pipeline index: 0 return data, 1 pairs, 2 half prefixes, 3 prefixes, 4 and 5 running sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SearchStages-2:0], ret_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    first_q[0] <= (ret_word == '0);
    last_q[0] <= (ret_word == WordIdxW'(LastWord));
    word_pipe_q[0] <= ret_word;
    lanes_q[0] <= ret_data;
    for (int unsigned stage = 1; stage < SearchStages; stage++) begin
      first_q[stage] <= first_q[stage-1];
      last_q[stage] <= last_q[stage-1];
      word_pipe_q[stage] <= word_pipe_q[stage-1];
      lanes_q[stage] <= lanes_q[stage-1];
    end

    for (int pair = 0; pair < BinsPerWord / 2; pair++) begin
      pair_q[pair] <= cum_t'(lanes_q[0][2*pair]) + cum_t'(lanes_q[0][2*pair+1]);
    end

    half_prefix_q[0] <= cum_t'(lanes_q[1][0]);
    half_prefix_q[1] <= pair_q[0];
    half_prefix_q[2] <= pair_q[0] + cum_t'(lanes_q[1][2]);
    half_prefix_q[3] <= pair_q[0] + pair_q[1];
    half_prefix_q[4] <= cum_t'(lanes_q[1][4]);
    half_prefix_q[5] <= pair_q[2];
    half_prefix_q[6] <= pair_q[2] + cum_t'(lanes_q[1][6]);
    half_prefix_q[7] <= pair_q[2] + pair_q[3];

    for (int lane = 0; lane < BinsPerWord / 2; lane++) begin
      prefix_q[lane] <= half_prefix_q[lane];
      prefix_q[lane+BinsPerWord/2] <= half_prefix_q[3] + half_prefix_q[lane+BinsPerWord/2];
    end

    // the running sum is split in a low and a high part, the high part one stage later
    if (valid_q[3]) begin
      logic [CumLowW:0] low_total;
      for (int lane = 0; lane < BinsPerWord; lane++) begin
        low_lane_q[lane] <= (CumLowW + 1)'(cum_low_q) + (CumLowW + 1)'(prefix_q[lane][CumLowW-1:0]);
        prefix_high_q[lane] <= prefix_q[lane][CumW-1:CumLowW];
      end
      low_total = (CumLowW + 1)'(cum_low_q) + (CumLowW + 1)'(prefix_q[BinsPerWord-1][CumLowW-1:0]);
      low_before_q <= cum_low_q;
      low_carry_q <= low_total[CumLowW];
      cum_low_q <= last_q[3] ? '0 : low_total[CumLowW-1:0];
    end else if (start_i) begin
      cum_low_q <= '0;
    end

    if (valid_q[4]) begin
      for (int lane = 0; lane < BinsPerWord; lane++) begin
        cum_lane_q[lane] <= {
          cum_high_q + prefix_high_q[lane] + CumHighW'(low_lane_q[lane][CumLowW]),
          low_lane_q[lane][CumLowW-1:0]
        };
      end
      cum_before_q <= {cum_high_q, low_before_q};
      cum_high_q <= last_q[4] ? '0 :
          cum_high_q + prefix_high_q[BinsPerWord-1] + CumHighW'(low_carry_q);
    end else if (start_i) begin
      cum_high_q <= '0;
    end
  end

  // first lane whose cumulative count reaches the rank
  logic [NumPctFmt-1:0] found_q;
  klt_bin_t [NumPctFmt-1:0] pct_bin_q;
  logic [NumPctFmt-1:0][CountW-1:0] pct_below_q;
  logic [NumPctFmt-1:0][CountW-1:0] pct_count_q;
  logic done_q;
  logic search_valid;
  logic search_first;
  logic search_last;

  assign search_valid = valid_q[SearchStages-1];
  assign search_first = first_q[SearchStages-1];
  assign search_last  = last_q[SearchStages-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      found_q <= '0;
    end else begin
      done_q <= search_valid && search_last;
      if (search_valid) begin
        for (int p = 0; p < NumPctFmt; p++) begin
          if ((search_first || !found_q[p]) && cum_lane_q[BinsPerWord-1] >= rank_ceil_q[p]) begin
            found_q[p] <= 1'b1;
          end else if (search_first) begin
            found_q[p] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (search_valid) begin
      for (int p = 0; p < NumPctFmt; p++) begin
        if ((search_first || !found_q[p]) && cum_lane_q[BinsPerWord-1] >= rank_ceil_q[p]) begin
          for (int lane = BinsPerWord - 1; lane >= 0; lane--) begin
            if (cum_lane_q[lane] >= rank_ceil_q[p]) begin
              pct_bin_q[p] <= {word_pipe_q[SearchStages-1], LaneW'(lane)};
              pct_below_q[p] <= (lane == 0) ? CountW'(cum_before_q) :
                  CountW'(cum_lane_q[(lane == 0) ? 0 : lane-1]);
              pct_count_q[p] <= lanes_q[SearchStages-1][lane];
            end
          end
        end else if (search_last && (search_first || !found_q[p])) begin
          pct_bin_q[p]   <= '1;
          pct_below_q[p] <= CountW'(cum_lane_q[BinsPerWord-1]);
          pct_count_q[p] <= '0;
        end
      end
    end
  end

  // stream result with the moving markers of the tracker's snapshot
  klt_scan_res_t result;

  always_comb begin
    result.interval = copy_q.interval;
    result.stream = stream_q;
    result.stats = stats_i;
    for (int p = 0; p < NumPctFmt; p++) begin
      logic [BinW:0] distance;
      result.pct[p].bin = pct_bin_q[p];
      result.pct[p].rank = rank_q[p];
      result.pct[p].below = pct_below_q[p];
      result.pct[p].bin_count = pct_count_q[p];
      result.pct[p].marker = pct_q.marker[p];
      distance = (pct_q.marker[p] >= pct_bin_q[p]) ?
          (BinW + 1)'(pct_q.marker[p] - pct_bin_q[p]) :
          (BinW + 1)'(pct_bin_q[p] - pct_q.marker[p]);
      result.pct[p].miss = distance > 1;
    end
  end

  assign stats_clear_o = done_q;

  // misses are counted as the result is formed, so results cut from a truncated snapshot count too
  always_comb begin
    misses_o = '0;
    if (done_q) begin
      for (int p = 0; p < NumPctFmt; p++) misses_o += 2'(result.pct[p].miss);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q <= 1'b0;
    end else if (done_q) begin
      scan_valid_q <= 1'b1;
    end else if (scan_ready_i) begin
      scan_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_q) scan_q <= result;
  end

  assign scan_valid_o = scan_valid_q;
  assign scan_o = scan_q;

  // beats of the snapshot
  function automatic logic [63:0] value_slot(klt_conv_val_t value);
    logic [63:0] slot;
    slot = '0;
    slot[ValueW-1:0] = value.value;
    slot[48] = value.underflow;
    slot[49] = value.overflow;
    slot[50] = value.empty;
    return slot;
  endfunction

  klt_snap_beat_t header_beat;
  klt_snap_beat_t bins_beat;
  klt_snap_beat_t trailer_beat;
  klt_snap_beat_t end_beat;

  always_comb begin
    header_beat = '0;
    header_beat.kind = SnapHeader;
    header_beat.data[31:0] = copy_q.interval;
    header_beat.data[39:32] = 8'(NumStreams);
    header_beat.data[47:40] = SnapVersion;
    header_beat.data[64+:TimeW] = copy_q.start_time;
    header_beat.data[144+:TimeW] = copy_q.end_time;
    header_beat.data[255:224] = SnapHeaderMark;

    bins_beat = '0;
    bins_beat.kind = SnapBins;
    bins_beat.stream = stream_q;
    bins_beat.word = ret_word;
    bins_beat.data = ret_data;

    trailer_beat = '0;
    trailer_beat.kind = SnapTrailer;
    trailer_beat.stream = conv_q.scan.stream;
    trailer_beat.word = WordIdxW'(trailer_q);
    case (trailer_q)
      3'd0: begin
        trailer_beat.data[31:0] = conv_q.scan.stats.count;
        trailer_beat.data[63:32] = conv_q.scan.stats.neg_count;
        trailer_beat.data[64+:StoredTimeW] = conv_q.scan.stats.min_lat;
        trailer_beat.data[128+:StoredTimeW] = conv_q.scan.stats.max_lat;
        trailer_beat.data[255:192] = conv_q.scan.stats.sum_log2;
      end
      3'd1: begin
        trailer_beat.data[95:0] = conv_q.scan.stats.sum_lat;
        trailer_beat.data[127:96] = conv_q.scan.interval;
        trailer_beat.data[128+:StreamW] = conv_q.scan.stream;
        trailer_beat.data[255:192] = value_slot(conv_q.gmean);
      end
      default: begin
        for (int p = 0; p < NumPctFmt; p++) begin
          if (trailer_q == 3'(p + 2)) begin
            trailer_beat.data[RankW-1:0] = conv_q.scan.pct[p].rank;
            trailer_beat.data[95:64] = conv_q.scan.pct[p].below;
            trailer_beat.data[127:96] = conv_q.scan.pct[p].bin_count;
            trailer_beat.data[128+:BinW] = conv_q.scan.pct[p].bin;
            trailer_beat.data[144+:BinW] = conv_q.scan.pct[p].marker;
            trailer_beat.data[160] = conv_q.scan.pct[p].miss;
            trailer_beat.data[255:192] = value_slot(conv_q.pct_value[p]);
          end
        end
      end
    endcase

    end_beat = '0;
    end_beat.kind = SnapEnd;
    end_beat.last = 1'b1;
    end_beat.data[31:0] = copy_q.interval;
    end_beat.data[40] = truncated_q;
    end_beat.data[255:224] = SnapEndMark;
  end

  // controller
  logic header_push;
  logic trailer_push;
  logic end_push;
  logic space;

  assign space = fifo_push_ready && (in_flight == '0);
  assign header_push = (state_q == ScanHeader) && space;
  assign trailer_push = (state_q == ScanTrailer) && (truncated_q || space);
  assign end_push = (state_q == ScanEnd) && space && !truncate;

  always_comb begin
    fifo_push = 1'b0;
    fifo_beat = bins_beat;
    if (ret_valid) begin
      fifo_push = !truncated_q;
    end else if (header_push) begin
      fifo_push = 1'b1;
      fifo_beat = header_beat;
    end else if (trailer_push) begin
      fifo_push = !truncated_q;
      fifo_beat = trailer_beat;
    end else if (end_push) begin
      fifo_push = 1'b1;
      fifo_beat = end_beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ScanIdle;
      stream_q <= '0;
      word_q <= '0;
      trailer_q <= '0;
      stats_wait_q <= '0;
      conv_have_q <= 1'b0;
    end else begin
      if (conv_valid_i) conv_have_q <= 1'b1;
      case (state_q)
        ScanIdle: begin
          if (start_i) begin
            state_q  <= ScanHeader;
            stream_q <= '0;
            word_q   <= '0;
          end
        end
        ScanHeader: begin
          if (header_push) state_q <= ScanPct;
        end
        ScanPct: begin
          if (pct_rd_rvalid_i) begin
            state_q <= ScanStats;
            stats_wait_q <= StatsWaitW'(StatsWait);
          end
        end
        ScanStats: begin
          if (stats_wait_q == '0) state_q <= ScanRead;
          else stats_wait_q <= stats_wait_q - 1'b1;
        end
        ScanRead: begin
          if (read_issue) begin
            word_q <= word_q + 1'b1;
            if (word_q == WordIdxW'(LastWord)) state_q <= ScanWait;
          end
        end
        ScanWait: begin
          if (conv_have_q) begin
            state_q   <= ScanTrailer;
            trailer_q <= '0;
          end
        end
        ScanTrailer: begin
          if (trailer_push) begin
            trailer_q <= trailer_q + 1'b1;
            if (trailer_q == 3'(TrailerBeats - 1)) begin
              conv_have_q <= 1'b0;
              if (stream_q == StreamW'(NumStreams - 1)) begin
                state_q <= ScanEnd;
              end else begin
                state_q  <= ScanPct;
                stream_q <= stream_q + 1'b1;
              end
            end
          end
        end
        ScanEnd: begin
          if (end_push) state_q <= ScanIdle;
        end
        default: state_q <= ScanIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && state_q == ScanIdle) copy_q <= copy_i;
    if (conv_valid_i) conv_q <= conv_i;
    if (pct_rd_rvalid_i) pct_q <= pct_rd_data_i;
  end

  // one snapshot read per stream, issued on entering its first state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pct_asked_q <= 1'b0;
    else pct_asked_q <= (state_q == ScanPct) && !pct_rd_rvalid_i;
  end

  assign pct_rd_valid_o  = (state_q == ScanPct) && !pct_asked_q;
  assign pct_rd_stream_o = stream_q;

  // export timeout: stall cycles are summed over one snapshot
  logic stalled;

  assign stalled  = (state_q != ScanIdle) && !truncated_q && fifo_pop_valid && !snap_ready_i;
  assign truncate = stalled && (stall_q >= snap_timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      truncated_q <= 1'b0;
      stall_q <= '0;
    end else if (state_q == ScanIdle && start_i) begin
      truncated_q <= 1'b0;
      stall_q <= '0;
    end else if (truncate) begin
      truncated_q <= 1'b1;
    end else if (stalled) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  assign truncated_o = truncate;

  // streams written: trailers taken by the export since the last header
  logic [7:0] written_q;
  klt_snap_beat_t head_beat;

  assign head_beat = klt_snap_beat_t'(fifo_pop_data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (truncate) begin
      if (head_beat.kind == SnapEnd) written_q <= '0;
    end else if (fifo_pop_valid && snap_ready_i) begin
      if (head_beat.kind == SnapHeader || head_beat.kind == SnapEnd) written_q <= '0;
      else if (head_beat.kind == SnapTrailer && head_beat.word == WordIdxW'(TrailerBeats - 1))
        written_q <= written_q + 1'b1;
    end
  end

  always_comb begin
    snap_o = head_beat;
    if (head_beat.kind == SnapEnd) snap_o.data[39:32] = written_q;
  end

  assign snap_valid_o = fifo_pop_valid;
  assign busy_o = (state_q != ScanIdle);

`ifndef SYNTHESIS
  // handshakes and ordering
  a_scan_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_valid_o && !scan_ready_i |=> scan_valid_o && $stable(
      scan_o
  ));
  a_conv_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      conv_valid_i |-> !conv_have_q && !scan_valid_q && (state_q == ScanWait));
  a_snap_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snap_valid_o && !snap_ready_i && !truncate |=> snap_valid_o && $stable(
      snap_o
  ));
  a_no_beat_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push |-> fifo_push_ready || truncate);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == ScanIdle);
  a_pct_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pct_rd_rvalid_i |-> state_q == ScanPct && pct_asked_q);
  a_return_in_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ret_valid |-> state_q == ScanRead || state_q == ScanWait);
`endif

endmodule
