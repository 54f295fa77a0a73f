module tb_merger_evq;
  import klt_pkg::*;

  localparam klt_cfg_t Cfg = KltCfgFull;
  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned WmBack = 2 * Cfg.FePipeDepth + 2;
  localparam int unsigned BufBytes = 8 * Cfg.PayloadBufDepth;
  localparam int unsigned MaxFrames = 16;

  // frame shapes: one 6-byte-message frame of the maximum size, and a 64-byte one-message frame
  localparam int unsigned LongBytes = 1522;
  localparam int unsigned LongMsgs = 246;
  localparam int unsigned LongWire = 193;
  localparam int unsigned ShortBytes = 64;
  localparam int unsigned ExtractStart = 20;
  localparam int unsigned VerdictAfterEnd = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  klt_tb_out_t tb_out;

  logic [NumPorts-1:0] wr_valid;
  klt_event_t [NumPorts-1:0] wr_data;
  logic [NumPorts-1:0] commit;
  klt_key_t [NumPorts-1:0] commit_key;
  logic [NumPorts-1:0] drop;
  logic [NumPorts-1:0] transit;
  klt_key_t [NumPorts-1:0] transit_key;
  logic [NumPorts-1:0] ev_valid;
  logic [NumPorts-1:0] ev_ready;
  klt_event_t [NumPorts-1:0] ev;
  klt_key_t [NumPorts-1:0] watermark;
  logic out_valid;
  klt_merged_t out;
  klt_merger_cnt_t cnt;

  always #1 clk = !clk;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    klt_parser_evq #(
        .Depth(Cfg.EventFifoDepth)
    ) u_evq (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .wr_valid_i   (wr_valid[p]),
        .wr_data_i    (wr_data[p]),
        .commit_i     (commit[p]),
        .commit_key_i (commit_key[p]),
        .rollback_i   (1'b0),
        .drop_o       (drop[p]),
        .transit_o    (transit[p]),
        .transit_key_o(transit_key[p]),
        .ev_valid_o   (ev_valid[p]),
        .ev_ready_i   (ev_ready[p]),
        .ev_o         (ev[p])
    );
  end

  klt_merger #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tb_i       (tb_out),
      .ev_valid_i (ev_valid),
      .ev_ready_o (ev_ready),
      .ev_i       (ev),
      .watermark_i(watermark),
      .out_valid_o(out_valid),
      .out_o      (out),
      .cnt_o      (cnt)
  );

  function automatic logic key_lt(klt_key_t a, klt_key_t b);
    klt_key_t diff;
    diff = a - b;
    return diff[31];
  endfunction

  typedef struct {
    klt_key_t key;
    longint start;
    int unsigned msgs;
    int unsigned bytes;
    longint verdict_at;
  } frame_t;

  // parser model: frames in the payload buffer, extracted one message per cycle in order
  frame_t frames[NumPorts][$];
  logic active[NumPorts];
  int unsigned written[NumPorts];
  longint last_commit[NumPorts];
  int unsigned buffered[NumPorts];
  longint next_start[NumPorts];
  logic long_port[NumPorts];
  int unsigned long_period[NumPorts];
  int unsigned long_left[NumPorts];
  logic short_gap[NumPorts];
  logic [63:0] seq_count[NumPorts];

  // watermark as the parser forms it: floor, oldest unfinished frame, oldest frame in transit
  logic front_valid[NumPorts];
  klt_key_t front_key[NumPorts];
  klt_key_t wm_floor_q[NumPorts];
  klt_key_t wm_frames_q[NumPorts];
  logic wm_frames_valid_q[NumPorts];
  klt_key_t wm_leaving_q[NumPorts];
  logic wm_leaving_valid_q[NumPorts];
  klt_key_t wm_candidate_q[NumPorts];
  klt_key_t wm_q[NumPorts];

  // accounting
  klt_event_t expect_q[NumPorts][$];
  longint sent[NumPorts];
  longint released_count[NumPorts];
  longint queue_drops[NumPorts];
  longint buffer_drops[NumPorts];

  longint cycle;
  int unsigned checks;
  int unsigned errors;
  string test;
  int seed;
  logic generate_on;
  logic prev_valid;
  klt_key_t prev_key;
  int unsigned prev_port;
  int unsigned late_seen;
  int unsigned skew_seen;
  longint max_hold;
  longint max_long_done;

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("[%0d] check failed: %s", cycle, what);
    end
  endtask

  // writes of the last cycle, kept unless the queue was full
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (wr_valid[p]) begin
          if (drop[p]) queue_drops[p]++;
          else expect_q[p].push_back(wr_data[p]);
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      klt_key_t candidate;
      wm_floor_q[p] <= tb_out.tap - WmBack;
      wm_frames_valid_q[p] <= front_valid[p];
      wm_frames_q[p] <= front_key[p];
      wm_leaving_valid_q[p] <= transit[p];
      wm_leaving_q[p] <= transit_key[p];
      candidate = wm_floor_q[p];
      if (wm_frames_valid_q[p] && key_lt(wm_frames_q[p], candidate)) candidate = wm_frames_q[p];
      if (wm_leaving_valid_q[p] && key_lt(wm_leaving_q[p], candidate)) candidate = wm_leaving_q[p];
      wm_candidate_q[p] <= candidate;
      if (!rst_n) wm_q[p] <= tb_out.tap - WmBack;
      else if (key_lt(wm_q[p], wm_candidate_q[p])) wm_q[p] <= wm_candidate_q[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) watermark[p] = wm_q[p];
  end

  task automatic check_output();
    klt_event_t  got;
    int unsigned port;
    if (cnt.skew_excluded) skew_seen++;
    if (!out_valid) return;
    got  = out.event_data;
    port = int'(got.port);
    if (out.late) late_seen++;
    check(expect_q[port].size() > 0, "release with nothing written");
    if (expect_q[port].size() == 0) return;
    check(got == expect_q[port][0], "event content and per-port order");
    void'(expect_q[port].pop_front());
    released_count[port]++;
    if (long_port[port] && expect_q[port].size() == 0) begin
      longint done;
      done = (longint'(tb_out.tap - got.key)) / 2;
      if (done > max_long_done) max_long_done = done;
    end
    if (prev_valid) begin
      check(!key_lt(got.key, prev_key), "keys in order");
      if (got.key == prev_key) check(port >= prev_port, "equal keys in port order");
    end
    prev_valid = 1'b1;
    prev_key   = got.key;
    prev_port  = port;
  endtask

  // frame arrivals: the payload buffer and the descriptors limit what a port accepts
  task automatic arrive(input int p);
    frame_t f;
    logic   start;
    start = generate_on && cycle >= next_start[p];
    if (!start) return;
    f.key   = tb_out.tap;
    f.start = cycle;
    if (long_port[p] && long_left[p] > 0) begin
      f.msgs = LongMsgs;
      f.bytes = LongBytes;
      f.verdict_at = cycle + longint'(LongBytes / 8) + VerdictAfterEnd;
      long_left[p]--;
      next_start[p] = cycle + longint'(long_period[p]);
    end else begin
      f.msgs = 1;
      f.bytes = ShortBytes;
      f.verdict_at = cycle + longint'(ShortBytes / 8) + VerdictAfterEnd;
      next_start[p] = cycle + (short_gap[p] ? 11 : 10);
      short_gap[p] = !short_gap[p];
    end
    sent[p] += f.msgs;
    if (buffered[p] + f.bytes > BufBytes || frames[p].size() >= MaxFrames) begin
      buffer_drops[p] += f.msgs;
      return;
    end
    buffered[p] += f.bytes;
    frames[p].push_back(f);
  endtask

  // extraction and commit of the oldest frame
  // a frame committing in this cycle still bounds the watermark, as its descriptor does
  task automatic extract(input int p);
    wr_valid[p] = 1'b0;
    wr_data[p] = klt_event_t'($urandom);
    commit[p] = 1'b0;
    commit_key[p] = klt_key_t'($urandom);
    front_valid[p] = frames[p].size() > 0;
    front_key[p] = front_valid[p] ? frames[p][0].key : '0;
    if (frames[p].size() == 0) return;
    if (!active[p]) begin
      if (cycle < frames[p][0].start + ExtractStart || cycle < last_commit[p] + 2) return;
      active[p]  = 1'b1;
      written[p] = 0;
    end
    if (written[p] < frames[p][0].msgs) begin
      klt_event_t e;
      e = '0;
      e.kind = KindUpdate;
      e.port = PortW'(p);
      e.key = frames[p][0].key;
      e.seq = seq_count[p];
      e.ts = {16'(cycle), 64'(seq_count[p])};
      seq_count[p]++;
      wr_valid[p] = 1'b1;
      wr_data[p]  = e;
      written[p]++;
    end else if (cycle >= frames[p][0].verdict_at) begin
      commit[p] = 1'b1;
      commit_key[p] = frames[p][0].key;
      last_commit[p] = cycle;
      buffered[p] -= frames[p][0].bytes;
      active[p] = 1'b0;
      void'(frames[p].pop_front());
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (rst_n) check_output();
    tb_out.tap = tb_out.tap + 32'd2;
    for (int p = 0; p < NumPorts; p++) begin
      if (rst_n) arrive(p);
      extract(p);
    end
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic drain(input int limit);
    int   waited;
    logic busy;
    generate_on = 1'b0;
    waited = 0;
    do begin
      tick();
      waited++;
      busy = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (frames[p].size() > 0 || expect_q[p].size() > 0) busy = 1'b1;
      end
    end while (busy && waited < limit);
    check(!busy, "every kept event released");
  endtask

  // ports 0 to long_ports - 1 send long frames every period cycles, the rest full load
  task automatic setup(input int long_ports, input int period, input int count);
    for (int p = 0; p < NumPorts; p++) begin
      long_port[p]   = (p < long_ports);
      long_period[p] = period;
      long_left[p]   = long_port[p] ? count : 0;
      next_start[p]  = cycle + 50 + longint'(long_port[p] ? 0 : $urandom_range(10));
      short_gap[p]   = 1'($urandom);
    end
  endtask

  task automatic account(input logic expect_loss);
    longint lost;
    lost = 0;
    for (int p = 0; p < NumPorts; p++) begin
      check(sent[p] == released_count[p] + queue_drops[p] + buffer_drops[p], $sformatf(
            "port %0d: %0d sent, %0d released, %0d dropped at the queue, %0d at the buffer",
            p,
            sent[p],
            released_count[p],
            queue_drops[p],
            buffer_drops[p]
            ));
      lost += queue_drops[p] + buffer_drops[p];
    end
    if (expect_loss) check(lost > 0, "overload drops events");
    else check(lost == 0, "nothing dropped within the envelope");
    check(late_seen == 0, "no late event");
    check(skew_seen == 0, "no skew exclusion");
    $display("%0d sent, %0d dropped, longest long-frame release %0d cycles after its key",
             sent.sum(), lost, max_long_done);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "envelope";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    errors = 0;
    late_seen = 0;
    skew_seen = 0;
    max_hold = 0;
    max_long_done = 0;
    prev_valid = 1'b0;
    generate_on = 1'b1;
    tb_out = '0;
    tb_out.tap = $urandom;
    for (int p = 0; p < NumPorts; p++) begin
      active[p] = 1'b0;
      written[p] = 0;
      last_commit[p] = 0;
      buffered[p] = 0;
      seq_count[p] = 0;
      sent[p] = 0;
      released_count[p] = 0;
      queue_drops[p] = 0;
      buffer_drops[p] = 0;
      wr_valid[p] = 1'b0;
      wr_data[p] = '0;
      front_valid[p] = 1'b0;
      front_key[p] = '0;
      commit[p] = 1'b0;
      commit_key[p] = '0;
    end
    repeat (5) tick();
    rst_n = 1'b1;

    case (test)
      // one maximum-size frame of six-byte messages every 1,600 cycles on port 0
      "envelope": begin
        setup(1, 1600, 10);
        run(16500);
        drain(5000);
        account(1'b0);
      end
      // long frames back to back on port 0
      "overload_one": begin
        setup(1, LongWire, 40);
        run(10000);
        drain(20000);
        account(1'b1);
      end
      // long frames on ports 0 and 1, each every 600 cycles
      "overload_two": begin
        setup(2, 600, 20);
        run(12000);
        drain(20000);
        account(1'b1);
      end
      // long frames back to back on every port
      "overload_all": begin
        setup(NumPorts, LongWire, 20);
        run(6000);
        drain(40000);
        account(1'b1);
      end
      default: begin
        $display("unknown test %s", test);
        errors++;
      end
    endcase

    $display("test %s: %0d late, %0d skew exclusions, %0d checks, %0d errors", test, late_seen,
             skew_seen, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
