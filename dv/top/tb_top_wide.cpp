#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "klt_host.h"
#include "klt_model.h"
#include "klt_regs.h"

namespace tb {
namespace {

using kltm::i128;

constexpr unsigned FeedDportA = 6000;
constexpr unsigned FeedDportB = 6001;
constexpr unsigned CompactDport = 6002;
constexpr unsigned CompactProfile = 2;

void clear_rules(kltm::Config &cfg) {
  for (auto &rule : cfg.rules) rule = kltm::Rule();
}

void compact_config(kltm::Config &cfg, u8 mask_a, u8 mask_b) {
  kltm::Profile compact = cfg.profiles[0];
  compact.first_offset = 2;
  compact.seq = {4, 2, true};
  compact.min_len = 6;
  cfg.profiles[CompactProfile] = compact;
  cfg.rules[0] = lab_feed_rule(mask_a, CompactDport, false);
  cfg.rules[1] = lab_feed_rule(mask_b, CompactDport, true);
  cfg.rules[0].action.profile = cfg.rules[1].action.profile = CompactProfile;
}

u64 port_records(const std::vector<HostRecord> &host, unsigned port, int rule = -1) {
  u64 count = 0;
  for (const HostRecord &record : host) count += record.port == port && (rule < 0 || record.rule == (unsigned)rule);
  return count;
}

std::vector<const kltm::WireFrame *> wide_frames(Harness &h, unsigned group) {
  std::vector<const kltm::WireFrame *> list;
  for (const auto &frame : h.sent)
    if (frame.wide && frame.port == (int)(4 * group)) list.push_back(&frame);
  return list;
}

// every frame of the 100G port on the wire, with /S/ in every lane
void check_lanes(TopBench &bench, unsigned group) {
  std::array<u64, 4> starts{};
  for (const auto *frame : wide_frames(bench.h, group)) starts[frame->lane]++;
  for (unsigned lane = 0; lane < 4; lane++)
    bench.check.check(starts[lane] > 0, "no frame of group %u started in lane %u", group, lane);
}

// one case from bring-up to the model's comparisons
bool run_case(TopBench &bench, const std::string &case_name, std::vector<HostRecord> &host,
              const std::function<void()> &during = {}) {
  if (!bench.bring_up()) return false;
  load_wide_case(bench.h, case_name, bench.name, bench.seed, bench.traffic_start);
  if (during) during();
  bench.drain();
  bench.check_all(host);
  return true;
}

// a 100G feed dealt over the four parsers meets the rule of port 0 only (HG-1)
void test_udp_feed(TopContext &context) {
  TopBench bench(context);
  Harness &h = bench.h;
  clear_rules(bench.cfg);
  bench.cfg.rules[0] = lab_feed_rule(0x02, FeedDportA, true);
  bench.cfg.rules[1] = lab_feed_rule(0x01, FeedDportA, false);
  bench.cfg.rules[2] = lab_feed_rule(0x10, FeedDportB, true);
  bench.cfg.group_wide[0] = true;
  std::vector<HostRecord> host;
  if (!run_case(bench, "wide_udp_feed", host)) return;
  bench.check.check(port_records(host, 0, 0) == 0, "%llu records of port 0 hit the leftover rule of port 1",
                    (unsigned long long)port_records(host, 0, 0));
  bench.check.check(port_records(host, 0) > 0 && port_records(host, 0, 1) == port_records(host, 0),
                    "port 0: %llu records, %llu of rule 1", (unsigned long long)port_records(host, 0),
                    (unsigned long long)port_records(host, 0, 1));
  for (unsigned parser = 0; parser < 4; parser++) {
    u32 dealt = read_counter(h, dealt_counter(parser));
    std::printf("frames dealt to parser %u: %u\n", parser, dealt);
    bench.check.check(dealt > 0, "no frame of the line-rate burst dealt to parser %u", parser);
  }
}

// six-byte messages in every byte position of 100G frames started in each lane (HG-3)
void test_compact(TopContext &context) {
  TopBench bench(context);
  clear_rules(bench.cfg);
  compact_config(bench.cfg, 0x01, 0x10);
  bench.cfg.port[0].corr_ps = 1234;
  bench.cfg.group_wide[0] = true;
  std::vector<HostRecord> host;
  if (!run_case(bench, "wide_compact", host)) return;
  check_lanes(bench, 0);
  u64 messages = 0;
  for (const auto *frame : wide_frames(bench.h, 0)) messages += (frame->bytes[46] << 8) | frame->bytes[47];
  bench.check.check(port_records(host, 0) == messages, "port 0: %llu records, %llu messages sent",
                    (unsigned long long)port_records(host, 0), (unsigned long long)messages);
}

// keys K(S) + (b >= 2) against a 25G frame on port 4 one cycle before, in and after the same cycle (HG-6)
void test_keys(TopContext &context) {
  TopBench bench(context);
  Harness &h = bench.h;
  clear_rules(bench.cfg);
  bench.cfg.rules[0] = lab_feed_rule(0x01, FeedDportA, false);
  bench.cfg.rules[1] = lab_feed_rule(0x10, FeedDportB, true);
  bench.cfg.group_wide[0] = true;
  std::vector<HostRecord> host;
  if (!run_case(bench, "wide_keys", host)) return;
  check_lanes(bench, 0);

  // keys worked out from the wire alone; equal keys leave the merger by port
  std::map<u64, std::pair<u64, u64>> keys;  // sequence number to the keys of ports 0 and 4
  for (const auto &frame : h.sent) {
    u64 start = 2 * (frame.cycle - bench.model.cycle0);
    u64 key = frame.wide ? start + (frame.lane >= 2) : start + frame.lane4;
    u64 seq = wire_field(frame.bytes, 46, 8);
    (frame.wide ? keys[seq].first : keys[seq].second) = key;
  }
  std::map<u64, std::pair<long, long>> position;
  for (size_t i = 0; i < host.size(); i++)
    (host[i].port == 0 ? position[host[i].ident].first : position[host[i].ident].second) = (long)i;
  unsigned pairs = 0;
  for (const auto &item : keys) {
    auto found = position.find(item.first);
    if (!bench.check.check(found != position.end(), "no records of update %llu", (unsigned long long)item.first))
      continue;
    bool wide_first = item.second.first <= item.second.second;
    bool seen_first = found->second.first < found->second.second;
    bench.check.check(wide_first == seen_first, "update %llu: key %llu on port 0 and %llu on port 4, port %u released first",
                      (unsigned long long)item.first, (unsigned long long)item.second.first,
                      (unsigned long long)item.second.second, seen_first ? 0u : 4u);
    pairs++;
  }
  bench.check.check(pairs == 12, "%u pairs of frames, expected 12", pairs);
}

// every error of the 100G front end in each lane, two verdicts in one word, link faults (HG-7)
void test_errors(TopContext &context) {
  TopBench bench(context);
  Harness &h = bench.h;
  clear_rules(bench.cfg);
  bench.cfg.rules[0] = lab_feed_rule(0x01, FeedDportA, false);
  bench.cfg.group_wide[0] = true;
  std::vector<HostRecord> host;
  if (!run_case(bench, "wide_errors", host, [&] { h.wide_ports[0].fault_words = 3; })) return;
  check_lanes(bench, 0);

  // tallies from the wire, apart from the model
  u64 frames = 0, truncated = 0, empty = 0, two_in_word = 0;
  const kltm::WireFrame *previous = nullptr;
  for (const auto *frame : wide_frames(h, 0)) {
    frames += !frame->bytes.empty();
    empty += frame->bytes.empty();
    truncated += frame->truncated;
    if (previous && !previous->bytes.empty() && !frame->bytes.empty() &&
        kltm::wide_byte_cycle(*previous, previous->bytes.size() - 1) ==
            kltm::wide_byte_cycle(*frame, frame->bytes.size() - 1))
      two_in_word++;
    previous = frame;
  }
  u32 seen_frames = read_counter(h, KLT_CNT_FE(0, KLT_CNT_FE_FRAME));
  u32 seen_truncated = read_counter(h, KLT_CNT_FE(0, KLT_CNT_FE_TRUNCATED));
  u32 faults = read_counter(h, KLT_CNT_FE(0, KLT_CNT_FE_LINK_FAULT));
  std::printf("frames %llu (%llu empty), truncated %llu, words with two frame ends %llu\n", (unsigned long long)frames,
              (unsigned long long)empty, (unsigned long long)truncated, (unsigned long long)two_in_word);
  bench.check.check(seen_frames == frames, "port 0 counted %u frames, %llu sent with a byte", seen_frames,
                    (unsigned long long)frames);
  bench.check.check(seen_truncated == truncated, "port 0 counted %u truncations, %llu sent", seen_truncated,
                    (unsigned long long)truncated);
  bench.check.check(two_in_word == 12, "%llu words with two frame ends, expected 12", (unsigned long long)two_in_word);
  bench.check.check(faults == 3, "port 0 counted %u link faults, 3 sent", faults);
  for (unsigned port = 1; port < 4; port++)
    bench.check.check(read_counter(h, KLT_CNT_FE(port, KLT_CNT_FE_FRAME)) == 0, "port %u counted frames in 100G mode",
                      port);
}

// order sessions on the 100G port with acks on port 4, and on port 5 with acks on the 100G port
void test_tcp(TopContext &context) {
  TopBench bench(context);
  Harness &h = bench.h;
  kltm::Config &cfg = bench.cfg;
  clear_rules(cfg);
  cfg.rules[0] = lab_feed_rule(0x40, FeedDportA, false);
  cfg.rules[1] = lab_feed_rule(0x80, FeedDportB, true);
  for (unsigned session = 0; session < 6; session++) {
    unsigned out_port = session < 4 ? 0 : 5, in_port = session < 4 ? 4 : 0;
    cfg.rules[2 + 2 * session] = lab_session_rule(out_port, session, false, cfg);
    cfg.rules[3 + 2 * session] = lab_session_rule(in_port, session, true, cfg);
  }
  cfg.group_wide[0] = true;
  std::vector<HostRecord> host;
  if (!run_case(bench, "wide_tcp", host)) return;
  unsigned parsers = 0;
  for (unsigned parser = 0; parser < 4; parser++) parsers += read_counter(h, dealt_counter(parser)) > 0;
  bench.check.check(parsers >= 2, "the sessions of the 100G port were dealt to %u parsers", parsers);
  u64 measured = 0;
  for (const HostRecord &r : host) measured += r.outcome == kltm::OutMeasured && r.port == 0;
  bench.check.check(measured > 0, "no measurement closed on the 100G port");

  // retransmissions and gaps met on the 100G parsers and on port 5
  std::array<u64, 2> retrans{}, gaps{};
  for (unsigned parser : {0u, 1u, 2u, 3u, 5u}) {
    retrans[parser == 5] += read_counter(h, KLT_CNT_PARSER(parser, KLT_CNT_PARSER_TCP_RETRANS));
    gaps[parser == 5] += read_counter(h, KLT_CNT_PARSER(parser, KLT_CNT_PARSER_TCP_GAP));
  }
  bench.check.check(retrans[0] > 0 && gaps[0] > 0 && retrans[1] > 0 && gaps[1] > 0,
                    "tcp retransmissions %llu and gaps %llu on the 100G port, %llu and %llu on port 5",
                    (unsigned long long)retrans[0], (unsigned long long)gaps[0], (unsigned long long)retrans[1],
                    (unsigned long long)gaps[1]);
}

// sessions whose VLAN tags and IPv4 options put the TCP ports anywhere the dealer reads them
void test_tcp_headers(TopContext &context) {
  TopBench bench(context);
  kltm::Config &cfg = bench.cfg;
  clear_rules(cfg);
  cfg.rules[0] = lab_feed_rule(0x40, FeedDportA, false);
  cfg.rules[1] = lab_feed_rule(0x80, FeedDportB, true);
  for (unsigned session = 0; session < 5; session++) {
    cfg.rules[2 + 2 * session] = lab_session_rule(0, session, false, cfg);
    cfg.rules[3 + 2 * session] = lab_session_rule(4, session, true, cfg);
  }
  cfg.group_wide[0] = true;
  std::vector<HostRecord> host;
  if (!run_case(bench, "wide_tcp_headers", host)) return;
  std::array<u64, 5> orders{};
  for (const HostRecord &r : host)
    if (r.kind == kltm::KindOrder && r.port == 0 && r.session < 5) orders[r.session]++;
  for (unsigned session = 0; session < 5; session++)
    bench.check.check(orders[session] > 0, "no order record of session %u", session);
}

// back-to-back segments with the TCP ports past the first 48 bytes keep their session on one parser (HG-12)
void test_tcp_options(TopContext &context) {
  TopBench bench(context);
  kltm::Config &cfg = bench.cfg;
  clear_rules(cfg);
  for (unsigned session = 0; session < 2; session++) {
    cfg.rules[2 * session] = lab_session_rule(0, session, false, cfg);
    cfg.rules[1 + 2 * session] = lab_session_rule(4, session, true, cfg);
  }
  cfg.group_wide[0] = true;
  std::vector<HostRecord> host;
  if (!run_case(bench, "wide_tcp_options", host)) return;
  std::array<u64, 2> orders{}, acks{};
  for (const HostRecord &r : host) {
    if (r.session > 1) continue;
    orders[r.session] += r.kind == kltm::KindOrder;
    acks[r.session] += r.kind == kltm::KindAck && r.outcome == kltm::OutMeasured;
  }
  for (unsigned session = 0; session < 2; session++)
    bench.check.check(orders[session] == 30 && acks[session] == 30, "session %u: %llu orders and %llu measured acks of 30",
                      session, (unsigned long long)orders[session], (unsigned long long)acks[session]);
}

// A on the 100G port with B on port 4, and A on port 5 with B on the 100G port
void test_ab(TopContext &context) {
  TopBench bench(context);
  clear_rules(bench.cfg);
  bench.cfg.rules[0] = lab_feed_rule(0x21, FeedDportA, false);
  bench.cfg.rules[1] = lab_feed_rule(0x11, FeedDportB, true);
  bench.cfg.group_wide[0] = true;
  std::vector<HostRecord> host;
  if (!run_case(bench, "wide_ab", host)) return;
  std::array<u64, 2> measured{};
  for (const HostRecord &r : host)
    if (r.outcome == kltm::OutMeasured || r.outcome == kltm::OutNegative) measured[r.channel & 1]++;
  bench.check.check(measured[0] > 0 && measured[1] > 0, "A/B measurements: %llu on channel 0, %llu on channel 1",
                    (unsigned long long)measured[0], (unsigned long long)measured[1]);
}

// time-base steps inside 100G frames, forward in frame 1 and back in frame 3
void test_step(TopContext &context) {
  TopBench bench(context);
  Harness &h = bench.h;
  clear_rules(bench.cfg);
  compact_config(bench.cfg, 0x01, 0x10);
  bench.cfg.group_wide[0] = true;

  // each step aims at the 20th cycle of a frame, well inside its 48 cycles
  const i128 cycle_time = (i128)((bench.cfg.incr + (1u << 15)) >> 16);
  const std::pair<u64, i128> steps[2] = {{2000 + 1500 * 1 + 20, (i128)300 << 16}, {2000 + 1500 * 3 + 20, -((i128)200 << 16)}};
  auto arm_steps = [&] {
    for (const auto &step : steps) {
      TimeSample now = read_time(h);
      u64 target = bench.traffic_start + step.first;
      bench.check.check(now.read_cycle + 100 < target, "no time left to arm the step");
      arm_step(h, now.time + (i128)(target - now.read_cycle - 1) * cycle_time, step.second);
      h.run_until([&] { return h.cycle > target + 100; }, 20000);
    }
  };
  std::vector<HostRecord> host;
  if (!run_case(bench, "wide_step", host, arm_steps)) return;
  std::array<u64, 3> by_step{};
  for (const HostRecord &r : host)
    if (r.port == 0) by_step[std::min(r.step_cnt, 2u)]++;
  bench.check.check(by_step[0] > 0 && by_step[1] > 0 && by_step[2] > 0,
                    "port 0 records by step count: %llu %llu %llu", (unsigned long long)by_step[0],
                    (unsigned long long)by_step[1], (unsigned long long)by_step[2]);

  // the frames that hold a step show it between two of their own messages
  for (unsigned index : {1u, 3u}) {
    u64 first = 1 + 245 * index, last = 245 * (index + 1);
    const HostRecord *previous = nullptr;
    long long jump = 0;
    for (const HostRecord &r : host) {
      if (r.port != 0 || r.ident < first || r.ident > last) continue;
      if (previous) {
        long long difference = (long long)(r.ts - previous->ts);
        if (std::llabs(difference) > std::llabs(jump)) jump = difference;
      }
      previous = &r;
    }
    bool forward = index == 1;
    bench.check.check(forward ? jump > (250 << 16) : jump < -(150 << 16),
                      "frame %u: largest step between its messages %lld/65536 ns", index, jump);
  }
}

// both groups at 100G with a short feed each
void test_both(TopContext &context) {
  TopBench bench(context);
  clear_rules(bench.cfg);
  bench.cfg.rules[0] = lab_feed_rule(0x01, FeedDportA, false);
  bench.cfg.rules[1] = lab_feed_rule(0x10, FeedDportB, true);
  bench.cfg.group_wide = {true, true};
  std::vector<HostRecord> host;
  if (!run_case(bench, "wide_both", host)) return;
  bench.check.check(port_records(host, 0) > 0 && port_records(host, 4) > 0, "records: %llu of port 0, %llu of port 4",
                    (unsigned long long)port_records(host, 0), (unsigned long long)port_records(host, 4));
  for (unsigned port = 0; port < 8; port++)
    if (port % 4)
      bench.check.check(read_counter(bench.h, KLT_CNT_FE(port, KLT_CNT_FE_FRAME)) == 0,
                        "port %u counted frames in 100G mode", port);
}

RegisterTest udp_feed("wide_udp_feed", test_udp_feed);
RegisterTest compact("wide_compact", test_compact);
RegisterTest keys("wide_keys", test_keys);
RegisterTest errors("wide_errors", test_errors);
RegisterTest tcp("wide_tcp", test_tcp);
RegisterTest tcp_headers("wide_tcp_headers", test_tcp_headers);
RegisterTest tcp_options("wide_tcp_options", test_tcp_options);
RegisterTest ab("wide_ab", test_ab);
RegisterTest step("wide_step", test_step);
RegisterTest both("wide_both", test_both);

}  // namespace
}  // namespace tb
