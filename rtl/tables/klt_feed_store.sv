module klt_feed_store
  import klt_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  klt_tb_out_t                      tb_i,
    input  klt_table_cfg_t                   cfg_i,
    input  logic                             in_valid_i,
    input  klt_merged_t                      in_i,
    output logic                             out_valid_o,
    output klt_feed_out_t                    out_o,
    output logic                             init_done_o,
    output klt_feed_cnt_t  [MaxChannels-1:0] cnt_o
);

  localparam int unsigned NumChannels = Cfg.NumChannels;
  localparam int unsigned Depth = Cfg.RingDepth;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned TrackW = 32;
  localparam int unsigned TagW = TrackW - IndexW;
  localparam int unsigned EntryW = 6 + AgeStampW + StoredTimeW + TagW;
  localparam int unsigned ReadLatency = klt_ram_latency(Depth, EntryW);
  localparam int unsigned Decide = ReadLatency;
  localparam int unsigned NumForward = ReadLatency + 1;

  typedef struct packed {
    logic valid;
    logic expired;
    logic seq_only;
    logic [1:0] seen;
    logic line_b;
    klt_age_t stamp;
    klt_stime_t time_stored;
    logic [TagW-1:0] tag;
  } entry_t;

  typedef enum logic [1:0] {
    OpPass   = 2'd0,
    OpArrive = 2'd1,
    OpLookup = 2'd2,
    OpScrub  = 2'd3
  } op_e;

  typedef struct packed {
    logic valid;
    op_e op;
    logic [ChannelW-1:0] channel;
    logic [IndexW-1:0] index;
    logic [TagW-1:0] tag;
    klt_age_t age_base;
    klt_merged_t merged;
  } slot_t;

  typedef struct packed {
    logic write;
    logic [ChannelW-1:0] channel;
    logic [IndexW-1:0] index;
    entry_t entry;
  } write_t;

  typedef struct packed {
    logic valid;
    op_e op;
    logic [ChannelW-1:0] channel;
    klt_merged_t merged;
    klt_outcome_e outcome;
    logic close_ab;
    logic hit;
    logic stored;
    logic late_fill;
    logic gap;
    logic duplicate;
    logic stale;
    logic expired;
    logic missing;
    logic scrubbed;
    klt_stime_t minuend;
    klt_stime_t subtrahend;
    klt_stime_t cited;
  } decision_t;

  typedef struct packed {
    logic eq;
    logic newer;
    logic live;
    logic aged;
    logic earlier;
  } assess_t;

  // applied age limit, registered at the unit's input; the copy follows the register block
  // through reset
  klt_age_t age_limit_q;

  always_ff @(posedge clk_i) age_limit_q <= cfg_i.feed_age_limit;

  // init sweep and scrub walk, one entry per idle slot
  logic init_done;
  logic [IndexW-1:0] init_index;
  logic scrub_slot;
  logic [IndexW-1:0] scrub_index;
  logic [ChannelW-1:0] scrub_channel;

  klt_table_walk #(
      .Rows   (Depth),
      .Columns(NumChannels)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .busy_i        (in_valid_i),
      .init_done_o   (init_done),
      .init_row_o    (init_index),
      .scrub_o       (scrub_slot),
      .scrub_row_o   (scrub_index),
      .scrub_column_o(scrub_channel)
  );

  assign init_done_o = init_done;

  // classify the incoming slot
  slot_t slot_in;
  logic [TrackW-1:0] in_seq;
  klt_age_t scrub_age_base;

  assign scrub_age_base = tb_i.tap[KeyW-1:AgeStampLsb] - AgeStampW'(ScrubMargin);

  assign in_seq = in_i.event_data.seq[TrackW-1:0];

  always_comb begin
    slot_in = '0;
    slot_in.valid = in_valid_i;
    slot_in.merged = in_i;
    slot_in.age_base = in_i.event_data.key[KeyW-1:AgeStampLsb];
    slot_in.channel = in_i.event_data.channel;
    slot_in.index = in_seq[IndexW-1:0];
    slot_in.tag = in_seq[TrackW-1:IndexW];
    slot_in.op = OpPass;
    if (in_valid_i && !in_i.token && (32'(in_i.event_data.channel) < NumChannels)) begin
      case (in_i.event_data.kind)
        KindUpdate, KindSeqOnly: slot_in.op = OpArrive;
        KindOrder: if (in_i.event_data.stream_a_en) slot_in.op = OpLookup;
        default: slot_in.op = OpPass;
      endcase
    end
    if (scrub_slot) begin
      slot_in.op = OpScrub;
      slot_in.channel = scrub_channel;
      slot_in.index = scrub_index;
      slot_in.age_base = scrub_age_base;
    end
  end

  // rings
  logic [NumChannels-1:0][EntryW-1:0] ring_rdata;
  write_t write_q;
  write_t write_d;

  for (genvar c = 0; c < NumChannels; c++) begin : g_ring
    logic read;
    logic write;
    logic [IndexW-1:0] write_index;
    logic [EntryW-1:0] write_data;

    assign read = (slot_in.op != OpPass) && (slot_in.channel == ChannelW'(c));
    assign write = !init_done || (write_q.write && (write_q.channel == ChannelW'(c)));
    assign write_index = init_done ? write_q.index : init_index;
    assign write_data = init_done ? write_q.entry : '0;

    klt_ram_1r1w #(
        .Depth(Depth),
        .Width(EntryW)
    ) u_ring (
        .clk_i  (clk_i),
        .we_i   (write),
        .waddr_i(write_index),
        .wdata_i(write_data),
        .re_i   (read),
        .raddr_i(slot_in.index),
        .rdata_o(ring_rdata[c])
    );
  end

  // wait for the read
  slot_t slot[Decide+1];

  assign slot[0] = slot_in;

  for (genvar s = 1; s <= Decide; s++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) slot[s] <= '0;
      else slot[s] <= slot[s-1];
    end
  end

  // highest first arrival per channel
  logic [NumChannels-1:0][TrackW-1:0] highest_q;
  logic [NumChannels-1:0] tracking_q;
  logic raised_q;
  logic [ChannelW-1:0] raised_channel_q;
  logic [TrackW-1:0] raised_seq_q;
  logic raised_before_q;
  logic [ChannelW-1:0] raised_before_channel_q;
  logic [TrackW-1:0] delta_raised_q;
  logic [NumChannels-1:0][TrackW-1:0] delta_highest_q;
  logic [TrackW-1:0] delta_previous_q;
  logic [TrackW-1:0] early_seq;

  // The subtract is taken one cycle early, against the stored highest, the event ahead and the
  // raise before it, to keep it out of the decision loop. Every channel has its own register, so
  // that synthesis cannot share one subtractor behind the channel select. A raise reaches the
  // stored highest two cycles after its decision, which the last two subtracts cover.
  assign early_seq = slot[Decide-1].merged.event_data.seq[TrackW-1:0];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) delta_highest_q[c] <= early_seq - highest_q[c];
    delta_previous_q <= early_seq - slot[Decide].merged.event_data.seq[TrackW-1:0];
    delta_raised_q   <= early_seq - raised_seq_q;
  end

  // forwarding of pending writes, nearest first
  write_t forward[NumForward];

  assign forward[0] = write_q;

  for (genvar k = 1; k < NumForward; k++) begin : g_forward
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) forward[k] <= '0;
      else forward[k] <= forward[k-1];
    end
  end

  // Age stamp a is before age stamp b when a - b is negative, found like time_before.
  function automatic logic stamp_before(klt_age_t a, klt_age_t b);
    logic borrow;
    logic [AgeStampW-1:0] low_a;
    logic [AgeStampW-1:0] low_b;
    low_a  = {1'b0, a[AgeStampW-2:0]};
    low_b  = {1'b0, b[AgeStampW-2:0]};
    borrow = 1'b0;
    for (int g = 0; g < AgeStampW; g += 8) begin
      logic [7:0] group_a;
      logic [7:0] group_b;
      group_a = 8'(low_a >> g);
      group_b = 8'(low_b >> g);
      borrow  = (group_a < group_b) || ((group_a == group_b) && borrow);
    end
    return a[AgeStampW-1] ^ b[AgeStampW-1] ^ borrow;
  endfunction

  // An age, base - stamp read as signed, is over the limit when neither the base nor the
  // threshold (base - limit - 1, taken a cycle ahead) is before the stamp. Ages are signed, so
  // an event keyed before the stamp finds the entry live.
  function automatic assess_t assess(entry_t stored, logic [TagW-1:0] tag, klt_age_t age_base,
                                     klt_stime_t arrival, klt_age_t threshold);
    assess_t result;
    logic [TagW-1:0] tag_delta;
    klt_stime_t time_delta;
    tag_delta = stored.tag - tag;
    time_delta = arrival - stored.time_stored;
    result.eq = (tag_delta == '0);
    result.newer = !tag_delta[TagW-1] && (tag_delta != '0);
    result.aged = stored.valid && !stored.expired && !stamp_before(age_base, stored.stamp) &&
        !stamp_before(threshold, stored.stamp);
    result.live = stored.valid && !stored.expired && !result.aged;
    result.earlier = time_delta[StoredTimeW-1];
    return result;
  endfunction

  // the age threshold of the next slot
  klt_age_t threshold_q;

  always_ff @(posedge clk_i) begin
    threshold_q <= slot[Decide-1].age_base - age_limit_q - 1'b1;
  end

  // every candidate is assessed in parallel, then the nearest match is taken
  slot_t current;
  klt_stime_t this_time;
  entry_t [NumForward:0] candidate;
  assess_t [NumForward:0] candidate_assess;
  logic [NumForward:0] candidate_match;
  entry_t entry;
  assess_t view;

  assign current   = slot[Decide];
  assign this_time = current.merged.event_data.ts[StoredTimeW-1:0];

  // The address compares are made a cycle ahead from the writes in flight and the entry of the
  // next slot, because the compare and the wide select do not fit in the decision cycle.
  logic [NumForward-1:0] same_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_entry_q <= '0;
    end else begin
      same_entry_q[0] <= (current.channel == slot[Decide-1].channel) &&
          (current.index == slot[Decide-1].index);
      for (int k = 1; k < NumForward; k++) begin
        same_entry_q[k] <= (forward[k-1].channel == slot[Decide-1].channel) &&
            (forward[k-1].index == slot[Decide-1].index);
      end
    end
  end

  // The time and tag order against a pending write are also taken a cycle ahead. The tag only
  // matters on a live entry, and the time only on a live entry with one line seen, so a write
  // just ahead that matters carries that event's own tag and, for the time, its timestamp.
  logic [NumForward-1:0] earlier_q;
  logic [NumForward-1:0] tag_eq_q;
  logic [NumForward-1:0] tag_newer_q;
  klt_stime_t next_time;

  assign next_time = slot[Decide-1].merged.event_data.ts[StoredTimeW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      earlier_q <= '0;
      tag_eq_q <= '0;
      tag_newer_q <= '0;
    end else begin
      klt_stime_t ahead_delta;
      logic [TagW-1:0] ahead_tag_delta;
      ahead_delta = next_time - current.merged.event_data.ts[StoredTimeW-1:0];
      ahead_tag_delta = current.tag - slot[Decide-1].tag;
      earlier_q[0] <= ahead_delta[StoredTimeW-1];
      tag_eq_q[0] <= (ahead_tag_delta == '0);
      tag_newer_q[0] <= !ahead_tag_delta[TagW-1] && (ahead_tag_delta != '0);
      for (int k = 1; k < NumForward; k++) begin
        klt_stime_t forward_delta;
        logic [TagW-1:0] forward_tag_delta;
        forward_delta = next_time - forward[k-1].entry.time_stored;
        forward_tag_delta = forward[k-1].entry.tag - slot[Decide-1].tag;
        earlier_q[k] <= forward_delta[StoredTimeW-1];
        tag_eq_q[k] <= (forward_tag_delta == '0);
        tag_newer_q[k] <= !forward_tag_delta[TagW-1] && (forward_tag_delta != '0);
      end
    end
  end

  always_comb begin
    candidate[NumForward] = entry_t'(ring_rdata[current.channel]);
    candidate_match[NumForward] = 1'b1;
    for (int k = 0; k < NumForward; k++) begin
      candidate[k] = forward[k].entry;
      candidate_match[k] = forward[k].write && same_entry_q[k];
    end
    for (int k = 0; k <= NumForward; k++) begin
      candidate_assess[k] =
          assess(candidate[k], current.tag, current.age_base, this_time, threshold_q);
      if (k < NumForward) begin
        candidate_assess[k].earlier = earlier_q[k];
        candidate_assess[k].eq = tag_eq_q[k];
        candidate_assess[k].newer = tag_newer_q[k];
      end
    end
    entry = candidate[NumForward];
    view  = candidate_assess[NumForward];
    for (int k = NumForward - 1; k >= 0; k--) begin
      if (candidate_match[k]) begin
        entry = candidate[k];
        view  = candidate_assess[k];
      end
    end
  end

  // decide
  decision_t decision;
  logic [TrackW-1:0] seq_delta;
  logic line;
  logic raise;

  always_comb begin
    if (raised_q && (raised_channel_q == current.channel)) seq_delta = delta_previous_q;
    else if (raised_before_q && (raised_before_channel_q == current.channel))
      seq_delta = delta_raised_q;
    else seq_delta = delta_highest_q[current.channel];
  end
  assign line = current.merged.event_data.line_b;

  always_comb begin
    decision = '0;
    decision.valid = current.valid;
    decision.op = current.op;
    decision.channel = current.channel;
    decision.merged = current.merged;
    decision.outcome = OutNone;
    decision.cited = entry.time_stored;

    // the operands do not wait for the decision, to keep the age compare off the subtract
    decision.minuend = (current.op == OpArrive && !line) ? entry.time_stored : this_time;
    decision.subtrahend = (current.op == OpArrive && !line) ? this_time : entry.time_stored;
    write_d = '0;
    write_d.channel = current.channel;
    write_d.index = current.index;
    write_d.entry = entry;
    raise = 1'b0;

    case (current.op)
      OpArrive: begin
        if (view.live && view.eq) begin
          if (entry.seen[line]) begin
            decision.duplicate = 1'b1;
            decision.outcome   = OutDuplicate;
          end else begin
            write_d.write = 1'b1;
            write_d.entry.seen[line] = 1'b1;
            if (view.earlier) begin
              write_d.entry.time_stored = this_time;
              write_d.entry.line_b = line;
            end
            if (!entry.seq_only && (current.merged.event_data.kind == KindUpdate)) begin
              decision.close_ab = 1'b1;
            end
          end
        end else if (view.live && view.newer) begin
          decision.stale   = 1'b1;
          decision.outcome = OutStale;
        end else begin
          write_d.write = 1'b1;
          write_d.entry.valid = 1'b1;
          write_d.entry.expired = 1'b0;
          write_d.entry.seq_only = (current.merged.event_data.kind == KindSeqOnly);
          write_d.entry.seen = line ? 2'b10 : 2'b01;
          write_d.entry.line_b = line;
          write_d.entry.stamp = current.merged.event_data.key[KeyW-1:AgeStampLsb];
          write_d.entry.time_stored = this_time;
          write_d.entry.tag = current.tag;
          if (tracking_q[current.channel] && seq_delta[TrackW-1]) begin
            decision.late_fill = 1'b1;
            decision.outcome   = OutLateFill;
          end else begin
            decision.stored = 1'b1;
            decision.outcome = OutStored;
            raise = !tracking_q[current.channel] || (seq_delta != '0);
            decision.gap = tracking_q[current.channel] && (seq_delta > TrackW'(1));
          end
        end
      end
      OpLookup: begin
        if (!entry.valid) begin
          decision.missing = 1'b1;
          decision.outcome = OutMissing;
        end else if (view.live && view.eq && entry.seq_only) begin
          decision.missing = 1'b1;
          decision.outcome = OutMissing;
        end else if (view.live && view.eq) begin
          decision.hit = 1'b1;
        end else begin
          decision.expired = 1'b1;
          decision.outcome = OutExpired;
        end
      end
      OpScrub: begin
        if (view.aged) begin
          decision.scrubbed = 1'b1;
          write_d.write = 1'b1;
          write_d.entry.expired = 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      raised_q <= 1'b0;
      raised_before_q <= 1'b0;
      tracking_q <= '0;
    end else begin
      write_q <= write_d;
      write_q.write <= write_d.write && init_done;
      raised_q <= raise && init_done;
      raised_before_q <= raised_q;
      if (raise && init_done) tracking_q[current.channel] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    raised_channel_q <= current.channel;
    raised_seq_q <= current.merged.event_data.seq[TrackW-1:0];
    raised_before_channel_q <= raised_channel_q;
    if (raised_q) highest_q[raised_channel_q] <= raised_seq_q;
  end

  // latency and outcome, a cycle after the decision
  decision_t low_q;
  logic [TrackW-1:0] missing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) low_q <= '0;
    else low_q <= decision;
  end

  always_ff @(posedge clk_i) begin
    missing_q <= seq_delta - 1'b1;
  end

  // The latency is subtracted in byte groups, each taking its borrow from a chain of group
  // compares, so that the borrow does not ripple through every bit of the stored time.
  function automatic klt_stime_t time_difference(klt_stime_t a, klt_stime_t b);
    logic borrow;
    klt_stime_t result;
    borrow = 1'b0;
    for (int g = 0; g < StoredTimeW / 8; g++) begin
      logic [7:0] group_a;
      logic [7:0] group_b;
      group_a = a[8*g+:8];
      group_b = b[8*g+:8];
      result[8*g+:8] = group_a - group_b - 8'(borrow);
      borrow = (group_a < group_b) || ((group_a == group_b) && borrow);
    end
    return result;
  endfunction

  klt_stime_t difference;
  logic negative;
  logic zero;
  logic [15:0] missing_sat;
  klt_outcome_e outcome;

  assign difference = time_difference(low_q.minuend, low_q.subtrahend);
  assign negative = difference[StoredTimeW-1];
  assign zero = (low_q.minuend == low_q.subtrahend);
  assign missing_sat = (missing_q[TrackW-1:16] != '0) ? 16'hffff : missing_q[15:0];

  always_comb begin
    outcome = low_q.outcome;
    if (low_q.close_ab || low_q.hit) outcome = negative ? OutNegative : OutMeasured;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      cnt_o <= '0;
    end else begin
      out_valid_o <= low_q.valid;
      for (int c = 0; c < MaxChannels; c++) begin
        cnt_o[c] <= '0;
        if (low_q.channel == ChannelW'(c) && (low_q.valid || low_q.op == OpScrub)) begin
          cnt_o[c].stored <= low_q.valid && low_q.stored;
          cnt_o[c].ab_measured <= low_q.valid && low_q.close_ab;
          cnt_o[c].a_wins <= low_q.valid && low_q.close_ab && !negative && !zero;
          cnt_o[c].b_wins <= low_q.valid && low_q.close_ab && negative;
          cnt_o[c].duplicate <= low_q.valid && low_q.duplicate;
          cnt_o[c].stale <= low_q.valid && low_q.stale;
          cnt_o[c].gap <= low_q.valid && low_q.gap;
          cnt_o[c].missing <= (low_q.valid && low_q.gap) ? missing_sat : '0;
          cnt_o[c].late_fill <= low_q.valid && low_q.late_fill;
          cnt_o[c].t2t_measured <= low_q.valid && low_q.hit;
          cnt_o[c].t2t_expired <= low_q.valid && low_q.op == OpLookup && low_q.expired;
          cnt_o[c].t2t_missing <= low_q.valid && low_q.op == OpLookup && low_q.missing;
          cnt_o[c].scrubbed <= low_q.op == OpScrub && low_q.scrubbed;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_o.merged <= low_q.merged;
    out_o.outcome <= outcome;
    out_o.meas_valid <= low_q.close_ab || low_q.hit;
    out_o.latency <= (low_q.close_ab || low_q.hit) ? LatW'($signed(difference)) : '0;
    out_o.cited_ts <= low_q.cited;
    out_o.cited_hit <= low_q.hit;
  end

`ifndef SYNTHESIS
  // traffic only after the init sweep, and one write per cycle at most
  a_no_event_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done |-> !in_valid_i || in_i.token);
  a_scrub_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_in.op == OpScrub |-> !in_valid_i);
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##(Decide+2) out_valid_o);
  a_token_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_o.merged.token |-> out_o.outcome == OutNone && !out_o.meas_valid);
  a_measure_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_o.meas_valid |->
      out_o.merged.event_data.kind inside {KindUpdate, KindOrder});
  a_write_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q.write |-> init_done);

  // the time order taken a cycle ahead is right wherever the decision uses it
  klt_stime_t earlier_delta;

  assign earlier_delta = this_time - entry.time_stored;

  a_earlier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      current.op == OpArrive && view.live && view.eq && !entry.seen[line] |->
      view.earlier == earlier_delta[StoredTimeW-1]);

  logic [TagW-1:0] tag_check_delta;

  assign tag_check_delta = entry.tag - current.tag;

  a_tag_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      current.op inside {OpArrive, OpLookup} && view.live |->
      view.eq == (tag_check_delta == '0) &&
      view.newer == (!tag_check_delta[TagW-1] && tag_check_delta != '0));

  // the address compares taken a cycle ahead equal those of the writes in flight
  for (genvar k = 0; k < NumForward; k++) begin : g_same_entry_sva
    a_same_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        forward[k].write |->
        same_entry_q[k] == (forward[k].channel == current.channel && forward[k].index == current.index));
  end
`endif

endmodule
