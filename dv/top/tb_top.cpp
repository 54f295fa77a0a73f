#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>

#include "Vklt_top.h"
// the netlist build has no latency probe, and so no DPI header
#if __has_include("Vklt_top__Dpi.h")
#include "Vklt_top__Dpi.h"
#ifdef KLT_NO_PROBE
#error "KLT_NO_PROBE given to a build that binds the probe"
#endif
#elif !defined(KLT_NO_PROBE)
#error "a build without the probe must define KLT_NO_PROBE"
#endif
#include "harness.h"
#include "klt_host.h"
#include "klt_model.h"
#include "klt_probe.h"
#include "klt_regs.h"
#include "verilated.h"

using namespace tb;
using kltm::i128;

// histogram updates and alarm decisions reported by the probe bound into klt_top
struct ProbeLog {
  Harness *harness = nullptr;
  std::map<u32, u64> update_cycle;  // msg_idx to the cycle of its HupdUpdate
  std::vector<std::pair<u64, unsigned>> updates;  // cycle and stream of every HupdUpdate
  u64 repeated = 0;
  std::vector<std::pair<unsigned, u64>> alarm_pulses;  // stream * 4 + pct, cycle
  void clear() {
    update_cycle.clear();
    updates.clear();
    repeated = 0;
    alarm_pulses.clear();
  }
};

static ProbeLog probe_log;

void klt_probe_update(uint32_t msg_idx, uint32_t stream, uint32_t) {
  if (!probe_log.harness) return;
  if (!probe_log.update_cycle.emplace(msg_idx, probe_log.harness->cycle).second) probe_log.repeated++;
  probe_log.updates.push_back({probe_log.harness->cycle, stream});
}

void klt_probe_alarm(uint32_t stream, uint32_t pct) {
  if (probe_log.harness) probe_log.alarm_pulses.push_back({stream * 4 + pct, probe_log.harness->cycle});
}

static bool probe_wide[2] = {false, false};
static u64 probe_wide_cycle[2] = {0, 0};

void klt_probe_mode(uint32_t group, uint8_t wide) {
  if (group >= 2) return;
  probe_wide[group] = wide != 0;
  probe_wide_cycle[group] = probe_log.harness ? probe_log.harness->cycle : 0;
}

#ifdef KLT_NO_PROBE
bool probe_bound() { return false; }
#else
bool probe_bound() { return true; }
#endif

// every read of the probe's findings goes through here, so that a test which needs them fails in
// the netlist build instead of finding nothing to compare
static const ProbeLog &probe_seen() {
  static bool refused = false;
  if (!probe_bound() && !refused && probe_log.harness) {
    refused = true;
    probe_log.harness->check.check(false, "this test reads the probe bound into klt_top, which the netlist build lacks");
  }
  return probe_log;
}

const std::map<uint32_t, uint64_t> &probe_update_cycles() { return probe_seen().update_cycle; }
uint64_t probe_repeats() { return probe_seen().repeated; }
void probe_clear() { probe_log.clear(); }
bool probe_group_wide(unsigned group) {
  probe_seen();
  return group < 2 && probe_wide[group];
}
uint64_t probe_mode_cycle(unsigned group) {
  probe_seen();
  return group < 2 ? probe_wide_cycle[group] : 0;
}

