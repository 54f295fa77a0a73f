// included inside the anonymous namespace of tb_top.cpp, whose helpers it uses

// holds of the flow table and the tracker from the applying pulse, as the registers section
// gives them for an idle block, for one long frame in flight, for full event queues and payload
// buffers of six-byte messages on every port, and after an apply-now
struct Hold {
  u64 flow, tracker;
};
constexpr Hold IdleHold = {10, 175};
constexpr Hold LongFrameHold = {540, 710};
constexpr Hold ApplyNowHold = {2, 66};
constexpr Hold FullQueueHold = {3010, 3220};

// a write held behind a full buffer is answered two cycles after its hold ends, a read of the
// flow table up to three, and a read of the tracker two cycles after that
constexpr u64 HeldWriteAnswer = 2, HeldFlowReadAnswer = 3, TrackerReadExtra = 2;

// a host access placed so that its handshake falls in a given time base cycle
struct TimedAccess {
  u64 issued = 0;
  u64 handshake = 0;
  u64 response = 0;
  u32 data = 0;
  unsigned resp = 0;
};

TimedAccess timed_write_now(Env &env, u32 addr, u32 data) {
  Harness &h = *env.h;
  TimedAccess access;
  access.issued = h.cycle;
  h.write32(addr, data);
  access.handshake = h.write_log.back().cycle;
  access.response = h.last_b_cycle;
  access.resp = h.last_resp;
  return access;
}

TimedAccess timed_write(Env &env, u32 addr, u32 data, kltm::i64 cycle) {
  Harness &h = *env.h;
  u64 before = h.cycle;
  h.write32(KLT_SCRATCH, 0);
  u64 delay = h.write_log.back().cycle - before;
  run_to(env, env.model.cycle0 + (u64)cycle - delay);
  return timed_write_now(env, addr, data);
}

TimedAccess timed_read(Env &env, u32 addr) {
  Harness &h = *env.h;
  TimedAccess access;
  access.issued = h.cycle;
  access.data = h.read32(addr);
  access.handshake = h.last_ar_cycle;
  access.response = h.last_r_cycle;
  access.resp = h.last_resp;
  return access;
}

// cycles from the start of an access to its response, for a register that no unit holds
struct PlainTiming {
  u64 write = 0, read = 0;
};

PlainTiming plain_timing(Env &env) {
  TimedAccess write = timed_write_now(env, KLT_SCRATCH, 0x5A5A0000);
  TimedAccess read = timed_read(env, KLT_SCRATCH);
  return {write.response - write.issued, read.response - read.issued};
}

// every rule, profile, percentile and threshold word of the build, with its writable bits
std::vector<RegSpec> unit_config_words(const kltm::Config &cfg) {
  std::vector<RegSpec> words;
  for (const RegSpec &reg : register_table(cfg)) {
    std::string name = reg.name;
    if (name == "RULE" || name == "PROFILE" || name == "TYPE_MAP" || name.rfind("PCT_Q", 0) == 0 ||
        name.rfind("THRESH", 0) == 0)
      words.push_back(reg);
  }
  return words;
}

u32 merge_strobes(u32 old_value, u32 value, u32 strb) {
  u32 keep = 0;
  for (unsigned b = 0; b < 4; b++)
    if (!((strb >> b) & 1)) keep |= 0xFFu << (8 * b);
  return (old_value & keep) | (value & ~keep);
}

// the boundary that a length requested in time base cycle c gives, at the plain increment and
// without steps: the first multiple above the time of c, or the next when the switch passes it
kltm::i64 first_boundary_after(Env &env, kltm::i64 request, u64 length) {
  kltm::Model plain;
  plain.cycle0 = env.model.cycle0;
  u64 multiple = kltm::next_multiple((u64)(plain.now(request) >> 16), length);
  if (kltm::ns_reached((u64)(plain.now(request + kltm::LengthLead) >> 16), multiple))
    multiple = kltm::next_multiple(multiple, length);
  return reaching(plain, request + kltm::LengthLead + 2, (i128)multiple);
}

