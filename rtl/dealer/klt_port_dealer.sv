module klt_port_dealer
  import klt_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull,
    parameter int unsigned Group = 0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  klt_tb_out_t                          tb_i,
    input  klt_port_cfg_t                        cfg_i,
    input  logic                                 mode_req_i,
    output logic                                 mode_o,
    input  logic          [GroupLanes-1:0]       fe_word_valid_i,
    input  klt_fword_t    [GroupLanes-1:0]       fe_word_i,
    input  klt_fstart_t   [GroupLanes-1:0]       fe_start_i,
    input  logic          [GroupLanes-1:0]       fe_verdict_valid_i,
    input  klt_fverdict_t [GroupLanes-1:0]       fe_verdict_i,
    input  logic          [GroupLanes-1:0]       fe_busy_i,
    input  klt_fwide_t                           wide_blocks_i,
    input  klt_fstart_t                          wide_start_i,
    input  logic          [           1:0]       wide_verdict_valid_i,
    input  klt_fverdict_t [           1:0]       wide_verdict_i,
    input  logic                                 wide_busy_i,
    output logic          [GroupLanes-1:0]       word_valid_o,
    output klt_fword_t    [GroupLanes-1:0]       word_o,
    output klt_fstart_t   [GroupLanes-1:0]       start_o,
    output logic          [GroupLanes-1:0]       verdict_valid_o,
    output klt_fverdict_t [GroupLanes-1:0]       verdict_o,
    output klt_deal_wm_t  [GroupLanes-1:0]       wm_o,
    input  logic          [GroupLanes-1:0]       parser_busy_i,
    input  logic          [GroupLanes-1:0][15:0] parser_level_i,
    output klt_deal_cnt_t                        cnt_o
);

  if (Cfg.DealBufBytes == 0 || Group >= PortGroups) begin : g_params_check
    $error("bad parameters");
  end

  localparam int unsigned Parsers = GroupLanes;
  localparam int unsigned Words = Cfg.DealBufBytes / 8;
  localparam int unsigned FillW = $clog2(Words + 1);
  localparam int unsigned FrameSlots = Cfg.PayloadBufDepth / 8;
  localparam int unsigned SlotW = $clog2(FrameSlots + 1);
  localparam int unsigned ReserveW = 12;
  localparam int unsigned LevelW = 17;

  // A frame is placed only while the words ahead of it, in this buffer and in the parser's
  // payload buffer, and its own reservation stay within the payload buffer's size, which the
  // merger skew covers. Two words are kept back because the parser's level can miss the words
  // of its last two cycles.
  localparam int unsigned WaitLimitWords = Cfg.PayloadBufDepth - 2;

  // max_len is taken as the largest value of a window that reaches back past the wide front
  // end's own sampling of it, so a change during a frame never shrinks the reservation
  localparam int unsigned ReserveWindow = 32;
  localparam klt_key_t FloorColumns = KeyW'(2 * Cfg.FePipeDepth + 2);

  // pipeline depth from arrival to the buffer write: decision inputs up to stage 3, choice at 4
  localparam int unsigned Stages = 6;
  localparam int unsigned ClassStage = 3;
  localparam int unsigned ChoiceStage = 4;
  localparam int unsigned WriteStage = 5;
  localparam int unsigned DecisionFifoDepth = 16;
  // A verdict may come up to 12 cycles after its eof block and then two a cycle, while pairing
  // takes one a cycle, so up to 14 wait at once.
  localparam int unsigned VerdictQueueDepth = 16;
  // every parser can hold FrameSlots frames up to their verdicts, besides the frames in the
  // pipeline and the decisions waiting for a verdict
  localparam int unsigned InFlightW = $clog2(Parsers * FrameSlots + DecisionFifoDepth + Stages + 1);

  typedef struct packed {
    logic placed;
    logic [1:0] parser;
  } klt_deal_pick_t;

  function automatic klt_key_t key_oldest(klt_key_t a, klt_key_t b);
    return klt_key_before(b, a) ? b : a;
  endfunction

  function automatic logic [2:0] lane_count(logic [GroupLanes-1:0] lanes);
    logic [2:0] count;
    count = '0;
    for (int lane = 0; lane < GroupLanes; lane++) count = count + 3'(lanes[lane]);
    return count;
  endfunction

  // mode
  logic mode_q;
  logic [InFlightW-1:0] in_flight_q;
  logic dealer_busy;

  assign dealer_busy = in_flight_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= 1'b0;
    end else if (mode_req_i != mode_q && fe_busy_i == '0 && !wide_busy_i &&
                 parser_busy_i == '0 && !dealer_busy) begin
      mode_q <= mode_req_i;
    end
  end

  // arrival pipeline
  klt_fwide_t arrival;
  logic [Stages-1:0][GroupLanes-1:0] stage_valid_q;
  klt_fword_t [Stages-1:0][GroupLanes-1:0] stage_block_q;
  klt_fstart_t [Stages-1:0] stage_start_q;
  klt_fwide_t [Stages-1:0] stage_q;
  logic [Stages-1:0] stage_sof;
  logic [1:0] sof_lane_choice;
  logic [1:0] sof_lane_write;

  function automatic logic [1:0] sof_lane(klt_fwide_t blocks);
    logic [1:0] lane_found;
    lane_found = '0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (blocks.valid[lane] && blocks.block[lane].sof) lane_found = 2'(lane);
    end
    return lane_found;
  endfunction

  always_comb begin
    arrival = wide_blocks_i;
    arrival.valid = wide_blocks_i.valid & {GroupLanes{mode_q}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], arrival.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_block_q <= {stage_block_q[Stages-2:0], arrival.block};
    stage_start_q <= {stage_start_q[Stages-2:0], wide_start_i};
  end

  always_comb begin
    for (int stage = 0; stage < Stages; stage++) begin
      stage_q[stage].valid = stage_valid_q[stage];
      stage_q[stage].block = stage_block_q[stage];
      stage_sof[stage] = 1'b0;
      for (int lane = 0; lane < GroupLanes; lane++) begin
        if (stage_valid_q[stage][lane] && stage_block_q[stage][lane].sof) stage_sof[stage] = 1'b1;
      end
    end
    sof_lane_choice = sof_lane(stage_q[ChoiceStage]);
    sof_lane_write  = sof_lane(stage_q[WriteStage]);
  end

  // header classification, with the sof block in stage 3
  logic class_frame;
  logic class_tcp;
  logic [1:0] class_hash;
  logic class_valid_q;
  logic class_tcp_q;
  logic [1:0] class_hash_q;

  klt_dealer_classify u_classify (
      .stage_i(stage_q[ClassStage:0]),
      .frame_o(class_frame),
      .tcp_o  (class_tcp),
      .hash_o (class_hash)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_valid_q <= 1'b0;
      class_tcp_q   <= 1'b0;
      class_hash_q  <= '0;
    end else begin
      class_valid_q <= class_frame;
      class_tcp_q   <= class_tcp;
      class_hash_q  <= class_hash;
    end
  end

  // reservation from the recent maximum of max_len, in two steps of eight and four
  localparam int unsigned PeakGroups = 4;
  localparam int unsigned GroupSize = ReserveWindow / PeakGroups;
  localparam int unsigned PeakW = 11;

  // Only the whole words of max_len are kept, because the largest of the whole words is the
  // whole words of the largest, and the narrower compares keep the trees short.
  logic [ReserveWindow-1:0][PeakW-1:0] max_len_q;
  logic [PeakGroups-1:0][PeakW-1:0] group_peak;
  logic [PeakGroups-1:0][PeakW-1:0] group_peak_q;
  logic [PeakW-1:0] max_len_peak;
  logic [ReserveW-1:0] reserve_q;

  function automatic logic [PeakW-1:0] larger(logic [PeakW-1:0] a, logic [PeakW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // pairwise trees, so each step holds three levels of compare
  always_comb begin
    for (int group = 0; group < PeakGroups; group++) begin
      logic [3:0][PeakW-1:0] level_one;
      logic [1:0][PeakW-1:0] level_two;
      for (int index = 0; index < 4; index++) begin
        level_one[index] =
            larger(max_len_q[group*GroupSize+2*index], max_len_q[group*GroupSize+2*index+1]);
      end
      for (int index = 0; index < 2; index++) begin
        level_two[index] = larger(level_one[2*index], level_one[2*index+1]);
      end
      group_peak[group] = larger(level_two[0], level_two[1]);
    end
    max_len_peak =
        larger(larger(group_peak_q[0], group_peak_q[1]), larger(group_peak_q[2], group_peak_q[3]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_len_q <= '1;
      group_peak_q <= '1;
      reserve_q <= ReserveW'(2048);
    end else begin
      max_len_q <= {max_len_q[ReserveWindow-2:0], cfg_i.max_len[13:3]};
      group_peak_q <= group_peak;
      reserve_q <= ReserveW'(max_len_peak) + 1'b1;
    end
  end

  // buffer figures
  logic [Parsers-1:0][FillW-1:0] used;
  logic [Parsers-1:0][FillW-1:0] waiting;
  logic [Parsers-1:0][SlotW-1:0] slots;
  logic [Parsers-1:0] head_valid;
  klt_key_t [Parsers-1:0] head_key;

  // writer state: the frame whose blocks are being written
  logic current_placed_q;
  logic [1:0] current_parser_q;
  logic decision_valid_q;
  klt_deal_pick_t decision_q;
  logic [ReserveW-1:0] decision_reserve_q;

  // per-lane owner of the write stage: blocks before its sof belong to the current frame
  logic [GroupLanes-1:0] write_new;
  logic [Parsers-1:0][GroupLanes-1:0] write_mask_q;
  logic [Parsers-1:0][GroupLanes-1:0] write_mask_next;
  logic [2:0] old_words;
  logic [2:0] new_words;
  logic old_ends;
  logic new_ends;

  always_comb begin
    old_ends = 1'b0;
    new_ends = 1'b0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      write_new[lane] = stage_sof[WriteStage] && 2'(lane) >= sof_lane_write;
      if (stage_q[WriteStage].valid[lane] && stage_q[WriteStage].block[lane].eof) begin
        if (write_new[lane]) new_ends = 1'b1;
        else old_ends = 1'b1;
      end
    end
    old_words = lane_count(stage_q[WriteStage].valid & ~write_new);
    new_words = lane_count(stage_q[WriteStage].valid & write_new);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_placed_q <= 1'b0;
      current_parser_q <= '0;
    end else if (stage_sof[WriteStage]) begin
      current_placed_q <= decision_q.placed && !new_ends;
      current_parser_q <= decision_q.parser;
    end else if (old_ends) begin
      current_placed_q <= 1'b0;
    end
  end

  // owner of the lanes of the choice stage ahead of its sof: the frame that is being written
  logic tail_placed;
  logic [1:0] tail_parser;
  logic [GroupLanes-1:0] tail_lanes;
  logic [Parsers-1:0][2:0] pending;

  // Every frame placed before a decision has ended by then, because frames arrive one after
  // another, so its words are counted exactly: written, or still in the last two stages.
  always_comb begin
    for (int lane = 0; lane < GroupLanes; lane++) begin
      tail_lanes[lane] = stage_q[ChoiceStage].valid[lane] && 2'(lane) < sof_lane_choice;
    end
    for (int parser = 0; parser < Parsers; parser++) begin
      pending[parser] = lane_count(write_mask_q[parser]);
      if (tail_placed && tail_parser == 2'(parser)) begin
        pending[parser] = pending[parser] + lane_count(tail_lanes);
      end
    end
  end

  always_comb begin
    tail_placed = stage_sof[WriteStage] ? decision_q.placed && !new_ends : current_placed_q && !old_ends;
    tail_parser = stage_sof[WriteStage] ? decision_q.parser : current_parser_q;
  end

  // choice, with the sof block in stage 4
  logic [Parsers-1:0] fits;
  logic place;
  klt_deal_pick_t pick;

  // A frame fits a parser when its room, wait limit and frame slots all admit it. The limits are
  // compared against every count of words still in the pipeline at once, so that count only
  // selects a result. A TCP segment goes to its hashed parser only. Any other frame goes to the
  // parser with the fewest words in its buffer among those it fits, ties to the lower index: the
  // order of the parsers by their words is found from all six pairs side by side, apart from the
  // fit checks, which only mask it.
  localparam int unsigned MaxPending = 7;

  logic [Parsers-1:0][Parsers-1:0] preferred;
  logic [Parsers-1:0] emptiest_fit;
  logic [Parsers-1:0] place_onehot;

  always_comb begin
    logic [ReserveW-1:0] used_reserve;
    logic [  LevelW-1:0] ahead;
    logic [MaxPending:0] room;
    logic [MaxPending:0] below_limit;
    for (int parser = 0; parser < Parsers; parser++) begin
      used_reserve = ReserveW'(used[parser]) + reserve_q;
      ahead = LevelW'(waiting[parser]) + LevelW'(parser_level_i[parser]) + LevelW'(reserve_q);
      for (int count = 0; count <= MaxPending; count++) begin
        room[count] = used_reserve <= ReserveW'(Words - count);
        below_limit[count] = ahead <= LevelW'(WaitLimitWords - count);
      end
      fits[parser] = room[pending[parser]] && below_limit[pending[parser]] &&
          slots[parser] < SlotW'(FrameSlots);
    end
    // preferred[other][parser]: other comes before parser in the order by words
    for (int parser = 0; parser < Parsers; parser++) begin
      for (int other = 0; other < Parsers; other++) begin
        if (other < parser) preferred[other][parser] = used[other] <= used[parser];
        else if (other > parser) preferred[other][parser] = used[other] < used[parser];
        else preferred[other][parser] = 1'b0;
      end
    end
    for (int parser = 0; parser < Parsers; parser++) begin
      emptiest_fit[parser] = fits[parser];
      for (int other = 0; other < Parsers; other++) begin
        if (preferred[other][parser] && fits[other]) emptiest_fit[parser] = 1'b0;
      end
      place_onehot[parser] = class_valid_q &&
          (class_tcp_q ? class_hash_q == 2'(parser) && fits[parser] : emptiest_fit[parser]);
    end
    place = place_onehot != '0;
    pick.placed = place;
    pick.parser = {place_onehot[2] || place_onehot[3], place_onehot[1] || place_onehot[3]};
  end

  // owner of each lane of the choice stage for its write in the next cycle
  logic [GroupLanes-1:0] new_lane;

  always_comb begin
    for (int lane = 0; lane < GroupLanes; lane++) begin
      new_lane[lane] = stage_sof[ChoiceStage] && 2'(lane) >= sof_lane_choice;
    end
    for (int parser = 0; parser < Parsers; parser++) begin
      for (int lane = 0; lane < GroupLanes; lane++) begin
        write_mask_next[parser][lane] = stage_q[ChoiceStage].valid[lane] && (new_lane[lane] ?
            place_onehot[parser] : tail_placed && tail_parser == 2'(parser));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_mask_q <= '0;
    else write_mask_q <= write_mask_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_valid_q <= 1'b0;
      decision_q <= '0;
      decision_reserve_q <= '0;
    end else begin
      decision_valid_q <= class_valid_q;
      decision_q <= pick;
      decision_reserve_q <= reserve_q;
    end
  end

  // verdicts in frame order, paired with decisions in frame order
  logic decision_out_valid;
  klt_deal_pick_t decision_out;
  logic [$clog2(DecisionFifoDepth+1)-1:0] decision_count;
  logic decision_room;
  logic pair;
  logic [Parsers-1:0] verdict_push;
  logic [Parsers-1:0] verdict_shown;

  klt_fifo #(
      .Width($bits(klt_deal_pick_t)),
      .Depth(DecisionFifoDepth)
  ) u_decisions (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(class_valid_q),
      .push_ready_o(decision_room),
      .push_data_i (pick),
      .pop_valid_o (decision_out_valid),
      .pop_ready_i (pair),
      .pop_data_o  (decision_out),
      .count_o     (decision_count)
  );

  logic verdict_out_valid;
  klt_fverdict_t verdict_out;

  klt_dealer_verdicts #(
      .Depth(VerdictQueueDepth)
  ) u_verdicts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wide_verdict_valid_i & {2{mode_q}}),
      .push_i      (wide_verdict_i),
      .pop_valid_o (verdict_out_valid),
      .pop_ready_i (pair),
      .pop_o       (verdict_out)
  );

  assign pair = decision_out_valid && verdict_out_valid;

  always_comb begin
    for (int parser = 0; parser < Parsers; parser++) begin
      verdict_push[parser] = pair && decision_out.placed && decision_out.parser == 2'(parser);
    end
  end

  // frames held, from the sof block to the verdict
  logic [2:0] verdicts_done;

  always_comb begin
    verdicts_done = lane_count(verdict_shown) + 3'(pair && !decision_out.placed);
  end

  logic arrival_sof;

  always_comb begin
    arrival_sof = 1'b0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (arrival.valid[lane] && arrival.block[lane].sof) arrival_sof = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + InFlightW'(arrival_sof) - InFlightW'(verdicts_done);
    end
  end

  // per-parser buffers
  logic [Parsers-1:0] buffer_word_valid;
  klt_fword_t [Parsers-1:0] buffer_word;
  klt_fstart_t [Parsers-1:0] buffer_start;
  klt_fverdict_t [Parsers-1:0] buffer_verdict;

  for (genvar parser = 0; parser < Parsers; parser++) begin : g_buffer
    klt_dealer_buffer #(
        .Cfg       (Cfg),
        .FrameSlots(FrameSlots)
    ) u_buffer (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .write_mask_i   (write_mask_q[parser]),
        .write_block_i  (stage_q[WriteStage].block),
        .place_i        (place_onehot[parser]),
        .start_push_i   (decision_valid_q && decision_q.placed && decision_q.parser == 2'(parser)),
        .start_i        (stage_start_q[WriteStage]),
        .verdict_push_i (verdict_push[parser]),
        .verdict_i      (verdict_out),
        .used_o         (used[parser]),
        .waiting_o      (waiting[parser]),
        .slots_o        (slots[parser]),
        .head_valid_o   (head_valid[parser]),
        .head_key_o     (head_key[parser]),
        .word_valid_o   (buffer_word_valid[parser]),
        .word_o         (buffer_word[parser]),
        .start_o        (buffer_start[parser]),
        .verdict_valid_o(verdict_shown[parser]),
        .verdict_o      (buffer_verdict[parser])
    );
  end

  // watermark hint: floor, then frames not yet dealt, then each parser's queue
  klt_key_t floor_q;
  logic undealt_valid;
  klt_key_t undealt_key;
  logic undealt_valid_q;
  klt_key_t undealt_key_q;
  klt_key_t front_q;
  klt_key_t [Parsers-1:0] hint_q;

  always_comb begin
    undealt_valid = 1'b0;
    undealt_key   = '0;
    for (int stage = 0; stage < Stages; stage++) begin
      if (stage_sof[stage]) begin
        undealt_valid = 1'b1;
        undealt_key   = stage_start_q[stage].key;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
      undealt_valid_q <= 1'b0;
      undealt_key_q <= '0;
      front_q <= '0;
      hint_q <= '0;
    end else begin
      floor_q <= tb_i.tap - FloorColumns;
      undealt_valid_q <= undealt_valid;
      undealt_key_q <= undealt_key;
      front_q <= undealt_valid_q ? key_oldest(floor_q, undealt_key_q) : floor_q;
      for (int parser = 0; parser < Parsers; parser++) begin
        hint_q[parser] <= head_valid[parser] ? key_oldest(front_q, head_key[parser]) : front_q;
      end
    end
  end

  // counters
  klt_deal_cnt_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q.drop <= class_valid_q && !place;
      for (int parser = 0; parser < Parsers; parser++) begin
        count_q.dealt[parser] <= place_onehot[parser];
      end
    end
  end

  // parser outputs: lane pass-through at 25G, the buffers at 100G
  always_comb begin
    for (int parser = 0; parser < Parsers; parser++) begin
      if (mode_q) begin
        word_valid_o[parser] = buffer_word_valid[parser];
        word_o[parser] = buffer_word[parser];
        start_o[parser] = buffer_start[parser];
        verdict_valid_o[parser] = verdict_shown[parser];
        verdict_o[parser] = buffer_verdict[parser];
      end else begin
        word_valid_o[parser] = fe_word_valid_i[parser];
        word_o[parser] = fe_word_i[parser];
        start_o[parser] = fe_start_i[parser];
        verdict_valid_o[parser] = fe_verdict_valid_i[parser];
        verdict_o[parser] = fe_verdict_i[parser];
      end
      wm_o[parser].hold = mode_q;
      wm_o[parser].key  = hint_q[parser];
    end
  end

  assign mode_o = mode_q;
  assign cnt_o  = count_q;

  logic unused_inputs;
  assign unused_inputs = ^{tb_i, cfg_i.enable, cfg_i.corr_ps, decision_count, cfg_i.max_len[2:0]};

`ifndef SYNTHESIS
  // one frame start per cycle
  a_one_sof_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      stage_q[0].valid & {stage_q[0].block[3].sof, stage_q[0].block[2].sof,
                                   stage_q[0].block[1].sof, stage_q[0].block[0].sof}
  ));

  // reservation never overrun
  logic [ReserveW-1:0] current_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) current_left_q <= '0;
    else if (stage_sof[WriteStage]) current_left_q <= decision_reserve_q - ReserveW'(new_words);
    else current_left_q <= current_left_q - ReserveW'(old_words);
  end

  a_current_within_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      current_placed_q && !stage_sof[WriteStage] |-> ReserveW'(old_words) <= current_left_q);
  a_new_within_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_sof[WriteStage] && decision_q.placed |-> ReserveW'(new_words) <= decision_reserve_q);
  a_write_mask_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write_mask_q[0] | write_mask_q[1] | write_mask_q[2] | write_mask_q[3]) ==
      (stage_q[WriteStage].valid & ((write_new & {GroupLanes{decision_q.placed}}) |
                           (~write_new & {GroupLanes{current_placed_q}}))));
  a_decision_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_sof[WriteStage] == decision_valid_q);

  // one parser at most, and a frame that is not a TCP segment is dropped only when it fits none
  a_place_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(place_onehot));
  a_drop_only_unfit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      class_valid_q && !class_tcp_q && fits != '0 |-> place);

  // pairing queues
  a_decision_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) class_valid_q |-> decision_room);
  a_in_flight_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      InFlightW'(verdicts_done) <= in_flight_q + InFlightW'(stage_sof[0]));

  // the hint never passes a queued frame's key or a frame still to be dealt
  for (genvar parser = 0; parser < Parsers; parser++) begin : g_hint_checks
    a_hint_before_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid[parser] |=> !klt_key_before(
        $past(head_key[parser]), hint_q[parser]
    ));
    a_hint_before_undealt :
    assert property (@(posedge clk_i) disable iff (!rst_ni) undealt_valid |=> ##2 !klt_key_before(
        $past(undealt_key, 3), hint_q[parser]
    ));
  end

  a_mode_switch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_q != $past(
      mode_q
  ) |-> $past(
      !dealer_busy && stage_q[0].valid == '0
  ));

  a_in_flight_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (InFlightW + 1)'(in_flight_q) + (InFlightW + 1)'(arrival_sof) <=
      (InFlightW + 1)'(Parsers * FrameSlots + DecisionFifoDepth + Stages) +
      (InFlightW + 1)'(verdicts_done));

  if (GroupLanes != 4) begin : g_lanes_check
    $error("lane and parser indices are two bits wide, so GroupLanes must be 4, not %0d",
           GroupLanes);
  end

  // wide input, as the dealer sees it in 100G mode
  // Not visible at these ports: which frame a verdict belongs to, and the cycle in which the
  // front end took max_len.
  localparam int unsigned VerdictDelay = 12;
  localparam int unsigned StartDelay = 49;
  localparam int unsigned TotalW = 8;

  for (genvar lane = 0; lane < GroupLanes; lane++) begin : g_framing_checks
    logic open_before;

    // a frame is open before this lane when the block before it is valid and not an eof
    if (lane == 0) begin : g_first
      assign open_before = stage_q[0].valid[GroupLanes-1] && !stage_q[0].block[GroupLanes-1].eof;
    end else begin : g_later
      assign open_before = arrival.valid[lane-1] && !arrival.block[lane-1].eof;
    end

    a_sof_outside_frame :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        arrival.valid[lane] && arrival.block[lane].sof |-> !open_before);
    a_block_inside_frame :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        arrival.valid[lane] && !arrival.block[lane].sof |-> open_before);
    a_no_gap_in_frame :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !arrival.valid[lane] |-> !open_before);
  end

  // frame, eof and verdict totals, modulo 2^TotalW
  logic [1:0] input_verdicts;
  logic [2:0] input_eofs;
  logic [TotalW-1:0] sof_total_q;
  logic [TotalW-1:0] eof_total_q;
  logic [TotalW-1:0] verdict_total_q;
  logic [VerdictDelay-1:1][TotalW-1:0] eof_history_q;
  logic [TotalW-1:0] verdicts_now;

  always_comb begin
    input_verdicts = 2'(wide_verdict_valid_i[0] && mode_q) + 2'(wide_verdict_valid_i[1] && mode_q);
    input_eofs = '0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      input_eofs = input_eofs + 3'(arrival.valid[lane] && arrival.block[lane].eof);
    end
    verdicts_now = verdict_total_q + TotalW'(input_verdicts);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sof_total_q <= '0;
      eof_total_q <= '0;
      verdict_total_q <= '0;
      eof_history_q <= '0;
    end else begin
      sof_total_q <= sof_total_q + TotalW'(arrival_sof);
      eof_total_q <= eof_total_q + TotalW'(input_eofs);
      verdict_total_q <= verdicts_now;
      eof_history_q <= {eof_history_q[VerdictDelay-2:1], eof_total_q};
    end
  end

  a_verdict_has_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $signed(TotalW'(sof_total_q + TotalW'(arrival_sof) - verdicts_now)) >= 0);
  a_verdict_after_eof :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $signed(TotalW'(eof_total_q + TotalW'(input_eofs) - verdicts_now)) >= 0);
  a_verdict_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $signed(TotalW'(verdicts_now - eof_history_q[VerdictDelay-1])) >= 0);

  // The hint's floor covers a frame whose sof block has not arrived only when that block comes
  // at most 49 cycles, two tap columns each, after the /S/ column that gives the key.
  a_sof_after_start_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrival_sof |-> !klt_key_before(wide_start_i.key, tb_i.tap - KeyW'(2 * StartDelay)));

  // keys in order within one spell of 100G mode, which the hint's oldest undealt frame needs
  logic key_seen_q;
  klt_key_t last_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_seen_q <= 1'b0;
      last_key_q <= '0;
    end else if (!mode_q) begin
      key_seen_q <= 1'b0;
    end else if (arrival_sof) begin
      key_seen_q <= 1'b1;
      last_key_q <= wide_start_i.key;
    end
  end

  a_keys_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrival_sof && key_seen_q |-> !klt_key_before(wide_start_i.key, last_key_q));
`endif

endmodule