namespace {

struct Env {
  std::string test;
  u64 seed = 1;
  VerilatedContext context;
  Checker check;
  std::unique_ptr<Harness> h;
  kltm::Model model;
  kltm::Config cfg;
  const kltm::BuildSize *size = &kltm::DefaultSize;
  u64 traffic_start = 0;
  u32 snap_timeout = 0;  // EXPORT_SNAP_TIMEOUT when not zero
};

std::string plusarg(const char *name, const char *fallback) {
  const char *value = Verilated::commandArgsPlusMatch(name);
  std::string text = value ? value : "";
  std::string prefix = std::string("+") + name + "=";
  if (text.rfind(prefix, 0) == 0) return text.substr(prefix.size());
  return fallback;
}

// register map: address, reset value, writable bits (0 for read-only)
struct RegSpec {
  u32 addr;
  u32 reset;
  u32 mask;
  const char *name;
};

std::vector<RegSpec> register_table(const kltm::Config &cfg) {
  std::vector<RegSpec> table = {
      {KLT_ID, KLT_ID_VALUE, 0, "ID"},
      {KLT_VERSION, KLT_VERSION_VALUE, 0, "VERSION"},
      {KLT_CAPS,
       8u | (cfg.num_rules << KLT_CAPS_RULES_SHIFT) | (cfg.num_streams << KLT_CAPS_STREAMS_SHIFT) |
           (cfg.num_profiles << KLT_CAPS_PROFILES_SHIFT) | KLT_CAPS_PORT_GROUPS | KLT_CAPS_INLINE,
       0, "CAPS"},
      {KLT_CTRL, 0, 0, "CTRL"},
      // LINK_RESET, set by the link reset at power-up, is seen to rise again after every rst_ni
      {KLT_IRQ_STATUS, KLT_IRQ_LINK_RESET, 0, "IRQ_STATUS"},
      {KLT_IRQ_ENABLE, 0, KLT_IRQ_ALL, "IRQ_ENABLE"},
      {KLT_SCRATCH, 0, 0xFFFFFFFF, "SCRATCH"},
      {KLT_TB_INCR_LO, KLT_TB_INCR_RESET_LO, 0xFFFFFFFF, "TB_INCR_LO"},
      {KLT_TB_INCR_HI, KLT_TB_INCR_RESET_HI, KLT_TB_INCR_HI_MASK, "TB_INCR_HI"},
      {KLT_TB_INTERVAL_LO, KLT_TB_INTERVAL_RESET_LO, 0xFFFFFFFF, "TB_INTERVAL_LO"},
      {KLT_TB_INTERVAL_HI, 0, KLT_TB_INTERVAL_HI_MASK, "TB_INTERVAL_HI"},
      {KLT_TB_STEP_OFFSET(0), 0, 0xFFFFFFFF, "TB_STEP_OFFSET0"},
      {KLT_TB_STEP_OFFSET(1), 0, 0xFFFFFFFF, "TB_STEP_OFFSET1"},
      {KLT_TB_STEP_AT(0), 0, 0xFFFFFFFF, "TB_STEP_AT0"},
      {KLT_TB_STEP_AT(1), 0, 0xFFFFFFFF, "TB_STEP_AT1"},
      {KLT_TB_STEP_AT(2), 0, KLT_TB_TIME_WORD2_MASK, "TB_STEP_AT2"},
      {KLT_TB_SLEW_OFFSET, 0, 0xFFFFFFFF, "TB_SLEW_OFFSET"},
      {KLT_TB_SLEW_CYCLES, 0, 0xFFFFFFFF, "TB_SLEW_CYCLES"},
      {KLT_TB_SLEW_AT(0), 0, 0xFFFFFFFF, "TB_SLEW_AT0"},
      {KLT_TB_SLEW_AT(1), 0, 0xFFFFFFFF, "TB_SLEW_AT1"},
      {KLT_TB_SLEW_AT(2), 0, KLT_TB_TIME_WORD2_MASK, "TB_SLEW_AT2"},
      {KLT_TB_ARM, 0, 0, "TB_ARM"},
      {KLT_TB_STATUS, 0, 0, "TB_STATUS"},
      {KLT_TB_PPS_TIME(0), 0, 0, "TB_PPS_TIME0"},
      {KLT_TB_PPS_TIME(1), 0, 0, "TB_PPS_TIME1"},
      {KLT_TB_PPS_TIME(2), 0, 0, "TB_PPS_TIME2"},
      {KLT_TB_PPS_COUNT, 0, 0, "TB_PPS_COUNT"},
      {KLT_TB_STEP_COUNT, 0, 0, "TB_STEP_COUNT"},
      {KLT_TB_INTERVAL_NUM, 0, 0, "TB_INTERVAL_NUM"},
      {KLT_TB_BOUNDARIES_SKIPPED, 0, 0, "TB_BOUNDARIES_SKIPPED"},
      {KLT_TB_INCR_CLAMPED, 0, 0, "TB_INCR_CLAMPED"},
      {KLT_FEED_AGE_LIMIT, KLT_FEED_AGE_LIMIT_RESET, KLT_AGE_LIMIT_MASK, "FEED_AGE_LIMIT"},
      {KLT_ORDER_AGE_LIMIT, KLT_ORDER_AGE_LIMIT_RESET, KLT_AGE_LIMIT_MASK, "ORDER_AGE_LIMIT"},
      {KLT_ORDER_SALT, 0, 0xFFFFFFFF, "ORDER_SALT"},
      {KLT_PCT_Q(0), KLT_PCT_Q0_RESET, KLT_PCT_Q_MASK, "PCT_Q0"},
      {KLT_PCT_Q(1), KLT_PCT_Q1_RESET, KLT_PCT_Q_MASK, "PCT_Q1"},
      {KLT_PCT_Q(2), KLT_PCT_Q2_RESET, KLT_PCT_Q_MASK, "PCT_Q2"},
      {KLT_EXPORT_KIND_EN, KLT_EXPORT_KIND_EN_RESET, 0xFF, "EXPORT_KIND_EN"},
      {KLT_EXPORT_OUTCOME_EN, KLT_EXPORT_OUTCOME_EN_RESET, 0xFFFF, "EXPORT_OUTCOME_EN"},
      {KLT_EXPORT_SNAP_TIMEOUT, KLT_EXPORT_SNAP_TIMEOUT_RESET, 0xFFFFFFFF, "EXPORT_SNAP_TIMEOUT"},
      {KLT_LIVE_STATUS, 0, 0, "LIVE_STATUS"},
      {KLT_CONV_STATUS, 0, 0, "CONV_STATUS"},
      {KLT_CONV_VALUE_LO, 0, 0, "CONV_VALUE_LO"},
      {KLT_CONV_VALUE_HI, 0, 0, "CONV_VALUE_HI"},
      {KLT_CONV_FLAGS, 0, 0, "CONV_FLAGS"},
      {KLT_RES_ADDR, 0, KLT_RES_ADDR_MASK, "RES_ADDR"},
  };
  for (u32 a = KLT_LIVE_COUNT; a <= KLT_LIVE_SUM_LOG2(1); a += 4) table.push_back({a, 0, 0, "LIVE_*"});
  for (unsigned p = 0; p < 3; p++)
    for (unsigned half = 0; half < 2; half++) table.push_back({KLT_ALARM_STATUS(p, half), 0, 0, "ALARM_STATUS"});
  for (unsigned s = 0; s < cfg.num_streams; s++) {
    for (unsigned p = 0; p < 3; p++) {
      table.push_back({KLT_THRESH_CTRL(s, p), 0, 0x83FF03FF, "THRESH_CTRL"});
      table.push_back({KLT_THRESH_MIN_COUNT(s, p), 0, 0xFFFFFFFF, "THRESH_MIN_COUNT"});
    }
  }
  static const u32 rule_masks[7] = {0x00FFFF0F, 0x3F3F0FFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0x003F7373, 0x00BFBFBF};
  for (unsigned r = 0; r < cfg.num_rules; r++)
    for (unsigned w = 0; w < 7; w++) table.push_back({KLT_RULE(r, w), 0, rule_masks[w], "RULE"});
  static const u32 profile_masks[5] = {0x00F307FF, 0xFFFF07FF, 0x1F1F1F1F, 0x1F1F1F1F, 0x00001F1F};
  for (unsigned f = 0; f < cfg.num_profiles; f++) {
    for (unsigned w = 0; w < 5; w++) table.push_back({KLT_PROFILE(f, w), 0, profile_masks[w], "PROFILE"});
    for (unsigned e = 0; e < 8; e++) table.push_back({KLT_PROFILE(f, KLT_PROFILE_TYPE_MAP(e)), 0, 0x8007FFFF, "TYPE_MAP"});
  }
  for (unsigned n = 0; n < 8; n++) {
    table.push_back({KLT_PORT_CTRL(n), 0, KLT_PORT_CTRL_ENABLE, "PORT_CTRL"});
    table.push_back({KLT_PORT_MAX_LEN(n), KLT_PORT_MAX_LEN_RESET, KLT_PORT_MAX_LEN_MASK, "PORT_MAX_LEN"});
    table.push_back({KLT_PORT_CORR_PS(n), 0, 0xFFFFFFFF, "PORT_CORR_PS"});
  }
  table.push_back({KLT_PORT_GROUP_MODE, 0, KLT_PORT_GROUP_MASK, "PORT_GROUP_MODE"});
  table.push_back({KLT_PORT_GROUP_STATUS, 0, 0, "PORT_GROUP_STATUS"});
  for (unsigned k = 0; k < 3; k++) {
    table.push_back({KLT_RING_BASE_LO(k), 0, 0xFFFFFFFF, "RING_BASE_LO"});
    table.push_back({KLT_RING_BASE_HI(k), 0, 0xFFFFFFFF, "RING_BASE_HI"});
    table.push_back({KLT_RING_SIZE_LOG2(k), 0, KLT_RING_SIZE_LOG2_MASK, "RING_SIZE_LOG2"});
    table.push_back({KLT_RING_CONSUMER(k), 0, 0xFFFFFFFF, "RING_CONSUMER"});
    table.push_back({KLT_RING_PRODUCER(k), 0, 0, "RING_PRODUCER"});
    table.push_back({KLT_RING_STATUS(k), 0, 0, "RING_STATUS"});
  }
  for (unsigned index : counter_indices(8, cfg.num_streams)) table.push_back({KLT_CNT(index), 0, 0, "CNT"});
  for (unsigned n = 0; n < 8; n++) table.push_back({KLT_CNT(KLT_CNT_PARSER(n, KLT_CNT_PARSER_DEALT)), 0, 0, "CNT"});
  for (unsigned g = 0; g < KLT_PORT_GROUPS; g++)
    table.push_back({KLT_CNT(KLT_CNT_FE(KLT_PORT_GROUP_PORT(g), KLT_CNT_FE_DEAL_DROP)), 0, 0, "CNT"});
  return table;
}

// the build's counts from CAPS, read before any test. A harness built for the reduced build insists on it.
bool find_size(Env &env) {
  Harness &h = *env.h;
  h.reset(10);
  u32 caps = h.read32(KLT_CAPS);
  env.size = size_from_caps(caps);
  if (!env.check.check(env.size != nullptr, "CAPS 0x%08x names no shipped configuration", caps)) return false;
#ifdef KLT_REDUCED
  env.check.check(env.size == &kltm::ReducedSize, "CAPS 0x%08x in a harness built for the reduced configuration", caps);
#endif
  std::printf("%s configuration: %u rules, %u profiles, %u streams\n", env.size->name, env.size->rules,
              env.size->profiles, env.size->streams);
  return true;
}

// test 1: every register of the header

void test_regs(Env &env) {
  Harness &h = *env.h;
  Checker &c = env.check;

  // an access in the first cycle after the release
  h.reset(10);
  h.post_write(KLT_SCRATCH, 0xA5C30F96);
  c.check(h.run_until([&] { return h.access_done(); }, 100), "first-cycle write did not complete");
  c.check(h.read32(KLT_SCRATCH) == 0xA5C30F96, "first-cycle write lost, SCRATCH = 0x%08x", h.read32(KLT_SCRATCH));

  h.reset(7);
  h.post_read(KLT_ID);
  c.check(h.run_until([&] { return h.access_done(); }, 100), "first-cycle read did not complete");
  c.check(h.access_data() == KLT_ID_VALUE, "first-cycle read of ID = 0x%08x", h.access_data());
  c.check(h.read32(KLT_SCRATCH) == 0, "SCRATCH not reset: 0x%08x", h.read32(KLT_SCRATCH));

  // status right after reset, then after the sweep
  u32 status = h.read32(KLT_STATUS);
  c.check((status & (KLT_STATUS_APPLY_PENDING | KLT_STATUS_DMA_IDLE | KLT_STATUS_PORTS_DISABLED)) ==
              (KLT_STATUS_DMA_IDLE | KLT_STATUS_PORTS_DISABLED),
          "STATUS after reset 0x%08x", status);
  wait_init_done(h);

  // reset values
  auto table = register_table(env.cfg);
  for (const RegSpec &reg : table) {
    u32 value = h.read32(reg.addr);
    c.check(value == reg.reset && h.last_resp == 0, "%s at 0x%04x resets to 0x%08x resp %u, expected 0x%08x",
            reg.name, reg.addr, value, h.last_resp, reg.reset);
  }

  // read/write: ones, zeros and a pattern in the writable bits
  const u32 patterns[3] = {0xFFFFFFFF, 0x00000000, 0x5A3C96E1};
  for (const RegSpec &reg : table) {
    if (!reg.mask) continue;
    for (u32 pattern : patterns) {
      h.write32(reg.addr, pattern);
      u32 value = h.read32(reg.addr);
      c.check((value & reg.mask) == (pattern & reg.mask) && (value & ~reg.mask) == 0,
              "%s at 0x%04x: wrote 0x%08x read 0x%08x (mask 0x%08x)", reg.name, reg.addr, pattern, value, reg.mask);
    }
    h.write32(reg.addr, reg.reset);
  }

  // byte strobes on a read/write register
  h.write32(KLT_SCRATCH, 0x11223344);
  h.write32(KLT_SCRATCH, 0xAABBCCDD, 0x5);
  c.check(h.read32(KLT_SCRATCH) == 0x11BB33DD, "SCRATCH after strobes 0101: 0x%08x", h.read32(KLT_SCRATCH));

  // read-only registers ignore writes with OKAY
  c.check(h.write32(KLT_ID, 0) && h.read32(KLT_ID) == KLT_ID_VALUE, "write to ID changed it or failed");
  c.check(h.write32(KLT_RING_PRODUCER(0), 55) && h.read32(KLT_RING_PRODUCER(0)) == 0, "write to RING_PRODUCER");

  // unmapped addresses answer SLVERR and read zero
  std::vector<u32> holes = {0x0024, KLT_RULE(0, 7), KLT_PROFILE(0, 5), KLT_PROFILE(0, 7), KLT_THRESH_CTRL(0, 3),
                            KLT_CNT(KLT_CNT_FE(1, KLT_CNT_FE_DEAL_DROP)), KLT_CNT(258), 0x9000, 0xFFFC};
  if (env.cfg.num_rules < 64) holes.push_back(KLT_RULE(env.cfg.num_rules, 0));
  if (env.cfg.num_profiles < 8) holes.push_back(KLT_PROFILE(env.cfg.num_profiles, 0));
  if (env.cfg.num_streams < 64) holes.push_back(KLT_THRESH_MIN_COUNT(env.cfg.num_streams, 0));
  for (u32 addr : holes) {
    u32 value = h.read32(addr);
    c.check(h.last_resp == 2 && value == 0, "read of unmapped 0x%04x gave 0x%08x resp %u", addr, value, h.last_resp);
    h.write32(addr, 0xFFFFFFFF);
    c.check(h.last_resp == 2, "write to unmapped 0x%04x resp %u", addr, h.last_resp);
  }

  // counters clamp at zero on a subtracting write
  h.write32(KLT_CNT(KLT_CNT_FE(0, KLT_CNT_FE_FRAME)), 5);
  c.check(h.read32(KLT_CNT(KLT_CNT_FE(0, KLT_CNT_FE_FRAME))) == 0, "counter below zero after a subtracting write");

  // CTRL reads zero, APPLY_NOW with every port disabled raises APPLY_DONE
  h.write32(KLT_IRQ_ENABLE, KLT_IRQ_APPLY_DONE);
  h.write32(KLT_CTRL, KLT_CTRL_APPLY_NOW);
  h.run(4);
  c.check(h.read32(KLT_CTRL) == 0, "CTRL reads non-zero");
  c.check(h.read32(KLT_IRQ_STATUS) & KLT_IRQ_APPLY_DONE, "APPLY_DONE not set by apply-now");
  c.check(h.top->irq_o, "irq_o low with APPLY_DONE enabled");
  h.write32(KLT_IRQ_STATUS, KLT_IRQ_APPLY_DONE);
  h.run(2);
  c.check(!(h.read32(KLT_IRQ_STATUS) & KLT_IRQ_APPLY_DONE), "APPLY_DONE not cleared by W1C");
  c.check(!h.top->irq_o, "irq_o high after the clear");

  // APPLY waits for a boundary and is visible as pending
  h.write32(KLT_CTRL, KLT_CTRL_APPLY);
  c.check(h.read32(KLT_STATUS) & KLT_STATUS_APPLY_PENDING, "APPLY_PENDING not set");

  // a port enable clears PORTS_DISABLED, and apply-now is then ignored
  h.write32(KLT_PORT_CTRL(3), KLT_PORT_CTRL_ENABLE);
  c.check(!(h.read32(KLT_STATUS) & KLT_STATUS_PORTS_DISABLED), "PORTS_DISABLED set with port 3 enabled");
  h.write32(KLT_PORT_CORR_PS(3), 1234);
  c.check(h.read32(KLT_PORT_CORR_PS(3)) == 0, "PORT_CORR_PS written while the port is enabled");

  // time and tap move at the configured rate
  TimeSample first = read_time(h);
  h.run(1000);
  TimeSample second = read_time(h);
  i128 elapsed = second.time - first.time;
  u32 taps = second.tap - first.tap;
  i128 expected = ((i128)taps * (((u64)KLT_TB_INCR_RESET_HI << 32) | KLT_TB_INCR_RESET_LO) / 2) >> 16;
  c.check(taps > 2000 && elapsed >= expected - 2 && elapsed <= expected + 2,
          "time advanced %lld/65536 ns over %u columns, expected %lld", (long long)elapsed, taps, (long long)expected);

  // a reset in the middle restores every register
  h.write32(KLT_SCRATCH, 77);
  h.write32(KLT_RULE(5, 0), 0x301);
  h.reset(3);
  c.check(h.read32(KLT_SCRATCH) == 0 && h.read32(KLT_RULE(5, 0)) == 0, "registers kept across reset");
}

// traffic tests

// time base cycle 0 from a tap readout: the read samples in the cycle after its AR handshake
u64 locate_cycle0(Env &env) {
  Harness &h = *env.h;
  TimeSample sample = read_time(h);
  u64 sampled = sample.read_cycle + 1;
  u64 cycle0 = sampled - sample.tap / 2;
  std::printf("time base cycle 0 is cycle %llu, rst_ni released in cycle %llu\n", (unsigned long long)cycle0,
              (unsigned long long)h.release_cycle);
  env.check.check(cycle0 >= h.release_cycle && cycle0 <= h.release_cycle + 4,
                  "tap time starts %lld cycles after the reset release", (long long)cycle0 - (long long)h.release_cycle);
  return cycle0;
}

void bring_up(Env &env) {
  Harness &h = *env.h;
  h.reset(10);
  h.write_log.clear();
  wait_init_done(h);
  env.model.cycle0 = locate_cycle0(env);
  write_config(h, env.cfg);

  // the timeout can only be written while the snapshot ring is disabled
  if (env.snap_timeout) h.write32(KLT_EXPORT_SNAP_TIMEOUT, env.snap_timeout);
  setup_rings(h);
  enable_ports(h, env.cfg);
  h.run(20);
  env.traffic_start = h.cycle + 50;
}

void drain(Env &env, u64 limit = 2000000) { drain_traffic(*env.h, env.check, limit); }

void replay_timebase(Env &env, kltm::Model &m) { tb::replay_timebase(env.h->write_log, m); }

void run_model(Env &env) {
  kltm::Model &m = env.model;
  Harness &h = *env.h;
  m.cfg = env.cfg;
  replay_timebase(env, m);
  for (const auto &frame : h.sent) m.add_frame(frame);
  m.run(h.cycle);
  std::printf("model: %zu frames, %zu messages, %zu measurements, %zu boundaries, %zu alarms\n", h.sent.size(),
              m.records.size(), m.measurements.size(), m.boundary_keys.size(), m.alarms.size());
}

void compare_records(Env &env, std::vector<HostRecord> &host) {
  Checker &c = env.check;
  auto beats = read_ring(*env.h, KLT_RING_RECORDS);
  for (const Beat &beat : beats) host.push_back(decode_record(beat));
  std::vector<const kltm::Record *> expected;
  for (const auto &record : env.model.records)
    if (env.model.record_enabled(record)) expected.push_back(&record);

  c.check(host.size() == expected.size(), "record ring holds %zu records, model %zu", host.size(), expected.size());
  size_t count = std::min(host.size(), expected.size());
  u64 mismatches = 0;
  for (size_t i = 0; i < count; i++) {
    const HostRecord &got = host[i];
    const kltm::Record &want = *expected[i];
    bool same = got.kind == (unsigned)want.kind && got.outcome == (unsigned)want.outcome &&
                got.port == (unsigned)want.port && got.line_b == want.line_b && got.rule == (unsigned)want.rule &&
                got.channel == want.channel && got.meas_valid == want.meas_valid &&
                got.interval == (want.interval & 0xFFFF) && got.step_cnt == (want.step_cnt & 0xF);
    if (want.kind == kltm::KindOrder) same = same && got.ins == (unsigned)want.ins;
    if (want.meas_valid) same = same && got.stream == want.stream && got.bin == want.bin;
    if (want.outcome == kltm::OutMeasured || want.outcome == kltm::OutNegative)
      same = same && got.latency == want.latency;
    same = same && got.ts == (u64)want.ts;
    if (!same && ++mismatches <= 5) {
      c.note("record %zu differs", i);
      c.note("  seen     kind %s outcome %s port %u line %c rule %u ch %u meas %d stream %u bin %u int %u ins %u "
             "lat %lld ts %llu ident %llu",
             kltm::kind_name(got.kind), kltm::outcome_name(got.outcome), got.port, got.line_b ? 'B' : 'A', got.rule,
             got.channel, got.meas_valid, got.stream, got.bin, got.interval, got.ins, (long long)got.latency,
             (unsigned long long)got.ts, (unsigned long long)got.ident);
      c.note("  expected kind %s outcome %s port %d line %c rule %d ch %u meas %d stream %u bin %u int %u ins %d "
             "lat %lld ts %llu ident %llu",
             kltm::kind_name(want.kind), kltm::outcome_name(want.outcome), want.port, want.line_b ? 'B' : 'A',
             want.rule, want.channel, want.meas_valid, want.stream, want.bin, want.interval, want.ins,
             (long long)want.latency, (unsigned long long)(u64)want.ts, (unsigned long long)want.ident);
    }
  }
  c.check(mismatches == 0, "%llu of %zu records differ", (unsigned long long)mismatches, count);
}

// a counter for which the model gives a range
void check_counter_range(Env &env, unsigned index, u32 value) {
  const kltm::Counters &counters = env.model.counters;
  u64 low = counters.lowest(index), high = counters.highest(index);
  std::printf("counter %u (%s) = %u, model %llu to %llu\n", index, counter_name(index).c_str(), value,
              (unsigned long long)low, (unsigned long long)high);
  env.check.check(counters.allows(index, value), "counter %u (%s) = %u, model %llu to %llu", index,
                  counter_name(index).c_str(), value, (unsigned long long)low, (unsigned long long)high);
}

void compare_counters(Env &env) {
  Harness &h = *env.h;
  std::set<unsigned> skipped = counters_left_out();
  for (unsigned index : counter_indices(8, env.cfg.num_streams)) {
    if (skipped.count(index)) continue;
    u64 expected = env.model.counters.get(index);
    if (index == KLT_CNT_EXPORT_WRITE(0)) {
      expected = 0;
      for (const auto &record : env.model.records) expected += env.model.record_enabled(record);
    }
    u32 value = read_counter(h, index);
    if (env.model.counters.spread.count(index)) {
      check_counter_range(env, index, value);
      continue;
    }
    env.check.check(value == expected, "counter %u (%s) = %u, model %llu", index, counter_name(index).c_str(), value,
                    (unsigned long long)expected);
  }
}

// live statistics of the current interval against the model
void compare_live_stats(Env &env, unsigned streams) {
  Harness &h = *env.h;
  const kltm::Interval &interval = env.model.intervals.back();
  for (unsigned s = 0; s < streams; s++) {
    h.write32(KLT_LIVE_REQ, s);
    bool done = h.run_until([&] { return (h.read32(KLT_LIVE_STATUS) & KLT_LIVE_STATUS_DONE) != 0; }, 2000);
    if (!env.check.check(done, "live statistics of stream %u never arrived", s)) continue;
    auto found = interval.streams.find(s);
    kltm::Stats want = found == interval.streams.end() ? kltm::Stats() : found->second.stats;
    u64 count = h.read32(KLT_LIVE_COUNT), neg = h.read32(KLT_LIVE_NEG_COUNT);
    u64 min = h.read32(KLT_LIVE_MIN(0)) | ((u64)h.read32(KLT_LIVE_MIN(1)) << 32);
    u64 max = h.read32(KLT_LIVE_MAX(0)) | ((u64)h.read32(KLT_LIVE_MAX(1)) << 32);
    i128 sum = (i128)h.read32(KLT_LIVE_SUM(0)) | ((i128)h.read32(KLT_LIVE_SUM(1)) << 32) |
               ((i128)h.read32(KLT_LIVE_SUM(2)) << 64);
    u64 sum_log2 = h.read32(KLT_LIVE_SUM_LOG2(0)) | ((u64)h.read32(KLT_LIVE_SUM_LOG2(1)) << 32);
    u64 want_min = want.count ? (u64)want.min_lat & ((1ull << 56) - 1) : (1ull << 56) - 1;
    u64 want_max = want.count ? (u64)want.max_lat & ((1ull << 56) - 1) : 0;
    double log2_error = std::fabs((double)sum_log2 / 262144.0 - want.sum_log2);
    env.check.check(count == want.count && neg == want.neg_count, "live stream %u: count %llu neg %llu, model %llu %llu",
                    s, (unsigned long long)count, (unsigned long long)neg, (unsigned long long)want.count,
                    (unsigned long long)want.neg_count);
    env.check.check(min == want_min && max == want_max, "live stream %u: min %llu max %llu, model %llu %llu", s,
                    (unsigned long long)min, (unsigned long long)max, (unsigned long long)want_min,
                    (unsigned long long)want_max);
    env.check.check(sum == (want.sum_lat & (((i128)1 << 96) - 1)), "live stream %u: sum of latencies differs", s);
    env.check.check(log2_error <= (double)want.count / 4096.0 + 1e-5, "live stream %u: sum of log2 off by %g", s,
                    log2_error);
  }
}

// results window: the conversion results of the last finished interval
void compare_results(Env &env, unsigned streams) {
  Harness &h = *env.h;
  const kltm::Model &m = env.model;
  if (m.intervals.size() < 2) return;
  const kltm::Interval &last = m.intervals[m.intervals.size() - 2];
  for (unsigned s = 0; s < streams; s++) {
    h.write32(KLT_RES_ADDR, s * 16);
    u32 words[16];
    for (unsigned w = 0; w < 16; w++) words[w] = h.read32(KLT_RES_DATA);
    if (s >= env.cfg.num_streams) {
      bool zero = true;
      for (unsigned w = 0; w < 16; w++) zero = zero && words[w] == 0;
      env.check.check(zero, "results of stream %u beyond the build's %u streams are not zero", s, env.cfg.num_streams);
      continue;
    }
    auto found = last.streams.find(s);
    if (found == last.streams.end()) continue;
    const kltm::StreamInterval &si = found->second;
    auto value = [&](unsigned w) {
      SnapValue v;
      v.value = words[w] | ((u64)(words[w + 1] & 0x3FFF) << 32);
      v.empty = (words[w + 1] >> 29) & 1;
      v.underflow = (words[w + 1] >> 30) & 1;
      v.overflow = (words[w + 1] >> 31) & 1;
      return v;
    };
    env.check.check(words[0] == last.number && words[1] == si.stats.count && words[13] == (0x80000000u | s),
                    "results of stream %u: interval %u count %u word 13 0x%x", s, words[0], words[1], words[13]);
    env.check.check(value_close(value(2), si.gmean_ns, si.stats.count == 0, 1, false),
                    "results of stream %u: geometric mean", s);
    for (unsigned p = 0; p < 3; p++) {
      unsigned bin = si.stats.count ? si.pct[p].bin : 0;
      env.check.check(value_close(value(4 + 2 * p), si.pct[p].value_ns, si.stats.count == 0, bin, true) &&
                          (words[10 + p] & 0x3FF) == bin,
                      "results of stream %u p%u: bin %u value %.4f ns, model bin %u %.4f ns", s, p,
                      words[10 + p] & 0x3FF, (double)value(4 + 2 * p).value / 65536.0, bin, si.pct[p].value_ns);
    }
  }
}

// percentiles that fire on one update leave in round-robin order, so both lists go by message
// and percentile
void compare_alarms(Env &env) {
  auto beats = read_ring(*env.h, KLT_RING_ALARMS);
  std::stable_sort(beats.begin(), beats.end(), [](const Beat &a, const Beat &b) {
    return a.field(92, 32) != b.field(92, 32) ? a.field(92, 32) < b.field(92, 32) : a.field(6, 2) < b.field(6, 2);
  });
  std::vector<kltm::Alarm> want = env.model.alarms;
  std::stable_sort(want.begin(), want.end(), [](const kltm::Alarm &a, const kltm::Alarm &b) {
    return (u32)a.msg_idx != (u32)b.msg_idx ? (u32)a.msg_idx < (u32)b.msg_idx : a.pct < b.pct;
  });
  env.check.check(beats.size() == want.size(), "%zu alarm records, model %zu", beats.size(), want.size());
  for (size_t i = 0; i < beats.size() && i < want.size(); i++) {
    const Beat &b = beats[i];
    const kltm::Alarm &a = want[i];
    env.check.check(b.field(0, 6) == a.stream && b.field(6, 2) == a.pct && b.field(8, 10) == a.threshold &&
                        b.field(28, 32) == a.count && b.field(60, 32) == a.interval && b.field(92, 32) == (u32)a.msg_idx &&
                        b.field(124, 64) == (u64)a.ts && b.field(188, 64) == 0,
                    "alarm %zu: stream %llu p%llu count %llu msg %llu, model stream %u p%u count %llu msg %llu", i,
                    (unsigned long long)b.field(0, 6), (unsigned long long)b.field(6, 2),
                    (unsigned long long)b.field(28, 32), (unsigned long long)b.field(92, 32), a.stream, a.pct,
                    (unsigned long long)a.count, (unsigned long long)a.msg_idx);
    int marker = (int)b.field(18, 10);
    if (std::abs(marker - (int)a.exact_bin) > 1)
      std::printf("alarm %zu: marker %d, exact percentile bin %u\n", i, marker, a.exact_bin);
  }
}

// numpy percentiles over the exported records against the exact scan
void numpy_check(Env &env, const std::vector<HostRecord> &host, const std::vector<ScanRow> &rows) {
  // the runner names its build folder in KLT_BUILD, one per simulator
  const char *build = std::getenv("KLT_BUILD");
  std::string base = std::string(build ? build : "build/test") + "/logs/" + run_file(env.test);
  FILE *records = std::fopen((base + ".records.csv").c_str(), "w");
  FILE *scan = std::fopen((base + ".scan.csv").c_str(), "w");
  if (!env.check.check(records && scan, "cannot write the percentile check inputs")) return;
  for (const HostRecord &r : host) {
    if (!r.meas_valid) continue;
    bool binned = r.outcome == kltm::OutMeasured ||
                  (r.outcome == kltm::OutNegative && (r.kind == kltm::KindUpdate) &&
                   env.cfg.rules[r.rule].action.stream_b_en && r.stream == env.cfg.rules[r.rule].action.stream_b);
    if (!binned) continue;
    long long magnitude = (long long)(r.latency < 0 ? -r.latency : r.latency);
    std::fprintf(records, "%u,%u,%lld,%u\n", r.interval, r.stream, magnitude, r.bin);
  }
  for (const ScanRow &row : rows)
    std::fprintf(scan, "%u,%u,%u,%u,%llu,%u\n", row.interval, row.stream, row.pct, row.q,
                 (unsigned long long)row.count, row.bin);
  std::fclose(records);
  std::fclose(scan);
  std::fflush(stdout);
  std::string command = "python3 dv/top/pct_check.py " + base + ".records.csv " + base + ".scan.csv";
  env.check.check(std::system(command.c_str()) == 0, "numpy percentile check failed");
}

// invariants of the requirements, on the exported records
void check_invariants(Env &env, const std::vector<HostRecord> &host) {
  Checker &c = env.check;
  std::map<unsigned, u64> last_ts;
  std::map<unsigned, unsigned> last_step;
  std::map<std::pair<unsigned, u64>, size_t> orders;

  // an order may be inserted again once its entry has aged out, judged from the keys sent
  std::vector<const kltm::Record *> sent;
  for (const auto &record : env.model.records)
    if (env.model.record_enabled(record)) sent.push_back(&record);
  auto aged_out = [&](size_t before, size_t now) {
    if (now >= sent.size()) return false;
    u32 age = (u32)((sent[now]->key >> 10) - (sent[before]->key >> 10)) & 0x3FFFFF;
    return age < 0x200000 && age > env.cfg.order_age_limit;
  };
  for (size_t i = 0; i < host.size(); i++) {
    const HostRecord &r = host[i];
    // the time wraps at 2^64 ns, with the record's low 64 bits of it
    if (last_ts.count(r.port) && last_step[r.port] == r.step_cnt)
      c.check((int64_t)(r.ts - last_ts[r.port]) >= 0, "port %u timestamp decreased: %llu after %llu", r.port,
              (unsigned long long)r.ts, (unsigned long long)last_ts[r.port]);
    last_ts[r.port] = r.ts;
    last_step[r.port] = r.step_cnt;
    if (r.kind != kltm::KindOrder || r.ins == kltm::InsDuplicate) continue;
    auto seen = orders.find({r.session, r.ident});
    c.check(seen == orders.end() || aged_out(seen->second, i), "order %llu of session %u paired twice",
            (unsigned long long)r.ident, r.session);
    orders[{r.session, r.ident}] = i;
  }
}

struct TrafficOptions {
  bool absolute = false;  // pcap times count from the reset release
  std::function<void(Env &)> tune;
  std::function<void(Env &)> during;
  std::function<void(Env &, std::vector<HostRecord> &)> extra;
  u64 limit = 3000000;
  u64 settle = 0;  // extra cycles for a scan and snapshot still running
  bool markers = false;  // assert the marker target over the run
};

void traffic_test(Env &env, const std::string &case_name, const TrafficOptions &options = TrafficOptions()) {
  if (options.tune) options.tune(env);
  bring_up(env);
  u64 start = options.absolute ? env.model.cycle0 : env.traffic_start;
  probe_log.clear();
  load_case(*env.h, case_name, env.test, env.seed, start);
  if (options.during) options.during(env);
  drain(env, options.limit);
  if (options.settle) {
    env.h->run(options.settle);
    drain(env, options.limit);
  }
  run_model(env);
  std::vector<HostRecord> host;
  compare_records(env, host);
  compare_counters(env);
  check_invariants(env, host);
  compare_live_stats(env, std::min(6u, env.cfg.num_streams));
  compare_alarms(env);
  std::vector<ScanRow> rows;
  u64 marker_checks = 0, marker_misses = 0;
  if (compare_snapshots(*env.h, env.model, env.cfg.num_streams, rows, marker_checks, marker_misses)) {
    compare_results(env, 8);
    numpy_check(env, host, rows);
    std::printf("marker misses: %llu of %llu interval ends\n", (unsigned long long)marker_misses,
                (unsigned long long)marker_checks);
  }
  if (options.markers) check_markers(env.check, marker_checks, marker_misses);
  if (options.extra) options.extra(env, host);
}

// cycle of the last byte of a message, from its frame and byte offset
u64 last_byte_cycle(const kltm::WireFrame &frame, size_t last_byte) {
  return frame.cycle + ((frame.lane4 ? 4 : 0) + 8 + last_byte) / 8;
}

void test_pow2(Env &env) {
  TrafficOptions options;
  options.tune = [](Env &e) { e.cfg.incr = 4ull << 32; };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    const unsigned expected_bins[] = {65, 97, 129, 193, 257, 321, 385, 513};
    unsigned index = 0;
    for (const HostRecord &r : host) {
      if (!r.meas_valid || r.stream != StreamAb) continue;
      if (index < 8)
        e.check.check(r.bin == expected_bins[index], "power of two %u ns in bin %u, expected %u", 4u << index, r.bin,
                      expected_bins[index]);
      index++;
    }
    e.check.check(index == 11, "%u A/B measurements, expected 11", index);
  };
  traffic_test(env, "pow2", options);
}