// a rule write held during the pending-bank load after an applying boundary, with frames in
// flight on six ports; it takes effect at the next apply
void test_rule_hold(Env &env) {
  struct Seen {
    kltm::i64 boundary = 0;
    PlainTiming plain;
    TimedAccess write, second_write, held_read, read_back;
    u32 first_word = 0, written = 0;
  };
  auto seen = std::make_shared<Seen>();
  TrafficOptions options;
  options.absolute = true;
  options.settle = 40000;
  options.limit = 4000000;
  options.tune = [](Env &e) { e.cfg.interval_len = 100000; };
  options.during = [seen](Env &e) {
    Harness &h = *e.h;
    h.access_limit = 100000;
    unsigned stream = apply_stream_a(e.cfg);

    // first apply at the 100 us boundary: new A/B stream on both feed rules
    kltm::Config first = e.cfg;
    for (unsigned r = 0; r < 2; r++) {
      first.rules[r].action.stream_a = stream;
      write_rule(h, r, first.rules[r]);
    }
    h.write32(KLT_CTRL, KLT_CTRL_APPLY);
    e.model.request_apply(h.write_log.back().cycle + 2, first);

    // rule 1 written in the cycle after the boundary, the ports word of rule 0 written again
    // with its applied value right behind it, then the stream words read back
    kltm::Config second = first;
    second.rules[1].action.stream_a = stream + 1;
    seen->plain = plain_timing(e);
    seen->first_word = rule_word(first.rules[0], KLT_RULE_STREAMS);
    seen->written = rule_word(second.rules[1], KLT_RULE_STREAMS);
    seen->boundary = plain_reaching(e, 100000);
    seen->write = timed_write(e, KLT_RULE(1, KLT_RULE_STREAMS), seen->written, seen->boundary + 1);
    seen->second_write = timed_write_now(e, KLT_RULE(0, KLT_RULE_PORTS), rule_word(first.rules[0], KLT_RULE_PORTS));
    seen->held_read = timed_read(e, KLT_RULE(0, KLT_RULE_STREAMS));
    seen->read_back = timed_read(e, KLT_RULE(1, KLT_RULE_STREAMS));

    // second apply at the 800 us boundary
    h.write32(KLT_CTRL, KLT_CTRL_APPLY);
    e.model.request_apply(h.write_log.back().cycle + 2, second);
  };
  options.extra = [seen](Env &e, std::vector<HostRecord> &host) {
    const kltm::Model &m = e.model;
    Harness &h = *e.h;
    if (!e.check.check(m.boundary_cycles.size() >= 2 && m.boundary_cycles[0] == seen->boundary,
                       "model boundaries %zu, the first in cycle %lld, expected %lld", m.boundary_cycles.size(),
                       m.boundary_cycles.empty() ? -1ll : (long long)m.boundary_cycles[0], (long long)seen->boundary))
      return;
    check_swap(e, host, 2);

    // the writes came right after the boundary and were answered within the hold
    kltm::i64 handshake = m.tb_cycle(seen->write.handshake);
    u64 first_answer = seen->write.response - seen->write.issued;
    u64 second_answer = seen->second_write.response - seen->second_write.issued;
    u64 read_answer = seen->held_read.response - seen->held_read.issued;
    std::printf("rule writes after the boundary: handshake %lld cycles after it, answers after %llu and %llu cycles, "
                "read after %llu (plain write %llu, read %llu)\n",
                (long long)(handshake - seen->boundary), (unsigned long long)first_answer,
                (unsigned long long)second_answer, (unsigned long long)read_answer,
                (unsigned long long)seen->plain.write, (unsigned long long)seen->plain.read);
    e.check.check(handshake > seen->boundary && handshake <= seen->boundary + 3,
                  "rule write handshake %lld cycles after the boundary", (long long)(handshake - seen->boundary));
    // the first write goes to the buffer and is answered at once, the second waits for the hold
    u64 pulse = m.cycle0 + (u64)seen->boundary;
    e.check.check(seen->write.resp == 0 && first_answer <= seen->plain.write,
                  "first rule write answered after %llu cycles with resp %u", (unsigned long long)first_answer,
                  seen->write.resp);
    u64 write_limit = std::max(seen->second_write.issued + seen->plain.write,
                               pulse + LongFrameHold.flow + HeldWriteAnswer);
    e.check.check(seen->second_write.resp == 0 && seen->second_write.response <= write_limit,
                  "second rule write answered %llu cycles after the pulse, limit %llu",
                  (unsigned long long)(seen->second_write.response - pulse), (unsigned long long)(write_limit - pulse));

    // read-back after the load, before the next apply and at the end
    u64 read_limit = std::max(seen->held_read.issued + seen->plain.read,
                              pulse + LongFrameHold.flow + HeldFlowReadAnswer);
    e.check.check(seen->held_read.resp == 0 && seen->held_read.data == seen->first_word &&
                      seen->held_read.response <= read_limit,
                  "rule 0 word 6 read after the boundary: 0x%08x %llu cycles after the pulse (limit %llu), applied "
                  "0x%08x",
                  seen->held_read.data, (unsigned long long)(seen->held_read.response - pulse),
                  (unsigned long long)(read_limit - pulse), seen->first_word);
    e.check.check(seen->read_back.data == seen->written, "rule 1 word 6 reads 0x%08x after the write of 0x%08x",
                  seen->read_back.data, seen->written);
    u32 last = h.read32(KLT_RULE(1, KLT_RULE_STREAMS));
    e.check.check(last == seen->written, "rule 1 word 6 reads 0x%08x after the second apply, written 0x%08x", last,
                  seen->written);

    // the written stream appears from the second apply on, and the long frame pairs across the first
    unsigned stream = apply_stream_a(e.cfg);
    std::map<unsigned, std::map<unsigned, unsigned>> by_interval;
    unsigned long_before = 0, long_after = 0;
    for (const HostRecord &r : host) {
      if (r.outcome == kltm::OutMeasured && r.rule == 1) by_interval[r.interval][r.stream]++;
      if (r.channel == 1 && r.port == 4 && r.interval == 0) long_before++;
      if (r.channel == 1 && r.port == 5 && r.interval == 1 && r.outcome == kltm::OutMeasured) long_after++;
    }
    e.check.check(by_interval[1][stream] > 0 && by_interval[1][stream + 1] == 0 && by_interval[2][stream + 1] > 0 &&
                      by_interval[2][stream] == 0,
                  "rule 1 measurements in streams %u and %u: %u and %u between the applies, %u and %u after", stream,
                  stream + 1, by_interval[1][stream], by_interval[1][stream + 1], by_interval[2][stream],
                  by_interval[2][stream + 1]);
    e.check.check(long_before == 60 && long_after == 60, "long frame: %u updates before the boundary, %u pairs after",
                  long_before, long_after);
  };
  traffic_test(env, "rule_hold", options);
}

