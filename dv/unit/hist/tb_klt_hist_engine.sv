module tb_klt_hist_engine #(
    parameter int unsigned Streams = 4
);
  import klt_pkg::*;

  localparam klt_cfg_t TbCfg = '{
      NumPorts: KltCfgFull.NumPorts,
      NumRules: KltCfgFull.NumRules,
      NumProfiles: KltCfgFull.NumProfiles,
      NumTypeMap: KltCfgFull.NumTypeMap,
      NumChannels: KltCfgFull.NumChannels,
      RingDepth: KltCfgFull.RingDepth,
      OrderSets: KltCfgFull.OrderSets,
      OrderWays: KltCfgFull.OrderWays,
      NumSessions: KltCfgFull.NumSessions,
      NumStreams: Streams,
      NumBins: KltCfgFull.NumBins,
      NumPct: KltCfgFull.NumPct,
      EventFifoDepth: KltCfgFull.EventFifoDepth,
      PayloadBufDepth: KltCfgFull.PayloadBufDepth,
      HistQueueDepth: KltCfgFull.HistQueueDepth,
      MergerSkewCycles: KltCfgFull.MergerSkewCycles,
      FePipeDepth: KltCfgFull.FePipeDepth,
      ScrubPeriod: KltCfgFull.ScrubPeriod,
      RecordFifoDepth: KltCfgFull.RecordFifoDepth,
      AlarmFifoDepth: KltCfgFull.AlarmFifoDepth,
      AxiMaxOutstanding: KltCfgFull.AxiMaxOutstanding,
      AxiMaxBurst: KltCfgFull.AxiMaxBurst,
      MinBoundaryCycles: KltCfgFull.MinBoundaryCycles,
      CarryBytes: KltCfgFull.CarryBytes,
      DealBufBytes: KltCfgFull.DealBufBytes
  };

  localparam int unsigned QueueDepth = KltCfgFull.HistQueueDepth;
  localparam int unsigned Bins = NumBinsFmt;
  localparam int unsigned WordsPerBank = Streams * WordsPerStream / 2;
  localparam int unsigned TrailerBeats = 5;
  localparam longint unsigned CountMax = 64'hffff_ffff;
  localparam logic [StoredTimeW-1:0] MinReset = '1;

  // one finished interval as the model saw it
  class interval_c;
    int unsigned bin_counts[Streams][Bins];
    klt_stats_t stats[Streams];
    logic [NumPctFmt-1:0][QFracW-1:0] q;
    logic [IntervalW-1:0] interval;
    klt_time_t start_time;
    klt_time_t end_time;
  endclass

  typedef struct {
    klt_binned_t entry;
    longint unsigned sent_at;
  } accepted_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  klt_binned_t in_entry;
  klt_pct_cfg_t pct_cfg;
  logic [31:0] snap_timeout;
  logic probe_valid;
  logic probe_ready;
  klt_probe_t probe;
  logic hupd_valid;
  klt_hupd_t hupd;
  logic [MaxStreams-1:0][NumPctFmt-1:0][BinW-1:0] markers;
  logic snap_rd_valid;
  logic [StreamW-1:0] snap_rd_stream;
  logic snap_rd_rvalid;
  klt_pct_snap_t snap_rd_data;
  logic scan_valid;
  logic scan_ready;
  klt_scan_res_t scan;
  logic conv_valid;
  klt_conv_res_t conv;
  logic snap_valid;
  logic snap_ready;
  klt_snap_beat_t snap;
  logic live_req_valid;
  logic [StreamW-1:0] live_req_stream;
  logic live_rsp_valid;
  klt_stats_t live_rsp;
  logic init_done;
  klt_hist_cnt_t cnt;

  klt_hist_engine #(
      .Cfg(TbCfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .in_valid_i       (in_valid),
      .in_i             (in_entry),
      .snap_timeout_i   (snap_timeout),
      .probe_valid_i    (probe_valid),
      .probe_ready_o    (probe_ready),
      .probe_i          (probe),
      .hupd_valid_o     (hupd_valid),
      .hupd_o           (hupd),
      .snap_rd_valid_o  (snap_rd_valid),
      .snap_rd_stream_o (snap_rd_stream),
      .snap_rd_rvalid_i (snap_rd_rvalid),
      .snap_rd_data_i   (snap_rd_data),
      .scan_valid_o     (scan_valid),
      .scan_ready_i     (scan_ready),
      .scan_o           (scan),
      .conv_valid_i     (conv_valid),
      .conv_i           (conv),
      .snap_valid_o     (snap_valid),
      .snap_ready_i     (snap_ready),
      .snap_o           (snap),
      .live_req_valid_i (live_req_valid),
      .live_req_stream_i(live_req_stream),
      .live_rsp_valid_o (live_rsp_valid),
      .live_rsp_o       (live_rsp),
      .init_done_o      (init_done),
      .cnt_o            (cnt)
  );

  always #1 clk = !clk;

  // bookkeeping
  longint unsigned now;
  int unsigned checks;
  int unsigned errors;
  int unsigned drops;
  int unsigned drops_per_stream[Streams];
  int unsigned probes_taken;
  int unsigned probes_with_update;
  int unsigned probe_records;
  int unsigned updates_seen;
  int unsigned swaps_seen;
  int unsigned scans_seen;
  int unsigned snapshots_seen;
  int unsigned truncations_seen;
  int unsigned truncated_ends;
  int unsigned ends_dropped;
  int unsigned live_seen;
  int unsigned misses_seen;
  int unsigned misses_expected;
  int unsigned misses_counted;
  logic scan_waiting;
  int update_latency;
  logic latency_fixed;
  string snap_mode;
  int unsigned snap_stream;
  int unsigned snap_word;
  int unsigned snap_trailer;
  int unsigned snap_complete;
  logic snap_in_header;

  // reference model of both copies
  int unsigned model_bins[2][Streams][Bins];
  klt_stats_t model_stats[2][Streams];
  logic model_copy;
  logic [NumPctFmt-1:0][QFracW-1:0] model_q[2];
  logic [NumPctFmt-1:0][QFracW-1:0] model_active;
  logic [IntervalW-1:0] model_interval[2];
  klt_time_t model_start[2];
  klt_time_t model_end[2];

  accepted_t accepted[$];
  klt_probe_t probes_pending[$];
  longint unsigned probe_times[$];
  interval_c scan_expect[$];
  interval_c snap_expect[$];
  klt_conv_res_t conv_sent[$];
  klt_conv_res_t conv_wait[$];
  longint unsigned conv_due[$];
  int unsigned scan_stream_next;

  logic pending_input_valid;
  klt_binned_t pending_input;
  longint unsigned pending_sent_at;

  task automatic check(logic condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 30) $display("ERROR t=%0d: %s", now, what);
    end
  endtask

  function automatic klt_stats_t cleared_stats();
    klt_stats_t stats;
    stats = '0;
    stats.min_lat = MinReset;
    return stats;
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < Streams; s++) begin
        model_stats[c][s] = cleared_stats();
        for (int b = 0; b < Bins; b++) model_bins[c][s][b] = 0;
      end
      model_q[c] = PctQReset;
      model_interval[c] = '0;
      model_start[c] = '0;
      model_end[c] = '0;
    end
    model_copy   = 1'b0;
    model_active = PctQReset;
    accepted.delete();
    probes_pending.delete();
    probe_times.delete();
    scan_expect.delete();
    snap_expect.delete();
    conv_sent.delete();
    conv_wait.delete();
    conv_due.delete();
    scan_stream_next = 0;
    pending_input_valid = 1'b0;
    snap_in_header = 1'b1;
    snap_complete = 0;
    snap_stream = 0;
    snap_word = 0;
    snap_trailer = 0;
  endfunction

  function automatic logic [CountW-1:0] sat_inc(logic [CountW-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic void model_apply(klt_binned_t entry);
    logic c;
    c = model_copy;
    if (entry.bin_en) begin
      klt_stats_t stats;
      logic [StoredTimeW-1:0] latency;
      stats   = model_stats[c][entry.stream];
      latency = entry.latency[StoredTimeW-1:0];
      if (model_bins[c][entry.stream][entry.bin] != CountMax)
        model_bins[c][entry.stream][entry.bin]++;
      stats.count = sat_inc(stats.count);
      if (latency < stats.min_lat) stats.min_lat = latency;
      if (latency > stats.max_lat) stats.max_lat = latency;
      stats.sum_lat = stats.sum_lat + 96'(latency);
      stats.sum_log2 = stats.sum_log2 + 64'(entry.log2);
      model_stats[c][entry.stream] = stats;
    end
    if (entry.neg_en) begin
      model_stats[c][entry.neg_stream].neg_count =
          sat_inc(model_stats[c][entry.neg_stream].neg_count);
    end
  endfunction

  function automatic void model_swap(klt_binned_t token);
    interval_c done;
    logic old_copy;
    logic new_copy;
    old_copy = model_copy;
    new_copy = !model_copy;
    model_end[old_copy] = token.ts;
    done = new();
    for (int s = 0; s < Streams; s++) begin
      done.stats[s] = model_stats[old_copy][s];
      for (int b = 0; b < Bins; b++) done.bin_counts[s][b] = model_bins[old_copy][s][b];
      model_stats[old_copy][s] = cleared_stats();
      for (int b = 0; b < Bins; b++) model_bins[old_copy][s][b] = 0;
    end
    done.q = model_q[old_copy];
    done.interval = model_interval[old_copy];
    done.start_time = model_start[old_copy];
    done.end_time = model_end[old_copy];
    scan_expect.push_back(done);
    snap_expect.push_back(done);
    if (token.apply) model_active = pct_cfg.q;
    model_q[new_copy] = model_active;
    model_interval[new_copy] = token.interval;
    model_start[new_copy] = token.ts;
    model_copy = new_copy;
  endfunction

  // entries that leave no record are applied when the next record is due
  function automatic void model_flush_quiet();
    while (accepted.size() > 0 && !accepted[0].entry.token && !accepted[0].entry.bin_en) begin
      model_apply(accepted[0].entry);
      void'(accepted.pop_front());
    end
  endfunction

  function automatic logic [BinsPerWord-1:0][CountW-1:0] model_word(int unsigned stream,
                                                                    int unsigned word);
    logic [BinsPerWord-1:0][CountW-1:0] counts;
    for (int lane = 0; lane < BinsPerWord; lane++)
    counts[lane] = model_bins[model_copy][stream][word*BinsPerWord+lane];
    return counts;
  endfunction

  // percentile reference: lowest m with cum(m-1) < q N <= cum(m), ranks in 32.24
  function automatic klt_pct_res_t ref_pct(interval_c done, int unsigned stream, int p);
    klt_pct_res_t res;
    longint unsigned rank;
    longint unsigned cum;
    logic found;
    rank = longint'(done.stats[stream].count) * longint'(done.q[p]);
    res = '0;
    res.rank = klt_rank_t'(rank);
    cum = 0;
    found = 1'b0;
    for (int m = 0; m < Bins && !found; m++) begin
      longint unsigned next;
      next = cum + done.bin_counts[stream][m];
      if ((next << QFracW) >= rank) begin
        found = 1'b1;
        res.bin = klt_bin_t'(m);
        res.below = CountW'(cum);
        res.bin_count = done.bin_counts[stream][m];
      end
      cum = next;
    end
    if (!found) begin
      res.bin = '1;
      res.below = CountW'(cum);
      res.bin_count = '0;
    end
    res.marker = markers[stream][p];
    res.miss   = (int'(res.marker) - int'(res.bin) > 1) || (int'(res.bin) - int'(res.marker) > 1);
    return res;
  endfunction

  // input and drop monitor
  always @(posedge clk) begin
    now <= now + 1;
    if (!rst_n) begin
      pending_input_valid = 1'b0;
    end else begin
      if (pending_input_valid) begin
        if (cnt.drop) begin
          logic [StreamW-1:0] stream;
          stream = pending_input.bin_en ? pending_input.stream : pending_input.neg_stream;
          check(!pending_input.token, "token dropped");
          check(cnt.drop_stream == stream, "drop stream");
          drops++;
          drops_per_stream[stream]++;
        end else begin
          accepted.push_back('{pending_input, pending_sent_at});
        end
      end else begin
        check(!cnt.drop, "drop without input");
      end
      pending_input = in_entry;
      pending_input.bin_en = in_entry.bin_en && (in_entry.stream < Streams);
      pending_input.neg_en = in_entry.neg_en && (in_entry.neg_stream < Streams);
      pending_input_valid = in_valid
          && (pending_input.token || pending_input.bin_en || pending_input.neg_en);
      pending_sent_at = now;
      if (probe_valid && probe_ready) begin
        if (dut.op.upd) probes_with_update++;
        probes_pending.push_back(probe);
        probe_times.push_back(now);
        probes_taken++;
      end
      if (cnt.snap_truncated) truncations_seen++;
      misses_counted += cnt.marker_miss;
    end
  end

  // tracker snapshot stand-in: at every swap record it takes the finished copy's q from the
  // model and draws new markers, so an answer from before the swap would be caught
  localparam logic [NumPctFmt-1:0][QFracW-1:0] PctQReset = {24'hffbe77, 24'hfd70a4, 24'h800000};
  localparam int unsigned SnapCaptureDelay = 10;

  logic [NumPctFmt-1:0][QFracW-1:0] snap_q;
  int unsigned snap_swaps;
  int unsigned snap_scans;
  int unsigned snap_reads;
  int unsigned snap_waits;
  longint unsigned snap_swap_at;
  logic snap_pending;
  logic [StreamW-1:0] pct_stream;
  longint unsigned snap_due;

  function automatic void snapshot_capture();
    snap_swaps++;
    snap_swap_at = now;
    snap_q = scan_expect[scan_expect.size()-1].q;
    for (int s = 0; s < MaxStreams; s++)
    for (int p = 0; p < NumPctFmt; p++) markers[s][p] = BinW'(295 + $urandom_range(0, 50));
  endfunction

  always @(posedge clk) begin
    snap_rd_rvalid <= 1'b0;
    if (!rst_n) begin
      snap_pending = 1'b0;
      snap_swaps = 0;
      snap_scans = 0;
      snap_reads = 0;
      snap_q = PctQReset;
    end else begin
      if (snap_pending && now >= snap_due) begin
        snap_rd_rvalid <= 1'b1;
        snap_rd_data.q <= snap_q;
        snap_rd_data.marker <= markers[pct_stream];
        snap_pending = 1'b0;
      end
      if (snap_rd_valid) begin
        longint unsigned ready_at;
        snap_reads++;
        check(!snap_pending, "snapshot read while one is unanswered");
        check(32'(snap_rd_stream) < Streams, "snapshot read of an unconfigured stream");
        if (snap_rd_stream == '0) begin
          snap_scans++;
          check(snap_scans == snap_swaps, $sformatf(
                "snapshot read of scan %0d after %0d swap records", snap_scans, snap_swaps));
        end
        ready_at = snap_swap_at + SnapCaptureDelay;
        if (now + 1 < ready_at) snap_waits++;
        snap_pending = 1'b1;
        pct_stream = snap_rd_stream;
        snap_due = ((now + 1 > ready_at) ? now + 1 : ready_at) + $urandom_range(0, 2);
      end
    end
  end

  // tracker stand-in: every record checked against the model in order
  always @(posedge clk) begin
    if (rst_n && hupd_valid) begin
      model_flush_quiet();
      case (hupd.kind)
        HupdUpdate: begin
          accepted_t head;
          updates_seen++;
          if (accepted.size() == 0 || accepted[0].entry.token) begin
            check(1'b0, "update record without a queued update");
          end else begin
            head = accepted.pop_front();
            model_apply(head.entry);
            check(
                hupd.stream == head.entry.stream && hupd.bin == head.entry.bin
                  && hupd.interval == head.entry.interval && hupd.key == head.entry.key
                  && hupd.ts == head.entry.ts && hupd.msg_idx == head.entry.msg_idx,
                "update record fields");
            check(hupd.count == model_stats[model_copy][head.entry.stream].count, $sformatf(
                  "update count %0d, expected %0d",
                  hupd.count,
                  model_stats[model_copy][head.entry.stream].count
                  ));
            check(hupd.word_counts == model_word(head.entry.stream, head.entry.bin / BinsPerWord),
                  $sformatf("update word stream %0d bin %0d", head.entry.stream, head.entry.bin));
            if (latency_fixed) begin
              if (update_latency < 0) update_latency = int'(now - head.sent_at);
              check(int'(now - head.sent_at) == update_latency, $sformatf(
                    "update delayed: %0d cycles", now - head.sent_at));
            end
          end
        end
        HupdSwap: begin
          accepted_t head;
          swaps_seen++;
          if (accepted.size() == 0 || !accepted[0].entry.token) begin
            check(1'b0, "swap record without a queued token");
          end else begin
            head = accepted.pop_front();
            check(hupd.interval == head.entry.interval && hupd.apply == head.entry.apply,
                  "swap record fields");
            model_swap(head.entry);
            snapshot_capture();
          end
        end
        HupdProbe: begin
          klt_probe_t request;
          probe_records++;
          if (probes_pending.size() == 0) begin
            check(1'b0, "probe record without a probe");
          end else begin
            request = probes_pending.pop_front();
            check(now - probe_times.pop_front() >= 4, "probe answer before four cycles");
            check(
                hupd.stream == request.stream && hupd.word == request.word
                  && hupd.probe_tag == request.tag,
                "probe record fields");
            check(hupd.word_counts == model_word(request.stream, request.word), $sformatf(
                  "probe counts stream %0d word %0d", request.stream, request.word));
          end
        end
        default: check(1'b0, "unknown record kind");
      endcase
    end
  end

  // issue history for the forwarding cover counts: same-word update pairs by distance, with a
  // token, a token held for the scan or a forced live slot between them
  localparam int unsigned CoverDepth = 4;

  typedef struct {
    logic upd;
    logic [StreamW-1:0] stream;
    logic [WordIdxW-1:0] word;
    logic swap;
    logic token_held;
    logic live_held;
  } issue_slot_t;

  issue_slot_t issued[CoverDepth];
  int unsigned cover_across_token[CoverDepth+1];
  int unsigned cover_across_wait[CoverDepth+1];
  int unsigned cover_across_live[CoverDepth+1];
  int unsigned cover_same_side[CoverDepth+1];

  always @(posedge clk) begin
    if (!rst_n || !dut.init_done_q) begin
      foreach (issued[n]) issued[n] = '{default: '0};
    end else begin
      issue_slot_t slot;
      slot.upd = dut.op.upd;
      slot.stream = dut.op.stream;
      slot.word = dut.op.word;
      slot.swap = dut.op.swap;
      slot.token_held = dut.head_valid && dut.head.token && !dut.issue_swap;
      slot.live_held = dut.live_force && dut.head_valid && !dut.head.token;
      if (slot.upd) begin
        logic token_between;
        logic wait_between;
        logic live_between;
        token_between = 1'b0;
        wait_between  = 1'b0;
        live_between  = 1'b0;
        for (int unsigned distance = 1; distance <= CoverDepth; distance++) begin
          issue_slot_t earlier;
          earlier = issued[distance-1];
          if (earlier.upd && earlier.stream == slot.stream && earlier.word == slot.word) begin
            if (token_between) cover_across_token[distance]++;
            if (token_between && wait_between) cover_across_wait[distance]++;
            if (live_between) cover_across_live[distance]++;
            if (!token_between) cover_same_side[distance]++;
          end
          token_between = token_between || earlier.swap;
          wait_between  = wait_between || earlier.token_held;
          live_between  = live_between || earlier.live_held;
        end
      end
      for (int unsigned n = CoverDepth - 1; n > 0; n--) issued[n] = issued[n-1];
      issued[0] = slot;
    end
  end

  // scan results against the reference, conversion stand-in answers later
  always @(posedge clk) begin
    // miss flags are expected when a result is first presented, so a result lost to a reset
    // before its handshake is still expected, as its increment has been given
    if (!rst_n) begin
      scan_waiting = 1'b0;
    end else begin
      if (scan_valid && !scan_waiting && scan_expect.size() > 0) begin
        for (int p = 0; p < NumPctFmt; p++) begin
          klt_pct_res_t expected;
          expected = ref_pct(scan_expect[0], scan_stream_next, p);
          if (expected.miss) misses_expected++;
        end
      end
      scan_waiting = scan_valid && !scan_ready;
    end

    if (rst_n && scan_valid && scan_ready) begin
      interval_c done;
      klt_conv_res_t result;
      scans_seen++;
      if (scan_expect.size() == 0) begin
        check(1'b0, "scan result without a swap");
      end else begin
        done = scan_expect[0];
        check(scan.stream == StreamW'(scan_stream_next), $sformatf(
              "scan stream %0d, expected %0d", scan.stream, scan_stream_next));
        check(scan.interval == done.interval, "scan interval");
        check(scan.stats == done.stats[scan_stream_next], $sformatf(
              "scan stats stream %0d interval %0d", scan_stream_next, done.interval));
        for (int p = 0; p < NumPctFmt; p++) begin
          klt_pct_res_t expected;
          expected = ref_pct(done, scan_stream_next, p);
          check(scan.pct[p] == expected, $sformatf(
                "scan pct %0d stream %0d: bin %0d rank %h below %0d count %0d miss %0d, expected bin %0d rank %h below %0d count %0d miss %0d",
                p,
                scan_stream_next,
                scan.pct[p].bin,
                scan.pct[p].rank,
                scan.pct[p].below,
                scan.pct[p].bin_count,
                scan.pct[p].miss,
                expected.bin,
                expected.rank,
                expected.below,
                expected.bin_count,
                expected.miss
                ));
          if (scan.pct[p].miss) misses_seen++;
        end
        scan_stream_next++;
        if (scan_stream_next == Streams) begin
          scan_stream_next = 0;
          void'(scan_expect.pop_front());
        end
      end
      result.scan = scan;
      result.gmean = {$urandom, $urandom};
      result.pct_value[0] = {$urandom, $urandom};
      result.pct_value[1] = {$urandom, $urandom};
      result.pct_value[2] = {$urandom, $urandom};
      conv_wait.push_back(result);
      conv_due.push_back(now + $urandom_range(20, 60));
    end
  end

  always @(posedge clk) begin
    conv_valid <= 1'b0;
    if (rst_n && conv_wait.size() > 0 && now >= conv_due[0]) begin
      conv_valid <= 1'b1;
      conv <= conv_wait[0];
      conv_sent.push_back(conv_wait.pop_front());
      void'(conv_due.pop_front());
    end
  end

  // snapshot consumer

  function automatic logic [63:0] value_slot(klt_conv_val_t value);
    logic [63:0] slot;
    slot = '0;
    slot[ValueW-1:0] = value.value;
    slot[48] = value.underflow;
    slot[49] = value.overflow;
    slot[50] = value.empty;
    return slot;
  endfunction

  function automatic logic [255:0] trailer_data(klt_conv_res_t result, int unsigned beat);
    logic [255:0] data;
    data = '0;
    case (beat)
      0: begin
        data[31:0] = result.scan.stats.count;
        data[63:32] = result.scan.stats.neg_count;
        data[119:64] = result.scan.stats.min_lat;
        data[183:128] = result.scan.stats.max_lat;
        data[255:192] = result.scan.stats.sum_log2;
      end
      1: begin
        data[95:0] = result.scan.stats.sum_lat;
        data[127:96] = result.scan.interval;
        data[133:128] = result.scan.stream;
        data[255:192] = value_slot(result.gmean);
      end
      default: begin
        int p;
        p = beat - 2;
        data[55:0] = result.scan.pct[p].rank;
        data[95:64] = result.scan.pct[p].below;
        data[127:96] = result.scan.pct[p].bin_count;
        data[137:128] = result.scan.pct[p].bin;
        data[153:144] = result.scan.pct[p].marker;
        data[160] = result.scan.pct[p].miss;
        data[255:192] = value_slot(result.pct_value[p]);
      end
    endcase
    return data;
  endfunction

  always @(posedge clk) begin
    if (rst_n && snap_valid && snap_ready) begin
      interval_c done;
      if (snap_expect.size() == 0) begin
        check(1'b0, "snapshot beat without a swap");
      end else begin
        // a truncated end beat still queued is dropped with the next snapshot
        if (snap.kind == SnapEnd && snap.data[40] && snap_expect.size() > 1
            && snap.data[31:0] != snap_expect[0].interval
            && snap.data[31:0] == snap_expect[1].interval) begin
          void'(snap_expect.pop_front());
          ends_dropped++;
        end
        done = snap_expect[0];
        case (snap.kind)
          SnapHeader: begin
            check(snap_in_header, "header in the middle of a snapshot");
            check(
                snap.data[31:0] == done.interval && snap.data[39:32] == 8'(Streams)
                  && snap.data[47:40] == 8'd1 && snap.data[143:64] == done.start_time
                  && snap.data[223:144] == done.end_time && snap.data[255:224] == 32'h4b4c_5448
                  && snap.data[63:48] == '0 && !snap.last,
                "header beat");
            snap_in_header = 1'b0;
            snap_stream = 0;
            snap_word = 0;
            snap_trailer = 0;
            snap_complete = 0;
          end
          SnapBins: begin
            logic [255:0] expected;
            for (int lane = 0; lane < BinsPerWord; lane++)
            expected[32*lane+:32] = done.bin_counts[snap_stream][snap_word*BinsPerWord+lane];
            check(
                !snap_in_header && snap.stream == StreamW'(snap_stream)
                  && snap.word == WordIdxW'(snap_word) && snap_trailer == 0,
                $sformatf(
                "bin_counts beat order: stream %0d word %0d, expected %0d %0d",
                snap.stream,
                snap.word,
                snap_stream,
                snap_word
                ));
            check(snap.data == expected, $sformatf(
                  "bin_counts beat data stream %0d word %0d", snap_stream, snap_word));
            snap_word++;
          end
          SnapTrailer: begin
            klt_conv_res_t result;
            check(
                snap_word == WordsPerStream && snap.word == WordIdxW'(snap_trailer)
                  && snap.stream == StreamW'(snap_stream),
                "trailer beat order");
            while (conv_sent.size() > 0 && (conv_sent[0].scan.interval != done.interval
                   || conv_sent[0].scan.stream != StreamW'(snap_stream)))
            void'(conv_sent.pop_front());
            if (conv_sent.size() == 0) begin
              check(1'b0, "trailer without a conversion result");
            end else begin
              result = conv_sent[0];
              check(snap.data == trailer_data(result, snap_trailer), $sformatf(
                    "trailer beat %0d stream %0d", snap_trailer, snap_stream));
            end
            snap_trailer++;
            if (snap_trailer == TrailerBeats) begin
              void'(conv_sent.pop_front());
              snap_complete++;
              snap_stream++;
              snap_word = 0;
              snap_trailer = 0;
            end
          end
          SnapEnd: begin
            logic truncated;
            truncated = snap.data[40];
            check(
                snap.last && snap.data[31:0] == done.interval && snap.data[255:224] == 32'h4b4c_5445
                  && snap.data[223:41] == '0,
                "end beat");
            check(snap.data[39:32] == 8'(snap_complete), $sformatf(
                  "end beat streams %0d, received %0d", snap.data[39:32], snap_complete));
            if (truncated) begin
              truncated_ends++;
              check(truncations_seen > 0, "truncated end without a timeout");
            end else begin
              check(snap_complete == Streams && !snap_in_header, "end beat before the last stream");
            end
            snapshots_seen++;
            snap_in_header = 1'b1;
            snap_complete = 0;
            snap_stream = 0;
            snap_word = 0;
            snap_trailer = 0;
            void'(snap_expect.pop_front());
          end
          default: ;
        endcase
      end
    end
  end

  // export ready patterns
  always @(posedge clk) begin
    case (snap_mode)
      "stall": snap_ready <= 1'b0;
      "slow": snap_ready <= ($urandom_range(0, 3) == 0);
      "random": snap_ready <= $urandom_range(0, 1);
      "trickle": snap_ready <= ($urandom_range(0, 63) == 0);
      default: snap_ready <= 1'b1;
    endcase
    scan_ready <= ($urandom_range(0, 3) != 0);
  end

  // live stats, checked when the pipeline is quiet
  klt_stats_t live_expect;
  logic live_check;
  longint unsigned live_asked;

  always @(posedge clk) begin
    if (rst_n && live_rsp_valid) begin
      live_seen++;
      if (live_check) begin
        check(live_rsp == live_expect, "live stats");
        check($time - live_asked == 7 * 2, $sformatf(
              "live response after %0d cycles", ($time - live_asked) / 2));
      end
    end
  end

  // stimulus
  function automatic klt_binned_t make_update(int unsigned stream, int unsigned bin);
    klt_binned_t entry;
    entry = '0;
    entry.bin_en = 1'b1;
    entry.stream = StreamW'(stream);
    entry.bin = klt_bin_t'(bin);
    entry.log2 = klt_log2_t'($urandom_range(0, 30 << 18));
    entry.latency = klt_lat_t'({$urandom, $urandom} & 64'h00ff_ffff_ffff_ffff);
    entry.interval = model_interval[model_copy];
    entry.key = $urandom;
    entry.ts = {$urandom, $urandom, $urandom};
    entry.msg_idx = $urandom;
    if ($urandom_range(0, 15) == 0) begin
      entry.neg_en = 1'b1;
      entry.neg_stream = StreamW'($urandom_range(0, Streams - 1));
    end
    return entry;
  endfunction

  function automatic klt_binned_t make_random();
    klt_binned_t entry;
    int unsigned stream;
    stream = $urandom_range(0, Streams - 1);
    case ($urandom_range(
        0, 9
    ))
      0: entry = make_update(stream, $urandom_range(0, Bins - 1));
      1: begin
        entry = make_update(stream, 0);
        entry.bin_en = 1'b0;
        entry.neg_en = 1'b1;
        entry.neg_stream = StreamW'(stream);
      end
      default: entry = make_update(stream, 300 + $urandom_range(0, 40));
    endcase
    return entry;
  endfunction

  logic [IntervalW-1:0] next_interval;
  klt_time_t next_boundary;

  function automatic klt_binned_t make_token(logic apply);
    klt_binned_t entry;
    entry = '0;
    entry.token = 1'b1;
    entry.apply = apply;
    next_interval++;
    next_boundary = next_boundary + {$urandom, 16'h0};
    entry.interval = next_interval;
    entry.ts = next_boundary;
    return entry;
  endfunction

  // one entry per cycle from the stimulus tasks
  klt_binned_t drive_queue[$];

  always @(posedge clk) begin
    if (drive_queue.size() > 0) begin
      in_valid <= 1'b1;
      in_entry <= drive_queue.pop_front();
    end else begin
      in_valid <= 1'b0;
    end
  end

  task automatic send(klt_binned_t entry);
    drive_queue.push_back(entry);
    @(posedge clk);
  endtask

  task automatic idle(int unsigned cycles);
    for (int unsigned n = 0; n < cycles; n++) @(posedge clk);
  endtask

  task automatic send_random(int unsigned count, int unsigned load_percent);
    for (int unsigned n = 0; n < count; n++) begin
      if ($urandom_range(1, 100) <= load_percent) send(make_random());
      else idle(1);
    end
  endtask

  int unsigned tokens_sent;

  task automatic wait_swapped();
    while (swaps_seen < tokens_sent) @(posedge clk);
  endtask

  task automatic wait_scan_done();
    int unsigned guard;
    wait_swapped();
    for (int unsigned n = 0; n < 4; n++) @(posedge clk);
    guard = 0;
    while ((scan_expect.size() > 0 || snap_expect.size() > 0 || dut.scan_busy) && guard < 400000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 400000, "scan or snapshot never finished");
  endtask

  task automatic swap(logic apply);
    send(make_token(apply));
    tokens_sent++;
  endtask

  task automatic set_q(int unsigned q0, int unsigned q1, int unsigned q2);
    pct_cfg.q[0] <= QFracW'(q0);
    pct_cfg.q[1] <= QFracW'(q1);
    pct_cfg.q[2] <= QFracW'(q2);
    @(posedge clk);
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n <= 1'b0;
    for (int unsigned n = 0; n < cycles; n++) @(posedge clk);
    model_reset();
    next_interval = 0;
    next_boundary = '0;
    tokens_sent = 0;
    swaps_seen = 0;
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic check_live(int unsigned stream);
    idle(12);
    model_flush_quiet();
    live_expect = model_stats[model_copy][stream];
    live_check  = 1'b1;
    live_req_valid  <= 1'b1;
    live_req_stream <= StreamW'(stream);
    @(posedge clk);
    live_asked = $time;
    live_req_valid <= 1'b0;
    idle(8);
    live_check = 1'b0;
  endtask

  // a live read of stream 0 while the other streams update every cycle, so it must hold a slot
  task automatic test_live_busy();
    klt_binned_t entry;
    int unsigned waited;
    idle(12);
    model_flush_quiet();
    fork
      begin
        for (int unsigned n = 0; n < 120; n++) begin
          entry = make_update(1 + n % (Streams - 1), $urandom_range(0, Bins - 1));
          entry.neg_en = 1'b0;
          send(entry);
        end
      end
      begin
        idle(30);
        live_req_valid  <= 1'b1;
        live_req_stream <= '0;
        @(posedge clk);
        live_req_valid <= 1'b0;
        waited = 0;
        while (!live_rsp_valid && waited < 100) begin
          @(posedge clk);
          waited++;
        end
        check(live_rsp_valid && waited <= 30, $sformatf(
              "live response under load after %0d cycles", waited));
        check(live_rsp == model_stats[model_copy][0], "live stats under load");
      end
    join
    idle(12);
  endtask

  // back-to-back updates of one word at every distance, same and other lanes
  task automatic test_forwarding();
    for (int unsigned distance = 1; distance <= 5; distance++) begin
      for (int unsigned variant = 0; variant < 4; variant++) begin
        int unsigned stream;
        int unsigned bin;
        stream = $urandom_range(0, Streams - 1);
        bin = $urandom_range(0, Bins - 1);
        send(make_update(stream, bin));
        for (int unsigned gap = 1; gap < distance; gap++) begin
          case (variant)
            0: send(make_update(stream, bin ^ 8));
            1: send(make_update((stream + 1) % Streams, bin));
            2: send(make_update(stream, bin ^ 16));
            default: idle(1);
          endcase
        end
        send(make_update(stream, (variant == 3) ? (bin ^ 1) : bin));
        send(make_update(stream, bin));
      end
    end
    for (int unsigned n = 0; n < 200; n++) send(make_update(0, 5 + $urandom_range(0, 2)));
    for (int unsigned n = 0; n < 200; n++) begin
      send(make_update($urandom_range(0, Streams - 1), 40 + $urandom_range(0, 17)));
    end
  endtask

  // a swap with same-bin updates on both sides
  task automatic test_swap_in_flight();
    for (int unsigned n = 0; n < 20; n++) send(make_update(1 % Streams, 321));
    swap(1'b0);
    for (int unsigned n = 0; n < 20; n++) send(make_update(1 % Streams, 321));
    idle(4);
    for (int unsigned n = 0; n < 7; n++) send(make_update(1 % Streams, 321));
    swap(1'b0);
    send(make_update(1 % Streams, 321));
    wait_scan_done();
  endtask

  // samples in bin_counts 310, 310, 300, 300 at p50
  task automatic test_dr16();
    int unsigned stream;
    logic [IntervalW-1:0] interval;
    stream = 2 % Streams;
    wait_swapped();
    set_q(24'h80_0000, 24'hf5_c28f, 24'h00_0001);
    swap(1'b1);
    interval = next_interval;
    send(make_update(stream, 310));
    send(make_update(stream, 310));
    send(make_update(stream, 300));
    send(make_update(stream, 300));
    idle(10);
    swap(1'b0);
    do
      @(posedge clk);
    while (!(scan_valid && scan_ready && scan.stream == StreamW'(stream) &&
             scan.interval == interval));
    check(
        scan.pct[0].bin == 300 && scan.pct[0].below == 0 && scan.pct[0].bin_count == 2
          && scan.pct[0].rank == {32'd2, 24'd0},
        "p50 of 310, 310, 300, 300");
    wait_scan_done();
  endtask

  // queue overflow while a token waits for a busy scan
  task automatic test_overflow();
    int unsigned drops_before;
    int unsigned sent;
    snap_mode = "stall";
    snap_timeout <= 32'd200000;
    send_random(100, 100);
    swap(1'b0);
    idle(40);
    drops_before = drops;
    swap(1'b0);
    sent = 0;
    for (int unsigned n = 0; n < 100; n++) begin
      send(make_update($urandom_range(0, Streams - 1), $urandom_range(0, Bins - 1)));
      sent++;
    end
    idle(2);
    check(drops - drops_before == sent - (QueueDepth - 2), $sformatf(
          "overflow drops %0d, expected %0d", drops - drops_before, sent - (QueueDepth - 2)));
    snap_mode = "fast";
    wait_scan_done();
    idle(200);
  endtask

  // preloads one stream's statistics in the current copy, with no carry pending
  task automatic poke_stats(int unsigned stream, klt_stats_t stats);
    klt_hist_pkg::klt_hist_stats_word_t word;
    word = '0;
    word.count = stats.count;
    word.min_lat = stats.min_lat;
    word.max_lat = stats.max_lat;
    word.lat = stats.sum_lat;
    word.log = stats.sum_log2;
    if (model_copy) begin
      dut.u_stats.g_copy[1].u_main_ram.g_flops.mem_q[stream] = word;
      dut.u_stats.g_copy[1].u_neg_ram.g_flops.mem_q[stream]  = stats.neg_count;
    end else begin
      dut.u_stats.g_copy[0].u_main_ram.g_flops.mem_q[stream] = word;
      dut.u_stats.g_copy[0].u_neg_ram.g_flops.mem_q[stream]  = stats.neg_count;
    end
    model_stats[model_copy][stream] = stats;
  endtask

  // bin and count saturation through preloaded state
  task automatic test_saturation();
    int unsigned stream;
    int unsigned bin;
    int unsigned index;
    klt_stats_t  stats;
    stream = 3 % Streams;
    bin = 517;
    idle(10);
    index = stream * (WordsPerStream / 2) + bin / (2 * BinsPerWord);
    if (((bin / BinsPerWord) % 2) == 0) begin
      if (model_copy)
        dut.g_copy[1].g_bank[0].u_ram.g_flops.mem_q[index][(bin%8)*32+:32] = 32'hffff_fffd;
      else dut.g_copy[0].g_bank[0].u_ram.g_flops.mem_q[index][(bin%8)*32+:32] = 32'hffff_fffd;
    end else begin
      if (model_copy)
        dut.g_copy[1].g_bank[1].u_ram.g_flops.mem_q[index][(bin%8)*32+:32] = 32'hffff_fffd;
      else dut.g_copy[0].g_bank[1].u_ram.g_flops.mem_q[index][(bin%8)*32+:32] = 32'hffff_fffd;
    end
    model_bins[model_copy][stream][bin] = 32'hffff_fffd;
    model_flush_quiet();
    stats = model_stats[model_copy][stream];
    stats.count = 32'hffff_fffe;
    poke_stats(stream, stats);
    for (int unsigned n = 0; n < 6; n++) send(make_update(stream, bin));
    send(make_update(stream, bin + 1));
    check_live(stream);

    // sums one step from carrying into their upper slices, then back-to-back updates
    for (int unsigned round = 0; round < 6; round++) begin
      idle(12);
      model_flush_quiet();
      stats = model_stats[model_copy][stream];
      stats.sum_lat[63:0] = {32'hffff_ffff, 32'hffff_fff0};
      stats.sum_log2[31:0] = 32'hffff_fff0;
      poke_stats(stream, stats);
      for (int unsigned n = 0; n < 2 + round; n++) send(make_update(stream, 400 + n));
    end
    check_live(stream);
    swap(1'b0);
    wait_scan_done();
  endtask

  // full load with probes always offered: no update may be delayed
  task automatic test_probes_full_load(int unsigned count);
    update_latency = -1;
    latency_fixed  = 1'b1;
    fork
      begin
        for (int unsigned n = 0; n < count; n++) begin
          klt_binned_t entry;
          entry = make_update($urandom_range(0, Streams - 1), 280 + $urandom_range(0, 80));
          if ($urandom_range(0, 9) == 0) begin
            entry.bin_en = 1'b0;
            entry.neg_en = 1'b1;
          end
          if ($urandom_range(0, 4) == 0) idle(1);
          else send(entry);
          if (n == count / 2) swap(1'b0);
        end
      end
      begin
        for (int unsigned n = 0; n < count; n++) begin
          probe_valid <= 1'b1;
          probe.stream <= StreamW'($urandom_range(0, Streams - 1));
          probe.word <= WordIdxW'($urandom_range(34, 46));
          probe.tag <= PctIdxW'($urandom_range(0, 2));
          begin
            logic taken;
            do begin
              @(negedge clk);
              taken = probe_ready;
              @(posedge clk);
            end while (!taken);
          end
        end
        probe_valid <= 1'b0;
      end
    join
    idle(10);
    latency_fixed = 1'b0;
    check(probes_with_update > 0, "no probe taken beside a bin update");
    wait_scan_done();
  endtask

  // export stalls and the timeout
  task automatic test_export();
    snap_mode = "random";
    snap_timeout <= 32'd100000;
    send_random(300, 70);
    swap(1'b1);
    send_random(300, 70);
    wait_scan_done();
    snap_mode = "slow";
    swap(1'b0);
    send_random(300, 70);
    wait_scan_done();
    snap_mode = "stall";
    snap_timeout <= 32'd300;
    send_random(200, 70);
    swap(1'b0);
    send_random(600, 50);
    snap_mode = "fast";
    wait_scan_done();
    check(truncated_ends > 0, "no truncated snapshot");
    snap_timeout <= 32'd0;
    snap_mode = "slow";
    send_random(100, 70);
    swap(1'b0);
    send_random(400, 50);
    snap_mode = "fast";
    wait_scan_done();
    snap_timeout <= 32'd100000;
    send_random(200, 70);
    swap(1'b0);
    wait_scan_done();
  endtask

  task automatic wait_scan_pass();
    int unsigned guard;
    wait_swapped();
    guard = 0;
    while (!dut.scan_busy && guard < 100) begin
      @(posedge clk);
      guard++;
    end
    while (dut.scan_busy && guard < 400000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 400000, "scan never finished");
  endtask

  // an export much slower than the scan, so header, trailer and end beats wait for room
  task automatic test_snap_hold();
    snap_timeout <= 32'd1000000;
    snap_mode = "trickle";
    send_random(200, 70);
    swap(1'b0);
    wait_scan_pass();
    check(snap_expect.size() > 0, "snapshot drained before the next token");
    swap(1'b0);
    send_random(200, 50);
    wait_scan_done();
    check(truncations_seen == 0, "snapshot truncated with a long timeout");
    snap_mode = "fast";
    snap_timeout <= 32'd100000;
    idle(2);
  endtask

  // a truncated snapshot whose end beat still waits when the next one times out
  task automatic test_end_dropped();
    int unsigned truncations_before;
    int unsigned dropped_before;
    int unsigned ends_before;
    truncations_before = truncations_seen;
    dropped_before = ends_dropped;
    ends_before = truncated_ends;
    snap_timeout <= 32'd300;
    snap_mode = "stall";
    send_random(100, 70);
    swap(1'b0);
    wait_scan_pass();
    send_random(100, 70);
    swap(1'b0);
    wait_scan_pass();
    snap_mode = "fast";
    wait_scan_done();
    check(truncations_seen - truncations_before == 2, $sformatf(
          "truncations %0d, expected 2", truncations_seen - truncations_before));
    check(ends_dropped - dropped_before == 1, "first end beat not dropped");
    check(truncated_ends - ends_before == 1, "second end beat missing");
    snap_timeout <= 32'd100000;
    idle(2);
  endtask

  // negative count saturation through preloaded state
  task automatic test_neg_saturation();
    int unsigned stream;
    klt_binned_t entry;
    klt_stats_t  stats;
    stream = 2 % Streams;
    idle(12);
    model_flush_quiet();
    stats = model_stats[model_copy][stream];
    stats.neg_count = 32'hffff_fffd;
    poke_stats(stream, stats);
    for (int unsigned n = 0; n < 5; n++) begin
      entry = make_update(stream, 0);
      entry.bin_en = 1'b0;
      entry.neg_en = 1'b1;
      entry.neg_stream = StreamW'(stream);
      send(entry);
    end
    check_live(stream);
    check(model_stats[model_copy][stream].neg_count == '1, "model neg_count not saturated");
    swap(1'b0);
    wait_scan_done();
  endtask

  // random traffic with reset in the middle, then an entry in the first cycle
  task automatic test_reset();
    send_random(300, 80);
    swap(1'b0);
    send_random(150, 80);
    do_reset(3);
    send(make_update(0, 100));
    send_random(50, 80);
    wait_init();
    pct_cfg.q[0] <= 24'h40_0000;
    repeat (2) @(posedge clk);
    model_q[model_copy] = pct_cfg.q;
    model_active = pct_cfg.q;
    send_random(300, 80);
    swap(1'b0);
    send_random(200, 80);
    swap(1'b0);
    wait_scan_done();
  endtask

  // a reset of one clock edge while the statistics pipeline is full, then one update per stream
  task automatic test_reset_pulse();
    klt_binned_t entry;
    for (int unsigned n = 0; n < 40; n++) begin
      entry = make_update(n % Streams, 300 + n);
      entry.latency[StoredTimeW-1:32] = '1;
      entry.neg_en = 1'b1;
      entry.neg_stream = StreamW'((n + 1) % Streams);
      drive_queue.push_back(entry);
    end
    idle(20);
    drive_queue.delete();
    do_reset(1);
    wait_init();
    for (int unsigned s = 0; s < Streams; s++) begin
      entry = make_update(s, 100 + s);
      entry.latency = klt_lat_t'(64'h0000_0123_0000_0000 + s);
      entry.log2 = klt_log2_t'(s + 1);
      entry.neg_en = 1'b0;
      send(entry);
    end
    for (int unsigned s = 0; s < Streams; s++) check_live(s);
  endtask

  // one word of a stream every distance entries, the others on another stream or word, and
  // negative counts on the same stream
  function automatic klt_binned_t pattern_entry(int unsigned stream, int unsigned bin,
                                                int unsigned distance, int unsigned variant,
                                                int unsigned index);
    klt_binned_t entry;
    if (index % distance == 0) begin
      entry = make_update(stream, ((index / distance) % 2 == 0) ? bin : (bin ^ 1));
    end else begin
      case (variant % 3)
        0: entry = make_update((stream + 1) % Streams, bin);
        1: entry = make_update(stream, bin ^ 8);
        default: entry = make_update(stream, bin ^ 16);
      endcase
    end
    entry.neg_en = ($urandom_range(0, 3) == 0);
    entry.neg_stream = StreamW'(stream);
    return entry;
  endfunction

  task automatic send_pattern(int unsigned stream, int unsigned bin, int unsigned distance,
                              int unsigned variant, int unsigned count);
    for (int unsigned n = 0; n < count; n++) send(pattern_entry(stream, bin, distance, variant, n));
  endtask

  // a pattern sent until the last stream's trailer starts, and lead entries more
  task automatic pattern_until_scan_end(int unsigned stream, int unsigned bin,
                                        int unsigned distance, int unsigned variant,
                                        int unsigned lead);
    int unsigned n;
    n = 0;
    while (!(dut.scan_busy && dut.u_scan.state_q.name() == "ScanTrailer"
             && dut.u_scan.stream_q == StreamW'(Streams - 1)) && n < 100000) begin
      send(pattern_entry(stream, bin, distance, variant, n));
      n++;
    end
    check(n < 100000, "scan never reached its last trailer");
    for (int unsigned extra = 0; extra < lead; extra++) begin
      send(pattern_entry(stream, bin, distance, variant, n + extra));
    end
  endtask

  // same-word updates on both sides of a token, first with the scan idle, then with the token
  // held for the scan
  task automatic test_swap_forward();
    for (int unsigned ahead = 1; ahead <= CoverDepth; ahead++) begin
      for (int unsigned behind = 1; behind <= CoverDepth; behind++) begin
        for (int unsigned gap = 0; gap < 4; gap++) begin
          int unsigned stream;
          int unsigned bin;
          stream = $urandom_range(0, Streams - 1);
          bin = $urandom_range(0, Bins - 1);
          wait_scan_done();
          send_pattern(stream, bin, ahead, ahead + behind + gap, ahead + 1);
          idle(gap % 2);
          swap(1'b0);
          idle(gap / 2);
          send_pattern(stream, bin, behind, ahead + behind + gap + 1, behind + 1);
        end
      end
    end

    for (int unsigned round = 0; round < 32; round++) begin
      int unsigned stream;
      int unsigned bin;
      int unsigned distance;
      stream = $urandom_range(0, Streams - 1);
      bin = $urandom_range(0, Bins - 1);
      distance = 1 + round % CoverDepth;
      wait_scan_done();
      swap(1'b0);
      wait_swapped();
      pattern_until_scan_end(stream, bin, distance, round, round / CoverDepth);
      swap(1'b0);
      send_pattern(stream, bin, distance, round + 1, 12);
    end
    wait_scan_done();

    for (int unsigned distance = 2; distance <= CoverDepth; distance++) begin
      check(cover_across_token[distance] > 0, $sformatf(
            "no same-word pair across a token at distance %0d", distance));
    end
    check(cover_across_wait[3] + cover_across_wait[4] > 0,
          "no same-word pair across a token held for the scan");
  endtask

  // same-word updates with the queue head held between them: a live read that has waited its
  // limit, a token held for the scan, and the end of the init sweep
  task automatic test_forward_hold();
    klt_binned_t entry;

    for (int unsigned distance = 1; distance <= CoverDepth; distance++) begin
      for (int unsigned phase = 0; phase < 2 * CoverDepth; phase++) begin
        int unsigned stream;
        int unsigned bin;
        int unsigned live_stream;
        int unsigned waited;
        stream = $urandom_range(0, Streams - 1);
        bin = $urandom_range(0, Bins - 1);
        live_stream = (stream + 2) % Streams;
        idle(12);
        model_flush_quiet();
        fork
          send_pattern(stream, bin, distance, phase, 48);
          begin
            idle(4 + phase);
            live_req_valid  <= 1'b1;
            live_req_stream <= StreamW'(live_stream);
            @(posedge clk);
            live_req_valid <= 1'b0;
            waited = 0;
            while (!live_rsp_valid && waited < 100) begin
              @(posedge clk);
              waited++;
            end
            check(live_rsp_valid && waited <= 30, $sformatf(
                  "live response under load after %0d cycles", waited));
            check(live_rsp == model_stats[model_copy][live_stream], "live stats under load");
          end
          begin
            for (int unsigned n = 0; n < 40; n++) begin
              logic taken;
              probe_valid <= 1'b1;
              probe.stream <= StreamW'(stream);
              probe.word <= WordIdxW'(((n % 2) == 0) ? (bin / BinsPerWord) : ((bin ^ 8) / BinsPerWord));
              probe.tag <= PctIdxW'(n % 3);
              do begin
                @(negedge clk);
                taken = probe_ready;
                @(posedge clk);
              end while (!taken);
            end
            probe_valid <= 1'b0;
          end
        join
      end
    end
    for (int unsigned distance = 2; distance <= CoverDepth; distance++) begin
      check(cover_across_live[distance] > 0, $sformatf(
            "no same-word pair across a forced live slot at distance %0d", distance));
    end
    swap(1'b0);
    wait_scan_done();

    for (int unsigned distance = 1; distance <= CoverDepth; distance++) begin
      int unsigned stream;
      int unsigned bin;
      stream = $urandom_range(0, Streams - 1);
      bin = $urandom_range(0, Bins - 1);
      swap(1'b0);
      wait_swapped();
      pattern_until_scan_end(stream, bin, distance, distance, distance);
      swap(1'b0);
      send_pattern(stream, bin, distance, distance + 1, 12);
      wait_scan_done();
    end

    for (int unsigned distance = 1; distance <= CoverDepth; distance++) begin
      int unsigned stream;
      int unsigned bin;
      stream = $urandom_range(0, Streams - 1);
      bin = $urandom_range(0, Bins - 1);
      do_reset(2);
      send_pattern(stream, bin, distance, distance, QueueDepth / 2);
      wait_init();
      model_q[model_copy] = pct_cfg.q;
      model_active = pct_cfg.q;
      send_pattern(stream, bin, distance, distance + 1, 16);
      swap(1'b0);
      send_pattern(stream, bin, distance, distance + 2, 16);
      wait_scan_done();
    end
  endtask

  task automatic test_random(int unsigned intervals);
    snap_mode = "random";
    for (int unsigned n = 0; n < intervals; n++) begin
      wait_swapped();
      if ($urandom_range(0, 2) == 0)
        set_q($urandom_range(0, 24'hff_ffff), $urandom_range(0, 24'hff_ffff), $urandom_range(
              0, 24'hff_ffff));
      send_random($urandom_range(200, 3000), $urandom_range(30, 100));
      swap($urandom_range(0, 1));
      if ($urandom_range(0, 3) == 0) check_live($urandom_range(0, Streams - 1));
    end
    send_random(500, 80);
    swap(1'b0);
    wait_scan_done();
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    now = 0;
    checks = 0;
    errors = 0;
    drops = 0;
    probes_taken = 0;
    probes_with_update = 0;
    probe_records = 0;
    updates_seen = 0;
    swaps_seen = 0;
    scans_seen = 0;
    snapshots_seen = 0;
    truncations_seen = 0;
    truncated_ends = 0;
    ends_dropped = 0;
    live_seen = 0;
    misses_seen = 0;
    misses_expected = 0;
    misses_counted = 0;
    latency_fixed = 1'b0;
    live_check = 1'b0;
    snap_in_header = 1'b1;
    snap_mode = "fast";
    in_valid = 1'b0;
    probe_valid = 1'b0;
    live_req_valid = 1'b0;
    snap_timeout = 32'd100000;
    pct_cfg = '0;
    pct_cfg.q[0] = 24'h80_0000;
    pct_cfg.q[1] = 24'hf3_3333;
    pct_cfg.q[2] = 24'hfd_70a4;
    for (int s = 0; s < MaxStreams; s++)
    for (int p = 0; p < NumPctFmt; p++) markers[s][p] = BinW'(295 + $urandom_range(0, 50));
    foreach (drops_per_stream[s]) drops_per_stream[s] = 0;
    model_reset();
    next_interval = 0;
    next_boundary = '0;
    tokens_sent   = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // entries from the first cycle after reset queue behind the init sweep
    if (test == "basic" || test == "overflow") begin
      int unsigned sent;
      sent = 0;
      for (int unsigned n = 0; n < QueueDepth + 20; n++) begin
        send(make_update(sent % Streams, 200 + sent));
        sent++;
      end
      idle(2);
      check(drops == sent - (QueueDepth - 1), $sformatf(
            "drops during the sweep %0d, expected %0d", drops, sent - (QueueDepth - 1)));
    end
    wait_init();
    @(posedge clk);
    model_q[model_copy] = pct_cfg.q;
    model_active = pct_cfg.q;

    if ((test == "basic" || test == "forwarding") && Streams < MaxStreams) begin
      klt_binned_t entry;
      for (int unsigned n = 0; n < 20; n++) begin
        entry = make_update($urandom_range(Streams, MaxStreams - 1), $urandom_range(0, Bins - 1));
        entry.neg_en = $urandom_range(0, 1);
        entry.neg_stream = StreamW'($urandom_range(0, MaxStreams - 1));
        send(entry);
        entry = make_update($urandom_range(0, Streams - 1), $urandom_range(0, Bins - 1));
        entry.neg_en = 1'b1;
        entry.neg_stream = StreamW'($urandom_range(Streams, MaxStreams - 1));
        send(entry);
      end
    end
    if (test == "basic" || test == "forwarding") test_forwarding();
    if (test == "basic" || test == "swap") test_swap_in_flight();
    if (test == "basic" || test == "dr16") test_dr16();
    if (test == "basic" || test == "overflow") test_overflow();
    if (test == "basic" || test == "saturation") test_saturation();
    if (test == "basic" || test == "probes") test_probes_full_load(3000);
    if (test == "basic" || test == "export") test_export();
    if (test == "snap_hold") test_snap_hold();
    if (test == "end_dropped") test_end_dropped();
    if (test == "neg_saturation") test_neg_saturation();
    if (test == "basic" || test == "live") begin
      send_random(400, 90);
      for (int s = 0; s < Streams; s++) check_live(s);
      test_live_busy();
    end
    if (test == "basic" || test == "reset") test_reset();
    if (test == "reset_pulse") test_reset_pulse();
    if (test == "random") test_random(12);
    if (test == "swap_forward") test_swap_forward();
    if (test == "forward_hold") test_forward_hold();
    swap(1'b0);
    wait_scan_done();
    idle(20);
    check(accepted.size() == 0, "entries never counted");
    check(probes_pending.size() == 0, "probes never answered");
    check(snap_reads == snap_scans * Streams, $sformatf(
          "snapshot reads %0d for %0d scans", snap_reads, snap_scans));
    check(snap_scans == 0 || snap_waits > 0, "no snapshot read waited for its capture");
    $display("snapshot reads %0d, %0d of them waiting for the capture", snap_reads, snap_waits);
    check(misses_counted == misses_expected, $sformatf(
          "marker misses counted %0d, expected %0d", misses_counted, misses_expected));
    if (test == "random") check(misses_expected > 0, "no marker miss in the random run");

    $display(
        "updates %0d, swaps %0d, scan results %0d, snapshots %0d (%0d truncated), probes %0d (%0d beside a bin update)",
        updates_seen, swaps_seen, scans_seen, snapshots_seen, truncated_ends, probe_records,
        probes_with_update);
    $display(
        "drops %0d, live responses %0d, marker misses %0d (%0d counted), update latency %0d cycles",
        drops, live_seen, misses_seen, misses_counted, update_latency);
    for (int unsigned distance = 1; distance <= CoverDepth; distance++) begin
      $display(
          "same-word pairs at distance %0d: %0d on one side, %0d across a token (%0d held), %0d across a live slot",
          distance, cover_same_side[distance], cover_across_token[distance],
          cover_across_wait[distance], cover_across_live[distance]);
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
