package klt_pct_pkg;
  import klt_pkg::*;

  localparam int unsigned LaneW = $clog2(BinsPerWord);
  localparam int unsigned RankIntW = RankW - QFracW;

  typedef logic [CountW-1:0] klt_pct_count_t;
  typedef logic [BinsPerWord-1:0][CountW-1:0] klt_pct_lanes_t;
  typedef logic [WordIdxW-1:0] klt_pct_word_t;
  typedef logic [LaneW-1:0] klt_pct_lane_t;

  typedef struct packed {
    logic [RankIntW-1:0] whole;
    logic [QFracW-1:0]   frac;
  } klt_pct_rank_t;

  // moving marker side, per stream and percentile
  typedef struct packed {
    klt_pct_lanes_t lanes;
    klt_pct_count_t below;
    klt_pct_count_t below_end;
  } klt_pct_window_t;

  typedef klt_pct_window_t [NumPctFmt-1:0] klt_pct_row_t;

  // threshold rows offered to the decision: per ram copy, its read word, the writes in
  // flight behind the read and the write register
  function automatic int unsigned klt_pct_thresh_sources(int unsigned num_streams);
    return 2 * (klt_ram_latency(num_streams, NumPctFmt * $bits(klt_thresh_t)) + 2);
  endfunction

endpackage
