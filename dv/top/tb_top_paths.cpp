// included inside the anonymous namespace of tb_top.cpp, whose helpers it uses

constexpr unsigned PacketProfile = 2, PacketProfileLittle = 3, PacketRuleA = 4, PacketRuleB = 5;
constexpr unsigned VlanRuleOuter100 = 4, VlanRuleOuter200 = 5;

void compare_counters_except(Env &env, const std::set<unsigned> &excluded) {
  std::set<unsigned> skipped = {KLT_CNT_HIST_PROBES, KLT_CNT_TRACKER_MISS, KLT_CNT_TRACKER_ALARM,
                                KLT_CNT_ORDER(KLT_CNT_ORDER_SCRUBBED)};
  skipped.insert(excluded.begin(), excluded.end());
  for (unsigned n = 0; n < 8; n++) {
    skipped.insert(KLT_CNT_FE(n, KLT_CNT_FE_LINK_FAULT));
    skipped.insert(KLT_CNT_PARSER(n, KLT_CNT_PARSER_TCP_STALE_WB));
  }
  for (unsigned ch = 0; ch < 4; ch++) skipped.insert(KLT_CNT_FEED(ch, KLT_CNT_FEED_SCRUBBED));
  for (unsigned index : counter_indices(8, env.cfg.num_streams)) {
    if (skipped.count(index)) continue;
    u64 expected = env.model.counters.get(index);
    u32 value = read_counter(*env.h, index);
    if (env.model.counters.spread.count(index)) {
      check_counter_range(env, index, value);
      continue;
    }
    env.check.check(value == expected, "counter %u (%s) = %u, model %llu", index, counter_name(index).c_str(), value,
                    (unsigned long long)expected);
  }
}

bool same_record(const HostRecord &got, const kltm::Record &want) {
  bool same = got.kind == (unsigned)want.kind && got.outcome == (unsigned)want.outcome &&
              got.port == (unsigned)want.port && got.rule == (unsigned)want.rule && got.ident == want.ident &&
              got.ts == (u64)want.ts && got.meas_valid == want.meas_valid;
  if (want.outcome == kltm::OutMeasured || want.outcome == kltm::OutNegative) same = same && got.latency == want.latency;
  return same;
}

u32 ring_status_resp(u32 status) { return (status & KLT_RING_STATUS_RESP_MASK) >> KLT_RING_STATUS_RESP_SHIFT; }

// order table overflow

void test_order_overflow(Env &env) {
  TrafficOptions options;
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    const unsigned inserts[] = {kltm::InsInserted, kltm::InsInserted, kltm::InsInserted,  kltm::InsInserted,
                                kltm::InsOverflow, kltm::InsOverflow, kltm::InsInserted,  kltm::InsDuplicate,
                                kltm::InsOverflow};
    const int replies[][2] = {{kltm::KindAck, kltm::OutUnmatched},
                              {kltm::KindAck, kltm::OutMeasured},
                              {kltm::KindFill, kltm::OutMeasured},
                              {kltm::KindAck, kltm::OutDuplicate},
                              {kltm::KindAck, kltm::OutMeasured}};
    std::vector<const HostRecord *> orders, answers;
    for (const HostRecord &r : host) {
      if (r.kind == kltm::KindOrder) orders.push_back(&r);
      if (r.kind == kltm::KindAck || r.kind == kltm::KindFill) answers.push_back(&r);
    }
    e.check.check(orders.size() == 9 && answers.size() == 5, "%zu orders and %zu answers, expected 9 and 5",
                  orders.size(), answers.size());
    for (size_t i = 0; i < orders.size() && i < 9; i++)
      e.check.check(orders[i]->ins == inserts[i], "order %zu (id %llu): insert status %u, expected %u", i,
                    (unsigned long long)orders[i]->ident, orders[i]->ins, inserts[i]);
    for (size_t i = 0; i < answers.size() && i < 5; i++)
      e.check.check((int)answers[i]->kind == replies[i][0] && (int)answers[i]->outcome == replies[i][1],
                    "answer %zu (id %llu): %s %s", i, (unsigned long long)answers[i]->ident,
                    kltm::kind_name(answers[i]->kind), kltm::outcome_name(answers[i]->outcome));

    const unsigned counts[][2] = {{KLT_CNT_ORDER_INSERTED, 5}, {KLT_CNT_ORDER_DUP_ORDER, 1},
                                  {KLT_CNT_ORDER_OVERFLOW, 3}, {KLT_CNT_ORDER_ACK_MEASURED, 2},
                                  {KLT_CNT_ORDER_FILL_MEASURED, 1}, {KLT_CNT_ORDER_DUP_ACK, 1},
                                  {KLT_CNT_ORDER_UNMATCHED, 1}};
    for (const auto &count : counts) {
      u32 value = read_counter(*e.h, KLT_CNT_ORDER(count[0]));
      e.check.check(value == count[1], "%s = %u, expected %u", counter_name(KLT_CNT_ORDER(count[0])).c_str(), value,
                    count[1]);
    }
  };
  traffic_test(env, "overflow", options);
}

// a full set whose entries have aged out takes new orders in its lowest ways

void test_order_reuse(Env &env) {
  TrafficOptions options;
  options.tune = [](Env &e) {
    e.cfg.feed_age_limit = 5;
    e.cfg.order_age_limit = 5;
  };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    const int acks[] = {kltm::OutUnmatched, kltm::OutUnmatched, kltm::OutExpired, kltm::OutMeasured,
                        kltm::OutMeasured};
    std::vector<const HostRecord *> orders, answers;
    for (const HostRecord &r : host) {
      if (r.kind == kltm::KindOrder) orders.push_back(&r);
      if (r.kind == kltm::KindAck) answers.push_back(&r);
    }
    e.check.check(orders.size() == 6 && answers.size() == 5, "%zu orders and %zu acks, expected 6 and 5",
                  orders.size(), answers.size());
    for (const HostRecord *r : orders)
      e.check.check(r->ins == kltm::InsInserted, "order %llu: insert status %u", (unsigned long long)r->ident, r->ins);
    for (size_t i = 0; i < answers.size() && i < 5; i++)
      e.check.check((int)answers[i]->outcome == acks[i], "ack %zu (id %llu): %s, expected %s", i,
                    (unsigned long long)answers[i]->ident, kltm::outcome_name(answers[i]->outcome),
                    kltm::outcome_name(acks[i]));
  };
  traffic_test(env, "order_reuse", options);
}

// host conversion of the live markers once the traffic has stopped

