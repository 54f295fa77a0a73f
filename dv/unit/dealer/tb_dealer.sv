module tb_dealer;
  import klt_pkg::*;

`ifdef KLT_REDUCED
  localparam klt_cfg_t Cfg = KltCfgReduced;
`else
  localparam klt_cfg_t Cfg = KltCfgFull;
`endif
  localparam int Lanes = GroupLanes;
  localparam int Words = Cfg.DealBufBytes / 8;
  localparam int WaitLimit = Cfg.PayloadBufDepth - 2;
  localparam int CommitDelay = 20;
  localparam int FrameSlots = Cfg.PayloadBufDepth / 8;
  localparam int FloorColumns = 2 * Cfg.FePipeDepth + 2;
  localparam int ResetMaxLen = 16383;

  class frame_c;
    int id;
    byte unsigned bytes[$];
    int len;
    int nwords;
    int session;
    logic [63:0] data[$];
    klt_time_t ts[$];
    klt_fstart_t start;
    klt_fverdict_t verdict;
    longint arrival[$];
    longint s;
    longint eof_arrival;
    longint verdict_arrival;
    bit counted;
    bit decided;
    bit placed;
    bit tcp;
    int hash;
    int parser;
    int reserve;
    bit room_ok[Lanes];
    bit wait_ok[Lanes];
    bit slot_ok[Lanes];
    int held[Lanes];
    longint decision;
    longint pair_cycle;
    int started;
    longint sof_start;
    longint eof_start;
    longint verdict_shown;

    function new(int id_value);
      id = id_value;
      s = -1;
      eof_arrival = -1;
      verdict_arrival = -1;
      decision = -1;
      pair_cycle = -1;
      sof_start = -1;
      eof_start = -1;
      verdict_shown = -1;
      session = -1;
      parser = -1;
    endfunction
  endclass

  // dut
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  klt_tb_out_t tb_in;
  klt_port_cfg_t cfg;
  logic mode_req;
  logic mode;
  logic [Lanes-1:0] fe_word_valid;
  klt_fword_t [Lanes-1:0] fe_word;
  klt_fstart_t [Lanes-1:0] fe_start;
  logic [Lanes-1:0] fe_verdict_valid;
  klt_fverdict_t [Lanes-1:0] fe_verdict;
  logic [Lanes-1:0] fe_busy;
  klt_fwide_t wide_blocks;
  klt_fstart_t wide_start;
  logic [1:0] wide_verdict_valid;
  klt_fverdict_t [1:0] wide_verdict;
  logic wide_busy;
  logic [Lanes-1:0] word_valid;
  klt_fword_t [Lanes-1:0] word;
  klt_fstart_t [Lanes-1:0] start;
  logic [Lanes-1:0] verdict_valid;
  klt_fverdict_t [Lanes-1:0] verdict;
  klt_deal_wm_t [Lanes-1:0] wm;
  logic [Lanes-1:0] parser_busy;
  logic [Lanes-1:0][15:0] parser_level;
  klt_deal_cnt_t cnt;

  always #5 clk = !clk;

  klt_port_dealer #(
      .Cfg  (Cfg),
      .Group(1)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .tb_i                (tb_in),
      .cfg_i               (cfg),
      .mode_req_i          (mode_req),
      .mode_o              (mode),
      .fe_word_valid_i     (fe_word_valid),
      .fe_word_i           (fe_word),
      .fe_start_i          (fe_start),
      .fe_verdict_valid_i  (fe_verdict_valid),
      .fe_verdict_i        (fe_verdict),
      .fe_busy_i           (fe_busy),
      .wide_blocks_i       (wide_blocks),
      .wide_start_i        (wide_start),
      .wide_verdict_valid_i(wide_verdict_valid),
      .wide_verdict_i      (wide_verdict),
      .wide_busy_i         (wide_busy),
      .word_valid_o        (word_valid),
      .word_o              (word),
      .start_o             (start),
      .verdict_valid_o     (verdict_valid),
      .verdict_o           (verdict),
      .wm_o                (wm),
      .parser_busy_i       (parser_busy),
      .parser_level_i      (parser_level),
      .cnt_o               (cnt)
  );

  // run state
  string test_name;
  int unsigned seed;
  int unsigned checks;
  int unsigned errors;
  longint cycle;
  longint release_cycle;
  int verdict_delay;
  int fe_latency;
  int next_id;
  bit in_reset;
  bit random_busy;
  bit wide_garbage;
  bit model_mode;
  klt_key_t tap;
  klt_key_t tap_at[longint];
  int max_len_at[longint];

  // wide stream: one entry per lane, null for an idle lane
  frame_c slot_frame[$];
  int slot_word[$];
  int last_sof_slot;

  // model state
  frame_c frames[$];
  frame_c pairing[$];
  frame_c queue[Lanes][$];
  frame_c verdict_due[$];
  longint last_eof_start[Lanes];
  frame_c last_on_parser[Lanes];
  frame_c shown_frame[Lanes][$];
  int shown_word[Lanes][$];
  longint shown_cycle[Lanes][$];
  klt_fstart_t last_start[Lanes];
  bit start_seen[Lanes];
  int dealt_at[longint];
  bit drop_at[longint];
  longint last_pair;
  longint last_sof_start[Lanes];
  int level_now[Lanes];
  int level_at[longint][Lanes];
  int commit_words[longint][Lanes];
  int level_extra;
  int level_bias[Lanes];

  // totals
  int placed_total;
  int dropped_total;
  int dealt_count[Lanes];
  int dut_drop_count;
  int dut_dealt_count[Lanes];
  int frames_done;
  int dut_deal_at[longint];
  int dut_sofs[Lanes];
  int session_parser[int];

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit key_before(klt_key_t a, klt_key_t b);
    klt_key_t difference;
    difference = a - b;
    return difference[KeyW-1];
  endfunction

  // ---------------------------------------------------------------- frames

  function automatic void put16(ref byte unsigned bytes[$], input int value);
    bytes.push_back(byte'(value >> 8));
    bytes.push_back(byte'(value));
  endfunction

  function automatic void put32(ref byte unsigned bytes[$], input logic [31:0] value);
    for (int k = 3; k >= 0; k--) bytes.push_back(value[8*k+:8]);
  endfunction

  // an ethernet frame with up to two vlan tags and an ipv4 header of ihl words, cut or padded
  // to len bytes including the fcs
  function automatic frame_c make_ip(int len, int tags, int ihl, int proto, logic [31:0] source,
                                     logic [31:0] destination, int source_port,
                                     int destination_port, bit fragment);
    frame_c f;
    byte unsigned bytes[$];
    f = new(next_id++);
    for (int k = 0; k < 12; k++) bytes.push_back(byte'($urandom));
    for (int tag = 0; tag < tags; tag++) begin
      put16(bytes, ($urandom_range(0, 1) == 0) ? 16'h8100 : 16'h88a8);
      put16(bytes, $urandom_range(0, 4095));
    end
    put16(bytes, 16'h0800);
    bytes.push_back(byte'({4'd4, 4'(ihl)}));
    bytes.push_back(8'h00);
    put16(bytes, len - 18 - 4 * tags);
    put16(bytes, $urandom_range(0, 65535));
    if (fragment)
      put16(bytes, ($urandom_range(0, 1) == 0) ? 16'h2000 : 16'h0000 | 16'($urandom_range(1, 8191
            )));
    else put16(bytes, ($urandom_range(0, 1) == 0) ? 16'h4000 : 16'h0000);
    bytes.push_back(8'd64);
    bytes.push_back(byte'(proto));
    put16(bytes, $urandom_range(0, 65535));
    put32(bytes, source);
    put32(bytes, destination);
    for (int k = 0; k < 4 * (ihl - 5); k++) bytes.push_back(byte'($urandom));
    put16(bytes, source_port);
    put16(bytes, destination_port);
    while (bytes.size() < len) bytes.push_back(byte'($urandom));
    while (bytes.size() > len) void'(bytes.pop_back());
    f.bytes = bytes;
    return f;
  endfunction

  function automatic frame_c make_raw(int len);
    frame_c f;
    f = new(next_id++);
    for (int k = 0; k < len; k++) f.bytes.push_back(byte'($urandom));
    if (len >= 14 && $urandom_range(0, 1) == 0) begin
      f.bytes[12] = 8'h86;
      f.bytes[13] = 8'hdd;
    end
    return f;
  endfunction

  function automatic frame_c make_tcp(int len, int session, logic [31:0] source,
                                      logic [31:0] destination, int source_port,
                                      int destination_port, int tags, int ihl);
    frame_c f;
    f = make_ip(len, tags, ihl, 6, source, destination, source_port, destination_port, 1'b0);
    f.session = session;
    return f;
  endfunction

  function automatic frame_c make_udp(int len);
    return make_ip(
        len,
        $urandom_range(
            0, 2
        ),
        5,
        17,
        $urandom,
        $urandom,
        $urandom_range(
            0, 65535
        ),
        $urandom_range(
            0, 65535
        ),
        1'b0
    );
  endfunction

  // ---------------------------------------------------------------- stream

  function automatic void finish_frame(frame_c f);
    f.len = f.bytes.size();
    f.nwords = (f.len + 7) / 8;
    for (int j = 0; j < f.nwords; j++) begin
      logic [63:0] value;
      value = {$urandom, $urandom};
      for (int k = 0; k < 8; k++) begin
        if (8 * j + k < f.len) value[8*k+:8] = f.bytes[8*j+k];
      end
      f.data.push_back(value);
      f.ts.push_back({$urandom, $urandom, 16'($urandom)});
    end
    f.start.ts = {$urandom, $urandom, 16'($urandom)};
    f.start.step_cnt = 8'($urandom);
    f.start.port = 3'd4;
    f.start.upper_offset = $urandom;
    f.verdict = klt_fverdict_t'($urandom);
  endfunction

  // idle lanes, the /S/ lane, then the frame's blocks; a second frame start in one cycle is
  // pushed to the next cycle
  function automatic void add_frame(frame_c f, int idle);
    finish_frame(f);
    for (int k = 0; k < idle; k++) begin
      slot_frame.push_back(null);
      slot_word.push_back(0);
    end
    while ((slot_frame.size() + 1) / Lanes == last_sof_slot / Lanes) begin
      slot_frame.push_back(null);
      slot_word.push_back(0);
    end
    slot_frame.push_back(null);
    slot_word.push_back(0);
    last_sof_slot = slot_frame.size();
    for (int j = 0; j < f.nwords; j++) begin
      slot_frame.push_back(f);
      slot_word.push_back(j);
    end
  endfunction

  // idle lanes for line rate: the wire carries len + 20 bytes per frame on average
  int deficit;

  function automatic int line_rate_idle(int len);
    int lanes;
    int idle;
    lanes = (len + 7) / 8 + 1;
    idle  = 1;
    if (deficit + 8 * (lanes + idle) - (len + 20) < -4) idle = 2;
    deficit += 8 * (lanes + idle) - (len + 20);
    return idle;
  endfunction

  // ---------------------------------------------------------------- model

  function automatic bit vlan_type(int value);
    return value == 16'h8100 || value == 16'h88a8;
  endfunction

  function automatic int byte_at(frame_c f, int k);
    return (k < f.len) ? int'(f.bytes[k]) : 0;
  endfunction

  function automatic void classify(frame_c f);
    int e;
    int ethertype;
    int ihl;
    int t;
    logic [31:0] source;
    logic [31:0] destination;
    logic [15:0] source_port;
    logic [15:0] destination_port;
    logic [1:0] h;
    f.tcp = 1'b0;
    f.hash = 0;
    e = 14;
    ethertype = byte_at(f, 12) * 256 + byte_at(f, 13);
    if (vlan_type(ethertype)) begin
      e = 18;
      ethertype = byte_at(f, 16) * 256 + byte_at(f, 17);
      if (vlan_type(ethertype)) begin
        e = 22;
        ethertype = byte_at(f, 20) * 256 + byte_at(f, 21);
      end
    end
    ihl = byte_at(f, e) % 16;
    t   = e + 4 * ihl;
    if (ethertype != 16'h0800 || byte_at(f, e) / 16 != 4 || ihl < 5) return;
    if ((byte_at(f, e + 6) & 8'h3f) != 0 || byte_at(f, e + 7) != 0) return;
    if (byte_at(f, e + 9) != 6 || t + 3 > 85 || f.len < t + 4) return;
    for (int k = 0; k < 4; k++) begin
      source[31-8*k-:8] = 8'(byte_at(f, e + 12 + k));
      destination[31-8*k-:8] = 8'(byte_at(f, e + 16 + k));
    end
    source_port = 16'(byte_at(f, t) * 256 + byte_at(f, t + 1));
    destination_port = 16'(byte_at(f, t + 2) * 256 + byte_at(f, t + 3));
    for (int k = 0; k < 2; k++) begin
      h[k] = 1'b0;
      for (int j = 0; j < 16; j++) h[k] ^= source[2*j+k] ^ destination[2*j+k];
      for (int j = 0; j < 8; j++) h[k] ^= source_port[2*j+k] ^ destination_port[2*j+k];
    end
    f.tcp  = 1'b1;
    f.hash = int'(h);
  endfunction

  function automatic int max_len_of(longint c);
    if (c < release_cycle || !max_len_at.exists(c)) return ResetMaxLen;
    return max_len_at[c];
  endfunction

  // words of a frame presented before cycle c; they are started in consecutive cycles
  function automatic int presented_before(frame_c f, longint c);
    longint count;
    if (f.sof_start == -1) return 0;
    count = c - 3 - f.sof_start;
    if (count < 0) return 0;
    if (count > f.started) return f.started;
    return int'(count);
  endfunction

  function automatic void decide(frame_c f, longint d);
    int peak;
    int used[Lanes];
    int held[Lanes];
    int wait_cycles[Lanes];
    int slots[Lanes];
    bit fits[Lanes];
    int offered;
    peak = 0;
    for (longint c = d - 34; c <= d - 3; c++) if (max_len_of(c) > peak) peak = max_len_of(c);
    f.reserve = peak / 8 + 1;
    for (int i = 0; i < Lanes; i++) begin
      used[i] = 0;
      held[i] = 0;
      wait_cycles[i] = 0;
      slots[i] = 0;
      for (int n = 0; n < queue[i].size(); n++) begin
        frame_c g;
        g = queue[i][n];
        if (g.eof_arrival == -1 || g.eof_arrival >= d) begin
          used[i] += g.reserve;
          wait_cycles[i] += g.reserve;
        end else begin
          used[i] += g.nwords;
          wait_cycles[i] += g.nwords;
        end
        used[i] -= g.started;
        foreach (g.arrival[w]) if (g.arrival[w] <= d - 7) held[i]++;
        held[i] -= g.started;
        wait_cycles[i] -= presented_before(g, d);
        if (g.verdict_shown == -1) slots[i]++;
      end
    end
    for (int i = 0; i < Lanes; i++) begin
      wait_cycles[i] += int'(parser_level[i]) + f.reserve;
      fits[i] = Words - used[i] >= f.reserve && wait_cycles[i] <= WaitLimit &&
          slots[i] < FrameSlots;
      f.room_ok[i] = Words - used[i] >= f.reserve;
      f.wait_ok[i] = wait_cycles[i] <= WaitLimit;
      f.slot_ok[i] = slots[i] < FrameSlots;
      f.held[i] = held[i];
    end
    classify(f);
    // a tcp segment goes to parser h only, any other frame to the lowest held figure among the
    // parsers it fits, the lowest index on a tie
    offered = -1;
    if (f.tcp) begin
      if (fits[f.hash]) offered = f.hash;
    end else begin
      for (int i = 0; i < Lanes; i++) begin
        if (fits[i] && (offered == -1 || held[i] < held[offered])) offered = i;
      end
    end
    f.decided = 1'b1;
    f.decision = d;
    f.parser = offered;
    f.placed = offered != -1;
    if (f.placed) begin
      queue[offered].push_back(f);
      dealt_at[d+1] = offered;
      placed_total++;
      dealt_count[offered]++;
    end else begin
      drop_at[d+1] = 1'b1;
      dropped_total++;
    end
  endfunction

  function automatic void model_cycle(longint t);
    // decisions
    foreach (frames[n]) begin
      if (frames[n].counted && !frames[n].decided && frames[n].s == t - 5) decide(frames[n], t);
    end

    // pairing, one per cycle, in frame order
    if (pairing.size() != 0) begin
      frame_c f;
      f = pairing[0];
      if (f.decided && f.decision <= t - 1 && f.verdict_arrival != -1 &&
          f.verdict_arrival <= t - 1 && last_pair <= t - 1) begin
        f.pair_cycle = t;
        last_pair = t;
        void'(pairing.pop_front());
        if (!f.placed) frames_done++;
      end
    end

    // readers
    for (int i = 0; i < Lanes; i++) begin
      frame_c f;
      f = null;
      for (int n = 0; n < queue[i].size(); n++) begin
        if (f == null && queue[i][n].started < queue[i][n].nwords) f = queue[i][n];
      end
      if (f != null && f.arrival.size() > f.started && f.arrival[f.started] + 7 <= t) begin
        bit go;
        go = 1'b1;
        if (f.started == 0) begin
          if (t < last_eof_start[i] + 2 || t < last_sof_start[i] + 10) go = 1'b0;
          if (last_on_parser[i] != null && (last_on_parser[i].pair_cycle == -1 ||
                                             last_on_parser[i].pair_cycle > t - 1))
            go = 1'b0;
        end
        if (go) begin
          if (f.started == 0) begin
            f.sof_start = t;
            last_sof_start[i] = t;
          end
          shown_frame[i].push_back(f);
          shown_word[i].push_back(f.started);
          shown_cycle[i].push_back(t + 3);
          f.started++;
          if (f.started == f.nwords) begin
            f.eof_start = t;
            last_eof_start[i] = t;
            last_on_parser[i] = f;
          end
        end
      end
    end

    // verdicts to the parsers, one per cycle in frame order
    for (int i = 0; i < Lanes; i++) begin
      for (int n = 0; n < queue[i].size(); n++) begin
        frame_c f;
        f = queue[i][n];
        if (f.verdict_shown != -1) continue;
        if (f.eof_start != -1 && f.eof_start + 3 <= t - 1 && f.pair_cycle != -1 &&
            f.pair_cycle <= t - 2) begin
          f.verdict_shown = t;
          frames_done++;
        end
        break;
      end
    end
  endfunction

  function automatic bit model_busy(longint t);
    foreach (frames[n]) begin
      frame_c f;
      f = frames[n];
      if (!f.counted || f.s >= t) continue;
      if (f.decided && f.placed && f.verdict_shown != -1 && f.verdict_shown < t) continue;
      if (f.decided && !f.placed && f.pair_cycle != -1 && f.pair_cycle < t) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic klt_key_t expected_hint(int i, longint t);
    klt_key_t hint;
    if (t < release_cycle + 3) return '0;
    hint = tap_at[t-3] - klt_key_t'(FloorColumns);
    foreach (frames[n]) begin
      frame_c f;
      bit undealt;
      bit queued;
      f = frames[n];
      if (!f.counted) continue;
      undealt = f.s >= t - 9 && f.s <= t - 4;
      queued = f.placed && f.parser == i && f.s <= t - 8 &&
          (f.sof_start == -1 || f.sof_start + 3 >= t - 1);
      if (undealt || queued) begin
        if (key_before(f.start.key, hint)) hint = f.start.key;
      end
    end
    return hint;
  endfunction

  // drop retired frames to keep the model small
  function automatic void retire(longint t);
    while (frames.size() != 0) begin
      frame_c f;
      bit finished;
      f = frames[0];
      finished = f.placed ? f.verdict_shown != -1 && f.verdict_shown < t - 2 &&
          f.sof_start + 3 < t - 2 : f.pair_cycle != -1;
      if (f.s != -1 && f.s < t - 20 && f.decided && finished) begin
        void'(frames.pop_front());
      end else break;
    end
    for (int i = 0; i < Lanes; i++) begin
      while (queue[i].size() != 0 && queue[i][0].verdict_shown != -1 &&
             queue[i][0].verdict_shown < t - 1) begin
        void'(queue[i].pop_front());
      end
    end
  endfunction

  function automatic void model_reset();
    dealt_at.delete();
    drop_at.delete();
    level_at.delete();
    commit_words.delete();
    frames.delete();
    pairing.delete();
    verdict_due.delete();
    slot_frame.delete();
    slot_word.delete();
    last_sof_slot = -8;
    last_pair = -1;
    for (int i = 0; i < Lanes; i++) begin
      queue[i].delete();
      shown_frame[i].delete();
      shown_word[i].delete();
      shown_cycle[i].delete();
      last_eof_start[i] = -100;
      last_sof_start[i] = -100;
      level_now[i] = 0;
      last_on_parser[i] = null;
      start_seen[i] = 1'b0;
    end
    model_mode = 1'b0;
  endfunction

  // ---------------------------------------------------------------- cycle

  function automatic klt_fword_t random_word();
    klt_fword_t value;
    value = {$urandom, $urandom, $urandom, $urandom, $urandom};
    return value;
  endfunction

  function automatic void drive_lanes();
    for (int i = 0; i < Lanes; i++) begin
      fe_word_valid[i] = 1'($urandom);
      fe_word[i] = random_word();
      fe_start[i] = klt_fstart_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      fe_verdict_valid[i] = 1'($urandom);
      fe_verdict[i] = klt_fverdict_t'($urandom);
    end
  endfunction

  function automatic void drive_wide(longint t);
    bit any_sof;
    frame_c due[$];
    wide_blocks = '0;
    wide_start = klt_fstart_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    any_sof = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) wide_blocks.block[lane] = random_word();
    if (model_mode && !in_reset) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        frame_c f;
        int j;
        if (slot_frame.size() == 0) break;
        f = slot_frame.pop_front();
        j = slot_word.pop_front();
        if (f == null) continue;
        wide_blocks.valid[lane] = 1'b1;
        wide_blocks.block[lane].sof = j == 0;
        wide_blocks.block[lane].eof = j == f.nwords - 1;
        wide_blocks.block[lane].nbytes = (j == f.nwords - 1) ? 4'(f.len - 8 * j) : 4'd8;
        wide_blocks.block[lane].data = f.data[j];
        wide_blocks.block[lane].ts = f.ts[j];
        f.arrival.push_back(t);
        if (j == 0) begin
          f.s = t;
          f.counted = 1'b1;
          f.start.key = tap - klt_key_t'(2 * fe_latency) + klt_key_t'(lane >= 2);
          wide_start = f.start;
          frames.push_back(f);
          pairing.push_back(f);
          any_sof = 1'b1;
        end
        if (j == f.nwords - 1) begin
          f.eof_arrival = t;
          f.verdict_arrival = t + verdict_delay;
          verdict_due.push_back(f);
        end
      end
    end else if (wide_garbage) begin
      wide_blocks.valid = 4'($urandom);
    end
    wide_verdict_valid = '0;
    wide_verdict = {klt_fverdict_t'($urandom), klt_fverdict_t'($urandom)};
    while (verdict_due.size() != 0 && verdict_due[0].verdict_arrival == t) begin
      due.push_back(verdict_due.pop_front());
    end
    check(due.size() <= 2, "more than two verdicts in one cycle");
    foreach (due[n]) begin
      if (n < 2) begin
        wide_verdict_valid[n] = 1'b1;
        wide_verdict[n] = due[n].verdict;
      end
    end
    if (!model_mode && wide_garbage) wide_verdict_valid = 2'($urandom);
    wide_busy = slot_frame.size() != 0 || verdict_due.size() != 0 || due.size() != 0 ||
        (random_busy && $urandom_range(0, 3) == 0);
  endfunction

  function automatic void check_outputs(longint t);
    if (!model_mode || in_reset) begin
      for (int i = 0; i < Lanes; i++) begin
        check(
            word_valid[i] === fe_word_valid[i] && word[i] === fe_word[i] &&
              start[i] === fe_start[i] && verdict_valid[i] === fe_verdict_valid[i] &&
              verdict[i] === fe_verdict[i],
            $sformatf("parser %0d pass-through", i));
        check(wm[i].hold === 1'b0, "hold at 25G");
      end
      check(cnt === '0, "counters at 25G");
    end else begin
      for (int i = 0; i < Lanes; i++) begin
        bit shown;
        shown = shown_cycle[i].size() != 0 && shown_cycle[i][0] == t;
        check(word_valid[i] === shown, $sformatf(
              "parser %0d word valid %0b, expected %0b", i, word_valid[i], shown));
        if (shown) begin
          frame_c f;
          int j;
          klt_fword_t expected;
          f = shown_frame[i].pop_front();
          j = shown_word[i].pop_front();
          void'(shown_cycle[i].pop_front());
          expected.sof = j == 0;
          expected.eof = j == f.nwords - 1;
          expected.nbytes = expected.eof ? 4'(f.len - 8 * j) : 4'd8;
          expected.data = f.data[j];
          expected.ts = f.ts[j];
          check(word[i] === expected, $sformatf("parser %0d frame %0d word %0d", i, f.id, j));
          level_now[i]++;
          check(level_now[i] <= Cfg.PayloadBufDepth, $sformatf(
                "parser %0d holds %0d words, beyond its payload buffer", i, level_now[i]));
          if (expected.eof) begin
            if (!commit_words.exists(t + CommitDelay)) begin
              for (int k = 0; k < Lanes; k++) commit_words[t+CommitDelay][k] = 0;
            end
            commit_words[t+CommitDelay][i] += f.nwords;
          end
          if (j == 0) begin
            last_start[i] = f.start;
            start_seen[i] = 1'b1;
          end
          if (f.session >= 0) begin
            if (!session_parser.exists(f.session)) session_parser[f.session] = i;
            check(session_parser[f.session] == i, $sformatf("session %0d on two parsers", f.session
                  ));
          end
        end
        if (start_seen[i]) check(start[i] === last_start[i], $sformatf("parser %0d start", i));
        begin
          bit due_now;
          klt_fverdict_t expected_verdict;
          due_now = 1'b0;
          expected_verdict = '0;
          for (int n = 0; n < queue[i].size(); n++) begin
            if (queue[i][n].verdict_shown == t) begin
              due_now = 1'b1;
              expected_verdict = queue[i][n].verdict;
            end
          end
          check(verdict_valid[i] === due_now, $sformatf(
                "parser %0d verdict valid %0b, expected %0b", i, verdict_valid[i], due_now));
          if (due_now) check(verdict[i] === expected_verdict, $sformatf("parser %0d verdict", i));
        end
        check(wm[i].hold === 1'b1, "hold at 100G");
        check(cnt.dealt[i] === (dealt_at.exists(t) && dealt_at[t] == i), $sformatf("dealt[%0d]", i
              ));
        if (cnt.dealt[i] === 1'b1) dut_dealt_count[i]++;
        if (cnt.dealt[i] === 1'b1) dut_deal_at[t] = i;
        if (word_valid[i] === 1'b1 && word[i].sof === 1'b1) dut_sofs[i]++;
      end
      check(cnt.drop === drop_at.exists(t), "drop count");
      if (cnt.drop === 1'b1) dut_drop_count++;
      if (cnt.drop === 1'b1) dut_deal_at[t] = -1;
    end
    for (int i = 0; i < Lanes; i++) begin
      klt_key_t expected;
      expected = in_reset ? '0 : expected_hint(i, t);
      check(wm[i].key === expected, $sformatf(
            "parser %0d hint %h, expected %h", i, wm[i].key, expected));
    end
    check(mode === model_mode, $sformatf("mode %0b, expected %0b", mode, model_mode));
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      #1;
      cycle++;
      tap = tap + 2;
      tb_in.tap = tap;
      tap_at[cycle] = tap;
      if (!rst_n && !in_reset) in_reset = 1'b1;
      drive_lanes();
      drive_wide(cycle);
      if (random_busy) begin
        fe_busy = ($urandom_range(0, 2) == 0) ? 4'($urandom) : '0;
        parser_busy = ($urandom_range(0, 2) == 0) ? 4'($urandom) : '0;
      end else begin
        fe_busy = '0;
        parser_busy = '0;
      end
      for (int i = 0; i < Lanes; i++) begin
        int level;
        level = level_extra + level_bias[i];
        if (level_at.exists(cycle - 2)) level += level_at[cycle-2][i];
        parser_level[i] = 16'(level);
      end
      if (!in_reset) model_cycle(cycle);
      #3;
      check_outputs(cycle);
      for (int i = 0; i < Lanes; i++) begin
        if (commit_words.exists(cycle)) level_now[i] -= commit_words[cycle][i];
        level_at[cycle][i] = level_now[i];
      end
      if (!model_mode || in_reset) begin
        drive_lanes();
        #1;
        for (int i = 0; i < Lanes; i++) begin
          check(
              word_valid[i] === fe_word_valid[i] && word[i] === fe_word[i] &&
                start[i] === fe_start[i] && verdict_valid[i] === fe_verdict_valid[i] &&
                verdict[i] === fe_verdict[i],
              $sformatf("parser %0d pass-through in cycle", i));
        end
      end
      max_len_at[cycle] = int'(cfg.max_len);
      if (!in_reset) begin
        if (mode_req != model_mode && fe_busy == '0 && !wide_busy && parser_busy == '0 &&
            !model_busy(
                cycle
            )) begin
          model_mode = mode_req;
        end
        retire(cycle);
      end
    end
  end

  // ---------------------------------------------------------------- sequences

  // sequences change inputs two time units after the clock edge, like the cycle process
  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  task automatic enter_wide();
    mode_req = 1'b1;
    while (!model_mode) step();
    step();
    deficit = 0;
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((slot_frame.size() != 0 || model_busy(
        cycle
    )) && guard < 200000) begin
      step();
      guard++;
    end
    wait_cycles(8);
    check(guard < 200000, "drain timed out");
  endtask

  task automatic do_reset(int cycles_low);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    in_reset = 1'b1;
    // increments due from now on are lost with the counter register
    foreach (dealt_at[c]) begin
      if (c >= cycle) begin
        dealt_count[dealt_at[c]]--;
        placed_total--;
      end
    end
    foreach (drop_at[c]) begin
      if (c >= cycle) dropped_total--;
    end
    model_reset();
    wait_cycles(cycles_low);
    #2;
    rst_n = 1'b1;
    release_cycle = cycle;
    in_reset = 1'b0;
  endtask

  task automatic report_drops(string what, int expected_drops);
    $display("%s: %0d frames placed, %0d dropped (parsers %0d %0d %0d %0d)", what, placed_total,
             dropped_total, dealt_count[0], dealt_count[1], dealt_count[2], dealt_count[3]);
    if (expected_drops == 0)
      check(dropped_total == 0, $sformatf("%s: %0d drops", what, dropped_total));
    if (expected_drops > 0) check(dropped_total > 0, $sformatf("%s: no drop", what));
    check(dut_drop_count == dropped_total, "drop counter total");
  endtask

  // hosts with several sessions each, the first pair holding eight sessions
  task automatic test_mixed(int count);
    logic [31:0] hosts[4];
    int used_parsers[int];
    foreach (hosts[n]) hosts[n] = $urandom;
    enter_wide();
    for (int n = 0; n < count; n++) begin
      frame_c f;
      int kind;
      kind = $urandom_range(0, 99);
      if (kind < 45) begin
        int session;
        int tags;
        int ihl;
        // sessions 16 to 19 carry 12 bytes of IPv4 options, 20 to 23 two tags and 4 bytes
        session = $urandom_range(0, 23);
        tags = (session >= 20) ? 2 : 0;
        ihl = (session >= 20) ? 6 : ((session >= 16) ? 8 : 5);
        f = make_tcp(
            $urandom_range(
                100, 300
            ),
            session,
            (session < 8) ? hosts[0] : hosts[1+session%2],
            hosts[3],
            40000 + session,
            9000,
            tags,
            ihl
        );
      end else if (kind < 70) begin
        f = make_udp($urandom_range(64, 600));
      end else if (kind < 78) begin
        f = make_ip(
            $urandom_range(
                64, 200
            ),
            $urandom_range(
                0, 2
            ),
            $urandom_range(
                5, 9
            ),
            6,
            $urandom,
            $urandom,
            $urandom_range(
                0, 65535
            ),
            $urandom_range(
                0, 65535
            ),
            $urandom_range(
                0, 1)
        );
      end else if (kind < 86) begin
        f = make_raw($urandom_range(64, 200));
      end else begin
        f = make_ip(
            $urandom_range(
                1, 63
            ),
            $urandom_range(
                0, 2
            ),
            5,
            6,
            $urandom,
            $urandom,
            $urandom_range(
                0, 65535
            ),
            $urandom_range(
                0, 65535
            ),
            1'b0
        );
      end
      add_frame(f, $urandom_range(1, 12));
    end
    drain();
    for (int s = 0; s < 8; s++) begin
      if (session_parser.exists(s)) used_parsers[session_parser[s]] = 1;
    end
    $display("sessions of one host pair reached %0d parsers", used_parsers.num());
    check(used_parsers.num() >= 3, "sessions of one host pair not spread");
    report_drops("mixed", -1);
  endtask

  task automatic test_line_rate(int count, int low, int high, bit udp);
    enter_wide();
    for (int n = 0; n < count; n++) begin
      frame_c f;
      int len;
      len = $urandom_range(low, high);
      f   = udp ? make_udp(len) : make_raw(len);
      add_frame(f, line_rate_idle(len));
    end
    drain();
  endtask

  // one tcp session at line rate: four times the rate of its parser
  task automatic test_wait_limit();
    logic [31:0] source;
    logic [31:0] destination;
    source = $urandom;
    destination = $urandom;
    enter_wide();
    for (int n = 0; n < 400; n++) begin
      frame_c f;
      f = make_tcp(64 + $urandom_range(0, 64), 0, source, destination, 5555, 80, 0, 5);
      add_frame(f, line_rate_idle(f.bytes.size()));
    end
    drain();
    report_drops("wait limit", 1);
  endtask

  // short frames with two frame ends in one cycle, under several verdict delays
  task automatic test_verdicts();
    enter_wide();
    for (int n = 0; n < 600; n++) begin
      frame_c f;
      int len;
      len = ($urandom_range(0, 3) == 0) ? $urandom_range(64, 200) : $urandom_range(1, 16);
      f   = make_udp(len);
      add_frame(f, $urandom_range(0, 1));
    end
    drain();
    report_drops("verdicts", -1);
  endtask

  // max_len moves between frames, always at least the frame's length 10 cycles before its start
  task automatic test_max_len();
    enter_wide();
    for (int round = 0; round < 20; round++) begin
      int len;
      len = $urandom_range(64, 1522);
      cfg.max_len = 14'(len);
      wait_cycles(1);
      add_frame(make_udp(len), 1);
      wait_cycles(12);
      cfg.max_len = 14'($urandom_range(64, 1522));
      drain();
    end
    report_drops("max_len", -1);
  endtask

  // the parser's own payload level moves under mixed traffic
  task automatic test_parser_level();
    enter_wide();
    fork
      begin
        repeat (60) begin
          level_extra = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(300, 520);
          wait_cycles($urandom_range(10, 80));
        end
        level_extra = 0;
      end
    join_none
    for (int n = 0; n < 800; n++) begin
      int len;
      len = $urandom_range(64, 400);
      add_frame(make_udp(len), line_rate_idle(len));
    end
    drain();
    wait fork;
    report_drops("parser level", 1);
  endtask

  task automatic test_mode();
    random_busy  = 1'b1;
    wide_garbage = 1'b1;
    for (int round = 0; round < 6; round++) begin
      wait_cycles($urandom_range(20, 80));
      enter_wide();
      for (int n = 0; n < 60; n++)
      add_frame(make_udp($urandom_range(40, 400)), $urandom_range(1, 6));
      wait_cycles($urandom_range(5, 60));
      mode_req = 1'b0;
      drain();
      while (model_mode) step();
    end
    report_drops("mode", -1);
  endtask

  task automatic test_reset();
    int early_drops;
    early_drops = 0;
    for (int round = 0; round < 5; round++) begin
      enter_wide();
      for (int n = 0; n < 80; n++) begin
        add_frame(make_udp($urandom_range(64, 900)), $urandom_range(1, 4));
      end
      wait_cycles($urandom_range(30, 300));
      do_reset($urandom_range(1, 4));

      // the last round sends at the release, so that frames fall in the early-drop window
      if (round < 4) wait_cycles($urandom_range(0, 50));
    end
    enter_wide();
    for (int n = 0; n < 80; n++) add_frame(make_udp($urandom_range(64, 900)), $urandom_range(1, 4));
    drain();
    foreach (drop_at[c]) if (c <= release_cycle + 35) early_drops++;
    $display("frames dropped in the first cycles after the last reset: %0d", early_drops);
    check(early_drops > 0, "no frame decided within 34 cycles of the release");
    report_drops("reset", -1);
  endtask

  // frames of exactly R words, the cut length of max_len, for reservations at the buffer size
  // and at the wait limit, each decided on an empty buffer
  task automatic test_fill();
    int limits[$];
    limits = '{Words * 8 - 8, Words * 8 - 1, WaitLimit * 8 - 9, WaitLimit * 8 - 1, WaitLimit * 8,
               Words * 8};
    enter_wide();
    foreach (limits[k]) begin
      if (limits[k] > 16383) continue;
      cfg.max_len = 14'(limits[k]);
      wait_cycles(40);
      for (int n = 0; n < 6; n++) begin
        add_frame(make_udp(8 * (limits[k] / 8 + 1)), 1);
        drain();
        add_frame(make_tcp(8 * (limits[k] / 8 + 1), 0, 32'h0a000001, 32'h0a000002, 1000, 80, 0, 5),
                  1);
        drain();
      end
    end
    report_drops("frames of a whole reservation", -1);
  endtask

  // Pairs of a 2,036-byte UDP frame (255 words, R = 256 with max_len 2,040) and a 66-byte UDP
  // frame whose sof block comes 215 + 7k cycles after the long frame's, for k = 0 to 11, one pair
  // every 500 cycles. Late in the sweep the long frame's parser has started every word and holds
  // them in its level, so the short frame exceeds the wait limit there and fits the others.
  task automatic test_long_short();
    int sof_slot;
    int moved;
    frame_c shorts[$];
    cfg.max_len = 14'd2040;
    wait_cycles(40);
    enter_wide();
    sof_slot = Lanes;
    for (int k = 0; k < 12; k++) begin
      add_frame(make_udp(2036), sof_slot - slot_frame.size() - 1);
      shorts.push_back(make_udp(66));
      add_frame(shorts[k], sof_slot + Lanes * (215 + 7 * k) - slot_frame.size() - 1);
      sof_slot += Lanes * 500;
    end
    drain();
    check(placed_total == 24, $sformatf("%0d of 24 frames placed", placed_total));
    report_drops("a 66-byte frame 215 to 292 cycles after a 2,036-byte one", 0);

    // short frames that the lowest held figure's parser refuses on the wait limit
    moved = 0;
    foreach (shorts[k]) begin
      int lowest;
      lowest = 0;
      for (int i = 1; i < Lanes; i++) if (shorts[k].held[i] < shorts[k].held[lowest]) lowest = i;
      if (shorts[k].decided && !shorts[k].wait_ok[lowest] && shorts[k].placed &&
          shorts[k].parser != lowest) begin
        $display("short frame %0d: parser %0d over the wait limit, placed on %0d", k, lowest,
                 shorts[k].parser);
        moved++;
      end
    end
    check(moved > 0, "no short frame refused on the wait limit by the lowest held figure");
  endtask

  // spill: placement when the parser with the lowest held figure does not fit

  int case_drops;
  int case_sofs  [Lanes];

  // 10.0.0.1 and 10.0.0.2 fold to h = 3, so ports 1024 ^ parser ^ 3 and 1024 give h = parser
  function automatic frame_c tcp_to(int len, int parser);
    return make_ip(len, 0, 5, 6, 32'h0a000001, 32'h0a000002, 1024 ^ parser ^ 3, 1024, 1'b0);
  endfunction

  function automatic void check_hash(frame_c f, int parser);
    classify(f);
    check(f.tcp && f.hash == parser, $sformatf(
          "frame %0d hashes to %0d, not %0d", f.id, f.hash, parser));
  endfunction

  // sof block in lane slot % 4 of cycle slot / 4 of the case
  function automatic void add_at(frame_c f, int slot);
    add_frame(f, slot - slot_frame.size() - 1);
    check(last_sof_slot == slot, $sformatf("frame %0d not at slot %0d", f.id, slot));
  endfunction

  task automatic set_max_len(int value);
    cfg.max_len = 14'(value);
    wait_cycles(40);
  endtask

  task automatic start_case();
    check(slot_frame.size() == 0, "frames left over from the case before");
    last_sof_slot = -2 * Lanes;
    case_drops = dut_drop_count;
    foreach (case_sofs[i]) case_sofs[i] = dut_sofs[i];
  endtask

  // frames presented and dropped by the dealer in the case, then parser levels back to zero
  task automatic finish_case(string what, int drops, int frames[Lanes]);
    drain();
    wait_cycles(2 * CommitDelay);
    check(dut_drop_count - case_drops == drops, $sformatf(
          "%s: %0d drops counted, expected %0d", what, dut_drop_count - case_drops, drops));
    for (int i = 0; i < Lanes; i++) begin
      int taken;
      taken = dut_sofs[i] - case_sofs[i];
      check(taken == frames[i], $sformatf(
            "%s: parser %0d took %0d frames, expected %0d", what, i, taken, frames[i]));
    end
    foreach (level_bias[i]) level_bias[i] = 0;
  endtask

  // The counters show a placement in the cycle after its decision, s + 6. The expectation is
  // checked against the dealer and the reference alike.
  function automatic void expect_deal(frame_c f, int parser, string what);
    int seen;
    seen = -2;
    if (f.s != -1 && dut_deal_at.exists(f.s + 6)) seen = dut_deal_at[f.s+6];
    check(seen == parser, $sformatf(
          "%s: frame %0d dealt to %0d, expected %0d", what, f.id, seen, parser));
    check(f.parser == parser, $sformatf(
          "%s: reference places frame %0d on %0d, expected %0d", what, f.id, f.parser, parser));
  endfunction

  // checks each parser passes in the decision cycle, bit i for parser i, printed as free space,
  // wait limit and slots
  function automatic void expect_checks(frame_c f, logic [Lanes-1:0] room, logic [Lanes-1:0] limit,
                                        logic [Lanes-1:0] slot, string what);
    check(f.decided, $sformatf("%s: frame %0d not decided", what, f.id));
    for (int i = 0; i < Lanes; i++) begin
      logic [2:0] seen;
      logic [2:0] expected;
      seen = {f.room_ok[i], f.wait_ok[i], f.slot_ok[i]};
      expected = {room[i], limit[i], slot[i]};
      check(seen == expected, $sformatf(
            "%s: parser %0d passes %b, expected %b", what, i, seen, expected));
    end
  endfunction

  task automatic test_spill();
    frame_c probe;
    frame_c last;
    frame_c loads [$];
    frame_c runts [$];
    enter_wide();

    // wait limit
    // R = 128. Parsers 1, 3 and 2 take 100, 60 and 30 words with their sof blocks in cycles 0,
    // 25 and 40, and the probe's in cycle 48, so in its decision cycle 53 they hold 54, 39 and 19
    // words. Parser 0 holds none and its level puts it over the wait limit.
    set_max_len(1016);
    start_case();
    level_bias = '{400, 0, 0, 0};
    loads = '{tcp_to(800, 1), tcp_to(480, 3), tcp_to(240, 2)};
    add_at(loads[0], 1);
    add_at(loads[1], 102);
    add_at(loads[2], 163);
    probe = make_udp(64);
    add_at(probe, 194);
    check_hash(loads[0], 1);
    check_hash(loads[1], 3);
    check_hash(loads[2], 2);
    finish_case("wait limit", 0, '{0, 1, 2, 1});
    expect_deal(probe, 2, "wait limit");
    expect_checks(probe, 4'b1111, 4'b1110, 4'b1111, "wait limit");
    check(probe.held[0] == 0 && probe.held[1] == 54 && probe.held[2] == 19 && probe.held[3] == 39,
          "wait limit: held figures");

    // frame slots
    // R = 6. Parsers 1 to 3 first build up about 180 words each in 5-word segments, read at half
    // a word per cycle, and parsers 2 and 3 then exceed the wait limit. One-word frames follow at
    // one per cycle, j = 0 to 71, and go to parser 0, which starts one every 10 cycles from cycle
    // 7 and presents its verdict in cycle 11 + 10k. Frame j is decided in cycle j + 5 and sees j
    // frames placed less floor((j - 7) / 10) + 1 verdicts, so frame 71 is the first to find 64.
    // Parser 0 then holds 63 words, fewer than any other parser.
    set_max_len(40);
    start_case();
    for (int n = 0; n < 200; n++) begin
      last = tcp_to(40, 1 + n % 3);
      add_frame(last, 0);
    end
    while (!last.decided) step();
    level_bias = '{0, 0, 400, 400};
    runts.delete();
    for (int n = 0; n < 72; n++) begin
      runts.push_back(make_raw(8));
      add_frame(runts[n], 0);
    end
    finish_case("frame slots", 0, '{71, 68, 67, 66});
    foreach (runts[n]) expect_deal(runts[n], (n < 71) ? 0 : 1, "frame slots");
    expect_checks(runts[71], 4'b1111, 4'b0011, 4'b1110, "frame slots");
    probe = runts[71];
    check(probe.held[0] == 63 && probe.held[1] > 63 && probe.held[2] > 63 && probe.held[3] > 63,
          "frame slots: held figures");

    // free space
    // R = Words - 4. Parsers 2 and 1 take 40 words in cycles 0 and 10, and a 6-word segment for
    // parser 0 arrives in cycles 21 and 22, just ahead of the probe. In the probe's decision cycle
    // 27 parser 0 holds none of the segment's words yet but has used 6, so it ties parser 3 at no
    // word held and wins the tie, but only parser 3 has room. At full size the buffer exceeds the
    // wait limit, so a parser short of free space is over the wait limit too.
    set_max_len((Words - 5) * 8);
    start_case();
    loads = '{tcp_to(320, 2), tcp_to(320, 1), tcp_to(48, 0)};
    add_at(loads[0], 1);
    add_at(loads[1], 42);
    add_at(loads[2], 84);
    probe = make_udp(64);
    add_at(probe, 91);
    check_hash(loads[0], 2);
    check_hash(loads[1], 1);
    check_hash(loads[2], 0);
    finish_case("free space", 0, '{1, 1, 1, 1});
    expect_deal(probe, 3, "free space");
    expect_checks(probe, 4'b1000, (Words < WaitLimit) ? 4'b1111 : 4'b1000, 4'b1111, "free space");
    check(probe.held[0] == 0 && probe.held[1] == 30 && probe.held[2] == 20 && probe.held[3] == 0,
          "free space: held figures");

    // tie at no word held, parsers 0 and 1 over the wait limit
    set_max_len(1522);
    start_case();
    level_bias = '{400, 400, 0, 0};
    probe = make_udp(64);
    add_frame(probe, 1);
    finish_case("tie", 0, '{0, 0, 1, 0});
    expect_deal(probe, 2, "tie");
    expect_checks(probe, 4'b1111, 4'b1100, 4'b1111, "tie");

    // every parser refuses
    // As for frame slots, with parser 1 empty and over the wait limit, parsers 2 and 3 holding
    // about 130 words, and R raised to Words - 80 for the probe, which parser 0 has room for. So
    // parser 0 has no slot, parser 1 exceeds the wait limit, parser 2 is short of free space
    // (and at full size over the wait limit) and parser 3 fails both.
    set_max_len(40);
    start_case();
    level_bias = '{0, 400, 0, 0};
    for (int n = 0; n < 100; n++) begin
      last = tcp_to(40, 2 + n % 2);
      add_frame(last, 0);
    end
    while (!last.decided) step();
    level_bias[3] = 400;
    cfg.max_len   = 14'((Words - 81) * 8);
    runts.delete();
    for (int n = 0; n < 71; n++) begin
      runts.push_back(make_raw(8));
      add_frame(runts[n], 0);
    end
    probe = make_udp(64);
    add_frame(probe, 0);
    finish_case("every parser refuses", 1, '{71, 0, 50, 50});
    foreach (runts[n]) expect_deal(runts[n], 0, "every parser refuses");
    expect_deal(probe, -1, "every parser refuses");
    expect_checks(probe, 4'b0011, {1'b0, Words < WaitLimit, 1'b0, 1'b1}, 4'b1110,
                  "every parser refuses");

    // tcp segment whose parser is over the wait limit
    set_max_len(1522);
    start_case();
    level_bias = '{0, 0, 400, 0};
    probe = tcp_to(64, 2);
    add_frame(probe, 1);
    check_hash(probe, 2);
    finish_case("tcp segment", 1, '{0, 0, 0, 0});
    expect_deal(probe, -1, "tcp segment");
    expect_checks(probe, 4'b1111, 4'b1011, 4'b1111, "tcp segment");

    report_drops("spill", 1);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("verdict_delay=%d", verdict_delay)) verdict_delay = 1;
    if (!$value$plusargs("fe_latency=%d", fe_latency)) fe_latency = 45;
    checks = 0;
    errors = 0;
    cycle = 0;
    next_id = 0;
    tap = 32'hffff_f000;
    tb_in = '0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.max_len = 14'd1522;
    mode_req = 1'b0;
    random_busy = 1'b0;
    wide_garbage = 1'b0;
    in_reset = 1'b1;
    deficit = 0;
    placed_total = 0;
    dropped_total = 0;
    dut_drop_count = 0;
    frames_done = 0;
    for (int i = 0; i < Lanes; i++) begin
      dealt_count[i] = 0;
      dut_dealt_count[i] = 0;
    end
    model_reset();
    drive_lanes();
    wide_blocks = '0;
    wide_start = '0;
    wide_verdict_valid = '0;
    wide_verdict = '0;
    wide_busy = 1'b0;
    fe_busy = '0;
    parser_busy = '0;
    parser_level = '0;
    level_extra = 0;
    wait_cycles(4);
    #2;
    rst_n = 1'b1;
    release_cycle = cycle;
    in_reset = 1'b0;
    wait_cycles(40);

    case (test_name)
      "passthrough": begin
        wide_garbage = 1'b1;
        random_busy  = 1'b1;
        wait_cycles(3000);
      end
      "mixed": test_mixed(1500);
      "b2b64": begin
        test_line_rate(2000, 64, 64, 1'b1);
        report_drops("64-byte frames at line rate", 0);
      end
      "long": begin
        int longest;
        if (!$value$plusargs("longest=%d", longest)) longest = 1522;
        cfg.max_len = 14'(longest);
        wait_cycles(40);
        test_line_rate(1500, 64, longest, 1'b1);
        report_drops($sformatf("64 to %0d-byte frames at line rate", longest), 0);
      end
      "long1522": begin
        test_line_rate(600, 1522, 1522, 1'b0);
        report_drops("1,522-byte frames at line rate", 0);
      end
      "overflow": begin
        cfg.max_len = 14'(Words * 8 - 200);
        wait_cycles(40);
        test_line_rate(300, 64, 1522, 1'b1);
        report_drops("max_len near the buffer size", 1);
      end
      "wait_limit": test_wait_limit();
      "burst": begin
        enter_wide();
        for (int round = 0; round < 20; round++) begin
          for (int n = 0; n < 63; n++) begin
            int len;
            len = (n < 3) ? 1518 : 64;
            add_frame(make_udp(len), line_rate_idle(len));
          end
        end
        drain();
        report_drops("three 1,518-byte frames then 60 of 64 bytes at line rate", 0);
      end
      "alternate": begin
        enter_wide();
        for (int n = 0; n < 2000; n++) begin
          int len;
          len = (n % 2 == 0) ? 1518 : 64;
          add_frame(make_udp(len), line_rate_idle(len));
        end
        drain();
        report_drops("alternating 1,518 and 64-byte frames at line rate", 0);
      end
      "verdicts": test_verdicts();
      "max_len": test_max_len();
      "mode": test_mode();
      "parser_level": test_parser_level();
      "reset": test_reset();
      "fill": test_fill();
      "long_short": test_long_short();
      "spill": test_spill();
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    for (int i = 0; i < Lanes; i++) begin
      check(dut_dealt_count[i] == dealt_count[i], $sformatf("dealt total of parser %0d", i));
    end
    $display("%0d checks, %0d errors, %0d frames finished", checks, errors, frames_done);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
