module klt_export
  import klt_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull,
    parameter type axi_req_t = klt_axi_req_t,
    parameter type axi_rsp_t = klt_axi_rsp_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  klt_export_cfg_t        cfg_i,
    input  logic                   rec_valid_i,
    input  klt_record_t            rec_i,
    input  logic                   snap_valid_i,
    output logic                   snap_ready_o,
    input  klt_snap_beat_t         snap_i,
    input  logic                   alarm_valid_i,
    input  klt_alarm_t             alarm_i,
    output axi_req_t               axi_req_o,
    input  axi_rsp_t               axi_rsp_i,
    output klt_ring_status_t [2:0] status_o,
    output logic                   idle_o,
    output logic             [2:0] error_o,
    output klt_export_cnt_t        cnt_o
);

  localparam int unsigned NumRings = 3;
  localparam int unsigned RingRecord = 0;
  localparam int unsigned RingSnap = 1;
  localparam int unsigned RingAlarm = 2;
  localparam int unsigned RingW = 2;
  localparam int unsigned EntryW = AxiDataW;
  localparam int unsigned EntryShift = 5;
  localparam int unsigned PageBeats = 4096 >> EntryShift;
  localparam int unsigned MaxBurst = Cfg.AxiMaxBurst;
  localparam int unsigned MaxOutstanding = Cfg.AxiMaxOutstanding;
  localparam int unsigned BurstW = $clog2(MaxBurst + 1);
  localparam int unsigned CapW = $clog2(MaxBurst);
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);
  localparam int unsigned SnapFifoDepth = 2 * MaxBurst;
  localparam int unsigned MaxFifoDepth =
      (Cfg.RecordFifoDepth > SnapFifoDepth) ?
      ((Cfg.RecordFifoDepth > Cfg.AlarmFifoDepth) ? Cfg.RecordFifoDepth : Cfg.AlarmFifoDepth) :
      ((SnapFifoDepth > Cfg.AlarmFifoDepth) ? SnapFifoDepth : Cfg.AlarmFifoDepth);
  localparam int unsigned FillW = $clog2(MaxFifoDepth + 1);
  localparam int unsigned SnapOutstanding = 1;
  localparam int unsigned GatherWait = 8;
  localparam int unsigned LongWait = 64;
  localparam int unsigned WaitW = $clog2(LongWait + 1);
  localparam int unsigned WcmdW = RingW + BurstW;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] BeatSize = 3'(EntryShift);
  localparam logic [3:0] CacheNormal = 4'b0011;
  localparam logic [2:0] ProtData = 3'b010;

  // alarm entry: the key and time bits 79:64 do not fit in one beat and are left out
  typedef struct packed {
    logic [3:0] reserved;
    logic [63:0] ident;
    logic [63:0] ts;
    logic [MsgIdxW-1:0] msg_idx;
    logic [IntervalW-1:0] interval;
    logic [CountW-1:0] count;
    klt_bin_t marker;
    klt_bin_t threshold;
    logic [PctIdxW-1:0] pct;
    logic [StreamW-1:0] stream;
  } alarm_entry_t;

  logic active_q;

  // ring and export settings, registered at the unit's input
  logic [NumRings-1:0] enable_q;
  logic [NumRings-1:0][31:0] consumer_q;
  logic [7:0] kind_en_q;
  logic [15:0] outcome_en_q;

  // ring inputs
  logic [NumRings-1:0] enable;
  logic [NumRings-1:0][EntryW-1:0] push_data;
  logic [NumRings-1:0] offer;
  logic [NumRings-1:0] push;
  logic [NumRings-1:0] drop;
  logic [NumRings-1:0] fifo_ready;
  logic [NumRings-1:0] fifo_valid;
  logic [NumRings-1:0] fifo_pop;
  logic [NumRings-1:0] fifo_flush;
  logic [NumRings-1:0][EntryW-1:0] fifo_data;
  logic [NumRings-1:0][FillW-1:0] fifo_fill;
  alarm_entry_t alarm_entry;

  // Index differences are taken in byte groups, each with its borrow from a chain of group
  // compares, because a ripple through all 32 bits ahead of the limit compares misses the cycle.
  function automatic logic [31:0] index_difference(logic [31:0] a, logic [31:0] b);
    logic borrow;
    logic [31:0] result;
    borrow = 1'b0;
    for (int g = 0; g < 4; g++) begin
      logic [7:0] group_a;
      logic [7:0] group_b;
      group_a = a[8*g+:8];
      group_b = b[8*g+:8];
      result[8*g+:8] = group_a - group_b - 8'(borrow);
      borrow = (group_a < group_b) || ((group_a == group_b) && borrow);
    end
    return result;
  endfunction

  // a before b when a - b is negative, with the borrow found in byte groups side by side
  function automatic logic index_before(logic [31:0] a, logic [31:0] b);
    logic borrow;
    borrow = 1'b0;
    for (int g = 0; g < 4; g++) begin
      logic [7:0] group_a;
      logic [7:0] group_b;
      group_a = a[8*g+:8];
      group_b = b[8*g+:8];
      if (g == 3) begin
        group_a[7] = 1'b0;
        group_b[7] = 1'b0;
      end
      borrow = (group_a < group_b) || ((group_a == group_b) && borrow);
    end
    return a[31] ^ b[31] ^ borrow;
  endfunction

  // ring indices and state
  logic [NumRings-1:0][31:0] issue_q;
  logic [NumRings-1:0][31:0] producer_q;
  logic [NumRings-1:0][31:0] space_base_q;
  logic [NumRings-1:0][31:0] space_short_q;
  logic [NumRings-1:0] stopped_q;
  logic [NumRings-1:0] flushing_q;
  logic [NumRings-1:0][1:0] error_resp_q;
  logic [NumRings-1:0][FillW-1:0] reserved_q;
  logic [NumRings-1:0] issued_q;
  logic [BurstW-1:0] issued_len_q;
  logic [NumRings-1:0][WaitW-1:0] wait_q;

  // burst limits, one cycle behind the issue index
  logic [NumRings-1:0] limit_valid_q;
  logic [NumRings-1:0][BurstW-1:0] limit_q;
  logic [NumRings-1:0][AxiAddrW-1:0] addr_q;
  logic [NumRings-1:0] full_q;

  // burst choice
  logic [NumRings-1:0][FillW-1:0] avail_q;
  logic [NumRings-1:0] want;
  logic snap_gate;
  logic [NumRings-1:0] issue;
  logic issue_any;
  logic [RingW-1:0] issue_ring;
  logic [BurstW-1:0] issue_len;
  logic [AxiAddrW-1:0] issue_addr;
  logic [OutstandingW-1:0] outstanding_q;

  // address channel
  logic aw_valid_q;
  logic [RingW-1:0] aw_ring_q;
  logic [AxiAddrW-1:0] aw_addr_q;
  logic [BurstW-1:0] aw_len_q;

  // data channel
  logic wcmd_valid;
  logic [WcmdW-1:0] wcmd_data;
  logic [RingW-1:0] wcmd_ring;
  logic [BurstW-1:0] wcmd_len;
  logic wcmd_pop;
  logic wcmd_ready;
  logic [OutstandingW-1:0] wcmd_fill;
  logic [BurstW-1:0] beat_q;
  logic w_load;
  logic w_out_free;
  logic w_valid_q;
  logic w_last_q;
  logic [RingW-1:0] w_ring_q;
  logic [EntryW-1:0] w_data_q;
  logic w_skid_valid_q;
  logic w_skid_last_q;
  logic [RingW-1:0] w_skid_ring_q;
  logic [EntryW-1:0] w_skid_data_q;
  logic [EntryW-1:0] load_data;
  logic load_valid;

  // response channel
  logic b_ready_q;
  logic b_fire;
  logic [RingW-1:0] b_ring;
  logic [1:0] b_resp;
  logic [NumRings-1:0] b_hit;
  logic [NumRings-1:0] len_valid;
  logic [NumRings-1:0] len_ready;
  logic [NumRings-1:0][BurstW-1:0] len_data;
  logic [NumRings-1:0][OutstandingW-1:0] len_fill;
  logic [NumRings-1:0] error_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // The copies follow the register block through reset, so the first cycle after reset sees
  // its reset values.
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < NumRings; r++) begin
      enable_q[r]   <= cfg_i.ring[r].enable;
      consumer_q[r] <= cfg_i.ring[r].consumer;
    end
    kind_en_q <= cfg_i.kind_en;
    outcome_en_q <= cfg_i.outcome_en;
  end

  // entries offered to each ring
  always_comb begin
    alarm_entry = '0;
    alarm_entry.ident = alarm_i.ident;
    alarm_entry.ts = alarm_i.ts[63:0];
    alarm_entry.msg_idx = alarm_i.msg_idx;
    alarm_entry.interval = alarm_i.interval;
    alarm_entry.count = alarm_i.count;
    alarm_entry.marker = alarm_i.marker;
    alarm_entry.threshold = alarm_i.threshold;
    alarm_entry.pct = alarm_i.pct;
    alarm_entry.stream = alarm_i.stream;

    enable = enable_q;

    push_data[RingRecord] = rec_i;
    push_data[RingSnap] = snap_i.data;
    push_data[RingAlarm] = alarm_entry;

    offer[RingRecord] = rec_valid_i && kind_en_q[rec_i.kind] && outcome_en_q[rec_i.outcome];
    offer[RingSnap] = snap_valid_i;
    offer[RingAlarm] = alarm_valid_i;
  end

  // records and alarms are dropped when they cannot queue, snapshots wait for room
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      if (r == RingSnap) begin
        push[r] = active_q && offer[r] && enable[r] && !stopped_q[r] && fifo_ready[r];
        drop[r] = active_q && offer[r] && enable[r] && stopped_q[r];
      end else begin
        push[r] = offer[r] && enable[r] && !stopped_q[r] && !full_q[r] && fifo_ready[r];
        drop[r] = offer[r] && enable[r] && !push[r];
      end
      fifo_flush[r] = !enable[r] && (reserved_q[r] == '0) && !issued_q[r];
    end
    snap_ready_o = active_q && (!enable[RingSnap] || stopped_q[RingSnap] || fifo_ready[RingSnap]);
  end

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    localparam int unsigned Depth = (r == RingRecord) ? Cfg.RecordFifoDepth :
        (r == RingSnap) ? SnapFifoDepth : Cfg.AlarmFifoDepth;
    localparam int unsigned DepthW = $clog2(Depth + 1);

    logic [DepthW-1:0] count;

    klt_fifo #(
        .Width(EntryW),
        .Depth(Depth)
    ) u_entry_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (fifo_flush[r]),
        .push_valid_i(push[r]),
        .push_ready_o(fifo_ready[r]),
        .push_data_i (push_data[r]),
        .pop_valid_o (fifo_valid[r]),
        .pop_ready_i (fifo_pop[r]),
        .pop_data_o  (fifo_data[r]),
        .count_o     (count)
    );

    assign fifo_fill[r] = FillW'(count);

    // lengths of the ring's outstanding bursts, in issue order
    klt_fifo #(
        .Width(BurstW),
        .Depth(MaxOutstanding)
    ) u_len_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(issue[r]),
        .push_ready_o(len_ready[r]),
        .push_data_i (issue_len),
        .pop_valid_o (len_valid[r]),
        .pop_ready_i (b_hit[r]),
        .pop_data_o  (len_data[r]),
        .count_o     (len_fill[r])
    );

    // The address and the burst limit take base and size through a register of their own.
    // They change only while the ring is disabled, and a limit is valid only if the ring was
    // enabled in the cycle it was computed, so no burst uses a stale copy. Like the consumer
    // copy they have no reset, because the free space and the full test after reset pair them
    // with the consumer of the last reset cycle.
    logic [AxiAddrW-1:0] base_q;
    logic [AxiAddrW-1:37] base_next_q;
    logic [31:0] size_q;
    logic [31:0] mask_q;

    always_ff @(posedge clk_i) begin
      base_q <= cfg_i.ring[r].base;
      base_next_q <= cfg_i.ring[r].base[AxiAddrW-1:37] + 1'b1;
      size_q <= 32'd1 << cfg_i.ring[r].size_log2;
      mask_q <= (32'd1 << cfg_i.ring[r].size_log2) - 32'd1;
    end

    // burst limit at the issue index: ring end, 4 KB page, free space, longest burst
    logic [31:0] index;
    logic end_near;
    logic space_near;
    logic [16:0] low_sum;
    logic [16:0] mid_plain;
    logic [16:0] mid_carry;
    logic [15:0] mid_sum;
    logic mid_out;
    logic [AxiAddrW-1:0] addr;
    logic [6:0] page_beat;
    logic [7:0] to_page;
    logic [BurstW-1:0] end_cap;
    logic [BurstW-1:0] page_cap;
    logic [BurstW-1:0] space_cap;
    logic [BurstW-1:0] limit;

    always_comb begin
      index = issue_q[r] & mask_q;
      // The ring's end is closer than a burst when the index bits from CapW up to the size are
      // all ones, and free space is short when the issue index is past consumer + size less a
      // burst. Either distance is then below 2^CapW and comes from the low bits alone.
      end_near = &(index[31:CapW] | ~mask_q[31:CapW]);
      space_near = index_before(space_short_q[r], issue_q[r]);

      // address bits 36:5 as two carry-select halves, and the upper bits picked by the carry
      low_sum = {1'b0, base_q[20:5]} + {1'b0, index[15:0]};
      mid_plain = {1'b0, base_q[36:21]} + {1'b0, index[31:16]};
      mid_carry = {1'b0, base_q[36:21]} + {1'b0, index[31:16]} + 17'd1;
      {mid_out, mid_sum} = low_sum[16] ? mid_carry : mid_plain;
      addr[4:0] = base_q[4:0];
      addr[20:5] = low_sum[15:0];
      addr[36:21] = mid_sum;
      addr[AxiAddrW-1:37] = mid_out ? base_next_q : base_q[AxiAddrW-1:37];

      page_beat = base_q[11:5] + index[6:0];
      to_page = 8'(PageBeats) - {1'b0, page_beat};

      // every bound capped at the longest burst on its own, then the smallest of the three
      end_cap = end_near ? size_q[CapW:0] - index[CapW:0] : BurstW'(MaxBurst);
      page_cap = (to_page < 8'(MaxBurst)) ? BurstW'(to_page) : BurstW'(MaxBurst);
      space_cap = space_near ? space_base_q[r][CapW:0] - issue_q[r][CapW:0] : BurstW'(MaxBurst);
      limit = (end_cap < page_cap) ? end_cap : page_cap;
      if (space_cap < limit) limit = space_cap;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        limit_valid_q[r] <= 1'b0;
        limit_q[r] <= '0;
        full_q[r] <= 1'b0;
        space_base_q[r] <= '0;
        space_short_q[r] <= '0;
      end else begin
        // a flush rewinds the issue index, so the limit computed from the old index is dropped
        limit_valid_q[r] <= active_q && enable[r] && !issue[r] && !issued_q[r] &&
            !(flushing_q[r] && len_fill[r] == '0);
        limit_q[r] <= limit;
        // consumer + size, with the size's two's complement taken from the mask
        full_q[r] <= (index_difference(producer_q[r], consumer_q[r]) == size_q);
        space_base_q[r] <= index_difference(consumer_q[r], ~mask_q);
        space_short_q[r] <= index_difference(consumer_q[r], ~mask_q + 32'(MaxBurst));
      end
    end

    always_ff @(posedge clk_i) addr_q[r] <= addr;

    // ring state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issue_q[r] <= '0;
        producer_q[r] <= '0;
        stopped_q[r] <= 1'b0;
        flushing_q[r] <= 1'b0;
        error_resp_q[r] <= RespOkay;
        reserved_q[r] <= '0;
        avail_q[r] <= '0;
        wait_q[r] <= '0;
      end else begin
        if (issued_q[r]) issue_q[r] <= issue_q[r] + 32'(issued_len_q);
        else if (flushing_q[r] && len_fill[r] == '0) issue_q[r] <= producer_q[r];

        if (b_hit[r] && !flushing_q[r] && b_resp == RespOkay) begin
          producer_q[r] <= producer_q[r] + 32'(len_data[r]);
        end

        if (error_set[r]) begin
          stopped_q[r] <= enable[r];
          flushing_q[r] <= 1'b1;
          error_resp_q[r] <= b_resp;
        end else begin
          if (!enable[r]) stopped_q[r] <= 1'b0;
          if (flushing_q[r] && len_fill[r] == '0) flushing_q[r] <= 1'b0;
        end

        reserved_q[r] <= reserved_q[r] + (issued_q[r] ? FillW'(issued_len_q) : '0) -
            FillW'(fifo_pop[r]);

        // queued entries not yet in a burst, kept as a count of its own to keep the queue's
        // occupancy sum off the burst choice
        if (fifo_flush[r]) avail_q[r] <= '0;
        else avail_q[r] <= avail_q[r] + FillW'(push[r]) - (issued_q[r] ? FillW'(issued_len_q) : '0);

        if (issue[r] || avail_q[r] == '0) wait_q[r] <= '0;
        else if (wait_q[r] != WaitW'(LongWait)) wait_q[r] <= wait_q[r] + 1'b1;
      end
    end

    assign error_set[r] = b_hit[r] && !flushing_q[r] && (b_resp != RespOkay);
    assign b_hit[r] = b_fire && (b_ring == RingW'(r));
  end

  // Data beats leave in issue order, so a snapshot burst delays every record burst behind it. A
  // snapshot burst is issued only while the record queue holds less than a burst, at most one
  // burst of data waits ahead and no other snapshot burst is outstanding, and it never takes the
  // last free slot.
  assign snap_gate = (fifo_fill[RingRecord] < FillW'(MaxBurst)) && (wcmd_fill <= OutstandingW'(1)) &&
      (len_fill[RingSnap] < OutstandingW'(SnapOutstanding)) &&
      (outstanding_q < OutstandingW'(MaxOutstanding - SnapOutstanding));

  // burst choice: a full burst at once, a partial one after a wait
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      logic timed;
      timed = (wait_q[r] >= WaitW'(GatherWait) && outstanding_q < OutstandingW'(MaxOutstanding / 2))
          || wait_q[r] == WaitW'(LongWait);
      want[r] = enable[r] && !stopped_q[r] && !flushing_q[r] && limit_valid_q[r] &&
          limit_q[r] != '0 && avail_q[r] != '0 && (avail_q[r] >= FillW'(limit_q[r]) || timed);
    end

    issue = '0;
    if (active_q && !aw_valid_q && outstanding_q < OutstandingW'(MaxOutstanding)) begin
      if (want[RingAlarm]) issue[RingAlarm] = 1'b1;
      else if (want[RingRecord]) issue[RingRecord] = 1'b1;
      else if (want[RingSnap] && snap_gate) issue[RingSnap] = 1'b1;
    end
    issue_any  = |issue;

    issue_ring = '0;
    issue_len  = '0;
    issue_addr = '0;
    for (int r = 0; r < NumRings; r++) begin
      if (issue[r]) begin
        issue_ring = RingW'(r);
        issue_addr = addr_q[r];
        issue_len  = (avail_q[r] < FillW'(limit_q[r])) ? BurstW'(avail_q[r]) : limit_q[r];
      end
    end
  end

  // The issue index and the reservation take a burst in the cycle after its issue, which is
  // free of bursts because the address register is still full.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      issued_len_q <= '0;
    end else begin
      issued_q <= issue;
      issued_len_q <= issue_len;
    end
  end

  // address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_ring_q  <= '0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else if (issue_any) begin
      aw_valid_q <= 1'b1;
      aw_ring_q  <= issue_ring;
      aw_addr_q  <= issue_addr;
      aw_len_q   <= issue_len;
    end else if (axi_rsp_i.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) outstanding_q <= '0;
    else outstanding_q <= outstanding_q + OutstandingW'(issue_any) - OutstandingW'(b_fire);
  end

  // data beats follow the bursts in issue order
  klt_fifo #(
      .Width(WcmdW),
      .Depth(MaxOutstanding)
  ) u_wcmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(issue_any),
      .push_ready_o(wcmd_ready),
      .push_data_i ({issue_ring, issue_len}),
      .pop_valid_o (wcmd_valid),
      .pop_ready_i (wcmd_pop),
      .pop_data_o  (wcmd_data),
      .count_o     (wcmd_fill)
  );

  assign {wcmd_ring, wcmd_len} = wcmd_data;

  always_comb begin
    load_data  = '0;
    load_valid = 1'b0;
    for (int r = 0; r < NumRings; r++) begin
      if (wcmd_ring == RingW'(r)) begin
        load_data  = fifo_data[r];
        load_valid = fifo_valid[r];
      end
    end
  end

  // a queue of several segments may still be moving the burst's next entry to its head
  assign w_load = wcmd_valid && load_valid && !w_skid_valid_q;
  assign wcmd_pop = w_load && (beat_q == wcmd_len - 1'b1);
  assign w_out_free = !w_valid_q || axi_rsp_i.w_ready;

  always_comb begin
    for (int r = 0; r < NumRings; r++) fifo_pop[r] = w_load && (wcmd_ring == RingW'(r));
  end

  // w register slice: w_ready only enables the slice, and a beat loaded while the output
  // waits goes to the skid register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q <= 1'b0;
      w_ring_q <= '0;
      w_skid_valid_q <= 1'b0;
      w_skid_last_q <= 1'b0;
      w_skid_ring_q <= '0;
      beat_q <= '0;
    end else begin
      if (w_load) beat_q <= wcmd_pop ? '0 : beat_q + 1'b1;

      if (w_out_free) begin
        w_valid_q <= w_skid_valid_q || w_load;
        w_last_q <= w_skid_valid_q ? w_skid_last_q : wcmd_pop;
        w_ring_q <= w_skid_valid_q ? w_skid_ring_q : wcmd_ring;
        w_skid_valid_q <= 1'b0;
      end else if (w_load) begin
        w_skid_valid_q <= 1'b1;
        w_skid_last_q  <= wcmd_pop;
        w_skid_ring_q  <= wcmd_ring;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_out_free && (w_skid_valid_q || w_load)) begin
      w_data_q <= w_skid_valid_q ? w_skid_data_q : load_data;
    end else if (w_load) w_skid_data_q <= load_data;
  end

  // responses are registered at the edge and the id names the ring; b_ready stays high, so
  // the register needs no skid
  logic b_valid_q;
  logic [RingW-1:0] b_ring_q;
  logic [1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
      b_valid_q <= b_ready_q && axi_rsp_i.b_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    b_ring_q <= axi_rsp_i.b_id[RingW-1:0];
    b_resp_q <= axi_rsp_i.b_resp;
  end

  assign b_fire = b_valid_q;
  assign b_ring = b_ring_q;
  assign b_resp = b_resp_q;

  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw.id = AxiIdW'(aw_ring_q);
    axi_req_o.aw.addr = aw_addr_q;
    axi_req_o.aw.len = 8'(aw_len_q - 1'b1);
    axi_req_o.aw.size = BeatSize;
    axi_req_o.aw.burst = BurstIncr;
    axi_req_o.aw.cache = CacheNormal;
    axi_req_o.aw.prot = ProtData;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w.data = w_data_q;
    axi_req_o.w.strb = '1;
    axi_req_o.w.last = w_last_q;
    axi_req_o.w_valid = w_valid_q;
    axi_req_o.b_ready = b_ready_q;
    axi_req_o.ar_valid = 1'b0;
    axi_req_o.r_ready = b_ready_q;
  end

  // status and counters
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      status_o[r].producer = producer_q[r];
      status_o[r].stopped = stopped_q[r];
      status_o[r].error_resp = error_resp_q[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_o  <= 1'b1;
      error_o <= '0;
      cnt_o   <= '0;
    end else begin
      idle_o <= (outstanding_q + OutstandingW'(issue_any) - OutstandingW'(b_fire)) == '0;
      error_o <= error_set;
      cnt_o.ring_drop <= drop;
      for (int r = 0; r < NumRings; r++) begin
        cnt_o.ring_write[r] <= w_valid_q && axi_rsp_i.w_ready && (w_ring_q == RingW'(r));
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    if ($bits(klt_record_t) != EntryW) $error("record must be one bus beat");
    if ($bits(alarm_entry_t) != EntryW) $error("alarm entry must be one bus beat");
    if (MaxBurst != 2 ** CapW) $error("the longest burst must be a power of two");
  end

  // axi handshakes hold their payload
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_q && !axi_rsp_i.aw_ready |=> aw_valid_q && $stable(
      {aw_ring_q, aw_addr_q, aw_len_q}
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_q && !axi_rsp_i.w_ready |=> w_valid_q && $stable(
      {w_data_q, w_last_q}
  ));
  a_w_skid_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_skid_valid_q |-> w_valid_q);
  a_aw_one_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_any |-> !aw_valid_q && !(|issued_q));
  a_wcmd_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_any |-> wcmd_ready);
  a_wcmd_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wcmd_fill <= outstanding_q);
  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= OutstandingW'(MaxOutstanding));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_fire |-> b_ring < RingW'(NumRings) && len_valid[b_ring]);

  // bursts stay inside a 4 KB page and carry beats already queued
  a_page_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_q |-> 8'(aw_addr_q[11:5]) + 8'(aw_len_q) <= 8'(PageBeats));
  a_burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_any |-> issue_len != '0 && issue_len <= BurstW'(MaxBurst));
  a_pop_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_load |-> |(fifo_pop & fifo_valid));
  for (genvar r = 0; r < NumRings; r++) begin : g_ring_sva
    logic [31:0] inflight_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) inflight_q <= '0;
      else
        inflight_q <= inflight_q + (issued_q[r] ? 32'(issued_len_q) : '0) -
            (b_hit[r] ? 32'(len_data[r]) : '0);
    end

    // entries between producer and issue index belong to outstanding bursts
    a_inflight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !flushing_q[r] |-> issue_q[r] - producer_q[r] == inflight_q);
    a_avail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        avail_q[r] == fifo_fill[r] - reserved_q[r]);
    a_reserved_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q[r] <= fifo_fill[r]);
    a_no_issue_disabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue[r] |-> enable[r]);
    a_len_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue[r] |-> len_ready[r]);
    a_push_has_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push[r] |-> fifo_ready[r]);
  end
`endif

endmodule
