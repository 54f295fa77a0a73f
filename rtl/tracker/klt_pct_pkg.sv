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

endpackage