void test_seq_wrap(Env &env) {
  TrafficOptions options;
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    unsigned orders = 0;
    for (const HostRecord &r : host) {
      if (r.kind != kltm::KindOrder) continue;
      if (orders == 0)
        e.check.check(r.outcome == kltm::OutExpired && !r.meas_valid, "order citing the overwritten entry: %s",
                      kltm::outcome_name(r.outcome));
      else
        e.check.check(r.outcome == kltm::OutMeasured, "order citing the live entry: %s", kltm::outcome_name(r.outcome));
      orders++;
    }
    e.check.check(orders == 2, "%u order records, expected 2", orders);
  };
  traffic_test(env, "seq_wrap", options);
}

void test_negative_step(Env &env) {
  TrafficOptions options;
  options.during = [](Env &e) {
    // a step back by 50 us between the order and its ack
    TimeSample now = read_time(*e.h);
    i128 at = now.time + ((i128)12000 << 16);
    i128 offset = -((i128)50000 << 16);
    arm_step(*e.h, at, offset);
  };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    bool seen = false;
    for (const HostRecord &r : host) {
      if (r.kind != kltm::KindAck) continue;
      seen = true;
      e.check.check(r.outcome == kltm::OutNegative && r.meas_valid && r.stream == StreamOrderAck && r.bin == 0 &&
                        r.latency < 0 && r.step_cnt == 1,
                    "ack across the step: %s meas %d stream %u bin %u step count %u", kltm::outcome_name(r.outcome),
                    r.meas_valid, r.stream, r.bin, r.step_cnt);
    }
    e.check.check(seen, "no ack record");
    e.check.check(read_counter(*e.h, KLT_CNT_ORDER(KLT_CNT_ORDER_NEGATIVE)) == 1, "order negative counter");
  };
  traffic_test(env, "negative_step", options);
}

// register samples against the model

struct Poll {
  kltm::i64 cycle;  // time base cycle sampled
  u32 value;
};

void poll_until(Env &env, u32 addr, u64 until, std::vector<Poll> &polls) {
  Harness &h = *env.h;
  while (h.cycle < until) {
    u32 value = h.read32(addr);
    polls.push_back({env.model.tb_cycle(h.last_ar_cycle + 1), value});
  }
}

// accept the model's count of any of the last four cycles, because the depth of the status path is not specified
void check_polls(Env &env, const std::vector<Poll> &polls, const std::function<u32(kltm::i64)> &expected,
                 const char *name) {
  u64 wrong = 0;
  for (const Poll &poll : polls) {
    bool seen = false;
    for (kltm::i64 back = 0; back < 4 && !seen; back++) seen = poll.value == expected(poll.cycle - back);
    if (!seen && ++wrong <= 5)
      env.check.note("%s reads %u in cycle %lld, model %u", name, poll.value, (long long)poll.cycle,
                     expected(poll.cycle));
  }
  env.check.check(!polls.empty() && wrong == 0, "%s: %llu of %zu samples differ from the model", name,
                  (unsigned long long)wrong, polls.size());
}

// a slew that would make the increment negative: the time advances one unit per cycle
void test_slew_clamp(Env &env) {
  constexpr u32 SlewCycles = 30000;
  auto samples = std::make_shared<std::vector<TimeSample>>();
  auto clamped = std::make_shared<std::vector<Poll>>();
  TrafficOptions options;
  options.tune = [](Env &e) { e.cfg.incr = 0x40000000ull; };
  options.during = [samples, clamped](Env &e) {
    Harness &h = *e.h;
    TimeSample now = read_time(h);
    i128 at = now.time + ((i128)500 << 16);
    h.write32(KLT_TB_SLEW_OFFSET, (u32)-0x66666666);
    h.write32(KLT_TB_SLEW_CYCLES, SlewCycles);
    for (unsigned w = 0; w < 3; w++)
      h.write32(KLT_TB_SLEW_AT(w), (u32)(at >> (32 * w)) & (w == 2 ? 0xFFFFu : 0xFFFFFFFFu));
    h.write32(KLT_TB_ARM, KLT_TB_ARM_SLEW);

    // time and clamped count while the slew is active
    poll_until(e, KLT_TB_INCR_CLAMPED, h.cycle + 4000, *clamped);
    for (unsigned n = 0; n < 4; n++) {
      samples->push_back(read_time(h));
      h.run(5000);
    }
    poll_until(e, KLT_TB_INCR_CLAMPED, h.cycle + 12000, *clamped);
  };
  options.extra = [samples, clamped](Env &e, std::vector<HostRecord> &host) {
    const kltm::Model &m = e.model;
    if (!e.check.check(!m.slews.empty() && m.slews.front().fire, "model has no slew")) return;
    for (size_t n = 1; n < samples->size(); n++) {
      i128 moved = (*samples)[n].time - (*samples)[n - 1].time;
      e.check.check(moved >= 0 && moved <= 1, "time moved %lld/65536 ns over %u columns under the slew",
                    (long long)moved, (*samples)[n].tap - (*samples)[n - 1].tap);
    }
    unsigned zero = 0;
    for (const HostRecord &r : host) zero += r.outcome == kltm::OutMeasured && r.latency == 0;
    e.check.check(zero > 0, "no A/B pair measured at zero under the slew");
    std::printf("slew fires in cycle %llu, %u pairs measured at zero\n", (unsigned long long)m.slews.front().fire, zero);

    // every slewed cycle is clamped
    kltm::i64 fire = (kltm::i64)m.slews.front().fire;
    u64 model_total = m.incr_clamped(fire + SlewCycles + 10);
    e.check.check(model_total == SlewCycles && m.incr_clamped(fire) == 0, "model clamps %llu cycles, the slew lasts %u",
                  (unsigned long long)model_total, SlewCycles);
    check_polls(e, *clamped, [&m](kltm::i64 n) { return (u32)m.incr_clamped(n); }, "TB_INCR_CLAMPED");
    u32 total = e.h->read32(KLT_TB_INCR_CLAMPED);
    u64 expected = m.incr_clamped(m.tb_cycle(e.h->last_ar_cycle + 1));
    e.check.check(total == expected, "TB_INCR_CLAMPED %u at the end, model %llu", total, (unsigned long long)expected);
  };
  traffic_test(env, "slew_clamp", options);
}

void check_swap(Env &env, std::vector<HostRecord> &host, unsigned min_intervals);

