#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "harness.h"
#include "klt_host.h"
#include "klt_model.h"
#include "klt_probe.h"
#include "klt_regs.h"

using namespace tb;

namespace {

constexpr long long WideLatencyLimit = 104;
constexpr long long LaneLatencyLimit = 96;

constexpr unsigned ExchangePort = 9000;
constexpr unsigned ShortOrderDport = 9100;
constexpr unsigned ShortOrderProfile = 3;
constexpr unsigned FirstSessionRule = 4;
constexpr size_t TcpPayload = 54;
constexpr u32 OrderBytes = 20;
constexpr unsigned LimitSegmentBytes = 514;

// stimulus, loaded part by part

struct Stimulus {
  std::string file;
  std::vector<std::vector<std::string>> notes;

  std::vector<std::string> note(const std::string &tag) const {
    for (const auto &words : notes)
      if (!words.empty() && words[0] == tag) return words;
    return {};
  }
};

bool generate(TopBench &bench, const std::string &case_name, Stimulus &stimulus) {
  stimulus.file = run_file(bench.name);
  std::string command = "python3 dv/stim/klt_stim_wide_load.py " + case_name + " --name " + stimulus.file +
                        " --seed " + std::to_string(bench.seed) + " --out dv/tests/cases";
  FILE *pipe = popen(command.c_str(), "r");
  if (!pipe) return bench.check.check(false, "cannot start %s", command.c_str());
  char buffer[512];
  while (std::fgets(buffer, sizeof buffer, pipe)) {
    std::istringstream line(buffer);
    std::vector<std::string> words;
    std::string word;
    while (line >> word) words.push_back(word);
    stimulus.notes.push_back(words);
  }
  return bench.check.check(pclose(pipe) == 0, "stimulus script failed: %s", command.c_str());
}

// pcaps of one part
void load_part(TopBench &bench, const Stimulus &stimulus, const std::string &part, u64 start_cycle) {
  std::string stem = "dv/tests/cases/" + stimulus.file + (part.empty() ? "" : "_" + part);
  unsigned loaded = queue_port_pcaps(bench.h, stem, start_cycle) + queue_group_pcaps(bench.h, stem, start_cycle);
  bench.check.check(loaded > 0, "part '%s' of %s has no pcap", part.c_str(), stimulus.file.c_str());
}

// both feed lines on every port
void feed_on_every_port(kltm::Config &cfg) {
  cfg.rules[0].port_mask = 0xFF;
  cfg.rules[1].port_mask = 0xFF;
  for (auto &port : cfg.port) port.enable = false;
}

// order rules of the 100G port
void session_rules(kltm::Config &cfg, const std::vector<unsigned> &client_ports, bool short_orders = false) {
  for (size_t k = 0; k < client_ports.size(); k++) {
    kltm::Rule rule = cfg.rules[2];
    rule.port_mask = 0x01;
    rule.sport_en = true;
    rule.sport = client_ports[k];
    rule.dport = short_orders ? ShortOrderDport : ExchangePort;
    rule.action.session = (unsigned)(k + 1);
    if (short_orders) rule.action.profile = ShortOrderProfile;
    cfg.rules[FirstSessionRule + k] = rule;
  }
  if (!short_orders) return;

  // six-byte orders
  kltm::Profile profile;
  profile.len = {0, 0, true};
  profile.min_len = 6;
  profile.type = {0, 1, true};
  profile.chan = {1, 1, true};
  profile.seq = {2, 2, true};
  profile.oid = {4, 2, true};
  profile.type_map[0] = {true, TypeOrder, kltm::KindOrder};
  cfg.profiles[ShortOrderProfile] = profile;
}

std::vector<unsigned> note_numbers(const std::vector<std::string> &words, size_t from) {
  std::vector<unsigned> numbers;
  for (size_t i = from; i < words.size(); i++) numbers.push_back((unsigned)std::stoul(words[i]));
  return numbers;
}

// dealer hash

int deal_parser(const std::vector<u8> &bytes) {
  size_t ip = 14;
  while (ip <= 22 && bytes.size() > ip &&
         (wire_field(bytes, ip - 2, 2) == 0x8100 || wire_field(bytes, ip - 2, 2) == 0x88A8))
    ip += 4;
  if (ip > 22 || wire_field(bytes, ip - 2, 2) != 0x0800) return -1;
  unsigned ihl = bytes[ip] & 0xF;
  if ((bytes[ip] >> 4) != 4 || ihl < 5) return -1;
  if ((bytes[ip + 6] & 0x3F) || bytes[ip + 7] || bytes[ip + 9] != 6) return -1;
  size_t tcp = ip + 4 * ihl;
  if (tcp + 4 > 48 || tcp + 4 > bytes.size()) return -1;
  u32 mix = wire_field(bytes, ip + 12, 4) ^ wire_field(bytes, ip + 16, 4) ^ wire_field(bytes, tcp, 4);
  int parser = 0;
  for (unsigned k = 0; k < 2; k++) {
    unsigned parity = 0;
    for (unsigned j = 0; j < 16; j++) parity ^= (mix >> (2 * j + k)) & 1;
    parser |= parity << k;
  }
  return parser;
}

// order ids of a segment
std::vector<u64> segment_orders(const kltm::WireFrame &frame, size_t order_len) {
  std::vector<u64> ids;
  if (frame.bytes.size() < TcpPayload) return ids;
  size_t end = 14 + wire_field(frame.bytes, 16, 2);
  for (size_t at = TcpPayload; at + order_len <= end; at += order_len) {
    u64 id = 0;
    size_t field = order_len == 6 ? 4 : 12, width = order_len == 6 ? 2 : 8;
    for (size_t i = 0; i < width; i++) id = (id << 8) | frame.bytes[at + field + i];
    ids.push_back(id);
  }
  return ids;
}

bool is_syn(const kltm::WireFrame &frame) { return frame.bytes.size() > 47 && (frame.bytes[47] & 0x02); }

// A segment of the 100G port none of whose orders reached a record was dropped by the dealer. One
// whose orders are only partly recorded was cut, which the dealer must never do.
struct DropScan {
  u64 segments = 0, dropped = 0, partial = 0;
  std::map<int, u64> dropped_by_parser, placed_by_parser;
};

DropScan mark_dealer_drops(TopBench &bench, size_t order_len) {
  // Placement depends on the parsers' payload levels, which the model does not predict, so it
  // takes the drops found here.
  bench.model.deal_exact = false;
  std::set<u64> recorded;
  std::vector<HostRecord> host;
  for (const Beat &beat : read_ring(bench.h, KLT_RING_RECORDS)) {
    HostRecord r = decode_record(beat);
    if (r.kind == kltm::KindOrder && r.port == 0) recorded.insert(r.ident);
  }
  DropScan scan;
  for (auto &frame : bench.h.sent) {
    if (!frame.wide || frame.port != 0 || is_syn(frame)) continue;
    std::vector<u64> ids = segment_orders(frame, order_len);
    if (ids.empty()) continue;
    u64 seen = 0;
    for (u64 id : ids) seen += recorded.count(id);
    int parser = deal_parser(frame.bytes);
    scan.segments++;
    if (seen == 0) {
      frame.dealer_drop = true;
      scan.dropped++;
      scan.dropped_by_parser[parser]++;
    } else {
      scan.placed_by_parser[parser]++;
      if (seen < ids.size()) scan.partial++;
    }
  }
  return scan;
}

// measurement latency by port

struct LatencySpread {
  std::map<long long, u64> cycles;
  u64 count = 0;
  long long worst = -1, best = -1;
};

void check_latency(TopBench &bench, const std::map<unsigned, long long> &limit_of_port) {
  Checker &c = bench.check;
  const kltm::Model &m = bench.model;
  const auto &updates = probe_update_cycles();
  std::map<std::pair<int, u64>, const kltm::WireFrame *> frames;
  for (const auto &frame : bench.h.sent) {
    u64 key = frame.wide ? 2 * (frame.cycle - m.cycle0) + (frame.lane >= 2) : 2 * (frame.cycle - m.cycle0) + frame.lane4;
    frames[{frame.port, key}] = &frame;
  }

  std::map<unsigned, LatencySpread> spread;
  u64 unseen = 0, unplaced = 0;
  for (const auto &meas : m.measurements) {
    auto seen = updates.find((u32)meas.msg_idx);
    if (seen == updates.end()) {
      if (++unseen <= 5) c.note("no histogram update for message %llu", (unsigned long long)meas.msg_idx);
      continue;
    }
    const kltm::Event &event = m.events[meas.msg_idx];
    auto found = frames.find({event.port, event.key});
    if (found == frames.end()) {
      unplaced++;
      continue;
    }
    const kltm::WireFrame &frame = *found->second;
    u64 last = frame.wide ? kltm::wide_byte_cycle(frame, event.last_byte)
                          : frame.cycle + ((frame.lane4 ? 4 : 0) + 8 + event.last_byte) / 8;
    long long latency = (long long)seen->second + 2 - (long long)last;
    LatencySpread &s = spread[event.port];
    s.cycles[latency]++;
    s.count++;
  }
  c.check(!m.measurements.empty(), "no measurement to time");
  c.check(unseen == 0, "%llu of %zu measurements without a histogram update", (unsigned long long)unseen,
          m.measurements.size());
  c.check(unplaced == 0, "%llu measurements whose frame was not found", (unsigned long long)unplaced);
  c.check(probe_repeats() == 0, "%llu messages with two histogram updates", (unsigned long long)probe_repeats());
  c.check(updates.size() == m.measurements.size(), "%zu histogram updates, model %zu", updates.size(),
          m.measurements.size());

  for (auto &entry : spread) {
    LatencySpread &s = entry.second;
    s.best = s.cycles.begin()->first;
    s.worst = s.cycles.rbegin()->first;
    auto limit = limit_of_port.find(entry.first);
    bool limited = limit != limit_of_port.end();
    std::printf("measurement latency at port %u in cycles (last byte to alarm decision), %llu measurements:\n",
                entry.first, (unsigned long long)s.count);
    for (const auto &bin : s.cycles) std::printf("  %4lld %8llu\n", bin.first, (unsigned long long)bin.second);
    std::printf("port %u latency: minimum %lld, maximum %lld cycles, limit %lld\n", entry.first, s.best, s.worst,
                limited ? limit->second : -1);
    c.check(limited, "measurements closed on port %u, which has no latency limit here", entry.first);
    if (limited)
      c.check(s.best > 0 && s.worst <= limit->second, "port %u latency from %lld to %lld cycles, limit %lld",
              entry.first, s.best, s.worst, limit->second);
  }
  for (const auto &limit : limit_of_port)
    c.check(spread.count(limit.first), "no measurement closed on port %u", limit.first);
}

// counters that stay at zero
void check_nothing_lost(TopBench &bench, bool dealer_drops_allowed = false) {
  Harness &h = bench.h;
  Checker &c = bench.check;
  u32 late = read_counter(h, KLT_CNT_MERGER_LATE), excluded = read_counter(h, KLT_CNT_MERGER_SKEW_EXCLUDED);
  c.check(late == 0, "late events: %u", late);
  c.check(excluded == 0, "skew exclusions: %u", excluded);
  for (unsigned n = 0; n < 8; n++) {
    u32 drops = read_counter(h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_FIFO_DROP));
    c.check(drops == 0, "parser %u FIFO drops: %u", n, drops);
  }
  for (unsigned g = 0; g < 2; g++) {
    u32 drops = read_counter(h, KLT_CNT_FE(4 * g, KLT_CNT_FE_DEAL_DROP));
    if (!dealer_drops_allowed) c.check(drops == 0, "group %u dealer drops: %u", g, drops);
  }
  for (unsigned s = 0; s < bench.cfg.num_streams; s++) {
    u32 drops = read_counter(h, KLT_CNT_HIST_DROP(s));
    c.check(drops == 0, "histogram drops on stream %u: %u", s, drops);
  }
  for (unsigned k = 0; k < 3; k++) {
    u32 drops = read_counter(h, KLT_CNT_EXPORT_DROP(k));
    c.check(drops == 0, "ring %u drops: %u", k, drops);
  }
}

