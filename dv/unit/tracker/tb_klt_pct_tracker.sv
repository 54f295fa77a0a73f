module tb_klt_pct_tracker;
  import klt_pkg::*;

  localparam klt_cfg_t Cfg = KltCfgDefault;
  localparam int NumStreams = Cfg.NumStreams;
  localparam int NumPct = NumPctFmt;
  localparam int NumBins = 1024;
  localparam int MarkerCheckDelay = 16;
  localparam int AlarmDeadline = 12;
  localparam int HostAnswerDelay = 11;
  localparam int JumpCycles = 600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.28 clk = ~clk;

  logic hupd_valid;
  klt_hupd_t hupd;
  logic probe_valid;
  logic probe_ready;
  klt_probe_t probe;
  klt_pct_cfg_t pct_cfg;
  klt_thresh_t [MaxStreams-1:0][NumPctFmt-1:0] thresh;
  logic apply_now;
  klt_tb_out_t tb;
  logic cfg_wr_valid;
  logic cfg_wr_ready;
  klt_cfg_wr_t cfg_wr;
  logic cfg_rd_valid;
  logic cfg_rd_ready;
  klt_cfg_addr_t cfg_rd_addr;
  logic cfg_rd_rvalid;
  logic [31:0] cfg_rd_rdata;
  logic snap_rd_valid;
  logic [StreamW-1:0] snap_rd_stream;
  logic snap_rd_rvalid;
  klt_pct_snap_t snap_rd_data;
  logic [MaxStreams-1:0][NumPctFmt-1:0][BinW-1:0] markers;
  logic alarm_valid;
  klt_alarm_t alarm;
  logic [MaxStreams-1:0][NumPctFmt-1:0] alarm_set;
  logic host_marker_valid;
  logic [StreamW-1:0] host_marker_stream;
  logic [PctIdxW-1:0] host_marker_pct;
  logic host_conv_valid;
  logic host_conv_ready;
  klt_conv_req_t host_conv;
  klt_tracker_cnt_t cnt;

  klt_pct_tracker #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .hupd_valid_i        (hupd_valid),
      .hupd_i              (hupd),
      .probe_valid_o       (probe_valid),
      .probe_ready_i       (probe_ready),
      .probe_o             (probe),
      .tb_i                (tb),
      .apply_now_i         (apply_now),
      .cfg_wr_valid_i      (cfg_wr_valid),
      .cfg_wr_ready_o      (cfg_wr_ready),
      .cfg_wr_i            (cfg_wr),
      .cfg_rd_valid_i      (cfg_rd_valid),
      .cfg_rd_ready_o      (cfg_rd_ready),
      .cfg_rd_addr_i       (cfg_rd_addr),
      .cfg_rd_rvalid_o     (cfg_rd_rvalid),
      .cfg_rd_rdata_o      (cfg_rd_rdata),
      .snap_rd_valid_i     (snap_rd_valid),
      .snap_rd_stream_i    (snap_rd_stream),
      .snap_rd_rvalid_o    (snap_rd_rvalid),
      .snap_rd_data_o      (snap_rd_data),
      .alarm_valid_o       (alarm_valid),
      .alarm_o             (alarm),
      .alarm_set_o         (alarm_set),
      .host_marker_valid_i (host_marker_valid),
      .host_marker_stream_i(host_marker_stream),
      .host_marker_pct_i   (host_marker_pct),
      .host_conv_valid_o   (host_conv_valid),
      .host_conv_ready_i   (host_conv_ready),
      .host_conv_o         (host_conv),
      .cnt_o               (cnt)
  );

  // bookkeeping
  int checks = 0;
  int errors = 0;
  longint unsigned cycle = 0;
  int seed = 1;
  string test_name = "basic";

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR @%0d: %s", cycle, what);
    end
  endfunction

  // histogram engine stand-in, exact counts of the current copy
  int unsigned hist[NumStreams][NumBins];
  int unsigned count[NumStreams];
  longint unsigned interval_no = 0;
  longint unsigned msg_idx = 0;

  // reference alarm state
  longint unsigned ref_rank[NumStreams][NumPct];
  int unsigned thr_below[NumStreams][NumPct];
  int unsigned hys_below[NumStreams][NumPct];
  bit armed[NumStreams][NumPct];
  logic [NumPct-1:0][QFracW-1:0] q_active;
  klt_thresh_t [MaxStreams-1:0][NumPctFmt-1:0] thr_active;
  logic [MaxStreams-1:0][NumPctFmt-1:0] en_active;

  typedef struct {
    int stream;
    int pct;
    longint unsigned msg;
    int unsigned count;
    int threshold;
    longint unsigned interval;
    longint unsigned at;
  } expect_t;
  expect_t expected[$];
  int alarms_seen = 0;
  int alarms_expected = 0;
  int alarm_set_pulses = 0;
  int alarm_latency = -1;

  // records lost at full alarm queues, for the tests that provoke them
  bit alarm_loss_allowed = 1'b0;
  int alarm_wait = AlarmDeadline;
  int alarms_lost = 0;
  int alarm_drop_pulses = 0;
  longint unsigned first_fire_msg = 0;
  bit count_markers = 1'b1;
  bit marker_gate = 1'b1;
  int uncounted_ends = 0;
  int uncounted_misses = 0;
  longint unsigned update_cycle[longint unsigned];

  // probes in flight in the engine
  typedef struct {
    klt_probe_t p;
    longint unsigned due;
  } probe_t;
  probe_t probes[$];
  int probe_count = 0;
  bit probe_hold = 1'b0;

  // traffic plan (kind 0 update, 1 swap, 2 idle cycle)
  typedef struct {
    int kind;
    int stream;
    int bin;
    bit apply;
  } plan_t;
  plan_t plan[$];

  // marker checks after each swap
  typedef struct {
    longint unsigned at;
    bit counted;
    int exact[NumStreams][NumPct];
    bit live[NumStreams][NumPct];
  } mark_check_t;
  mark_check_t mark_checks[$];
  int marker_ends = 0;
  int marker_misses = 0;

  function automatic longint unsigned cum_below(int s, int bin);
    longint unsigned c = 0;
    for (int b = 0; b < bin; b++) c += hist[s][b];
    return c;
  endfunction

  function automatic int exact_bin(int s, longint unsigned rank);
    longint unsigned c = 0;
    for (int b = 0; b < NumBins; b++) begin
      c += hist[s][b];
      if ((c << QFracW) >= rank) return b;
    end
    return NumBins - 1;
  endfunction

  function automatic void clear_copy();
    for (int s = 0; s < NumStreams; s++) begin
      count[s] = 0;
      for (int b = 0; b < NumBins; b++) hist[s][b] = 0;
      for (int p = 0; p < NumPct; p++) begin
        ref_rank[s][p] = 0;
        thr_below[s][p] = 0;
        hys_below[s][p] = 0;
        armed[s][p] = 1'b1;
      end
    end
  endfunction

  function automatic void load_active();
    q_active   = pct_cfg.q;
    thr_active = thresh;
    for (int s = 0; s < MaxStreams; s++) begin
      for (int p = 0; p < NumPct; p++) en_active[s][p] = thresh[s][p].enable;
    end
  endfunction

  // reference update of the histogram, ranks, threshold counts and armed flags
  function automatic void ref_update(int s, int bin);
    hist[s][bin]++;
    count[s]++;
    update_cycle[msg_idx] = cycle;
    for (int p = 0; p < NumPct; p++) begin
      klt_thresh_t t = thr_active[s][p];
      bit reached;
      bit fire;
      ref_rank[s][p] += q_active[p];
      if (bin < t.threshold) thr_below[s][p]++;
      if (bin < t.hysteresis) hys_below[s][p]++;
      reached = ({32'd0, thr_below[s][p]} << QFracW) < ref_rank[s][p];
      fire = armed[s][p] && t.enable && en_active[s][p] && reached && count[s] >= t.min_count;
      if (fire) begin
        expect_t e;
        e.stream = s;
        e.pct = p;
        e.msg = msg_idx;
        e.count = count[s];
        e.threshold = t.threshold;
        e.interval = interval_no;
        e.at = cycle;
        if (alarms_expected == 0) first_fire_msg = msg_idx;
        expected.push_back(e);
        alarms_expected++;
        armed[s][p] = 1'b0;
      end else if (({32'd0, hys_below[s][p]} << QFracW) >= ref_rank[s][p]) begin
        armed[s][p] = 1'b1;
      end
    end
  endfunction

  function automatic void schedule_marker_check();
    mark_check_t m;
    m.at = cycle + MarkerCheckDelay;
    m.counted = count_markers;
    for (int s = 0; s < NumStreams; s++) begin
      for (int p = 0; p < NumPct; p++) begin
        m.live[s][p]  = (ref_rank[s][p] != 0);
        m.exact[s][p] = m.live[s][p] ? exact_bin(s, ref_rank[s][p]) : 0;
      end
    end
    mark_checks.push_back(m);
  endfunction

  function automatic void run_marker_check(mark_check_t m);
    for (int s = 0; s < NumStreams; s++) begin
      for (int p = 0; p < NumPct; p++) begin
        int got;
        int diff;
        if (!m.live[s][p]) continue;
        got  = int'(markers[s][p]);
        diff = got - m.exact[s][p];
        if (!m.counted) begin
          uncounted_ends++;
          if (diff > 1 || diff < -1) uncounted_misses++;
          continue;
        end
        marker_ends++;
        if (diff > 1 || diff < -1) begin
          marker_misses++;
          $display("marker miss: interval %0d stream %0d pct %0d marker %0d exact %0d",
                   interval_no - 1, s, p, got, m.exact[s][p]);
        end
      end
    end
  endfunction


  // host configuration port: writes and reads in order, the model's shadow copy follows each
  // accepted write
  localparam logic [NumPct-1:0][QFracW-1:0] PctQReset = {24'hffbe77, 24'hfd70a4, 24'h800000};
  localparam int ThreshRamLatency = (NumStreams * NumPct * 53 > 4096) ? 2 : 1;
  localparam int CfgReadDelay = ThreshRamLatency + 1;
  localparam int SnapCaptureDelay = 11;

  typedef struct {
    bit read;
    klt_cfg_addr_t addr;
    logic [31:0] data;
    logic [3:0] strb;
  } cfg_op_t;
  cfg_op_t cfg_ops[$];
  logic [31:0] read_expect[$];
  longint unsigned read_taken_at[$];
  logic [31:0] read_results[$];
  longint unsigned last_cfg_accept = 0;
  bit cfg_blocking = 1'b1;
  bit cfg_tie = 1'b0;
  int tie_cycles = 0;
  bit pulse_at_next = 1'b0;
  longint unsigned pulse_cycle = 0;
  int cfg_reads_checked = 0;

  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return merged;
  endfunction

  function automatic logic [31:0] model_read(klt_cfg_addr_t addr);
    if (addr.space) return (int'(addr.word) < NumPct) ? 32'(pct_cfg.q[addr.word]) : 32'd0;
    if (int'(addr.entry) >= NumStreams || int'(addr.word) >= 2 * NumPct) return 32'd0;
    begin
      klt_thresh_t t = thresh[addr.entry][addr.word/2];
      if (addr.word[0]) return t.min_count;
      return {t.enable, 5'd0, t.hysteresis, 6'd0, t.threshold};
    end
  endfunction

  function automatic void model_write(klt_cfg_addr_t addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] word = merge_bytes(model_read(addr), data, strb);
    if (addr.space) begin
      if (int'(addr.word) < NumPct) pct_cfg.q[addr.word] = word[QFracW-1:0];
    end else if (int'(addr.entry) < NumStreams && int'(addr.word) < 2 * NumPct) begin
      if (addr.word[0]) begin
        thresh[addr.entry][addr.word/2].min_count = word;
      end else begin
        thresh[addr.entry][addr.word/2].threshold = word[9:0];
        thresh[addr.entry][addr.word/2].hysteresis = word[25:16];
        thresh[addr.entry][addr.word/2].enable = word[31];
      end
    end
  endfunction

  function automatic klt_cfg_addr_t thresh_addr(int s, int word);
    klt_cfg_addr_t a;
    a.space = 1'b0;
    a.entry = 6'(s);
    a.word  = 5'(word);
    return a;
  endfunction

  function automatic klt_cfg_addr_t q_addr(int p);
    klt_cfg_addr_t a;
    a.space = 1'b1;
    a.entry = '0;
    a.word  = 5'(p);
    return a;
  endfunction

  function automatic void cfg_write(klt_cfg_addr_t addr, logic [31:0] data, logic [3:0] strb);
    cfg_op_t op;
    op.read = 1'b0;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    cfg_ops.push_back(op);
  endfunction

  function automatic void cfg_read(klt_cfg_addr_t addr);
    cfg_op_t op;
    op.read = 1'b1;
    op.addr = addr;
    op.data = '0;
    op.strb = '0;
    cfg_ops.push_back(op);
  endfunction

  // the requests a cycle carries, set at the falling edge
  function automatic void drive_cfg();
    cfg_wr_valid = 1'b0;
    cfg_rd_valid = 1'b0;
    cfg_wr = '0;
    cfg_rd_addr = '0;
    tb = '0;
    if (pulse_at_next) begin
      tb.boundary = 1'b1;
      tb.token.apply = 1'b1;
      pulse_at_next = 1'b0;
      pulse_cycle = cycle;
    end
    if (cfg_ops.size() == 0) return;
    if (cfg_tie && cfg_ops.size() > 1 && cfg_ops[0].read && !cfg_ops[1].read) begin
      cfg_rd_valid = 1'b1;
      cfg_rd_addr  = cfg_ops[0].addr;
      cfg_wr_valid = 1'b1;
      cfg_wr.addr  = cfg_ops[1].addr;
      cfg_wr.data  = cfg_ops[1].data;
      cfg_wr.strb  = cfg_ops[1].strb;
      tie_cycles++;
      return;
    end
    if (cfg_ops[0].read) begin
      cfg_rd_valid = 1'b1;
      cfg_rd_addr  = cfg_ops[0].addr;
    end else begin
      cfg_wr_valid = 1'b1;
      cfg_wr.addr  = cfg_ops[0].addr;
      cfg_wr.data  = cfg_ops[0].data;
      cfg_wr.strb  = cfg_ops[0].strb;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && cfg_rd_valid && cfg_rd_ready) begin
      read_expect.push_back(model_read(cfg_rd_addr));
      read_taken_at.push_back(cycle);
      void'(cfg_ops.pop_front());
      last_cfg_accept = cycle;
    end
    if (rst_n && cfg_wr_valid && cfg_wr_ready) begin
      check(!(cfg_rd_valid && cfg_rd_ready), "read and write taken in one cycle");
      model_write(cfg_wr.addr, cfg_wr.data, cfg_wr.strb);
      if (cfg_ops.size() > 0 && !cfg_ops[0].read) void'(cfg_ops.pop_front());
      else if (cfg_ops.size() > 1) cfg_ops.delete(1);
      last_cfg_accept = cycle;
    end
  end

  function automatic void check_cfg_answer();
    if (!cfg_rd_rvalid) return;
    check(read_expect.size() > 0, "read answer without a read");
    if (read_expect.size() == 0) return;
    check(cfg_rd_rdata == read_expect[0], $sformatf(
          "config read 0x%08x, expected 0x%08x", cfg_rd_rdata, read_expect[0]));
    check(cycle - read_taken_at[0] == CfgReadDelay, $sformatf(
          "config read answered after %0d cycles", cycle - read_taken_at[0]));
    read_results.push_back(cfg_rd_rdata);
    void'(read_expect.pop_front());
    void'(read_taken_at.pop_front());
    cfg_reads_checked++;
  endfunction

  function automatic bit cfg_settled();
    return cfg_ops.size() == 0 && read_expect.size() == 0 && cycle > last_cfg_accept + 4;
  endfunction

  // thresholds written as whole words, the model follows when each is taken
  klt_thresh_t [MaxStreams-1:0][NumPctFmt-1:0] want_thresh;
  logic [NumPct-1:0][QFracW-1:0] want_q;

  function automatic void set_thresh(int s, int p, int threshold, int hysteresis, int min_count,
                                     bit en);
    want_thresh[s][p].threshold = BinW'(threshold);
    want_thresh[s][p].hysteresis = BinW'(hysteresis);
    want_thresh[s][p].min_count = CountW'(min_count);
    want_thresh[s][p].enable = en;
    cfg_write(thresh_addr(s, 2 * p), {en, 5'd0, 10'(hysteresis), 6'd0, 10'(threshold)}, 4'hf);
    cfg_write(thresh_addr(s, 2 * p + 1), 32'(min_count), 4'hf);
  endfunction

  function automatic void set_q(int p, logic [QFracW-1:0] q);
    want_q[p] = q;
    cfg_write(q_addr(p), 32'(q), 4'hf);
  endfunction

  // every word of the intended configuration, after a reset
  function automatic void write_all_config();
    for (int s = 0; s < NumStreams; s++) begin
      for (int p = 0; p < NumPct; p++) begin
        klt_thresh_t t = want_thresh[s][p];
        set_thresh(s, p, int'(t.threshold), int'(t.hysteresis), int'(t.min_count), t.enable);
      end
    end
    for (int p = 0; p < NumPct; p++) set_q(p, want_q[p]);
  endfunction

  // the snapshot of every stream, read from the cycle of each swap on
  bit snap_reading = 1'b0;
  bit snap_outstanding = 1'b0;
  int snap_list[$];
  int snap_next = 0;
  int snap_answers = 0;
  int snap_read_stream = 0;
  longint unsigned snap_swap_cycle = 0;
  logic [NumPct-1:0][QFracW-1:0] snap_q_expect;
  int snap_waits_checked = 0;

  function automatic void start_snapshot_read();
    check(!snap_reading, "swap while the last snapshot is still being read");
    snap_reading = 1'b1;
    snap_next = 0;
    snap_answers = 0;
    snap_list.delete();
    for (int s = 0; s < NumStreams; s++) begin
      bit live = (s == 0);
      for (int p = 0; p < NumPct; p++)
      if (mark_checks[mark_checks.size()-1].live[s][p]) live = 1'b1;
      if (live) snap_list.push_back(s);
    end
    snap_swap_cycle = cycle;
    snap_q_expect   = q_active;
  endfunction

  function automatic void drive_snapshot_read();
    snap_rd_valid  = 1'b0;
    snap_rd_stream = '0;
    if (snap_rd_rvalid) begin
      check(snap_outstanding, "snapshot answer without a read");
      if (snap_answers == 0) begin
        check(cycle - snap_swap_cycle == SnapCaptureDelay, $sformatf(
              "first snapshot answer %0d cycles after the swap", cycle - snap_swap_cycle));
        snap_waits_checked++;
      end
      check(snap_rd_data.q == snap_q_expect, "snapshot q is not the finished interval's");
      markers[snap_read_stream] = snap_rd_data.marker;
      snap_outstanding = 1'b0;
      snap_answers++;
      if (snap_answers == snap_list.size()) begin
        snap_reading = 1'b0;
        if (mark_checks.size() > 0) run_marker_check(mark_checks.pop_front());
      end
    end
    if (snap_reading && !snap_outstanding && snap_next < snap_list.size()) begin
      snap_rd_valid = 1'b1;
      snap_rd_stream = StreamW'(snap_list[snap_next]);
      snap_read_stream = snap_list[snap_next];
      snap_outstanding = 1'b1;
      snap_next++;
    end
  endfunction

  // per-cycle engine and monitors, all at the falling edge
  function automatic void engine_step();
    plan_t it;
    bit updating = 1'b0;
    cycle++;
    hupd_valid = 1'b0;
    hupd = '0;
    probe_ready = 1'b0;
    if (!rst_n) begin
      cfg_wr_valid  = 1'b0;
      cfg_rd_valid  = 1'b0;
      snap_rd_valid = 1'b0;
      return;
    end
    check_cfg_answer();
    drive_cfg();

    // alarm records and pulses
    begin
      for (int s = 0; s < NumStreams; s++)
      for (int p = 0; p < NumPct; p++) if (alarm_set[s][p]) alarm_set_pulses++;
      if (alarm_valid) begin
        int found = -1;
        alarms_seen++;
        foreach (expected[i]) begin
          if (expected[i].msg == alarm.msg_idx && expected[i].pct == int'(alarm.pct)) found = i;
        end
        check(found >= 0, $sformatf(
              "unexpected alarm stream %0d pct %0d msg %0d count %0d",
              alarm.stream,
              alarm.pct,
              alarm.msg_idx,
              alarm.count
              ));
        if (found >= 0) begin
          expect_t e = expected[found];
          check(
              int'(alarm.stream) == e.stream && alarm.count == e.count &&
                    int'(alarm.threshold) == e.threshold &&
                    alarm.interval == IntervalW'(e.interval) &&
                    alarm.key == KeyW'(e.msg * 3) && alarm.ts == TimeW'(e.msg * 7) &&
                    alarm.ident == '0,
              $sformatf(
              "alarm fields stream %0d count %0d threshold %0d",
              alarm.stream,
              alarm.count,
              alarm.threshold
              ));
          if (alarm_latency < 0) alarm_latency = int'(cycle - update_cycle[e.msg]);
          expected.delete(found);
        end
      end
      foreach (expected[i]) begin
        if (cycle - expected[i].at > alarm_wait) begin
          if (alarm_loss_allowed) alarms_lost++;
          else
            check(1'b0, $sformatf(
                  "alarm missing: stream %0d pct %0d msg %0d",
                  expected[i].stream,
                  expected[i].pct,
                  expected[i].msg
                  ));
          expected.delete(i);
          break;
        end
      end
    end

    // the engine's next item, in order, once the configuration written ahead of it has landed
    if (plan.size() > 0 && plan[0].kind != 2 && (!cfg_blocking || cfg_settled())) begin
      it = plan.pop_front();
      if (it.kind == 0) begin
        hupd_valid = 1'b1;
        hupd.kind = HupdUpdate;
        hupd.stream = StreamW'(it.stream);
        hupd.bin = BinW'(it.bin);
        msg_idx++;
        ref_update(it.stream, it.bin);
        hupd.count = count[it.stream];
        hupd.word = WordIdxW'(it.bin / BinsPerWord);
        for (int i = 0; i < BinsPerWord; i++) begin
          hupd.word_counts[i] = hist[it.stream][BinsPerWord*(it.bin/BinsPerWord)+i];
        end
        hupd.key = KeyW'(msg_idx * 3);
        hupd.ts = TimeW'(msg_idx * 7);
        hupd.msg_idx = MsgIdxW'(msg_idx);
        hupd.interval = IntervalW'(interval_no);
        updating = 1'b1;
      end else begin
        hupd_valid = 1'b1;
        hupd.kind  = HupdSwap;
        hupd.apply = it.apply;
        schedule_marker_check();
        start_snapshot_read();
        last_swap_cycle = cycle;
        clear_copy();
        interval_no++;
        hupd.interval = IntervalW'(interval_no);
        if (it.apply) load_active();
      end
    end else begin
      if (plan.size() > 0 && plan[0].kind == 2) void'(plan.pop_front());
      if (probes.size() > 0 && probes[0].due <= cycle) begin
        probe_t pr = probes.pop_front();
        hupd_valid = 1'b1;
        hupd.kind = HupdProbe;
        hupd.stream = pr.p.stream;
        hupd.word = pr.p.word;
        hupd.probe_tag = pr.p.tag;
        for (int i = 0; i < BinsPerWord; i++) begin
          hupd.word_counts[i] = hist[pr.p.stream][BinsPerWord*int'(pr.p.word)+i];
        end
        hupd.interval = IntervalW'(interval_no);
      end
    end

    drive_snapshot_read();

    // probes enter only in a slot that carries no update, or the other bank
    probe_ready = !updating || ($urandom % 2 == 0);
    if (probe_hold) probe_ready = 1'b0;
    if (probe_valid && probe_ready) begin
      probe_t pr;
      pr.p   = probe;
      pr.due = cycle + 4 + ($urandom % 5);
      probes.push_back(pr);
      probe_count++;
    end
  endfunction

  event stepped;

  always @(negedge clk) begin
    engine_step();
    ->stepped;
  end

  task automatic tick();
    @(stepped);
  endtask

  task automatic run_plan();
    while (plan.size() > 0) tick();
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  function automatic void add_update(int s, int bin);
    plan_t it;
    it.kind = 0;
    it.stream = s;
    it.bin = bin;
    it.apply = 1'b0;
    plan.push_back(it);
  endfunction

  function automatic void add_gap(int n);
    plan_t it;
    it.kind = 2;
    it.stream = 0;
    it.bin = 0;
    it.apply = 1'b0;
    repeat (n) plan.push_back(it);
  endfunction

  function automatic void add_swap(bit apply);
    plan_t it;
    it.kind = 1;
    it.stream = 0;
    it.bin = 0;
    it.apply = apply;
    plan.push_back(it);
    add_gap(MarkerCheckDelay + 2);
  endfunction


  // a swap without the gap that add_swap leaves behind it
  function automatic void add_swap_now(bit apply);
    plan_t it;
    it.kind = 1;
    it.stream = 0;
    it.bin = 0;
    it.apply = apply;
    plan.push_back(it);
  endfunction

  longint unsigned swap_cycle = 0;
  longint unsigned last_swap_cycle = 0;

  task automatic run_plan_until_swap();
    longint unsigned seen = last_swap_cycle;
    while (last_swap_cycle == seen) tick();
  endtask

  // apply-now restarts the ranks, counts and flags but not the histogram
  function automatic void restart_reference();
    for (int s = 0; s < NumStreams; s++) begin
      for (int p = 0; p < NumPct; p++) begin
        ref_rank[s][p] = 0;
        thr_below[s][p] = 0;
        hys_below[s][p] = 0;
        armed[s][p] = 1'b1;
      end
    end
  endfunction

  task automatic do_reset();
    rst_n = 1'b0;
    probes.delete();
    plan.delete();
    // alarms of updates still in the pipeline are lost with the reset
    alarms_expected -= expected.size();
    expected.delete();
    mark_checks.delete();
    cfg_ops.delete();
    read_expect.delete();
    read_taken_at.delete();
    snap_reading = 1'b0;
    snap_outstanding = 1'b0;
    clear_copy();
    thresh = '0;
    pct_cfg.q = PctQReset;
    load_active();
    repeat (3) tick();
    rst_n = 1'b1;
  endtask

  // the configuration is written again after a reset and applied at once
  task automatic apply_now_pulse();
    while (!cfg_settled()) tick();
    apply_now = 1'b1;
    load_active();
    tick();
    apply_now = 1'b0;
  endtask

  task automatic reset_and_configure();
    do_reset();
    write_all_config();
    apply_now_pulse();
  endtask

  task automatic wait_snapshot();
    while (snap_reading) tick();
  endtask

  // host marker request after the markers have settled
  task automatic host_check(int s, int p, int want_bin);
    longint unsigned rank = ref_rank[s][p];
    int exact = (rank != 0) ? exact_bin(s, rank) : -1;
    int waited = 0;
    host_marker_valid = 1'b1;
    host_marker_stream = StreamW'(s);
    host_marker_pct = PctIdxW'(p);
    tick();
    host_marker_valid = 1'b0;
    while (!host_conv_valid && waited < 100) begin
      tick();
      waited++;
    end
    check(host_conv_valid, "host marker answer missing");
    if (!host_conv_valid) return;
    check(int'(host_conv.stream) == s && int'(host_conv.pct) == p, "host answer stream or pct");
    check(host_conv.empty == (count[s] == 0), "host answer empty flag");
    check(host_conv.rank == RankW'(rank), $sformatf(
          "host rank %0h expected %0h", host_conv.rank, rank));
    if (want_bin >= 0) check(exact == want_bin, $sformatf("reference bin %0d", exact));
    if (rank != 0) begin
      check(int'(host_conv.bin) == exact, $sformatf("host bin %0d exact %0d", host_conv.bin, exact
            ));
      check(host_conv.below == CountW'(cum_below(s, exact)), $sformatf(
            "host below %0d expected %0d", host_conv.below, cum_below(s, exact)));
      check(host_conv.bin_count == hist[s][exact], $sformatf(
            "host bin count %0d expected %0d", host_conv.bin_count, hist[s][exact]));
    end
    tick();
  endtask

  // host marker request under load: the answer comes a fixed time after the request and
  // counts exactly the updates presented up to the request's cycle
  int host_answers = 0;

  task automatic host_under_load(int s, int p);
    longint unsigned rank;
    int unsigned n;
    int unsigned row[NumBins];
    int waited = 0;
    host_marker_valid = 1'b1;
    host_marker_stream = StreamW'(s);
    host_marker_pct = PctIdxW'(p);
    rank = ref_rank[s][p];
    n = count[s];
    row = hist[s];
    tick();
    host_marker_valid = 1'b0;
    while (!host_conv_valid && waited < 100) begin
      check(hupd_valid && hupd.kind == HupdUpdate, "an update in every cycle");
      tick();
      waited++;
    end
    check(host_conv_valid, "host marker answer missing under load");
    if (!host_conv_valid) return;
    check(waited == HostAnswerDelay - 1, $sformatf(
          "host answer after %0d cycles, expected %0d", waited + 1, HostAnswerDelay));
    check(int'(host_conv.stream) == s && int'(host_conv.pct) == p, "host answer stream or pct");
    check(host_conv.empty == (n == 0), "host answer empty flag");
    check(host_conv.rank == RankW'(rank), $sformatf(
          "host rank %0h expected %0h", host_conv.rank, rank));
    if (rank != 0) begin
      longint unsigned below = 0;
      for (int b = 0; b < int'(host_conv.bin); b++) below += row[b];
      check(host_conv.below == CountW'(below), $sformatf(
            "host below %0d expected %0d", host_conv.below, below));
      check(host_conv.bin_count == row[host_conv.bin], $sformatf(
            "host bin count %0d expected %0d", host_conv.bin_count, row[host_conv.bin]));
    end
    host_answers++;
    tick();
  endtask


  // random traffic with a centre bin per stream that moves at swaps
  int centre[NumStreams];
  int spread[NumStreams];

  function automatic int draw_bin(int s);
    int v = 0;
    for (int k = 0; k < 4; k++) v += int'($urandom % (2 * spread[s] + 1)) - spread[s];
    v = centre[s] + v / 2;
    if ($urandom % 2000 == 0) v = int'($urandom % 962);
    if (v < 0) v = 0;
    if (v > 961) v = 961;
    return v;
  endfunction

  function automatic void random_config();
    for (int s = 0; s < NumStreams; s++) begin
      centre[s] = 40 + int'($urandom % 860);
      spread[s] = 1 + int'($urandom % 40);
      for (int p = 0; p < NumPct; p++) begin
        int t = centre[s] + int'($urandom % 60) - 15;
        if (t < 1) t = 1;
        if (t > 961) t = 961;
        set_thresh(s, p, t, t - int'($urandom % 8), int'($urandom % 40), $urandom % 4 != 0);
      end
    end
  endfunction

  function automatic void add_random_update();
    int s = int'($urandom % NumStreams);
    add_update(s, draw_bin(s));
  endfunction

  task automatic random_intervals(int intervals, int updates, int load_pct, bit one_stream);
    for (int n = 0; n < intervals; n++) begin
      for (int u = 0; u < updates; u++) begin
        int s = one_stream ? 5 : int'($urandom % NumStreams);
        add_update(s, draw_bin(s));
        if (int'($urandom % 100) >= load_pct) add_gap(1 + ($urandom % 3));
      end
      add_swap(1'b0);
      for (int s = 0; s < NumStreams; s++) begin
        if ($urandom % 3 == 0) centre[s] += int'($urandom % 41) - 20;
        if (centre[s] < 1) centre[s] = 1;
        if (centre[s] > 950) centre[s] = 950;
      end
    end
    run_plan();
  endtask

  // every percentile of every stream fires in consecutive cycles, more than the queues hold
  task automatic alarm_burst(int streams, int bin);
    int fired_before;
    for (int s = 0; s < streams; s++) begin
      for (int p = 0; p < NumPct; p++) set_thresh(s, p, 100, 90, 1, 1'b1);
    end
    apply_now_pulse();

    alarm_loss_allowed = 1'b1;
    alarm_wait = NumPct * streams + 40;
    fired_before = alarms_expected;
    for (int s = 0; s < streams; s++) add_update(s, bin);
    run_plan();

    // the monitor retires one overdue record a cycle
    idle(alarm_wait + NumPct * streams + 20);

    check(alarms_expected - fired_before == NumPct * streams, $sformatf(
          "reference fired %0d", alarms_expected - fired_before));
    check(expected.size() == 0, "alarms left after the burst");
    check(alarms_lost > 0, "no alarm record was lost");
    check(alarms_seen + alarms_lost == alarms_expected, $sformatf(
          "records %0d plus lost %0d, fired %0d", alarms_seen, alarms_lost, alarms_expected));
    check(alarm_drop_pulses == alarms_lost, $sformatf(
          "alarm_drop counted %0d, lost %0d", alarm_drop_pulses, alarms_lost));
    $display("burst of %0d alarms: %0d records, %0d lost, %0d counted", NumPct * streams,
             alarms_seen, alarms_lost, alarm_drop_pulses);
    alarms_expected -= alarms_lost;
    alarm_loss_allowed = 1'b0;
    alarm_wait = AlarmDeadline;
  endtask

  // a host answer holds until taken
  task automatic host_held(int s, int p);
    host_conv_ready = 1'b0;
    host_check(s, p, -1);
    for (int n = 0; n < 6; n++) begin
      check(host_conv_valid && int'(host_conv.stream) == s && int'(host_conv.pct) == p,
            "host answer not held");
      tick();
    end
    host_conv_ready = 1'b1;
    tick();
    tick();
    check(!host_conv_valid, "host answer not taken");
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    apply_now = 1'b0;
    tb = '0;
    host_marker_valid = 1'b0;
    host_marker_stream = '0;
    host_marker_pct = '0;
    host_conv_ready = 1'b1;
    pct_cfg = '0;
    thresh = '0;
    want_thresh = '0;
    want_q[0] = 24'd8388608;
    want_q[1] = 24'd16609443;
    want_q[2] = 24'd16760438;
    case (test_name)
      "basic", "b2b", "reset": random_config();
      "host_load": begin
        random_config();
        count_markers = 1'b0;
        for (int s = 0; s < NumStreams; s++) begin
          for (int p = 0; p < NumPct; p++) set_thresh(s, p, 0, 0, 0, 1'b0);
        end
      end
      default: count_markers = 1'b0;
    endcase
    reset_and_configure();

    case (test_name)
      "basic": begin
        random_intervals(12, 12000, 75, 1'b0);
        random_intervals(4, 12000, 95, 1'b0);
        for (int k = 0; k < 6; k++) begin
          add_gap(400);
          run_plan();
          host_check(int'($urandom % NumStreams), int'($urandom % NumPct), -1);
        end
      end
      "b2b": begin
        // bursts on one stream, every cycle, with gaps for the probes. The marker
        // figure is printed, and the 99% target belongs to the random runs.
        marker_gate = 1'b0;
        for (int n = 0; n < 8; n++) begin
          if (n == 0) count_markers = 1'b0;
          if (n == 1) count_markers = 1'b1;
          for (int b = 0; b < 40; b++) begin
            repeat (20) add_update(5, draw_bin(5));
            add_gap(30);
          end
          add_swap(1'b0);
          run_plan();
        end
        add_gap(400);
        run_plan();
        for (int p = 0; p < NumPct; p++) host_check(5, p, -1);
      end
      "reset": begin
        // the intervals ahead of the reset belong to the basic run, the count starts after it
        count_markers = 1'b0;
        random_intervals(2, 8000, 80, 1'b0);
        for (int k = 0; k < 3000; k++) add_random_update();
        for (int k = 0; k < 1500; k++) tick();
        reset_and_configure();
        count_markers = 1'b1;
        random_intervals(5, 12000, 75, 1'b0);
        add_gap(400);
        run_plan();
        host_check(int'($urandom % NumStreams), 1, -1);
      end
      "dr3": begin
        // 10,000 samples at or below bin 400, p99 threshold at bin 405, then bin 500
        set_thresh(0, 1, 405, 400, 1, 1'b1);
        apply_now_pulse();
        for (int k = 0; k < 10000; k++) add_update(0, 300 + int'($urandom % 101));
        run_plan();
        check(alarms_expected == 0, "no alarm before the step");
        for (int k = 1; k <= 150; k++) begin
          add_update(0, 500);
          run_plan();
          if (k == 101) check(alarms_expected == 0, "no alarm at update 101");
          if (k == 102)
            check(alarms_expected == 1 && expected.size() == 1 && expected[0].msg == 10102,
                  "alarm on update 102");
        end
        idle(40);
        check(alarms_seen == 1 && alarm_set_pulses == 1, $sformatf(
              "one alarm, seen %0d pulses %0d", alarms_seen, alarm_set_pulses));
      end
      "slow": begin
        // every sample slow from the first, so the alarm comes at exactly min_count
        set_thresh(3, 0, 200, 190, 50, 1'b1);
        set_thresh(3, 2, 200, 190, 50, 1'b1);
        apply_now_pulse();
        for (int k = 1; k <= 120; k++) add_update(3, 600);
        run_plan();
        idle(40);
        check(alarms_seen == 2 && alarm_set_pulses == 2, $sformatf(
              "two alarms, seen %0d", alarms_seen));
        check(first_fire_msg == 50, $sformatf("first alarm on sample %0d", first_fire_msg));
      end
      "rearm": begin
        set_thresh(7, 0, 300, 250, 10, 1'b1);
        apply_now_pulse();
        // fire, then fall back under the hysteresis bin and fire again
        repeat (30) add_update(7, 320);
        repeat (60) add_update(7, 100);
        repeat (100) add_update(7, 400);
        run_plan();
        idle(30);
        check(alarms_seen == 2, $sformatf("re-arm by hysteresis, alarms %0d", alarms_seen));
        // stays disarmed while slow, then a new interval re-arms it
        repeat (50) add_update(7, 400);
        run_plan();
        idle(30);
        check(alarms_seen == 2, "no alarm while disarmed");
        add_swap(1'b0);
        repeat (30) add_update(7, 400);
        run_plan();
        idle(30);
        check(alarms_seen == 3, $sformatf("re-arm at the swap, alarms %0d", alarms_seen));
        // a threshold applied with the swap takes effect for the new interval
        set_thresh(7, 0, 450, 440, 5, 1'b1);
        add_swap(1'b1);
        repeat (30) add_update(7, 400);
        repeat (40) add_update(7, 500);
        run_plan();
        idle(30);
        check(alarms_seen == 4, $sformatf("applied threshold, alarms %0d", alarms_seen));
      end
      "place": begin
        // the first sample after reset places the window at its own word
        add_update(2, 700);
        add_gap(30);
        run_plan();
        for (int p = 0; p < NumPct; p++) host_check(2, p, 700);
        for (int k = 0; k < 200; k++) add_update(2, 680 + int'($urandom % 41));
        add_gap(300);
        run_plan();
        for (int p = 0; p < NumPct; p++) host_check(2, p, -1);

        // a new fraction applied at a swap places that marker again, the others stay
        set_q(1, 24'd4194304);
        add_swap(1'b1);
        add_update(2, 300);
        add_gap(30);
        run_plan();
        host_check(2, 1, 300);
        add_gap(600);
        run_plan();
        host_check(2, 0, 300);
        host_check(2, 2, 300);

        // and so does one applied at once, between intervals
        add_swap(1'b0);
        run_plan();
        set_q(2, 24'd8388608);
        apply_now_pulse();
        add_update(2, 100);
        add_update(2, 101);
        add_gap(30);
        run_plan();
        host_check(2, 2, 100);
        add_swap(1'b0);
        run_plan();
        wait_snapshot();
        check(int'(markers[2][2]) == 100, $sformatf("stored marker %0d", markers[2][2]));
      end
      "jump": begin
        // p99.9 leaves the bulk at bin 100 for five samples at bin 900, a hundred words up
        for (int k = 0; k < 1000; k++) add_update(6, 100);
        add_gap(200);
        run_plan();
        for (int k = 0; k < 5; k++) add_update(6, 900);
        add_gap(JumpCycles);
        run_plan();
        host_check(6, 2, 900);
        host_check(6, 1, 100);
      end
      "dr16": begin
        // integer rank, 310, 310, 300, 300 at p50 is bin 300
        add_update(9, 310);
        add_update(9, 310);
        add_update(9, 300);
        add_update(9, 300);
        add_gap(1500);
        run_plan();
        host_check(9, 0, 300);
        add_swap(1'b0);
        run_plan();
        wait_snapshot();
        check(int'(markers[9][0]) == 300, $sformatf("stored marker %0d", markers[9][0]));
      end
      "alarm_drop": begin
        alarm_burst(8, 120);
        add_gap(3000);
        run_plan();
        host_held(3, 2);
      end
      "host_load": begin
        // one update every cycle, and a host request as soon as the last answer is taken
        marker_gate = 1'b0;
        random_intervals(2, 4000, 100, 1'b0);
        for (int k = 0; k < 20000; k++) add_random_update();
        idle(50);
        while (plan.size() > 200) begin
          host_under_load(int'($urandom % NumStreams), int'($urandom % NumPct));
        end
        check(host_answers > 100, $sformatf("host answers %0d", host_answers));
        run_plan();
      end
      "cfg_ports": begin
        // a partial write in the first cycle after a reset merges onto zero, whatever the
        // threshold ram held before it
        set_thresh(3, 0, 400, 390, 0, 1'b1);
        apply_now_pulse();
        for (int k = 0; k < 200; k++) add_update(3, 100 + int'($urandom % 600));
        run_plan();
        check(thr_active[3][0].enable, "threshold applied before the reset");
        do_reset();
        cfg_write(thresh_addr(3, 0), 32'h0000_00c8, 4'h1);
        cfg_read(thresh_addr(3, 0));
        cfg_read(thresh_addr(3, 1));
        tick();
        tick();
        check(last_cfg_accept == cycle - 1, "write refused in the first cycle after reset");
        while (!cfg_settled()) tick();
        check(
            read_results.size() == 2 && read_results[0] == 32'h0000_00c8 &&
              read_results[1] == 32'h0,
            "reads after the partial write");
        apply_now_pulse();
        for (int k = 0; k < 200; k++) add_update(3, 900);
        run_plan();

        // back-to-back writes and reads with random strobes, each read against the model
        for (int k = 0; k < 400; k++) begin
          klt_cfg_addr_t a;
          int pick = int'($urandom % 10);
          a = (pick == 0) ? q_addr(int'($urandom % 4)) :
              thresh_addr(int'($urandom % 3), int'($urandom % 8));
          if ($urandom % 2 == 0) cfg_write(a, $urandom, 4'($urandom));
          else cfg_read(a);
          // a read right behind a write of the same word takes the write
          if (k % 7 == 0) cfg_read(a);
        end
        while (!cfg_settled()) tick();
        check(cfg_reads_checked > 200, $sformatf("reads checked %0d", cfg_reads_checked));

        // a read and a write offered together: the read is served first
        cfg_tie = 1'b1;
        for (int k = 0; k < 20; k++) begin
          cfg_read(thresh_addr(1, 1));
          cfg_write(thresh_addr(1, 1), 32'(k + 1000), 4'hf);
        end
        while (!cfg_settled()) tick();
        cfg_tie = 1'b0;
        check(tie_cycles == 20, $sformatf("read and write offered together %0d times", tie_cycles));
      end
      "apply_edges": begin
        // same-stream updates just ahead of and behind the applying swap, with the enables
        // flipped by the apply, and a write beside an update of its stream
        for (int s = 0; s < NumStreams; s++) set_thresh(s, 0, 200, 190, 1, s % 2 == 0);
        apply_now_pulse();
        for (int s = 0; s < NumStreams; s++) set_thresh(s, 0, 200, 190, 1, s % 2 == 1);
        while (!cfg_settled()) tick();
        for (int k = 0; k < 4; k++) begin
          for (int s = 0; s < 6 && s < NumStreams; s++) add_update(s, 500);
          add_swap_now(1'b1);
          for (int s = 0; s < 6 && s < NumStreams; s++) add_update(s, 500);
          add_update(0, 500);
          add_gap(200);
          run_plan();
          for (int s = 0; s < NumStreams; s++) begin
            set_thresh(s, 0, 200, 190, 1, (s + k) % 2 == 0);
          end
          while (!cfg_settled()) tick();
        end

        // a write offered in the cycle of an update of the same stream touches the shadow only
        cfg_blocking = 1'b0;
        for (int k = 0; k < 30; k++) add_update(2, 600);
        set_thresh(2, 0, 1000, 990, 1, 1'b0);
        run_plan();
        cfg_blocking = 1'b1;
        while (!cfg_settled()) tick();

        // apply-now during the copy of an applying swap does not restart it
        add_swap_now(1'b1);
        run_plan_until_swap();
        swap_cycle = cycle;
        idle(NumStreams / 4);
        apply_now = 1'b1;
        tick();
        apply_now = 1'b0;
        restart_reference();
        while (!cfg_wr_ready) tick();
        check(cycle - swap_cycle == NumStreams + 1, $sformatf(
              "ready again %0d cycles after the swap", cycle - swap_cycle));
        for (int k = 0; k < 60; k++) add_update(int'($urandom % NumStreams), 500);
        run_plan();
      end
      "apply_hold": begin
        // a write offered in the cycle of the applying pulse waits for the copy and misses the
        // apply, and updates keep their old thresholds until the swap
        set_thresh(4 % NumStreams, 1, 300, 290, 1, 1'b0);
        apply_now_pulse();
        idle(NumStreams + 4);
        cfg_blocking = 1'b0;
        set_thresh(4 % NumStreams, 1, 300, 290, 1, 1'b1);
        pulse_at_next = 1'b1;
        tick();
        check(cfg_ops.size() == 2 && pulse_cycle == cycle, "write taken in the pulse cycle");
        for (int k = 0; k < 50; k++) add_update(4 % NumStreams, 500);
        add_swap_now(1'b1);
        for (int k = 0; k < 150; k++) add_update(4 % NumStreams, 500);
        run_plan_until_swap();
        swap_cycle = cycle;
        check(cfg_ops.size() == 2, "write taken during the hold");
        while (cfg_ops.size() == 2) tick();
        check(last_cfg_accept == swap_cycle + NumStreams + 1, $sformatf(
              "held write taken %0d cycles after the swap", last_cfg_accept - swap_cycle));
        run_plan();
        cfg_blocking = 1'b1;
        while (!cfg_settled()) tick();
        check(!thr_active[4%NumStreams][1].enable, "held write joined the apply");
        add_swap_now(1'b1);
        for (int k = 0; k < 50; k++) add_update(4 % NumStreams, 500);
        run_plan();
      end
      "alarm_flood": begin
        // the whole stream range, so losses outrun the one-a-cycle drop count
        alarm_burst(NumStreams, 120);
      end
      "probe_hold": begin
        // the engine takes no probe while the markers spread, so the probe queue stays full
        for (int s = 0; s < NumStreams; s++) begin
          centre[s] = 40 + int'($urandom % 860);
          spread[s] = 20 + int'($urandom % 20);
        end
        for (int k = 0; k < 2000; k++) add_random_update();
        add_gap(400);
        run_plan();
        probe_hold = 1'b1;
        for (int s = 0; s < NumStreams; s++) centre[s] = 40 + int'($urandom % 860);
        for (int k = 0; k < 3000; k++) begin
          add_random_update();
          add_gap(1);
        end
        run_plan();
        idle(200);

        probe_hold = 1'b0;
        add_gap(2000);
        run_plan();
        for (int k = 0; k < 8; k++) begin
          host_check(int'($urandom % NumStreams), int'($urandom % NumPct), -1);
        end
      end
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    idle(AlarmDeadline + 20);
    wait_snapshot();
    check(mark_checks.size() == 0, "marker checks left unread");
    check(expected.size() == 0, "alarms still expected");
    check(alarms_seen == alarms_expected, $sformatf(
          "alarm records %0d expected %0d", alarms_seen, alarms_expected));
    check(cnt.alarm_drop == 2'd0, "no alarm record dropped");
    $display("alarms %0d, alarm latency %0d cycles, probes %0d", alarms_seen, alarm_latency,
             probe_count);
    if (marker_ends > 0) begin
      real rate;
      rate = 100.0 * real'(marker_ends - marker_misses) / real'(marker_ends);
      $display("interval ends not counted (directed): %0d, %0d beyond one bin", uncounted_ends,
               uncounted_misses);
      $display("markers within one bin at %0d of %0d interval ends (%0.2f%%)",
               marker_ends - marker_misses, marker_ends, rate);
      if (marker_gate) check(rate >= 99.0, "marker target of 99%");
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (rst_n) alarm_drop_pulses += int'(cnt.alarm_drop);
  end

  // the alarm counter follows the records
  always @(posedge clk) begin
    if (rst_n && cnt.alarm != alarm_valid) begin
      $error("alarm count pulse differs from alarm valid");
    end
  end

endmodule
