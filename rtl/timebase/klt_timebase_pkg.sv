package klt_timebase_pkg;

  localparam int unsigned ReachWordW = 32;
  localparam int unsigned ReachNsW = 2 * ReachWordW;

  // integer time two cycles ahead, its upper word in carry-save form
  typedef struct packed {
    logic [ReachWordW-1:0] high_sum;
    logic [ReachWordW-1:0] high_carry;
    logic [ReachWordW-1:0] low;
  } ahead_t;

  // a value against a time, one word at a time, the upper word with and without a borrow
  typedef struct packed {
    logic low_above;
    logic high_above;
    logic high_not_below;
  } reach_t;

  // flags of a value equal to the time, used at reset
  localparam reach_t ReachLevel = '{low_above: 1'b0, high_above: 1'b0, high_not_below: 1'b1};

  // The upper word of the time is summed with the inverted value in one carry-save row. The sign
  // of the sum then needs only the carry into its top bit, which is taken as a compare of the low
  // bits, because synthesis builds a compare with a shorter chain than an adder.
  function automatic reach_t reach_of(logic [ReachNsW-1:0] value, ahead_t ahead);
    reach_t reach;
    logic [ReachWordW-1:0] inverted;
    logic [ReachWordW-1:0] sum;
    logic [ReachWordW-2:0] majority;
    logic [ReachWordW-2:0] sum_low;
    logic [ReachWordW-2:0] carry_low;
    logic top;
    inverted = ~value[ReachNsW-1:ReachWordW];
    sum = ahead.high_sum ^ ahead.high_carry ^ inverted;
    majority = (ahead.high_sum[ReachWordW-2:0] & ahead.high_carry[ReachWordW-2:0]) |
        (ahead.high_sum[ReachWordW-2:0] & inverted[ReachWordW-2:0]) |
        (ahead.high_carry[ReachWordW-2:0] & inverted[ReachWordW-2:0]);
    sum_low = sum[ReachWordW-2:0];
    carry_low = {majority[ReachWordW-3:0], 1'b0};
    top = sum[ReachWordW-1] ^ majority[ReachWordW-2];

    // time less value less one, and time less value
    reach.high_not_below = top ^ (sum_low > ~carry_low);
    reach.high_above = top ^ (sum_low >= ~carry_low);
    reach.low_above = value[ReachWordW-1:0] > ahead.low;
    return reach;
  endfunction

  // the value lies above the time when the difference, borrow included, is negative
  function automatic logic lies_above(reach_t reach);
    return reach.low_above ? reach.high_not_below : reach.high_above;
  endfunction

endpackage