// bring-up with the group modes
bool bring_up(TopBench &bench) {
  bench.bring_up();
  u32 want = (bench.cfg.group_wide[0] ? 1u : 0u) | (bench.cfg.group_wide[1] ? 2u : 0u);
  u32 status = bench.h.read32(KLT_PORT_GROUP_STATUS);
  return bench.check.check(status == want, "PORT_GROUP_STATUS 0x%x after bring-up, expected 0x%x", status, want);
}

void print_run(TopBench &bench, u64 first_cycle) {
  std::printf("simulated %llu cycles, traffic from cycle %llu, %zu frames sent\n",
              (unsigned long long)bench.h.cycle, (unsigned long long)first_cycle, bench.h.sent.size());
}

// frames per port
std::map<int, u64> frames_by_port(const TopBench &bench) {
  std::map<int, u64> count;
  for (const auto &frame : bench.h.sent) count[frame.port]++;
  return count;
}

u64 records_by_kind(const std::vector<HostRecord> &host, unsigned kind, unsigned outcome, int port = -1) {
  u64 count = 0;
  for (const HostRecord &r : host)
    count += r.kind == kind && r.outcome == outcome && (port < 0 || (int)r.port == port);
  return count;
}

// A 100G port at line rate starts every frame at the first lane boundary that the gap rule allows:
// at least 8 idle bytes (/T/ counted) and 12 on average, with a deficit of at most 7 bytes carried on.
void check_line_rate(TopBench &bench, int port) {
  std::vector<const kltm::WireFrame *> frames;
  for (const auto &frame : bench.h.sent)
    if (frame.wide && frame.port == port) frames.push_back(&frame);
  if (!bench.check.check(frames.size() > 1, "port %d sent %zu frames", port, frames.size())) return;
  auto start = [](const kltm::WireFrame *frame) { return 32 * frame->cycle + 8 * frame->lane; };
  u64 credit = 7, late = 0, shared = 0, idle = 0;
  for (size_t i = 0; i + 1 < frames.size(); i++) {
    u64 end = start(frames[i]) + 8 + frames[i]->bytes.size();
    u64 next = (end + 7) / 8 * 8;
    while (next - end < 8 || next - end + credit < 12) next += 8;
    credit = std::min<u64>(7, credit + (next - end) - 12);
    u64 seen = start(frames[i + 1]);
    if (seen != next && ++late <= 3)
      bench.check.note("port %d frame %zu starts at byte %llu of the wire, the gap rule allows %llu", port, i + 1,
                       (unsigned long long)seen, (unsigned long long)next);
    shared += end / 32 == seen / 32;
    idle += seen - end;
  }
  std::printf("port %d: %zu frames, %.3f idle bytes between frames on average, %llu words with an end and a start\n",
              port, frames.size(), (double)idle / (double)(frames.size() - 1), (unsigned long long)shared);
  bench.check.check(late == 0, "%llu frames of port %d later than the gap rule allows", (unsigned long long)late, port);
  bench.check.check(shared > 0, "no word of port %d holds a frame end and the next start", port);
}

