package klt_hist_pkg;
  import klt_pkg::*;

  localparam int unsigned LaneW = $clog2(BinsPerWord);
  localparam int unsigned WordW = BinsPerWord * CountW;
  localparam int unsigned CumW = CountW + 1;
  localparam int unsigned TrailerBeats = 5;
  localparam logic [7:0] SnapVersion = 8'd1;
  localparam logic [31:0] SnapHeaderMark = 32'h4b4c_5448;
  localparam logic [31:0] SnapEndMark = 32'h4b4c_5445;

  typedef logic [WordW-1:0] klt_hist_word_t;

  // one issue slot of the counter pipeline
  typedef struct packed {
    logic upd;
    logic neg;
    logic swap;
    logic probe;
    logic live;
    logic copy;
    logic apply;
    logic [IntervalW-1:0] interval;
    logic [StreamW-1:0] stream;
    logic [WordIdxW-1:0] word;
    klt_bin_t bin;
    logic [StreamW-1:0] probe_stream;
    logic [WordIdxW-1:0] probe_word;
    logic [PctIdxW-1:0] tag;
    logic [StreamW-1:0] neg_stream;
    klt_stime_t latency;
    klt_log2_t log2;
    klt_key_t key;
    klt_time_t ts;
    logic [MsgIdxW-1:0] msg_idx;
  } klt_hist_op_t;

  // statistics of one stream and copy as stored, sums in 16-bit slices with the carry
  // into each upper slice still pending
  localparam int unsigned SliceW = 16;
  localparam int unsigned LatSlices = 6;
  localparam int unsigned LogSlices = 4;

  typedef logic [SliceW-1:0] klt_slice_t;

  typedef struct packed {
    logic [CountW-1:0] count;
    klt_stime_t min_lat;
    klt_stime_t max_lat;
    klt_slice_t [LatSlices-1:0] lat;
    logic [LatSlices-1:1] lat_carry;
    klt_slice_t [LogSlices-1:0] log;
    logic [LogSlices-1:1] log_carry;
  } klt_hist_stats_word_t;

  localparam klt_hist_stats_word_t StatsCleared = '{min_lat: '1, default: '0};

  // cycles from a scan's statistics read to its result
  localparam int unsigned StatsReadDelay = 5;

  // what the scan needs to know about the finished copy
  typedef struct packed {
    logic [IntervalW-1:0] interval;
    klt_time_t start_time;
    klt_time_t end_time;
  } klt_hist_copy_t;

endpackage