// the model's first boundary is the expected one and the block applied at it; gives its key
bool check_applied_boundary(Env &env, kltm::i64 boundary, u64 &key) {
  Harness &h = *env.h;
  Checker &c = env.check;
  const kltm::Model &m = env.model;
  if (!c.check(!m.boundary_cycles.empty() && m.boundary_cycles[0] == boundary,
               "model boundary in cycle %lld, expected %lld",
               m.boundary_cycles.empty() ? -1ll : (long long)m.boundary_cycles[0], (long long)boundary))
    return false;
  key = m.boundary_keys[0];
  c.check(h.read32(KLT_TB_INTERVAL_NUM) == 1 && !(h.read32(KLT_STATUS) & KLT_STATUS_APPLY_PENDING),
          "no apply at the boundary: TB_INTERVAL_NUM %u, STATUS 0x%x", h.read32(KLT_TB_INTERVAL_NUM),
          h.read32(KLT_STATUS));
  return true;
}

// nothing late or excluded, and the records as sent less the counted drops
void check_records_as_sent(Env &env, const PortFrames &sent) {
  Harness &h = *env.h;
  Checker &c = env.check;
  std::vector<HostRecord> host;
  for (const Beat &beat : read_ring(h, KLT_RING_RECORDS)) host.push_back(decode_record(beat));
  c.check(read_counter(h, KLT_CNT_EXPORT_DROP(0)) == 0, "record ring drops");
  c.check(read_counter(h, KLT_CNT_MERGER_LATE) == 0, "late events: %u", read_counter(h, KLT_CNT_MERGER_LATE));
  c.check(read_counter(h, KLT_CNT_MERGER_SKEW_EXCLUDED) == 0, "skew exclusions: %u",
          read_counter(h, KLT_CNT_MERGER_SKEW_EXCLUDED));
  check_invariants(env, host);
  check_port_accounting(env, host, sent);
}