void test_host_conv(Env &env) {
  TrafficOptions options;
  options.extra = [](Env &e, std::vector<HostRecord> &) {
    Harness &h = *e.h;
    const kltm::Interval &current = e.model.intervals.back();
    auto found = current.streams.find(StreamAb);
    if (!e.check.check(found != current.streams.end() && found->second.stats.count == 300,
                       "stream %u does not hold the 300 pairs sent", StreamAb))
      return;
    const kltm::StreamInterval &si = found->second;
    h.write32(KLT_IRQ_ENABLE, KLT_IRQ_CONV_DONE);

    // percentiles 0 to 2 of the A/B stream, then an empty stream
    for (unsigned n = 0; n < 4; n++) {
      unsigned stream = n < 3 ? StreamAb : std::min(5u, e.cfg.num_streams - 1), pct = n < 3 ? n : 0;
      h.write32(KLT_IRQ_STATUS, KLT_IRQ_CONV_DONE);
      h.write32(KLT_CONV_REQ, (pct << KLT_CONV_REQ_PCT_SHIFT) | stream);
      bool done = h.run_until([&] { return (h.read32(KLT_CONV_STATUS) & KLT_CONV_STATUS_DONE) != 0; }, 2000);
      if (!e.check.check(done, "stream %u p%u: no DONE within 2,000 cycles", stream, pct)) continue;
      e.check.check((h.read32(KLT_IRQ_STATUS) & KLT_IRQ_CONV_DONE) && h.top->irq_o, "stream %u p%u: no CONV_DONE",
                    stream, pct);
      u64 raw = h.read32(KLT_CONV_VALUE_LO) | ((u64)(h.read32(KLT_CONV_VALUE_HI) & KLT_CONV_VALUE_HI_MASK) << 32);
      u32 flags = h.read32(KLT_CONV_FLAGS);
      double value = (double)raw / 65536.0;
      if (stream != StreamAb) {
        e.check.check(flags == KLT_CONV_FLAGS_EMPTY && raw == 0, "empty stream %u: flags 0x%x value %.4f ns", stream,
                      flags, value);
        continue;
      }
      kltm::PctResult want = kltm::percentile(si.bins, si.stats.count, e.model.cfg.q[pct]);
      e.check.check(flags == 0 && std::fabs(value - want.value_ns) <= 1e-3 * want.value_ns,
                    "stream %u p%u: %.4f ns flags 0x%x, model bin %u %.4f ns", stream, pct, value, flags, want.bin,
                    want.value_ns);
      std::printf("host conversion of stream %u p%u: %.4f ns, model %.4f ns (bin %u)\n", stream, pct, value,
                  want.value_ns, want.bin);
    }

    // percentile 3 is refused: REFUSED set, nothing else changes
    u32 before = h.read32(KLT_CONV_STATUS);
    h.write32(KLT_IRQ_STATUS, KLT_IRQ_CONV_DONE);
    h.write32(KLT_CONV_REQ, (3u << KLT_CONV_REQ_PCT_SHIFT) | StreamAb);
    u32 after = h.read32(KLT_CONV_STATUS);
    h.run(500);
    u32 expected = before | KLT_CONV_STATUS_REFUSED;
    e.check.check(after == expected && h.read32(KLT_CONV_STATUS) == expected &&
                      !(h.read32(KLT_IRQ_STATUS) & KLT_IRQ_CONV_DONE),
                  "request for percentile 3: CONV_STATUS 0x%x then 0x%x, expected 0x%x", after,
                  h.read32(KLT_CONV_STATUS), expected);
  };
  traffic_test(env, "conv", options);
}

void load_slew(Harness &h, i128 at, u32 offset, u32 cycles) {
  h.write32(KLT_TB_SLEW_OFFSET, offset);
  h.write32(KLT_TB_SLEW_CYCLES, cycles);
  for (unsigned w = 0; w < 3; w++)
    h.write32(KLT_TB_SLEW_AT(w), (u32)(at >> (32 * w)) & (w == 2 ? 0xFFFFu : 0xFFFFFFFFu));
}

void arm_slew(Harness &h, i128 at, u32 offset, u32 cycles) {
  load_slew(h, at, offset, cycles);
  h.write32(KLT_TB_ARM, KLT_TB_ARM_SLEW);
}

// a slew of +0.25 ns per cycle over 10,000 cycles among A/B pairs 100 ns apart

void test_slew(Env &env) {
  constexpr u32 SlewOffset = 0x40000000, SlewCycles = 10000;
  auto samples = std::make_shared<std::vector<TimeSample>>();
  TrafficOptions options;
  options.during = [samples](Env &e) {
    Harness &h = *e.h;
    TimeSample now = read_time(h);
    i128 at = now.time + ((i128)30000 << 16);
    arm_slew(h, at, SlewOffset, SlewCycles);
    e.check.check(h.read32(KLT_TB_STATUS) == KLT_TB_STATUS_SLEW_PENDING, "TB_STATUS 0x%x after the arm",
                  h.read32(KLT_TB_STATUS));

    // two readings under the slew and two after it
    bool active = h.run_until([&] { return (h.read32(KLT_TB_STATUS) & KLT_TB_STATUS_SLEW_ACTIVE) != 0; }, 20000);
    if (!e.check.check(active, "slew not active within 20,000 cycles")) return;
    h.run(20);
    samples->push_back(read_time(h));
    h.run(4000);
    samples->push_back(read_time(h));
    e.check.check(h.read32(KLT_TB_STATUS) == KLT_TB_STATUS_SLEW_ACTIVE, "TB_STATUS 0x%x under the slew",
                  h.read32(KLT_TB_STATUS));
    h.run(SlewCycles);
    e.check.check(h.read32(KLT_TB_STATUS) == 0, "TB_STATUS 0x%x after the slew", h.read32(KLT_TB_STATUS));
    samples->push_back(read_time(h));
    h.run(4000);
    samples->push_back(read_time(h));
  };
  options.extra = [samples](Env &e, std::vector<HostRecord> &host) {
    const kltm::Model &m = e.model;
    if (!e.check.check(samples->size() == 4 && !m.slews.empty() && m.slews.front().fire, "slew not seen")) return;

    // time against cycles times the increment, one unit of rounding
    for (unsigned pair = 0; pair < 2; pair++) {
      const TimeSample &first = (*samples)[2 * pair], &second = (*samples)[2 * pair + 1];
      u64 cycles = (u32)(second.tap - first.tap) / 2;
      i128 rate = (i128)m.cfg.incr + (pair == 0 ? (i128)SlewOffset : 0);
      i128 expected = ((i128)cycles * rate) >> 16;
      i128 moved = second.time - first.time;
      e.check.check(moved >= expected - 1 && moved <= expected + 1,
                    "%s the slew: time moved %lld/65536 ns over %llu cycles, expected %lld", pair ? "after" : "under",
                    (long long)moved, (unsigned long long)cycles, (long long)expected);
    }

    // pairs wholly under the slew measure about 9.8% more
    std::vector<const kltm::Record *> sent;
    for (const auto &record : m.records)
      if (m.record_enabled(record)) sent.push_back(&record);
    if (!e.check.check(sent.size() == host.size(), "record counts differ")) return;
    kltm::i64 first = (kltm::i64)m.slews.front().fire + kltm::TimeLag + 1;
    kltm::i64 last = (kltm::i64)m.slews.front().fire + SlewCycles + kltm::TimeLag;
    unsigned under = 0, outside = 0;
    for (size_t i = 0; i < host.size(); i++) {
      const HostRecord &r = host[i];
      if (r.outcome != kltm::OutMeasured) continue;
      kltm::i64 closing = (kltm::i64)(sent[i]->key / 2), opening = closing - 45;
      double ns = (double)r.latency / 65536.0;
      if (opening >= first && closing <= last) {
        under++;
        e.check.check(ns > 107.0 && ns < 112.5, "pair %llu under the slew measures %.3f ns",
                      (unsigned long long)r.ident, ns);
      } else if (closing < first || opening > last) {
        outside++;
        e.check.check(ns > 97.5 && ns < 102.5, "pair %llu outside the slew measures %.3f ns",
                      (unsigned long long)r.ident, ns);
      }
    }
    e.check.check(under > 20 && outside > 20, "%u pairs under the slew and %u outside", under, outside);
    std::printf("slew fires in cycle %llu: %u pairs under it, %u outside\n", (unsigned long long)m.slews.front().fire,
                under, outside);
  };
  traffic_test(env, "slew_clamp", options);
}

// a second slew fired under the first replaces it for good, and a slew of zero cycles does nothing