// the generator's whole case after bring-up, drained and compared with the model
bool run_whole(TopBench &bench, const std::string &case_name, Stimulus &stimulus, std::vector<HostRecord> &host,
               const LoadSteps &steps = LoadSteps()) {
  if (!bring_up(bench)) return false;
  if (steps.ready) steps.ready(bench.h);
  if (!generate(bench, case_name, stimulus)) return false;
  load_part(bench, stimulus, "", bench.traffic_start);
  if (steps.traffic) steps.traffic(bench.h);
  bench.drain();
  bench.check_all(host);
  check_nothing_lost(bench);
  check_message_accounting(bench.h, bench.check, bench.model, host);
  return true;
}

// tests

void test_full(TopContext &context, const LoadSteps &steps = LoadSteps()) {
  TopBench bench(context);
  feed_on_every_port(bench.cfg);
  bench.cfg.group_wide = {true, true};
  bench.cfg.port[0].enable = bench.cfg.port[4].enable = true;
  Stimulus stimulus;
  std::vector<HostRecord> host;
  if (!run_whole(bench, "wide_full", stimulus, host, steps)) return;
  auto sent = frames_by_port(bench);
  bench.check.check(sent[0] == 6000 && sent[4] == 6000, "frames sent: %llu on port 0, %llu on port 4",
                    (unsigned long long)sent[0], (unsigned long long)sent[4]);
  u64 stored = records_by_kind(host, kltm::KindUpdate, kltm::OutStored);
  u64 measured = records_by_kind(host, kltm::KindUpdate, kltm::OutMeasured);
  bench.check.check(stored == 6000 && measured == 6000, "%llu stored and %llu measured updates, sent 6,000 pairs",
                    (unsigned long long)stored, (unsigned long long)measured);
  check_line_rate(bench, 0);
  check_line_rate(bench, 4);
  check_latency(bench, {{0, WideLatencyLimit}, {4, WideLatencyLimit}});
  print_run(bench, bench.traffic_start);
  if (steps.done) steps.done(bench.h);
}