// the first write after the boundary goes to the owner's buffer, and the second waits for the
// hold and is answered in E + 2, within the bound and after the events of one long frame left
void check_held_writes(Env &env, const char *owner, const char *what, const PlainTiming &plain,
                       const TimedAccess &first, const TimedAccess &second, kltm::i64 boundary, u64 bound,
                       u64 long_frame_bound) {
  Checker &c = env.check;
  const kltm::Model &m = env.model;
  u64 pulse = m.cycle0 + (u64)boundary;
  kltm::i64 handshake = m.tb_cycle(first.handshake);
  c.check(handshake > boundary && handshake <= boundary + 3, "%s write handshake %lld cycles after the boundary",
          what, (long long)(handshake - boundary));
  u64 first_answer = first.response - first.issued;
  c.check(first.resp == 0 && first_answer <= plain.write, "first %s write answered after %llu cycles with resp %u",
          what, (unsigned long long)first_answer, first.resp);
  u64 limit = std::max(second.issued + plain.write, pulse + bound + HeldWriteAnswer);
  u64 hold = second.response - HeldWriteAnswer - pulse;
  std::printf("%s hold with every event queue full: %llu cycles from the boundary pulse (bound %llu), "
              "held write answered %llu cycles after its start\n",
              owner, (unsigned long long)hold, (unsigned long long)bound,
              (unsigned long long)(second.response - second.issued));
  c.check(second.resp == 0 && second.response <= limit,
          "held %s write answered %llu cycles after the pulse, limit %llu", what,
          (unsigned long long)(second.response - pulse), (unsigned long long)(limit - pulse));
  c.check(second.response > pulse + long_frame_bound,
          "held %s write answered %llu cycles after the pulse, before the events keyed ahead of the boundary left",
          what, (unsigned long long)(second.response - pulse));
}

// every port sends the long frames of a case, enough to fill its event queue, under an interval
// long enough to stage an apply
void bring_up_full_queues(Env &env, const char *case_name) {
  Harness &h = *env.h;
  long_frame_config(env, 0xFF);
  env.cfg.interval_len = 100000;
  bring_up(env);
  h.access_limit = 100000;
  probe_log.clear();
  load_case(h, case_name, env.test, env.seed, env.model.cycle0);
}

// an apply to a staged configuration and two writes right after its boundary
struct HeldApply {
  PlainTiming plain;
  kltm::i64 boundary = 0;
  TimedAccess first, second;
  PortFrames sent;
};

// the first write lands one cycle after the boundary and the second follows at once, so that it
// waits behind the first for the hold
HeldApply apply_with_held_writes(Env &env, const kltm::Config &next, u32 first_addr, u32 first_value,
                                 u32 second_addr, u32 second_value) {
  Harness &h = *env.h;
  HeldApply run;
  h.write32(KLT_CTRL, KLT_CTRL_APPLY);
  env.model.request_apply(h.write_log.back().cycle + 2, next);

  run.plain = plain_timing(env);
  run.boundary = plain_reaching(env, 100000);
  run.first = timed_write(env, first_addr, first_value, run.boundary + 1);
  run.second = timed_write_now(env, second_addr, second_value);
  drain(env);
  run_model(env);
  run.sent = frames_sent(env);
  return run;
}

// the boundary applied, every event queue full of events keyed before it, and the records as
// sent; a non-negative frames_after also asks for that many frames keyed after the boundary on
// every port
bool check_full_queues(Env &env, const HeldApply &run, int frames_after) {
  Harness &h = *env.h;
  Checker &c = env.check;
  const kltm::Model &m = env.model;

  // the boundary and its apply
  u64 key = 0;
  if (!check_applied_boundary(env, run.boundary, key)) return false;

  // the queues
  std::array<u64, 8> before{}, after{};
  for (const kltm::WireFrame &frame : h.sent) {
    u64 frame_key = 2 * (u64)m.tb_cycle(frame.cycle) + (frame.lane4 ? 1 : 0);
    if (frame_key < key && frame.bytes.size() == LongFrameLength) before[frame.port] += PerLongFrame;
    if (frame_key >= key) after[frame.port]++;
  }
  for (unsigned n = 0; n < 8; n++) {
    u32 drops = read_counter(h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_FIFO_DROP));
    bool followed = frames_after < 0 || after[n] == (u64)frames_after;
    c.check(before[n] == 3 * PerLongFrame && followed && drops > 0,
            "port %u: %llu messages keyed before the boundary, %llu frames after it, %u event queue drops", n,
            (unsigned long long)before[n], (unsigned long long)after[n], drops);
  }

  check_records_as_sent(env, run.sent);
  return true;
}