void test_slew_replace(Env &env) {
  constexpr u32 FirstOffset = 0x40000000, SecondOffset = 0xE0000000, SecondCycles = 3000;
  struct Span {
    TimeSample first, second;
    kltm::i64 offset;
    const char *name;
  };
  auto spans = std::make_shared<std::vector<Span>>();
  TrafficOptions options;
  options.during = [=](Env &e) {
    Harness &h = *e.h;
    auto pending = [&] { return (h.read32(KLT_TB_STATUS) & KLT_TB_STATUS_SLEW_PENDING) != 0; };
    auto span = [&](kltm::i64 offset, const char *name) {
      Span item;
      item.first = read_time(h);
      h.run(2000);
      item.second = read_time(h);
      item.offset = offset;
      item.name = name;
      spans->push_back(item);
    };

    arm_slew(h, read_time(h).time + ((i128)20000 << 16), FirstOffset, 20000);
    bool fired = h.run_until([&] { return !pending(); }, 20000);
    if (!e.check.check(fired, "first slew did not fire")) return;
    h.run(20);
    span((int32_t)FirstOffset, "first slew");

    arm_slew(h, read_time(h).time + ((i128)3000 << 16), SecondOffset, SecondCycles);
    fired = h.run_until([&] { return !pending(); }, 20000);
    if (!e.check.check(fired, "second slew did not fire")) return;
    h.run(20);
    span((int32_t)SecondOffset, "second slew");
    h.run(SecondCycles);
    e.check.check(h.read32(KLT_TB_STATUS) == 0, "TB_STATUS 0x%x after the second slew, inside the first one's cycles",
                  h.read32(KLT_TB_STATUS));
    span(0, "after the second slew");

    arm_slew(h, read_time(h).time + ((i128)1000 << 16), FirstOffset, 0);
    fired = h.run_until([&] { return !pending(); }, 20000);
    if (!e.check.check(fired, "zero-cycle slew did not fire")) return;
    e.check.check(h.read32(KLT_TB_STATUS) == 0, "TB_STATUS 0x%x after a zero-cycle slew", h.read32(KLT_TB_STATUS));
    span(0, "after a zero-cycle slew");
  };
  options.extra = [=](Env &e, std::vector<HostRecord> &) {
    e.check.check(spans->size() == 4 && e.model.slews.size() == 3, "%zu time spans, model %zu slews", spans->size(),
                  e.model.slews.size());
    for (const Span &item : *spans) {
      u64 cycles = (u32)(item.second.tap - item.first.tap) / 2;
      i128 expected = ((i128)cycles * ((i128)e.model.cfg.incr + item.offset)) >> 16;
      i128 moved = item.second.time - item.first.time;
      e.check.check(moved >= expected - 1 && moved <= expected + 1,
                    "%s: time moved %lld/65536 ns over %llu cycles, expected %lld", item.name, (long long)moved,
                    (unsigned long long)cycles, (long long)expected);
    }
  };
  traffic_test(env, "slew_clamp", options);
}

// sequence numbers from the packet header plus the message index

void test_packet_seq(Env &env) {
  TrafficOptions options;
  options.tune = [](Env &e) {
    kltm::Profile profile = e.cfg.profiles[0];
    profile.first_offset = 8;
    profile.seq_per_packet = true;
    profile.pkt_seq_offset = 0;
    profile.pkt_seq_width = 4;
    profile.pkt_seq_big_endian = true;
    e.cfg.profiles[PacketProfile] = profile;
    profile.pkt_seq_big_endian = false;
    profile.pkt_seq_offset = 2;
    e.cfg.profiles[PacketProfileLittle] = profile;
    for (unsigned line = 0; line < 2; line++) {
      kltm::Rule rule = e.cfg.rules[line];
      rule.port_mask = line ? 0x20 : 0x10;
      rule.dport = line ? 6004 : 6003;
      rule.action.profile = line ? PacketProfileLittle : PacketProfile;
      e.cfg.rules[line ? PacketRuleB : PacketRuleA] = rule;
    }
  };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    const u64 line_a[] = {100, 101, 102, 103, 104, 105, 111, 112, 103, 104, 105};
    const u64 line_b[] = {100, 101, 102, 111, 112};
    std::vector<u64> seen_a, seen_b;
    for (const HostRecord &r : host) {
      if (r.rule == PacketRuleA) seen_a.push_back(r.ident);
      if (r.rule == PacketRuleB) seen_b.push_back(r.ident);
      if (r.rule == PacketRuleA || r.rule == PacketRuleB)
        e.check.check(r.kind == (r.ident == 104 ? (unsigned)kltm::KindSeqOnly : (unsigned)kltm::KindUpdate) &&
                          r.channel == 2,
                      "sequence %llu: kind %s channel %u", (unsigned long long)r.ident, kltm::kind_name(r.kind),
                      r.channel);
    }
    e.check.check(seen_a == std::vector<u64>(std::begin(line_a), std::end(line_a)), "line A sequence numbers differ");
    e.check.check(seen_b == std::vector<u64>(std::begin(line_b), std::end(line_b)), "line B sequence numbers differ");

    const unsigned counts[][2] = {{KLT_CNT_FEED_STORED, 8},   {KLT_CNT_FEED_AB_MEASURED, 5}, {KLT_CNT_FEED_GAP, 1},
                                  {KLT_CNT_FEED_MISSING, 5}, {KLT_CNT_FEED_DUPLICATE, 3},   {KLT_CNT_FEED_STALE, 0}};
    for (const auto &count : counts) {
      u32 value = read_counter(*e.h, KLT_CNT_FEED(2, count[0]));
      e.check.check(value == count[1], "%s = %u, expected %u", counter_name(KLT_CNT_FEED(2, count[0])).c_str(), value,
                    count[1]);
    }
    e.check.check(read_counter(*e.h, KLT_CNT_PARSER(4, KLT_CNT_PARSER_UNMAPPED)) == 2, "unmapped heartbeats on port 4");
  };
  traffic_test(env, "packet_seq", options);
}

// rules on the outer vlan id, frames with one and two tags

void test_vlan(Env &env) {
  TrafficOptions options;
  options.tune = [](Env &e) {
    for (unsigned n = 0; n < 2; n++) {
      kltm::Rule rule = e.cfg.rules[0];
      rule.port_mask = 0x40;
      rule.dport = 6005;
      rule.vlan_en = true;
      rule.vlan_id = n ? 200 : 100;
      e.cfg.rules[n ? VlanRuleOuter200 : VlanRuleOuter100] = rule;
    }
  };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    // sequence 700 + n is frame n of the stimulus, and 703 to 705 must match no rule
    const std::map<u64, unsigned> expected = {
        {700, VlanRuleOuter100}, {701, VlanRuleOuter200}, {702, VlanRuleOuter200},
        {706, VlanRuleOuter100}, {707, VlanRuleOuter100}};
    std::map<u64, unsigned> seen;
    for (const HostRecord &r : host)
      if (r.port == 6) seen[r.ident] = r.rule;
    e.check.check(seen == expected, "port 6 gave %zu records, expected rules for 700, 701, 702, 706 and 707", seen.size());
    for (const auto &entry : seen)
      std::printf("sequence %llu matched rule %u\n", (unsigned long long)entry.first, entry.second);
    Harness &h = *e.h;
    e.check.check(read_counter(h, KLT_CNT_PARSER(6, KLT_CNT_PARSER_NO_RULE)) == 2, "port 6 frames without a rule: %u",
                  read_counter(h, KLT_CNT_PARSER(6, KLT_CNT_PARSER_NO_RULE)));
    e.check.check(read_counter(h, KLT_CNT_PARSER(6, KLT_CNT_PARSER_NON_IP)) == 1, "port 6 non-IP frames: %u",
                  read_counter(h, KLT_CNT_PARSER(6, KLT_CNT_PARSER_NON_IP)));
  };
  traffic_test(env, "vlan", options);
}

// record ring stopped by SLVERR and restarted, then disabled and enabled again