void test_mixed(TopContext &context) {
  TopBench bench(context);
  feed_on_every_port(bench.cfg);
  bench.cfg.group_wide = {true, false};
  for (unsigned n : {0u, 4u, 5u, 6u, 7u}) bench.cfg.port[n].enable = true;
  Stimulus stimulus;
  std::vector<HostRecord> host;
  if (!run_whole(bench, "wide_mixed", stimulus, host)) return;
  u64 measured_wide = records_by_kind(host, kltm::KindUpdate, kltm::OutMeasured, 0);
  u64 measured_lane = records_by_kind(host, kltm::KindUpdate, kltm::OutMeasured, 5) +
                      records_by_kind(host, kltm::KindUpdate, kltm::OutMeasured, 7);
  bench.check.check(measured_wide == 3000 && measured_lane == 3000,
                    "%llu pairs measured on the 100G port and %llu on the 25G ports, sent 3,000 each",
                    (unsigned long long)measured_wide, (unsigned long long)measured_lane);
  check_line_rate(bench, 0);
  check_latency(bench, {{0, WideLatencyLimit}, {5, LaneLatencyLimit}, {7, LaneLatencyLimit}});
  print_run(bench, bench.traffic_start);
}

void test_sizes(TopContext &context) {
  TopBench bench(context);
  feed_on_every_port(bench.cfg);
  bench.cfg.group_wide = {true, false};
  bench.cfg.port[0].enable = true;

  // records of stored A copies are left out to keep the ring below one beat per cycle
  bench.cfg.outcome_en &= (kltm::u16) ~(1u << kltm::OutStored);

  // the target is no dealer drop, so the model takes every frame as placed
  bench.model.deal_exact = false;
  Stimulus stimulus;
  std::vector<HostRecord> host;
  if (!run_whole(bench, "wide_sizes", stimulus, host)) return;
  auto messages = stimulus.note("messages");
  u64 sent = messages.size() > 1 ? std::stoull(messages[1]) : 0;
  u32 counted = 0;
  for (unsigned n = 0; n < 4; n++) counted += read_counter(bench.h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_MESSAGES));
  bench.check.check(sent > 0 && counted == sent, "parsers of group 0 counted %u messages, sent %llu", counted,
                    (unsigned long long)sent);
  check_line_rate(bench, 0);
  print_run(bench, bench.traffic_start);
}

// placed segments measured
void check_placed_measured(TopBench &bench, const std::vector<HostRecord> &host, size_t order_len) {
  std::set<u64> measured;
  for (const HostRecord &r : host)
    if (r.kind == kltm::KindOrder && r.port == 0 && r.outcome == kltm::OutMeasured) measured.insert(r.ident);
  u64 orders = 0, missing = 0;
  for (const auto &frame : bench.h.sent) {
    if (!frame.wide || frame.port != 0 || frame.dealer_drop) continue;
    for (u64 id : segment_orders(frame, order_len)) {
      orders++;
      missing += !measured.count(id);
    }
  }
  bench.check.check(orders > 0 && missing == 0, "%llu of %llu orders of placed segments not measured",
                    (unsigned long long)missing, (unsigned long long)orders);
}

void check_drop_scan(TopBench &bench, const DropScan &scan) {
  u32 counted = read_counter(bench.h, KLT_CNT_FE(0, KLT_CNT_FE_DEAL_DROP));
  std::printf("segments %llu, dropped %llu (counter %u), partly recorded %llu\n", (unsigned long long)scan.segments,
              (unsigned long long)scan.dropped, counted, (unsigned long long)scan.partial);
  for (const auto &entry : scan.placed_by_parser)
    std::printf("  parser %d: %llu placed, %llu dropped\n", entry.first, (unsigned long long)entry.second,
                (unsigned long long)(scan.dropped_by_parser.count(entry.first) ? scan.dropped_by_parser.at(entry.first) : 0));
  bench.check.check(scan.partial == 0, "%llu segments partly recorded", (unsigned long long)scan.partial);
  bench.check.check(counted == scan.dropped, "dealer drop counter %u, segments missing %llu", counted,
                    (unsigned long long)scan.dropped);

  // dealt counters against the hash
  for (unsigned n = 0; n < 4; n++) {
    u32 dealt = read_counter(bench.h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_DEALT));
    u64 expected = scan.placed_by_parser.count((int)n) ? scan.placed_by_parser.at((int)n) : 0;
    u64 syns = 0;
    for (const auto &frame : bench.h.sent)
      syns += frame.wide && frame.port == 0 && is_syn(frame) && deal_parser(frame.bytes) == (int)n;
    bench.check.check(dealt == expected + syns, "parser %u dealt %u frames, %llu placed by the hash", n, dealt,
                      (unsigned long long)(expected + syns));
  }
}

