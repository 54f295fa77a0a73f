#include <array>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "klt_host.h"
#include "klt_model.h"
#include "klt_regs.h"

namespace tb {
namespace {

constexpr unsigned FeedDportA = 6000;
constexpr unsigned FeedDportB = 6001;
constexpr unsigned Sessions = 4;
constexpr u64 IntervalNs = 100000;

// what the driver put on the wire of one 100G port, tallied apart from the model
struct WireTally {
  u64 frames = 0, empty = 0, bytes = 0, truncated = 0, ended_other = 0, error_chars = 0, runts = 0, long_frames = 0;
  std::array<u64, 4> lanes{};
};

WireTally tally_wire(const Harness &h, unsigned port, unsigned max_len) {
  WireTally tally;
  for (const auto &frame : h.sent) {
    if (!frame.wide || frame.port != (int)port) continue;
    tally.lanes[frame.lane]++;
    if (frame.bytes.empty()) {
      tally.empty++;
      continue;
    }
    tally.frames++;
    tally.bytes += frame.bytes.size();
    tally.truncated += frame.truncated && frame.bytes.size() <= 8 * (max_len / 8 + 1);
    tally.ended_other += frame.ended_other;
    tally.error_chars += !frame.controls.empty();
    tally.runts += frame.bytes.size() < 64;
    tally.long_frames += frame.bytes.size() > max_len;
  }
  return tally;
}

u64 count_records(const std::vector<HostRecord> &host, unsigned port, int kind = -1, int outcome = -1) {
  u64 count = 0;
  for (const HostRecord &r : host)
    count += r.port == port && (kind < 0 || r.kind == (unsigned)kind) && (outcome < 0 || r.outcome == (unsigned)outcome);
  return count;
}

void test_random(TopContext &context, bool both) {
  TopBench bench(context);
  Harness &h = bench.h;
  kltm::Config &cfg = bench.cfg;
  for (auto &rule : cfg.rules) rule = kltm::Rule();

  // A copies on ports 0 and 5 (4 when both groups are 100G), B copies on ports 0 and 4
  cfg.rules[0] = lab_feed_rule(both ? 0x11 : 0x21, FeedDportA, false);
  cfg.rules[1] = lab_feed_rule(0x11, FeedDportB, true);
  for (unsigned session = 0; session < Sessions; session++) {
    unsigned other = both ? 4 : (session < 2 ? 6 : 7);
    unsigned out_port = session < 2 ? 0 : other, in_port = session < 2 ? other : 0;
    cfg.rules[2 + 2 * session] = lab_session_rule(out_port, session, false, cfg);
    cfg.rules[3 + 2 * session] = lab_session_rule(in_port, session, true, cfg);
  }
  cfg.port[0].corr_ps = 1234;
  cfg.port[4].corr_ps = both ? -750 : 410;
  cfg.port[5].corr_ps = 2600;
  cfg.interval_len = IntervalNs;
  cfg.group_wide = {true, both};
  if (!bench.bring_up()) return;
  if (!load_wide_case(h, both ? "wide_random_both" : "wide_random", bench.name, bench.seed, bench.traffic_start))
    return;

  // link faults between frames in mid-traffic
  h.run_until([&] { return h.cycle >= bench.traffic_start + 30000; }, 40000);
  h.wide_ports[0].fault_words = 3;
  if (both) h.wide_ports[1].fault_words = 2;
  bench.drain();
  u64 last_cycle = h.cycle;

  std::vector<HostRecord> host;
  bench.check_all(host);

  // snapshots in full, and the marker target
  std::vector<ScanRow> rows;
  u64 marker_checks = 0, marker_misses = 0;
  compare_snapshots(h, bench.model, cfg.num_streams, rows, marker_checks, marker_misses);
  std::printf("marker misses: %llu of %llu interval ends\n", (unsigned long long)marker_misses,
              (unsigned long long)marker_checks);
  check_markers(bench.check, marker_checks, marker_misses);

  // nothing lost past the front ends and the dealer
  u32 late = read_counter(h, KLT_CNT_MERGER_LATE), excluded = read_counter(h, KLT_CNT_MERGER_SKEW_EXCLUDED);
  bench.check.check(late == 0 && excluded == 0, "late events %u, skew exclusions %u", late, excluded);
  for (unsigned n = 0; n < 8; n++) {
    u32 drops = read_counter(h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_FIFO_DROP));
    bench.check.check(drops == 0, "parser %u FIFO drops: %u", n, drops);
  }
  for (unsigned s = 0; s < cfg.num_streams; s++) {
    u32 drops = read_counter(h, KLT_CNT_HIST_DROP(s));
    bench.check.check(drops == 0, "histogram drops on stream %u: %u", s, drops);
  }
  for (unsigned k = 0; k < 3; k++) {
    u32 drops = read_counter(h, KLT_CNT_EXPORT_DROP(k));
    bench.check.check(drops == 0, "ring %u drops: %u", k, drops);
  }