void test_ring_restart(Env &env) {
  Harness &h = *env.h;
  Checker &c = env.check;
  bring_up(env);
  h.write32(KLT_IRQ_ENABLE, KLT_IRQ_RING_ERROR(KLT_RING_RECORDS));
  h.memory.error_on_burst = (long)h.memory.bursts + 3;

  std::vector<u64> starts;
  std::vector<u32> producer, drops;
  auto phase = [&](unsigned n) {
    starts.push_back(h.cycle + 50);
    load_case(h, "ring_phase" + std::to_string(n), env.test + "_" + std::to_string(n), env.seed, starts.back());
    drain(env);
    producer.push_back(h.read32(KLT_RING_PRODUCER(KLT_RING_RECORDS)));
    drops.push_back(read_counter(h, KLT_CNT_EXPORT_DROP(KLT_RING_RECORDS)));
  };
  auto wait_idle = [&] {
    return c.check(h.run_until([&] { return (h.read32(KLT_STATUS) & KLT_STATUS_DMA_IDLE) != 0; }, 5000),
                   "DMA_IDLE not set within 5,000 cycles");
  };

  phase(1);
  u32 status = h.read32(KLT_RING_STATUS(KLT_RING_RECORDS));
  c.check((status & KLT_RING_STATUS_STOPPED) && ring_status_resp(status) == 2, "record ring status 0x%x after SLVERR",
          status);
  c.check((h.read32(KLT_IRQ_STATUS) & KLT_IRQ_RING_ERROR(KLT_RING_RECORDS)) && h.top->irq_o, "no RING_ERROR(0)");
  c.check(h.memory.errors_sent == 1, "%llu error responses", (unsigned long long)h.memory.errors_sent);

  // restart as the host must: disable, wait for idle, enable
  h.write32(KLT_RING_CTRL(KLT_RING_RECORDS), 0);
  status = h.read32(KLT_RING_STATUS(KLT_RING_RECORDS));
  c.check(!(status & KLT_RING_STATUS_STOPPED) && ring_status_resp(status) == 2,
          "record ring status 0x%x while disabled", status);
  wait_idle();
  h.write32(KLT_RING_CTRL(KLT_RING_RECORDS), KLT_RING_CTRL_ENABLE);
  phase(2);
  status = h.read32(KLT_RING_STATUS(KLT_RING_RECORDS));
  c.check(!(status & KLT_RING_STATUS_STOPPED) && ring_status_resp(status) == 2, "record ring status 0x%x after restart",
          status);

  // a disabled ring discards without counting
  h.write32(KLT_RING_CTRL(KLT_RING_RECORDS), 0);
  wait_idle();
  phase(3);
  h.write32(KLT_RING_CTRL(KLT_RING_RECORDS), KLT_RING_CTRL_ENABLE);
  phase(4);

  // DECERR on the one burst of a ring disabled meanwhile is kept and raises the interrupt, but does not stop it
  h.write32(KLT_IRQ_STATUS, KLT_IRQ_RING_ERROR(KLT_RING_RECORDS));
  h.memory.b_latency_min = h.memory.b_latency_max = 400;
  h.memory.error_on_burst = (long)h.memory.bursts;
  h.memory.error_resp = 3;
  starts.push_back(h.cycle + 50);
  load_case(h, "ring_single", env.test + "_5", env.seed, starts.back());
  bool issued = h.run_until([&] { return h.memory.bursts > (u64)h.memory.error_on_burst; }, 20000);
  c.check(issued, "no burst for the single record");
  h.write32(KLT_RING_CTRL(KLT_RING_RECORDS), 0);
  drain(env);
  producer.push_back(h.read32(KLT_RING_PRODUCER(KLT_RING_RECORDS)));
  drops.push_back(read_counter(h, KLT_CNT_EXPORT_DROP(KLT_RING_RECORDS)));
  c.check(h.memory.errors_sent == 2, "%llu error responses", (unsigned long long)h.memory.errors_sent);
  c.check(h.read32(KLT_IRQ_STATUS) & KLT_IRQ_RING_ERROR(KLT_RING_RECORDS), "no RING_ERROR(0) for the disabled ring");
  h.memory.b_latency_min = h.memory.b_latency_max = 2;
  h.write32(KLT_RING_CTRL(KLT_RING_RECORDS), KLT_RING_CTRL_ENABLE);
  status = h.read32(KLT_RING_STATUS(KLT_RING_RECORDS));
  c.check(!(status & KLT_RING_STATUS_STOPPED) && ring_status_resp(status) == 3,
          "record ring status 0x%x after DECERR while disabled", status);
  phase(6);
  run_model(env);

  // model records of each phase, by the key of the phase start
  std::vector<std::vector<const kltm::Record *>> expected(starts.size());
  for (const auto &record : env.model.records) {
    if (!env.model.record_enabled(record)) continue;
    unsigned n = 0;
    while (n + 1 < starts.size() && record.key >= 2 * (starts[n + 1] - env.model.cycle0)) n++;
    expected[n].push_back(&record);
  }
  size_t sizes[4] = {expected[0].size(), expected[1].size(), expected[2].size(), expected[3].size()};
  std::printf("records per phase %zu %zu %zu %zu, producer %u %u %u %u, drops %u %u %u %u\n", sizes[0], sizes[1],
              sizes[2], sizes[3], producer[0], producer[1], producer[2], producer[3], drops[0], drops[1], drops[2],
              drops[3]);
  c.check(sizes[0] > 100 && producer[0] > 0 && producer[0] < sizes[0], "record ring did not stop in phase 1");
  c.check(drops[0] > 0 && drops[0] <= sizes[0] - producer[0], "%u records dropped while stopped", drops[0]);
  c.check(producer[1] == producer[0] + sizes[1], "producer %u after phase 2, expected %llu", producer[1],
          (unsigned long long)(producer[0] + sizes[1]));
  c.check(producer[2] == producer[1] && drops[2] == drops[0] && drops[1] == drops[0],
          "disabled ring moved: producer %u to %u, drops %u to %u", producer[1], producer[2], drops[0], drops[2]);
  c.check(producer[3] == producer[2] + sizes[3], "producer %u after phase 4, expected %llu", producer[3],
          (unsigned long long)(producer[2] + sizes[3]));
  c.check(drops[3] == drops[0], "drops after phase 4: %u", drops[3]);
  c.check(expected[4].size() == 1 && producer[4] == producer[3] && drops[4] == drops[0],
          "single record: %zu sent, producer %u to %u, drops %u", expected[4].size(), producer[3], producer[4], drops[4]);
  c.check(producer[5] == producer[4] + expected[5].size() && drops[5] == drops[0],
          "producer %u after phase 6, expected %llu, drops %u", producer[5],
          (unsigned long long)(producer[4] + expected[5].size()), drops[5]);

  // ring contents: phase 1 up to the stop, then phases 2, 4 and 6
  std::vector<const kltm::Record *> want(expected[0].begin(), expected[0].begin() + std::min<size_t>(producer[0], sizes[0]));
  want.insert(want.end(), expected[1].begin(), expected[1].end());
  want.insert(want.end(), expected[3].begin(), expected[3].end());
  want.insert(want.end(), expected[5].begin(), expected[5].end());
  auto beats = read_ring(h, KLT_RING_RECORDS);
  c.check(beats.size() == want.size(), "record ring holds %zu entries, expected %zu", beats.size(), want.size());
  u64 differ = 0;
  for (size_t i = 0; i < beats.size() && i < want.size(); i++) {
    HostRecord got = decode_record(beats[i]);
    if (!same_record(got, *want[i]) && ++differ <= 5)
      c.note("entry %zu: %s %s ident %llu, model %s %s ident %llu", i, kltm::kind_name(got.kind),
             kltm::outcome_name(got.outcome), (unsigned long long)got.ident, kltm::kind_name(want[i]->kind),
             kltm::outcome_name(want[i]->outcome), (unsigned long long)want[i]->ident);
  }
  c.check(differ == 0, "%llu ring entries differ from the model", (unsigned long long)differ);

  u32 written = read_counter(h, KLT_CNT_EXPORT_WRITE(KLT_RING_RECORDS));
  c.check(written > producer[5] + 1 && written <= producer[5] + 16 * 16, "%u record beats written, producer %u", written,
          producer[5]);
  compare_counters_except(env, {KLT_CNT_EXPORT_DROP(KLT_RING_RECORDS), KLT_CNT_EXPORT_WRITE(KLT_RING_RECORDS),
                                KLT_CNT_EXPORT_WRITE(KLT_RING_SNAPSHOTS), KLT_CNT_EXPORT_WRITE(KLT_RING_ALARMS)});
}