// the whole case on the 100G port of group 0, its drops marked before the model runs
DropScan run_dealt(TopBench &bench, const Stimulus &stimulus, size_t order_len, std::vector<HostRecord> &host) {
  load_part(bench, stimulus, "", bench.traffic_start);
  bench.drain();

  DropScan scan = mark_dealer_drops(bench, order_len);
  bench.check_all(host);
  check_nothing_lost(bench, true);
  check_drop_scan(bench, scan);
  check_placed_measured(bench, host, order_len);
  check_message_accounting(bench.h, bench.check, bench.model, host);
  return scan;
}

// four order sessions of the generator on the 100G port of group 0
bool sessions_up(TopBench &bench, const std::string &case_name, Stimulus &stimulus) {
  feed_on_every_port(bench.cfg);
  bench.cfg.group_wide = {true, false};
  bench.cfg.port[0].enable = bench.cfg.port[4].enable = true;
  if (!generate(bench, case_name, stimulus)) return false;
  std::vector<unsigned> ports = note_numbers(stimulus.note("sessions"), 1);
  if (!bench.check.check(ports.size() == 4, "generator named %zu sessions", ports.size())) return false;
  session_rules(bench.cfg, ports);
  return bring_up(bench);
}

void test_overflow(TopContext &context) {
  TopBench bench(context);
  Stimulus stimulus;
  if (!sessions_up(bench, "wide_overflow", stimulus)) return;
  std::vector<HostRecord> host;
  DropScan scan = run_dealt(bench, stimulus, OrderBytes, host);

  // drops only on the overloaded parser
  bench.check.check(scan.dropped > 0, "no segment dropped above the parser's rate");
  bench.check.check(scan.dropped_by_parser.size() == 1 && scan.dropped_by_parser.count(1),
                    "drops outside the overloaded parser");
  bench.check.check(scan.placed_by_parser.count(2) && !scan.dropped_by_parser.count(2),
                    "the light session lost segments");
  print_run(bench, bench.traffic_start);
}

void test_sessions(TopContext &context) {
  TopBench bench(context);
  Stimulus stimulus;
  if (!sessions_up(bench, "wide_sessions", stimulus)) return;
  std::vector<HostRecord> host;
  run_dealt(bench, stimulus, OrderBytes, host);

  // spread sessions lose nothing
  std::set<int> parsers;
  std::map<unsigned, int> parser_of;
  for (const auto &frame : bench.h.sent) {
    if (!frame.wide || !is_syn(frame)) continue;
    int parser = deal_parser(frame.bytes);
    parsers.insert(parser);
    parser_of[wire_field(frame.bytes, 34, 2)] = parser;
  }
  bench.check.check(parsers.size() == 4, "the four sessions hash to %zu parsers", parsers.size());
  u64 alone_start = bench.traffic_start + (80000 * 100 + 255) / 256;
  u64 early_drops = 0, late_drops = 0;
  for (const auto &frame : bench.h.sent) {
    if (!frame.dealer_drop) continue;
    (frame.cycle < alone_start ? early_drops : late_drops)++;
  }
  bench.check.check(early_drops == 0, "%llu segments dropped while every parser stayed within its rate",
                    (unsigned long long)early_drops);
  bench.check.check(late_drops > 0, "no segment dropped of the session above one port's rate");
  std::printf("drops: %llu while spread, %llu of the session alone\n", (unsigned long long)early_drops,
              (unsigned long long)late_drops);
  print_run(bench, bench.traffic_start);
}

// mode changes

// the earliest cycle in which a parser can have the verdict of a frame: three cycles after its
// last word at 25G, and at 100G after the dealer's ten cycles to an idle parser and one cycle per word
u64 held_until(const kltm::WireFrame &frame) {
  size_t words = (frame.bytes.size() + 7) / 8;
  if (frame.wide) return frame.cycle + (frame.lane == 3) + 5 + 10 + words;
  return frame.cycle + 8 + (frame.bytes.size() - 1) / 8 + 3;
}

// mode request with a frame in the group
u64 request_mode(TopBench &bench, bool wide, u64 &held) {
  Harness &h = bench.h;
  bool started = h.run_until([&] { return h.ports[0].queue.empty() && h.wide_ports[0].queue.empty(); }, 200000);
  bench.check.check(started, "group 0 traffic did not start");
  const kltm::WireFrame *last = nullptr;
  for (const auto &frame : h.sent)
    if (frame.port == 0) last = &frame;
  if (!bench.check.check(last != nullptr, "no frame on port 0")) return h.cycle;
  held = held_until(*last);

  // the front end takes enable two (100G) or four (25G) cycles after /S/, from the cycle before
  h.run_until([&] { return h.cycle >= last->cycle + (last->wide ? 1 : 3); }, 100);
  h.write32(KLT_PORT_CTRL(0), 0);
  h.write32(KLT_PORT_GROUP_MODE, wide ? KLT_PORT_GROUP_BIT(0) : 0);
  u64 effect = h.write_log.back().cycle + 1;
  std::printf("mode %s requested in cycle %llu, last frame's verdict at its parser in cycle %llu or later\n",
              wide ? "100G" : "25G", (unsigned long long)effect, (unsigned long long)held);
  bench.check.check(effect < held, "mode request in cycle %llu, not before the last frame's verdict (%llu)",
                    (unsigned long long)effect, (unsigned long long)held);
  return effect;
}

