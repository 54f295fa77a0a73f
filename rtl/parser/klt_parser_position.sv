module klt_parser_position
  import klt_pkg::*;
  import klt_parser_pkg::*;
#(
    parameter int unsigned RingWords = 8,
    localparam int unsigned RingPosW = $clog2(8 * RingWords),
    localparam int unsigned RelW = OffW + 2
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  klt_off_t                          start_pos_i,
    input  klt_off_t                          start_end_i,
    input  klt_widx_t                         first_word_i,
    input  logic                              forced_i,
    input  klt_off_t                          forced_end_i,
    input  klt_field_t                        len_field_i,
    input  logic signed [          7:0]       len_adjust_i,
    input  logic        [          7:0]       min_len_i,
    input  logic                              advance_i,
    input  logic                              take_i,
    input  logic                              rebase_i,
    input  logic signed [     RelW-1:0]       rebase_delta_i,
    input  logic        [RingWords-1:0][63:0] ring_i,
    output logic        [ RingPosW-1:0]       pos_low_o,
    output klt_off_t                          len_o,
    output logic                              len_valid_o,
    output logic                              past_o,
    output logic                              at_o,
    output logic                              field_in_o,
    output logic                              fits_o,
    output logic                              ends_o,
    output klt_off_t                          avail_o,
    output logic        [CarryLenW-1:0]       carry_len_o,
    output logic                              window_in_o,
    output logic                              window_limit_o,
    output logic                              window_full_o
);

  // The decision never sees the full position. It works from three distances held in split
  // form: the room to the payload end, that room less the length step, and the bytes the window
  // holds from the position. Each keeps its low byte exact, and the carry out of the low byte
  // reaches the upper part a cycle later, so no carry chain wider than a byte follows the length
  // byte select. The step is the adjustment, or the minimum length without a length field.
  localparam int unsigned RingBytes = 8 * RingWords;
  localparam int unsigned UpperBytes = 6;
  localparam int unsigned HighW = RelW - 8;
  localparam int unsigned CarryW = 3;

  typedef logic [RingPosW-1:0] ring_pos_t;
  typedef logic signed [RelW-1:0] rel_t;
  typedef logic signed [HighW-1:0] high_t;

  typedef struct packed {
    high_t high;
    logic [7:0] low;
    logic signed [CarryW-1:0] carry;
  } split_t;

  function automatic split_t split_of(rel_t value);
    split_t x;
    x.high  = value[RelW-1:8];
    x.low   = value[7:0];
    x.carry = '0;
    return x;
  endfunction

  function automatic high_t high_of(high_t high, logic signed [CarryW-1:0] carry);
    return high + high_t'(carry);
  endfunction

  // Low + add - sub + extra, with sub taken from the length bytes and the upper part of add
  // already in base_high. Each byte of sub is taken off in an 8-bit chain, and the bits above it
  // take the borrow by a select between values formed from registers.
  function automatic split_t split_add(logic [7:0] low, high_t base_high, logic [7:0] add_low,
                                       logic [15:0] sub, logic [3:0] extra);
    logic [CarryW+7:0] low_base;
    logic [8:0] low_diff;
    logic [8:0] high_diff;
    logic [HighW-9:0] top;
    split_t y;
    low_base = (CarryW + 8)'(low) + (CarryW + 8)'(add_low) + (CarryW + 8)'(extra);
    low_diff = {1'b0, low_base[7:0]} - {1'b0, sub[7:0]};
    high_diff = {1'b0, base_high[7:0]} - {1'b0, sub[15:8]};
    y.low = low_diff[7:0];
    y.carry = low_diff[8] ? low_base[CarryW+7:8] - 1'b1 : low_base[CarryW+7:8];
    top = high_diff[8] ? base_high[HighW-1:8] - 1'b1 : base_high[HighW-1:8];
    y.high = {top, high_diff[7:0]};
    return y;
  endfunction

  // at least value, for a small non-negative value
  function automatic logic split_at_least(high_t high, logic [7:0] low, logic [7:0] value);
    return !high[HighW-1] && ((high != '0) || (low >= value));
  endfunction

  logic [3:0] len_width;
  rel_t step_d;
  rel_t start_room;
  ring_pos_t field_start;
  ring_pos_t field_forced;
  ring_pos_t low_offset;
  logic [UpperBytes-1:0] upper_mask_d;

  assign len_width = (len_field_i.width > 4'd8) ? 4'd8 : len_field_i.width;
  assign step_d = (len_field_i.width != '0) ? rel_t'(len_adjust_i) : rel_t'(min_len_i);
  assign start_room = rel_t'(start_end_i) - rel_t'(start_pos_i);
  assign field_start = start_pos_i[RingPosW-1:0] + RingPosW'(len_field_i.offset);
  assign field_forced = forced_end_i[RingPosW-1:0] + RingPosW'(len_field_i.offset);
  assign low_offset = len_field_i.big_endian ? RingPosW'(len_width) - 1'b1 : '0;

  always_comb begin
    for (int unsigned k = 0; k < UpperBytes; k++) upper_mask_d[k] = (k + 2) < 32'(len_width);
  end

  // per-frame constants
  rel_t neg_step_q;
  rel_t forced_delta_q;
  ring_pos_t pos_offset_q;
  logic [5:0] len_end_q;
  logic len_low_en_q;
  logic len_high_en_q;
  logic big_endian_q;
  logic [UpperBytes-1:0] upper_mask_q;
  logic min_any_q;
  logic [15:0] min_bound_q;
  logic max_any_q;
  logic [15:0] max_bound_q;
  logic forced_q;

  // length bounds: at least max(min_len, 1) and below 2^16 once adjusted
  logic [7:0] min_len_floor;
  rel_t min_bound_d;
  rel_t max_bound_d;

  assign min_len_floor = (min_len_i == '0) ? 8'd1 : min_len_i;
  assign min_bound_d   = rel_t'(min_len_floor) - rel_t'(len_adjust_i);
  assign max_bound_d   = rel_t'(16'hFFFF) - rel_t'(len_adjust_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      neg_step_q <= '0;
      forced_delta_q <= '0;
      pos_offset_q <= '0;
      len_end_q <= '0;
      len_low_en_q <= 1'b0;
      len_high_en_q <= 1'b0;
      big_endian_q <= 1'b0;
      upper_mask_q <= '0;
      min_any_q <= 1'b0;
      min_bound_q <= '0;
      max_any_q <= 1'b0;
      max_bound_q <= '0;
      forced_q <= 1'b0;
    end else if (start_i) begin
      neg_step_q <= -step_d;
      forced_delta_q <= rel_t'(start_pos_i) - rel_t'(forced_end_i);
      pos_offset_q <= RingPosW'(len_field_i.offset) + low_offset;
      len_end_q <= 6'(len_field_i.offset) + 6'(len_field_i.width);
      len_low_en_q <= len_width != '0;
      len_high_en_q <= len_width >= 4'd2;
      big_endian_q <= len_field_i.big_endian;
      upper_mask_q <= upper_mask_d;
      min_any_q <= min_bound_d <= 0;
      min_bound_q <= min_bound_d[15:0];
      max_any_q <= max_bound_d >= rel_t'(16'hFFFF);
      max_bound_q <= max_bound_d[15:0];
      forced_q <= forced_i;
    end else if (advance_i) begin
      forced_q <= 1'b0;
    end
  end

  // ring position of the low length byte
  ring_pos_t low_pos;
  ring_pos_t low_advanced;
  ring_pos_t low_next;

  klt_parser_advance #(
      .Width(RingPosW)
  ) u_low_pos (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .start_value_i (field_start + low_offset),
      .forced_value_i(field_forced + low_offset),
      .forced_i      (forced_i),
      .step_i        (step_d[RingPosW-1:0]),
      .advance_i     (advance_i),
      .addend_i      (len_o[RingPosW-1:0]),
      .value_o       (low_pos),
      .ahead_o       (),
      .advanced_o    (low_advanced)
  );

  assign pos_low_o = low_pos - pos_offset_q;

  // The selects load every cycle from the decoded next position, so the decision drives six
  // mux bits rather than the select flops. The high and upper bytes are fixed rotations of the
  // low one.
  logic [RingBytes-1:0] low_sel_d;
  logic [RingBytes-1:0] high_sel_d;
  logic [RingBytes-1:0] upper_sel_d;
  logic [RingBytes-1:0] low_sel_q;
  logic [RingBytes-1:0] high_sel_q;
  logic [RingBytes-1:0] upper_sel_q;
  logic big_endian_d;
  logic [UpperBytes-1:0] upper_mask;

  assign low_next = start_i ? field_start + low_offset : (advance_i ? low_advanced : low_pos);
  assign big_endian_d = start_i ? len_field_i.big_endian : big_endian_q;
  assign upper_mask = start_i ? upper_mask_d : upper_mask_q;

  always_comb begin
    low_sel_d = RingBytes'(1) << low_next;
    for (int unsigned p = 0; p < RingBytes; p++) begin
      high_sel_d[p] = big_endian_d ? low_sel_d[ring_pos_t'(p+1)] :
          low_sel_d[ring_pos_t'(p+RingBytes-1)];
      upper_sel_d[p] = 1'b0;
      for (int unsigned k = 0; k < UpperBytes; k++) begin
        if (upper_mask[k] && (big_endian_d ? low_sel_d[ring_pos_t'(p+k+2)] :
            low_sel_d[ring_pos_t'(p+RingBytes-k-2)]))
          upper_sel_d[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_sel_q   <= RingBytes'(1);
      high_sel_q  <= RingBytes'(2);
      upper_sel_q <= '0;
    end else begin
      low_sel_q   <= low_sel_d;
      high_sel_q  <= high_sel_d;
      upper_sel_q <= upper_sel_d;
    end
  end

  // length bytes
  logic [RingBytes-1:0][7:0] ring_bytes;
  logic [7:0] len_low;
  logic [7:0] len_high;
  logic upper_zero;

  assign ring_bytes = ring_i;

  always_comb begin
    len_low = '0;
    len_high = '0;
    upper_zero = 1'b1;
    for (int unsigned p = 0; p < RingBytes; p++) begin
      if (low_sel_q[p]) len_low = len_low | ring_bytes[p];
      if (high_sel_q[p]) len_high = len_high | ring_bytes[p];
      if (upper_sel_q[p] && (ring_bytes[p] != '0)) upper_zero = 1'b0;
    end
    if (!len_low_en_q) len_low = '0;
    if (!len_high_en_q) len_high = '0;
  end

  assign len_o = {len_high, len_low};

  // length bounds as two byte compares each
  logic len_above_min;
  logic len_below_max;

  assign len_above_min = min_any_q || (len_high > min_bound_q[15:8]) ||
      ((len_high == min_bound_q[15:8]) && (len_low >= min_bound_q[7:0]));
  assign len_below_max = max_any_q || (len_high < max_bound_q[15:8]) ||
      ((len_high == max_bound_q[15:8]) && (len_low <= max_bound_q[7:0]));
  assign len_valid_o = upper_zero && len_above_min && len_below_max;

  // distances
  split_t room_q;
  split_t fit_q;
  split_t window_q;
  high_t room_high;
  high_t fit_high;
  high_t window_high;
  rel_t emit_add;
  logic [15:0] emit_sub;
  logic [3:0] take_bytes;
  split_t room_emit;
  split_t fit_emit;
  split_t window_emit;
  split_t room_hold;
  split_t fit_hold;
  split_t window_hold;

  assign room_high = high_of(room_q.high, room_q.carry);
  assign fit_high = high_of(fit_q.high, fit_q.carry);
  assign window_high = high_of(window_q.high, window_q.carry);

  assign emit_add = forced_q ? forced_delta_q : neg_step_q;
  assign emit_sub = forced_q ? '0 : len_o;
  assign take_bytes = take_i ? 4'd8 : 4'd0;

  // the upper halves from registers, ahead of the length bytes
  assign room_emit = split_add(
      room_q.low, room_high + high_t'(emit_add[RelW-1:8]), emit_add[7:0], emit_sub, '0
  );
  assign fit_emit = split_add(
      fit_q.low, fit_high + high_t'(emit_add[RelW-1:8]), emit_add[7:0], emit_sub, '0
  );
  assign window_emit = split_add(
      window_q.low, window_high + high_t'(emit_add[RelW-1:8]), emit_add[7:0], emit_sub, take_bytes
  );
  // A re-base comes only after a cycle without an advance, when no carry is pending.
  assign room_hold = rebase_i ? split_of(
      $signed({room_q.high, room_q.low}) + rebase_delta_i
  ) : split_add(
      room_q.low, room_high, '0, '0, '0
  );
  assign fit_hold = rebase_i ? split_of(
      $signed({fit_q.high, fit_q.low}) + rebase_delta_i
  ) : split_add(
      fit_q.low, fit_high, '0, '0, '0
  );
  assign window_hold = split_add(window_q.low, window_high, '0, '0, take_bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
      fit_q <= '0;
      window_q <= '0;
    end else if (start_i) begin
      room_q <= split_of(start_room);
      fit_q <= split_of(start_room - step_d);
      window_q <= split_of(rel_t'({first_word_i, 3'b000}) - rel_t'(start_pos_i));
    end else if (advance_i) begin
      room_q <= room_emit;
      fit_q <= fit_emit;
      window_q <= window_emit;
    end else begin
      room_q <= room_hold;
      fit_q <= fit_hold;
      window_q <= window_hold;
    end
  end

  // Room checks. An advance leaves room for the message it took, so the room is negative or
  // zero only in a cycle after no advance, when its carry has settled. The upper part is then
  // tested without the carry.
  logic advanced_q;
  logic room_negative;
  logic room_high_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) advanced_q <= 1'b0;
    else advanced_q <= advance_i;
  end

  assign room_negative = !advanced_q && room_q.high[HighW-1];
  assign room_high_zero = room_q.high == -high_t'(room_q.carry);
  assign past_o = room_negative;
  assign at_o = !advanced_q && (room_q.high == '0) && (room_q.low == '0);
  assign field_in_o = !room_negative && (!room_high_zero || (room_q.low >= 8'(len_end_q)));
  assign avail_o = {room_high[7:0], room_q.low};
  assign carry_len_o = (!room_high_zero || (room_q.low >= 8'(CarryMax))) ? CarryLenW'(CarryMax) :
      CarryLenW'(room_q.low);

  // the length against the room less the step, as two byte compares
  logic fit_negative;
  logic fit_above_max;

  assign fit_negative = fit_high[HighW-1];
  assign fit_above_max = !fit_negative && (fit_high[HighW-2:8] != '0);
  assign fits_o = !fit_negative && (fit_above_max || (len_high < fit_high[7:0]) ||
      ((len_high == fit_high[7:0]) && (len_low <= fit_q.low)));
  assign ends_o = !fit_negative && !fit_above_max && (len_high == fit_high[7:0]) &&
      (len_low == fit_q.low);

  // Window bytes from the position. The window holds them from the position's word on, so the
  // count is a multiple of eight less the position's byte lane, and at least 41 means six words.
  assign window_in_o = split_at_least(window_high, window_q.low, 8'd1);
  assign window_limit_o = split_at_least(window_high, window_q.low, 8'd32);
  assign window_full_o = split_at_least(window_high, window_q.low, 8'd41);

`ifndef SYNTHESIS
  // full position, payload end and window end, for the checks only
  rel_t ref_pos_q;
  rel_t ref_end_q;
  rel_t ref_window_q;
  rel_t ref_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pos_q <= '0;
      ref_end_q <= '0;
      ref_window_q <= '0;
      ref_step_q <= '0;
    end else if (start_i) begin
      ref_pos_q <= rel_t'(start_pos_i);
      ref_end_q <= rel_t'(start_end_i);
      ref_window_q <= rel_t'({first_word_i, 3'b000});
      ref_step_q <= step_d;
    end else begin
      if (advance_i)
        ref_pos_q <= forced_q ? ref_pos_q - forced_delta_q : ref_pos_q + rel_t'(len_o) + ref_step_q;
      if (rebase_i) ref_end_q <= ref_end_q + rebase_delta_i;
      if (take_i) ref_window_q <= ref_window_q + rel_t'(8);
    end
  end

  a_room_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
      {room_high, room_q.low}
  ) == ref_end_q - ref_pos_q);
  a_fit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
      {fit_high, fit_q.low}
  ) == ref_end_q - ref_pos_q - ref_step_q);
  a_window_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
      {window_high, window_q.low}
  ) == ref_window_q - ref_pos_q);
  a_ring_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pos_low_o == ref_pos_q[RingPosW-1:0]);
  a_window_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_window_q - ref_pos_q + rel_t'(ref_pos_q[2:0]) <= rel_t'(8 * WinWords));
  a_fits_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fits_o == (rel_t'(len_o) <= ref_end_q - ref_pos_q - ref_step_q));
  a_ends_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ends_o == (rel_t'(len_o) == ref_end_q - ref_pos_q - ref_step_q));
  a_field_in_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      field_in_o == (ref_end_q - ref_pos_q >= rel_t'(len_end_q)));
  a_carry_len_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !past_o |-> carry_len_o == ((ref_end_q - ref_pos_q < rel_t'(CarryMax)) ?
      CarryLenW'(ref_end_q - ref_pos_q) : CarryLenW'(CarryMax)));
  a_window_in_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_in_o == (ref_window_q - ref_pos_q >= rel_t'(1)));
  a_window_limit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_limit_o == (ref_window_q - ref_pos_q >= rel_t'(32)));
  a_window_full_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_full_o == (ref_window_q - ref_pos_q + rel_t'(ref_pos_q[2:0]) >= rel_t'(8 * WinWords)));

  // selects against the ring position
  logic [RingBytes-1:0] ref_low_sel;
  logic [RingBytes-1:0] ref_high_sel;
  logic [RingBytes-1:0] ref_upper_sel;

  always_comb begin
    ref_low_sel   = RingBytes'(1) << low_pos;
    ref_high_sel  = RingBytes'(1) << (big_endian_q ? low_pos - 1'b1 : low_pos + 1'b1);
    ref_upper_sel = '0;
    for (int unsigned k = 0; k < UpperBytes; k++) begin
      if (upper_mask_q[k]) begin
        ref_upper_sel[big_endian_q?low_pos-ring_pos_t'(k+2) : low_pos+ring_pos_t'(k+2)] = 1'b1;
      end
    end
  end

  a_selects_follow_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      low_sel_q == ref_low_sel && high_sel_q == ref_high_sel && upper_sel_q == ref_upper_sel);
  a_past_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_o == (ref_end_q - ref_pos_q < 0));
  a_at_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !advanced_q |-> at_o == (ref_end_q - ref_pos_q == 0));
  a_settled_without_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !advanced_q |-> room_q.carry == '0 && fit_q.carry == '0);
  a_rebase_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rebase_i |-> !advance_i && !advanced_q);
  a_position_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i |=> ref_pos_q[RelW-1:OffW] == '0);
`endif

endmodule