// EXOKAY on the alarm ring and SLVERR on the snapshot ring

void test_ring_errors(Env &env) {
  Harness &h = *env.h;
  Checker &c = env.check;

  // records are filtered out, so every burst belongs to the alarm or the snapshot ring
  env.cfg.kind_en = 0;
  env.cfg.interval_len = 150000;
  const u32 min_counts[2] = {20, 150};
  for (unsigned p = 0; p < 2; p++) {
    env.cfg.thresh[StreamAb][p] = {true, 0, 0, min_counts[p]};
    env.cfg.alarm_en[StreamAb][p] = true;
  }
  bring_up(env);
  h.write32(KLT_IRQ_ENABLE, KLT_IRQ_RING_ERROR(KLT_RING_SNAPSHOTS) | KLT_IRQ_RING_ERROR(KLT_RING_ALARMS));
  h.memory.error_on_burst = (long)h.memory.bursts;
  h.memory.error_resp = 1;
  load_case(h, "ring_alarm", env.test, env.seed, env.traffic_start);
  drain(env);

  // alarm ring: EXOKAY on the first alarm's burst, the second alarm dropped
  c.check(h.read32(KLT_TB_INTERVAL_NUM) == 0, "boundary reached before the alarm checks");
  u32 status = h.read32(KLT_RING_STATUS(KLT_RING_ALARMS));
  c.check((status & KLT_RING_STATUS_STOPPED) && ring_status_resp(status) == 1, "alarm ring status 0x%x after EXOKAY",
          status);
  c.check((h.read32(KLT_IRQ_STATUS) & KLT_IRQ_RING_ERROR(KLT_RING_ALARMS)) && h.top->irq_o, "no RING_ERROR(2)");
  c.check(h.read32(KLT_RING_PRODUCER(KLT_RING_ALARMS)) == 0, "alarm producer %u",
          h.read32(KLT_RING_PRODUCER(KLT_RING_ALARMS)));
  c.check(read_counter(h, KLT_CNT_EXPORT_WRITE(KLT_RING_ALARMS)) == 1 &&
              read_counter(h, KLT_CNT_EXPORT_DROP(KLT_RING_ALARMS)) == 1,
          "alarm ring wrote %u and dropped %u, expected 1 and 1", read_counter(h, KLT_CNT_EXPORT_WRITE(KLT_RING_ALARMS)),
          read_counter(h, KLT_CNT_EXPORT_DROP(KLT_RING_ALARMS)));
  h.write32(KLT_IRQ_STATUS, KLT_IRQ_RING_ERROR(KLT_RING_ALARMS));

  // snapshot ring: the third burst of the first snapshot fails
  h.memory.error_on_burst = (long)h.memory.bursts + 2;
  h.memory.error_resp = 2;
  bool swapped = h.run_until([&] { return h.read32(KLT_TB_INTERVAL_NUM) == 1; }, 300000);
  c.check(swapped, "no boundary within 300,000 cycles");
  h.run(20000);
  drain(env);

  status = h.read32(KLT_RING_STATUS(KLT_RING_SNAPSHOTS));
  c.check((status & KLT_RING_STATUS_STOPPED) && ring_status_resp(status) == 2,
          "snapshot ring status 0x%x after SLVERR", status);
  u32 irq = h.read32(KLT_IRQ_STATUS);
  c.check((irq & KLT_IRQ_RING_ERROR(KLT_RING_SNAPSHOTS)) && !(irq & KLT_IRQ_RING_ERROR(KLT_RING_ALARMS)) &&
              h.top->irq_o,
          "IRQ_STATUS 0x%x after the snapshot error", irq);
  c.check(h.memory.errors_sent == 2, "%llu error responses", (unsigned long long)h.memory.errors_sent);

  // entries below the producer are the start of the snapshot, the rest written, dropped or still queued
  u32 producer = h.read32(KLT_RING_PRODUCER(KLT_RING_SNAPSHOTS));
  u32 written = read_counter(h, KLT_CNT_EXPORT_WRITE(KLT_RING_SNAPSHOTS));
  u32 dropped = read_counter(h, KLT_CNT_EXPORT_DROP(KLT_RING_SNAPSHOTS));
  std::printf("snapshot ring: producer %u, %u beats written, %u dropped\n", producer, written, dropped);
  c.check(producer >= 2 && producer <= 32 && written > producer, "snapshot producer %u, %u beats written", producer,
          written);
  const u32 SnapshotBeats = 2 + 133 * env.cfg.num_streams;
  c.check(written + dropped <= SnapshotBeats && written + dropped + 32 >= SnapshotBeats,
          "%u snapshot beats written and %u dropped of %u", written, dropped, SnapshotBeats);
  c.check(read_counter(h, KLT_CNT_HIST_SNAP_TRUNCATED) == 0, "snapshot truncated");

  // alarm ring restarted for the alarms of the next interval
  h.write32(KLT_RING_CTRL(KLT_RING_ALARMS), 0);
  c.check(h.run_until([&] { return (h.read32(KLT_STATUS) & KLT_STATUS_DMA_IDLE) != 0; }, 5000),
          "DMA_IDLE not set within 5,000 cycles");
  h.write32(KLT_RING_CTRL(KLT_RING_ALARMS), KLT_RING_CTRL_ENABLE);
  status = h.read32(KLT_RING_STATUS(KLT_RING_ALARMS));
  c.check(!(status & KLT_RING_STATUS_STOPPED) && ring_status_resp(status) == 1,
          "alarm ring status 0x%x after restart", status);
  load_case(h, "ring_alarm2", env.test + "_2", env.seed, h.cycle + 50);
  drain(env);
  run_model(env);
  const kltm::Model &m = env.model;
  auto alarms = read_ring(h, KLT_RING_ALARMS);
  c.check(alarms.size() == 2 && m.alarms.size() == 4, "%zu alarm entries after restart, model %zu alarms in all",
          alarms.size(), m.alarms.size());
  for (size_t i = 0; i < alarms.size() && i + 2 < m.alarms.size(); i++) {
    const Beat &b = alarms[i];
    const kltm::Alarm &a = m.alarms[i + 2];
    c.check(b.field(0, 6) == a.stream && b.field(6, 2) == a.pct && b.field(8, 10) == a.threshold &&
                b.field(28, 32) == a.count && b.field(60, 32) == a.interval && b.field(92, 32) == (u32)a.msg_idx &&
                b.field(124, 64) == (u64)a.ts && b.field(188, 64) == 0,
            "alarm entry %zu: p%llu count %llu interval %llu, model p%u count %llu interval %u", i,
            (unsigned long long)b.field(6, 2), (unsigned long long)b.field(28, 32), (unsigned long long)b.field(60, 32),
            a.pct, (unsigned long long)a.count, a.interval);
  }
  c.check(read_counter(h, KLT_CNT_EXPORT_WRITE(KLT_RING_ALARMS)) == 3 &&
              read_counter(h, KLT_CNT_EXPORT_DROP(KLT_RING_ALARMS)) == 1,
          "alarm ring wrote %u and dropped %u, expected 3 and 1", read_counter(h, KLT_CNT_EXPORT_WRITE(KLT_RING_ALARMS)),
          read_counter(h, KLT_CNT_EXPORT_DROP(KLT_RING_ALARMS)));
  auto beats = read_ring(h, KLT_RING_SNAPSHOTS);
  if (c.check(!beats.empty() && m.intervals.size() >= 2, "no snapshot entry or no finished interval")) {
    c.check(beats[0].field(224, 32) == 0x4B4C5448 && beats[0].field(0, 32) == 0, "first snapshot entry is no header");
    auto found = m.intervals[0].streams.find(StreamAb);
    kltm::StreamInterval empty;
    const kltm::StreamInterval &si = found == m.intervals[0].streams.end() ? empty : found->second;
    u64 differ = 0;
    for (size_t w = 1; w < beats.size() && w <= 128; w++)
      for (unsigned i = 0; i < 8; i++) differ += beats[w].field(32 * i, 32) != si.bins[8 * (w - 1) + i];
    c.check(differ == 0, "%llu bins of stream 0 differ below the producer", (unsigned long long)differ);
  }

  c.check(read_counter(h, KLT_CNT_TRACKER_ALARM) == m.alarms.size(),
          "%u alarm records sent, model %zu", read_counter(h, KLT_CNT_TRACKER_ALARM), m.alarms.size());
  compare_results(env, 8);
  std::vector<HostRecord> host;
  compare_records(env, host);
  compare_counters_except(env, {KLT_CNT_EXPORT_DROP(KLT_RING_SNAPSHOTS), KLT_CNT_EXPORT_DROP(KLT_RING_ALARMS),
                                KLT_CNT_EXPORT_WRITE(KLT_RING_SNAPSHOTS), KLT_CNT_EXPORT_WRITE(KLT_RING_ALARMS)});
}