// order cut across the change
bool cut_inside_order(const TopBench &bench) {
  u32 isn = 0;
  const kltm::WireFrame *last = nullptr;
  for (const auto &frame : bench.h.sent) {
    if (frame.port != 0) continue;
    if (is_syn(frame)) isn = wire_field(frame.bytes, 38, 4);
    last = &frame;
  }
  if (!last) return false;
  u32 end = wire_field(last->bytes, 38, 4) + (wire_field(last->bytes, 16, 2) - 40) - (isn + 1);
  return end % OrderBytes != 0;
}

// The first pass finds the cycle X that first shows each new mode, which the mode probe reports
// only at its end. The second pass repeats the run from reset, cycle for cycle, and hands the
// ENABLE write's W beat over in X - 1, so that the write takes effect in X.
struct ModePlan {
  bool replay = false;
  u64 change[2] = {0, 0};  // X less the reset release, for each change
};

bool enable_on_change(TopBench &bench, ModePlan &plan, unsigned index, bool wide, u64 &changed) {
  Harness &h = bench.h;
  u64 target = h.release_cycle + plan.change[index] - 1;
  std::function<bool()> ready = [wide] { return probe_group_wide(0) == wide; };
  if (plan.replay) ready = [&h, target] { return h.cycle >= target; };
  h.post_write_when(KLT_PORT_CTRL(0), KLT_PORT_CTRL_ENABLE, ready);
  if (!bench.check.check(h.run_until([&] { return h.access_done(); }, 20000), "group 0 did not change to %s",
                         wide ? "100G" : "25G"))
    return false;
  if (!h.run_until([&] { return probe_group_wide(0) == wide; }, 20000)) return false;
  changed = probe_mode_cycle(0);
  u64 handshake = h.write_log.back().cycle;
  if (!plan.replay) {
    plan.change[index] = changed - h.release_cycle;
    return true;
  }
  std::printf("mode %s in effect from cycle %llu, port 0 enabled by a write handshaken in cycle %llu\n",
              wide ? "100G" : "25G", (unsigned long long)changed, (unsigned long long)handshake);
  bench.check.check(changed == target + 1, "the repeated run changed mode in cycle %llu, the first in %llu",
                    (unsigned long long)changed, (unsigned long long)(target + 1));
  bench.check.check(handshake == target && h.write_log.back().addr == KLT_PORT_CTRL(0),
                    "enable write handshaken in cycle %llu, not in %llu", (unsigned long long)handshake,
                    (unsigned long long)target);
  bench.model.mode_changes.push_back({changed, 0, wide});
  u32 status = h.read32(KLT_PORT_GROUP_STATUS);
  return bench.check.check(status == (wide ? 1u : 0u), "PORT_GROUP_STATUS 0x%x after the change", status);
}

// ignored mode write
void ignored_mode_write(TopBench &bench, bool in_effect, const char *what) {
  Harness &h = bench.h;
  u32 mode = in_effect ? KLT_PORT_GROUP_BIT(0) : 0;
  h.write32(KLT_PORT_GROUP_MODE, mode ^ KLT_PORT_GROUP_BIT(0));
  bench.check.check(h.last_resp == 0, "mode write with %s answered %u", what, h.last_resp);
  u32 read_back = h.read32(KLT_PORT_GROUP_MODE);
  bench.check.check(read_back == mode, "PORT_GROUP_MODE 0x%x after a write with %s", read_back, what);
  u64 until = h.cycle + 300;
  bool kept = true;
  while (h.cycle < until) {
    kept = kept && probe_group_wide(0) == in_effect;
    h.tick();
  }
  bench.check.check(kept && h.read32(KLT_PORT_GROUP_STATUS) == mode, "mode changed after a write with %s", what);
}

// the traffic of a part starts this long after the change, in both passes
constexpr u64 PartDelay = 12;

