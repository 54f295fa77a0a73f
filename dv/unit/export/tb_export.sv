module tb_export;
  import klt_pkg::*;

  localparam klt_cfg_t Cfg = KltCfgFull;
  localparam int unsigned NumRings = 3;
  localparam int unsigned EntryBytes = 32;
  localparam int unsigned MaxOutstanding = Cfg.AxiMaxOutstanding;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  klt_export_cfg_t cfg;
  logic rec_valid;
  klt_record_t rec;
  logic snap_valid;
  logic snap_ready;
  klt_snap_beat_t snap;
  logic alarm_valid;
  klt_alarm_t alarm;
  klt_axi_req_t axi_req;
  klt_axi_rsp_t axi_rsp;
  klt_ring_status_t [2:0] status;
  logic idle;
  logic [2:0] error;
  klt_export_cnt_t cnt;

  always #5 clk = !clk;

  klt_export #(
      .Cfg      (Cfg),
      .axi_req_t(klt_axi_req_t),
      .axi_rsp_t(klt_axi_rsp_t)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .rec_valid_i  (rec_valid),
      .rec_i        (rec),
      .snap_valid_i (snap_valid),
      .snap_ready_o (snap_ready),
      .snap_i       (snap),
      .alarm_valid_i(alarm_valid),
      .alarm_i      (alarm),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .status_o     (status),
      .idle_o       (idle),
      .error_o      (error),
      .cnt_o        (cnt)
  );

  typedef logic [255:0] entry_t;

  typedef struct {
    logic [3:0]  id;
    logic [63:0] addr;
    int unsigned beats;
  } aw_t;

  typedef struct {
    logic [3:0] id;
    longint ready_at;
    logic [1:0] resp;
  } b_t;

  // memory model
  entry_t mem[logic [63:0]];
  aw_t aw_q[$];
  entry_t w_burst[$];
  entry_t w_done[$][$];
  b_t b_q[$];
  logic b_busy;
  b_t b_cur;
  int unsigned aw_count;
  int unsigned b_count;
  int unsigned bursts_by_ring[NumRings];
  int unsigned beats_by_ring[NumRings];

  // memory knobs
  int aw_ready_pct;
  int w_ready_pct;
  int b_ready_lat_min;
  int b_ready_lat_max;
  int error_ring;
  int error_burst;
  logic [1:0] error_code;

  // host model
  entry_t expect_q[NumRings][$];
  longint consumed[NumRings];
  logic stall_consumer[NumRings];
  longint skipped[NumRings];
  longint drops[NumRings];
  longint writes[NumRings];
  longint flushed[NumRings];
  logic [31:0] last_producer[NumRings];
  int unsigned errors_seen[NumRings];

  // sources
  int rec_permille;
  int snap_permille;
  int alarm_permille;
  logic sources_on;
  longint offered[NumRings];

  // saved handshakes
  logic s_aw;
  logic s_w;
  logic s_b;
  logic s_snap;
  klt_axi_ax_t s_aw_data;
  klt_axi_w_t s_w_data;

  // results
  longint cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned page_end_bursts;
  int unsigned ring_end_bursts;
  int unsigned max_outstanding;
  longint w_beats;
  int unsigned max_record_fill;
  string test;
  int seed;

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("[%0d] check failed: %s", cycle, what);
    end
  endtask

  function automatic longint ring_size(int r);
    return longint'(1) << cfg.ring[r].size_log2;
  endfunction

  function automatic logic [63:0] entry_addr(int r, longint index);
    return cfg.ring[r].base + 64'((index % ring_size(r)) * EntryBytes);
  endfunction

  function automatic entry_t alarm_entry(klt_alarm_t a);
    entry_t e;
    e = '0;
    e[5:0] = a.stream;
    e[7:6] = a.pct;
    e[17:8] = a.threshold;
    e[27:18] = a.marker;
    e[59:28] = a.count;
    e[91:60] = a.interval;
    e[123:92] = a.msg_idx;
    e[187:124] = a.ts[63:0];
    e[251:188] = a.ident;
    return e;
  endfunction

  task automatic clear_memory();
    mem.delete();
    aw_q.delete();
    w_burst.delete();
    w_done.delete();
    b_q.delete();
    b_busy   = 1'b0;
    aw_count = 0;
    b_count  = 0;
  endtask

  task automatic clear_host();
    for (int r = 0; r < NumRings; r++) begin
      expect_q[r].delete();
      consumed[r] = 0;
      last_producer[r] = 0;
      cfg.ring[r].consumer = 0;
    end
  endtask

  // an address burst meets its data, is written and queued for a response
  task automatic pair_bursts();
    while (aw_q.size() > 0 && w_done.size() > 0) begin
      aw_t a;
      entry_t data[$];
      b_t b;
      int r;
      a = aw_q.pop_front();
      data = w_done.pop_front();
      r = int'(a.id);
      check(data.size() == a.beats, "beats match the burst length");
      bursts_by_ring[r]++;
      b.id   = a.id;
      b.resp = RespOkay;
      if (r == error_ring && bursts_by_ring[r] == error_burst) b.resp = error_code;
      if (b.resp == RespOkay) begin
        foreach (data[i]) mem[a.addr+64'(i*EntryBytes)] = data[i];
      end
      b.ready_at = cycle + $urandom_range(b_ready_lat_max, b_ready_lat_min);
      b_q.push_back(b);
    end
  endtask

  task automatic check_aw(klt_axi_ax_t aw);
    int r;
    int unsigned beats;
    logic [63:0] ring_end;
    r = int'(aw.id);
    beats = int'(aw.len) + 1;
    check(r < NumRings, "burst id names a ring");
    if (r >= NumRings) return;
    ring_end = cfg.ring[r].base + 64'(ring_size(r) * EntryBytes);
    check(aw.size == 3'd5 && aw.burst == 2'b01, "32-byte INCR bursts");
    check(beats <= 16, "at most 16 beats");
    check(aw.addr[4:0] == 5'd0, "entry-aligned address");
    check(aw.addr >= cfg.ring[r].base && aw.addr + 64'(beats * EntryBytes) <= ring_end,
          "burst inside its ring");
    check(64'(aw.addr[11:0]) + 64'(beats * EntryBytes) <= 64'd4096, "burst inside a 4 KB page");
    if (beats < 16 && ((aw.addr + 64'(beats * EntryBytes)) % 4096) == 0) page_end_bursts++;
    if (beats < 16 && aw.addr + 64'(beats * EntryBytes) == ring_end) ring_end_bursts++;
    aw_q.push_back('{id: aw.id, addr: aw.addr, beats: beats});
    aw_count++;
    beats_by_ring[r] += beats;
  endtask

  // host: read new entries behind the producer index and match them in order
  task automatic host_read();
    for (int r = 0; r < NumRings; r++) begin
      logic [31:0] producer;
      producer = status[r].producer;
      check(producer - last_producer[r] <= 32'(ring_size(r)), "producer moves forward");
      check(producer - cfg.ring[r].consumer <= 32'(ring_size(r)), "producer within the ring");
      last_producer[r] = producer;
      while (32'(consumed[r]) != producer) begin
        entry_t got;
        logic found;
        logic [63:0] addr;
        addr  = entry_addr(r, consumed[r]);
        found = 1'b0;
        got   = mem.exists(addr) ? mem[addr] : 'x;
        while (!found && expect_q[r].size() > 0) begin
          if (expect_q[r][0] === got) found = 1'b1;
          else skipped[r]++;
          if (!found && $test$plusargs("debug")) $display("[%0d] ring %0d skip at entry %0d, producer %0d consumer %0d", cycle, r, consumed[r], producer, cfg.ring[r].consumer);
          void'(expect_q[r].pop_front());
        end
        check(found, $sformatf(
              "ring %0d entry %0d matches an offered entry in order", r, consumed[r]));
        if (!found) break;
        consumed[r]++;
      end
      if (!stall_consumer[r]) cfg.ring[r].consumer = 32'(consumed[r]);
    end
  endtask

  task automatic drive_memory();
    axi_rsp = '0;
    axi_rsp.aw_ready = ($urandom_range(99) < aw_ready_pct);
    axi_rsp.w_ready = ($urandom_range(99) < w_ready_pct);
    if (!b_busy) begin
      foreach (b_q[i]) begin
        logic older;
        older = 1'b0;
        for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1'b1;
        if (!older && b_q[i].ready_at <= cycle) begin
          b_cur  = b_q[i];
          b_busy = 1'b1;
          b_q.delete(i);
          break;
        end
      end
    end
    axi_rsp.b_valid = b_busy;
    axi_rsp.b_id = b_busy ? b_cur.id : 4'($urandom);
    axi_rsp.b_resp = b_busy ? b_cur.resp : 2'($urandom);
  endtask

  task automatic drive_sources();
    rec_valid = 1'b0;
    alarm_valid = 1'b0;
    rec = klt_record_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    alarm = klt_alarm_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    if (!sources_on) begin
      if (!(snap_valid && !s_snap)) snap_valid = 1'b0;
      return;
    end
    if ($urandom_range(999) < rec_permille) begin
      rec_valid = 1'b1;
      if (cfg.ring[0].enable && cfg.kind_en[rec.kind] && cfg.outcome_en[rec.outcome]) begin
        expect_q[0].push_back(entry_t'(rec));
        offered[0]++;
      end
    end
    if ($urandom_range(999) < alarm_permille) begin
      alarm_valid = 1'b1;
      if (cfg.ring[2].enable) begin
        expect_q[2].push_back(alarm_entry(alarm));
        offered[2]++;
      end
    end
    // a snapshot beat is held until taken
    if (!snap_valid || s_snap) begin
      snap_valid = ($urandom_range(999) < snap_permille);
      snap = klt_snap_beat_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (rst_n) begin
      if (s_aw) check_aw(s_aw_data);
      if (s_w) begin
        w_beats++;
        check(s_w_data.strb == '1, "full strobes");
        w_burst.push_back(s_w_data.data);
        if (s_w_data.last) begin
          w_done.push_back(w_burst);
          w_burst.delete();
        end
        check(w_burst.size() <= 16, "last on the final beat");
      end
      if (s_b) begin
        b_busy = 1'b0;
        b_count++;
      end
      if (s_snap && cfg.ring[1].enable) begin
        expect_q[1].push_back(snap.data);
        offered[1]++;
      end
      pair_bursts();
      check(aw_count - b_count <= MaxOutstanding, "at most 16 bursts outstanding");
      if (aw_count - b_count > max_outstanding) max_outstanding = aw_count - b_count;
      check(axi_req.ar_valid == 1'b0, "no reads");
      if (idle) begin
        check(aw_count == b_count && !axi_req.aw_valid && !axi_req.w_valid && w_burst.size() == 0,
              "idle means nothing outstanding");
      end
      for (int r = 0; r < NumRings; r++) begin
        if (cnt.ring_drop[r]) drops[r]++;
        if (cnt.ring_write[r]) writes[r]++;
        if (error[r]) errors_seen[r]++;
      end
      if (dut.fifo_fill[0] > max_record_fill) max_record_fill = dut.fifo_fill[0];
      host_read();
      drive_memory();
      drive_sources();
    end
    #1;
    s_aw = axi_req.aw_valid && axi_rsp.aw_ready;
    s_w = axi_req.w_valid && axi_rsp.w_ready;
    s_b = axi_req.b_ready && axi_rsp.b_valid;
    s_snap = snap_valid && snap_ready;
    s_aw_data = axi_req.aw;
    s_w_data = axi_req.w;
  endtask

  // a cycle with no new entry, so a configuration change lands between entries
  task automatic quiet_tick();
    logic was_on;
    was_on = sources_on;
    sources_on = 1'b0;
    tick();
    sources_on = was_on;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick();
  endtask

  // idle for longer than the partial-burst wait, with every ring read up to its producer
  task automatic wait_idle(input int limit, input string what);
    int waited;
    int quiet;
    waited = 0;
    quiet = 0;
    while (quiet < 100 && waited < limit) begin
      logic settled;
      tick();
      waited++;
      settled = idle && b_q.size() == 0 && !b_busy;
      for (int r = 0; r < NumRings; r++) begin
        if (32'(consumed[r]) != status[r].producer) settled = 1'b0;
      end
      quiet = settled ? quiet + 1 : 0;
    end
    check(quiet >= 100, what);
  endtask

  // stop the sources, let every ring drain and account for every offered entry
  task automatic drain_and_account(input logic exact);
    sources_on = 1'b0;
    run(20);
    wait_idle(20000, "idle after the sources stop");
    run(10);
    for (int r = 0; r < NumRings; r++) begin
      longint residual;
      residual = expect_q[r].size();
      if ($test$plusargs("debug"))
        $display("ring %0d: fill %0d reserved %0d limit %0d/%0d want %0b issue %0d producer %0d consumer %0d", r,
                 dut.fifo_fill[r], dut.reserved_q[r], dut.limit_q[r], dut.limit_valid_q[r], dut.want[r],
                 dut.issue_q[r], status[r].producer, cfg.ring[r].consumer);
      if ($test$plusargs("debug")) $display("  outstanding %0d wcmd %0d len %0d w %0b beat %0d aw %0b idle %0b", dut.outstanding_q, dut.wcmd_fill, dut.len_fill[r], dut.w_valid_q, dut.beat_q, dut.aw_valid_q, idle);
      if (exact) begin
        check(skipped[r] + residual == drops[r], $sformatf(
              "ring %0d: %0d skipped + %0d left = %0d dropped", r, skipped[r], residual, drops[r]));
      end else begin
        check(drops[r] <= skipped[r] + residual + flushed[r], $sformatf(
              "ring %0d drops accounted", r));
      end
      check(writes[r] >= consumed[r], "every consumed entry was written");
    end
    check(skipped[1] == 0 || !exact, "no snapshot lost");
  endtask

  task automatic setup_rings(input logic [63:0] base0, input int log0, input logic [63:0] base1,
                             input int log1, input logic [63:0] base2, input int log2);
    cfg.ring[0].base = base0;
    cfg.ring[0].size_log2 = 5'(log0);
    cfg.ring[1].base = base1;
    cfg.ring[1].size_log2 = 5'(log1);
    cfg.ring[2].base = base2;
    cfg.ring[2].size_log2 = 5'(log2);
    for (int r = 0; r < NumRings; r++) cfg.ring[r].enable = 1'b1;
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_memory();
    clear_host();
    rec_valid = 1'b0;
    alarm_valid = 1'b0;
    snap_valid = 1'b0;
    axi_rsp = '0;
    s_aw = 1'b0;
    s_w = 1'b0;
    s_b = 1'b0;
    s_snap = 1'b0;
    for (int r = 0; r < NumRings; r++) begin
      skipped[r] = 0;
      drops[r]   = 0;
      writes[r]  = 0;
    end
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      check(!axi_req.aw_valid && !axi_req.w_valid && !axi_req.b_ready && !snap_ready,
            "no transfer in reset");
    end
    rst_n = 1'b1;
  endtask

  // reset while a burst is half sent, with the memory model reset alongside
  task automatic reset_mid_burst();
    int waited;
    waited = 0;
    while (!(axi_req.w_valid && w_burst.size() > 0) && waited < 5000) begin
      tick();
      waited++;
    end
    check(axi_req.w_valid && w_burst.size() > 0, "a burst was in progress");
    do_reset(3);
    for (int r = 0; r < NumRings; r++) check(status[r].producer == 0, "producer cleared by reset");
    // a record in the first cycle after reset
    rec_valid = 1'b1;
    rec = klt_record_t'({8{$urandom}});
    rec.kind = KindOrder;
    rec.outcome = OutStored;
    expect_q[0].push_back(entry_t'(rec));
    #1;
    s_aw = 1'b0;
    s_w = 1'b0;
    s_b = 1'b0;
    s_snap = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    errors = 0;
    page_end_bursts = 0;
    ring_end_bursts = 0;
    max_outstanding = 0;
    max_record_fill = 0;
    w_beats = 0;
    cfg = '0;
    cfg.kind_en = '1;
    cfg.outcome_en = '1;
    cfg.snap_timeout = 32'd1000;
    aw_ready_pct = 70;
    w_ready_pct = 80;
    b_ready_lat_min = 1;
    b_ready_lat_max = 40;
    error_ring = -1;
    error_burst = 0;
    error_code = RespSlvErr;
    rec_permille = 400;
    snap_permille = 300;
    alarm_permille = 20;
    sources_on = 1'b1;
    rec_valid = 1'b0;
    alarm_valid = 1'b0;
    snap_valid = 1'b0;
    rec = '0;
    alarm = '0;
    snap = '0;
    axi_rsp = '0;
    for (int r = 0; r < NumRings; r++) begin
      stall_consumer[r] = 1'b0;
      bursts_by_ring[r] = 0;
      beats_by_ring[r] = 0;
      flushed[r] = 0;
      errors_seen[r] = 0;
      offered[r] = 0;
    end
    clear_memory();
    clear_host();
    // rings straddle 4 KB pages so bursts split at the page and at the ring end
    setup_rings(64'h0000_0001_0000_0f00, 8, 64'h0000_0002_0000_0fa0, 6, 64'h0000_0003_0000_1fe0, 4);
    do_reset(4);

    case (test)
      "carry": begin
        // rings across 2^37, 2^38 and 2^40, where the upper address half takes the carry
        setup_rings(64'h0000_001f_ffff_f800, 8, 64'h0000_003f_ffff_ff00, 6,
                    64'h0000_00ff_ffff_ff80, 4);
        run(30000);
        drain_and_account(1'b1);
        check(mem.exists(64'h0000_0020_0000_0000), "record ring written at 2^37");
        check(mem.exists(64'h0000_0040_0000_0000), "snapshot ring written at 2^38");
        check(mem.exists(64'h0000_0100_0000_0000), "alarm ring written at 2^40");
      end
      "basic": begin
        run(30000);
        drain_and_account(1'b1);
        check(page_end_bursts > 0, "bursts split at a 4 KB page");
        check(ring_end_bursts > 0, "bursts split at the ring end");
      end
      "bandwidth": begin
        // records at 0.76 per cycle against a 250-cycle write response
        setup_rings(64'h0000_0001_0000_0000, 16, 64'h0000_0002_0000_0000, 10,
                    64'h0000_0003_0000_0000, 8);
        rec_permille = 760;
        snap_permille = 0;
        alarm_permille = 1;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        b_ready_lat_min = 250;
        void'($value$plusargs("b_latency=%d", b_ready_lat_min));
        b_ready_lat_max = b_ready_lat_min;
        run(40000);
        drain_and_account(1'b1);
        $display(
            "bandwidth: %0d records offered, %0d dropped, %0d beats, %0d bursts outstanding at most, record queue %0d at most",
            offered[0], drops[0], w_beats, max_outstanding, max_record_fill);
        check(drops[0] == 0, "no record dropped at 0.76 per cycle");
      end
      "snap_load", "snap_load_slow": begin
        // records at 0.76 per cycle while a snapshot is offered every cycle
        setup_rings(64'h0000_0001_0000_0000, 16, 64'h0000_0002_0000_0000, 14,
                    64'h0000_0003_0000_0000, 8);
        rec_permille = 760;
        snap_permille = 1000;
        alarm_permille = 1;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        b_ready_lat_min = (test == "snap_load") ? 2 : 250;
        void'($value$plusargs("b_latency=%d", b_ready_lat_min));
        b_ready_lat_max = b_ready_lat_min;
        run(40000);
        drain_and_account(1'b1);
        $display(
            "%s: %0d records offered, %0d dropped, %0d snapshot beats written, record queue %0d at most, %0d bursts outstanding at most",
            test, offered[0], drops[0], consumed[1], max_record_fill, max_outstanding);
        check(drops[0] == 0, "no record dropped while the snapshot runs");
        check(consumed[1] > 1000, "the snapshot takes the bandwidth left");
      end
      "error": begin
        error_ring  = 0;
        error_burst = 20;
        error_code  = RespSlvErr;
        run(6000);
        check(status[0].stopped && status[0].error_resp == RespSlvErr, "record ring stopped");
        check(errors_seen[0] == 1, "one error pulse");
        check(!status[1].stopped && !status[2].stopped, "other rings run on");
        begin
          logic [31:0] held;
          held = status[0].producer;
          run(2000);
          check(status[0].producer == held, "a stopped ring does not advance");
        end
        // disable, wait for idle, enable again: writing resumes at the producer index
        sources_on = 1'b0;
        tick();
        cfg.ring[0].enable = 1'b0;
        wait_idle(5000, "idle after disabling the stopped ring");
        sources_on = 1'b1;
        run(5);
        check(!status[0].stopped, "disabling clears the stop");
        flushed[0] += expect_q[0].size();
        expect_q[0].delete();
        quiet_tick();
        cfg.ring[0].enable = 1'b1;
        error_ring = 2;
        error_burst = bursts_by_ring[2] + 3;
        error_code = RespDecErr;
        begin
          longint resumed_from;
          resumed_from = consumed[0];
          run(8000);
          check(!status[0].stopped && consumed[0] > resumed_from + 100, "record ring resumed");
        end
        check(status[2].stopped && status[2].error_resp == RespDecErr, "alarm ring stopped");
        check(errors_seen[2] == 1, "one error pulse on the alarm ring");
        drain_and_account(1'b0);
      end
      "full": begin
        // a stalled consumer: records drop once ring and queue are full, snapshots wait
        setup_rings(64'h0000_0001_0000_0000, 4, 64'h0000_0002_0000_0000, 4, 64'h0000_0003_0000_0000,
                    4);
        stall_consumer[0] = 1'b1;
        stall_consumer[1] = 1'b1;
        run(3000);
        check(status[0].producer == 16, "record ring filled to its size");
        check(status[1].producer == 16, "snapshot ring filled to its size");
        check(drops[0] > 0, "records dropped on a full ring");
        check(beats_by_ring[0] == 16 && beats_by_ring[1] == 16,
              "nothing written past the consumer");
        check(!snap_ready || !snap_valid, "snapshots held back");
        stall_consumer[0] = 1'b0;
        stall_consumer[1] = 1'b0;
        run(5000);
        drain_and_account(1'b1);
      end
      "filter": begin
        for (int phase = 0; phase < 6; phase++) begin
          quiet_tick();
          cfg.kind_en = 8'($urandom);
          cfg.outcome_en = 16'($urandom);
          run(4000);
        end
        drain_and_account(1'b1);
      end
      "backpressure": begin
        snap_permille = 1000;
        aw_ready_pct = 30;
        w_ready_pct = 40;
        b_ready_lat_min = 50;
        b_ready_lat_max = 300;
        run(20000);
        drain_and_account(1'b1);
      end
      "reset": begin
        for (int round = 0; round < 3; round++) begin
          run(2000 + round * 700);
          reset_mid_burst();
          run(3000);
          drain_and_account(1'b1);
          sources_on = 1'b1;
        end
        // quiesce: disable the rings and wait for idle resumed_from the reset
        run(2000);
        for (int r = 0; r < NumRings; r++) cfg.ring[r].enable = 1'b0;
        wait_idle(5000, "idle after the rings are disabled");
        check(idle && !axi_req.aw_valid && !axi_req.w_valid, "quiet bus resumed_from the reset");
        do_reset(2);
        for (int r = 0; r < NumRings; r++) cfg.ring[r].enable = 1'b1;
        run(3000);
        drain_and_account(1'b1);
      end
      default: begin
        $display("unknown test %s", test);
        errors++;
      end
    endcase

    $display(
        "test %s: %0d/%0d/%0d entries read, %0d/%0d/%0d dropped, %0d page and %0d ring-end splits, %0d checks, %0d errors",
        test, consumed[0], consumed[1], consumed[2], drops[0], drops[1], drops[2], page_end_bursts,
        ring_end_bursts, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