// slews against the hold after their arm, among A/B pairs every 100 ns: one armed with its time
// reached and one firing under it, one replaced in the cycle before it fires, one armed in the
// firing cycle of the one before, two arms back to back, and a zero-cycle slew ending another
void test_slew_hold(Env &env) {
  struct Plan {
    kltm::i64 replaced_fire = 0, kept_fire = 0;
    std::vector<Poll> status;
  };
  auto plan = std::make_shared<Plan>();
  TrafficOptions options;
  options.during = [plan](Env &e) {
    Harness &h = *e.h;
    auto past = [&] { return read_time(h).time - ((i128)100 << 16); };
    auto ahead = [&](unsigned ns) { return read_time(h).time + ((i128)ns << 16); };
    auto watch = [&](u64 cycles) { poll_until(e, KLT_TB_STATUS, h.cycle + cycles, plan->status); };

    // firing cycle of the last slew armed so far, if no arm follows
    auto predicted_fire = [&] {
      kltm::Model probe;
      probe.cycle0 = e.model.cycle0;
      probe.cfg = e.cfg;
      replay_timebase(e, probe);
      probe.run(h.cycle + 20000);
      return (kltm::i64)probe.slews.back().fire;
    };

    arm_slew(h, past(), 0x40000000, 4000);
    watch(1500);
    arm_slew(h, ahead(2000), 0xE0000000, 3000);
    watch(6000);

    arm_slew(h, ahead(3000), 0x40000000, 2000);
    plan->replaced_fire = predicted_fire();
    load_slew(h, past(), 0x20000000, 2500);
    write_for_cycle(e, KLT_TB_ARM, KLT_TB_ARM_SLEW, plan->replaced_fire - 1);
    watch(4000);

    arm_slew(h, ahead(3000), 0xC0000000, 2000);
    plan->kept_fire = predicted_fire();
    load_slew(h, past(), 0x10000000, 1500);
    write_for_cycle(e, KLT_TB_ARM, KLT_TB_ARM_SLEW, plan->kept_fire);
    watch(4000);

    arm_slew(h, past(), 0x40000000, 1000);
    h.write32(KLT_TB_ARM, KLT_TB_ARM_SLEW);
    watch(3000);

    arm_slew(h, past(), 0x40000000, 3000);
    watch(1000);
    arm_slew(h, past(), 0x40000000, 0);
    watch(4000);
  };
  options.extra = [plan](Env &e, std::vector<HostRecord> &) {
    const kltm::Model &m = e.model;
    const auto &s = m.slews;
    if (!e.check.check(s.size() == 10, "model has %zu slews, the test arms 10", s.size())) return;
    auto arm = [&](size_t i) { return m.tb_cycle(s[i].arm_cycle); };
    auto fire = [&](size_t i) { return (kltm::i64)s[i].fire; };
    for (size_t i = 0; i < s.size(); i++)
      std::printf("slew %zu armed in cycle %lld, fires in cycle %lld, %u cycles\n", i, (long long)arm(i),
                  (long long)fire(i), s[i].cycles);

    // the cases the test means to build, as the model sees them
    e.check.check(fire(0) == arm(0) + kltm::SlewHold && fire(1) > fire(0) && fire(1) < fire(0) + 4000,
                  "slews 0 and 1: the second does not fire under the first");
    e.check.check(fire(2) == 0 && arm(3) == plan->replaced_fire - 1 && fire(3) == arm(3) + kltm::SlewHold,
                  "slew 2 is not replaced in the cycle before it fires");
    e.check.check(fire(4) == plan->kept_fire && arm(5) == fire(4) && fire(5) == arm(5) + kltm::SlewHold,
                  "slew 5 is not armed in the firing cycle of slew 4");
    e.check.check(fire(6) == 0 && arm(7) - arm(6) < kltm::SlewHold && fire(7) == arm(7) + kltm::SlewHold,
                  "back-to-back arms %lld cycles apart, not inside the hold", (long long)(arm(7) - arm(6)));
    e.check.check(fire(9) == arm(9) + kltm::SlewHold && fire(9) < fire(8) + 3000,
                  "zero-cycle slew does not fire under slew 8");

    // status against the model, and the time at the end
    check_polls(e, plan->status,
                [&m](kltm::i64 n) {
                  return (m.slew_pending(n) ? KLT_TB_STATUS_SLEW_PENDING : 0u) |
                         (m.slew_active(n) ? KLT_TB_STATUS_SLEW_ACTIVE : 0u);
                },
                "TB_STATUS");
    TimeSample end = read_time(*e.h);
    i128 expected = m.now(m.tb_cycle(end.read_cycle + 1));
    e.check.check(end.time == expected, "time %.5f ns at the end, model %.5f ns", (double)end.time / 65536.0,
                  (double)expected / 65536.0);
  };
  traffic_test(env, "slew_hold", options);
}