// a step that lands shortly before a boundary must not delay it
void test_step_boundary(Env &env) {
  TrafficOptions options;
  options.absolute = true;
  options.settle = 40000;
  options.during = [](Env &e) {
    arm_step(*e.h, (i128)999800 << 16, (i128)50 << 16);
  };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    check_swap(e, host, 1);
    const kltm::Model &m = e.model;
    if (!e.check.check(!m.steps.empty() && m.steps.front().fire && !m.boundary_cycles.empty(),
                       "model has no step or no boundary"))
      return;

    // on time: the first cycle whose time is at or past 1 ms
    i128 boundary = (i128)1000000 << 16;
    kltm::i64 fired = m.boundary_cycles.front();
    i128 time_at = m.now(fired);
    kltm::i64 visible = (kltm::i64)m.steps.front().fire + kltm::TimeLag + 1;
    std::printf("step visible in cycle %lld, boundary in cycle %lld, %lld cycles later\n", (long long)visible,
                (long long)fired, (long long)(fired - visible));
    e.check.check(fired - visible < 133, "the boundary comes %lld cycles after the step, not inside its computation",
                  (long long)(fired - visible));
    e.check.check(time_at >= boundary && m.now(fired - 1) < boundary, "model boundary not in the first cycle past 1 ms");

    auto beats = read_ring(*e.h, KLT_RING_SNAPSHOTS);
    if (!e.check.check(!beats.empty(), "no snapshot")) return;
    i128 end_time = (i128)beats.front().field(144, 64);
    e.check.check(end_time >= boundary && end_time < boundary + (((i128)m.cfg.incr >> 16) + 1),
                  "interval 0 ends at %.3f ns, the first cycle past 1 ms is at %.3f ns", (double)end_time / 65536.0,
                  (double)time_at / 65536.0);
    e.check.check(e.h->read32(KLT_TB_STEP_COUNT) == 1, "step count %u", e.h->read32(KLT_TB_STEP_COUNT));
  };
  traffic_test(env, "step_boundary", options);
}

// the time advanced per cycle at the configured increment, 64.16
i128 rate_of(const Env &env) { return (i128)(env.cfg.incr >> 16); }

// harness cycle in which the time reaches ns at the configured increment
u64 cycle_at(Env &env, i128 ns) {
  TimeSample sample = read_time(*env.h);
  u64 sampled = sample.read_cycle + 1;
  i128 rate = (i128)(env.cfg.incr >> 16);
  i128 remaining = (ns << 16) - sample.time;
  return remaining <= 0 ? sampled : sampled + (u64)((remaining + rate - 1) / rate);
}

void run_to(Env &env, u64 cycle) {
  env.check.check(cycle > env.h->cycle, "cycle %llu already passed, the test is at %llu", (unsigned long long)cycle,
                  (unsigned long long)env.h->cycle);
  if (cycle > env.h->cycle) env.h->run(cycle - env.h->cycle);
}

// first time base cycle from which the model's time is at or past ns
kltm::i64 reaching(const kltm::Model &m, kltm::i64 from, i128 ns) {
  i128 target = ns << 16;
  if (m.now(from) >= target) return from;
  kltm::i64 low = from, high = from + 1;
  while (m.now(high) < target) {
    low = high;
    high = from + 2 * (high - from);
  }
  while (high - low > 1) {
    kltm::i64 mid = low + (high - low) / 2;
    if (m.now(mid) >= target)
      high = mid;
    else
      low = mid;
  }
  return high;
}

// end time of the first finished interval
i128 first_snapshot_end(Env &env) {
  auto beats = read_ring(*env.h, KLT_RING_SNAPSHOTS);
  if (!env.check.check(!beats.empty(), "no snapshot")) return -1;
  return (i128)beats.front().field(144, 64);
}

// first time base cycle with the time at ns, at the reset increment and without steps
kltm::i64 plain_reaching(Env &env, i128 ns) {
  kltm::Model plain;
  plain.cycle0 = env.model.cycle0;
  return reaching(plain, 0, ns);
}

// a write whose value the time base sees from cycle c, two cycles after the handshake
bool write_for_cycle(Env &env, u32 addr, u32 data, kltm::i64 cycle) {
  Harness &h = *env.h;
  u64 before = h.cycle;
  h.write32(KLT_SCRATCH, 0);
  u64 delay = h.write_log.back().cycle - before;
  u64 handshake = env.model.cycle0 + (u64)cycle - 2;
  run_to(env, handshake - delay);
  h.write32(addr, data);
  return env.check.check(h.write_log.back().cycle == handshake, "write to 0x%04x in cycle %llu, meant for %llu", addr,
                         (unsigned long long)h.write_log.back().cycle, (unsigned long long)handshake);
}

// new lengths: one ahead of its first multiple, one with an old boundary inside its lead, one a cycle too late
void test_interval_lead(Env &env) {
  struct Request {
    i128 multiple_ns;
    u32 length;
    kltm::i64 lead;  // cycles from the request to the first cycle at the multiple
  };
  static const Request requests[3] = {
      {60000, 60000, kltm::LengthLead + 20}, {120000, 50000, 60}, {210000, 70000, kltm::LengthLead}};
  static const i128 watched[] = {60000, 120000, 150000, 200000, 210000, 250000, 280000};
  auto requested = std::make_shared<std::vector<kltm::i64>>();
  auto polls = std::make_shared<std::vector<Poll>>();
  TrafficOptions options;
  options.absolute = true;
  options.during = [=](Env &e) {
    constexpr u64 Window = 250;
    size_t next = 0;
    for (i128 ns : watched) {
      kltm::i64 reached = plain_reaching(e, ns);
      u64 harness_reached = e.model.cycle0 + (u64)reached;
      poll_until(e, KLT_TB_BOUNDARIES_SKIPPED, harness_reached - Window, *polls);
      if (next < 3 && requests[next].multiple_ns == ns) {
        kltm::i64 cycle = reached - requests[next].lead;
        poll_until(e, KLT_TB_BOUNDARIES_SKIPPED, e.model.cycle0 + cycle - 20, *polls);
        write_for_cycle(e, KLT_TB_INTERVAL_LO, requests[next].length, cycle);
        requested->push_back(cycle);
        next++;
      }
      poll_until(e, KLT_TB_BOUNDARIES_SKIPPED, harness_reached + Window, *polls);
    }
  };
  options.extra = [=](Env &e, std::vector<HostRecord> &host) {
    const kltm::Model &m = e.model;
    check_swap(e, host, 1);
    if (!e.check.check(requested->size() == 3, "%zu of 3 lengths written", requested->size())) return;

    // each length takes effect after the lead
    for (size_t n = 0; n < 3; n++) {
      bool found = false;
      for (const kltm::LengthSwitch &item : m.switches)
        found = found || (item.cycle == (*requested)[n] + kltm::LengthLead && item.length == requests[n].length);
      e.check.check(found, "model has no switch to %u ns in cycle %lld", requests[n].length,
                    (long long)((*requested)[n] + kltm::LengthLead));
      std::printf("length %u ns requested in cycle %lld, the time reaches %lld ns in cycle %lld\n",
                  requests[n].length, (long long)(*requested)[n], (long long)requests[n].multiple_ns,
                  (long long)reaching(m, 0, requests[n].multiple_ns));
    }

    // on time at 60 us, then skipped by the spacing rule at 120, 150, 200 and 280 us, never at 210 or 250 us
    if (!e.check.check(!m.boundary_cycles.empty(), "model has no boundary")) return;
    kltm::i64 first = reaching(m, 0, 60000);
    e.check.check(m.boundary_cycles.front() == first, "model boundary in cycle %lld, the time reaches 60 us in %lld",
                  (long long)m.boundary_cycles.front(), (long long)first);
    const i128 skipped_ns[4] = {120000, 150000, 200000, 280000};
    e.check.check(m.skipped_cycles.size() >= 4, "model skips %zu boundaries", m.skipped_cycles.size());
    for (size_t n = 0; n < 4 && n < m.skipped_cycles.size(); n++) {
      kltm::i64 want = reaching(m, 0, skipped_ns[n]);
      e.check.check(m.skipped_cycles[n] == want,
                    "model skips boundary %zu in cycle %lld, the time reaches %lld ns in %lld", n,
                    (long long)m.skipped_cycles[n], (long long)skipped_ns[n], (long long)want);
    }
    i128 end_time = first_snapshot_end(e);
    e.check.check(end_time == m.now(first), "interval 0 ends at %.3f ns, model %.3f ns", (double)end_time / 65536.0,
                  (double)m.now(first) / 65536.0);
    check_polls(e, *polls, [&m](kltm::i64 n) { return (u32)m.skipped_by(n); }, "TB_BOUNDARIES_SKIPPED");
  };
  traffic_test(env, "interval_lead", options);
}

// a length requested in the last cycle that still makes 60 us its first boundary
void test_interval_edge(Env &env) {
  auto requested = std::make_shared<kltm::i64>(-1);
  TrafficOptions options;
  options.absolute = true;
  options.settle = 40000;
  options.during = [=](Env &e) {
    kltm::i64 cycle = plain_reaching(e, 60000) - kltm::LengthLead - 1;
    if (write_for_cycle(e, KLT_TB_INTERVAL_LO, 60000, cycle)) *requested = cycle;
  };
  options.extra = [=](Env &e, std::vector<HostRecord> &host) {
    const kltm::Model &m = e.model;
    check_swap(e, host, 1);
    if (!e.check.check(*requested >= 0 && !m.boundary_cycles.empty(), "no request or no model boundary")) return;

    // the time reaches 60 us in the cycle after the switch, and the new schedule compares from the one after that
    kltm::i64 switched = *requested + kltm::LengthLead;
    kltm::i64 reached = reaching(m, 0, 60000);
    e.check.check(reached == switched + 1 && m.now(switched) < ((i128)60000 << 16),
                  "60 us reached in cycle %lld, the switch is in %lld", (long long)reached, (long long)switched);
    e.check.check(m.boundary_cycles.front() == switched + 2, "model boundary in cycle %lld, expected %lld",
                  (long long)m.boundary_cycles.front(), (long long)(switched + 2));
    i128 end_time = first_snapshot_end(e);
    e.check.check(end_time == m.now(switched + 2), "interval 0 ends at %.3f ns, model %.3f ns",
                  (double)end_time / 65536.0, (double)m.now(switched + 2) / 65536.0);
  };
  traffic_test(env, "interval_lead", options);
}

// a length so short that the time passes both multiples computed ahead, which leaves the serial computation
void test_interval_serial(Env &env) {
  constexpr u32 Length = 100;
  auto requested = std::make_shared<kltm::i64>(-1);
  auto polls = std::make_shared<std::vector<Poll>>();
  TrafficOptions options;
  options.absolute = true;
  options.during = [=](Env &e) {
    kltm::i64 cycle = plain_reaching(e, 50000);
    if (write_for_cycle(e, KLT_TB_INTERVAL_LO, Length, cycle)) *requested = cycle;
    poll_until(e, KLT_TB_BOUNDARIES_SKIPPED, e.h->cycle + 2000, *polls);
    e.h->run(8000);
    poll_until(e, KLT_TB_BOUNDARIES_SKIPPED, e.h->cycle + 1000, *polls);
  };
  options.extra = [=](Env &e, std::vector<HostRecord> &host) {
    const kltm::Model &m = e.model;
    check_swap(e, host, 1);
    if (!e.check.check(*requested >= 0 && !m.boundary_cycles.empty(), "no request or no model boundary")) return;

    kltm::i64 switched = *requested + kltm::LengthLead;
    i128 ahead = ((m.now(*requested) >> 16) / Length + 1) * Length;
    e.check.check(ahead + Length <= (m.now(switched) >> 16), "a multiple computed ahead still lies above the time");
    kltm::i64 expected = switched + kltm::SerialCycles;
    e.check.check(m.boundary_cycles.front() == expected, "model boundary in cycle %lld, expected %lld",
                  (long long)m.boundary_cycles.front(), (long long)expected);
    i128 end_time = first_snapshot_end(e);
    e.check.check(end_time == m.now(expected), "interval 0 ends at %.3f ns, model %.3f ns", (double)end_time / 65536.0,
                  (double)m.now(expected) / 65536.0);
    check_polls(e, *polls, [&m](kltm::i64 n) { return (u32)m.skipped_by(n); }, "TB_BOUNDARIES_SKIPPED");
    e.check.check(m.skipped_by(polls->empty() ? 0 : polls->back().cycle) > 200, "model skips %llu boundaries",
                  (unsigned long long)m.skipped_by(polls->empty() ? 0 : polls->back().cycle));
  };
  traffic_test(env, "interval_lead", options);
}

