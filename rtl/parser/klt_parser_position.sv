module klt_parser_position
  import klt_pkg::*;
  import klt_parser_pkg::*;
#(
    parameter int unsigned RingWords = 8
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  klt_off_t                          start_pos_i,
    input  logic                              forced_i,
    input  klt_off_t                          forced_end_i,
    input  klt_field_t                        len_field_i,
    input  logic signed [          7:0]       len_adjust_i,
    input  logic        [          7:0]       min_len_i,
    input  logic                              advance_i,
    input  logic        [RingWords-1:0][63:0] ring_i,
    output klt_off_t                          pos_o,
    output logic        [     OffW+1:0]       pos_ahead_o,
    output logic        [       OffW:0]       field_end_o,
    output klt_off_t                          len_o,
    output logic                              len_upper_zero_o
);

  // The position, and the ring bytes of the length field that its value takes, are each kept one
  // length step ahead (the adjustment, or the minimum length without a length field). A decision
  // then adds only the two low length bytes to a register. The bytes are picked by one-hot
  // selects, one flop per ring byte, since a binary select would fan out to every byte. The
  // selects are decoded from the advanced positions ahead of the message decision, which then
  // only loads them.
  //
  // The position is held two bits wider, so the position one step ahead is exact even with a
  // negative adjustment. The room checks then compare it, and the end of the length field
  // kept beside it, straight against the payload end.
  localparam int unsigned RingBytes = 8 * RingWords;
  localparam int unsigned RingPosW = $clog2(RingBytes);
  localparam int unsigned UpperBytes = 6;

  typedef logic [RingPosW-1:0] ring_pos_t;

  logic [3:0] len_width;
  klt_off_t step_d;
  logic [OffW+1:0] pos_wide;
  klt_off_t len_end;
  ring_pos_t field_start;
  ring_pos_t field_forced;
  ring_pos_t low_offset;
  ring_pos_t high_offset;
  ring_pos_t upper_offset;
  logic [UpperBytes-1:0] upper_mask_d;
  logic [UpperBytes-1:0] upper_mask_q;
  ring_pos_t low_advanced;
  ring_pos_t high_advanced;
  ring_pos_t upper_advanced;
  logic len_low_en_q;
  logic len_high_en_q;
  logic [RingBytes-1:0] low_sel_q;
  logic [RingBytes-1:0] high_sel_q;
  logic [RingBytes-1:0] upper_sel_q;
  logic [RingBytes-1:0][7:0] ring_bytes;
  logic [RingBytes-1:0] ring_nonzero;
  logic [7:0] len_low;
  logic [7:0] len_high;
  klt_off_t addend;
  logic upper_zero;

  assign len_width = (len_field_i.width > 4'd8) ? 4'd8 : len_field_i.width;
  assign step_d = (len_field_i.width != '0) ? klt_off_t'(len_adjust_i) : klt_off_t'(min_len_i);
  assign len_end = klt_off_t'(len_field_i.offset) + klt_off_t'(len_field_i.width);
  assign field_start = start_pos_i[RingPosW-1:0] + RingPosW'(len_field_i.offset);
  assign field_forced = forced_end_i[RingPosW-1:0] + RingPosW'(len_field_i.offset);

  // ring offsets of the low and high length bytes and of the bytes above them, which must be zero
  always_comb begin
    if (len_field_i.big_endian) begin
      low_offset   = RingPosW'(len_width) - 1'b1;
      high_offset  = RingPosW'(len_width) - RingPosW'(2);
      upper_offset = '0;
    end else begin
      low_offset   = '0;
      high_offset  = RingPosW'(1);
      upper_offset = RingPosW'(2);
    end
    for (int unsigned k = 0; k < UpperBytes; k++) upper_mask_d[k] = (k + 2) < 32'(len_width);
  end

  klt_parser_advance #(
      .Width(OffW + 2)
  ) u_pos (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .start_value_i ((OffW + 2)'(start_pos_i)),
      .forced_value_i((OffW + 2)'(forced_end_i)),
      .forced_i      (forced_i),
      .step_i        ((OffW + 2)'($signed(step_d))),
      .advance_i     (advance_i),
      .addend_i      ((OffW + 2)'(addend)),
      .value_o       (pos_wide),
      .ahead_o       (pos_ahead_o),
      .advanced_o    ()
  );

  assign pos_o = pos_wide[OffW-1:0];

  klt_parser_advance #(
      .Width(OffW + 1)
  ) u_field_end (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .start_value_i ((OffW + 1)'(start_pos_i) + (OffW + 1)'(len_end)),
      .forced_value_i((OffW + 1)'(forced_end_i) + (OffW + 1)'(len_end)),
      .forced_i      (forced_i),
      .step_i        ((OffW + 1)'($signed(step_d))),
      .advance_i     (advance_i),
      .addend_i      ((OffW + 1)'(addend)),
      .value_o       (field_end_o),
      .ahead_o       (),
      .advanced_o    ()
  );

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
      .addend_i      (addend[RingPosW-1:0]),
      .value_o       (),
      .ahead_o       (),
      .advanced_o    (low_advanced)
  );

  klt_parser_advance #(
      .Width(RingPosW)
  ) u_high_pos (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .start_value_i (field_start + high_offset),
      .forced_value_i(field_forced + high_offset),
      .forced_i      (forced_i),
      .step_i        (step_d[RingPosW-1:0]),
      .advance_i     (advance_i),
      .addend_i      (addend[RingPosW-1:0]),
      .value_o       (),
      .ahead_o       (),
      .advanced_o    (high_advanced)
  );

  klt_parser_advance #(
      .Width(RingPosW)
  ) u_upper_pos (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .start_value_i (field_start + upper_offset),
      .forced_value_i(field_forced + upper_offset),
      .forced_i      (forced_i),
      .step_i        (step_d[RingPosW-1:0]),
      .advance_i     (advance_i),
      .addend_i      (addend[RingPosW-1:0]),
      .value_o       (),
      .ahead_o       (),
      .advanced_o    (upper_advanced)
  );

  // The upper bytes are fixed rotations of the decoded first one. They are built from the start
  // and the advanced positions ahead of the message decision, which only picks one.
  function automatic logic [RingBytes-1:0] upper_span(ring_pos_t first_pos,
                                                      logic [UpperBytes-1:0] mask);
    logic [RingBytes-1:0] first;
    logic [RingBytes-1:0] span;
    first = RingBytes'(1) << first_pos;
    span  = '0;
    for (int unsigned p = 0; p < RingBytes; p++) begin
      for (int unsigned k = 0; k < UpperBytes; k++) begin
        if (mask[k] && first[ring_pos_t'(p+RingBytes-k)]) span[p] = 1'b1;
      end
    end
    return span;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_low_en_q <= 1'b0;
      len_high_en_q <= 1'b0;
      upper_mask_q <= '0;
      low_sel_q <= '0;
      high_sel_q <= '0;
      upper_sel_q <= '0;
    end else begin
      if (start_i) begin
        len_low_en_q  <= len_width != '0;
        len_high_en_q <= len_width >= 4'd2;
        upper_mask_q  <= upper_mask_d;
      end
      if (start_i) begin
        low_sel_q  <= RingBytes'(1) << (field_start + low_offset);
        high_sel_q <= RingBytes'(1) << (field_start + high_offset);
      end else if (advance_i) begin
        low_sel_q  <= RingBytes'(1) << low_advanced;
        high_sel_q <= RingBytes'(1) << high_advanced;
      end
      if (start_i) upper_sel_q <= upper_span(field_start + upper_offset, upper_mask_d);
      else if (advance_i) upper_sel_q <= upper_span(upper_advanced, upper_mask_q);
    end
  end

  assign ring_bytes = ring_i;

  always_comb begin
    len_low = '0;
    len_high = '0;
    upper_zero = 1'b1;
    for (int unsigned p = 0; p < RingBytes; p++) begin
      ring_nonzero[p] = ring_bytes[p] != '0;
      if (low_sel_q[p]) len_low = len_low | ring_bytes[p];
      if (high_sel_q[p]) len_high = len_high | ring_bytes[p];
      if (upper_sel_q[p] && ring_nonzero[p]) upper_zero = 1'b0;
    end
    if (!len_low_en_q) len_low = '0;
    if (!len_high_en_q) len_high = '0;
  end

  assign addend = {len_high, len_low};
  assign len_o = addend;

  assign len_upper_zero_o = upper_zero;

`ifndef SYNTHESIS
  a_position_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pos_wide[OffW+1:OffW] == '0);
`endif

endmodule
