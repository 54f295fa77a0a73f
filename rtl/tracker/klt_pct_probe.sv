module klt_pct_probe
  import klt_pkg::*;
#(
    parameter  int unsigned NumStreams = 64,
    parameter  int unsigned InFlight   = 4,
    localparam int unsigned NumPct     = NumPctFmt,
    localparam int unsigned IndexW     = (NumStreams > 1) ? $clog2(NumStreams) : 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic       [NumStreams-1:0][WordsPerStream-1:0] occupied_i,
    input  logic                                            wish_valid_i,
    input  logic       [    IndexW-1:0]                     wish_stream_i,
    input  logic       [    NumPct-1:0]                     wish_i,
    input  logic       [    NumPct-1:0]                     wish_up_i,
    input  logic       [    NumPct-1:0][      WordIdxW-1:0] wish_window_i,
    input  logic                                            answer_valid_i,
    input  logic       [    IndexW-1:0]                     answer_stream_i,
    input  logic       [   PctIdxW-1:0]                     answer_pct_i,
    input  logic                                            stop_valid_i,
    input  logic       [    IndexW-1:0]                     stop_stream_i,
    input  logic       [   PctIdxW-1:0]                     stop_pct_i,
    input  logic                                            stop_up_i,
    input  logic                                            go_valid_i,
    input  logic       [    IndexW-1:0]                     go_stream_i,
    input  logic       [   PctIdxW-1:0]                     go_pct_i,
    input  logic       [    NumPct-1:0]                     cancel_i,
    output logic                                            probe_valid_o,
    input  logic                                            probe_ready_i,
    output klt_probe_t                                      probe_o
);

  localparam int unsigned FlightW = $clog2(InFlight + 1);
  localparam int unsigned SlotW = IndexW + PctIdxW;
  localparam int unsigned GroupIdxW = SlotW / 2;
  localparam int unsigned MemberW = SlotW - GroupIdxW;
  localparam int unsigned NumGroups = 1 << GroupIdxW;
  localparam int unsigned GroupSize = 1 << MemberW;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef logic [WordIdxW-1:0] word_t;
  typedef logic [GroupSize-1:0] group_t;
  typedef logic [NumGroups-1:0] groups_t;

  // lowest set bit of a vector, and the bits above it
  function automatic group_t lowest_member(group_t bits);
    group_t below;
    for (int i = 0; i < GroupSize; i++) below[i] = (bits & ((group_t'(1) << i) - 1'b1)) != '0;
    return bits & ~below;
  endfunction

  function automatic group_t above_member(group_t bits);
    group_t below;
    for (int i = 0; i < GroupSize; i++) below[i] = (bits & ((group_t'(1) << i) - 1'b1)) != '0;
    return below;
  endfunction

  function automatic groups_t lowest_group(groups_t bits);
    groups_t below;
    for (int i = 0; i < NumGroups; i++) below[i] = (bits & ((groups_t'(1) << i) - 1'b1)) != '0;
    return bits & ~below;
  endfunction

  function automatic groups_t above_group(groups_t bits);
    groups_t below;
    for (int i = 0; i < NumGroups; i++) below[i] = (bits & ((groups_t'(1) << i) - 1'b1)) != '0;
    return below;
  endfunction

  // at least two bits set, by a tree of pairs
  function automatic logic two_set(group_t bits);
    logic [MemberW:0][GroupSize-1:0] any;
    logic [MemberW:0][GroupSize-1:0] two;
    any = '0;
    two = '0;
    any[0] = bits;
    for (int level = 1; level <= MemberW; level++) begin
      for (int k = 0; k < (GroupSize >> level); k++) begin
        any[level][k] = any[level-1][2*k] || any[level-1][2*k+1];
        two[level][k] = two[level-1][2*k] || two[level-1][2*k+1] ||
            (any[level-1][2*k] && any[level-1][2*k+1]);
      end
    end
    return two[MemberW][0];
  endfunction

  // per marker: a run of probes in one direction, the last word it asked for, the answers
  // still owed, a run started in the last cycle, and a run whose first probe is not yet sent
  logic [NumStreams-1:0][NumPct-1:0] run_q;
  logic [NumStreams-1:0][NumPct-1:0] up_q;
  logic [NumStreams-1:0][NumPct-1:0] burst_q;
  word_t [NumStreams-1:0][NumPct-1:0] last_q;
  logic [NumStreams-1:0][NumPct-1:0][FlightW-1:0] flight_q;
  logic [NumStreams-1:0][NumPct-1:0] fresh_q;
  logic [NumStreams-1:0][NumPct-1:0] first_q;

  logic pick_valid_q;
  logic [SlotW-1:0] pick_q;
  logic sel_valid_q;
  logic [IndexW-1:0] sel_stream_q;
  logic [PctIdxW-1:0] sel_pct_q;
  word_t sel_last_q;
  logic sel_up_q;

  // markers that may send, grouped by the upper bits of their slot. The pick and the select
  // stage are held as per-slot masks, so no slot compares an index here.
  group_t [NumGroups-1:0] eligible;
  group_t [NumGroups-1:0] running;
  group_t [NumGroups-1:0] fresh;
  group_t [NumGroups-1:0] pick_hot_q;
  group_t [NumGroups-1:0] sel_hot_q;

  always_comb begin
    running  = '0;
    fresh    = '0;
    eligible = '0;
    for (int s = 0; s < NumStreams; s++) begin
      for (int p = 0; p < NumPct; p++) begin
        int unsigned slot;
        slot = s * (1 << PctIdxW) + p;
        running[slot>>MemberW][slot%GroupSize] = run_q[s][p];
        fresh[slot>>MemberW][slot%GroupSize] = fresh_q[s][p];
        // a marker further on in the pipeline sits out, because its last word is not yet updated,
        // and one probe goes at a time until a taken answer leaves the percentile still beyond
        eligible[slot>>MemberW][slot%GroupSize] = run_q[s][p] &&
            !pick_hot_q[slot>>MemberW][slot%GroupSize] && !sel_hot_q[slot>>MemberW][slot%GroupSize] &&
            (flight_q[s][p] < (burst_q[s][p] ? FlightW'(InFlight) : FlightW'(1)));
      end
    end
  end

  // round robin in two levels. The mask holds every slot above the last pick. The first
  // level registers the group of the next pick, the second picks the member a cycle later.
  group_t [NumGroups-1:0] mask_q;
  logic group_valid_q;
  logic group_wrap_q;
  groups_t group_hot_q;
  groups_t group_above_q;
  logic [GroupIdxW-1:0] group_q;
  logic [OutCountW-1:0] out_count;
  logic room;
  logic slot_active;
  logic pick_valid;

  assign room = (out_count + OutCountW'(pick_valid_q) + OutCountW'(sel_valid_q)) <
      OutCountW'(OutDepth);

  assign slot_active = group_valid_q && room;

  // first level, with the mask as the second level will leave it
  groups_t group_any;
  groups_t group_after;
  groups_t group_next;
  groups_t group_hot;
  logic group_wrap;
  logic [GroupIdxW-1:0] group_index;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      logic after_one;
      logic after_two;
      logic any_two;
      group_any[g] = eligible[g] != '0;
      after_one = (eligible[g] & mask_q[g]) != '0;
      after_two = two_set(eligible[g] & mask_q[g]);
      any_two = two_set(eligible[g]);
      if (slot_active) begin
        if (group_above_q[g]) group_after[g] = group_any[g];
        else if (group_hot_q[g]) group_after[g] = group_wrap_q ? any_two : after_two;
        else group_after[g] = 1'b0;
      end else begin
        group_after[g] = after_one;
      end
    end
    group_wrap  = group_after == '0;
    group_next  = group_wrap ? group_any : group_after;
    group_hot   = lowest_group(group_next);
    group_index = '0;
    for (int g = 0; g < NumGroups; g++) begin
      if (group_hot[g]) group_index = group_index | GroupIdxW'(g);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_wrap_q <= 1'b0;
      group_hot_q <= '0;
      group_above_q <= '0;
      group_q <= '0;
    end else begin
      group_valid_q <= group_any != '0;
      group_wrap_q <= group_wrap;
      group_hot_q <= group_hot;
      group_above_q <= above_group(group_next);
      group_q <= group_index;
    end
  end

  // second level, within the registered group
  group_t member_any;
  group_t member_mask;
  group_t member_hot;
  logic [MemberW-1:0] member_index;
  logic [SlotW-1:0] pick;

  always_comb begin
    group_t candidates;
    member_any  = '0;
    member_mask = '0;
    for (int g = 0; g < NumGroups; g++) begin
      if (group_hot_q[g]) begin
        member_any  = member_any | eligible[g];
        member_mask = member_mask | mask_q[g];
      end
    end
    candidates   = group_wrap_q ? member_any : member_any & member_mask;
    member_hot   = lowest_member(candidates);
    member_index = '0;
    for (int i = 0; i < GroupSize; i++) begin
      if (member_hot[i]) member_index = member_index | MemberW'(i);
    end
    pick_valid = slot_active && (candidates != '0);
    pick = (SlotW'(group_q) << MemberW) | SlotW'(member_index);
  end

  // Each group also works out its own pick, so the mask and the picked member are updated
  // from the group's own candidates and never wait for the select of the hot group.
  group_t [NumGroups-1:0] own_hot;
  group_t [NumGroups-1:0] own_above;
  logic   [NumGroups-1:0] own_any;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      group_t own;
      own = group_wrap_q ? eligible[g] : eligible[g] & mask_q[g];
      own_hot[g] = lowest_member(own);
      own_above[g] = above_member(own);
      own_any[g] = own != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q <= '0;
      pick_hot_q <= '0;
      sel_hot_q <= '0;
      mask_q <= '1;
    end else begin
      pick_valid_q <= pick_valid;
      if (pick_valid) pick_q <= pick;
      for (int g = 0; g < NumGroups; g++) begin
        pick_hot_q[g] <= (slot_active && group_hot_q[g]) ? own_hot[g] : '0;
      end
      sel_hot_q <= pick_hot_q & running & ~fresh;

      // a group that gives no pick still moves the pointer to its start, as the first level
      // has assumed
      if (slot_active) begin
        for (int g = 0; g < NumGroups; g++) begin
          if (group_above_q[g]) mask_q[g] <= '1;
          else if (group_hot_q[g] && own_any[g]) mask_q[g] <= own_above[g];
          else if (group_hot_q[g] && group_wrap_q) mask_q[g] <= '1;
          else if (!group_hot_q[g]) mask_q[g] <= '0;
        end
      end
    end
  end

  // the picked marker's last word, read from the registered pick; a run stopped meanwhile
  // sends nothing
  logic [ IndexW-1:0] pick_stream;
  logic [PctIdxW-1:0] pick_pct;

  assign pick_stream = pick_q[SlotW-1:PctIdxW];
  assign pick_pct = pick_q[PctIdxW-1:0];

  // A pick whose marker starts a new run in its pick cycle or the next one is dropped. The pick
  // was allowed under the old run's limit, and the new run's first probe must wait until the old
  // run's probes are answered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sel_valid_q <= 1'b0;
    else
      sel_valid_q <= pick_valid_q && run_q[pick_stream][32'(pick_pct)%NumPct] &&
          !fresh_q[pick_stream][32'(pick_pct)%NumPct];
  end

  always_ff @(posedge clk_i) begin
    sel_stream_q <= pick_stream;
    sel_pct_q <= pick_pct;
    sel_last_q <= last_q[pick_stream][32'(pick_pct)%NumPct];
    sel_up_q <= up_q[pick_stream][32'(pick_pct)%NumPct];
  end

  // second stage, the nearest word beyond the last one that holds a sample
  logic [WordsPerStream-1:0] row;
  word_t target;
  logic found;
  logic send;

  assign row = occupied_i[sel_stream_q];

  // a tree of pairs: an upward run keeps the lower candidate, a downward run the higher
  logic  [WordIdxW:0][WordsPerStream-1:0] tree_valid;
  word_t [WordIdxW:0][WordsPerStream-1:0] tree_index;

  always_comb begin
    tree_valid = '0;
    tree_index = '0;
    for (int k = 0; k < WordsPerStream; k++) begin
      tree_valid[0][k] = row[k] && (sel_up_q ? word_t'(k) > sel_last_q : word_t'(k) < sel_last_q);
      tree_index[0][k] = word_t'(k);
    end
    for (int level = 1; level <= WordIdxW; level++) begin
      for (int k = 0; k < (WordsPerStream >> level); k++) begin
        tree_valid[level][k] = tree_valid[level-1][2*k] || tree_valid[level-1][2*k+1];
        if (sel_up_q ? tree_valid[level-1][2*k] : !tree_valid[level-1][2*k+1]) begin
          tree_index[level][k] = tree_index[level-1][2*k];
        end else begin
          tree_index[level][k] = tree_index[level-1][2*k+1];
        end
      end
    end
    found  = tree_valid[WordIdxW][0];
    target = tree_index[WordIdxW][0];
  end

  // a marker stopped or started again since its pick sends nothing, and its run goes on
  logic sel_live;

  assign sel_live = run_q[sel_stream_q][32'(sel_pct_q)%NumPct] &&
      !fresh_q[sel_stream_q][32'(sel_pct_q)%NumPct];

  assign send = sel_valid_q && sel_live && found;

  klt_probe_t out_probe;

  always_comb begin
    out_probe = '0;
    out_probe.stream = StreamW'(sel_stream_q);
    out_probe.word = target;
    out_probe.tag = sel_pct_q;
  end

  // output queue, so the engine's ready only reaches its pointers
  klt_fifo #(
      .Width($bits(klt_probe_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(send),
      .push_ready_o(),
      .push_data_i (out_probe),
      .pop_valid_o (probe_valid_o),
      .pop_ready_i (probe_ready_i),
      .pop_data_o  (probe_o),
      .count_o     (out_count)
  );

  // marker state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      up_q <= '0;
      burst_q <= '0;
      last_q <= '0;
      flight_q <= '0;
      fresh_q <= '0;
      first_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        for (int p = 0; p < NumPct; p++) begin
          logic mine;
          logic sent;
          logic empty;
          logic answered;
          logic stopped;
          logic went_on;
          logic started;
          int unsigned slot;
          slot = s * (1 << PctIdxW) + p;
          mine = sel_hot_q[slot>>MemberW][slot%GroupSize] && sel_live;
          sent = mine && found;
          empty = mine && !found;
          answered = answer_valid_i && (answer_stream_i == IndexW'(s)) &&
              (answer_pct_i == PctIdxW'(p));
          // answers of a run that was turned around stop nothing
          stopped = stop_valid_i && (stop_stream_i == IndexW'(s)) &&
              (stop_pct_i == PctIdxW'(p)) && (stop_up_i == up_q[s][p]);
          went_on = go_valid_i && (go_stream_i == IndexW'(s)) && (go_pct_i == PctIdxW'(p));
          started = wish_valid_i && (wish_stream_i == IndexW'(s)) && wish_i[p] &&
              (!run_q[s][p] || wish_up_i[p] != up_q[s][p]) && !stopped && !cancel_i[p];

          if (sent && !answered) flight_q[s][p] <= flight_q[s][p] + 1'b1;
          else if (answered && !sent) flight_q[s][p] <= flight_q[s][p] - 1'b1;

          fresh_q[s][p] <= started;
          if (started) begin
            run_q[s][p] <= 1'b1;
            up_q[s][p] <= wish_up_i[p];
            burst_q[s][p] <= 1'b0;
            last_q[s][p] <= wish_window_i[p];
            first_q[s][p] <= 1'b1;
          end else begin
            // a go ahead of the run's first probe is ignored, because it comes from an answer
            // of the earlier run
            if (went_on && !first_q[s][p]) burst_q[s][p] <= 1'b1;
            if (sent) last_q[s][p] <= target;
            if (sent) first_q[s][p] <= 1'b0;
            if (stopped || empty || cancel_i[p]) run_q[s][p] <= 1'b0;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // answers match probes, no marker has more than its share in flight, and no burst comes
  // before a run's first probe
  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    for (genvar p = 0; p < NumPct; p++) begin : g_pct
      a_flight_limit :
      assert property (@(posedge clk_i) disable iff (!rst_ni) flight_q[s][p] <= FlightW'(InFlight));
      a_first_no_burst :
      assert property (@(posedge clk_i) disable iff (!rst_ni) first_q[s][p] |-> !burst_q[s][p]);
    end
  end

  // the hot group's own pick is the pick of the selected candidates
  for (genvar g = 0; g < NumGroups; g++) begin : g_own
    a_own_pick :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_active && group_hot_q[g] |-> own_hot[g] == member_hot && own_any[g] == pick_valid);
  end

  a_answer_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid_i |-> flight_q[answer_stream_i][answer_pct_i] != '0);
  a_pct_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid_i |-> 32'(answer_pct_i) < NumPct);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> 32'(out_count) < OutDepth);
  a_mask_thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((~mask_q) & ((~mask_q) + 1'b1)) == '0);
  a_pick_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid |-> eligible[pick>>MemberW][32'(pick)%GroupSize]);
  a_pick_one_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q && sel_valid_q |-> pick_q != {sel_stream_q, sel_pct_q});
  a_sel_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_valid_q |-> sel_hot_q[{sel_stream_q, sel_pct_q}>>MemberW][32'({sel_stream_q, sel_pct_q})%GroupSize]
      && $onehot(
      sel_hot_q
  ));
  a_sel_hot_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sel_valid_q |-> sel_hot_q == '0);
  a_pick_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q ? (pick_hot_q[pick_q>>MemberW][32'(pick_q)%GroupSize] && $onehot(
      pick_hot_q
  )) : pick_hot_q == '0);
  a_pick_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q |-> 32'(pick_stream) < NumStreams && 32'(pick_pct) < NumPct);
  // a run starts with a single probe
  a_first_probe_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send && (first_q[sel_stream_q][32'(sel_pct_q)%NumPct] ||
      !burst_q[sel_stream_q][32'(sel_pct_q)%NumPct]) |->
      flight_q[sel_stream_q][32'(sel_pct_q)%NumPct] == '0);
  a_target_beyond :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send |-> (sel_up_q ? target > sel_last_q : target < sel_last_q));
`endif

endmodule
