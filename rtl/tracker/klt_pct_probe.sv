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
  localparam int unsigned NumSlots = NumStreams << PctIdxW;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef logic [WordIdxW-1:0] word_t;

  // per marker: a run of probes in one direction, the last word it asked for, and the
  // answers still owed
  logic [NumStreams-1:0][NumPct-1:0] run_q;
  logic [NumStreams-1:0][NumPct-1:0] up_q;
  logic [NumStreams-1:0][NumPct-1:0] burst_q;
  word_t [NumStreams-1:0][NumPct-1:0] last_q;
  logic [NumStreams-1:0][NumPct-1:0][FlightW-1:0] flight_q;

  // first stage, round robin over every marker that may send
  logic [NumSlots-1:0] eligible;
  logic [SlotW-1:0] rr_q;
  logic [SlotW-1:0] pick;
  logic pick_valid;
  logic [OutCountW-1:0] out_count;
  logic room;
  logic select;

  logic sel_valid_q;
  logic [IndexW-1:0] sel_stream_q;
  logic [PctIdxW-1:0] sel_pct_q;
  word_t sel_last_q;
  logic sel_up_q;

  always_comb begin
    eligible = '0;
    for (int s = 0; s < NumStreams; s++) begin
      for (int p = 0; p < NumPct; p++) begin
        logic held;
        // a marker in the second stage sits out a cycle, because its last word is not yet updated
        held = sel_valid_q && (sel_stream_q == IndexW'(s)) && (sel_pct_q == PctIdxW'(p));
        // one probe at a time until a taken answer leaves the percentile still beyond the window
        eligible[s*(1<<PctIdxW)+p] = run_q[s][p] && !held &&
            (flight_q[s][p] < (burst_q[s][p] ? FlightW'(InFlight) : FlightW'(1)));
      end
    end
  end

  // lowest eligible marker at or after the pointer, else the lowest of all, by trees of pairs
  logic [SlotW:0][NumSlots-1:0] after_valid;
  logic [SlotW:0][NumSlots-1:0] any_valid;
  logic [SlotW:0][NumSlots-1:0][SlotW-1:0] after_index;
  logic [SlotW:0][NumSlots-1:0][SlotW-1:0] any_index;

  always_comb begin
    after_valid = '0;
    any_valid   = '0;
    for (int level = 0; level <= SlotW; level++) begin
      for (int k = 0; k < NumSlots; k++) begin
        after_index[level][k] = '0;
        any_index[level][k]   = '0;
      end
    end
    for (int k = 0; k < NumSlots; k++) begin
      after_valid[0][k] = eligible[k] && (SlotW'(k) >= rr_q);
      any_valid[0][k]   = eligible[k];
      after_index[0][k] = SlotW'(k);
      any_index[0][k]   = SlotW'(k);
    end
    for (int level = 1; level <= SlotW; level++) begin
      for (int k = 0; k < (NumSlots >> level); k++) begin
        after_valid[level][k] = after_valid[level-1][2*k] || after_valid[level-1][2*k+1];
        any_valid[level][k] = any_valid[level-1][2*k] || any_valid[level-1][2*k+1];
        after_index[level][k] = after_valid[level-1][2*k] ? after_index[level-1][2*k] :
            after_index[level-1][2*k+1];
        any_index[level][k] = any_valid[level-1][2*k] ? any_index[level-1][2*k] :
            any_index[level-1][2*k+1];
      end
    end
    pick_valid = any_valid[SlotW][0];
    pick = after_valid[SlotW][0] ? after_index[SlotW][0] : any_index[SlotW][0];
  end

  assign room   = (out_count + OutCountW'(sel_valid_q)) < OutCountW'(OutDepth);
  assign select = pick_valid && room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      rr_q <= '0;
    end else begin
      sel_valid_q <= select;
      if (select) rr_q <= pick + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    sel_stream_q <= pick[SlotW-1:PctIdxW];
    sel_pct_q <= pick[PctIdxW-1:0];
    sel_last_q <= last_q[pick[SlotW-1:PctIdxW]][32'(pick[PctIdxW-1:0])%NumPct];
    sel_up_q <= up_q[pick[SlotW-1:PctIdxW]][32'(pick[PctIdxW-1:0])%NumPct];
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

  assign send = sel_valid_q && found;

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
          mine = sel_valid_q && (sel_stream_q == IndexW'(s)) && (sel_pct_q == PctIdxW'(p));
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

          if (started) begin
            run_q[s][p] <= 1'b1;
            up_q[s][p] <= wish_up_i[p];
            burst_q[s][p] <= 1'b0;
            last_q[s][p] <= wish_window_i[p];
          end else begin
            if (went_on) burst_q[s][p] <= 1'b1;
            if (sent) last_q[s][p] <= target;
            if (stopped || empty || cancel_i[p]) run_q[s][p] <= 1'b0;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // answers match probes, and no marker has more than its share in flight
  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    for (genvar p = 0; p < NumPct; p++) begin : g_pct
      a_flight_limit :
      assert property (@(posedge clk_i) disable iff (!rst_ni) flight_q[s][p] <= FlightW'(InFlight));
    end
  end

  a_answer_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid_i |-> flight_q[answer_stream_i][answer_pct_i] != '0);
  a_pct_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid_i |-> 32'(answer_pct_i) < NumPct);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> 32'(out_count) < OutDepth);
  a_target_beyond :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send |-> (sel_up_q ? target > sel_last_q : target < sel_last_q));
`endif

endmodule