// the flow table's hold at its worst case: every event queue full of events keyed before an
// applying boundary, then two rule writes right after it, the second of which waits for the hold
void test_rule_hold_full(Env &env) {
  Harness &h = *env.h;
  Checker &c = env.check;
  bring_up_full_queues(env, "rule_hold_full");

  // the apply: rule 0 moves to a new stream
  kltm::Config next = env.cfg;
  next.rules[0].action.stream_a = apply_stream_a(env.cfg);
  write_rule(h, 0, next.rules[0]);

  kltm::Rule changed = next.rules[1];
  changed.action.stream_a = apply_stream_a(env.cfg) + 1;
  u32 first_value = rule_word(changed, KLT_RULE_STREAMS);
  u32 second_value = rule_word(changed, KLT_RULE_PORTS);
  HeldApply run = apply_with_held_writes(env, next, KLT_RULE(1, KLT_RULE_STREAMS), first_value,
                                         KLT_RULE(1, KLT_RULE_PORTS), second_value);
  if (!check_full_queues(env, run, -1)) return;

  // the last frames commit about 260 cycles after the pulse, and their kept events leave one per cycle at most
  check_held_writes(env, "flow table", "rule", run.plain, run.first, run.second, run.boundary, FullQueueHold.flow,
                    LongFrameHold.flow);
  u32 streams = h.read32(KLT_RULE(1, KLT_RULE_STREAMS)), ports = h.read32(KLT_RULE(1, KLT_RULE_PORTS));
  c.check(streams == first_value && ports == second_value, "rule 1 reads 0x%08x 0x%08x, written 0x%08x 0x%08x",
          ports, streams, second_value, first_value);
}

// the tracker's hold at its worst case: every event queue full of events keyed before an
// applying boundary that changes a threshold of every stream, A/B updates keyed after it that
// reach the tracker during its copy, and two threshold writes right after the boundary, the
// second of which waits for the hold
void test_thresh_hold_full(Env &env) {
  Harness &h = *env.h;
  Checker &c = env.check;
  bring_up_full_queues(env, "thresh_hold_full");

  // the apply: thresholds left disabled, so that no alarm fires, and the A/B streams moved to the
  // last two streams, which the copy reaches last
  kltm::Config next = env.cfg;
  for (unsigned s = 0; s < env.cfg.num_streams; s++) {
    next.thresh[s][0] = {false, 300 + s, 320 + s, 5};
    write_threshold(h, s, 0, next.thresh[s][0]);
  }
  unsigned last_stream = env.cfg.num_streams - 1;
  for (unsigned r = 0; r < 2; r++) {
    next.rules[r].action.stream_a = last_stream;
    next.rules[r].action.stream_b = last_stream - 1;
    write_rule(h, r, next.rules[r]);
  }

  kltm::Threshold changed = {false, 400, 410, 7};
  u32 first_value = thresh_ctrl_word(changed);
  HeldApply run = apply_with_held_writes(env, next, KLT_THRESH_CTRL(StreamAb, 1), first_value,
                                         KLT_THRESH_MIN_COUNT(StreamAb, 1), changed.min_count);
  u64 pulse = env.model.cycle0 + (u64)run.boundary;

  // updates keyed after the boundary follow the full queues
  if (!check_full_queues(env, run, 100)) return;

  // updates of streams not yet copied landed in the tracker during the copy that ends the hold;
  // the merger numbers events after the drops, so they are counted by cycle and stream
  u64 hold = run.second.response - HeldWriteAnswer - pulse;
  u64 swap = pulse + hold - env.cfg.num_streams - 1, ahead_of_copy = 0, after_copy = 0;
  for (const auto &update : probe_seen().updates) {
    if (update.first > swap && update.first < swap + 1 + update.second) ahead_of_copy++;
    if (update.first >= pulse + hold) after_copy++;
  }
  std::printf("%llu histogram updates of streams not yet copied during the last %u cycles of the hold, %llu after "
              "it\n",
              (unsigned long long)ahead_of_copy, env.cfg.num_streams + 1, (unsigned long long)after_copy);
  c.check(ahead_of_copy > 0, "no update of a stream not yet copied reached the tracker during its copy");

  // the swap that ends the hold lies between the last update of the old A/B streams and the first
  // of the new ones
  u64 last_old = 0, first_new = ~0ull;
  for (const auto &update : probe_seen().updates) {
    if (update.second == StreamAb || update.second == StreamBLeads) last_old = std::max(last_old, update.first);
    if (update.second + 1 >= last_stream) first_new = std::min(first_new, update.first);
  }
  std::printf("swap %lld cycles after the pulse by the hold, last update of the old streams %lld, first of the new "
              "%lld\n",
              (long long)(swap - pulse), (long long)(last_old - pulse), (long long)(first_new - pulse));
  c.check(last_old < swap && first_new > swap,
          "swap %lld cycles after the pulse by the hold, last update of the old streams %lld, first of the new %lld",
          (long long)(swap - pulse), (long long)(last_old - pulse), (long long)(first_new - pulse));

  check_held_writes(env, "tracker", "threshold", run.plain, run.first, run.second, run.boundary,
                    FullQueueHold.tracker, LongFrameHold.tracker);
  u32 ctrl = h.read32(KLT_THRESH_CTRL(StreamAb, 1)), count = h.read32(KLT_THRESH_MIN_COUNT(StreamAb, 1));
  c.check(ctrl == first_value && count == changed.min_count, "threshold reads 0x%08x %u, written 0x%08x %u", ctrl,
          count, first_value, changed.min_count);
}