// slews against steps among A/B pairs every 100 ns: a slew whose time a backward step brings
// back, one whose time a forward step jumps over, a step and a slew firing in the same cycle,
// and two slews whose hold ends in the cycle in which a backward, then a forward step becomes visible
void test_slew_step(Env &env) {
  constexpr u32 Faster = 0x40000000, Slower = 0xC0000000;
  struct Plan {
    std::vector<kltm::i64> step_arm, slew_arm;
    std::vector<Poll> status;
    std::vector<TimeSample> times;
  };
  auto plan = std::make_shared<Plan>();
  TrafficOptions options;
  options.during = [plan](Env &e) {
    Harness &h = *e.h;
    auto ahead = [&](kltm::i64 ns) { return read_time(h).time + (i128)ns * 65536; };
    auto armed = [&] { return e.model.tb_cycle(h.write_log.back().cycle + 2); };
    auto watch = [&](u64 cycles) {
      poll_until(e, KLT_TB_STATUS, h.cycle + cycles, plan->status);
      plan->times.push_back(read_time(h));
    };
    auto step = [&](i128 at, kltm::i64 offset_ns) {
      arm_step(h, at, (i128)offset_ns * 65536);
      plan->step_arm.push_back(armed());
      return plan->step_arm.back() + kltm::StepHold;
    };
    auto slew = [&](i128 at, u32 offset, u32 cycles) {
      arm_slew(h, at, offset, cycles);
      plan->slew_arm.push_back(armed());
    };
    auto slew_for = [&](i128 at, u32 offset, kltm::i64 fire) {
      load_slew(h, at, offset, 300);
      write_for_cycle(e, KLT_TB_ARM, KLT_TB_ARM_SLEW, fire - kltm::SlewHold);
      plan->slew_arm.push_back(armed());
    };

    // backward across the slew's time, which the time then passes twice
    slew(ahead(3000), Faster, 500);
    step(ahead(4000), -3000);
    watch(3000);

    // forward over the slew's time
    slew(ahead(10000), Slower, 500);
    step(ahead(1000), 20000);
    watch(1000);

    // a step and a slew with their times reached, in the same cycle
    kltm::i64 fire = step(ahead(-100), 1000);
    slew_for(ahead(-100), Faster, fire);
    watch(1000);

    // a slew armed with its time reached, whose hold ends where a backward step becomes visible
    kltm::i64 visible = step(ahead(-100), -1000) + kltm::TimeLag + 1;
    slew_for(ahead(-100), Faster, visible);
    watch(1500);

    // one with its time ahead, whose hold ends where a forward step carries the time past it
    visible = step(ahead(-100), 5000) + kltm::TimeLag + 1;
    TimeSample now = read_time(h);
    kltm::i64 cycles = visible - e.model.tb_cycle(now.read_cycle + 1);
    slew_for(now.time + cycles * (i128)(e.cfg.incr >> 16) + ((i128)2000 << 16), Slower, visible);
    watch(1000);
  };
  options.extra = [plan](Env &e, std::vector<HostRecord> &) {
    const kltm::Model &m = e.model;
    if (!e.check.check(m.steps.size() == 5 && m.slews.size() == 5 && plan->step_arm.size() == 5 &&
                           plan->slew_arm.size() == 5,
                       "model has %zu steps and %zu slews, the test arms 5 of each", m.steps.size(), m.slews.size()))
      return;
    auto visible = [&](size_t i) { return (kltm::i64)m.steps[i].fire + kltm::TimeLag + 1; };
    auto fire = [&](size_t i) { return (kltm::i64)m.slews[i].fire; };
    auto reached = [&](kltm::i64 n, size_t i) { return kltm::time_reached(m.now(n), m.slews[i].at); };
    for (size_t i = 0; i < 5; i++) {
      std::printf("step %zu armed in cycle %lld, visible in cycle %lld\n", i, (long long)plan->step_arm[i],
                  (long long)visible(i));
      e.check.check(m.steps[i].fire, "step %zu does not fire", i);
    }
    for (size_t i = 0; i < 5; i++)
      std::printf("slew %zu armed in cycle %lld, fires in cycle %lld\n", i, (long long)plan->slew_arm[i],
                  (long long)fire(i));

    // the first passing fires the slew, the second one nothing
    e.check.check(fire(0) && fire(0) < visible(0) && !reached(fire(0) - 1, 0) && reached(fire(0), 0),
                  "slew 0 does not fire at the first passing of its time");
    kltm::i64 again = visible(0);
    while (again < visible(0) + 3000 && !reached(again, 0)) again++;
    e.check.check(again > visible(0) && reached(again, 0) && fire(0) + 500 < again,
                  "the backward step does not bring the time below slew 0's time and, after the slew, past it again");
    e.check.check(m.tb_cycle(plan->times.front().read_cycle) > again, "status not watched up to cycle %lld",
                  (long long)again);

    e.check.check(fire(1) == visible(1) && !reached(visible(1) - 1, 1),
                  "slew 1 does not fire where the forward step carries the time past it");

    // step and slew in one cycle: the time moves by the step and the slewed increment together
    e.check.check((kltm::i64)m.steps[2].fire == plan->step_arm[2] + kltm::StepHold &&
                      fire(2) == (kltm::i64)m.steps[2].fire,
                  "step 2 fires in cycle %llu, slew 2 in %lld", (unsigned long long)m.steps[2].fire,
                  (long long)fire(2));
    i128 moved = m.now(visible(2)) - m.now(visible(2) - 1) - ((i128)1000 << 16);
    i128 rate = ((i128)m.cfg.incr + (int32_t)Faster) >> 16;
    e.check.check(moved >= rate && moved <= rate + 1, "time moves %lld/65536 ns beside the step, slewed rate %lld",
                  (long long)moved, (long long)rate);

    e.check.check(plan->slew_arm[3] + kltm::SlewHold == visible(3) && reached(visible(3) - 1, 3) &&
                      !reached(visible(3), 3) && fire(3) > visible(3) && !reached(fire(3) - 1, 3),
                  "slew 3 does not wait for its time after the backward step");
    e.check.check(plan->slew_arm[4] + kltm::SlewHold == visible(4) && !reached(visible(4) - 1, 4) &&
                      fire(4) == visible(4),
                  "slew 4 does not fire where the forward step becomes visible");

    // status and time read back against the model
    check_polls(e, plan->status,
                [&m](kltm::i64 n) {
                  u32 value = (m.slew_pending(n) ? KLT_TB_STATUS_SLEW_PENDING : 0u) |
                              (m.slew_active(n) ? KLT_TB_STATUS_SLEW_ACTIVE : 0u);
                  for (const kltm::Step &step : m.steps)
                    if (n > m.tb_cycle(step.arm_cycle) && n < (kltm::i64)step.fire) value |= KLT_TB_STATUS_STEP_PENDING;
                  return value;
                },
                "TB_STATUS");
    for (const TimeSample &sample : plan->times) {
      kltm::i64 cycle = m.tb_cycle(sample.read_cycle + 1);
      e.check.check(sample.time == m.now(cycle), "TB_TIME %.5f ns in cycle %lld, model %.5f ns",
                    (double)sample.time / 65536.0, (long long)cycle, (double)m.now(cycle) / 65536.0);
    }
    e.check.check(e.h->read32(KLT_TB_STEP_COUNT) == 5, "TB_STEP_COUNT %u", e.h->read32(KLT_TB_STEP_COUNT));
  };
  traffic_test(env, "slew_hold", options);
}

// udp messages of 100 and 60 bytes, decided before their frame ends, in A copies that then end
// with a bad CRC, an /E/ or a truncation: nothing of those frames is seen and each rolls back once
void test_udp_long_bad(Env &env, const std::string &error) {
  constexpr unsigned BadFrames = 6, Frames = 12, FirstSeq = 100;
  TrafficOptions options;
  options.extra = [=](Env &e, std::vector<HostRecord> &host) {
    Harness &h = *e.h;
    const kltm::Model &m = e.model;
    auto bad_seq = [](u64 seq) { return seq >= FirstSeq && seq < FirstSeq + 2 * Frames && ((seq - FirstSeq) / 2) % 2; };

    // line A shows the good frames' messages only, line B all of them
    unsigned bad_a = 0, good_a = 0, line_b = 0;
    for (const HostRecord &r : host) {
      if (r.kind != kltm::KindUpdate || r.channel != 0) continue;
      if (r.port == 0) (bad_seq(r.ident) ? bad_a : good_a)++;
      if (r.port == 1) line_b++;
    }
    e.check.check(bad_a == 0 && good_a == Frames && line_b == 2 * Frames,
                  "line A shows %u messages of bad frames and %u of good ones, line B %u", bad_a, good_a, line_b);
    u64 model_bad = 0;
    for (const kltm::Event &event : m.events) model_bad += event.port == 0 && event.channel == 0 && bad_seq(event.seq);
    e.check.check(model_bad == 0, "model commits %llu events of bad frames", (unsigned long long)model_bad);

    // the counters the parser section names
    unsigned flag = error == "fcs" ? KLT_CNT_FE_CRC_ERR : error == "echar" ? KLT_CNT_FE_ERR_CHAR : KLT_CNT_FE_TRUNCATED;
    u32 flagged = read_counter(h, KLT_CNT_FE(0, flag));
    u32 rollback = read_counter(h, KLT_CNT_PARSER(0, KLT_CNT_PARSER_ROLLBACK));
    u64 model_rollback = m.counters.get(KLT_CNT_PARSER(0, KLT_CNT_PARSER_ROLLBACK));
    e.check.check(flagged == BadFrames && rollback == BadFrames && model_rollback == BadFrames,
                  "port 0: %u frames with the %s flag, %u rollbacks, model %llu, sent %u", flagged, error.c_str(),
                  rollback, (unsigned long long)model_rollback, BadFrames);
    u32 messages = read_counter(h, KLT_CNT_PARSER(0, KLT_CNT_PARSER_MESSAGES));
    u32 framing = read_counter(h, KLT_CNT_PARSER(0, KLT_CNT_PARSER_FRAMING_ERR));
    std::printf("port 0: %u messages, %u framing errors, %u rollbacks\n", messages, framing, rollback);
    if (error != "trunc") {
      e.check.check(messages == 2 * Frames && framing == 0,
                    "port 0: %u messages and %u framing errors, expected %u and 0", messages, framing, 2 * Frames);
      return;
    }

    // a cut 42 bytes into the 100-byte message, whose first 32 bytes were delivered: each bad frame
    // counts 0 or 1 message and 0 or 1 framing error, and the frames that cut them count one each
    unsigned index = KLT_CNT_PARSER(0, KLT_CNT_PARSER_MESSAGES), framing_index = KLT_CNT_PARSER(0, KLT_CNT_PARSER_FRAMING_ERR);
    u64 low = Frames + BadFrames, high = low + BadFrames;
    e.check.check(m.counters.lowest(index) == low && m.counters.highest(index) == high &&
                      m.counters.lowest(framing_index) == 0 && m.counters.highest(framing_index) == BadFrames,
                  "model range of port 0: %llu to %llu messages, %llu to %llu framing errors, expected %llu to %llu "
                  "and 0 to %u",
                  (unsigned long long)m.counters.lowest(index), (unsigned long long)m.counters.highest(index),
                  (unsigned long long)m.counters.lowest(framing_index),
                  (unsigned long long)m.counters.highest(framing_index), (unsigned long long)low,
                  (unsigned long long)high, BadFrames);
    e.check.check(messages >= low && messages <= high && framing <= BadFrames,
                  "port 0: %u messages and %u framing errors, expected %llu to %llu and 0 to %u", messages, framing,
                  (unsigned long long)low, (unsigned long long)high, BadFrames);
  };
  traffic_test(env, "udp_long_" + error, options);
}

