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

  // counts are added and compared in bytes, each byte summed for both carries in and picked
  // by the carry below it, to keep the stage 4 read-modify-write loop short of a full carry
  // chain
  localparam int unsigned CountByteW = 8;
  localparam int unsigned CountBytes = CountW / CountByteW;

  function automatic klt_pct_count_t klt_pct_add(klt_pct_count_t a, klt_pct_count_t b,
                                                 logic carry_in);
    klt_pct_count_t sum;
    logic carry;
    carry = carry_in;
    for (int k = 0; k < CountBytes; k++) begin
      logic [CountByteW:0] plain;
      logic [CountByteW:0] carried;
      plain = {1'b0, a[k*CountByteW+:CountByteW]} + {1'b0, b[k*CountByteW+:CountByteW]};
      carried = {1'b0, a[k*CountByteW+:CountByteW]} + {1'b0, b[k*CountByteW+:CountByteW]} +
          (CountByteW + 1)'(1);
      {carry, sum[k*CountByteW+:CountByteW]} = carry ? carried : plain;
    end
    return sum;
  endfunction

  function automatic logic klt_pct_less(klt_pct_count_t a, klt_pct_count_t b);
    logic less;
    less = 1'b0;
    for (int k = 0; k < CountBytes; k++) begin
      logic [CountByteW-1:0] a_byte;
      logic [CountByteW-1:0] b_byte;
      a_byte = a[k*CountByteW+:CountByteW];
      b_byte = b[k*CountByteW+:CountByteW];
      less   = (a_byte < b_byte) || (a_byte == b_byte && less);
    end
    return less;
  endfunction

  // threshold rows offered to the decision: per ram copy, its read word, the writes in
  // flight behind the read and the write register
  function automatic int unsigned klt_pct_thresh_sources(int unsigned num_streams);
    return 2 * (klt_ram_latency(num_streams, NumPctFmt * $bits(klt_thresh_t)) + 2);
  endfunction

endpackage