// thresholds changed at a boundary with A/B updates of the alarm stream in flight on both sides
void test_thresh_apply(Env &env) {
  struct Side {
    unsigned before[3] = {0, 0, 0}, after[3] = {0, 0, 0};
  };
  TrafficOptions options;
  options.absolute = true;
  options.settle = 40000;
  options.tune = [](Env &e) {
    e.cfg.interval_len = 100000;

    // the pairs land in bin 263 or 264, between threshold and hysteresis, so that an alarm
    // fires on every other update and re-arms on the ones between
    e.cfg.thresh[StreamAb][0] = {true, 250, 280, 1};
    e.cfg.thresh[StreamAb][2] = {true, 100, 500, 3};
    e.cfg.alarm_en[StreamAb][0] = true;
    e.cfg.alarm_en[StreamAb][2] = true;
  };
  options.during = [](Env &e) {
    Harness &h = *e.h;
    run_to(e, e.model.cycle0 + 20000);
    kltm::Config next = e.cfg;
    next.thresh[StreamAb][0] = {true, 200, 300, 2};
    next.thresh[StreamAb][1] = {true, 260, 270, 1};
    next.thresh[StreamAb][2] = {};
    next.alarm_en[StreamAb] = {true, true, false};
    for (unsigned p = 0; p < 3; p++) write_threshold(h, StreamAb, p, next.thresh[StreamAb][p]);
    h.write32(KLT_CTRL, KLT_CTRL_APPLY);
    e.model.request_apply(h.write_log.back().cycle + 2, next);
  };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    const kltm::Model &m = e.model;
    if (!e.check.check(!m.boundary_keys.empty(), "no boundary")) return;
    check_swap(e, host, 1);

    // the model itself must see both copies at work around the boundary key
    u64 key = m.boundary_keys.front();
    Side side;
    u64 wrong = 0;
    for (const kltm::Alarm &a : m.alarms) {
      bool after = a.key >= key;
      (after ? side.after : side.before)[a.pct]++;
      const kltm::Threshold &th = (after ? m.applies.front().shadow : m.cfg).thresh[a.stream][a.pct];
      wrong += !th.enable || a.threshold != th.threshold || (a.interval == 0) == after;
    }
    std::printf("model alarms p0/p1/p2: %u/%u/%u before the boundary key, %u/%u/%u after\n", side.before[0],
                side.before[1], side.before[2], side.after[0], side.after[1], side.after[2]);
    e.check.check(wrong == 0 && side.before[0] >= 5 && side.before[2] >= 5 && side.before[1] == 0 &&
                      side.after[0] >= 5 && side.after[1] >= 5 && side.after[2] == 0,
                  "model alarms do not follow the copy of their side of the boundary (%llu wrong)",
                  (unsigned long long)wrong);

    // the last updates before the boundary key and the first after it are within 40 cycles
    kltm::i64 last_before = -1, first_after = -1;
    for (const kltm::Measurement &meas : m.measurements) {
      if (meas.stream != StreamAb) continue;
      if (meas.key < key) last_before = (kltm::i64)meas.key;
      if (meas.key >= key && first_after < 0) first_after = (kltm::i64)meas.key;
    }
    e.check.check(last_before >= 0 && first_after >= 0 && first_after - last_before <= 80,
                  "no updates close to the boundary key on both sides (%lld, %lld, key %llu)", (long long)last_before,
                  (long long)first_after, (unsigned long long)key);
    e.check.check(probe_seen().alarm_pulses.size() == m.alarms.size(), "%zu alarm pulses, model %zu alarms",
                  probe_seen().alarm_pulses.size(), m.alarms.size());
    u32 status = e.h->read32(KLT_ALARM_STATUS(0, 0)) | e.h->read32(KLT_ALARM_STATUS(1, 0)) |
                 e.h->read32(KLT_ALARM_STATUS(2, 0));
    e.check.check(status & (1u << StreamAb), "ALARM_STATUS of stream %u not set", StreamAb);
  };
  traffic_test(env, "thresh_apply", options);
}

