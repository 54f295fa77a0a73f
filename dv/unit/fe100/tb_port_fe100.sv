module tb_port_fe100;
  import klt_pkg::*;
  import tb_fe_pkg::*;

  localparam klt_cfg_t Cfg = KltCfgFull;
  localparam int Group = 1;
  localparam int Lanes = 4;
  localparam int WordBytes = 32;
  localparam int DecisionLag = 2;
  localparam int BlockLag = 5;
  localparam int CountLag = 6;
  localparam int BusyCheckLag = 3;
  localparam int ConversionCycles = 50;
  localparam int HistDepth = 1 << 12;

  typedef enum int {
    EndTerm,
    EndIdle,
    EndNone
  } end_kind_e;

  // one character of the stimulus, with the frame that placed it
  typedef struct {
    byte unsigned data;
    logic ctrl;
    int frame;
  } char_t;

  // what the generator meant a frame to be, where it knows
  typedef struct {
    int id;
    logic want_valid;
    klt_fverdict_t want;
    byte unsigned bytes[$];
  } intent_t;

  // a frame as the reference sees it
  typedef struct {
    int id;
    longint start_cycle;
    int start_lane;
    logic accepted;
    logic empty;
    logic open;
    logic err;
    longint last_word;
    int last_lane;
    longint finish;
    int max_len;
    logic signed [63:0] corr;
    byte unsigned bytes[$];
  } ref_frame_t;

  // expected outputs of one cycle
  typedef struct {
    logic [Lanes-1:0] valid;
    logic [Lanes-1:0] sof;
    logic [Lanes-1:0] eof;
    logic [Lanes-1:0][3:0] nbytes;
    logic [Lanes-1:0][63:0] data;
    klt_time_t [Lanes-1:0] ts;
    logic signed [Lanes-1:0][63:0] corr;
    logic start_valid;
    klt_fstart_t start;
    logic [1:0] verdict_valid;
    klt_fverdict_t [1:0] verdict;
    klt_fe_cnt_t [1:0] cnt;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Lanes-1:0][63:0] rxd;
  logic [Lanes-1:0][7:0] rxc;
  klt_tb_out_t tb_in;
  klt_port_cfg_t cfg;
  klt_port_cfg_t cfg_seen;
  logic init_done;
  klt_fwide_t blocks;
  klt_fstart_t start;
  logic [1:0] verdict_valid;
  klt_fverdict_t [1:0] verdict;
  klt_fe_cnt_t [1:0] cnt;
  logic busy;

  always #5 clk = !clk;

  // the unit registers its settings, so the reference decides with the value taken at the
  // last edge
  always @(posedge clk) cfg_seen <= cfg;

  klt_port_fe100 #(
      .Cfg  (Cfg),
      .Group(Group)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .xgmii_rxd_i    (rxd),
      .xgmii_rxc_i    (rxc),
      .tb_i           (tb_in),
      .cfg_i          (cfg),
      .init_done_i    (init_done),
      .blocks_o       (blocks),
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
  int unsigned test_seed;

  function automatic void check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int unsigned slot(longint n);
    return int'(n % HistDepth);
  endfunction

  // history of the words and the time base
  byte unsigned word_data[HistDepth][WordBytes];
  logic word_ctrl[HistDepth][WordBytes];
  int word_frame[HistDepth][WordBytes];
  klt_time_t now_hist[HistDepth];
  logic [31:0] half_hist[HistDepth];
  klt_key_t tap_hist[HistDepth];
  logic [StepCntW-1:0] step_hist[HistDepth];
  expect_t exp_hist[HistDepth];
  logic busy_hist[HistDepth];
  logic enable_hist[HistDepth];
  logic back_step_hist[HistDepth];
  klt_time_t last_block_ts;
  logic signed [63:0] last_block_corr;
  longint last_block_word;
  int unsigned back_steps_seen;

  // stimulus and time base state
  char_t chars_q[$];
  intent_t intents[int];
  int next_id;
  klt_time_t tb_now;
  klt_key_t tb_tap;
  logic [StepCntW-1:0] tb_step;
  logic [31:0] tb_incr;
  int unsigned step_rate;
  int unsigned incr_rate;
  longint first_cycle;

  // correction reference
  logic signed [31:0] corr_source;
  logic signed [63:0] corr_active;
  logic signed [63:0] corr_next;
  logic corr_busy;
  longint corr_start;

  // framing reference
  typedef enum int {
    StIdle,
    StPreamble,
    StFirst,
    StData
  } ref_state_e;

  ref_state_e state;
  int preamble_left;
  ref_frame_t cur;
  ref_frame_t done_frames[$];
  logic prev_start3;
  int verdicts_in_word;
  longint verdict_word;

  // totals
  longint exp_total[string];
  longint got_total[string];
  int unsigned frames_checked;
  int unsigned verdicts_checked;
  int unsigned two_verdict_cycles;
  int unsigned intents_checked;
  int unsigned busy_cycles;

  function automatic klt_time_t lane_time(longint c, int lane, logic signed [63:0] corr);
    return now_hist[slot(c)] + TimeW'(lane) * TimeW'(half_hist[slot(c)] >> 1) + TimeW'(corr);
  endfunction

  function automatic logic is_ending(byte unsigned data, logic ctrl);
    return ctrl && data != XgmiiError && data != XgmiiStart;
  endfunction

  function automatic void count(int s, longint c, string field, int amount);
    case (field)
      "frame": exp_hist[slot(c)].cnt[s].frame = 1'b1;
      "bytes": exp_hist[slot(c)].cnt[s].bytes = 14'(amount);
      "crc_err": exp_hist[slot(c)].cnt[s].crc_err = 1'b1;
      "runt": exp_hist[slot(c)].cnt[s].runt = 1'b1;
      "oversize": exp_hist[slot(c)].cnt[s].oversize = 1'b1;
      "err_char": exp_hist[slot(c)].cnt[s].err_char = 1'b1;
      "truncated": exp_hist[slot(c)].cnt[s].truncated = 1'b1;
      "link_fault": exp_hist[slot(c)].cnt[s].link_fault = 1'b1;
      "discard": exp_hist[slot(c)].cnt[s].discard = 1'b1;
      default: ;
    endcase
    if (!exp_total.exists(field)) exp_total[field] = 0;
    exp_total[field] += (field == "bytes") ? amount : 1;
  endfunction

  // a frame with bytes ends: verdict one cycle after the word of its last block
  function automatic void end_frame(input string how);
    klt_fverdict_t v;
    int len;
    longint vc;
    int s;
    logic cut;
    cut = how == "cut";
    len = cur.bytes.size();
    v.length = (len > 16383) ? 14'h3fff : 14'(len);
    v.runt = len < 64;
    v.oversize = len > cur.max_len;
    v.truncated = how == "start";
    v.err_char = cur.err || how == "other";
    v.crc_err = how == "term" && crc32(cur.bytes, len) != CrcResidue;
    v.good = !(v.runt || v.oversize || v.truncated || v.err_char || v.crc_err);
    vc = cur.last_word + CountLag;
    if (verdict_word != cur.last_word) begin
      verdict_word = cur.last_word;
      verdicts_in_word = 0;
    end
    s = verdicts_in_word++;
    if (s > 1) $fatal(1, "reference: three frames end in word %0d", cur.last_word);
    exp_hist[slot(vc)].verdict_valid[s] = 1'b1;
    exp_hist[slot(vc)].verdict[s] = v;
    count(s, vc, "frame", 0);
    if (v.good) count(s, vc, "bytes", len);
    if (v.crc_err) count(s, vc, "crc_err", 0);
    if (v.runt) count(s, vc, "runt", 0);
    if (v.oversize) count(s, vc, "oversize", 0);
    if (v.err_char) count(s, vc, "err_char", 0);
    if (v.truncated) count(s, vc, "truncated", 0);
    exp_hist[slot(cur.last_word+BlockLag)].eof[cur.last_lane] = 1'b1;
    cur.finish = vc;
    cur.open = 1'b0;
    if (intents.exists(cur.id)) begin
      intent_t want;
      want = intents[cur.id];
      intents.delete(cur.id);
      if (want.want_valid) begin
        check(v == want.want, $sformatf(
              "reference: frame %0d verdict %p, generator meant %p", cur.id, v, want.want));
        check(len == want.bytes.size(), $sformatf(
              "reference: frame %0d has %0d bytes, %0d sent", cur.id, len, want.bytes.size()));
        for (int i = 0; i < len && i < want.bytes.size(); i++) begin
          if (cur.bytes[i] != want.bytes[i]) begin
            check(1'b0, $sformatf("reference: frame %0d byte %0d differs from what was sent",
                                  cur.id, i));
            break;
          end
        end
        intents_checked++;
      end
    end
    done_frames.push_back(cur);
  endfunction

  function automatic void add_byte(longint c, int lane, byte unsigned data, logic ctrl);
    int index;
    int k;
    longint oc;
    index = cur.bytes.size();
    cur.bytes.push_back(data);
    if (ctrl) cur.err = 1'b1;
    cur.last_word = c;
    cur.last_lane = lane;
    oc = c + BlockLag;
    k = index % 8;
    exp_hist[slot(oc)].valid[lane] = 1'b1;
    exp_hist[slot(oc)].sof[lane] = index < 8;
    exp_hist[slot(oc)].nbytes[lane] = 4'(k + 1);
    exp_hist[slot(oc)].data[lane][8*k+:8] = data;
    exp_hist[slot(oc)].ts[lane] = lane_time(c, lane, cur.corr);
    exp_hist[slot(oc)].corr[lane] = cur.corr;
    if (index == 0) begin
      exp_hist[slot(oc)].start_valid = 1'b1;
      exp_hist[slot(oc)].start.ts = lane_time(cur.start_cycle, cur.start_lane, cur.corr);
      exp_hist[slot(oc)].start.key = tap_hist[slot(cur.start_cycle)] +
          klt_key_t'(cur.start_lane >= 2);
      exp_hist[slot(oc)].start.step_cnt = step_hist[slot(cur.start_cycle)];
      exp_hist[slot(oc)].start.port = PortW'(Lanes * Group);
      exp_hist[slot(oc)].start.upper_offset = half_hist[slot(cur.start_cycle)] >> 2;
    end
  endfunction

  function automatic ref_frame_t new_frame();
    ref_frame_t f;
    f.id = -1;
    f.start_cycle = 0;
    f.start_lane = 0;
    f.accepted = 1'b0;
    f.empty = 1'b0;
    f.open = 1'b0;
    f.err = 1'b0;
    f.last_word = 0;
    f.last_lane = 0;
    f.finish = 0;
    f.max_len = 0;
    f.corr = '0;
    return f;
  endfunction

  // framing of word c, run in its decision cycle c + 2 with word c + 1 known
  function automatic void frame_word(longint c);
    int b;
    logic link;
    b = -1;
    for (int i = 0; i < Lanes; i++) begin
      if (b < 0 && word_ctrl[slot(c)][8*i] && word_data[slot(c)][8*i] == XgmiiStart &&
          !(prev_start3 && (i == 1 || i == 2))) begin
        b = i;
      end
    end
    prev_start3 = b == 3;

    link = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      if (word_ctrl[slot(c)][8*i] && word_data[slot(c)][8*i] == XgmiiSeq) link = 1'b1;
    end
    if (link) count(0, c + CountLag, "link_fault", 0);

    for (int p = 0; p < WordBytes; p++) begin
      byte unsigned data;
      logic ctrl;
      int lane;
      data = word_data[slot(c)][p];
      ctrl = word_ctrl[slot(c)][p];
      lane = p / 8;
      if (b >= 0 && p == 8 * b) begin
        logic accepted;
        if (state == StData) end_frame("start");
        else if (state == StFirst) begin
          // the start of an empty frame in lane 3 of the word before
          cur.empty = 1'b1;
          cur.open = 1'b0;
          cur.finish = cur.start_cycle + CountLag;
          count((verdict_word == cur.start_cycle && verdicts_in_word > 0) ? 1 : 0,
                cur.start_cycle + CountLag, "runt", 0);
          done_frames.push_back(cur);
        end
        accepted = cfg_seen.enable && init_done && !corr_busy;
        cur = new_frame();
        cur.id = word_frame[slot(c)][p];
        cur.start_cycle = c;
        cur.start_lane = b;
        cur.accepted = accepted;
        cur.max_len = int'(cfg_seen.max_len);
        cur.corr = corr_active;
        if (accepted) begin
          cur.open = 1'b1;
          state = StPreamble;
          preamble_left = 7;
        end else begin
          cur.finish = c + DecisionLag;
          count(0, c + CountLag, "discard", 0);
          done_frames.push_back(cur);
          state = StIdle;
        end
        continue;
      end
      case (state)
        StPreamble: begin
          preamble_left--;
          if (preamble_left == 0) state = StFirst;
        end
        StFirst, StData: begin
          if (is_ending(data, ctrl)) begin
            if (state == StFirst) begin
              cur.empty = 1'b1;
              cur.open = 1'b0;
              cur.finish = cur.start_cycle + CountLag;
              count((verdict_word == cur.start_cycle && verdicts_in_word > 0) ? 1 : 0,
                    cur.start_cycle + CountLag, "runt", 0);
              done_frames.push_back(cur);
            end else begin
              end_frame(data == XgmiiTerm ? "term" : "other");
            end
            state = StIdle;
          end else begin
            add_byte(c, lane, data, ctrl);
            state = StData;
            if (cur.bytes.size() == 8 * (cur.max_len / 8 + 1)) begin
              // grown past max_len unless the next character ends the frame
              byte unsigned next_data;
              logic next_ctrl;
              logic next_start;
              if (p + 1 < WordBytes) begin
                next_data  = word_data[slot(c)][p+1];
                next_ctrl  = word_ctrl[slot(c)][p+1];
                next_start = b >= 0 && p + 1 == 8 * b;
              end else begin
                next_data  = word_data[slot(c+1)][0];
                next_ctrl  = word_ctrl[slot(c+1)][0];
                next_start = next_ctrl && next_data == XgmiiStart;
              end
              if (!(is_ending(next_data, next_ctrl) || next_start)) begin
                end_frame("cut");
                state = StIdle;
              end
            end
          end
        end
        default: ;
      endcase
    end
  endfunction

  // driver: one word per cycle from the character queue, time base alongside
  task automatic drive_cycle();
    logic open_before;
    cycle++;

    back_step_hist[slot(cycle)] = 1'b0;
    if (step_rate != 0 && $urandom_range(0, 999) < step_rate) begin
      klt_time_t earlier;
      earlier = tb_now;
      tb_now = tb_now + {$urandom_range(0, 1000), 16'h0} - {64'd500, 16'h0};
      // the step takes the place of the increment, so any step short of it counts as negative
      back_step_hist[slot(cycle)] = tb_now < earlier + TimeW'(tb_incr);
      tb_step++;
    end else begin
      tb_now = tb_now + TimeW'(tb_incr) + TimeW'($urandom_range(0, 3));
    end
    if (incr_rate != 0 && $urandom_range(0, 99) < incr_rate) begin
      tb_incr = 32'd167772 + $urandom_range(0, 40) - 20;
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
    exp_hist[slot(cycle+10)] = '{default: 0};

    for (int p = 0; p < WordBytes; p++) begin
      char_t ch;
      if (chars_q.size() > 0) ch = chars_q.pop_front();
      else ch = '{data: XgmiiIdle, ctrl: 1'b1, frame: -1};
      rxd[p/8][8*(p%8)+:8] = ch.data;
      rxc[p/8][p%8] = ch.ctrl;
      word_data[slot(cycle)][p] = ch.data;
      word_ctrl[slot(cycle)][p] = ch.ctrl;
      word_frame[slot(cycle)][p] = ch.frame;
    end

    // a correction conversion starts on a new value while disabled
    if (!cfg_seen.enable && cfg_seen.corr_ps != corr_source) begin
      corr_source = cfg_seen.corr_ps;
      corr_next = corr_value(cfg_seen.corr_ps);
      corr_start = cycle;
    end

    enable_hist[slot(cycle)] = cfg_seen.enable;

    // decisions of this cycle, for the word two cycles back
    open_before = state == StFirst || state == StData;
    if (cycle - DecisionLag >= first_cycle) frame_word(cycle - DecisionLag);

    // the conversion ends when its value is loaded, only with no frame open
    if (corr_start == cycle) begin
      corr_busy = 1'b1;
    end else if (corr_busy && cycle >= corr_start + ConversionCycles && !open_before) begin
      corr_active = corr_next;
      corr_busy = 1'b0;
    end
  endtask

  // Busy is checked a few cycles late, once every frame whose /S/ came before the cycle has
  // been framed. Up to its decision a frame is held only while the port is enabled, and after
  // it only when it was accepted.
  function automatic logic frame_held(ref_frame_t f, longint c);
    if (f.start_cycle >= c) return 1'b0;
    if (c <= f.start_cycle + DecisionLag) return enable_hist[slot(c)];
    return f.accepted && (f.open || f.finish >= c);
  endfunction

  function automatic logic busy_expected(longint c);
    logic held;
    held = 1'b0;
    foreach (done_frames[k]) held = held || frame_held(done_frames[k], c);
    if (cur.open) held = held || frame_held(cur, c);
    return held;
  endfunction

  // monitor at the falling edge
  always @(negedge clk) begin
    if (rst_n && cycle >= first_cycle) begin
      expect_t e;
      logic any_sof;
      e = exp_hist[slot(cycle)];
      any_sof = 1'b0;
      for (int i = 0; i < Lanes; i++) begin
        check(blocks.valid[i] == e.valid[i], $sformatf(
              "lane %0d valid %0b expected %0b", i, blocks.valid[i], e.valid[i]));
        if (blocks.valid[i] && e.valid[i]) begin
          check(blocks.block[i].sof == e.sof[i], $sformatf("lane %0d sof", i));
          check(blocks.block[i].eof == e.eof[i], $sformatf(
                "lane %0d eof %0b expected %0b", i, blocks.block[i].eof, e.eof[i]));
          check(blocks.block[i].nbytes == (e.eof[i] ? e.nbytes[i] : 4'd8), $sformatf(
                "lane %0d nbytes %0d expected %0d", i, blocks.block[i].nbytes, e.nbytes[i]));
          for (int k = 0; k < int'(e.nbytes[i]); k++) begin
            check(blocks.block[i].data[8*k+:8] == e.data[i][8*k+:8], $sformatf(
                  "lane %0d byte %0d: %h expected %h", i, k, blocks.block[i].data[8*k+:8],
                  e.data[i][8*k+:8]));
          end
          check(blocks.block[i].ts == e.ts[i], $sformatf(
                "lane %0d ts %h expected %h", i, blocks.block[i].ts, e.ts[i]));
          // A later column is never earlier unless a negative step came between the two. The
          // correction changes only while the port is disabled, so the rule holds for one value.
          begin
            longint word;
            logic back;
            word = cycle - BlockLag;
            back = 1'b0;
            for (longint k = last_block_word + 1; k <= word; k++) back = back || back_step_hist[slot(k)];
            if (blocks.block[i].ts < last_block_ts && e.corr[i] == last_block_corr) begin
              check(back, $sformatf("lane %0d ts %h below the earlier %h with no step back", i,
                                    blocks.block[i].ts, last_block_ts));
              back_steps_seen++;
            end
            last_block_ts = blocks.block[i].ts;
            last_block_word = word;
            last_block_corr = e.corr[i];
          end
          if (blocks.block[i].sof) any_sof = 1'b1;
          if (blocks.block[i].eof) frames_checked++;
        end
      end
      if (any_sof || e.start_valid) begin
        check(any_sof == e.start_valid, "first block without a start record");
        check(start == e.start, $sformatf("start %p expected %p", start, e.start));
      end
      for (int s = 0; s < 2; s++) begin
        check(verdict_valid[s] == e.verdict_valid[s], $sformatf(
              "slot %0d verdict valid %0b expected %0b", s, verdict_valid[s], e.verdict_valid[s]));
        if (verdict_valid[s] && e.verdict_valid[s]) begin
          check(verdict[s] == e.verdict[s], $sformatf(
                "slot %0d verdict %p expected %p", s, verdict[s], e.verdict[s]));
          verdicts_checked++;
        end
        check(cnt[s] == e.cnt[s], $sformatf("slot %0d counters %p expected %p", s, cnt[s],
                                             e.cnt[s]));
      end
      if (verdict_valid == 2'b11) two_verdict_cycles++;
      for (int s = 0; s < 2; s++) begin
        if (!got_total.exists("frame")) got_total["frame"] = 0;
        got_total["frame"] += cnt[s].frame;
      end

      busy_hist[slot(cycle)] = busy;
      if (busy) busy_cycles++;
      if (cycle - BusyCheckLag >= first_cycle) begin
        logic want;
        want = busy_expected(cycle - BusyCheckLag);
        check(busy_hist[slot(cycle-BusyCheckLag)] == want, $sformatf(
              "busy in cycle %0d %0b expected %0b", cycle - BusyCheckLag,
              busy_hist[slot(cycle-BusyCheckLag)], want));
      end
      while (done_frames.size() > 0 && done_frames[0].finish < cycle - 20) begin
        void'(done_frames.pop_front());
      end
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      #2;
      if (rst_n) drive_cycle();
    end
  end

  // stimulus
  task automatic push_char(input byte unsigned data, input logic ctrl, input int frame);
    chars_q.push_back('{data: data, ctrl: ctrl, frame: frame});
  endtask

  task automatic push_idle(input int n);
    for (int i = 0; i < n; i++) push_char(XgmiiIdle, 1'b1, -1);
  endtask

  // pad with idle to byte 0 of the lane wanted after at least min_idle idle bytes
  task automatic align_lane(input int lane, input int min_idle);
    push_idle(min_idle);
    while (chars_q.size() % WordBytes != 8 * lane) push_idle(1);
  endtask

  // pad with frame data up to byte 0 of a lane, for an /S/ that cuts the frame short
  task automatic fill_to_lane(input int lane, input int frame);
    while (chars_q.size() % WordBytes != 8 * lane) push_char(8'hab, 1'b0, frame);
  endtask

  // a frame of len bytes including its fcs, optionally damaged, and its intended verdict
  task automatic send_frame(input int len, input int lane, input int min_idle,
                            input logic bad_crc, input int err_pos, input end_kind_e end_kind,
                            input logic want_valid);
    intent_t f;
    logic [31:0] fcs;
    f.id = next_id++;
    f.want_valid = want_valid;
    if (len < 4) begin
      for (int i = 0; i < len; i++) f.bytes.push_back(byte'($urandom));
    end else begin
      for (int i = 0; i < len - 4; i++) f.bytes.push_back(byte'($urandom));
      fcs = ~crc32(f.bytes, len - 4);
      for (int i = 0; i < 4; i++) f.bytes.push_back(fcs[8*i+:8]);
    end
    if (bad_crc && len > 0) f.bytes[$urandom_range(0, len - 1)] ^= 8'(1 << $urandom_range(0, 7));
    if (err_pos >= 0 && err_pos < len) f.bytes[err_pos] = XgmiiError;

    f.want.length = 14'(len);
    f.want.runt = len < 64;
    f.want.oversize = len > int'(cfg.max_len);
    f.want.truncated = 1'b0;
    f.want.err_char = (err_pos >= 0 && err_pos < len) || end_kind == EndIdle;
    f.want.crc_err = end_kind == EndTerm && crc32(f.bytes, len) != CrcResidue;
    f.want.good = !(f.want.runt || f.want.oversize || f.want.err_char || f.want.crc_err);
    if (len == 0 || len > int'(cfg.max_len) || end_kind == EndNone) f.want_valid = 1'b0;

    align_lane(lane, min_idle);
    push_char(XgmiiStart, 1'b1, f.id);
    for (int i = 0; i < 6; i++) push_char(8'h55, 1'b0, f.id);
    push_char(8'hd5, 1'b0, f.id);
    for (int i = 0; i < len; i++) push_char(f.bytes[i], (i == err_pos), f.id);
    if (end_kind == EndTerm) push_char(XgmiiTerm, 1'b1, f.id);
    if (end_kind == EndIdle) push_char(XgmiiIdle, 1'b1, f.id);
    intents[f.id] = f;
  endtask

  task automatic send_good(input int len, input int lane);
    send_frame(len, lane, 12, 1'b0, -1, EndTerm, 1'b1);
  endtask

  // frame ended by the /S/ of the next one in next_lane
  task automatic send_truncated(input int len, input int lane, input int next_lane,
                                input int next_len, input logic want_valid);
    send_frame(len, lane, 12, 1'b0, -1, EndNone, 1'b0);
    fill_to_lane(next_lane, next_id - 1);
    send_frame(next_len, next_lane, 0, 1'b0, -1, EndTerm, want_valid);
  endtask

  task automatic link_fault_sets(input int n);
    for (int k = 0; k < n; k++) begin
      align_lane($urandom_range(0, Lanes - 1), 0);
      push_char(XgmiiSeq, 1'b1, -1);
      push_char(8'h00, 1'b0, -1);
      push_char(8'h00, 1'b0, -1);
      push_char(8'h01, 1'b0, -1);
      push_idle(4);
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic wait_drain();
    while (chars_q.size() > 0) wait_cycles(1);
    wait_cycles(30);
  endtask

  // reset with the character queue flushed; frames sent before it are forgotten
  task automatic apply_reset(input int n);
    rst_n = 1'b0;
    wait_cycles(n);
    chars_q.delete();
    rxd = {Lanes{{8{XgmiiIdle}}}};
    rxc = '1;
    reset_reference();
    rst_n = 1'b1;
  endtask

  function automatic void reset_reference();
    state = StIdle;
    cur = new_frame();
    done_frames.delete();
    prev_start3 = 1'b0;
    verdict_word = -1;
    verdicts_in_word = 0;
    corr_source = '0;
    corr_active = '0;
    corr_next = '0;
    corr_busy = 1'b0;
    corr_start = -1;
    for (int i = 0; i < HistDepth; i++) exp_hist[i] = '{default: 0};
    exp_total.delete();
    got_total.delete();
    first_cycle = cycle + 1;
    last_block_ts = '0;
    last_block_word = cycle;
  endfunction

  // tests
  task automatic test_basic();
    for (int i = 0; i < 300; i++) begin
      send_frame($urandom_range(64, 400), $urandom_range(0, 3), $urandom_range(12, 40), 1'b0,
                 -1, EndTerm, 1'b1);
    end
  endtask

  // every start lane against every end byte, and the keys and stamps of each start lane
  task automatic test_lanes();
    for (int bad = 0; bad < 2; bad++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int len = 64; len < 96; len++) send_frame(len, lane, 12, bad[0], -1, EndTerm, 1'b1);
      end
    end
  endtask

  // frames at the shortest gap, the end of one and the start of the next in one word
  task automatic test_b2b();
    for (int i = 0; i < 400; i++) begin
      send_frame($urandom_range(64, 130), $urandom_range(0, 3), 12 - $urandom_range(0, 4), 1'b0,
                 -1, EndTerm, 1'b1);
    end
    for (int len = 64; len < 96; len++) begin
      for (int lane = 0; lane < Lanes; lane++) send_frame(len, lane, 1, 1'b0, -1, EndTerm, 1'b1);
    end
  endtask

  task automatic test_errors();
    // runts, empty frames and the shortest frames in every lane
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int len = 0; len < 70; len += 3) send_frame(len, lane, 12, 1'b0, -1, EndTerm, 1'b1);
      send_frame(0, lane, 12, 1'b0, -1, EndIdle, 1'b0);
    end
    // /E/ at every byte of a block
    for (int pos = 0; pos < 32; pos++) send_frame(90, pos % Lanes, 12, 1'b0, 16 + pos, EndTerm,
                                                  1'b1);
    // crc errors
    for (int i = 0; i < 40; i++) send_frame($urandom_range(64, 300), i % Lanes, 12, 1'b1, -1,
                                            EndTerm, 1'b1);
    // ended by idle, or by another control character, in every byte
    for (int i = 0; i < 32; i++) send_frame(70 + i, i % Lanes, 12, 1'b0, -1, EndIdle, 1'b1);
    for (int i = 0; i < 8; i++) begin
      send_frame(80 + i, i % Lanes, 12, 1'b0, -1, EndNone, 1'b0);
      push_char(8'h5c, 1'b1, -1);
    end
    // /S/ outside byte 0 of a lane is an error character inside a frame and ignored outside
    for (int k = 1; k < 8; k++) begin
      send_frame(100, k % Lanes, 12, 1'b0, -1, EndNone, 1'b0);
      while ((chars_q.size() % 8) != k) push_char(8'h11, 1'b0, next_id - 1);
      push_char(XgmiiStart, 1'b1, next_id - 1);
      for (int i = 0; i < 20; i++) push_char(8'h22, 1'b0, next_id - 1);
      push_char(XgmiiTerm, 1'b1, next_id - 1);
      align_lane(0, 4);
      for (int i = 0; i < k; i++) push_idle(1);
      push_char(XgmiiStart, 1'b1, -1);
      push_idle(40);
    end
    // truncation by the next /S/, every pair of lanes
    for (int a = 0; a < Lanes; a++) begin
      for (int b = 0; b < Lanes; b++) begin
        send_truncated(70 + a, a, b, 64 + b, 1'b1);
        send_truncated(5 + a, a, b, 64, 1'b1);
      end
    end
  endtask

  // the word with two ends, and the other meetings of two /S/
  task automatic test_two_verdicts();
    for (int rep = 0; rep < 4; rep++) begin
      // frame A truncated by an /S/ in lane 1, runt B ended by /T/ in lane 3
      for (int t = 0; t < 8; t++) begin
        send_frame(100 + 8 * rep, 0, 12, 1'b0, -1, EndNone, 1'b0);
        fill_to_lane(1, next_id - 1);
        push_char(XgmiiStart, 1'b1, next_id);
        for (int i = 0; i < 7; i++) push_char(i == 6 ? 8'hd5 : 8'h55, 1'b0, next_id);
        for (int i = 0; i < 8 + t; i++) push_char(8'(i), 1'b0, next_id);
        push_char(XgmiiTerm, 1'b1, next_id);
        next_id++;
        push_idle(20);
      end
      // two /S/ in one word: the second is an error character
      for (int a = 0; a < Lanes; a++) begin
        for (int b = a + 1; b < Lanes; b++) begin
          align_lane(a, 12);
          push_char(XgmiiStart, 1'b1, next_id);
          for (int i = 0; i < 7; i++) push_char(i == 6 ? 8'hd5 : 8'h55, 1'b0, next_id);
          while (chars_q.size() % WordBytes != 8 * b) push_char(8'h33, 1'b0, next_id);
          push_char(XgmiiStart, 1'b1, next_id);
          for (int i = 0; i < 60 + rep; i++) push_char(8'h44, 1'b0, next_id);
          push_char(XgmiiTerm, 1'b1, next_id);
          next_id++;
        end
      end
      // a start in lane 3, then /S/ in each lane of the next word
      for (int b = 0; b < Lanes; b++) begin
        align_lane(3, 12);
        push_char(XgmiiStart, 1'b1, next_id);
        for (int i = 0; i < 7; i++) push_char(i == 6 ? 8'hd5 : 8'h55, 1'b0, next_id);
        while (chars_q.size() % WordBytes != 8 * b) push_char(8'h66, 1'b0, next_id);
        push_char(XgmiiStart, 1'b1, next_id);
        for (int i = 0; i < 70; i++) push_char(8'h77, 1'b0, next_id);
        push_char(XgmiiTerm, 1'b1, next_id);
        next_id++;
      end
      // an empty frame whose /S/ truncates an earlier frame in the same word
      for (int b = 1; b < Lanes; b++) begin
        send_frame(90, 0, 12, 1'b0, -1, EndNone, 1'b0);
        fill_to_lane(b, next_id - 1);
        push_char(XgmiiStart, 1'b1, next_id);
        for (int i = 0; i < 7; i++) push_char(i == 6 ? 8'hd5 : 8'h55, 1'b0, next_id);
        push_char(XgmiiTerm, 1'b1, next_id);
        next_id++;
      end
    end
  endtask

  task automatic test_cut();
    int limits[$];
    limits = '{0, 1, 7, 8, 9, 63, 64, 65, 100, 127, 128, 129, 1518, 1522};
    foreach (limits[k]) begin
      wait_drain();
      cfg.max_len = 14'(limits[k]);
      wait_cycles(2);
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int d = -9; d <= 9; d++) begin
          if (limits[k] + d >= 0) send_frame(limits[k] + d, lane, 12, 1'b0, -1, EndTerm, 1'b1);
        end
        send_frame(limits[k] + 40, lane, 12, 1'b0, -1, EndTerm, 1'b0);
        send_frame(limits[k] + 9, lane, 12, 1'b0, limits[k] + 3, EndTerm, 1'b0);
      end
    end
    wait_drain();
    cfg.max_len = 14'd16383;
    wait_cycles(2);
    send_frame(16383, 0, 12, 1'b0, -1, EndTerm, 1'b1);
    send_frame(16384, 1, 12, 1'b0, -1, EndTerm, 1'b0);
    send_frame(16500, 3, 12, 1'b0, -1, EndTerm, 1'b0);
    wait_drain();
    cfg.max_len = 14'd1522;
  endtask

  task automatic test_enable();
    for (int i = 0; i < 60; i++) begin
      send_frame($urandom_range(64, 600), i % Lanes, 12, 1'b0, -1, EndTerm, 1'b0);
      wait_cycles($urandom_range(0, 40));
      if (i % 5 == 2) cfg.enable = !cfg.enable;
      if (i % 7 == 3) cfg.max_len = 14'($urandom_range(64, 400));
    end
    wait_drain();
    cfg.enable = 1'b1;
    cfg.max_len = 14'd1522;
  endtask

  task automatic set_correction(input logic signed [31:0] ps);
    wait_drain();
    cfg.enable = 1'b0;
    wait_cycles(5);
    cfg.corr_ps = ps;
    wait_cycles(ConversionCycles + 6);
    cfg.enable = 1'b1;
    wait_cycles(2);
  endtask

  task automatic test_correction();
    logic signed [31:0] values[$];
    values = '{32'sd1, -32'sd1, 32'sd7, 32'sd1000, -32'sd1000, 32'sd123456, -32'sd987654,
               32'sh7fffffff, 32'sh80000000, 32'sd15625};
    for (int i = 0; i < 10; i++) values.push_back($urandom);
    foreach (values[i]) begin
      set_correction(values[i]);
      for (int lane = 0; lane < Lanes; lane++) send_good(64 + 7 * lane, lane);
    end
    // a write while enabled waits for the port to be disabled
    wait_drain();
    cfg.corr_ps = 32'sd5555;
    for (int i = 0; i < 8; i++) send_good(100, i % Lanes);
    wait_drain();
    cfg.enable = 1'b0;
    wait_cycles(ConversionCycles + 6);
    cfg.enable = 1'b1;
    for (int i = 0; i < 8; i++) send_good(100, i % Lanes);
    // disabled while a long frame is open: the value is taken after its last block
    wait_drain();
    cfg.max_len = 14'd9600;
    for (int tail = 0; tail < 6; tail++) begin
      wait_drain();
      send_frame(1500 + 400 * tail, tail % Lanes, 12, 1'b0, -1, EndTerm, 1'b1);
      wait_cycles(10);
      cfg.enable = 1'b0;
      wait_cycles(1);
      cfg.corr_ps = 32'sd777 + tail;
      wait_cycles(2);
      cfg.enable = 1'b1;
      for (int i = 0; i < 40; i++) send_frame(64, i % Lanes, 1, 1'b0, -1, EndTerm, 1'b0);
    end
    wait_drain();
    cfg.max_len = 14'd1522;
    // enabled again before the conversion ends: frames are discarded until it does
    wait_drain();
    cfg.enable = 1'b0;
    wait_cycles(3);
    cfg.corr_ps = -32'sd4444;
    wait_cycles(3);
    cfg.enable = 1'b1;
    for (int i = 0; i < 20; i++) send_frame(64, i % Lanes, 4, 1'b0, -1, EndTerm, 1'b0);
  endtask

  // a disabled port under line-rate traffic is never busy
  task automatic test_disabled();
    int unsigned busy_before;
    wait_drain();
    cfg.enable = 1'b0;
    wait_cycles(2);
    busy_before = busy_cycles;
    for (int i = 0; i < 300; i++) send_frame($urandom_range(0, 100), $urandom_range(0, 3), 1,
                                             1'b0, -1, EndTerm, 1'b0);
    wait_drain();
    check(busy_cycles == busy_before, $sformatf("busy in %0d cycles while disabled",
                                                busy_cycles - busy_before));
    cfg.enable = 1'b1;
    for (int i = 0; i < 20; i++) send_good(64 + i, i % Lanes);
  endtask

  task automatic test_init();
    init_done = 1'b0;
    for (int i = 0; i < 20; i++) send_frame(64 + i, i % Lanes, 12, 1'b0, -1, EndTerm, 1'b0);
    wait_cycles(60);
    init_done = 1'b1;
    for (int i = 0; i < 20; i++) send_good(64 + i, i % Lanes);
  endtask

  // steps and increment changes inside long frames, so every block keeps its own time
  task automatic test_step();
    step_rate = 40;
    incr_rate = 20;
    for (int i = 0; i < 120; i++) send_good($urandom_range(200, 1500), $urandom_range(0, 3));
    wait_drain();
    step_rate = 0;
    incr_rate = 0;
  endtask

  task automatic test_link_fault();
    for (int i = 0; i < 40; i++) begin
      link_fault_sets($urandom_range(1, 5));
      send_good($urandom_range(64, 120), i % Lanes);
      // several lanes of one word count once, other bytes not at all
      align_lane(0, 0);
      for (int l = 0; l < Lanes; l++) begin
        push_char(XgmiiSeq, 1'b1, -1);
        push_char(XgmiiSeq, 1'b1, -1);
        push_idle(6);
      end
      align_lane(0, 4);
      push_idle(4);
      push_char(XgmiiSeq, 1'b1, -1);
      push_idle(27);
    end
  endtask

  task automatic random_traffic(input int n);
    int r;
    for (int i = 0; i < n; i++) begin
      r = $urandom_range(0, 99);
      if (r < 55) send_frame($urandom_range(60, 400), $urandom_range(0, 3), $urandom_range(1, 20),
                             1'b0, -1, EndTerm, 1'b0);
      else if (r < 62) send_frame($urandom_range(60, 400), $urandom_range(0, 3), 4, 1'b1, -1,
                                  EndTerm, 1'b0);
      else if (r < 68) send_frame($urandom_range(0, 63), $urandom_range(0, 3), 4, 1'b0, -1,
                                  EndTerm, 1'b0);
      else if (r < 74) send_frame(200, $urandom_range(0, 3), 4, 1'b0, $urandom_range(0, 199),
                                  EndTerm, 1'b0);
      else if (r < 80) send_truncated($urandom_range(1, 200), $urandom_range(0, 3),
                                      $urandom_range(0, 3), $urandom_range(0, 100), 1'b0);
      else if (r < 84) send_frame($urandom_range(1, 200), $urandom_range(0, 3), 4, 1'b0, -1,
                                  EndIdle, 1'b0);
      else if (r < 88) begin
        // stray control and start characters at any byte
        push_idle($urandom_range(0, 40));
        for (int k = 0; k < $urandom_range(1, 6); k++) begin
          push_char(($urandom_range(0, 1) == 0) ? XgmiiStart : XgmiiTerm, 1'b1, -1);
          for (int j = 0; j < $urandom_range(0, 30); j++) push_char(byte'($urandom), 1'b0, -1);
        end
      end
      else if (r < 92) link_fault_sets($urandom_range(1, 3));
      else if (r < 96) cfg.max_len = 14'($urandom_range(0, 1600));
      else cfg.enable = ($urandom_range(0, 3) != 0);
      if (chars_q.size() > 8000) wait_cycles(200);
    end
    cfg.enable = 1'b1;
  endtask

  // reset in mid-frame, then a frame whose /S/ is in the first cycle after the release
  task automatic test_reset();
    for (int k = 0; k < 12; k++) begin
      random_traffic(100);
      cfg.enable = 1'b1;
      cfg.max_len = 14'd1522;
      // a word of idle first, so that no earlier /S/ in lane 3 can make this /S/ an error
      send_frame(1500, k % Lanes, 40, 1'b0, -1, EndTerm, 1'b0);
      while (chars_q.size() > 1000 - 8 * k) wait_cycles(1);
      check(busy, "no frame held when the reset starts");
      rst_n = 1'b0;
      wait_cycles($urandom_range(1, 3));
      chars_q.delete();
      rxd = {Lanes{{8{XgmiiIdle}}}};
      rxc = '1;
      reset_reference();
      cfg.max_len = 14'd1522;
      // the first word after the release holds the /S/
      send_frame(64 + 20 * k, k % Lanes, 0, 1'b0, -1, EndTerm, 1'b1);
      rst_n = 1'b1;
      wait_drain();
    end
  endtask

  // reset with a correction in use and with a conversion running; the reset sets C to zero
  task automatic test_reset_correction();
    for (int k = 0; k < 4; k++) begin
      set_correction(32'sd123456 + 1000 * k);
      for (int lane = 0; lane < Lanes; lane++) send_good(64 + 5 * lane, lane);
      send_frame(1500, k % Lanes, 12, 1'b0, -1, EndTerm, 1'b0);
      while (chars_q.size() > 800) wait_cycles(1);
      if (k % 2 == 1) begin
        // a new value converting while disabled, cut off by the reset
        cfg.enable = 1'b0;
        wait_cycles(2);
        cfg.corr_ps = -32'sd55555 - k;
        wait_cycles(20);
      end
      rst_n = 1'b0;
      wait_cycles(2);
      chars_q.delete();
      rxd = {Lanes{{8{XgmiiIdle}}}};
      rxc = '1;
      reset_reference();
      rst_n = 1'b1;
      if (k % 2 == 1) begin
        // the value still differs from zero, so a conversion starts after the release
        wait_cycles(ConversionCycles + 10);
        cfg.enable = 1'b1;
        wait_cycles(2);
      end
      for (int i = 0; i < 12; i++) send_good(64 + i, i % Lanes);
      wait_drain();
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    // a test line can pick a seed of its own on top of the run's seed
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("test_seed=%d", test_seed)) seed = seed + 1000 * test_seed;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    frames_checked = 0;
    verdicts_checked = 0;
    two_verdict_cycles = 0;
    intents_checked = 0;
    busy_cycles = 0;
    back_steps_seen = 0;
    next_id = 0;
    cycle = 0;
    check(crc32_known_answer(), "reference crc-32 against its check value");
    tb_now = {64'd1_000_000, 16'h0};
    tb_tap = 32'hffff_f000;
    tb_step = '0;
    tb_incr = 32'd167773;
    step_rate = 0;
    incr_rate = 0;
    tb_in = '0;
    rxd = {Lanes{{8{XgmiiIdle}}}};
    rxc = '1;
    cfg.enable = 1'b1;
    cfg.max_len = 14'd1522;
    cfg.corr_ps = '0;
    init_done = 1'b1;
    reset_reference();
    wait_cycles(5);
    first_cycle = cycle + 1;
    rst_n = 1'b1;
    wait_cycles(5);

    case (test_name)
      "basic": test_basic();
      "lanes": test_lanes();
      "b2b": test_b2b();
      "errors": test_errors();
      "two_verdicts": test_two_verdicts();
      "cut": test_cut();
      "enable": test_enable();
      "correction": test_correction();
      "init": test_init();
      "disabled": test_disabled();
      "step": test_step();
      "link_fault": test_link_fault();
      "reset": test_reset();
      "reset_correction": test_reset_correction();
      "random": begin
        step_rate = 5;
        incr_rate = 2;
        set_correction(32'sd2500);
        random_traffic(4000);
      end
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    wait_drain();
    check(!busy, "busy after the traffic drained");
    foreach (exp_total[f]) begin
      $display("%s: %0d expected", f, exp_total[f]);
    end
    check(got_total.exists("frame") && got_total["frame"] == (exp_total.exists("frame") ?
          exp_total["frame"] : 0), "frame count");
    $display("%0d checks, %0d errors, %0d frames and %0d verdicts compared, %0d cycles with two",
             checks, errors, frames_checked, verdicts_checked, two_verdict_cycles);
    $display("%0d verdicts matched the generator's intent, busy in %0d cycles, %0d blocks after a step back",
             intents_checked, busy_cycles, back_steps_seen);
    if (errors == 0 && checks > 0 && frames_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