// steps armed inside the hold of their time, with their time reached, and just after a length switch
void test_step_late(Env &env) {
  constexpr i128 Multiple = 100000;
  auto arms = std::make_shared<std::vector<kltm::i64>>();
  auto ats = std::make_shared<std::vector<i128>>();
  auto requested = std::make_shared<kltm::i64>(-1);
  auto status = std::make_shared<std::vector<Poll>>();
  auto skips = std::make_shared<std::vector<Poll>>();
  auto times = std::make_shared<std::vector<TimeSample>>();
  TrafficOptions options;
  options.absolute = true;
  options.settle = 40000;
  options.during = [=](Env &e) {
    Harness &h = *e.h;
    auto armed = [&] { arms->push_back(e.model.tb_cycle(h.write_log.back().cycle + 2)); };

    // 250 ns ahead, +2 us
    run_to(e, cycle_at(e, 50000));
    times->push_back(read_time(h));
    ats->push_back(times->back().time + ((i128)250 << 16));
    arm_step(h, ats->back(), (i128)2000 << 16);
    armed();
    poll_until(e, KLT_TB_STATUS, h.cycle + 250, *status);
    times->push_back(read_time(h));

    // 1 us in the past, +1 us
    h.run(1500);
    ats->push_back(read_time(h).time - ((i128)1000 << 16));
    arm_step(h, ats->back(), (i128)1000 << 16);
    armed();
    poll_until(e, KLT_TB_STATUS, h.cycle + 250, *status);
    times->push_back(read_time(h));

    // 10 us intervals 2.5 us before a multiple, then a step at 1 us to 60 cycles short of 100 us
    h.run(1500);
    TimeSample now = read_time(h);
    i128 multiple = ((now.time >> 16) / 10000 + 2) * 10000;
    u64 write_at = cycle_at(e, multiple - 2500) - 2;
    i128 rate = (i128)(e.cfg.incr >> 16);
    u64 visible = write_at + 2 + kltm::LengthLead + kltm::StepHold + kltm::TimeLag + 1;
    i128 predicted = now.time + (i128)(visible - (now.read_cycle + 1)) * rate;
    i128 offset = ((Multiple << 16) - 60 * rate) - predicted;
    for (unsigned w = 0; w < 3; w++) {
      h.write32(KLT_TB_STEP_OFFSET(w), (u32)(offset >> (32 * w)) & (w == 2 ? 0xFFFFu : 0xFFFFFFFFu));
      h.write32(KLT_TB_STEP_AT(w), (u32)(((i128)1000 << 16) >> (32 * w)) & (w == 2 ? 0xFFFFu : 0xFFFFFFFFu));
    }
    run_to(e, write_at);
    h.write32(KLT_TB_INTERVAL_LO, 10000);
    *requested = e.model.tb_cycle(h.write_log.back().cycle + 2);
    run_to(e, write_at + 40);
    h.write32(KLT_TB_ARM, KLT_TB_ARM_STEP);
    armed();
    poll_until(e, KLT_TB_STATUS, h.cycle + kltm::LengthLead + kltm::StepHold, *status);
    poll_until(e, KLT_TB_BOUNDARIES_SKIPPED, h.cycle + 250, *skips);
    times->push_back(read_time(h));
  };
  options.extra = [=](Env &e, std::vector<HostRecord> &) {
    const kltm::Model &m = e.model;
    if (!e.check.check(arms->size() == 3 && m.steps.size() == 3 && *requested >= 0, "%zu arms, model %zu steps",
                       arms->size(), m.steps.size()))
      return;

    // the first two fire 135 cycles after their arm, the third 135 cycles after the switch
    kltm::i64 switched = *requested + kltm::LengthLead;
    const kltm::i64 holds[3] = {(*arms)[0], (*arms)[1], switched};
    for (size_t n = 0; n < 3; n++) {
      const kltm::Step &step = m.steps[n];
      e.check.check((kltm::i64)step.fire == holds[n] + kltm::StepHold && step.hold == holds[n],
                    "step %zu armed in cycle %lld fires in cycle %llu, expected %lld", n, (long long)(*arms)[n],
                    (unsigned long long)step.fire, (long long)(holds[n] + kltm::StepHold));
      std::printf("step %zu armed in cycle %lld, fires in cycle %llu\n", n, (long long)(*arms)[n],
                  (unsigned long long)step.fire);
    }
    e.check.check(m.now((*arms)[0]) < (*ats)[0] && m.now((*arms)[0] + kltm::StepHold) >= (*ats)[0],
                  "first step's time is not inside its hold");
    e.check.check(m.now((*arms)[1]) >= (*ats)[1], "second step's time not reached at its arm");
    e.check.check((*arms)[2] < switched, "third step armed in cycle %lld, not before the switch in %lld",
                  (long long)(*arms)[2], (long long)switched);
    for (const TimeSample &sample : *times) {
      kltm::i64 cycle = m.tb_cycle(sample.read_cycle + 1);
      e.check.check(sample.time == m.now(cycle), "TB_TIME %.3f ns in cycle %lld, model %.3f ns",
                    (double)sample.time / 65536.0, (long long)cycle, (double)m.now(cycle) / 65536.0);
    }
    check_polls(e, *status, [&m](kltm::i64 n) {
      u32 pending = 0;
      for (const kltm::Step &step : m.steps)
        pending |= n > m.tb_cycle(step.arm_cycle) && n < (kltm::i64)step.fire;
      return pending;
    }, "TB_STATUS.STEP_PENDING");
    e.check.check(e.h->read32(KLT_TB_STEP_COUNT) == 3, "TB_STEP_COUNT %u", e.h->read32(KLT_TB_STEP_COUNT));

    // the step carries the time past the 10 us schedule's boundary, and 100 us comes on time
    kltm::i64 visible = (kltm::i64)m.steps[2].fire + kltm::TimeLag + 1;
    if (!e.check.check(!m.boundary_cycles.empty() && !m.skipped_cycles.empty(), "model has no boundary")) return;
    e.check.check(m.boundary_cycles.front() == visible, "first boundary in cycle %lld, the step is visible in %lld",
                  (long long)m.boundary_cycles.front(), (long long)visible);
    kltm::i64 on_time = reaching(m, visible, Multiple);
    e.check.check(m.skipped_cycles.front() == on_time && on_time < visible + kltm::SerialCycles,
                  "100 us boundary in cycle %lld, the time reaches it in %lld, the step is visible in %lld",
                  (long long)m.skipped_cycles.front(), (long long)on_time, (long long)visible);
    std::printf("third step visible in cycle %lld at %.3f ns, 100 us reached %lld cycles later\n", (long long)visible,
                (double)m.now(visible) / 65536.0, (long long)(on_time - visible));
    i128 end_time = first_snapshot_end(e);
    e.check.check(end_time == m.now(visible), "interval 0 ends at %.3f ns, model %.3f ns", (double)end_time / 65536.0,
                  (double)m.now(visible) / 65536.0);
    check_polls(e, *skips, [&m](kltm::i64 n) { return (u32)m.skipped_by(n); }, "TB_BOUNDARIES_SKIPPED");
  };
  traffic_test(env, "step_late", options);
}

// the time base across the 2^64 ns wrap: a step to 40 us before it, a 100 us length whose
// first boundary is the wrap itself, and a step scheduled at 20 us after the wrap
void test_time_wrap(Env &env) {
  const i128 Wrap = (i128)1 << 80;  // 2^64 ns in 64.16
  auto arms = std::make_shared<std::vector<kltm::i64>>();
  auto status = std::make_shared<std::vector<Poll>>();
  auto skips = std::make_shared<std::vector<Poll>>();
  auto times = std::make_shared<std::vector<TimeSample>>();
  TrafficOptions options;
  options.settle = 40000;
  options.tune = [](Env &e) { e.cfg.interval_len = 0; };
  options.during = [=](Env &e) {
    Harness &h = *e.h;
    auto cycle_of = [&](u64 ns) { return e.traffic_start + ns * 100 / 256; };
    auto armed = [&] { arms->push_back(e.model.tb_cycle(h.write_log.back().cycle + 2)); };
    i128 rate = (i128)(e.cfg.incr >> 16);

    // first step, at the time of traffic plus 20 us, to 40 us short of the wrap
    run_to(e, cycle_of(1000));
    TimeSample now = read_time(h);
    i128 at = now.time + (i128)(cycle_of(20000) - (now.read_cycle + 1)) * rate;
    arm_step(h, at, (Wrap - ((i128)40000 << 16)) - at);
    armed();

    // 100 us intervals, requested after the step, so that the first multiple is the wrap
    run_to(e, cycle_of(25000));
    h.write32(KLT_TB_INTERVAL_LO, 100000);
    run_to(e, cycle_of(40000));
    times->push_back(read_time(h));

    // second step, armed before the wrap for 20 us after it, +30 us
    run_to(e, cycle_of(45000));
    arm_step(h, (i128)20000 << 16, (i128)30000 << 16);
    armed();
    poll_until(e, KLT_TB_STATUS, cycle_of(50000), *status);
    run_to(e, cycle_of(70000));
    times->push_back(read_time(h));
    run_to(e, cycle_of(78000));
    poll_until(e, KLT_TB_STATUS, cycle_of(82000), *status);
    times->push_back(read_time(h));

    // the multiple after the wrap comes too soon and is skipped
    run_to(e, cycle_of(126000));
    poll_until(e, KLT_TB_BOUNDARIES_SKIPPED, cycle_of(134000), *skips);
  };
  options.extra = [=](Env &e, std::vector<HostRecord> &host) {
    const kltm::Model &m = e.model;
    if (!e.check.check(arms->size() == 2 && m.steps.size() == 2 && m.steps[0].fire && m.steps[1].fire,
                       "%zu arms, model %zu steps", arms->size(), m.steps.size()))
      return;

    // the model's own schedule: the wrap is the one boundary, the second step fires past it
    if (!e.check.check(m.boundary_cycles.size() == 1, "model boundaries %zu, expected the wrap only",
                       m.boundary_cycles.size()))
      return;
    kltm::i64 wrap = m.boundary_cycles.front();
    e.check.check(m.now(wrap) < rate_of(e) && m.now(wrap - 1) >= Wrap - rate_of(e),
                  "model boundary at %.3f ns, not the first cycle past the wrap", (double)m.now(wrap) / 65536.0);
    kltm::i64 second = (kltm::i64)m.steps[1].fire;
    e.check.check(second > wrap && m.now(second) >= ((i128)20000 << 16) && m.now(second - 1) < ((i128)20000 << 16),
                  "model fires the second step at %.3f ns", (double)m.now(second) / 65536.0);
    e.check.check(!m.skipped_cycles.empty() && m.now(m.skipped_cycles.front()) >= ((i128)100000 << 16) &&
                      m.now(m.skipped_cycles.front() - 1) < ((i128)100000 << 16),
                  "model skips no boundary at 100 us after the wrap");

    // the block against the model
    for (const TimeSample &sample : *times) {
      i128 want = m.now(m.tb_cycle(sample.read_cycle + 1));
      e.check.check(sample.time == want, "TB_TIME %.3f ns, model %.3f ns", (double)sample.time / 65536.0,
                    (double)want / 65536.0);
    }
    check_polls(e, *status, [&m](kltm::i64 n) {
      bool pending = false;
      for (const kltm::Step &step : m.steps)
        pending |= n > m.tb_cycle(step.arm_cycle) && n < (kltm::i64)step.fire;
      return pending ? KLT_TB_STATUS_STEP_PENDING : 0u;
    }, "TB_STATUS");
    check_polls(e, *skips, [&m](kltm::i64 n) { return (u32)m.skipped_by(n); }, "TB_BOUNDARIES_SKIPPED");
    e.check.check(e.h->read32(KLT_TB_STEP_COUNT) == 2, "step count %u", e.h->read32(KLT_TB_STEP_COUNT));
    check_swap(e, host, 1);

    // pairs across the wrap, measured in the interval of their key
    unsigned across = 0;
    for (const kltm::Record &r : m.records)
      if (r.outcome == kltm::OutMeasured && r.ts < r.latency) across++;
    std::printf("measurements that start before the wrap and close after it: %u\n", across);
    e.check.check(across >= 2, "%u measurements cross the wrap", across);
  };
  traffic_test(env, "time_wrap", options);
}

// a second live request while the first is outstanding is refused
void test_live_refused(Env &env) {
  TrafficOptions options;
  options.extra = [](Env &e, std::vector<HostRecord> &) {
    Harness &h = *e.h;
    const kltm::Interval &interval = e.model.intervals.back();
    auto count_of = [&](unsigned stream) {
      auto found = interval.streams.find(stream);
      return found == interval.streams.end() ? (u64)0 : found->second.stats.count;
    };
    e.check.check(count_of(StreamAb) != count_of(StreamBLeads), "streams %u and %u both count %llu", StreamAb,
                  StreamBLeads, (unsigned long long)count_of(StreamAb));
    h.write32(KLT_IRQ_ENABLE, KLT_IRQ_LIVE_DONE);
    h.write32(KLT_IRQ_STATUS, KLT_IRQ_LIVE_DONE);

    h.write32(KLT_LIVE_REQ, StreamAb);
    h.write32(KLT_LIVE_REQ, StreamBLeads);
    u32 status = h.read32(KLT_LIVE_STATUS);
    e.check.check(status == (KLT_LIVE_STATUS_BUSY | KLT_LIVE_STATUS_REFUSED),
                  "LIVE_STATUS 0x%x after a second request while busy", status);
    bool done = h.run_until([&] { return (h.read32(KLT_LIVE_STATUS) & KLT_LIVE_STATUS_DONE) != 0; }, 2000);
    if (!e.check.check(done, "first live request never answered")) return;
    status = h.read32(KLT_LIVE_STATUS);
    e.check.check(status == (KLT_LIVE_STATUS_DONE | KLT_LIVE_STATUS_REFUSED), "LIVE_STATUS 0x%x after the answer",
                  status);
    u32 count = h.read32(KLT_LIVE_COUNT);
    e.check.check(count == count_of(StreamAb), "LIVE_COUNT %u, stream %u has %llu", count, StreamAb,
                  (unsigned long long)count_of(StreamAb));

    // one answer only
    e.check.check(h.read32(KLT_IRQ_STATUS) & KLT_IRQ_LIVE_DONE, "LIVE_DONE not raised");
    h.write32(KLT_IRQ_STATUS, KLT_IRQ_LIVE_DONE);
    h.run(2000);
    e.check.check(!(h.read32(KLT_IRQ_STATUS) & KLT_IRQ_LIVE_DONE), "a second LIVE_DONE for the refused request");
    e.check.check(h.read32(KLT_LIVE_STATUS) == status && h.read32(KLT_LIVE_COUNT) == count,
                  "live registers changed after the answer");

    // the next accepted request clears REFUSED
    h.write32(KLT_LIVE_REQ, StreamBLeads);
    status = h.read32(KLT_LIVE_STATUS);
    e.check.check(status == KLT_LIVE_STATUS_BUSY, "LIVE_STATUS 0x%x after an accepted request", status);
    done = h.run_until([&] { return (h.read32(KLT_LIVE_STATUS) & KLT_LIVE_STATUS_DONE) != 0; }, 2000);
    if (!e.check.check(done, "third live request never answered")) return;
    e.check.check(h.read32(KLT_LIVE_STATUS) == KLT_LIVE_STATUS_DONE, "LIVE_STATUS 0x%x after the third answer",
                  h.read32(KLT_LIVE_STATUS));
    e.check.check(h.read32(KLT_LIVE_COUNT) == count_of(StreamBLeads), "LIVE_COUNT %u, stream %u has %llu",
                  h.read32(KLT_LIVE_COUNT), StreamBLeads, (unsigned long long)count_of(StreamBLeads));
  };
  traffic_test(env, "single_ab", options);
}

void test_order_before_b(Env &env) {
  TrafficOptions options;
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    bool order_seen = false, b_seen = false;
    for (const HostRecord &r : host) {
      if (r.kind == kltm::KindOrder) {
        order_seen = true;
        e.check.check(r.outcome == kltm::OutMeasured && r.meas_valid && r.stream == StreamTickToTrade,
                      "order before the B copy: %s", kltm::outcome_name(r.outcome));
      }
      if (r.kind == kltm::KindUpdate && r.line_b) {
        b_seen = true;
        e.check.check(r.outcome == kltm::OutMeasured, "late B copy: %s", kltm::outcome_name(r.outcome));
      }
    }
    e.check.check(order_seen && b_seen, "order or B copy missing from the records");
  };
  traffic_test(env, "order_before_b", options);
}

// latency of every binned measurement: last byte of the closing message at its port
// to the alarm decision, two cycles after the HupdUpdate of the measurement
void check_latency(Env &env, long long limit) {
  Harness &h = *env.h;
  Checker &c = env.check;
  const kltm::Model &m = env.model;
  std::map<std::pair<int, u64>, const kltm::WireFrame *> frames;
  for (const auto &frame : h.sent) frames[{frame.port, 2 * (frame.cycle - m.cycle0) + frame.lane4}] = &frame;

  std::map<long long, u64> spread;
  std::map<u64, long long> latency_of;
  u64 unseen = 0, unplaced = 0;
  for (const auto &meas : m.measurements) {
    auto seen = probe_seen().update_cycle.find((u32)meas.msg_idx);
    if (seen == probe_seen().update_cycle.end()) {
      if (++unseen <= 5) c.note("no histogram update for message %llu", (unsigned long long)meas.msg_idx);
      continue;
    }
    const kltm::Event &event = m.events[meas.msg_idx];
    auto frame = frames.find({event.port, event.key});
    if (frame == frames.end()) {
      unplaced++;
      continue;
    }
    long long latency = (long long)seen->second + 2 - (long long)last_byte_cycle(*frame->second, event.last_byte);
    latency_of[meas.msg_idx] = latency;
    spread[latency]++;
  }
  c.check(!m.measurements.empty(), "no measurement to time");
  c.check(unseen == 0, "%llu of %zu measurements without a histogram update", (unsigned long long)unseen,
          m.measurements.size());
  c.check(unplaced == 0, "%llu measurements whose frame was not found", (unsigned long long)unplaced);
  c.check(probe_seen().repeated == 0, "%llu messages with two histogram updates", (unsigned long long)probe_seen().repeated);
  c.check(probe_seen().update_cycle.size() == m.measurements.size(), "%zu histogram updates, model %zu",
          probe_seen().update_cycle.size(), m.measurements.size());

  std::printf("measurement latency in cycles (last byte to alarm decision), %zu measurements:\n", latency_of.size());
  for (const auto &entry : spread) std::printf("  %4lld %8llu\n", entry.first, (unsigned long long)entry.second);
  long long worst = spread.empty() ? -1 : spread.rbegin()->first;
  long long best = spread.empty() ? -1 : spread.begin()->first;
  std::printf("measurement latency: minimum %lld, maximum %lld cycles\n", best, worst);
  c.check(best > 0 && worst <= limit, "measurement latency from %lld to %lld cycles, limit %lld", best, worst, limit);

  // each alarm pulse one cycle after its decision
  for (const kltm::Alarm &alarm : m.alarms) {
    auto update = probe_seen().update_cycle.find((u32)alarm.msg_idx);
    if (!c.check(update != probe_seen().update_cycle.end(), "alarm on message %llu without its update",
                 (unsigned long long)alarm.msg_idx))
      continue;
    bool pulsed = false;
    for (const auto &pulse : probe_seen().alarm_pulses)
      pulsed = pulsed || (pulse.first == alarm.stream * 4 + alarm.pct && pulse.second == update->second + 3);
    c.check(pulsed, "stream %u p%u: no alarm pulse three cycles after the update of message %llu", alarm.stream,
            alarm.pct, (unsigned long long)alarm.msg_idx);
    std::printf("alarm stream %u p%u at count %llu (message %llu): %lld cycles\n", alarm.stream, alarm.pct,
                (unsigned long long)alarm.count, (unsigned long long)alarm.msg_idx, latency_of[alarm.msg_idx]);
  }
  c.check(probe_seen().alarm_pulses.size() == m.alarms.size(), "%zu alarm pulses, model %zu alarms",
          probe_seen().alarm_pulses.size(), m.alarms.size());
}