// every rule, profile, percentile and threshold word of the build read back after an apply at a
// boundary, with accesses held across it, and again after an apply-now
void test_cfg_readback(Env &env) {
  Harness &h = *env.h;
  Checker &c = env.check;
  env.cfg.interval_len = 0;
  bring_up(env);
  h.access_limit = 100000;
  std::mt19937_64 rng(env.seed * 7919 + 17);
  PlainTiming plain = plain_timing(env);
  u64 tracker_extra = env.cfg.num_streams == kltm::FullSize.streams ? TrackerReadExtra : TrackerReadExtra - 1;
  auto words = unit_config_words(env.cfg);
  std::map<u32, u32> image;

  // the hold in force for the accesses that follow: its pulse and lengths
  u64 pulse = 0;
  Hold hold = {0, 0};
  u64 late = 0;
  auto in_tracker = [](const RegSpec &reg) { return std::string(reg.name).rfind("RULE", 0) != 0 &&
                                                    std::string(reg.name) != "PROFILE" &&
                                                    std::string(reg.name) != "TYPE_MAP"; };
  auto answer_in_time = [&](const RegSpec &reg, const TimedAccess &access, bool write) {
    bool tracker = in_tracker(reg);
    u64 usual = access.issued + (write ? plain.write : plain.read + (tracker ? tracker_extra : 0));
    u64 held = pulse + (tracker ? hold.tracker : hold.flow) +
               (write ? HeldWriteAnswer : HeldFlowReadAnswer + (tracker ? tracker_extra : 0));
    u64 limit = std::max(usual, held);
    if (access.response <= limit) return;
    if (++late <= 5)
      c.note("%s at 0x%04x answered in cycle %llu, %llu after the pulse, limit %llu", reg.name, reg.addr,
             (unsigned long long)access.response, (unsigned long long)(access.response - pulse),
             (unsigned long long)(limit - pulse));
  };

  auto write_random = [&](bool strobes) {
    for (const RegSpec &reg : words) {
      u32 value = (u32)rng();
      u32 strb = strobes ? (u32)(rng() & 0xF) : 0xF;
      TimedAccess write;
      write.issued = h.cycle;
      h.write32(reg.addr, value, strb);
      write.response = h.last_b_cycle;
      answer_in_time(reg, write, true);
      image[reg.addr] = merge_strobes(strobes ? image[reg.addr] : 0, value, strb) & reg.mask;
    }
  };
  auto read_all = [&](const char *when) {
    u64 wrong = 0;
    for (const RegSpec &reg : words) {
      TimedAccess read = timed_read(env, reg.addr);
      answer_in_time(reg, read, false);
      if (read.data != image[reg.addr] || read.resp != 0) {
        if (++wrong <= 5)
          c.note("%s: %s at 0x%04x reads 0x%08x resp %u, written 0x%08x", when, reg.name, reg.addr, read.data,
                 read.resp, image[reg.addr]);
      }
    }
    c.check(wrong == 0, "%s: %llu of %zu words differ", when, (unsigned long long)wrong, words.size());
  };

  // whole words first, then random strobes
  write_random(false);
  write_random(true);
  read_all("before the apply");

  // an apply at the first 10 us multiple after the length switch
  h.write32(KLT_CTRL, KLT_CTRL_APPLY);
  h.write32(KLT_TB_INTERVAL_LO, 10000);
  kltm::i64 boundary = first_boundary_after(env, env.model.tb_cycle(h.write_log.back().cycle + 2), 10000);
  pulse = env.model.cycle0 + (u64)boundary;
  hold = IdleHold;

  // a rule word and a threshold word written in the cycle after the boundary, the others read at once
  const RegSpec *rule = nullptr, *thresh = nullptr;
  for (const RegSpec &reg : words) {
    if (reg.addr == KLT_RULE(env.cfg.num_rules - 1, KLT_RULE_STREAMS)) rule = &reg;
    if (reg.addr == KLT_THRESH_CTRL(env.cfg.num_streams - 1, 2)) thresh = &reg;
  }
  if (!c.check(rule && thresh, "no rule or threshold word to write after the boundary")) return;
  u32 rule_value = (u32)rng() & rule->mask, thresh_value = (u32)rng() & thresh->mask;
  TimedAccess first = timed_write(env, rule->addr, rule_value, boundary + 1);
  image[rule->addr] = rule_value;
  TimedAccess second = timed_write_now(env, thresh->addr, thresh_value);
  image[thresh->addr] = thresh_value;
  kltm::i64 handshake = env.model.tb_cycle(first.handshake);
  c.check(handshake > boundary && handshake <= boundary + 3, "write after the boundary: handshake %lld cycles after it",
          (long long)(handshake - boundary));
  answer_in_time(*rule, first, true);
  answer_in_time(*thresh, second, true);
  read_all("after the apply");
  c.check(!(h.read32(KLT_STATUS) & KLT_STATUS_APPLY_PENDING) && h.read32(KLT_TB_INTERVAL_NUM) == 1,
          "no apply at the boundary: STATUS 0x%x, TB_INTERVAL_NUM %u", h.read32(KLT_STATUS),
          h.read32(KLT_TB_INTERVAL_NUM));

  // new values, an apply-now with every port disabled, and the reads at once
  write_random(true);
  for (unsigned n = 0; n < 8; n++) h.write32(KLT_PORT_CTRL(n), 0);
  c.check(h.read32(KLT_STATUS) & KLT_STATUS_PORTS_DISABLED, "PORTS_DISABLED not set");
  h.write32(KLT_IRQ_STATUS, KLT_IRQ_APPLY_DONE);
  h.write32(KLT_CTRL, KLT_CTRL_APPLY_NOW);
  pulse = h.write_log.back().cycle + 2;
  hold = ApplyNowHold;
  read_all("after the apply-now");
  c.check(h.read32(KLT_IRQ_STATUS) & KLT_IRQ_APPLY_DONE, "APPLY_DONE not raised by the apply-now");

  std::printf("%zu words, plain write %llu and read %llu cycles, %llu answers late\n", words.size(),
              (unsigned long long)plain.write, (unsigned long long)plain.read, (unsigned long long)late);
  c.check(late == 0, "%llu answers later than the holds of the registers section allow", (unsigned long long)late);
}

void add_config_tests(std::map<std::string, std::function<void()>> &tests, Env &env) {
  tests["rule_hold"] = [&] { test_rule_hold(env); };
  tests["rule_hold_full"] = [&] { test_rule_hold_full(env); };
  tests["thresh_hold_full"] = [&] { test_thresh_hold_full(env); };
  tests["thresh_apply"] = [&] { test_thresh_apply(env); };
  tests["cfg_readback"] = [&] { test_cfg_readback(env); };
}