bool mode_run(TopBench &bench, const Stimulus &stimulus, ModePlan &plan) {
  Harness &h = bench.h;
  h.sent.clear();
  h.memory.writes.clear();
  h.memory.lines.clear();
  bench.model.mode_changes.clear();
  if (!bring_up(bench)) return false;

  // 25G to 100G
  load_part(bench, stimulus, "a", bench.traffic_start);
  u64 held = 0, wide_from = 0, lanes_from = 0;
  u64 requested = request_mode(bench, true, held);
  bench.check.check(cut_inside_order(bench), "no order cut across the change to 100G");
  if (!enable_on_change(bench, plan, 0, true, wide_from)) return false;
  h.wide_lanes[0] = true;
  bench.check.check(wide_from > held, "100G mode from cycle %llu, before the last 25G frame's verdict",
                    (unsigned long long)wide_from);
  if (plan.replay)
    std::printf("25G to 100G took %llu cycles from the request\n", (unsigned long long)(wide_from - requested));
  load_part(bench, stimulus, "b", wide_from + PartDelay);
  ignored_mode_write(bench, true, "port 0 enabled at 100G");

  // and back
  requested = request_mode(bench, false, held);
  bench.check.check(cut_inside_order(bench), "no order cut across the change to 25G");
  if (!enable_on_change(bench, plan, 1, false, lanes_from)) return false;
  h.wide_lanes[0] = false;
  bench.check.check(lanes_from > held, "25G mode from cycle %llu, before the last 100G frame's verdict",
                    (unsigned long long)lanes_from);
  if (plan.replay)
    std::printf("100G to 25G took %llu cycles from the request\n", (unsigned long long)(lanes_from - requested));
  load_part(bench, stimulus, "c", lanes_from + PartDelay);
  ignored_mode_write(bench, false, "port 0 enabled at 25G");
  h.run_until([&] { return h.ports[0].idle(); }, 200000);

  // only port 3 enabled
  h.write32(KLT_PORT_CTRL(0), 0);
  h.write32(KLT_PORT_CTRL(3), KLT_PORT_CTRL_ENABLE);
  ignored_mode_write(bench, false, "port 3 enabled");
  h.write32(KLT_PORT_CTRL(3), 0);
  h.write32(KLT_PORT_CTRL(0), KLT_PORT_CTRL_ENABLE);
  load_part(bench, stimulus, "d", h.cycle + 1);
  bench.drain();
  return true;
}

void test_mode(TopContext &context) {
  TopBench bench(context);
  Harness &h = bench.h;
  feed_on_every_port(bench.cfg);
  bench.cfg.port[0].enable = bench.cfg.port[4].enable = true;
  Stimulus stimulus;
  if (!generate(bench, "wide_mode", stimulus)) return;
  auto session = stimulus.note("session");
  auto orders = stimulus.note("orders");
  if (!bench.check.check(session.size() == 4 && orders.size() == 2, "generator notes missing")) return;
  session_rules(bench.cfg, {(unsigned)std::stoul(session[1])});
  std::printf("session on parser 0 at 25G and parser %s at 100G\n", session[3].c_str());

  ModePlan plan;
  if (!mode_run(bench, stimulus, plan)) return;
  plan.replay = true;
  if (!mode_run(bench, stimulus, plan)) return;

  std::vector<HostRecord> host;
  bench.check_all(host);
  check_nothing_lost(bench);
  check_message_accounting(h, bench.check, bench.model, host);
  for (unsigned n = 0; n < 4; n++) {
    for (unsigned item : {KLT_CNT_PARSER_TCP_GAP, KLT_CNT_PARSER_TCP_CARRY_DROP, KLT_CNT_PARSER_TCP_RESYNC_FAIL,
                          KLT_CNT_PARSER_FRAMING_ERR}) {
      u32 value = read_counter(h, KLT_CNT_PARSER(n, item));
      bench.check.check(value == 0, "%s = %u", counter_name(KLT_CNT_PARSER(n, item)).c_str(), value);
    }
  }
  u64 sent = std::stoull(orders[1]);
  u64 measured = records_by_kind(host, kltm::KindOrder, kltm::OutMeasured, 0);
  bench.check.check(measured == sent, "%llu orders measured, %llu sent", (unsigned long long)measured,
                    (unsigned long long)sent);
  print_run(bench, bench.traffic_start);
}

// one order session of the generator on the 100G port of group 0
bool one_session(TopBench &bench, const std::string &case_name, Stimulus &stimulus, bool short_orders = false) {
  feed_on_every_port(bench.cfg);
  bench.cfg.group_wide = {true, false};
  bench.cfg.port[0].enable = bench.cfg.port[4].enable = true;
  if (!generate(bench, case_name, stimulus)) return false;
  auto session = stimulus.note("session");
  if (!bench.check.check(session.size() == 4, "generator notes missing")) return false;
  session_rules(bench.cfg, {(unsigned)std::stoul(session[1])}, short_orders);
  return true;
}

// reset in mid-traffic

u64 locate_cycle0(TopBench &bench) {
  TimeSample sample = read_time(bench.h);
  return sample.read_cycle + 1 - sample.tap / 2;
}