void test_full_load(Env &env, const LoadSteps &steps = LoadSteps()) {
  TrafficOptions options;
  options.tune = [](Env &e) {
    e.h->memory.b_latency_min = 250;
    e.h->memory.b_latency_max = 250;
    for (unsigned n = 1; n < 8; n += 2) e.cfg.port[n].corr_ps = 100000;

    // alarms at the 3,000th sample and near the end of the run
    const u32 min_counts[3] = {3000, 5000, 5990};
    for (unsigned p = 0; p < 3; p++) {
      e.cfg.thresh[StreamAb][p] = {true, 0, 0, min_counts[p]};
      e.cfg.alarm_en[StreamAb][p] = true;
    }
  };
  options.during = [&steps](Env &e) {
    if (steps.ready) steps.ready(*e.h);
    e.h->write32(KLT_IRQ_ENABLE, KLT_IRQ_ALARM);
    e.h->irq_rises.clear();
    if (steps.traffic) steps.traffic(*e.h);
  };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    Harness &h = *e.h;
    for (unsigned s = 0; s < 8; s++)
      e.check.check(read_counter(h, KLT_CNT_HIST_DROP(s)) == 0, "histogram drops on stream %u", s);
    e.check.check(read_counter(h, KLT_CNT_MERGER_LATE) == 0, "late events at full load");
    check_message_accounting(h, e.check, e.model, host);

    // alarm latency: last byte of the message named by the first alarm record to the interrupt
    auto alarms = read_ring(h, KLT_RING_ALARMS);
    e.check.check(alarms.size() == 3, "%zu alarm records, expected 3", alarms.size());
    e.check.check(!h.irq_rises.empty(), "no alarm interrupt");
    if (alarms.empty() || h.irq_rises.empty()) return;
    u64 alarm_ts = alarms.front().field(124, 64);
    const kltm::Event *closing = nullptr;
    for (const auto &event : e.model.events)
      if ((u64)event.ts == alarm_ts) closing = &event;
    if (!e.check.check(closing != nullptr, "no message has the alarm's time")) return;
    const kltm::WireFrame *frame = nullptr;
    for (const auto &sent : h.sent)
      if (sent.port == closing->port && 2 * (sent.cycle - e.model.cycle0) + sent.lane4 == closing->key) frame = &sent;
    if (!e.check.check(frame != nullptr, "frame of the closing message not found")) return;
    u64 last = last_byte_cycle(*frame, closing->last_byte);
    long long latency = (long long)h.irq_rises.front() - (long long)last;
    std::printf("alarm latency: %lld cycles from the last message byte to irq_o\n", latency);
    e.check.check(latency > 0 && latency <= 96 + 2, "alarm latency %lld cycles", latency);

    // every measurement, the late alarms among them
    check_latency(e, 96);
    e.check.check(e.model.alarms.size() == 3 && e.model.alarms.back().msg_idx + 100 > e.model.events.size(),
                  "the last alarm is not near the end of the run");
  };
  traffic_test(env, "full_load", options);
  if (steps.done) steps.done(*env.h);
}

// host conversion of a live marker under full load, and a second request while it is busy

void test_conv_load(Env &env) {
  struct Request {
    u64 handshake = 0, done = 0;
    u32 lo = 0, hi = 0, flags = 0;
  };
  auto request = std::make_shared<Request>();
  TrafficOptions options;
  options.tune = [](Env &e) {
    e.h->memory.b_latency_min = 250;
    e.h->memory.b_latency_max = 250;
    for (unsigned n = 1; n < 8; n += 2) e.cfg.port[n].corr_ps = 100000;
  };
  options.during = [request](Env &e) {
    Harness &h = *e.h;
    h.write32(KLT_IRQ_ENABLE, KLT_IRQ_CONV_DONE);
    h.run(8000);
    h.irq_rises.clear();
    h.write32(KLT_CONV_REQ, (1u << KLT_CONV_REQ_PCT_SHIFT) | StreamAb);
    request->handshake = h.write_log.back().cycle;

    // a second request while the first is busy is refused and changes nothing else
    h.write32(KLT_CONV_REQ, (2u << KLT_CONV_REQ_PCT_SHIFT) | StreamAb);
    u32 status = h.read32(KLT_CONV_STATUS);
    e.check.check((status & KLT_CONV_STATUS_BUSY) && (status & KLT_CONV_STATUS_REFUSED) &&
                      !(status & KLT_CONV_STATUS_DONE),
                  "CONV_STATUS 0x%x after a request while busy", status);
    e.check.check((h.read32(KLT_CONV_REQ) & KLT_CONV_REQ_PCT_MASK) >> KLT_CONV_REQ_PCT_SHIFT == 1,
                  "CONV_REQ fields changed by the refused request");

    // DONE for every read whose AR handshake is 64 cycles or more after the request
    std::vector<std::pair<u64, u32>> polls;
    while (h.cycle < request->handshake + 70) {
      u32 value = h.read32(KLT_CONV_STATUS);
      polls.push_back({h.last_ar_cycle, value});
    }
    for (const auto &poll : polls)
      if (poll.first >= request->handshake + 64)
        e.check.check(poll.second & KLT_CONV_STATUS_DONE, "CONV_STATUS 0x%x read %llu cycles after the request",
                      poll.second, (unsigned long long)(poll.first - request->handshake));
    bool done = h.run_until([&] { return !h.irq_rises.empty(); }, 5000);
    if (!e.check.check(done, "no CONV_DONE interrupt within 5,000 cycles")) return;
    request->done = h.irq_rises.front();
    request->lo = h.read32(KLT_CONV_VALUE_LO);
    request->hi = h.read32(KLT_CONV_VALUE_HI);
    request->flags = h.read32(KLT_CONV_FLAGS);
    status = h.read32(KLT_CONV_STATUS);
    e.check.check((status & KLT_CONV_STATUS_DONE) && !(status & KLT_CONV_STATUS_BUSY) &&
                      (status & KLT_CONV_STATUS_REFUSED),
                  "CONV_STATUS 0x%x after DONE", status);

    // no second answer comes
    h.write32(KLT_IRQ_STATUS, KLT_IRQ_CONV_DONE);
    h.run(2000);
    e.check.check(!(h.read32(KLT_IRQ_STATUS) & KLT_IRQ_CONV_DONE), "an answer to the refused request");
  };
  options.extra = [request](Env &e, std::vector<HostRecord> &) {
    const kltm::Model &m = e.model;
    if (!request->done) return;
    long long delay = (long long)request->done - (long long)request->handshake;
    std::printf("host conversion: %lld cycles from the CONV_REQ handshake to irq_o\n", delay);

    // the histogram as the tracker saw it somewhere between the request and the answer
    std::vector<std::pair<u64, unsigned>> samples;
    for (const auto &meas : m.measurements) {
      if (meas.stream != StreamAb || meas.interval != 0) continue;
      auto seen = probe_seen().update_cycle.find((u32)meas.msg_idx);
      if (seen != probe_seen().update_cycle.end()) samples.push_back({seen->second, meas.bin});
    }
    std::sort(samples.begin(), samples.end());
    std::vector<u64> bins(kltm::NumBins, 0);
    u64 count = 0;
    size_t next = 0;
    while (next < samples.size() && samples[next].first < request->handshake) bins[samples[next++].second]++, count++;
    double value = (double)(((u64)(request->hi & KLT_CONV_VALUE_HI_MASK) << 32) | request->lo) / 65536.0;
    bool matched = false;
    double nearest = 0;
    for (;;) {
      kltm::PctResult want = kltm::percentile(bins, count, m.cfg.q[1]);
      if (std::fabs(value - want.value_ns) < std::fabs(value - nearest)) nearest = want.value_ns;
      matched = matched || (count > 0 && std::fabs(value - want.value_ns) <= 1e-3 * want.value_ns);
      if (next >= samples.size() || samples[next].first >= request->done) break;
      bins[samples[next++].second]++;
      count++;
    }
    e.check.check(request->flags == 0, "CONV_FLAGS 0x%x", request->flags);
    e.check.check(matched, "host conversion %.4f ns, model %.4f ns", value, nearest);
    std::printf("host conversion of stream 0 p1: %.4f ns, model %.4f ns\n", value, nearest);
  };
  traffic_test(env, "full_load", options);
}

// long frames of six-byte updates on some ports among full load on the others
constexpr unsigned CompactProfile = 2, CompactRuleA = 4, CompactRuleB = 5, CompactDport = 6002;
constexpr unsigned PerLongFrame = 245, LongFrameLength = 1522;

void long_frame_config(Env &env, u8 long_ports) {
  kltm::Profile compact = env.cfg.profiles[0];
  compact.first_offset = 2;
  compact.seq = {4, 2, true};
  compact.min_len = 6;
  env.cfg.profiles[CompactProfile] = compact;

  for (unsigned line = 0; line < 2; line++) {
    kltm::Rule rule = env.cfg.rules[line];
    rule.port_mask &= long_ports;
    rule.dport = CompactDport;
    rule.action.profile = CompactProfile;
    env.cfg.rules[line ? CompactRuleB : CompactRuleA] = rule;
  }
  for (unsigned n = 0; n < 8; n++)
    if ((long_ports >> n) & 1) env.cfg.port[n].max_len = LongFrameLength;
}

// long and short frames of each port as sent, against the front-end counts
struct PortFrames {
  std::array<u64, 8> long_frames{}, short_frames{};
};

PortFrames frames_sent(Env &env) {
  Harness &h = *env.h;
  PortFrames sent;
  for (const auto &frame : h.sent) {
    if (frame.bytes.size() == LongFrameLength)
      sent.long_frames[frame.port]++;
    else
      sent.short_frames[frame.port]++;
  }
  for (unsigned n = 0; n < 8; n++) {
    u64 total = sent.long_frames[n] + sent.short_frames[n];
    env.check.check(read_counter(h, KLT_CNT_FE(n, KLT_CNT_FE_FRAME)) == total, "port %u frame counter %u, sent %llu", n,
                    read_counter(h, KLT_CNT_FE(n, KLT_CNT_FE_FRAME)), (unsigned long long)total);
  }
  return sent;
}

void test_long_frame(Env &env, const std::string &case_name, u8 long_ports, u64 min_frames) {
  TrafficOptions options;
  options.tune = [=](Env &e) { long_frame_config(e, long_ports); };
  options.during = [](Env &e) {
    std::printf("traffic starts in cycle %llu\n", (unsigned long long)e.traffic_start);
  };
  options.extra = [=](Env &e, std::vector<HostRecord> &host) {
    Harness &h = *e.h;
    PortFrames sent = frames_sent(e);
    auto &frames = sent.long_frames;
    for (unsigned n = 0; n < 8; n++) {
      if (!((long_ports >> n) & 1)) continue;
      e.check.check(frames[n] >= min_frames, "%llu long frames sent on port %u", (unsigned long long)frames[n], n);
      u64 expected = PerLongFrame * frames[n] + sent.short_frames[n];
      u32 messages = read_counter(h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_MESSAGES));
      e.check.check(messages == expected, "port %u messages %u, expected %llu", n, messages,
                    (unsigned long long)expected);
    }

    // nothing late and nothing lost
    e.check.check(read_counter(h, KLT_CNT_MERGER_LATE) == 0, "late events: %u", read_counter(h, KLT_CNT_MERGER_LATE));
    e.check.check(read_counter(h, KLT_CNT_MERGER_SKEW_EXCLUDED) == 0, "skew exclusions: %u",
                  read_counter(h, KLT_CNT_MERGER_SKEW_EXCLUDED));
    for (unsigned n = 0; n < 8; n++) {
      u32 drops = read_counter(h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_FIFO_DROP));
      e.check.check(drops == 0, "port %u event FIFO drops: %u", n, drops);
      e.check.check(read_counter(h, KLT_CNT_FE(n, KLT_CNT_FE_OVERSIZE)) == 0, "port %u oversize frames", n);
    }
    for (unsigned s = 0; s < e.cfg.num_streams; s++)
      e.check.check(read_counter(h, KLT_CNT_HIST_DROP(s)) == 0, "histogram drops on stream %u", s);
    for (unsigned k = 0; k < 3; k++)
      e.check.check(read_counter(h, KLT_CNT_EXPORT_DROP(k)) == 0, "ring %u drops", k);
    e.check.check(h.read32(KLT_RING_PRODUCER(KLT_RING_RECORDS)) < (1u << RingSizeLog2[KLT_RING_RECORDS]),
                  "record ring wrapped");

    // every update of the long frames exported, and A/B pairs closed against them
    std::array<u64, 8> exported{};
    u64 measured = 0;
    for (const HostRecord &r : host) {
      if (r.kind == kltm::KindUpdate && (r.rule == CompactRuleA || r.rule == CompactRuleB)) exported[r.port]++;
      if (r.outcome == kltm::OutMeasured && r.stream == StreamAb) measured++;
    }
    for (unsigned n = 0; n < 8; n++)
      if ((long_ports >> n) & 1)
        e.check.check(exported[n] == PerLongFrame * frames[n], "%llu port %u update records, expected %llu",
                      (unsigned long long)exported[n], n, (unsigned long long)(PerLongFrame * frames[n]));
    e.check.check(measured > 0, "no A/B measurement against the long frames");
    check_message_accounting(h, e.check, e.model, host);
    std::printf("long frames on ports 0x%02x: %zu records, %llu A/B measurements\n", long_ports, host.size(),
                (unsigned long long)measured);
  };
  traffic_test(env, case_name, options);
}

