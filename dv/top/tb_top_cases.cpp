#include <algorithm>
#include <cstdio>
#include <map>
#include <sstream>
#include <string>
#include <tuple>
#include <vector>

#include "harness.h"
#include "klt_host.h"
#include "klt_model.h"
#include "klt_regs.h"

using namespace tb;

namespace {

constexpr unsigned OneByteDport = 9200;
constexpr unsigned OneByteProfile = 4;
constexpr unsigned OneByteSession = 9;
constexpr unsigned SlowRule = 8;
constexpr unsigned FirstOtherRule = 9;
constexpr unsigned ShortSegments = 4;
constexpr unsigned ShortOrders = 18;

constexpr unsigned DealPairs = 12;
constexpr unsigned LongFrameBytes = 2036;
constexpr unsigned LongMaxLen = 2040;
constexpr u64 FirstLead = 215;
constexpr u64 LeadStep = 7;
constexpr u64 SweepFirstLead = 255;
constexpr u64 SweepLastLead = 300;
constexpr unsigned AllPairs = DealPairs + (unsigned)(SweepLastLead - SweepFirstLead + 1);

constexpr unsigned OneByteFeedDport = 9300;
constexpr unsigned OneByteFeedProfile = 2;
constexpr unsigned OneByteFeedRule = 4;
constexpr u64 OneByteFeedMessages = 1472;

// stimulus from the case script, its notes by tag

using Notes = std::map<std::string, std::vector<std::string>>;

bool generate(TopBench &bench, const std::string &case_name, Notes &notes) {
  std::string command = "python3 dv/stim/klt_stim_cases.py " + case_name + " --name " + run_file(bench.name) +
                        " --seed " + std::to_string(bench.seed) + " --out dv/tests/cases";
  FILE *pipe = popen(command.c_str(), "r");
  if (!pipe) return bench.check.check(false, "cannot start %s", command.c_str());
  char buffer[512];
  while (std::fgets(buffer, sizeof buffer, pipe)) {
    std::istringstream line(buffer);
    std::vector<std::string> words;
    std::string word;
    while (line >> word) words.push_back(word);
    if (!words.empty()) notes[words[0]] = std::vector<std::string>(words.begin() + 1, words.end());
  }
  return bench.check.check(pclose(pipe) == 0, "stimulus script failed: %s", command.c_str());
}

void load(TopBench &bench, u64 start_cycle) {
  std::string stem = "dv/tests/cases/" + run_file(bench.name);
  unsigned loaded = queue_port_pcaps(bench.h, stem, start_cycle) + queue_group_pcaps(bench.h, stem, start_cycle);
  bench.check.check(loaded > 0, "no pcap of %s", bench.name.c_str());
}

bool bring_up(TopBench &bench) {
  if (!bench.bring_up()) return false;
  u32 want = (bench.cfg.group_wide[0] ? 1u : 0u) | (bench.cfg.group_wide[1] ? 2u : 0u);
  u32 status = bench.h.read32(KLT_PORT_GROUP_STATUS);
  return bench.check.check(status == want, "PORT_GROUP_STATUS 0x%x after bring-up, expected 0x%x", status, want);
}

u64 parser_sum(TopBench &bench, const std::vector<unsigned> &parsers, unsigned item) {
  u64 sum = 0;
  for (unsigned parser : parsers) sum += read_counter(bench.h, KLT_CNT_PARSER(parser, item));
  return sum;
}

// tcp segments whose ip total length ends before or after the frame

// Counts worked out from the stimulus: four short segments rolled back, one header cut by its
// total length, no tcp tracking count, and every order recorded once with none of the tail bytes.
void check_short_ip(TopBench &bench, const std::vector<HostRecord> &host, unsigned port,
                    const std::vector<unsigned> &parsers) {
  Checker &c = bench.check;
  u64 rollback = parser_sum(bench, parsers, KLT_CNT_PARSER_ROLLBACK);
  u64 header = parser_sum(bench, parsers, KLT_CNT_PARSER_IP_BAD_CKSUM);
  u64 tracking = 0;
  for (unsigned item : {KLT_CNT_PARSER_TCP_RETRANS, KLT_CNT_PARSER_TCP_GAP, KLT_CNT_PARSER_TCP_CARRY_DROP,
                        KLT_CNT_PARSER_TCP_RESYNC_FAIL})
    tracking += parser_sum(bench, parsers, item);
  std::printf("port %u: rollback %llu, ip_bad_cksum %llu, tcp tracking counts %llu\n", port,
              (unsigned long long)rollback, (unsigned long long)header, (unsigned long long)tracking);
  u64 messages = parser_sum(bench, parsers, KLT_CNT_PARSER_MESSAGES);
  u64 framing = parser_sum(bench, parsers, KLT_CNT_PARSER_FRAMING_ERR);
  u64 low[2] = {0, 0}, high[2] = {0, 0};
  for (unsigned parser : parsers)
    for (unsigned j = 0; j < 2; j++) {
      unsigned index = KLT_CNT_PARSER(parser, j ? KLT_CNT_PARSER_FRAMING_ERR : KLT_CNT_PARSER_MESSAGES);
      low[j] += bench.model.counters.lowest(index);
      high[j] += bench.model.counters.highest(index);
    }
  std::printf("port %u: messages %llu (model %llu to %llu), framing_err %llu (model %llu to %llu)\n", port,
              (unsigned long long)messages, (unsigned long long)low[0], (unsigned long long)high[0],
              (unsigned long long)framing, (unsigned long long)low[1], (unsigned long long)high[1]);

  // one order of one short segment ends in the bytes taken as its FCS
  c.check(high[0] == low[0] + 1 && high[1] == low[1] + 1,
          "port %u: the model gives no range for the order that can have been decided early", port);
  c.check(rollback == ShortSegments, "port %u: %llu segments rolled back, sent %u short ones", port,
          (unsigned long long)rollback, ShortSegments);
  c.check(header == 1, "port %u: ip_bad_cksum %llu, expected 1", port, (unsigned long long)header);
  c.check(tracking == 0, "port %u: %llu tcp tracking counts, expected none", port, (unsigned long long)tracking);

  std::map<u64, unsigned> orders;
  for (const HostRecord &r : host)
    if (r.port == port && r.kind == kltm::KindOrder) orders[r.ident]++;
  unsigned once = 0;
  for (unsigned n = 0; n < ShortOrders; n++) once += orders.count(100 + n) && orders[100 + n] == 1;
  c.check(once == ShortOrders && orders.size() == ShortOrders,
          "port %u: %u of %u orders recorded once, %zu order ids in all", port, once, ShortOrders, orders.size());
}

void test_tcp_short_ip(TopContext &context) {
  TopBench bench(context);
  Notes notes;
  if (!generate(bench, "tcp_short_ip", notes) || !bring_up(bench)) return;
  load(bench, bench.traffic_start);
  bench.drain();
  std::vector<HostRecord> host;
  bench.check_all(host);
  check_short_ip(bench, host, 2, {2});
}

void test_wide_tcp_short(TopContext &context) {
  TopBench bench(context);
  kltm::Config &cfg = bench.cfg;
  cfg.group_wide = {true, false};
  cfg.rules[2].port_mask = 0x01;
  cfg.rules[3].port_mask = 0x20;
  for (unsigned p = 0; p < 8; p++) cfg.port[p].enable = p == 0 || p == 4 || p == 5;
  Notes notes;
  if (!generate(bench, "wide_tcp_short", notes) || !bring_up(bench)) return;
  load(bench, bench.traffic_start);
  bench.drain();
  std::vector<HostRecord> host;
  bench.check_all(host);
  check_short_ip(bench, host, 0, {0, 1, 2, 3});
}

// late events of a 100G port

// the exported fields of a record, its position in the release order left out
using Signature = std::tuple<unsigned, unsigned, unsigned, bool, unsigned, unsigned, unsigned, bool, unsigned, unsigned,
                             unsigned, u64, u64, long long>;

Signature signature(const HostRecord &r) {
  bool timed = r.outcome == kltm::OutMeasured || r.outcome == kltm::OutNegative;
  return Signature(r.kind, r.outcome, r.port, r.line_b, r.rule, r.channel, r.meas_valid ? r.stream : 0, r.meas_valid,
                   r.meas_valid ? r.bin : 0, r.interval, r.kind == kltm::KindOrder ? r.ins : 0, r.ts, r.ident,
                   timed ? (long long)r.latency : 0);
}

Signature signature(const kltm::Record &r) {
  bool timed = r.outcome == kltm::OutMeasured || r.outcome == kltm::OutNegative;
  return Signature((unsigned)r.kind, (unsigned)r.outcome, (unsigned)r.port, r.line_b, (unsigned)r.rule, r.channel,
                   r.meas_valid ? r.stream : 0, r.meas_valid, r.meas_valid ? r.bin : 0, r.interval & 0xFFFF,
                   r.kind == kltm::KindOrder ? (unsigned)r.ins : 0, (u64)r.ts, r.ident,
                   timed ? (long long)r.latency : 0);
}

bool key_before(u64 a, u64 b) { return (int32_t)((u32)a - (u32)b) < 0; }

void test_wide_late_order(TopContext &context) {
  TopBench bench(context);
  Checker &c = bench.check;
  kltm::Config &cfg = bench.cfg;
  cfg.group_wide = {true, false};
  for (unsigned p = 0; p < 8; p++) cfg.port[p].enable = p == 0;
  cfg.port[0].max_len = 256;
  Notes notes;
  if (!generate(bench, "wide_late_order", notes)) return;
  if (!c.check(notes["slow"].size() == 3 && notes["others"].size() == 3, "generator notes missing")) return;

  // one-byte acknowledgments: a one-byte length field that is also the type, so a 64-byte filler
  // message opening each segment is skipped as unmapped
  kltm::Profile one_byte;
  one_byte.len = {0, 1, true};
  one_byte.min_len = 1;
  one_byte.type = {0, 1, true};
  one_byte.type_map[0] = {true, 1, kltm::KindAck};
  cfg.profiles[OneByteProfile] = one_byte;
  kltm::Rule slow = cfg.rules[2];
  slow.port_mask = 0x01;
  slow.sport_en = true;
  slow.sport = (unsigned)std::stoul(notes["slow"][0]);
  slow.dport = OneByteDport;
  slow.action.profile = OneByteProfile;
  slow.action.session = OneByteSession;
  slow.action.inbound = true;
  slow.action.stream_a_en = false;
  slow.action.channel_from_field = false;
  cfg.rules[SlowRule] = slow;
  for (unsigned k = 0; k < 3; k++) {
    kltm::Rule rule = cfg.rules[2];
    rule.port_mask = 0x01;
    rule.sport_en = true;
    rule.sport = (unsigned)std::stoul(notes["others"][k]);
    rule.action.session = k + 1;
    cfg.rules[FirstOtherRule + k] = rule;
  }
  cfg.rules[2].valid = false;
  if (!bring_up(bench)) return;
  load(bench, bench.traffic_start);
  bench.drain();

  // records of the model and of the ring as multisets, then every counter but the merger's two
  std::vector<HostRecord> host;
  for (const Beat &beat : read_ring(bench.h, KLT_RING_RECORDS)) host.push_back(decode_record(beat));
  bench.run_model();
  std::map<Signature, std::vector<const kltm::Record *>> expected;
  size_t expected_count = 0;
  for (const auto &record : bench.model.records)
    if (bench.model.record_enabled(record)) {
      expected[signature(record)].push_back(&record);
      expected_count++;
    }
  std::vector<u64> keys(host.size(), 0);
  std::vector<bool> matched(host.size(), false);
  std::map<Signature, size_t> used;
  u64 unexpected = 0;
  for (size_t i = 0; i < host.size(); i++) {
    Signature sig = signature(host[i]);
    auto found = expected.find(sig);
    size_t &n = used[sig];
    if (found == expected.end() || n >= found->second.size()) {
      if (++unexpected <= 5)
        c.note("record %zu: port %u rule %u kind %s outcome %s ts %llu ident %llu not in the model or repeated", i,
               host[i].port, host[i].rule, kltm::kind_name(host[i].kind), kltm::outcome_name(host[i].outcome),
               (unsigned long long)host[i].ts, (unsigned long long)host[i].ident);
      continue;
    }
    keys[i] = found->second[n]->key;
    matched[i] = true;
    n++;
  }
  u64 missing = 0;
  for (const auto &entry : expected) missing += entry.second.size() - std::min(entry.second.size(), used[entry.first]);
  std::printf("records: %zu in the ring, %zu from the model, %llu unexpected or repeated, %llu missing\n", host.size(),
              expected_count, (unsigned long long)unexpected, (unsigned long long)missing);
  c.check(unexpected == 0 && missing == 0 && host.size() == expected_count,
          "records differ from the model's as a set: %llu unexpected or repeated, %llu missing",
          (unsigned long long)unexpected, (unsigned long long)missing);

  u64 slow_records = 0;
  for (const HostRecord &r : host) slow_records += r.rule == SlowRule;
  bench.model.counters.widen(KLT_CNT_MERGER_LATE, 0, slow_records);
  bench.model.counters.widen(KLT_CNT_MERGER_SKEW_EXCLUDED, 0, 0xFFFFFFFFull);
  bench.compare_counters();

  // Which events are late is not predicted, because it depends on the cycle in which the slow parser
  // is first left out. Events of the other parsers are never late and keep key order. An event of the
  // slow parser released after an in-order event with a later key must be late, and the count of late
  // events lies between those and all of the slow parser's events.
  u64 late = read_counter(bench.h, KLT_CNT_MERGER_LATE);
  u64 excluded = read_counter(bench.h, KLT_CNT_MERGER_SKEW_EXCLUDED);
  bool have_last = false;
  u64 last = 0;
  u64 order_breaks = 0, must_be_late = 0, slow_back = 0;
  bool have_slow = false;
  u64 last_slow = 0;
  for (size_t i = 0; i < host.size(); i++) {
    if (!matched[i]) continue;
    if (host[i].rule == SlowRule) {
      must_be_late += have_last && key_before(keys[i], last);
      slow_back += have_slow && key_before(keys[i], last_slow);
      have_slow = true;
      last_slow = keys[i];
      continue;
    }
    order_breaks += have_last && key_before(keys[i], last);
    if (!have_last || key_before(last, keys[i])) last = keys[i];
    have_last = true;
  }
  std::printf("late events %llu, skew exclusions %llu, slow parser records %llu, of them released after a later "
              "key %llu\n",
              (unsigned long long)late, (unsigned long long)excluded, (unsigned long long)slow_records,
              (unsigned long long)must_be_late);
  c.check(order_breaks == 0, "%llu in-order records of the other parsers out of key order",
          (unsigned long long)order_breaks);
  c.check(slow_back == 0, "%llu records of the slow parser out of its own order", (unsigned long long)slow_back);
  c.check(must_be_late > 0, "no record of the slow parser came after a later key, so the case was not reached");
  c.check(late >= must_be_late && late <= slow_records,
          "late events counter %llu, expected from %llu (released after a later key) to %llu (slow parser records)",
          (unsigned long long)late, (unsigned long long)must_be_late, (unsigned long long)slow_records);
  c.check(excluded > 0, "no release counted while a port was left out");
  std::printf("simulated %llu cycles, %zu frames sent\n", (unsigned long long)bench.h.cycle, bench.h.sent.size());
}

// short frames decided while the long frame before them fills its parser

void test_wide_deal_long_short(TopContext &context) {
  TopBench bench(context);
  Checker &c = bench.check;
  kltm::Config &cfg = bench.cfg;
  cfg.group_wide = {true, false};
  for (unsigned p = 0; p < 8; p++) cfg.port[p].enable = p == 0;
  cfg.port[0].max_len = LongMaxLen;
  cfg.rules[1].port_mask |= 0x01;

  // Which parsers a frame fits depends on their payload levels, which the model does not follow, so
  // it counts the group's frames together and predicts every frame placed.
  bench.model.deal_exact = false;
  Notes notes;
  if (!generate(bench, "wide_deal_long_short", notes) || !bring_up(bench)) return;
  load(bench, bench.traffic_start);
  bench.drain();
  std::vector<HostRecord> host;
  bench.check_all(host);
  check_message_accounting(bench.h, c, bench.model, host);

  // the stimulus as planned
  std::vector<const kltm::WireFrame *> long_frames, short_frames;
  for (const auto &frame : bench.h.sent)
    if (frame.wide && frame.port == 0) (frame.bytes.size() == LongFrameBytes ? long_frames : short_frames).push_back(&frame);
  if (!c.check(long_frames.size() == AllPairs && short_frames.size() == AllPairs,
               "%zu long and %zu short frames sent, expected %u of each", long_frames.size(), short_frames.size(),
               AllPairs))
    return;

  // every short frame placed, its B copy measured against the long frame's A copy
  std::map<u64, const HostRecord *> copies;
  for (const HostRecord &r : host)
    if (r.port == 0 && r.line_b) copies[r.ident] = &r;
  for (unsigned k = 0; k < AllPairs; k++) {
    u64 lead = short_frames[k]->cycle - long_frames[k]->cycle;
    u64 planned = k < DealPairs ? FirstLead + LeadStep * k : SweepFirstLead + (k - DealPairs);
    c.check(lead == planned, "pair %u: short frame %llu cycles after the long one, planned %llu", k,
            (unsigned long long)lead, (unsigned long long)planned);
    u64 seq = wire_field(short_frames[k]->bytes, 46, 8);
    auto found = copies.find(seq);
    bool measured = found != copies.end() && found->second->outcome == kltm::OutMeasured;
    c.check(measured, "short frame %llu cycles after the long frame's /S/: B copy of update %llu %s",
            (unsigned long long)lead, (unsigned long long)seq,
            found == copies.end() ? "not exported" : kltm::outcome_name(found->second->outcome));
  }
  u32 drops = read_counter(bench.h, deal_drop_counter(0));
  c.check(drops == 0, "dealer drops of port 0 (CNT(%u)): %u, expected 0", deal_drop_counter(0), drops);
  u64 dealt = 0;
  for (unsigned parser = 0; parser < 4; parser++) {
    u32 count = read_counter(bench.h, dealt_counter(parser));
    std::printf("frames dealt to parser %u: %u\n", parser, count);
    dealt += count;
  }
  c.check(dealt == 2 * AllPairs, "%llu frames dealt, %u sent", (unsigned long long)dealt, 2 * AllPairs);
}

// one frame of more one-byte messages than the event queue holds

void test_event_queue_overflow(TopContext &context) {
  TopBench bench(context);
  Checker &c = bench.check;
  kltm::Config &cfg = bench.cfg;
  kltm::Profile profile;
  profile.first_offset = 4;
  profile.min_len = 1;
  profile.seq_per_packet = true;
  profile.pkt_seq_offset = 0;
  profile.pkt_seq_width = 4;
  profile.pkt_seq_big_endian = true;
  profile.type_map[0] = {true, 0, kltm::KindUpdate};
  cfg.profiles[OneByteFeedProfile] = profile;
  kltm::Rule rule = lab_feed_rule(0x01, OneByteFeedDport, false);
  rule.action.profile = OneByteFeedProfile;
  cfg.rules[OneByteFeedRule] = rule;
  Notes notes;
  if (!generate(bench, "event_queue_overflow", notes) || !bring_up(bench)) return;
  load(bench, bench.traffic_start);
  bench.drain();
  bench.run_model();

  // messages sent, from the frame's IPv4 total length
  if (!c.check(bench.h.sent.size() == 1, "%zu frames sent, expected 1", bench.h.sent.size())) return;
  u64 sent = wire_field(bench.h.sent[0].bytes, 16, 2) - 20 - 8 - profile.first_offset;
  unsigned messages_index = KLT_CNT_PARSER(0, KLT_CNT_PARSER_MESSAGES);
  unsigned drops_index = KLT_CNT_PARSER(0, KLT_CNT_PARSER_FIFO_DROP);
  u64 model_messages = bench.model.counters.get(messages_index);
  c.check(sent == OneByteFeedMessages && model_messages == sent, "%llu messages sent, model counts %llu",
          (unsigned long long)sent, (unsigned long long)model_messages);

  // The frame's events stay invisible until its commit, so the queue keeps the first
  // Cfg.EventFifoDepth of them and drops the rest.
  u64 depth = context.size.event_fifo_depth;
  std::vector<HostRecord> host;
  for (const Beat &beat : read_ring(bench.h, KLT_RING_RECORDS)) host.push_back(decode_record(beat));
  u64 released = 0;
  for (const HostRecord &r : host) released += r.port == 0;
  u64 messages = read_counter(bench.h, messages_index);
  u64 drops = read_counter(bench.h, drops_index);
  std::printf("port 0: %llu messages sent, messages counter %llu, FIFO drops %llu, %llu records, event queue %llu\n",
              (unsigned long long)sent, (unsigned long long)messages, (unsigned long long)drops,
              (unsigned long long)released, (unsigned long long)depth);
  c.check(messages == model_messages, "messages (CNT(%u)) = %llu, model %llu", messages_index,
          (unsigned long long)messages, (unsigned long long)model_messages);
  c.check(released == depth, "%llu records of port 0, the event queue holds %llu", (unsigned long long)released,
          (unsigned long long)depth);
  c.check(drops == sent - depth, "FIFO drops (CNT(%u)) = %llu, expected %llu", drops_index,
          (unsigned long long)drops, (unsigned long long)(sent - depth));
  c.check(released + drops == messages, "released %llu is not messages %llu less event drops %llu",
          (unsigned long long)released, (unsigned long long)messages, (unsigned long long)drops);
  c.check(read_counter(bench.h, KLT_CNT_PARSER(0, KLT_CNT_PARSER_ROLLBACK)) == 0, "frame rolled back");
  check_message_accounting(bench.h, c, bench.model, host);

  // the records kept are the model's first ones
  c.check(bench.model.records.size() >= released, "model has %zu records, %llu released", bench.model.records.size(),
          (unsigned long long)released);
  u64 differ = 0;
  for (size_t i = 0; i < std::min<size_t>(host.size(), bench.model.records.size()); i++) {
    const HostRecord &got = host[i];
    const kltm::Record &want = bench.model.records[i];
    bool same = got.kind == (unsigned)want.kind && got.outcome == (unsigned)want.outcome && got.port == 0 &&
                got.rule == OneByteFeedRule && got.ident == want.ident && got.ts == (u64)want.ts;
    if (!same && ++differ <= 5)
      c.note("record %zu: kind %s outcome %s ident %llu ts %llu, model %s %s %llu %llu", i, kltm::kind_name(got.kind),
             kltm::outcome_name(got.outcome), (unsigned long long)got.ident, (unsigned long long)got.ts,
             kltm::kind_name(want.kind), kltm::outcome_name(want.outcome), (unsigned long long)want.ident,
             (unsigned long long)(u64)want.ts);
  }
  c.check(differ == 0, "%llu of the records kept differ from the model's first ones", (unsigned long long)differ);
}

}  // namespace

static RegisterTest tcp_short_ip_test("tcp_short_ip", test_tcp_short_ip);
static RegisterTest wide_tcp_short_test("wide_tcp_short", test_wide_tcp_short);
static RegisterTest wide_late_order_test("wide_late_order", test_wide_late_order);
static RegisterTest wide_deal_long_short_test("wide_deal_long_short", test_wide_deal_long_short);
static RegisterTest event_queue_overflow_test("event_queue_overflow", test_event_queue_overflow);