  // the 100G ports against their own wire
  std::printf("simulated %llu cycles, traffic from cycle %llu to %llu (%llu cycles)\n", (unsigned long long)h.cycle,
              (unsigned long long)bench.traffic_start, (unsigned long long)last_cycle,
              (unsigned long long)(last_cycle - bench.traffic_start));
  for (unsigned group = 0; group < (both ? 2u : 1u); group++) {
    unsigned port = 4 * group;
    const WireTally wire = tally_wire(h, port, cfg.port[port].max_len);
    auto counter = [&](unsigned item) { return read_counter(h, KLT_CNT_FE(port, item)); };
    u32 frames = counter(KLT_CNT_FE_FRAME), truncated = counter(KLT_CNT_FE_TRUNCATED);
    u32 faults = counter(KLT_CNT_FE_LINK_FAULT);
    std::printf("port %u (100G): %llu frames of %llu bytes, %llu empty, /S/ in lanes %llu %llu %llu %llu\n", port,
                (unsigned long long)wire.frames, (unsigned long long)wire.bytes, (unsigned long long)wire.empty,
                (unsigned long long)wire.lanes[0], (unsigned long long)wire.lanes[1],
                (unsigned long long)wire.lanes[2], (unsigned long long)wire.lanes[3]);
    std::printf("port %u errors: crc %u, runt %u, oversize %u, error character %u, truncated %u, link faults %u, "
                "dealer drops %u\n",
                port, counter(KLT_CNT_FE_CRC_ERR), counter(KLT_CNT_FE_RUNT), counter(KLT_CNT_FE_OVERSIZE),
                counter(KLT_CNT_FE_ERR_CHAR), truncated, faults, counter(KLT_CNT_FE_DEAL_DROP));
    bench.check.check(frames == wire.frames, "port %u counted %u frames, %llu sent with a byte", port, frames,
                      (unsigned long long)wire.frames);
    bench.check.check(truncated == wire.truncated, "port %u counted %u truncations, %llu sent", port, truncated,
                      (unsigned long long)wire.truncated);
    bench.check.check(faults == (group == 0 ? 3u : 2u), "port %u counted %u link faults", port, faults);
    bench.check.check(counter(KLT_CNT_FE_RUNT) >= wire.runts && counter(KLT_CNT_FE_OVERSIZE) >= wire.long_frames &&
                          counter(KLT_CNT_FE_ERR_CHAR) >= wire.ended_other,
                      "port %u error counters below the errors sent", port);
    for (unsigned lane = 0; lane < 4; lane++)
      bench.check.check(wire.lanes[lane] > 0, "no frame of port %u started in lane %u", port, lane);
    std::array<u32, 4> dealt{};
    for (unsigned parser = 0; parser < 4; parser++) dealt[parser] = read_counter(h, dealt_counter(port + parser));
    std::printf("port %u frames dealt to parsers: %u %u %u %u\n", port, dealt[0], dealt[1], dealt[2], dealt[3]);
    for (unsigned parser = 0; parser < 4; parser++)
      bench.check.check(dealt[parser] > 0, "no frame dealt to parser %u", port + parser);
  }

  // stimulus figures
  std::map<int, u64> frames_sent;
  for (const auto &frame : h.sent) frames_sent[frame.port]++;
  for (const auto &entry : frames_sent)
    std::printf("port %d: %llu frames, %llu records (%llu measured)\n", entry.first, (unsigned long long)entry.second,
                (unsigned long long)count_records(host, entry.first),
                (unsigned long long)count_records(host, entry.first, -1, kltm::OutMeasured));
  u64 messages = 0;
  for (unsigned n = 0; n < 8; n++) messages += read_counter(h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_MESSAGES));
  std::printf("messages %llu, records %zu, measurements %zu, intervals ended %zu\n", (unsigned long long)messages,
              host.size(), bench.model.measurements.size(), bench.model.intervals.size() - 1);
  bench.check.check(bench.model.intervals.size() >= 2, "no interval ended within the run");

  std::array<u64, 3> kinds{};
  for (const HostRecord &r : host)
    if (r.kind == kltm::KindOrder || r.kind == kltm::KindAck || r.kind == kltm::KindFill)
      kinds[r.kind == kltm::KindOrder ? 0 : r.kind == kltm::KindAck ? 1 : 2] +=
          r.port == 0 || (both && r.port == 4);
  bench.check.check(kinds[0] > 0 && kinds[1] > 0 && kinds[2] > 0,
                    "order records on the 100G ports: %llu orders, %llu acks, %llu fills", (unsigned long long)kinds[0],
                    (unsigned long long)kinds[1], (unsigned long long)kinds[2]);
  u64 retrans = 0, gaps = 0;
  for (unsigned n = 0; n < 8; n++) {
    retrans += read_counter(h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_TCP_RETRANS));
    gaps += read_counter(h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_TCP_GAP));
  }
  std::printf("tcp retransmissions %llu, gaps %llu\n", (unsigned long long)retrans, (unsigned long long)gaps);
  bench.check.check(retrans > 0 && gaps > 0, "tcp retransmissions %llu and gaps %llu", (unsigned long long)retrans,
                    (unsigned long long)gaps);
}

RegisterTest random_mixed("wide_random", [](TopContext &context) { test_random(context, false); });
RegisterTest random_both("wide_random_both", [](TopContext &context) { test_random(context, true); });

}  // namespace
}  // namespace tb