// per port: records in wire order, drops only at the event queue, every message accounted for
u64 check_port_accounting(Env &env, const std::vector<HostRecord> &host, const PortFrames &sent) {
  Harness &h = *env.h;
  Checker &c = env.check;
  std::array<std::vector<std::pair<int, u64>>, 8> expected, seen;
  for (const auto &event : env.model.events) expected[event.port].push_back({event.channel, event.seq});
  for (const HostRecord &r : host) seen[r.port].push_back({(int)r.channel, r.ident});
  u64 dropped_total = 0;
  for (unsigned n = 0; n < 8; n++) {
    size_t at = 0;
    bool ordered = true;
    for (const auto &message : seen[n]) {
      while (at < expected[n].size() && expected[n][at] != message) at++;
      if (at == expected[n].size())
        ordered = false;
      else
        at++;
    }
    c.check(ordered, "port %u records are not the sent messages in order", n);

    // a drop stands for one event, or for one frame dropped whole on arrival
    u64 messages_sent = PerLongFrame * sent.long_frames[n] + sent.short_frames[n];
    u64 model_sent = env.model.counters.get(KLT_CNT_PARSER(n, KLT_CNT_PARSER_MESSAGES));
    c.check(model_sent == messages_sent, "port %u: model counts %llu messages sent, the frames carry %llu", n,
            (unsigned long long)model_sent, (unsigned long long)messages_sent);
    u64 released = seen[n].size();
    u64 written = read_counter(h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_MESSAGES));
    u64 drops = read_counter(h, KLT_CNT_PARSER(n, KLT_CNT_PARSER_FIFO_DROP));
    u64 lost = messages_sent - std::min(messages_sent, released);
    bool accounted = released <= messages_sent && lost >= drops && (lost - drops) % (PerLongFrame - 1) == 0 &&
                     (lost - drops) / (PerLongFrame - 1) <= drops;
    c.check(accounted, "port %u: %llu messages sent, %llu released, %llu drops counted", n,
            (unsigned long long)messages_sent, (unsigned long long)released, (unsigned long long)drops);
    dropped_total += drops;
    std::printf("port %u: %llu messages sent, %llu released, %llu drops counted, messages counter %llu\n", n,
                (unsigned long long)messages_sent, (unsigned long long)released, (unsigned long long)drops,
                (unsigned long long)written);
  }
  check_message_accounting(h, c, env.model, host);
  return dropped_total;
}

// long frames faster than the merger can take them: drops only at the event queues, all counted
void test_long_overload(Env &env, const std::string &case_name, u8 long_ports) {
  Harness &h = *env.h;
  Checker &c = env.check;
  long_frame_config(env, long_ports);
  bring_up(env);
  probe_log.clear();
  load_case(h, case_name, env.test, env.seed, env.traffic_start);
  drain(env);
  run_model(env);
  PortFrames sent = frames_sent(env);

  std::vector<HostRecord> host;
  for (const Beat &beat : read_ring(h, KLT_RING_RECORDS)) host.push_back(decode_record(beat));
  c.check(read_counter(h, KLT_CNT_EXPORT_DROP(0)) == 0, "record ring drops");
  c.check(read_counter(h, KLT_CNT_MERGER_LATE) == 0, "late events: %u", read_counter(h, KLT_CNT_MERGER_LATE));
  c.check(read_counter(h, KLT_CNT_MERGER_SKEW_EXCLUDED) == 0, "skew exclusions: %u",
          read_counter(h, KLT_CNT_MERGER_SKEW_EXCLUDED));
  check_invariants(env, host);

  u64 dropped_total = check_port_accounting(env, host, sent);
  c.check(dropped_total > 0, "no drop counted under overload");
}

// every measurement counted once, in the interval of its key
void check_swap(Env &env, std::vector<HostRecord> &host, unsigned min_intervals) {
  env.check.check(env.model.boundary_keys.size() >= min_intervals, "model saw %zu boundaries, expected %u or more",
                  env.model.boundary_keys.size(), min_intervals);
  env.check.check(env.h->read32(KLT_TB_INTERVAL_NUM) == env.model.boundary_keys.size(),
                  "TB_INTERVAL_NUM %u, model %zu", env.h->read32(KLT_TB_INTERVAL_NUM), env.model.boundary_keys.size());
  std::map<std::pair<unsigned, unsigned>, u64> binned;
  for (const HostRecord &r : host)
    if (r.meas_valid && r.outcome == kltm::OutMeasured) binned[{r.interval, r.stream}]++;
  for (const auto &interval : env.model.intervals) {
    if (interval.number + 1 >= env.model.intervals.size()) break;
    for (const auto &entry : interval.streams) {
      if (!entry.second.stats.count) continue;
      u64 seen = binned[{interval.number, entry.first}];
      env.check.check(seen == entry.second.stats.count, "interval %u stream %u: %llu measured records, model %llu",
                      interval.number, entry.first, (unsigned long long)seen,
                      (unsigned long long)entry.second.stats.count);
    }
  }
}

void test_swap(Env &env, const std::string &case_name, unsigned intervals) {
  TrafficOptions options;
  options.absolute = true;
  options.settle = 40000;
  options.tune = [](Env &e) {
    e.cfg.interval_len = 700000;
    const long long corrections[4] = {100000, 130000, 170000, 250000};
    for (unsigned n = 1; n < 8; n += 2) e.cfg.port[n].corr_ps = corrections[n / 2];
  };
  options.extra = [intervals](Env &e, std::vector<HostRecord> &host) { check_swap(e, host, intervals); };
  traffic_test(env, case_name, options);
}

// new streams of the feed rules at an apply, the last two of a build with few streams
unsigned apply_stream_a(const kltm::Config &cfg) { return cfg.num_streams > 6 ? 5 : cfg.num_streams - 2; }

// a rule's streams and a percentile change at the first boundary
void test_apply(Env &env) {
  TrafficOptions options;
  options.absolute = true;
  options.settle = 40000;
  options.during = [](Env &e) {
    Harness &h = *e.h;
    kltm::Config next = e.cfg;
    for (unsigned r = 0; r < 2; r++) {
      next.rules[r].action.stream_a = apply_stream_a(e.cfg);
      next.rules[r].action.stream_b = apply_stream_a(e.cfg) + 1;
      write_rule(h, r, next.rules[r]);
    }
    next.q[0] = 0x400000;
    h.write32(KLT_PCT_Q(0), next.q[0]);
    h.write32(KLT_CTRL, KLT_CTRL_APPLY);
    e.model.request_apply(h.write_log.back().cycle + 2, next);
    e.check.check(h.read32(KLT_STATUS) & KLT_STATUS_APPLY_PENDING, "APPLY_PENDING not set");
  };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    check_swap(e, host, 1);
    unsigned before = 0, after = 0;
    for (const HostRecord &r : host) {
      if (!r.meas_valid) continue;
      if (r.interval == 0) before += r.stream == StreamAb || r.stream == StreamBLeads;
      if (r.interval == 1) after += r.stream == apply_stream_a(e.cfg) || r.stream == apply_stream_a(e.cfg) + 1;
    }
    e.check.check(before > 0 && after > 0, "streams before and after the apply: %u, %u", before, after);
    e.check.check(!(e.h->read32(KLT_STATUS) & KLT_STATUS_APPLY_PENDING), "APPLY_PENDING still set");
    e.check.check(e.h->read32(KLT_PCT_Q(0)) == 0x400000, "PCT_Q(0) shadow lost");
  };
  traffic_test(env, "apply", options);
}

// rule 2 changes at a boundary while its session holds a cut order
void test_tcp_apply(Env &env) {
  const unsigned NewStream = env.cfg.num_streams > 5 ? 5 : env.cfg.num_streams - 1;
  TrafficOptions options;
  options.absolute = true;
  options.settle = 40000;
  options.tune = [](Env &e) { e.cfg.interval_len = 700000; };
  options.during = [NewStream](Env &e) {
    Harness &h = *e.h;
    kltm::Config next = e.cfg;
    next.rules[2].action.stream_a = NewStream;
    write_rule(h, 2, next.rules[2]);
    h.write32(KLT_CTRL, KLT_CTRL_APPLY);
    e.model.request_apply(h.write_log.back().cycle + 2, next);
  };
  options.extra = [NewStream](Env &e, std::vector<HostRecord> &host) {
    const kltm::Model &m = e.model;
    if (!e.check.check(!m.boundary_keys.empty(), "no boundary")) return;

    // the segment that completes the carry starts a few cycles before the boundary
    u64 boundary_key = m.boundary_keys.front();
    for (const auto &frame : e.h->sent) {
      u64 key = 2 * (frame.cycle - m.cycle0) + frame.lane4;
      if (frame.port == 2 && key < boundary_key && key + 40 > boundary_key)
        std::printf("segment before the boundary: key %llu, boundary key %llu\n", (unsigned long long)key,
                    (unsigned long long)boundary_key);
    }

    std::vector<const HostRecord *> orders;
    for (const HostRecord &r : host)
      if (r.kind == kltm::KindOrder) orders.push_back(&r);
    e.check.check(orders.size() == 6, "%zu order records, expected 6", orders.size());
    for (size_t n = 0; n < orders.size() && n < 6; n++) {
      const HostRecord &r = *orders[n];
      unsigned stream = n < 3 ? StreamTickToTrade : NewStream;
      e.check.check(r.ident == 500 + n && r.outcome == kltm::OutMeasured && r.stream == stream &&
                        r.interval == (n < 3 ? 0u : 1u),
                    "order %zu: ident %llu %s stream %u interval %u, expected ident %zu stream %u", n,
                    (unsigned long long)r.ident, kltm::outcome_name(r.outcome), r.stream, r.interval, 500 + n,
                    stream);
    }
    Harness &h = *e.h;
    e.check.check(read_counter(h, KLT_CNT_PARSER(2, KLT_CNT_PARSER_FRAMING_ERR)) == 0, "framing errors on port 2");
    e.check.check(read_counter(h, KLT_CNT_PARSER(2, KLT_CNT_PARSER_TCP_CARRY_DROP)) == 0, "carry dropped on port 2");
  };
  traffic_test(env, "tcp_apply", options);
}

// Thirteen acks just ahead of a swap pull the order-to-ack p50 down through five occupied words, which
// the tracked marker cannot follow in time. The model does not predict markers. The p99 and p99.9 rest on
// the largest sample, no other stream has samples and only interval 0 ends, so the one flag expected
// is that p50's, with its marker above the scan's bin.
void test_marker_miss(Env &env) {
  constexpr i128 BoundaryNs = 200000, TrafficNs = 100000;
  TrafficOptions options;
  options.absolute = true;
  options.settle = 40000;
  options.tune = [](Env &e) { e.cfg.interval_len = BoundaryNs; };
  options.during = [](Env &e) {
    u64 first = e.model.cycle0 + (u64)plain_reaching(e, TrafficNs);
    e.check.check(e.h->cycle < first, "traffic queued in cycle %llu, after its first frame in cycle %llu",
                  (unsigned long long)e.h->cycle, (unsigned long long)first);
  };
  options.extra = [](Env &e, std::vector<HostRecord> &) {
    const kltm::Model &m = e.model;
    if (!e.check.check(!m.boundary_cycles.empty() && m.intervals.size() >= 2, "no boundary")) return;
    kltm::i64 boundary = m.boundary_cycles.front();
    e.check.check(boundary == plain_reaching(e, BoundaryNs), "model boundary in cycle %lld, planned %lld",
                  (long long)boundary, (long long)plain_reaching(e, BoundaryNs));

    // the frames near the boundary: three order segments and the ack frame
    unsigned segments = 0, ack_frames = 0;
    for (const kltm::WireFrame &frame : e.h->sent) {
      kltm::i64 start = m.tb_cycle(frame.cycle);
      if (start < boundary - 1000) continue;
      if (frame.port == 2) {
        segments++;
        e.check.check(start >= boundary - 170 && start <= boundary - 100, "order segment at P%+lld",
                      (long long)(start - boundary));
      }
      if (frame.port == 3) {
        ack_frames++;
        e.check.check(start == boundary - 60, "ack frame at P%+lld, planned P-60", (long long)(start - boundary));
      }
    }
    e.check.check(segments == 3 && ack_frames == 1, "%u order segments and %u ack frames near the boundary",
                  segments, ack_frames);

    // the model's interval 0 of the order-to-ack stream holds all 28 acks
    auto found = m.intervals[0].streams.find(StreamOrderAck);
    u64 acks = found == m.intervals[0].streams.end() ? 0 : found->second.stats.count;
    e.check.check(acks == 28, "interval 0 stream %u: %llu samples in the model, sent 28", StreamOrderAck,
                  (unsigned long long)acks);

    // miss flags of every trailer against the counter
    auto beats = read_ring(*e.h, KLT_RING_SNAPSHOTS);
    size_t length = 2 + 133 * (size_t)e.cfg.num_streams;
    u64 flags = 0;
    bool expected_flag = false;
    for (size_t at = 0; at + length <= beats.size(); at += length) {
      unsigned number = (unsigned)beats[at].field(0, 32);
      for (unsigned s = 0; s < e.cfg.num_streams; s++)
        for (unsigned p = 0; p < 3; p++) {
          const Beat &b = beats[at + 1 + 133 * s + 128 + 2 + p];
          bool miss = b.field(160, 1);
          unsigned marker = (unsigned)b.field(144, 10), exact = (unsigned)b.field(128, 10);
          flags += miss;
          expected_flag = expected_flag || (miss && number == 0 && s == StreamOrderAck && p == 0 && marker > exact);
          if (miss || (s == StreamOrderAck && p == 0))
            std::printf("interval %u stream %u p%u: marker %u, exact bin %u, miss %d\n", number, s, p, marker, exact,
                        miss);
        }
    }
    u32 counted = read_counter(*e.h, KLT_CNT_TRACKER_MISS);
    e.check.check(flags == 1 && expected_flag,
                  "%llu miss flags in the snapshots, expected one, at interval 0 stream %u p0 with the marker above "
                  "the exact bin",
                  (unsigned long long)flags, StreamOrderAck);
    e.check.check(counted == 1 && counted == flags, "CNT(%u) = %u, %llu miss flags in the snapshots, expected 1",
                  KLT_CNT_TRACKER_MISS, counted, (unsigned long long)flags);
  };
  traffic_test(env, "marker_miss", options);
}

// a static correction on line A reverses the order of arrival
void test_ab_lead(Env &env) {
  TrafficOptions options;
  options.tune = [](Env &e) { e.cfg.port[0].corr_ps = 20000; };
  options.extra = [](Env &e, std::vector<HostRecord> &) {
    u32 a_wins = read_counter(*e.h, KLT_CNT_FEED(1, KLT_CNT_FEED_A_WINS));
    u32 b_wins = read_counter(*e.h, KLT_CNT_FEED(1, KLT_CNT_FEED_B_WINS));
    e.check.check(a_wins > 0 && b_wins > 0, "A wins %u, B wins %u", a_wins, b_wins);
  };
  traffic_test(env, "ab_lead", options);
}

void test_aging(Env &env) {
  TrafficOptions options;
  options.tune = [](Env &e) {
    e.cfg.feed_age_limit = 5;
    e.cfg.order_age_limit = 5;
  };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    const int expected[][2] = {{kltm::KindUpdate, kltm::OutStored},  {kltm::KindOrder, kltm::OutMeasured},
                               {kltm::KindOrder, kltm::OutExpired},  {kltm::KindUpdate, kltm::OutStored},
                               {kltm::KindOrder, kltm::OutMeasured}, {kltm::KindAck, kltm::OutMeasured},
                               {kltm::KindFill, kltm::OutMeasured},  {kltm::KindAck, kltm::OutExpired}};
    e.check.check(host.size() == 8, "%zu records, expected 8", host.size());
    for (size_t i = 0; i < host.size() && i < 8; i++)
      e.check.check((int)host[i].kind == expected[i][0] && (int)host[i].outcome == expected[i][1],
                    "aging record %zu: %s %s", i, kltm::kind_name(host[i].kind), kltm::outcome_name(host[i].outcome));
  };
  traffic_test(env, "aging", options);
}

