module klt_parser_plan
  import klt_pkg::*;
  import klt_parser_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     plan_i,
    input  logic                     decide_i,
    input  logic                     tcp_i,
    input  logic                     syn_i,
    input  logic     [         31:0] seq_i,
    input  klt_off_t                 payload_start_i,
    input  klt_off_t                 payload_end_i,
    input  logic     [         10:0] first_offset_i,
    input  logic                     state_valid_i,
    input  logic     [         31:0] expected_i,
    input  logic                     carry_valid_i,
    input  logic     [CarryLenW-1:0] carry_len_i,
    input  logic     [         15:0] carry_remaining_i,
    output logic                     use_carry_o,
    output logic                     resync_o,
    output logic                     skip_o,
    output klt_off_t                 start_pos_o,
    output klt_off_t                 first_new_o,
    output klt_off_t                 forced_end_o,
    output logic                     retrans_o,
    output logic                     gap_o,
    output logic                     carry_drop_o,
    output logic     [         31:0] expected_o
);

  // tcp plan, first stage: differences of the head segment against the state
  klt_off_t seg_len_q;
  logic delta_zero_q;
  logic delta_neg_q;
  logic [31:0] overlap_q;
  klt_off_t carry_start_q;
  klt_off_t carry_end_q;
  klt_off_t udp_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_len_q <= '0;
      delta_zero_q <= 1'b0;
      delta_neg_q <= 1'b0;
      overlap_q <= '0;
      carry_start_q <= '0;
      carry_end_q <= '0;
      udp_start_q <= '0;
    end else if (plan_i) begin
      logic [31:0] delta;
      delta = seq_i - expected_i;
      seg_len_q <= payload_end_i - payload_start_i;
      delta_zero_q <= delta == '0;
      delta_neg_q <= delta[31];
      overlap_q <= expected_i - seq_i;
      carry_start_q <= payload_start_i - klt_off_t'(carry_len_i);
      carry_end_q <= payload_start_i + klt_off_t'(carry_remaining_i);
      udp_start_q <= payload_start_i + klt_off_t'(first_offset_i);
    end
  end

  // second stage: the decision and the start of extraction
  logic plan_skip;
  logic plan_retrans;
  logic plan_gap;
  logic plan_carry_drop;
  logic [31:0] plan_expected;
  klt_off_t skip_bytes;
  logic use_carry;
  logic use_carry_q;
  logic plan_resync;
  logic resync_q;
  logic skip_q;
  klt_off_t start_pos_q;
  klt_off_t first_new_q;
  klt_off_t forced_end_q;
  logic plan_retrans_q;
  logic plan_gap_q;
  logic plan_carry_drop_q;
  logic [31:0] expected_next_q;

  always_comb begin
    logic real_carry;
    logic resync_pending;
    logic overlap_covers;

    real_carry = carry_valid_i && (carry_len_i != '0);
    resync_pending = carry_valid_i && (carry_len_i == '0);
    overlap_covers = (overlap_q[31:OffW] != '0) || (overlap_q[OffW-1:0] >= seg_len_q);
    skip_bytes = '0;
    use_carry = 1'b0;
    plan_resync = 1'b0;
    plan_skip = 1'b0;
    plan_retrans = 1'b0;
    plan_gap = 1'b0;
    plan_carry_drop = 1'b0;
    plan_expected = seq_i + 32'(seg_len_q);

    if (syn_i) begin
      plan_carry_drop = real_carry;
      plan_expected   = seq_i + 32'(seg_len_q) + 32'd1;
    end else if (!state_valid_i) begin
      plan_expected = seq_i + 32'(seg_len_q);
    end else if (seg_len_q == '0) begin
      plan_skip = 1'b1;
    end else if (delta_zero_q) begin
      use_carry   = real_carry;
      plan_resync = resync_pending;
    end else if (delta_neg_q) begin
      plan_retrans = 1'b1;
      if (overlap_covers) begin
        plan_skip = 1'b1;
      end else begin
        skip_bytes  = overlap_q[OffW-1:0];
        use_carry   = real_carry;
        plan_resync = resync_pending;
      end
    end else begin
      plan_gap = 1'b1;
      plan_carry_drop = real_carry;
      plan_resync = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_carry_q <= 1'b0;
      resync_q <= 1'b0;
      skip_q <= 1'b0;
      start_pos_q <= '0;
      first_new_q <= '0;
      forced_end_q <= '0;
      plan_retrans_q <= 1'b0;
      plan_gap_q <= 1'b0;
      plan_carry_drop_q <= 1'b0;
      expected_next_q <= '0;
    end else if (decide_i) begin
      use_carry_q <= use_carry;
      resync_q <= plan_resync;
      skip_q <= tcp_i && plan_skip;
      first_new_q <= tcp_i ? payload_start_i + skip_bytes : payload_start_i;
      if (!tcp_i) start_pos_q <= udp_start_q;
      else if (use_carry) start_pos_q <= carry_start_q + skip_bytes;
      else start_pos_q <= payload_start_i + skip_bytes;
      forced_end_q <= carry_end_q + skip_bytes;
      plan_retrans_q <= plan_retrans;
      plan_gap_q <= plan_gap;
      plan_carry_drop_q <= plan_carry_drop;
      expected_next_q <= plan_expected;
    end
  end

  assign use_carry_o = use_carry_q;
  assign resync_o = resync_q;
  assign skip_o = skip_q;
  assign start_pos_o = start_pos_q;
  assign first_new_o = first_new_q;
  assign forced_end_o = forced_end_q;
  assign retrans_o = plan_retrans_q;
  assign gap_o = plan_gap_q;
  assign carry_drop_o = plan_carry_drop_q;
  assign expected_o = expected_next_q;

endmodule