void test_reset(TopContext &context) {
  TopBench bench(context);
  Harness &h = bench.h;
  Stimulus stimulus;
  if (!one_session(bench, "wide_reset", stimulus)) return;
  if (!bring_up(bench)) return;
  load_part(bench, stimulus, "a", bench.traffic_start);
  h.run(3000);
  bool busy = h.run_until([&] { return h.memory.outstanding() > 0 && !h.wide_ports[0].idle(); }, 20000);
  bench.check.check(busy, "no burst in flight and no 100G frame on the wire to reset into");

  // reset, then a first-cycle mode write
  h.sent.clear();
  for (auto &port : h.ports) port.queue.clear();
  for (auto &port : h.wide_ports) port.queue.clear();
  u64 reset_at = h.cycle;
  h.reset(5, true);
  h.memory.writes.clear();
  h.memory.lines.clear();
  h.wide_lanes[0] = false;
  bench.check.check(!probe_group_wide(0) && !probe_group_wide(1), "a group left reset in 100G mode");
  probe_clear();
  h.post_write(KLT_PORT_GROUP_MODE, KLT_PORT_GROUP_BIT(0));
  bench.check.check(h.run_until([&] { return h.access_done(); }, 100), "first-cycle write after reset");
  u64 handshake = h.write_log.back().cycle;
  std::printf("reset in cycle %llu, released in cycle %llu\n", (unsigned long long)reset_at,
              (unsigned long long)h.release_cycle);
  bench.check.check(h.read32(KLT_PORT_GROUP_MODE) == 1, "mode write of the first cycle lost");
  bench.check.check(h.read32(KLT_PORT_GROUP_STATUS) == 1, "group 0 not at 100G after the first-cycle write");
  bench.check.check(probe_group_wide(0) && !probe_group_wide(1), "mode probe disagrees with the status");
  for (unsigned index : {KLT_CNT_FE(0, KLT_CNT_FE_FRAME), KLT_CNT_FE(0, KLT_CNT_FE_DEAL_DROP),
                         KLT_CNT_PARSER(0, KLT_CNT_PARSER_DEALT), KLT_CNT_PARSER(1, KLT_CNT_PARSER_DEALT),
                         KLT_CNT_PARSER(2, KLT_CNT_PARSER_DEALT), KLT_CNT_PARSER(3, KLT_CNT_PARSER_DEALT)})
    bench.check.check(read_counter(h, index) == 0, "%s kept across reset", counter_name(index).c_str());

  // traffic again at 100G
  h.wide_lanes[0] = true;
  h.write_log.clear();
  wait_init_done(h);
  bench.model.cycle0 = locate_cycle0(bench);
  bench.check.check(bench.model.cycle0 >= h.release_cycle && bench.model.cycle0 <= h.release_cycle + 4,
                    "tap time starts %lld cycles after the release",
                    (long long)bench.model.cycle0 - (long long)h.release_cycle);

  // the block leaves reset through its synchronizer, whose first cycle is the time base's cycle 0
  std::printf("mode write presented from cycle %llu, handshaken in cycle %llu, time base cycle 0 is cycle %llu\n",
              (unsigned long long)h.release_cycle, (unsigned long long)handshake,
              (unsigned long long)bench.model.cycle0);
  bench.check.check(handshake <= bench.model.cycle0, "first-cycle write handshaken in cycle %llu, after cycle 0 (%llu)",
                    (unsigned long long)handshake, (unsigned long long)bench.model.cycle0);
  write_config(h, bench.cfg);
  setup_rings(h);
  enable_ports(h, bench.cfg);
  h.run(20);
  bench.traffic_start = h.cycle + 50;
  load_part(bench, stimulus, "b", bench.traffic_start);
  bench.drain();
  std::vector<HostRecord> host;
  bench.check_all(host);
  check_nothing_lost(bench);
  check_message_accounting(h, bench.check, bench.model, host);
  print_run(bench, bench.traffic_start);
}

// parser at its limit

void test_limit(TopContext &context) {
  TopBench bench(context);
  Harness &h = bench.h;
  Stimulus stimulus;
  if (!one_session(bench, "wide_limit", stimulus, true)) return;
  bench.cfg.port[0].max_len = LimitSegmentBytes;
  if (!bring_up(bench)) return;
  std::vector<HostRecord> host;
  run_dealt(bench, stimulus, 6, host);

  // drops only in the burst
  u64 burst_start = bench.traffic_start + (40000 * 100 + 255) / 256;
  u64 early = 0, late = 0;
  for (const auto &frame : h.sent)
    if (frame.dealer_drop) (frame.cycle < burst_start ? early : late)++;
  bench.check.check(early == 0, "%llu of the first 32 segments dropped", (unsigned long long)early);
  bench.check.check(late > 0, "no segment of the burst dropped");

  // longest wait
  std::map<u64, u64> start_of_order;
  for (const auto &frame : h.sent)
    if (frame.wide && !frame.dealer_drop)
      for (u64 id : segment_orders(frame, 6)) start_of_order[id] = frame.cycle;
  long long longest[2] = {0, 0};
  for (const auto &meas : bench.model.measurements) {
    auto update = probe_update_cycles().find((u32)meas.msg_idx);
    auto start = start_of_order.find(bench.model.events[meas.msg_idx].order_id);
    if (update == probe_update_cycles().end() || start == start_of_order.end()) continue;
    long long wait = (long long)update->second - (long long)start->second;
    int phase = start->second >= burst_start;
    longest[phase] = std::max(longest[phase], wait);
  }
  std::printf("longest /S/ to histogram update: %lld cycles before the burst, %lld in it\n", longest[0],
              longest[1]);
  print_run(bench, bench.traffic_start);
}

}  // namespace

static RegisterTest wide_full_test("wide_load_full", [](TopContext &context) { test_full(context); });
static RegisterTest wide_mixed_test("wide_load_mixed", test_mixed);
static RegisterTest wide_sizes_test("wide_load_sizes", test_sizes);
static RegisterTest wide_overflow_test("wide_load_overflow", test_overflow);
static RegisterTest wide_sessions_test("wide_load_sessions", test_sessions);
static RegisterTest wide_mode_test("wide_load_mode", test_mode);
static RegisterTest wide_reset_test("wide_load_reset", test_reset);
static RegisterTest wide_limit_test("wide_load_limit", test_limit);

void tb::run_wide_full_load(TopContext &context, const LoadSteps &steps) { test_full(context, steps); }