// lookups at ages 4, 5 and 6 against limits of 5, decided by the event's key
void test_age_limit(Env &env) {
  TrafficOptions options;
  options.absolute = true;
  options.tune = [](Env &e) {
    e.cfg.feed_age_limit = 5;
    e.cfg.order_age_limit = 5;
  };
  options.extra = [](Env &e, std::vector<HostRecord> &host) {
    const kltm::Model &m = e.model;
    auto find_event = [&](int kind, u64 seq, u64 order_id) -> const kltm::Event * {
      for (const auto &event : m.events)
        if (event.kind == kind && (kind == kltm::KindUpdate ? event.seq == seq : event.order_id == order_id))
          return &event;
      return nullptr;
    };
    auto find_record = [&](int kind, u64 ident) -> const HostRecord * {
      for (const HostRecord &r : host)
        if ((int)r.kind == kind && r.ident == ident) return &r;
      return nullptr;
    };
    auto find_events = [&](int kind, u64 seq, u64 order_id) {
      std::vector<const kltm::Event *> found;
      for (const auto &event : m.events)
        if (event.kind == kind && (kind == kltm::KindUpdate ? event.seq == seq : event.order_id == order_id))
          found.push_back(&event);
      return found;
    };
    auto find_records = [&](int kind, u64 ident) {
      std::vector<const HostRecord *> found;
      for (const HostRecord &r : host)
        if ((int)r.kind == kind && r.ident == ident) found.push_back(&r);
      return found;
    };
    auto age_of = [](const kltm::Event &stored, const kltm::Event &lookup) {
      return (unsigned)(((lookup.key >> 10) - (stored.key >> 10)) & 0x3FFFFF);
    };
    for (unsigned n = 0; n < 3; n++) {
      unsigned age = 4 + n;
      bool live = age <= 5;

      // feed store: the B copy of update 21 + n
      auto copies = find_events(kltm::KindUpdate, 21 + n, 0);
      auto copy_records = find_records(kltm::KindUpdate, 21 + n);
      if (e.check.check(copies.size() == 2 && copy_records.size() == 2, "copy case %u: events or records missing",
                        age)) {
        e.check.check(age_of(*copies[0], *copies[1]) == age, "copy case: stimulus gives age %u, intended %u",
                      age_of(*copies[0], *copies[1]), age);
        e.check.check(copy_records[1]->outcome == (live ? kltm::OutMeasured : kltm::OutStored),
                      "B copy at age %u of 5: %s", age, kltm::outcome_name(copy_records[1]->outcome));
      }

      // order table: order 301 + n sent twice
      auto repeats = find_events(kltm::KindOrder, 0, 301 + n);
      auto repeat_records = find_records(kltm::KindOrder, 301 + n);
      if (e.check.check(repeats.size() == 2 && repeat_records.size() == 2, "repeat case %u: events or records missing",
                        age)) {
        e.check.check(age_of(*repeats[0], *repeats[1]) == age, "repeat case: stimulus gives age %u, intended %u",
                      age_of(*repeats[0], *repeats[1]), age);
        e.check.check(repeat_records[1]->ins == (live ? (unsigned)kltm::InsDuplicate : (unsigned)kltm::InsInserted),
                      "repeated order at age %u of 5: insert status %u", age, repeat_records[1]->ins);
      }

      // feed store: the order citing update 11 + n
      const kltm::Event *update = find_event(kltm::KindUpdate, 11 + n, 0);
      const kltm::Event *order = find_event(kltm::KindOrder, 0, 101 + n);
      const HostRecord *cite = find_record(kltm::KindOrder, 101 + n);
      if (e.check.check(update && order && cite, "feed case %u: event or record missing", age)) {
        unsigned seen_age = (unsigned)(((order->key >> 10) - (update->key >> 10)) & 0x3FFFFF);
        e.check.check(seen_age == age, "feed case: stimulus gives age %u, intended %u", seen_age, age);
        e.check.check(cite->outcome == (live ? kltm::OutMeasured : kltm::OutExpired),
                      "feed store at age %u of 5: %s", age, kltm::outcome_name(cite->outcome));
        std::printf("feed store, age %u, key %llu columns into its unit: %s\n", age,
                    (unsigned long long)(order->key & 1023), kltm::outcome_name(cite->outcome));
      }

      // order table: the ack of order 201 + n
      const kltm::Event *stored = find_event(kltm::KindOrder, 0, 201 + n);
      const kltm::Event *ack = find_event(kltm::KindAck, 0, 201 + n);
      const HostRecord *lookup = find_record(kltm::KindAck, 201 + n);
      if (e.check.check(stored && ack && lookup, "order case %u: event or record missing", age)) {
        unsigned seen_age = (unsigned)(((ack->key >> 10) - (stored->key >> 10)) & 0x3FFFFF);
        e.check.check(seen_age == age, "order case: stimulus gives age %u, intended %u", seen_age, age);
        e.check.check(lookup->outcome == (live ? kltm::OutMeasured : kltm::OutExpired),
                      "order table at age %u of 5: %s", age, kltm::outcome_name(lookup->outcome));
        std::printf("order table, age %u, key %llu columns into its unit: %s\n", age,
                    (unsigned long long)(ack->key & 1023), kltm::outcome_name(lookup->outcome));
      }
    }
  };
  traffic_test(env, "age_limit", options);
}

// pps capture: the time of the cycle that samples the rising edge
void test_pps(Env &env) {
  Harness &h = *env.h;
  bring_up(env);
  h.write32(KLT_IRQ_ENABLE, KLT_IRQ_PPS);
  std::vector<u64> edges;
  for (int pulse = 0; pulse < 3; pulse++) {
    h.run(1000 + 337 * pulse);
    edges.push_back(h.cycle);
    h.pps = true;
    h.run(5 + pulse);
    h.pps = false;
  }
  h.run(20);
  run_model(env);
  u32 w0 = h.read32(KLT_TB_PPS_TIME(0));
  u32 w1 = h.read32(KLT_TB_PPS_TIME(1));
  u32 w2 = h.read32(KLT_TB_PPS_TIME(2)) & KLT_TB_TIME_WORD2_MASK;
  i128 captured = ((i128)w2 << 64) | ((i128)w1 << 32) | w0;
  i128 expected = env.model.now(env.model.tb_cycle(edges.back()));
  env.check.check(captured == expected, "PPS time %lld/65536 ns, model %lld/65536", (long long)captured,
                  (long long)expected);
  env.check.check(h.read32(KLT_TB_PPS_COUNT) == 3, "PPS count %u, expected 3", h.read32(KLT_TB_PPS_COUNT));
  env.check.check(h.read32(KLT_IRQ_STATUS) & KLT_IRQ_PPS, "PPS interrupt status not set");
  env.check.check(h.top->irq_o, "irq_o low with the PPS interrupt enabled");
}

void test_reset_traffic(Env &env) {
  Harness &h = *env.h;
  bring_up(env);
  load_case(h, "feed_mix", env.test, env.seed, env.traffic_start);
  h.run(6000);
  env.check.check(h.run_until([&] { return h.memory.outstanding() > 0; }, 20000), "no burst in flight to reset into");

  // reset in mid-traffic with the host memory reset alongside
  h.sent.clear();
  for (auto &port : h.ports) port.queue.clear();
  h.reset(5, true);
  h.memory.writes.clear();
  h.memory.lines.clear();
  h.post_write(KLT_SCRATCH, 0x600DF00D);
  env.check.check(h.run_until([&] { return h.access_done(); }, 100), "first-cycle write after reset");
  env.check.check(h.read32(KLT_SCRATCH) == 0x600DF00D, "first-cycle write lost");
  env.check.check(read_counter(h, KLT_CNT_FE(0, KLT_CNT_FE_FRAME)) == 0, "frame counter kept across reset");

  // traffic again
  h.write_log.clear();
  wait_init_done(h);
  env.model.cycle0 = locate_cycle0(env);
  write_config(h, env.cfg);
  setup_rings(h);
  enable_ports(h, env.cfg);
  h.run(20);
  env.traffic_start = h.cycle + 50;
  load_case(h, "orders", env.test + "_after", env.seed, env.traffic_start);
  drain(env);
  run_model(env);
  std::vector<HostRecord> host;
  compare_records(env, host);
  compare_counters(env);
  check_invariants(env, host);
}

void random_setup(Env &env, TrafficOptions &options) {
  Harness &h = *env.h;
  h.memory.aw_ready_prob = 0.6;
  h.memory.w_ready_prob = 0.7;
  h.memory.b_latency_min = 1;
  h.memory.b_latency_max = 250;
  options.absolute = true;
  options.settle = 40000;
  options.markers = true;

  // snapshots meet a slow memory here, and the model predicts no truncation
  options.tune = [](Env &e) {
    e.cfg.interval_len = 700000;
    e.snap_timeout = 1u << 17;
  };
}

void compare_counters_except(Env &env, const std::set<unsigned> &excluded);

void test_random(Env &env, bool errors) {
  TrafficOptions options;
  random_setup(env, options);
  if (!errors) {
    traffic_test(env, plusarg("case", "random"), options);
    return;
  }
  Harness &h = *env.h;
  h.memory.error_on_burst = 5 + (long)(env.seed % 7);
  options.tune(env);
  bring_up(env);
  probe_log.clear();
  load_case(h, "random", env.test, env.seed, env.model.cycle0);
  h.write32(KLT_IRQ_ENABLE, KLT_IRQ_RING_ERROR(0) | KLT_IRQ_RING_ERROR(1) | KLT_IRQ_RING_ERROR(2));
  drain(env);
  h.run(options.settle);
  drain(env);
  run_model(env);
  u32 status = h.read32(KLT_RING_STATUS(KLT_RING_RECORDS));
  env.check.check(h.memory.errors_sent == 1, "%llu error responses sent", (unsigned long long)h.memory.errors_sent);
  env.check.check((status & KLT_RING_STATUS_STOPPED) && ((status & KLT_RING_STATUS_RESP_MASK) >> 4) == 2,
                  "record ring status 0x%x after SLVERR", status);
  env.check.check(h.read32(KLT_IRQ_STATUS) & KLT_IRQ_RING_ERROR(0), "RING_ERROR(0) not raised");
  env.check.check(h.top->irq_o, "irq_o low after a ring error");

  // the records before the stop match the model
  u32 producer = 0;
  auto beats = read_ring(h, KLT_RING_RECORDS, &producer);
  std::vector<const kltm::Record *> expected;
  for (const auto &record : env.model.records)
    if (env.model.record_enabled(record)) expected.push_back(&record);
  env.check.check(producer < expected.size(), "record ring did not stop (%u of %zu)", producer, expected.size());
  for (size_t i = 0; i < beats.size() && i < expected.size(); i++) {
    HostRecord got = decode_record(beats[i]);
    env.check.check(got.kind == (unsigned)expected[i]->kind && got.outcome == (unsigned)expected[i]->outcome &&
                        got.ts == (u64)expected[i]->ts,
                    "record %zu before the stop differs", i);
  }

  // counters, less the ring writes and the stopped ring's drops
  compare_counters_except(env, {KLT_CNT_EXPORT_DROP(KLT_RING_RECORDS), KLT_CNT_EXPORT_WRITE(KLT_RING_RECORDS),
                                KLT_CNT_EXPORT_WRITE(KLT_RING_SNAPSHOTS), KLT_CNT_EXPORT_WRITE(KLT_RING_ALARMS)});

  // snapshots and markers go on through their own ring
  std::vector<ScanRow> rows;
  u64 marker_checks = 0, marker_misses = 0;
  compare_snapshots(*env.h, env.model, env.cfg.num_streams, rows, marker_checks, marker_misses);
  std::printf("marker misses: %llu of %llu interval ends\n", (unsigned long long)marker_misses,
              (unsigned long long)marker_checks);
  check_markers(env.check, marker_checks, marker_misses);
}

#include "tb_top_paths.cpp"
#include "tb_top_config.cpp"

}  // namespace

// the main testbench's run, for the load tests that other files repeat with steps of their own
static Env *main_env = nullptr;

void tb::run_full_load(TopContext &context, const LoadSteps &steps) {
  if (!context.h.check.check(main_env && main_env->h.get() == &context.h, "full load run outside the main testbench"))
    return;
  test_full_load(*main_env, steps);
}

int main(int argc, char **argv) {
  Env env;
  main_env = &env;
  env.context.commandArgs(argc, argv);
  Verilated::commandArgs(argc, argv);
  env.test = plusarg("test", "regs");
  env.seed = std::stoull(plusarg("case_seed", plusarg("seed", "1").c_str()));
  env.h.reset(new Harness(&env.context, env.check, env.seed));
  probe_log.harness = env.h.get();
  std::printf("test %s seed %llu\n", env.test.c_str(), (unsigned long long)env.seed);
  if (!find_size(env)) {
    env.h->inline_finish();
    return env.check.finish();
  }
  env.cfg = lab_config(*env.size);

  std::map<std::string, std::function<void()>> tests = {
      {"regs", [&] { test_regs(env); }},
      {"single_ab", [&] { traffic_test(env, "single_ab"); }},
      {"feed_mix", [&] { traffic_test(env, "feed_mix"); }},
      {"orders", [&] { traffic_test(env, "orders"); }},
      {"feed_orders", [&] { traffic_test(env, "feed_orders"); }},
      {"errors",
       [&] {
         TrafficOptions options;
         options.during = [](Env &e) { e.h->ports[4].fault_words = 5; };
         options.extra = [](Env &e, std::vector<HostRecord> &) {
           u32 faults = read_counter(*e.h, KLT_CNT_FE(4, KLT_CNT_FE_LINK_FAULT));
           e.check.check(faults == 5, "link faults on port 4: %u, expected 5", faults);
         };
         traffic_test(env, "errors", options);
       }},
      {"tcp_gap", [&] { traffic_test(env, "tcp_gap"); }},
      {"pow2", [&] { test_pow2(env); }},
      {"seq_wrap", [&] { test_seq_wrap(env); }},
      {"negative_step", [&] { test_negative_step(env); }},
      {"step_boundary", [&] { test_step_boundary(env); }},
      {"slew_clamp", [&] { test_slew_clamp(env); }},
      {"interval_lead", [&] { test_interval_lead(env); }},
      {"interval_edge", [&] { test_interval_edge(env); }},
      {"interval_serial", [&] { test_interval_serial(env); }},
      {"step_late", [&] { test_step_late(env); }},
      {"live_refused", [&] { test_live_refused(env); }},
      {"time_wrap", [&] { test_time_wrap(env); }},
      {"order_before_b", [&] { test_order_before_b(env); }},
      {"full_load", [&] { test_full_load(env); }},
      {"conv_load", [&] { test_conv_load(env); }},
      {"long_frame", [&] { test_long_frame(env, "long_frame", 0x01, 20); }},
      {"long_frame2", [&] { test_long_frame(env, "long_frame2", 0x05, 20); }},
      {"long_frame8", [&] { test_long_frame(env, "long_frame8", 0xFF, 3); }},
      {"long_overload", [&] { test_long_overload(env, "long_overload", 0xFF); }},
      {"long_overload2", [&] { test_long_overload(env, "long_overload2", 0x05); }},
      {"swap_inflight", [&] { test_swap(env, "swap_inflight", 1); }},
      {"apply", [&] { test_apply(env); }},
      {"tcp_apply", [&] { test_tcp_apply(env); }},
      {"marker_miss", [&] { test_marker_miss(env); }},
      {"ab_lead", [&] { test_ab_lead(env); }},
      {"aging", [&] { test_aging(env); }},
      {"age_limit", [&] { test_age_limit(env); }},
      {"pps", [&] { test_pps(env); }},
      {"tcp_back_to_back", [&] { traffic_test(env, "tcp_back_to_back"); }},
      {"swap_load", [&] { test_swap(env, "swap_load", 2); }},
      {"reset_traffic", [&] { test_reset_traffic(env); }},
      {"random", [&] { test_random(env, false); }},
      {"random_errors", [&] { test_random(env, true); }},
  };
  add_path_tests(tests, env);
  add_config_tests(tests, env);
  for (auto &entry : registered_tests()) {
    TestBody body = entry.second;
    std::string name = entry.first;
    tests.emplace(name, [&env, body, name] {
      TopContext context{*env.h, name, env.seed, *env.size};
      body(context);
    });
  }
  auto found = tests.find(env.test);
  if (found == tests.end())
    env.check.check(false, "unknown test %s", env.test.c_str());
  else
    found->second();
  env.h->inline_finish();
  return env.check.finish();
}
