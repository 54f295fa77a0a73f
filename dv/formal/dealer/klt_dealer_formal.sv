module klt_dealer_formal
  import klt_pkg::*;
#(
    parameter int unsigned DealBufBytes = 128,
    parameter int unsigned PayloadBufDepth = 32,
    parameter int unsigned CountW = 16,
    parameter int unsigned LengthW = 12,
    parameter bit Narrow = 1'b0,
    parameter int unsigned Checks = 0,
    parameter logic [31:0] TapStart = 32'hffff_ffc0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  klt_key_t                             tap_i,
    input  logic          [          13:0]       max_len_i,
    input  logic                                 mode_req_i,
    input  logic          [GroupLanes-1:0]       fe_busy_i,
    input  klt_fwide_t                           wide_blocks_i,
    input  klt_fstart_t                          wide_start_i,
    input  logic          [           1:0]       wide_verdict_valid_i,
    input  klt_fverdict_t [           1:0]       wide_verdict_i,
    input  logic                                 wide_busy_i,
    input  logic          [GroupLanes-1:0]       parser_busy_i,
    input  logic          [GroupLanes-1:0][15:0] parser_level_i,
    input  logic          [          13:0]       start_len_i,
    input  logic                                 start_mode_i,
    input  logic          [    CountW-1:0]       watch_frame_i,
    input  logic          [   LengthW-1:0]       watch_word_i,
    output logic                                 mode_o,
    output logic          [GroupLanes-1:0]       word_valid_o,
    output klt_fword_t    [GroupLanes-1:0]       word_o,
    output logic          [GroupLanes-1:0]       verdict_valid_o,
    output klt_deal_wm_t  [GroupLanes-1:0]       wm_o,
    output klt_deal_cnt_t                        cnt_o
);

  localparam int unsigned Parsers = GroupLanes;
  localparam int unsigned Words = DealBufBytes / 8;
  localparam int unsigned SampleWindow = 30;
  localparam int unsigned VerdictDelay = 12;
  localparam int unsigned DecisionDelay = 6;
  localparam int unsigned PresentDelay = 10;
  localparam int unsigned QueueDepth = 8;
  localparam klt_key_t KeyWindow = 32'd98;
  localparam klt_key_t FloorColumns = 32'd104;

  function automatic klt_cfg_t small_cfg();
    klt_cfg_t cfg;
    cfg = KltCfgFull;
    cfg.DealBufBytes = DealBufBytes;
    cfg.PayloadBufDepth = PayloadBufDepth;
    return cfg;
  endfunction

  localparam klt_cfg_t Cfg = small_cfg();

  function automatic logic key_before(klt_key_t a, klt_key_t b);
    klt_key_t difference;
    difference = a - b;
    return difference[KeyW-1];
  endfunction

  function automatic logic [2:0] lane_count(logic [GroupLanes-1:0] lanes);
    logic [2:0] count;
    count = '0;
    for (int lane = 0; lane < GroupLanes; lane++) count = count + 3'(lanes[lane]);
    return count;
  endfunction

  // With Narrow set, words carry two data bits and no time, and start records their key
  // only. The dealer moves these fields without reading them, and the header decode that
  // reads the data is cut in the proof, so two bits still tell every word apart.
  klt_fwide_t  blocks;
  klt_fstart_t start_in;

  always_comb begin
    blocks   = wide_blocks_i;
    start_in = wide_start_i;
    if (Narrow) begin
      for (int lane = 0; lane < GroupLanes; lane++) begin
        blocks.block[lane].data = {62'd0, wide_blocks_i.block[lane].data[1:0]};
        blocks.block[lane].ts   = '0;
      end
      start_in = '0;
      start_in.key = wide_start_i.key;
    end
  end

  // dealer
  klt_tb_out_t tb;
  klt_port_cfg_t cfg;
  klt_fstart_t [GroupLanes-1:0] start;
  klt_fverdict_t [GroupLanes-1:0] verdict;

  always_comb begin
    tb = '0;
    tb.tap = tap_i;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.max_len = max_len_i;
  end

  klt_port_dealer #(
      .Cfg  (Cfg),
      .Group(0)
  ) u_dealer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .tb_i                (tb),
      .cfg_i               (cfg),
      .mode_req_i          (mode_req_i),
      .mode_o              (mode_o),
      .fe_word_valid_i     ('0),
      .fe_word_i           ('0),
      .fe_start_i          ('0),
      .fe_verdict_valid_i  ('0),
      .fe_verdict_i        ('0),
      .fe_busy_i           (fe_busy_i),
      .wide_blocks_i       (blocks),
      .wide_start_i        (start_in),
      .wide_verdict_valid_i(wide_verdict_valid_i),
      .wide_verdict_i      (wide_verdict_i),
      .wide_busy_i         (wide_busy_i),
      .word_valid_o        (word_valid_o),
      .word_o              (word_o),
      .start_o             (start),
      .verdict_valid_o     (verdict_valid_o),
      .verdict_o           (verdict),
      .wm_o                (wm_o),
      .parser_busy_i       (parser_busy_i),
      .parser_level_i      (parser_level_i),
      .cnt_o               (cnt_o)
  );

  // cycles since reset, saturating
  logic [1:0] run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= '0;
    else if (run_q != 2'd3) run_q <= run_q + 1'b1;
  end

  // max_len history, as the proof's start state assumes it
  logic [SampleWindow-2:0][13:0] len_history_q;
  logic [13:0] len_peak;
  logic [LengthW-1:0] cap_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) len_history_q <= {(SampleWindow - 1) {start_len_i}};
    else len_history_q <= {len_history_q[SampleWindow-3:0], max_len_i};
  end

  always_comb begin
    len_peak = max_len_i;
    for (int index = 0; index < SampleWindow - 1; index++) begin
      if (len_history_q[index] > len_peak) len_peak = len_history_q[index];
    end
    cap_now = LengthW'(len_peak[13:3]) + 1'b1;
  end

  // wide input framing
  logic open_q;
  logic [LengthW-1:0] length_q;
  logic [LengthW-1:0] cap_q;
  logic [CountW-1:0] frame_q;
  logic [CountW-1:0] sof_total_q;
  logic [CountW-1:0] eof_total_q;
  logic open;
  logic [LengthW-1:0] length;
  logic [LengthW-1:0] cap;
  logic [CountW-1:0] frame;
  logic [2:0] sofs;
  logic [2:0] eofs;
  logic framing_ok;
  logic length_ok;
  logic nbytes_ok;
  logic arrival_sof;
  logic watch_sof;
  logic watch_capture;
  klt_fword_t watch_block;
  logic watch_end;
  logic [LengthW-1:0] watch_end_length;

  always_comb begin
    open = open_q;
    length = length_q;
    cap = cap_q;
    frame = frame_q;
    sofs = '0;
    eofs = '0;
    framing_ok = 1'b1;
    length_ok = 1'b1;
    nbytes_ok = 1'b1;
    watch_sof = 1'b0;
    watch_capture = 1'b0;
    watch_block = '0;
    watch_end = 1'b0;
    watch_end_length = '0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (wide_blocks_i.valid[lane]) begin
        if (wide_blocks_i.block[lane].sof) begin
          framing_ok &= !open;
          open = 1'b1;
          length = '0;
          cap = cap_now;
          frame = sof_total_q;
          sofs = sofs + 1'b1;
          if (sof_total_q == watch_frame_i) watch_sof = 1'b1;
        end else begin
          framing_ok &= open;
        end
        if (open) begin
          if (frame == watch_frame_i && length == watch_word_i) begin
            watch_capture = 1'b1;
            watch_block   = blocks.block[lane];
          end
          length = length + 1'b1;
          length_ok &= length <= cap;
          if (wide_blocks_i.block[lane].eof) begin
            nbytes_ok &= wide_blocks_i.block[lane].nbytes inside {[4'd1 : 4'd8]};
            open = 1'b0;
            eofs = eofs + 1'b1;
            if (frame == watch_frame_i) begin
              watch_end = 1'b1;
              watch_end_length = length;
            end
          end else begin
            nbytes_ok &= wide_blocks_i.block[lane].nbytes == 4'd8;
          end
        end
      end else begin
        framing_ok &= !open;
      end
    end
    arrival_sof = sofs != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      length_q <= '0;
      cap_q <= '0;
      frame_q <= '0;
      sof_total_q <= '0;
      eof_total_q <= '0;
    end else begin
      open_q <= open;
      length_q <= length;
      cap_q <= cap;
      frame_q <= frame;
      sof_total_q <= sof_total_q + CountW'(sofs);
      eof_total_q <= eof_total_q + CountW'(eofs);
    end
  end

  // keys
  logic seen_key_q;
  klt_key_t last_key_q;
  logic key_ok;

  assign key_ok = !arrival_sof || (!key_before(
      wide_start_i.key, tap_i - KeyWindow
  ) && !key_before(
      tap_i + 1'b1, wide_start_i.key
  ) && (!seen_key_q || !key_before(
      wide_start_i.key, last_key_q
  )));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_key_q <= 1'b0;
      last_key_q <= '0;
    end else if (arrival_sof) begin
      seen_key_q <= 1'b1;
      last_key_q <= wide_start_i.key;
    end
  end

  // verdicts: in frame order, after the eof block and at most 12 cycles after it
  logic [CountW-1:0] verdict_total_q;
  logic [VerdictDelay-1:1][CountW-1:0] eof_delay_q;
  logic [1:0] verdicts_in;
  logic verdict_order_ok;
  logic verdict_after_eof;
  logic verdict_in_time;
  logic watch_verdict_in;
  klt_fverdict_t watch_verdict_value;

  assign verdicts_in = 2'(wide_verdict_valid_i[0]) + 2'(wide_verdict_valid_i[1]);
  assign verdict_order_ok = !wide_verdict_valid_i[1] || wide_verdict_valid_i[0];
  assign verdict_after_eof = verdict_total_q + CountW'(verdicts_in) <= eof_total_q;
  assign verdict_in_time = verdict_total_q + CountW'(verdicts_in) >= eof_delay_q[VerdictDelay-1];

  always_comb begin
    watch_verdict_in = 1'b0;
    watch_verdict_value = wide_verdict_i[0];
    if (wide_verdict_valid_i[0] && verdict_total_q == watch_frame_i) watch_verdict_in = 1'b1;
    if (wide_verdict_valid_i[1] && verdict_total_q + 1'b1 == watch_frame_i) begin
      watch_verdict_in = 1'b1;
      watch_verdict_value = wide_verdict_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_total_q <= '0;
      eof_delay_q <= '0;
    end else begin
      verdict_total_q <= verdict_total_q + CountW'(verdicts_in);
      eof_delay_q <= {eof_delay_q[VerdictDelay-2:1], eof_total_q};
    end
  end

  // the wide front end is busy from a frame's start to its verdict
  logic wide_held;
  logic wide_idle_in_25g;

  assign wide_held = open_q || open || arrival_sof ||
      verdict_total_q + CountW'(verdicts_in) != eof_total_q + CountW'(eofs);
  assign wide_idle_in_25g = mode_o || (wide_blocks_i.valid == '0 && wide_verdict_valid_i == '0);

  // the watched frame at the input
  klt_fstart_t watch_start_q;
  klt_fword_t watch_word_q;
  klt_fverdict_t watch_verdict_q;
  logic watch_word_seen_q;
  logic watch_ended_q;
  logic watch_verdict_seen_q;
  logic [LengthW-1:0] watch_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_start_q <= '0;
      watch_word_q <= '0;
      watch_verdict_q <= '0;
      watch_word_seen_q <= 1'b0;
      watch_ended_q <= 1'b0;
      watch_verdict_seen_q <= 1'b0;
      watch_length_q <= '0;
    end else begin
      if (watch_sof) watch_start_q <= start_in;
      if (watch_capture) begin
        watch_word_q <= watch_block;
        watch_word_seen_q <= 1'b1;
      end
      if (watch_end) begin
        watch_ended_q  <= 1'b1;
        watch_length_q <= watch_end_length;
      end
      if (watch_verdict_in) begin
        watch_verdict_q <= watch_verdict_value;
        watch_verdict_seen_q <= 1'b1;
      end
    end
  end

  // decisions, taken from the counters in frame order
  logic [DecisionDelay-1:0] sof_delay_q;
  logic decision;
  logic decision_placed;
  logic [1:0] decision_parser;
  logic decision_one;
  logic decision_on_time;
  logic [CountW-1:0] decided_q;
  logic [Parsers-1:0][CountW-1:0] dealt_q;
  logic watch_decided_q;
  logic watch_placed_q;
  logic [1:0] watch_parser_q;
  logic [CountW-1:0] watch_ahead_q;
  logic watch_decision;

  always_comb begin
    decision = cnt_o.drop || cnt_o.dealt != '0;
    decision_placed = cnt_o.dealt != '0;
    decision_parser = '0;
    for (int parser = 0; parser < Parsers; parser++) begin
      if (cnt_o.dealt[parser]) decision_parser = 2'(parser);
    end
  end

  assign decision_one = lane_count(cnt_o.dealt) + 3'(cnt_o.drop) <= 3'd1;
  assign decision_on_time = decision == sof_delay_q[DecisionDelay-1];
  assign watch_decision = decision && decided_q == watch_frame_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sof_delay_q <= '0;
      decided_q <= '0;
      dealt_q <= '0;
      watch_decided_q <= 1'b0;
      watch_placed_q <= 1'b0;
      watch_parser_q <= '0;
      watch_ahead_q <= '0;
    end else begin
      sof_delay_q <= {sof_delay_q[DecisionDelay-2:0], arrival_sof && mode_o};
      decided_q   <= decided_q + CountW'(decision);
      for (int parser = 0; parser < Parsers; parser++) begin
        dealt_q[parser] <= dealt_q[parser] + CountW'(cnt_o.dealt[parser]);
      end
      if (watch_decision) begin
        watch_decided_q <= 1'b1;
        watch_placed_q  <= decision_placed;
        watch_parser_q  <= decision_parser;
        watch_ahead_q   <= dealt_q[decision_parser];
      end
    end
  end

  // parser outputs
  logic [Parsers-1:0][CountW-1:0] out_sofs_q;
  logic [Parsers-1:0][CountW-1:0] out_eofs_q;
  logic [Parsers-1:0][CountW-1:0] out_verdicts_q;
  logic [Parsers-1:0][CountW-1:0] out_words_q;
  logic [Parsers-1:0][LengthW-1:0] out_index_q;
  logic [Parsers-1:0] out_open_q;
  logic [Parsers-1:0] shown;
  logic [Parsers-1:0] shown_sof;
  logic [Parsers-1:0][CountW-1:0] shown_frame;
  logic [Parsers-1:0][LengthW-1:0] shown_index;
  logic [Parsers-1:0] is_watch_parser;
  logic [Parsers-1:0] shows_watch;

  always_comb begin
    for (int parser = 0; parser < Parsers; parser++) begin
      shown[parser] = mode_o && word_valid_o[parser];
      shown_sof[parser] = shown[parser] && word_o[parser].sof;
      shown_frame[parser] = word_o[parser].sof ? out_sofs_q[parser] : out_sofs_q[parser] - 1'b1;
      shown_index[parser] = word_o[parser].sof ? '0 : out_index_q[parser];
      is_watch_parser[parser] = watch_placed_q && watch_parser_q == 2'(parser);
      shows_watch[parser] = is_watch_parser[parser] && shown[parser] &&
          shown_frame[parser] == watch_ahead_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_sofs_q <= '0;
      out_eofs_q <= '0;
      out_verdicts_q <= '0;
      out_words_q <= '0;
      out_index_q <= '0;
      out_open_q <= '0;
    end else begin
      for (int parser = 0; parser < Parsers; parser++) begin
        if (shown[parser]) begin
          out_sofs_q[parser]  <= out_sofs_q[parser] + CountW'(word_o[parser].sof);
          out_eofs_q[parser]  <= out_eofs_q[parser] + CountW'(word_o[parser].eof);
          out_words_q[parser] <= out_words_q[parser] + 1'b1;
          out_index_q[parser] <= shown_index[parser] + 1'b1;
          out_open_q[parser]  <= !word_o[parser].eof;
        end
        if (mode_o && verdict_valid_o[parser])
          out_verdicts_q[parser] <= out_verdicts_q[parser] + 1'b1;
      end
    end
  end

  // room: arrivals ten cycles back against words presented, through a queue of decisions
  logic [PresentDelay-1:0][GroupLanes-1:0] late_valid_q;
  logic [PresentDelay-1:0] late_sof_q;
  logic [PresentDelay-1:0][1:0] late_sof_lane_q;
  logic [QueueDepth-1:0][2:0] queue_q;
  logic [$clog2(QueueDepth+1)-1:0] queue_count_q;
  logic late_placed_q;
  logic [1:0] late_parser_q;
  logic [1:0] arrival_sof_lane;
  logic late_new_placed;
  logic [1:0] late_new_parser;
  logic [Parsers-1:0][CountW-1:0] written_q;
  logic [Parsers-1:0][CountW-1:0] written;
  logic queue_pop;
  logic queue_ok;

  always_comb begin
    arrival_sof_lane = '0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (wide_blocks_i.valid[lane] && wide_blocks_i.block[lane].sof) arrival_sof_lane = 2'(lane);
    end
    queue_pop = late_sof_q[PresentDelay-1];
    queue_ok = !queue_pop || queue_count_q != '0;
    late_new_placed = queue_q[0][2];
    late_new_parser = queue_q[0][1:0];
    for (int parser = 0; parser < Parsers; parser++) begin
      logic [GroupLanes-1:0] lanes;
      for (int lane = 0; lane < GroupLanes; lane++) begin
        if (late_sof_q[PresentDelay-1] && 2'(lane) >= late_sof_lane_q[PresentDelay-1]) begin
          lanes[lane] = late_new_placed && late_new_parser == 2'(parser);
        end else begin
          lanes[lane] = late_placed_q && late_parser_q == 2'(parser);
        end
      end
      lanes = lanes & late_valid_q[PresentDelay-1];
      written[parser] = written_q[parser] + CountW'(lane_count(lanes));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= '0;
      late_sof_q <= '0;
      late_sof_lane_q <= '0;
      queue_q <= '0;
      queue_count_q <= '0;
      late_placed_q <= 1'b0;
      late_parser_q <= '0;
      written_q <= '0;
    end else begin
      late_valid_q <= {late_valid_q[PresentDelay-2:0], wide_blocks_i.valid & {GroupLanes{mode_o}}};
      late_sof_q <= {late_sof_q[PresentDelay-2:0], arrival_sof && mode_o};
      late_sof_lane_q <= {late_sof_lane_q[PresentDelay-2:0], arrival_sof_lane};
      written_q <= written;
      if (queue_pop) begin
        late_placed_q <= late_new_placed;
        late_parser_q <= late_new_parser;
      end
      if (queue_pop) begin
        for (int index = 0; index < QueueDepth - 1; index++) queue_q[index] <= queue_q[index+1];
        queue_q[QueueDepth-1] <= '0;
      end
      if (decision)
        queue_q[queue_count_q-$bits(
            queue_count_q
        )'(queue_pop)] <= {
          decision_placed, decision_parser
        };
      queue_count_q <= queue_count_q + $bits(
          queue_count_q
      )'(decision) - $bits(
          queue_count_q
      )'(queue_pop);
    end
  end

  // the watched frame at its parser
  logic watch_live_q;
  logic watch_after_q;
  logic watch_active;

  assign watch_active = watch_sof || watch_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_live_q  <= 1'b0;
      watch_after_q <= 1'b0;
    end else begin
      watch_after_q <= |(shows_watch & shown_sof);
      watch_live_q  <= watch_active && !watch_after_q && !(watch_decision && !decision_placed);
    end
  end

  // properties, one flag per parser
  logic [Parsers-1:0] chk_framing;
  logic [Parsers-1:0] chk_placed_only;
  logic [Parsers-1:0] chk_word;
  logic [Parsers-1:0] chk_length;
  logic [Parsers-1:0] chk_start;
  logic [Parsers-1:0] chk_verdict;
  logic [Parsers-1:0] chk_verdict_after_eof;
  logic [Parsers-1:0] chk_verdict_before_sof;
  logic [Parsers-1:0] chk_room;
  logic [Parsers-1:0] chk_written_first;
  logic [Parsers-1:0] chk_ring;
  logic [Parsers-1:0] chk_floor;
  logic [Parsers-1:0] chk_watch_key;
  klt_key_t watch_key;

  assign watch_key = watch_sof ? wide_start_i.key : watch_start_q.key;

  always_comb begin
    for (int parser = 0; parser < Parsers; parser++) begin
      logic [CountW-1:0] held;
      logic [CountW-1:0] sofs_now;
      logic checked;
      held = written[parser] - out_words_q[parser];
      sofs_now = out_sofs_q[parser] + CountW'(shown_sof[parser]);
      chk_framing[parser] = !shown[parser] || word_o[parser].sof == !out_open_q[parser];
      chk_placed_only[parser] = !shown_sof[parser] || out_sofs_q[parser] < dealt_q[parser];
      chk_word[parser] = !(shows_watch[parser] && shown_index[parser] == watch_word_i) ||
          (watch_word_seen_q && word_o[parser] == watch_word_q);
      chk_length[parser] = !(shows_watch[parser] && word_o[parser].eof) ||
          (watch_ended_q && shown_index[parser] + 1'b1 == watch_length_q);
      chk_start[parser] = !(is_watch_parser[parser] && mode_o && sofs_now == watch_ahead_q + 1'b1) ||
          start[parser] == watch_start_q;
      chk_verdict[parser] = !(is_watch_parser[parser] && mode_o && verdict_valid_o[parser] &&
          out_verdicts_q[parser] == watch_ahead_q) ||
          (watch_verdict_seen_q && verdict[parser] == watch_verdict_q);
      chk_verdict_after_eof[parser] = !(mode_o && verdict_valid_o[parser]) ||
          out_verdicts_q[parser] < out_eofs_q[parser];
      chk_verdict_before_sof[parser] = !shown_sof[parser] ||
          out_verdicts_q[parser] + CountW'(mode_o && verdict_valid_o[parser]) >= out_sofs_q[parser];
      chk_room[parser] = held <= CountW'(Words);
      chk_written_first[parser] = out_words_q[parser] <= written[parser];
      chk_ring[parser] = int'(u_dealer.used[parser]) <= Words;
      chk_floor[parser] = !wm_o[parser].hold || run_q != 2'd3 ||
          !key_before(tap_i - FloorColumns, wm_o[parser].key);
      checked = watch_active && (!watch_decided_q || is_watch_parser[parser]);
      chk_watch_key[parser] = !(checked && wm_o[parser].hold && run_q == 2'd3) ||
          !key_before(watch_key, wm_o[parser].key);
    end
  end

  // words written into each ring, from the dealer's own write masks
  logic [Parsers-1:0][CountW-1:0] ring_written_q;
  logic ring_wrapped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ring_written_q <= '0;
    else begin
      for (int parser = 0; parser < Parsers; parser++) begin
        ring_written_q[parser] <= ring_written_q[parser] +
            CountW'(lane_count(u_dealer.write_mask_q[parser]));
      end
    end
  end

  always_comb begin
    ring_wrapped = 1'b0;
    for (int parser = 0; parser < Parsers; parser++) begin
      if (ring_written_q[parser] > CountW'(Words)) ring_wrapped = 1'b1;
    end
  end

`ifdef FORMAL
  // The proof starts in the state that reset leaves after 34 idle cycles, with the max_len
  // history full of start_len_i and the mode taken. The script loads these values into the
  // dealer's registers during reset.
  (* keep *) logic [31:0][13:0] start_history;
  (* keep *) logic [3:0][13:0] start_peaks;
  (* keep *) logic [11:0] start_reserve;

  assign start_history = {32{start_len_i}};
  assign start_peaks   = {4{start_len_i}};
  assign start_reserve = 12'(start_len_i[13:3]) + 1'b1;

  // the small banks and start queue must take the two-cycle forms of the shipped size
  if (klt_ram_latency(Words / GroupLanes, $bits(klt_fword_t)) != 2) begin : g_latency_check
    $error("proof package must give two-cycle reads at this size");
  end

  logic init_q = 1'b0;
  klt_key_t tap_last_q;
  logic [CountW+LengthW+14:0] fixed_q;
  logic [CountW+LengthW+14:0] fixed;

  assign fixed = {watch_frame_i, watch_word_i, start_len_i, start_mode_i};

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
    tap_last_q <= tap_i;
    fixed_q <= fixed;
  end

  // reset in the first cycle only, with the watched frame and the start state fixed
  assume property (@(posedge clk_i) init_q != !rst_ni);
  assume property (@(posedge clk_i) !init_q || fixed == fixed_q);

  // Time base: two columns per cycle. Keys are compared by difference only, so one start,
  // with the tap time wrapping through zero within the depth, stands for every start.
  assume property (@(posedge clk_i) init_q || tap_i == TapStart);
  assume property (@(posedge clk_i) !init_q || tap_i == tap_last_q + 32'd2);

  // wide front end
  assume property (@(posedge clk_i) !rst_ni || framing_ok);
  assume property (@(posedge clk_i) !rst_ni || sofs <= 3'd1);
  assume property (@(posedge clk_i) !rst_ni || length_ok);
  assume property (@(posedge clk_i) !rst_ni || nbytes_ok);
  assume property (@(posedge clk_i) !rst_ni || key_ok);
  assume property (@(posedge clk_i) !rst_ni || verdict_order_ok);
  assume property (@(posedge clk_i) !rst_ni || verdict_after_eof);
  assume property (@(posedge clk_i) !rst_ni || verdict_in_time);
  assume property (@(posedge clk_i) !rst_ni || !wide_held || wide_busy_i);
  assume property (@(posedge clk_i) !rst_ni || wide_idle_in_25g);

  // parsers
  for (genvar parser = 0; parser < Parsers; parser++) begin : g_level
    assume property (@(posedge clk_i) parser_level_i[parser] <= 16'(PayloadBufDepth));
  end

  // one group of properties per task, all in the testbench
  localparam bit Deliver = Checks == 0 || Checks == 1;
  localparam bit Room = Checks == 0 || Checks == 2;
  localparam bit Hint = Checks == 0 || Checks == 3;

  if (Deliver) begin : g_deliver
    assert property (@(posedge clk_i) !rst_ni || decision_one);
    assert property (@(posedge clk_i) !rst_ni || decision_on_time);
    assert property (@(posedge clk_i) !rst_ni || &chk_framing);
    assert property (@(posedge clk_i) !rst_ni || &chk_placed_only);
    assert property (@(posedge clk_i) !rst_ni || &chk_word);
    assert property (@(posedge clk_i) !rst_ni || &chk_length);
    assert property (@(posedge clk_i) !rst_ni || &chk_start);
    assert property (@(posedge clk_i) !rst_ni || &chk_verdict);
    assert property (@(posedge clk_i) !rst_ni || &chk_verdict_after_eof);
    assert property (@(posedge clk_i) !rst_ni || &chk_verdict_before_sof);
  end

  if (Room) begin : g_room
    assert property (@(posedge clk_i) !rst_ni || decision_one);
    assert property (@(posedge clk_i) !rst_ni || queue_ok);
    assert property (@(posedge clk_i) !rst_ni || &chk_room);
    assert property (@(posedge clk_i) !rst_ni || &chk_written_first);
    assert property (@(posedge clk_i) !rst_ni || &chk_ring);
  end

  if (Hint) begin : g_hint
    assert property (@(posedge clk_i) !rst_ni || &chk_floor);
    assert property (@(posedge clk_i) !rst_ni || &chk_watch_key);
  end

  // the depth reaches a ring wrap
  if (Checks == 4) begin : g_wrap
    cover property (@(posedge clk_i) rst_ni && ring_wrapped);
  end
`else
  // environment, checked on the testbench's stimulus
  m_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) framing_ok && sofs <= 3'd1 && nbytes_ok);
  m_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) length_ok);
  m_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_ok);
  m_verdicts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      verdict_order_ok && verdict_after_eof && verdict_in_time);
  m_wide_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wide_held |-> wide_busy_i);
  m_wide_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mode_o |->
      wide_blocks_i.valid == '0 && wide_verdict_valid_i == '0);
  m_tap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q != '0 |-> tap_i == $past(
      tap_i
  ) + 32'd2);

  // harness bookkeeping
  a_decision_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decision_one);
  a_decision_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decision == sof_delay_q[DecisionDelay-1]);
  a_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok);
  c_ring_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_wrapped);

  for (genvar parser = 0; parser < Parsers; parser++) begin : g_checks
    // delivery
    a_framing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        shown[parser] |-> word_o[parser].sof == !out_open_q[parser]);
    a_placed_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        shown_sof[parser] |-> out_sofs_q[parser] < dealt_q[parser]);
    a_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        shows_watch[parser] && shown_index[parser] == watch_word_i |->
        watch_word_seen_q && word_o[parser] == watch_word_q);
    a_length :
    assert property (@(posedge clk_i) disable iff (!rst_ni) shows_watch[parser] && word_o[parser].eof
        |-> watch_ended_q && shown_index[parser] + 1'b1 == watch_length_q);
    a_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_watch_parser[parser] && mode_o && out_sofs_q[parser] + CountW'(shown_sof[parser]) ==
        watch_ahead_q + 1'b1 |-> start[parser] == watch_start_q);
    a_verdict :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_watch_parser[parser] && mode_o && verdict_valid_o[parser] &&
        out_verdicts_q[parser] == watch_ahead_q |->
        watch_verdict_seen_q && verdict[parser] == watch_verdict_q);
    a_verdict_after_eof :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mode_o && verdict_valid_o[parser] |-> out_verdicts_q[parser] < out_eofs_q[parser]);
    a_verdict_before_sof :
    assert property (@(posedge clk_i) disable iff (!rst_ni) shown_sof[parser] |->
        out_verdicts_q[parser] + CountW'(mode_o && verdict_valid_o[parser]) >= out_sofs_q[parser]);

    // room
    a_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        written[parser] - out_words_q[parser] <= CountW'(Words));
    a_written_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_words_q[parser] <= written[parser]);
    // the buffer's own count of words written and not yet started, seen cycles earlier
    a_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(u_dealer.used[parser]) <= Words);

    // watermark hint
    a_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wm_o[parser].hold && run_q == 2'd3 |-> !key_before(
        tap_i - FloorColumns, wm_o[parser].key
    ));
    a_watch_key :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        watch_active && (!watch_decided_q || is_watch_parser[parser]) && wm_o[parser].hold &&
        run_q == 2'd3 |-> !key_before(
        watch_key, wm_o[parser].key
    ));
  end
`endif

endmodule
