module klt_port_fe
  import klt_pkg::*;
  import klt_crc_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull,
    parameter int unsigned Port = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic          [63:0] xgmii_rxd_i,
    input  logic          [ 7:0] xgmii_rxc_i,
    input  klt_tb_out_t          tb_i,
    input  klt_port_cfg_t        cfg_i,
    input  logic                 init_done_i,
    output logic                 word_valid_o,
    output klt_fword_t           word_o,
    output klt_fstart_t          start_o,
    output logic                 verdict_valid_o,
    output klt_fverdict_t        verdict_o,
    output klt_fe_cnt_t          cnt_o,
    output logic                 busy_o
);

  localparam int Lanes = 8;
  localparam int unsigned LaneIdxW = 4;
  localparam int unsigned ByteCountW = 15;
  localparam int unsigned LengthW = 14;
  localparam int unsigned CorrW = 40;
  localparam int unsigned AddendW = CorrW + 1;
  localparam int unsigned TsLowW = 32;
  localparam int unsigned MidW = AddendW - TsLowW;
  localparam int unsigned UpperW = TimeW - TsLowW - MidW;
  localparam int unsigned MinFrameBytes = 64;
  localparam int unsigned StartToSofCycles = 8;
  localparam logic [63:0] IdleData = {Lanes{XgmiiIdle}};

  typedef logic [LaneIdxW-1:0] lane_idx_t;

  // one aligned word on its way from framing to the output
  typedef struct packed {
    logic valid;
    logic sof;
    logic eof;
    logic [3:0] nbytes;
    logic [63:0] data;
    logic start;
    logic empty_frame;
    logic [LengthW-1:0] length;
    logic truncated;
    logic err_char;
    logic oversize;
    logic runt;
    logic check_crc;
    klt_key_t key;
    logic [StepCntW-1:0] step_cnt;
  } slot_t;

  typedef struct packed {
    logic valid;
    logic empty_frame;
    logic [LengthW-1:0] length;
    logic truncated;
    logic err_char;
    logic oversize;
    logic runt;
    logic check_crc;
  } verdict_info_t;

  // input registers, stamped with the time base of the cycle the word arrived
  logic [63:0] in_data_q;
  logic [7:0] in_ctrl_q;
  klt_time_t in_now_q;
  logic [31:0] in_half_q;
  klt_key_t in_tap_q;
  logic [StepCntW-1:0] in_step_q;
  logic start_lane0;
  logic start_lane4;
  logic link_fault;

  assign start_lane0 = in_ctrl_q[0] && (in_data_q[7:0] == XgmiiStart);
  assign start_lane4 = in_ctrl_q[4] && (in_data_q[39:32] == XgmiiStart) && !start_lane0;
  assign link_fault = (in_ctrl_q[0] && (in_data_q[7:0] == XgmiiSeq)) ||
      (in_ctrl_q[4] && (in_data_q[39:32] == XgmiiSeq));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_data_q <= IdleData;
      in_ctrl_q <= '1;
    end else begin
      in_data_q <= xgmii_rxd_i;
      in_ctrl_q <= xgmii_rxc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_now_q  <= tb_i.now;
    in_half_q <= tb_i.half_incr;
    in_tap_q  <= tb_i.tap;
    in_step_q <= tb_i.step_cnt;
  end

  // realignment: a lane-0 start is delayed one word so both alignments have
  // the same latency, and the aligned word holding /S/ in lane 0 is the preamble
  logic [63:0] prev_data_q;
  logic [7:0] prev_ctrl_q;
  klt_time_t prev_now_q;
  logic [31:0] prev_half_q;
  klt_key_t prev_tap_q;
  logic [StepCntW-1:0] prev_step_q;
  logic offset_q;
  logic preamble_q;
  logic [63:0] aligned_data;
  logic [7:0] aligned_ctrl;

  assign aligned_data = offset_q ? {in_data_q[31:0], prev_data_q[63:32]} : prev_data_q;
  assign aligned_ctrl = offset_q ? {in_ctrl_q[3:0], prev_ctrl_q[7:4]} : prev_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_data_q <= IdleData;
      prev_ctrl_q <= '1;
      offset_q <= 1'b0;
      preamble_q <= 1'b0;
    end else begin
      prev_data_q <= in_data_q;
      prev_ctrl_q <= in_ctrl_q;
      if (start_lane0 || start_lane4) offset_q <= start_lane4;
      preamble_q <= start_lane0 || start_lane4;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_now_q  <= in_now_q;
    prev_half_q <= in_half_q;
    prev_tap_q  <= in_tap_q;
    prev_step_q <= in_step_q;
  end

  // aligned word
  logic [63:0] a_data_q;
  logic [7:0] a_ctrl_q;
  logic a_pre_q;
  logic a_offset_q;
  klt_time_t a_now_q;
  logic [31:0] a_half_q;
  klt_key_t a_key_q;
  logic [StepCntW-1:0] a_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_data_q <= IdleData;
      a_ctrl_q <= '1;
      a_pre_q  <= 1'b0;
    end else begin
      a_data_q <= aligned_data;
      a_ctrl_q <= aligned_ctrl;
      a_pre_q  <= preamble_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a_offset_q <= offset_q;
    a_now_q <= prev_now_q;
    a_half_q <= prev_half_q;
    a_key_q <= prev_tap_q + KeyW'(offset_q);
    a_step_q <= prev_step_q;
  end

  // control characters of the aligned word: /E/ marks an error and the frame
  // goes on, any other control character ends the frame in its lane
  logic [Lanes-1:0] a_err;
  logic [Lanes-1:0] a_term;
  lane_idx_t a_term_lane;
  logic [7:0] a_term_char;
  logic a_err_before;

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      a_err[i]  = a_ctrl_q[i] && (a_data_q[8*i+:8] == XgmiiError);
      a_term[i] = a_ctrl_q[i] && !a_err[i];
    end
    a_term_lane = lane_idx_t'(Lanes);
    a_term_char = XgmiiIdle;
    for (int i = Lanes - 1; i >= 0; i--) begin
      if (a_term[i]) begin
        a_term_lane = lane_idx_t'(i);
        a_term_char = a_data_q[8*i+:8];
      end
    end
    a_err_before = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      if (lane_idx_t'(i) < a_term_lane) a_err_before = a_err_before | a_err[i];
    end
  end

  // framing stage, with the aligned word behind it as lookahead
  logic [63:0] b_data_q;
  logic b_pre_q;
  logic b_offset_q;
  lane_idx_t b_term_lane_q;
  logic [7:0] b_term_char_q;
  logic b_err_before_q;
  klt_time_t b_now_q;
  logic [31:0] b_half_q;
  klt_key_t b_key_q;
  logic [StepCntW-1:0] b_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_pre_q <= 1'b0;
      b_term_lane_q <= '0;
      b_term_char_q <= XgmiiIdle;
      b_err_before_q <= 1'b0;
    end else begin
      b_pre_q <= a_pre_q;
      b_term_lane_q <= a_term_lane;
      b_term_char_q <= a_term_char;
      b_err_before_q <= a_err_before;
    end
  end

  always_ff @(posedge clk_i) begin
    b_data_q <= a_data_q;
    b_offset_q <= a_offset_q;
    b_now_q <= a_now_q;
    b_half_q <= a_half_q;
    b_key_q <= a_key_q;
    b_step_q <= a_step_q;
  end

  // Port settings are registered at the input. The copy follows the register block through
  // reset, so the first cycle after reset sees its reset values.
  klt_port_cfg_t cfg_q;

  always_ff @(posedge clk_i) cfg_q <= cfg_i;

  logic in_frame_q;
  logic first_q;
  logic err_q;
  logic [ByteCountW-1:0] byte_count_q;
  logic [LengthW-1:0] max_len_q;
  logic corr_busy;
  logic signed [CorrW-1:0] corr;
  logic enable;
  logic frame_start;
  logic accept_start;
  logic empty_frame;
  logic discard;
  logic [3:0] b_nbytes;
  logic [ByteCountW-1:0] count_next;
  logic ends_here;
  logic [7:0] end_char;
  logic over;
  logic cut;
  logic b_eof;
  logic end_term;
  logic end_trunc;
  logic end_other;

  assign enable = cfg_q.enable && !corr_busy;
  assign frame_start = !in_frame_q && b_pre_q;
  assign empty_frame = frame_start && a_term[0];
  assign accept_start = frame_start && !a_term[0] && enable && init_done_i;
  assign discard = frame_start && !(enable && init_done_i);

  assign b_nbytes = b_term_lane_q[3] ? 4'd8 : b_term_lane_q;
  assign count_next = byte_count_q + ByteCountW'(b_nbytes);
  assign ends_here = !b_term_lane_q[3] || a_term[0];
  assign end_char = !b_term_lane_q[3] ? b_term_char_q : a_data_q[7:0];
  assign over = count_next > ByteCountW'(max_len_q);
  assign cut = over && !ends_here;
  assign b_eof = ends_here || over;
  assign end_term = !cut && (end_char == XgmiiTerm);
  assign end_trunc = !cut && (end_char == XgmiiStart);
  assign end_other = !cut && !end_term && !end_trunc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      first_q <= 1'b0;
      err_q <= 1'b0;
      byte_count_q <= '0;
      max_len_q <= '0;
    end else if (accept_start) begin
      in_frame_q <= 1'b1;
      first_q <= 1'b1;
      err_q <= 1'b0;
      byte_count_q <= '0;
      max_len_q <= cfg_q.max_len;
    end else if (in_frame_q) begin
      first_q <= 1'b0;
      err_q <= err_q || b_err_before_q;
      byte_count_q <= count_next;
      if (b_eof) in_frame_q <= 1'b0;
    end
  end

  klt_fe_corr #(
      .CorrW(CorrW)
  ) u_corr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (cfg_q.enable),
      .corr_ps_i(cfg_q.corr_ps),
      .idle_i   (!in_frame_q),
      .busy_o   (corr_busy),
      .corr_o   (corr)
  );

  // timestamp: correction and half increment, then a split 80-bit add, with
  // no carry chain longer than 32 bits in one stage
  slot_t c_slot_q;
  klt_time_t c_now_q;
  logic [TsLowW-1:0] c_addend_low_q;
  logic c_addend_carry_q;
  logic signed [CorrW-TsLowW-1:0] c_corr_high_q;
  slot_t b_slot;

  always_comb begin
    b_slot = '0;
    b_slot.valid = in_frame_q;
    b_slot.sof = first_q;
    b_slot.eof = b_eof;
    b_slot.nbytes = b_nbytes;
    b_slot.data = b_data_q;
    b_slot.start = accept_start;
    b_slot.empty_frame = empty_frame && enable && init_done_i;
    b_slot.length = count_next[ByteCountW-1] ? '1 : count_next[LengthW-1:0];
    b_slot.truncated = end_trunc;
    b_slot.err_char = err_q || b_err_before_q || end_other;
    b_slot.oversize = over;
    b_slot.runt = count_next < ByteCountW'(MinFrameBytes);
    b_slot.check_crc = end_term;
    b_slot.key = b_key_q;
    b_slot.step_cnt = b_step_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_slot_q <= '0;
    end else begin
      c_slot_q <= b_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    c_now_q <= b_now_q;
    {c_addend_carry_q, c_addend_low_q} <= {1'b0, corr[TsLowW-1:0]} +
        {1'b0, (b_offset_q ? b_half_q : 32'd0)};
    c_corr_high_q <= signed'(corr[CorrW-1:TsLowW]);
  end

  slot_t d_slot_q;
  logic [TsLowW-1:0] d_ts_low_q;
  logic d_carry_q;
  logic [MidW-1:0] d_mid_q;
  logic signed [MidW-1:0] d_addend_mid_q;
  logic [UpperW-1:0] d_upper_q;
  logic [UpperW-1:0] d_upper_inc_q;
  logic [UpperW-1:0] d_upper_dec_q;
  logic signed [MidW+1:0] mid_sum;
  logic [UpperW-1:0] upper;
  klt_time_t d_ts;

  // the addend above bit 31 is a small signed value, so the upper bits only
  // move by -1, 0 or +1 and are chosen from precomputed copies
  assign mid_sum = signed'({2'b00, d_mid_q}) + (MidW + 2)'(d_addend_mid_q) +
      signed'((MidW + 2)'(d_carry_q));
  assign upper = mid_sum[MidW+1] ? d_upper_dec_q : (mid_sum[MidW] ? d_upper_inc_q : d_upper_q);
  assign d_ts = {upper, mid_sum[MidW-1:0], d_ts_low_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_slot_q <= '0;
    end else begin
      d_slot_q <= c_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    {d_carry_q, d_ts_low_q} <= {1'b0, c_now_q[TsLowW-1:0]} + {1'b0, c_addend_low_q};
    d_mid_q <= c_now_q[TsLowW+MidW-1:TsLowW];
    d_addend_mid_q <= MidW'(c_corr_high_q) + signed'(MidW'(c_addend_carry_q));
    d_upper_q <= c_now_q[TimeW-1:TsLowW+MidW];
    d_upper_inc_q <= c_now_q[TimeW-1:TsLowW+MidW] + 1'b1;
    d_upper_dec_q <= c_now_q[TimeW-1:TsLowW+MidW] - 1'b1;
  end

  // output word and start record
  slot_t e_slot_q;
  klt_time_t e_ts_q;
  logic [31:0] e_data8_q;
  logic [31:0] e_data4_q;
  klt_time_t start_ts_q;
  klt_key_t start_key_q;
  logic [StepCntW-1:0] start_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_slot_q <= '0;
      start_ts_q <= '0;
      start_key_q <= '0;
      start_step_q <= '0;
    end else begin
      e_slot_q <= d_slot_q;
      if (d_slot_q.start) begin
        start_ts_q   <= d_ts;
        start_key_q  <= d_slot_q.key;
        start_step_q <= d_slot_q.step_cnt;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    e_ts_q <= d_ts;
    e_data8_q <= crc32_bytes(32'h0, CrcDataW'(d_slot_q.data), 8);
    e_data4_q <= crc32_bytes(32'h0, CrcDataW'(d_slot_q.data), 4);
  end

  assign word_valid_o = e_slot_q.valid;
  assign word_o.sof = e_slot_q.sof;
  assign word_o.eof = e_slot_q.eof;
  assign word_o.nbytes = e_slot_q.nbytes;
  assign word_o.data = e_slot_q.data;
  assign word_o.ts = e_ts_q;
  // the half increment of the sof word's cycle goes out with the record
  assign start_o.ts = start_ts_q;
  assign start_o.key = start_key_q;
  assign start_o.step_cnt = start_step_q;
  assign start_o.port = PortW'(Port);
  assign start_o.upper_offset = tb_i.half_incr;

  // crc: full words in one step, the last word as 4, 2 and 1 byte steps
  logic [31:0] crc_q;
  logic [31:0] crc_tail_q;
  logic [31:0] crc_full;
  verdict_info_t e_info;
  verdict_info_t p1_info_q;
  verdict_info_t p2_info_q;
  logic [31:0] p1_crc_q;
  logic [31:0] p1_rest_q;
  logic [1:0] p1_left_q;
  logic [31:0] p2_crc_q;
  logic [7:0] p2_rest_q;
  logic p2_left_q;
  logic [31:0] crc_final;

  // the crc is linear, so the data terms are computed a stage early and only
  // the state terms remain in the loop
  assign crc_full = crc32_bytes(crc_q, '0, 8) ^ e_data8_q;

  always_comb begin
    e_info.valid = e_slot_q.valid && e_slot_q.eof;
    e_info.empty_frame = e_slot_q.empty_frame;
    e_info.length = e_slot_q.length;
    e_info.truncated = e_slot_q.truncated;
    e_info.err_char = e_slot_q.err_char;
    e_info.oversize = e_slot_q.oversize;
    e_info.runt = e_slot_q.runt;
    e_info.check_crc = e_slot_q.check_crc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_info_q <= '0;
      p2_info_q <= '0;
    end else begin
      p1_info_q <= e_info;
      p2_info_q <= p1_info_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // the start slot just ahead of the first word loads the initial value
    if (e_slot_q.start) crc_q <= CrcInit;
    else if (e_slot_q.valid && !e_slot_q.eof) crc_q <= crc_full;

    if (e_slot_q.nbytes[3]) begin
      p1_crc_q  <= crc_full;
      p1_left_q <= 2'd0;
    end else begin
      p1_crc_q  <= e_slot_q.nbytes[2] ? (crc32_bytes(crc_tail_q, '0, 4) ^ e_data4_q) : crc_tail_q;
      p1_left_q <= e_slot_q.nbytes[1:0];
    end
    p1_rest_q <= e_slot_q.nbytes[2] ? e_slot_q.data[63:32] : e_slot_q.data[31:0];

    p2_crc_q  <= p1_left_q[1] ? crc32_bytes(p1_crc_q, CrcDataW'(p1_rest_q), 2) : p1_crc_q;
    p2_rest_q <= p1_left_q[1] ? p1_rest_q[23:16] : p1_rest_q[7:0];
    p2_left_q <= p1_left_q[0];
  end

  // A copy of the state feeds the short steps of the last word, which keeps their load off the
  // full-word loop. It is kept apart so that synthesis does not join it with the state.
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (e_slot_q.start) crc_tail_q <= CrcInit;
    else if (e_slot_q.valid && !e_slot_q.eof) crc_tail_q <= crc_full;
  end

  assign crc_final = p2_left_q ? crc32_bytes(p2_crc_q, CrcDataW'(p2_rest_q), 1) : p2_crc_q;

  // verdict and counters
  logic crc_err;
  logic good;
  klt_fverdict_t verdict_q;
  logic verdict_valid_q;
  klt_fe_cnt_t cnt_q;

  assign crc_err = p2_info_q.check_crc && (crc_final != CrcResidue);
  assign good = !(crc_err || p2_info_q.runt || p2_info_q.oversize || p2_info_q.err_char ||
                  p2_info_q.truncated);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_q <= 1'b0;
      verdict_q <= '0;
      cnt_q <= '0;
    end else begin
      verdict_valid_q <= p2_info_q.valid;
      if (p2_info_q.valid) begin
        verdict_q.good <= good;
        verdict_q.crc_err <= crc_err;
        verdict_q.runt <= p2_info_q.runt;
        verdict_q.oversize <= p2_info_q.oversize;
        verdict_q.err_char <= p2_info_q.err_char;
        verdict_q.truncated <= p2_info_q.truncated;
        verdict_q.length <= p2_info_q.length;
      end

      cnt_q.frame <= p2_info_q.valid;
      cnt_q.bytes <= (p2_info_q.valid && good) ? p2_info_q.length : '0;
      cnt_q.crc_err <= p2_info_q.valid && crc_err;
      cnt_q.runt <= (p2_info_q.valid && p2_info_q.runt) || p2_info_q.empty_frame;
      cnt_q.oversize <= p2_info_q.valid && p2_info_q.oversize;
      cnt_q.err_char <= p2_info_q.valid && p2_info_q.err_char;
      cnt_q.truncated <= p2_info_q.valid && p2_info_q.truncated;
      cnt_q.link_fault <= link_fault;
      cnt_q.discard <= discard;
    end
  end

  assign verdict_valid_o = verdict_valid_q;
  assign verdict_o = verdict_q;
  assign cnt_o = cnt_q;

  // Busy covers a frame before its decision only while the port is enabled, and after it only
  // when it was accepted, so that a disabled port never holds off a mode change.
  logic held_start;
  logic held_frame;
  logic held_end;

  assign held_start = (start_lane0 || start_lane4 || preamble_q || a_pre_q || b_pre_q) &&
      cfg_q.enable;
  assign held_frame = in_frame_q || c_slot_q.valid || d_slot_q.valid || e_slot_q.valid ||
      c_slot_q.empty_frame || d_slot_q.empty_frame || e_slot_q.empty_frame;
  assign held_end = p1_info_q.valid || p2_info_q.valid || p1_info_q.empty_frame ||
      p2_info_q.empty_frame || verdict_valid_q || cnt_q.runt;
  assign busy_o = held_start || held_frame || held_end;

`ifndef SYNTHESIS
  initial begin
    assert (StartToSofCycles < Cfg.FePipeDepth)
    else $fatal(1, "port %0d: front end deeper than FePipeDepth", Port);
  end

  a_frame_word_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_frame_q |-> !b_pre_q && b_nbytes != 0);
  a_nbytes_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_o |-> word_o.nbytes >= 4'd1 && word_o.nbytes <= 4'd8);
  a_full_inner_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_o && !word_o.eof |-> word_o.nbytes == 4'd8);
  a_verdict_follows_eof :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_o && word_o.eof |-> ##3 verdict_valid_o);
  a_verdict_has_eof :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_valid_o |-> $past(
      word_valid_o && word_o.eof, 3
  ));
  a_crc_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_slot_q.valid |-> crc_tail_q == crc_q);
  a_sof_follows_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_slot_q.start |-> ##2 word_valid_o && word_o.sof);
  a_timestamps_nondecreasing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_o && !word_o.sof && e_slot_q.step_cnt == $past(
      e_slot_q.step_cnt
  ) |-> word_o.ts >= $past(
      word_o.ts
  ));
`endif

endmodule
