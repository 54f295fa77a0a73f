module tb_port_fe;
  import klt_pkg::*;
  import tb_fe_pkg::*;

  localparam klt_cfg_t Cfg = KltCfgFull;
  localparam int unsigned DecisionLag = 4;
  localparam int unsigned VerdictLag = 3;
  localparam int unsigned StartToWord = 8;
  localparam int unsigned ConversionCycles = 51;
  localparam int unsigned HistDepth = 1 << 16;
  localparam int unsigned Port = 3;
  localparam int unsigned EmptyRuntLag = 10;

  typedef enum int {
    EndTerm,
    EndStart,
    EndIdle
  } end_kind_e;

  // one frame as sent, and what the front end must make of it
  typedef struct {
    int id;
    byte unsigned bytes[$];
    int start_lane;
    end_kind_e end_kind;
    int err_pos;
    int lost_tail;
    longint start_cycle;
  } frame_t;

  typedef struct {
    int id;
    byte unsigned bytes[$];
    klt_time_t ts;
    klt_key_t key;
    logic [StepCntW-1:0] step_cnt;
    longint start_cycle;
    int start_lane;
    logic signed [63:0] corr;
    klt_fverdict_t verdict;
  } expect_t;

  typedef struct {
    byte unsigned data;
    logic ctrl;
    int frame;
    logic is_start;
  } lane_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] rxd;
  logic [7:0] rxc;
  klt_tb_out_t tb_in;
  klt_port_cfg_t cfg;
  klt_port_cfg_t cfg_seen;
  logic init_done;
  logic word_valid;
  klt_fword_t word;
  klt_fstart_t start;
  logic verdict_valid;
  klt_fverdict_t verdict;
  klt_fe_cnt_t cnt;
  logic busy;

  always #5 clk = !clk;

  // the front end registers its configuration, so the model decides with the value taken at
  // the last edge
  always @(posedge clk) cfg_seen <= cfg;

  klt_port_fe #(
      .Cfg (Cfg),
      .Port(Port)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .xgmii_rxd_i    (rxd),
      .xgmii_rxc_i    (rxc),
      .tb_i           (tb_in),
      .cfg_i          (cfg),
      .init_done_i    (init_done),
      .word_valid_o   (word_valid),
      .word_o         (word),
      .start_o        (start),
      .verdict_valid_o(verdict_valid),
      .verdict_o      (verdict),
      .cnt_o          (cnt),
      .busy_o         (busy)
  );

  int unsigned checks;
  int unsigned errors;
  longint cycle;
  string test_name;
  int unsigned seed;

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // stimulus state
  lane_t lanes_q[$];
  frame_t sent[$];
  expect_t expected[$];
  int next_id;
  klt_time_t now_hist[HistDepth];
  logic [31:0] half_hist[HistDepth];
  klt_key_t tap_hist[HistDepth];
  logic [StepCntW-1:0] step_hist[HistDepth];
  klt_time_t tb_now;
  klt_key_t tb_tap;
  logic [StepCntW-1:0] tb_step;
  logic [31:0] tb_incr;
  int unsigned step_rate;

  // correction model
  logic signed [31:0] corr_source;
  logic signed [63:0] corr_active;
  logic signed [63:0] corr_next;
  longint corr_ready;

  // expected counter totals
  longint exp_frames;
  longint exp_bytes;
  longint exp_crc;
  longint exp_runt;
  longint exp_oversize;
  longint exp_err;
  longint exp_trunc;
  longint exp_link;
  longint exp_discard;
  longint got_frames;
  longint got_bytes;
  longint got_crc;
  longint got_runt;
  longint got_oversize;
  longint got_err;
  longint got_trunc;
  longint got_link;
  longint got_discard;
  int unsigned frames_checked;
  int unsigned verdicts_checked;
  // Frames decided, for busy: up to its decision a frame is held only while the port is
  // enabled, and after it only until the verdict or runt of an accepted frame.
  typedef struct {
    longint start_cycle;
    longint finish;
    logic accepted;
  } held_t;
  held_t held_q[$];
  logic enable_hist[HistDepth];
  int unsigned busy_cycles;

  function automatic int unsigned slot(longint n);
    return int'(n % HistDepth);
  endfunction

  function automatic void hold(input longint start_cycle, input logic accepted,
                               input longint last);
    held_q.push_back('{start_cycle: start_cycle, finish: last, accepted: accepted});
  endfunction

  // expected outcome of a frame, decided in the cycle the front end decides it
  task automatic decide(input frame_t f);
    expect_t e;
    int total;
    int limit;
    int emitted;
    logic busy;
    logic accepted;
    logic cut;
    logic [31:0] crc;
    byte unsigned seen[$];

    busy = cycle < corr_ready;
    accepted = cfg_seen.enable && !busy && init_done;
    total = f.bytes.size() - f.lost_tail;
    if (total == 0) begin
      if (accepted) exp_runt++;
      else exp_discard++;
      hold(f.start_cycle, accepted, f.start_cycle + (accepted ? EmptyRuntLag : DecisionLag));
      return;
    end
    if (!accepted) begin
      exp_discard++;
      hold(f.start_cycle, 1'b0, f.start_cycle + DecisionLag);
      return;
    end

    limit = (int'(cfg_seen.max_len) / 8) * 8 + 8;
    cut = total > limit;
    emitted = cut ? limit : total;
    // words from S + 8 on, verdict three cycles after the last
    hold(f.start_cycle, 1'b1, f.start_cycle + StartToWord + (emitted + 7) / 8 - 1 + VerdictLag);
    for (int i = 0; i < emitted; i++) seen.push_back(f.bytes[i]);
    crc = crc32(seen, emitted);

    e.id = f.id;
    e.bytes = seen;
    e.start_cycle = f.start_cycle;
    e.start_lane = f.start_lane;
    e.corr = corr_active;
    e.key = tap_hist[slot(f.start_cycle)] + klt_key_t'(f.start_lane == 4);
    e.ts = now_hist[slot(f.start_cycle)] + (f.start_lane == 4 ? TimeW'(half_hist[slot(f.start_cycle)]) : '0)
        + TimeW'(corr_active);
    e.step_cnt = step_hist[slot(f.start_cycle)];
    e.verdict.length = (emitted > 16383) ? 14'h3fff : 14'(emitted);
    e.verdict.oversize = total > int'(cfg_seen.max_len);
    e.verdict.runt = emitted < 64;
    e.verdict.truncated = !cut && f.end_kind == EndStart;
    e.verdict.err_char = (f.err_pos >= 0 && f.err_pos < emitted) || (!cut && f.end_kind == EndIdle);
    e.verdict.crc_err = !cut && f.end_kind == EndTerm && crc != CrcResidue;
    e.verdict.good = !(e.verdict.oversize || e.verdict.runt || e.verdict.truncated ||
                       e.verdict.err_char || e.verdict.crc_err);
    expected.push_back(e);

    exp_frames++;
    if (e.verdict.good) exp_bytes += emitted;
    if (e.verdict.crc_err) exp_crc++;
    if (e.verdict.runt) exp_runt++;
    if (e.verdict.oversize) exp_oversize++;
    if (e.verdict.err_char) exp_err++;
    if (e.verdict.truncated) exp_trunc++;
  endtask

  // driver: one xgmii word per cycle from the lane queue, time base alongside
  task automatic drive_cycle();
    logic link;
    cycle++;

    if (cycle % 4096 == 0 && step_rate != 0 && $urandom_range(0, 99) < step_rate) begin
      tb_now = tb_now + {$urandom_range(0, 1000), 16'h0} - {64'd500, 16'h0};
      tb_step++;
    end else begin
      tb_now = tb_now + TimeW'(tb_incr) + TimeW'($urandom_range(0, 3));
    end
    tb_tap = tb_tap + 2;
    tb_in.now = tb_now;
    tb_in.tap = tb_tap;
    tb_in.half_incr = tb_incr >> 1;
    tb_in.step_cnt = tb_step;
    now_hist[slot(cycle)] = tb_now;
    half_hist[slot(cycle)] = tb_incr >> 1;
    tap_hist[slot(cycle)] = tb_tap;
    step_hist[slot(cycle)] = tb_step;
    enable_hist[slot(cycle)] = cfg_seen.enable;

    link = 1'b0;
    for (int i = 0; i < 8; i++) begin
      lane_t l;
      if (lanes_q.size() > 0) l = lanes_q.pop_front();
      else l = '{data: XgmiiIdle, ctrl: 1'b1, frame: -1, is_start: 1'b0};
      rxd[8*i+:8] = l.data;
      rxc[i] = l.ctrl;
      if (l.is_start) begin
        foreach (sent[k]) begin
          if (sent[k].id == l.frame) begin
            sent[k].start_cycle = cycle;
            sent[k].start_lane = i;
          end
        end
      end
      if ((i == 0 || i == 4) && l.ctrl && l.data == XgmiiSeq) link = 1'b1;
    end
    if (link) exp_link++;

    // correction conversion, restarted by a new value while disabled
    if (cycle >= corr_ready) corr_active = corr_next;
    if (!cfg_seen.enable && cfg_seen.corr_ps != corr_source) begin
      corr_source = cfg_seen.corr_ps;
      corr_next = corr_value(cfg_seen.corr_ps);
      corr_ready = cycle + ConversionCycles;
    end

    // frames whose decision falls in this cycle
    while (sent.size() > 0 && sent[0].start_cycle >= 0 &&
           sent[0].start_cycle + DecisionLag == cycle) begin
      decide(sent.pop_front());
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      #2;
      if (rst_n) drive_cycle();
    end
  end

  // frame construction on the lane queue
  task automatic push_lane(input byte unsigned data, input logic ctrl, input int frame,
                           input logic is_start);
    lanes_q.push_back('{data: data, ctrl: ctrl, frame: frame, is_start: is_start});
  endtask

  task automatic push_idle(input int n);
    for (int i = 0; i < n; i++) push_lane(XgmiiIdle, 1'b1, -1, 1'b0);
  endtask

  // pad with idle to the start lane wanted (0 or 4) after at least min_idle idle lanes
  task automatic align_start(input int lane, input int min_idle);
    int pos;
    push_idle(min_idle);
    pos = lanes_q.size() % 8;
    while (pos != lane) begin
      push_idle(1);
      pos = (pos + 1) % 8;
    end
  endtask

  // a frame: payload of len - 4 bytes plus fcs, optionally damaged
  task automatic send_frame(input int len, input int lane, input int min_idle, input logic bad_crc,
                            input int err_pos, input end_kind_e end_kind, input int cut_at);
    frame_t f;
    logic [31:0] fcs;
    int stop;
    f.id = next_id++;
    f.start_cycle = -1;
    f.start_lane = lane;
    f.end_kind = end_kind;
    f.err_pos = err_pos;
    f.lost_tail = 0;
    if (len < 4) begin
      for (int i = 0; i < len; i++) f.bytes.push_back(byte'($urandom));
    end else begin
      for (int i = 0; i < len - 4; i++) f.bytes.push_back(byte'($urandom));
      fcs = ~crc32(f.bytes, len - 4);
      for (int i = 0; i < 4; i++) f.bytes.push_back(fcs[8*i+:8]);
    end
    if (bad_crc) f.bytes[$urandom_range(0, len - 1)] ^= 8'(1 << $urandom_range(0, 7));
    if (err_pos >= 0) f.bytes[err_pos] = XgmiiError;

    align_start(lane, min_idle);
    push_lane(XgmiiStart, 1'b1, f.id, 1'b1);
    for (int i = 0; i < 6; i++) push_lane(8'h55, 1'b0, f.id, 1'b0);
    push_lane(8'hd5, 1'b0, f.id, 1'b0);

    stop = (end_kind == EndTerm) ? len : cut_at;
    if (stop > len) stop = len;
    for (int i = 0; i < stop; i++) push_lane(f.bytes[i], (i == err_pos), f.id, 1'b0);
    while (f.bytes.size() > stop) void'(f.bytes.pop_back());
    if (end_kind == EndTerm) push_lane(XgmiiTerm, 1'b1, f.id, 1'b0);
    if (end_kind == EndIdle) push_lane(XgmiiIdle, 1'b1, f.id, 1'b0);
    sent.push_back(f);
  endtask

  // a frame cut by the next /S/: data continues up to the next start lane
  task automatic send_truncated(input int len, input int lane, input int next_lane);
    int pos;
    int extra;
    int lost;
    frame_t f;
    send_frame(len, lane, 5, 1'b0, -1, EndStart, len);
    pos = lanes_q.size() % 8;
    extra = 0;
    while (pos != next_lane) begin
      push_lane(8'hab, 1'b0, sent[$].id, 1'b0);
      sent[$].bytes.push_back(8'hab);
      pos = (pos + 1) % 8;
      extra++;
    end
    // an offset change from lane 0 to lane 4 loses the four bytes before the new /S/
    lost = (lane == 0 && next_lane == 4) ? 4 : 0;
    sent[$].lost_tail = lost;
    send_frame(64 + $urandom_range(0, 40), next_lane, 0, 1'b0, -1, EndTerm, 0);
  endtask

  task automatic link_fault_sets(input int n);
    for (int k = 0; k < n; k++) begin
      align_start(($urandom_range(0, 1) == 0) ? 0 : 4, 0);
      push_lane(XgmiiSeq, 1'b1, -1, 1'b0);
      push_lane(8'h00, 1'b0, -1, 1'b0);
      push_lane(8'h00, 1'b0, -1, 1'b0);
      push_lane(8'h01, 1'b0, -1, 1'b0);
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic wait_drain();
    while (lanes_q.size() > 0) wait_cycles(1);
    wait_cycles(40);
  endtask

  // monitor at the falling edge
  expect_t cur;
  logic in_frame;
  int word_index;
  int byte_index;
  longint verdict_due[$];
  klt_fverdict_t verdict_exp[$];
  klt_time_t last_ts;
  logic [StepCntW-1:0] last_step;

  always @(negedge clk) begin
    if (!rst_n) begin
      in_frame = 1'b0;
      verdict_due.delete();
      verdict_exp.delete();
    end else begin
      if (word_valid) begin
        if (word.sof) begin
          check(!in_frame, "sof inside a frame");
          if (expected.size() == 0) begin
            check(1'b0, "frame out with none expected");
          end else begin
            cur = expected.pop_front();
            check(start.ts == cur.ts, $sformatf("frame %0d start ts %h expected %h", cur.id,
                                                 start.ts, cur.ts));
            check(start.key == cur.key, $sformatf("frame %0d key %h expected %h", cur.id,
                                                   start.key, cur.key));
            check(start.step_cnt == cur.step_cnt, "start step count");
            check(start.port == PortW'(Port), "start port");
            check(start.upper_offset == half_hist[slot(cycle)],
                  $sformatf("frame %0d upper offset %h expected %h", cur.id, start.upper_offset,
                            half_hist[slot(cycle)]));
          end
          in_frame = 1'b1;
          word_index = 0;
          byte_index = 0;
        end
        if (in_frame) begin
          longint col_cycle;
          klt_time_t ts_exp;
          col_cycle = cur.start_cycle + 1 + word_index;
          check(cycle == cur.start_cycle + StartToWord + word_index, $sformatf(
                "frame %0d word %0d out in cycle %0d, /S/ in %0d", cur.id, word_index, cycle,
                cur.start_cycle));
          ts_exp = now_hist[slot(col_cycle)] +
              (cur.start_lane == 4 ? TimeW'(half_hist[slot(col_cycle)]) : '0) + TimeW'(cur.corr);
          check(word.ts == ts_exp, $sformatf("frame %0d word %0d ts %h expected %h", cur.id,
                                              word_index, word.ts, ts_exp));
          if (!word.sof && step_hist[slot(col_cycle)] == last_step)
            check(word.ts >= last_ts, "timestamp decreased");
          last_ts = word.ts;
          last_step = step_hist[slot(col_cycle)];
          for (int i = 0; i < int'(word.nbytes); i++) begin
            if (byte_index < cur.bytes.size()) begin
              check(word.data[8*i+:8] == cur.bytes[byte_index], $sformatf(
                    "frame %0d byte %0d: %h expected %h", cur.id, byte_index, word.data[8*i+:8],
                    cur.bytes[byte_index]));
            end
            byte_index++;
          end
          if (word.eof) begin
            check(byte_index == cur.bytes.size(), $sformatf("frame %0d has %0d bytes, expected %0d",
                                                            cur.id, byte_index, cur.bytes.size()));
            verdict_due.push_back(cycle + VerdictLag);
            verdict_exp.push_back(cur.verdict);
            in_frame = 1'b0;
            frames_checked++;
          end else begin
            check(word.nbytes == 4'd8, "short word before eof");
          end
          word_index++;
        end
      end

      if (verdict_valid) begin
        if (verdict_due.size() == 0) begin
          check(1'b0, "verdict with no frame");
        end else begin
          klt_fverdict_t v;
          check(verdict_due.pop_front() == cycle, "verdict timing");
          v = verdict_exp.pop_front();
          check(verdict == v, $sformatf("verdict %p expected %p", verdict, v));
          verdicts_checked++;
        end
      end

      begin
        logic busy_exp;
        busy_exp = 1'b0;
        foreach (sent[k]) begin
          if (sent[k].start_cycle >= 0 && sent[k].start_cycle < cycle) begin
            busy_exp = busy_exp || enable_hist[slot(cycle)];
          end
        end
        foreach (held_q[k]) begin
          if (held_q[k].start_cycle < cycle && cycle <= held_q[k].start_cycle + DecisionLag) begin
            busy_exp = busy_exp || enable_hist[slot(cycle)];
          end else if (held_q[k].accepted && held_q[k].start_cycle < cycle &&
                       cycle <= held_q[k].finish) begin
            busy_exp = 1'b1;
          end
        end
        while (held_q.size() > 0 && held_q[0].finish < cycle - 20) void'(held_q.pop_front());
        check(busy == busy_exp, $sformatf("busy %0b expected %0b", busy, busy_exp));
        if (busy) busy_cycles++;
      end

      got_frames += cnt.frame;
      got_bytes += cnt.bytes;
      got_crc += cnt.crc_err;
      got_runt += cnt.runt;
      got_oversize += cnt.oversize;
      got_err += cnt.err_char;
      got_trunc += cnt.truncated;
      got_link += cnt.link_fault;
      got_discard += cnt.discard;
    end
  end

  task automatic clear_totals();
    exp_frames = 0;
    exp_bytes = 0;
    exp_crc = 0;
    exp_runt = 0;
    exp_oversize = 0;
    exp_err = 0;
    exp_trunc = 0;
    exp_link = 0;
    exp_discard = 0;
    got_frames = 0;
    got_bytes = 0;
    got_crc = 0;
    got_runt = 0;
    got_oversize = 0;
    got_err = 0;
    got_trunc = 0;
    got_link = 0;
    got_discard = 0;
  endtask

  task automatic check_totals();
    check(got_frames == exp_frames, $sformatf("frames %0d expected %0d", got_frames, exp_frames));
    check(got_bytes == exp_bytes, $sformatf("bytes %0d expected %0d", got_bytes, exp_bytes));
    check(got_crc == exp_crc, $sformatf("crc errors %0d expected %0d", got_crc, exp_crc));
    check(got_runt == exp_runt, $sformatf("runts %0d expected %0d", got_runt, exp_runt));
    check(got_oversize == exp_oversize, $sformatf("oversize %0d expected %0d", got_oversize,
                                                  exp_oversize));
    check(got_err == exp_err, $sformatf("err_char %0d expected %0d", got_err, exp_err));
    check(got_trunc == exp_trunc, $sformatf("truncated %0d expected %0d", got_trunc, exp_trunc));
    check(got_link == exp_link, $sformatf("link faults %0d expected %0d", got_link, exp_link));
    check(got_discard == exp_discard, $sformatf("discards %0d expected %0d", got_discard,
                                                exp_discard));
    check(expected.size() == 0, $sformatf("%0d frames never came out", expected.size()));
    $display("%0d frames, %0d bytes, crc %0d, runt %0d, oversize %0d, err %0d, truncated %0d, link %0d, discard %0d",
             got_frames, got_bytes, got_crc, got_runt, got_oversize, got_err, got_trunc, got_link,
             got_discard);
  endtask

  // reset with the lane queue flushed; frames sent before it are forgotten
  task automatic apply_reset(input int n);
    rst_n = 1'b0;
    wait_cycles(n);
    lanes_q.delete();
    sent.delete();
    expected.delete();
    rxd = {8{XgmiiIdle}};
    rxc = '1;
    corr_source = '0;
    corr_active = '0;
    corr_next = '0;
    corr_ready = 0;
    held_q.delete();
    rst_n = 1'b1;
  endtask

  // tests
  task automatic test_basic();
    for (int i = 0; i < 200; i++) begin
      send_frame($urandom_range(64, 300), $urandom_range(0, 1) * 4, $urandom_range(5, 30), 1'b0,
                 -1, EndTerm, 0);
    end
  endtask

  task automatic test_lengths();
    for (int bad = 0; bad < 2; bad++) begin
      for (int lane = 0; lane <= 4; lane += 4) begin
        for (int len = 64; len < 80; len++) send_frame(len, lane, 5, bad[0], -1, EndTerm, 0);
        for (int len = 1500; len < 1508; len++) send_frame(len, lane, 5, bad[0], -1, EndTerm, 0);
      end
    end
  endtask

  task automatic test_b2b();
    for (int i = 0; i < 300; i++) begin
      send_frame($urandom_range(64, 90), $urandom_range(0, 1) * 4, 4, 1'b0, -1, EndTerm, 0);
    end
  endtask

  task automatic test_errors();
    // runts, including the shortest and an empty frame
    for (int len = 1; len < 64; len += 3) send_frame(len + 4, $urandom_range(0, 1) * 4, 5, 1'b0,
                                                      -1, EndTerm, 0);
    send_frame(4, 0, 5, 1'b0, -1, EndTerm, 0);
    send_frame(0, 4, 5, 1'b0, -1, EndTerm, 0);
    send_frame(0, 0, 5, 1'b0, -1, EndTerm, 0);
    // /E/ at every lane position
    for (int pos = 0; pos < 16; pos++) send_frame(80, pos % 2 * 4, 5, 1'b0, 20 + pos, EndTerm, 0);
    // crc errors
    for (int i = 0; i < 20; i++) send_frame($urandom_range(64, 200), i % 2 * 4, 5, 1'b1, -1,
                                            EndTerm, 0);
    // ended by idle without /T/
    for (int i = 0; i < 16; i++) send_frame(100, i % 2 * 4, 5, 1'b0, -1, EndIdle, 64 + i);
    // /S/ before /T/, every pair of alignments
    for (int i = 0; i < 16; i++) send_truncated(70 + i, (i / 2) % 2 * 4, i % 2 * 4);
    // oversize around the limit
    wait_drain();
    cfg.max_len = 14'd100;
    wait_cycles(2);
    for (int len = 96; len < 120; len++) send_frame(len, len % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
    send_frame(3000, 0, 5, 1'b0, -1, EndTerm, 0);
    wait_drain();
    cfg.max_len = 14'd16383;
    wait_cycles(2);
    send_frame(16383, 0, 5, 1'b0, -1, EndTerm, 0);
    send_frame(16384, 4, 5, 1'b0, -1, EndTerm, 0);
    send_frame(16500, 0, 5, 1'b0, -1, EndTerm, 0);
    wait_drain();
    cfg.max_len = 14'd1522;
  endtask

  task automatic test_enable();
    for (int i = 0; i < 40; i++) begin
      send_frame($urandom_range(64, 600), i % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
      wait_cycles($urandom_range(0, 60));
      if (i % 5 == 2) cfg.enable = !cfg.enable;
      if (i % 7 == 3) cfg.max_len = 14'($urandom_range(64, 400));
    end
    wait_drain();
    cfg.enable = 1'b1;
    cfg.max_len = 14'd1522;
  endtask

  task automatic test_link_fault();
    for (int i = 0; i < 30; i++) begin
      link_fault_sets($urandom_range(1, 5));
      send_frame($urandom_range(64, 120), i % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
      if (i % 3 == 0) begin
        // both lanes of one word
        align_start(0, 0);
        push_lane(XgmiiSeq, 1'b1, -1, 1'b0);
        push_idle(3);
        push_lane(XgmiiSeq, 1'b1, -1, 1'b0);
        push_idle(3);
      end
    end
  endtask

  task automatic set_correction(input logic signed [31:0] ps);
    wait_drain();
    cfg.enable = 1'b0;
    wait_cycles(5);
    cfg.corr_ps = ps;
    wait_cycles(ConversionCycles + 5);
    cfg.enable = 1'b1;
    wait_cycles(2);
  endtask

  task automatic test_correction();
    logic signed [31:0] values[$];
    values = '{32'sd1, -32'sd1, 32'sd7, -32'sd7, 32'sd8, 32'sd1000, -32'sd1000, 32'sd123456,
               -32'sd987654, 32'sh7fffffff, 32'sh80000000, 32'sh80000001, 32'sd15625, -32'sd15625};
    for (int i = 0; i < 30; i++) values.push_back($urandom);
    foreach (values[i]) begin
      set_correction(values[i]);
      send_frame(64, i % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
      send_frame(200, (i + 1) % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
    end
    // a write while enabled has no effect until the port is disabled
    wait_drain();
    cfg.corr_ps = 32'sd5555;
    for (int i = 0; i < 10; i++) send_frame(100, i % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
    wait_drain();
    cfg.enable = 1'b0;
    wait_cycles(ConversionCycles + 5);
    cfg.enable = 1'b1;
    for (int i = 0; i < 10; i++) send_frame(100, i % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
    // written while a frame accepted before the disable is still arriving: the
    // new value is taken at the end of that frame
    wait_drain();
    send_frame(1500, 0, 5, 1'b0, -1, EndTerm, 0);
    wait_cycles(30);
    cfg.enable = 1'b0;
    wait_cycles(2);
    cfg.corr_ps = 32'sd777;
    wait_drain();
    wait_cycles(ConversionCycles + 200);
    cfg.enable = 1'b1;
    for (int i = 0; i < 4; i++) send_frame(100, i % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
    // enabled again before the conversion ends: frames are discarded until it does
    wait_drain();
    cfg.enable = 1'b0;
    wait_cycles(3);
    cfg.corr_ps = -32'sd4444;
    wait_cycles(3);
    cfg.enable = 1'b1;
    for (int i = 0; i < 20; i++) send_frame(64, i % 2 * 4, 4, 1'b0, -1, EndTerm, 0);
  endtask

  // a disabled port under line-rate traffic is never busy
  task automatic test_disabled();
    int unsigned busy_before;
    wait_drain();
    cfg.enable = 1'b0;
    wait_cycles(2);
    busy_before = busy_cycles;
    for (int i = 0; i < 300; i++) begin
      send_frame($urandom_range(0, 100), $urandom_range(0, 1) * 4, 4, 1'b0, -1, EndTerm, 0);
    end
    wait_drain();
    check(busy_cycles == busy_before, $sformatf("busy in %0d cycles while disabled",
                                                busy_cycles - busy_before));
    cfg.enable = 1'b1;
    for (int i = 0; i < 20; i++) send_frame(64 + i, i % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
  endtask

  task automatic test_init();
    init_done = 1'b0;
    for (int i = 0; i < 20; i++) send_frame(64 + i, i % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
    wait_cycles(100);
    init_done = 1'b1;
    for (int i = 0; i < 20; i++) send_frame(64 + i, i % 2 * 4, 5, 1'b0, -1, EndTerm, 0);
  endtask

  task automatic random_traffic(input int n);
    int r;
    for (int i = 0; i < n; i++) begin
      r = $urandom_range(0, 99);
      if (r < 60) send_frame($urandom_range(60, 400), $urandom_range(0, 1) * 4,
                             $urandom_range(4, 12), 1'b0, -1, EndTerm, 0);
      else if (r < 68) send_frame($urandom_range(60, 400), $urandom_range(0, 1) * 4, 4, 1'b1, -1,
                                  EndTerm, 0);
      else if (r < 74) send_frame($urandom_range(5, 63), $urandom_range(0, 1) * 4, 4, 1'b0, -1,
                                  EndTerm, 0);
      else if (r < 80) send_frame(200, $urandom_range(0, 1) * 4, 4, 1'b0, $urandom_range(0, 199),
                                  EndTerm, 0);
      else if (r < 85) send_truncated($urandom_range(64, 200), $urandom_range(0, 1) * 4,
                                      $urandom_range(0, 1) * 4);
      else if (r < 88) send_frame(200, $urandom_range(0, 1) * 4, 4, 1'b0, -1, EndIdle,
                                  $urandom_range(1, 199));
      else if (r < 93) link_fault_sets($urandom_range(1, 3));
      else if (r < 96) cfg.max_len = 14'($urandom_range(64, 1600));
      else cfg.enable = ($urandom_range(0, 3) != 0);
      if (lanes_q.size() > 4000) wait_cycles(400);
    end
    cfg.enable = 1'b1;
  endtask

  task automatic test_reset();
    random_traffic(200);
    wait_cycles(37);
    apply_reset(3);
    clear_totals();
    random_traffic(200);
    wait_cycles(50);
    apply_reset(1);
    clear_totals();
    random_traffic(100);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    checks = 0;
    errors = 0;
    frames_checked = 0;
    verdicts_checked = 0;
    held_q.delete();
    busy_cycles = 0;
    next_id = 0;
    cycle = 0;
    check(crc32_known_answer(), "reference crc-32 against its check value");
    tb_now = {64'd1_000_000, 16'h0};
    tb_tap = 32'hffff_f000;
    tb_step = '0;
    tb_incr = 32'd167772;
    step_rate = 0;
    tb_in = '0;
    rxd = {8{XgmiiIdle}};
    rxc = '1;
    cfg.enable = 1'b1;
    cfg.max_len = 14'd1522;
    cfg.corr_ps = '0;
    corr_source = '0;
    corr_active = '0;
    corr_next = '0;
    corr_ready = 0;
    init_done = 1'b1;
    clear_totals();
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);

    case (test_name)
      "basic": test_basic();
      "lengths": test_lengths();
      "b2b": test_b2b();
      "errors": test_errors();
      "enable": test_enable();
      "link_fault": test_link_fault();
      "correction": test_correction();
      "init": test_init();
      "disabled": test_disabled();
      "reset": test_reset();
      "random": begin
        step_rate = 30;
        set_correction(32'sd2500);
        random_traffic(3000);
      end
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    wait_drain();
    check_totals();
    check(busy_cycles > 0, "busy never seen");
    $display("%0d checks, %0d errors, %0d frames and %0d verdicts compared, busy in %0d cycles",
             checks, errors, frames_checked, verdicts_checked, busy_cycles);
    if (errors == 0 && checks > 0 && frames_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