// counters of port 0 against ranges worked out by hand from the stimulus, which the model must give too
struct HandRange {
  unsigned index;
  const char *name;
  u64 low, high;
};

void check_hand_ranges(Env &e, const std::vector<HandRange> &ranges) {
  const kltm::Counters &model = e.model.counters;
  for (const HandRange &want : ranges) {
    u32 seen = read_counter(*e.h, want.index);
    std::printf("port 0 %s: %u, expected %llu to %llu\n", want.name, seen, (unsigned long long)want.low,
                (unsigned long long)want.high);
    e.check.check(model.lowest(want.index) == want.low && model.highest(want.index) == want.high,
                  "model range of %s %llu to %llu, expected %llu to %llu", want.name,
                  (unsigned long long)model.lowest(want.index), (unsigned long long)model.highest(want.index),
                  (unsigned long long)want.low, (unsigned long long)want.high);
    e.check.check(seen >= want.low && seen <= want.high, "port 0 %s %u, expected %llu to %llu", want.name, seen,
                  (unsigned long long)want.low, (unsigned long long)want.high);
  }
}

// line A frames truncated inside the headers, inside a length field, inside a message before and
// after its first 32 bytes were delivered, on a message boundary and past the ip length
void test_udp_trunc_cuts(Env &env) {
  TrafficOptions options;
  options.extra = [](Env &e, std::vector<HostRecord> &) {
    constexpr unsigned Truncated = 8, Extracted = 6, HeaderCuts = 2;
    check_hand_ranges(e, {
        {KLT_CNT_PARSER(0, KLT_CNT_PARSER_MESSAGES), "messages", 15, 17},
        {KLT_CNT_PARSER(0, KLT_CNT_PARSER_UNMAPPED), "unmapped", 1, 2},
        {KLT_CNT_PARSER(0, KLT_CNT_PARSER_FRAMING_ERR), "framing_err", 2, 4},
        {KLT_CNT_PARSER(0, KLT_CNT_PARSER_ROLLBACK), "rollback", Extracted, Extracted},
        {KLT_CNT_PARSER(0, KLT_CNT_PARSER_IP_BAD_CKSUM), "ip_bad_cksum", HeaderCuts, HeaderCuts},
    });
    u32 flagged = read_counter(*e.h, KLT_CNT_FE(0, KLT_CNT_FE_TRUNCATED));
    e.check.check(flagged == Truncated, "port 0: %u truncated frames, sent %u", flagged, Truncated);

    // only the frames that cut them are seen
    u64 bad = 0;
    for (const kltm::Event &event : e.model.events) bad += event.port == 0 && event.channel == 0;
    e.check.check(bad == 0, "model commits %llu events of truncated frames", (unsigned long long)bad);
  };
  traffic_test(env, "udp_trunc_cuts", options);
}

// frames that end short of their ip length with a good FCS, a CRC error and an /E/ in place of /T/:
// each is rolled back, none of its events is seen, and its counts lie within the short frame ranges
void test_udp_short_ip(Env &env) {
  TrafficOptions options;
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    constexpr unsigned Short = 8, Plain = 8, BadFcs = 2, ErrorChars = 3;

    // six frames cut after the first 32 bytes of an update count 0 or 1 message and 0 or 1 framing
    // error each, and two cut before them count exactly one framing error each
    check_hand_ranges(e, {
        {KLT_CNT_PARSER(0, KLT_CNT_PARSER_MESSAGES), "messages", Plain, Plain + 6},
        {KLT_CNT_PARSER(0, KLT_CNT_PARSER_UNMAPPED), "unmapped", 0, 0},
        {KLT_CNT_PARSER(0, KLT_CNT_PARSER_FRAMING_ERR), "framing_err", 2, 8},
        {KLT_CNT_PARSER(0, KLT_CNT_PARSER_ROLLBACK), "rollback", Short, Short},
        {KLT_CNT_FE(0, KLT_CNT_FE_CRC_ERR), "crc_err", BadFcs, BadFcs},
        {KLT_CNT_FE(0, KLT_CNT_FE_ERR_CHAR), "err_char", ErrorChars, ErrorChars},
    });

    unsigned cut = 0, plain = 0;
    for (const HostRecord &r : host) {
      if (r.port != 0) continue;
      (r.channel == 0 ? cut : plain)++;
    }
    e.check.check(cut == 0 && plain == Plain,
                  "port 0: %u records of short frames, %u of plain frames, expected 0 and %u", cut, plain, Plain);
    u64 committed = 0;
    for (const kltm::Event &event : e.model.events) committed += event.port == 0 && event.channel == 0;
    e.check.check(committed == 0, "model commits %llu events of short frames", (unsigned long long)committed);
  };
  traffic_test(env, "udp_short_ip", options);
}

void add_path_tests(std::map<std::string, std::function<void()>> &tests, Env &env) {
  tests["order_overflow"] = [&] { test_order_overflow(env); };
  tests["order_reuse"] = [&] { test_order_reuse(env); };
  tests["host_conv"] = [&] { test_host_conv(env); };
  tests["slew"] = [&] { test_slew(env); };
  tests["slew_replace"] = [&] { test_slew_replace(env); };
  tests["slew_hold"] = [&] { test_slew_hold(env); };
  tests["slew_step"] = [&] { test_slew_step(env); };
  for (const char *error : {"fcs", "echar", "trunc"})
    tests[std::string("udp_long_") + error] = [&env, error] { test_udp_long_bad(env, error); };
  tests["udp_trunc_cuts"] = [&] { test_udp_trunc_cuts(env); };
  tests["udp_short_ip"] = [&] { test_udp_short_ip(env); };
  tests["packet_seq"] = [&] { test_packet_seq(env); };
  tests["vlan"] = [&] { test_vlan(env); };
  tests["ring_restart"] = [&] { test_ring_restart(env); };
  tests["ring_errors"] = [&] { test_ring_errors(env); };
}
