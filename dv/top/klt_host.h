#pragma once

#include <algorithm>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "klt_model.h"
#include "klt_regs.h"

namespace tb {

// lab setup shared with the stimulus scripts

constexpr unsigned TypeUpdate = 0x55;
constexpr unsigned TypeOrder = 0x4F;
constexpr unsigned TypeAck = 0x41;
constexpr unsigned TypeFill = 0x46;

constexpr unsigned StreamAb = 0;
constexpr unsigned StreamBLeads = 1;
constexpr unsigned StreamTickToTrade = 2;
constexpr unsigned StreamOrderAck = 3;

// fills share the order-to-ack stream when the build has only four streams
inline unsigned stream_order_fill(const kltm::Config &cfg) { return std::min(4u, cfg.num_streams - 1); }

constexpr u64 RingBase[3] = {0x10000000ull, 0x20000000ull, 0x30000000ull};
constexpr unsigned RingSizeLog2[3] = {16, 16, 10};

kltm::Config lab_config(const kltm::BuildSize &size);

// a feed line's rule of the lab setup, on the ports of the mask
kltm::Rule lab_feed_rule(u8 port_mask, unsigned dport, bool line_b);

// one direction of an order session on one port, one rule each because a tcp rule names
// exactly one port: client port LabClientPort + session, exchange port LabExchangePort
constexpr unsigned LabClientPort = 40000;
constexpr unsigned LabExchangePort = 9000;
kltm::Rule lab_session_rule(unsigned port, unsigned session, bool inbound, const kltm::Config &cfg);

// the shipped configuration whose counts CAPS reports, or none
const kltm::BuildSize *size_from_caps(u32 caps);

// register access

u32 rule_word(const kltm::Rule &rule, unsigned word);
u32 thresh_ctrl_word(const kltm::Threshold &th);
void write_rule(Harness &h, unsigned index, const kltm::Rule &rule);
void write_threshold(Harness &h, unsigned stream, unsigned pct, const kltm::Threshold &th);
void write_profile(Harness &h, unsigned index, const kltm::Profile &profile);
void write_config(Harness &h, const kltm::Config &cfg);
void setup_rings(Harness &h);
void enable_ports(Harness &h, const kltm::Config &cfg);
bool wait_init_done(Harness &h);
u32 read_counter(Harness &h, unsigned index);
std::string counter_name(unsigned index);
std::vector<unsigned> counter_indices(unsigned ports, unsigned streams);

// counters the traffic comparisons leave out
std::set<unsigned> counters_left_out();

// time base readout
struct TimeSample {
  __int128 time;
  u32 tap;
  u64 read_cycle;  // AR handshake of the TB_TIME(0) read that latched both
};
TimeSample read_time(Harness &h);
void arm_step(Harness &h, __int128 at, __int128 offset);

// ports idle, then the last records and snapshots written to memory
void drain_traffic(Harness &h, Checker &check, u64 limit = 2000000);

// time base settings of the register writes into the model
// A checker given makes every slew arm a failure, for benches that replay no slew.
void replay_timebase(const std::vector<Harness::WriteEvent> &writes, kltm::Model &model, Checker *no_slew = nullptr);

// records as exported

struct HostRecord {
  u64 ident;
  u32 cited_seq;
  __int128 latency;
  u64 ts;
  unsigned step_cnt, ins, bin, interval, stream, channel, session, rule, port, outcome, kind;
  bool meas_valid, line_b;
};

HostRecord decode_record(const Beat &beat);
std::vector<Beat> read_ring(Harness &h, unsigned ring, u32 *producer = nullptr);

// snapshots as exported, against the model

struct SnapValue {
  u64 value;
  bool underflow, overflow, empty;
};

SnapValue snap_value(const Beat &beat, unsigned lsb);
bool value_close(const SnapValue &got, double want_ns, bool empty, unsigned bin, bool percentile);

struct ScanRow {
  unsigned interval, stream, pct;
  u32 q;
  u64 count;
  unsigned bin;
};

// every snapshot in full, with the markers of streams that have samples counted and their misses
// printed, and the marker miss counter against the miss flags; returns the number of snapshots
unsigned compare_snapshots(Harness &h, const kltm::Model &m, unsigned streams, std::vector<ScanRow> &rows,
                           u64 &marker_checks, u64 &marker_misses);

// the marker target over the interval ends of one run
void check_markers(Checker &check, u64 checks, u64 misses);

// the per-port message accounting of the merger section against the counters, the records read
// and the model; a 100G group, or one that changed mode, is checked as one port
void check_message_accounting(Harness &h, Checker &check, const kltm::Model &model,
                              const std::vector<HostRecord> &host);

// test case stimulus from the pcap generator

// file name of a run's own stimulus or output; the runner names each run, so that
// runs side by side never write or read one another's files
std::string run_file(const std::string &name);

// the pcaps <stem>_p<n>.pcap of the 25G ports and <stem>_g<g>.pcap of the 100G groups that
// exist, queued from start_cycle; each returns how many it queued
unsigned queue_port_pcaps(Harness &h, const std::string &stem, u64 start_cycle);
unsigned queue_group_pcaps(Harness &h, const std::string &stem, u64 start_cycle);

bool load_case(Harness &h, const std::string &case_name, const std::string &file_name, u64 seed, u64 start_cycle);

// 100G port groups: mode, status and dealer counters

constexpr u32 PortGroupMode = KLT_PORT_GROUP_MODE;
constexpr u32 PortGroupStatus = KLT_PORT_GROUP_STATUS;
inline unsigned dealt_counter(unsigned parser) { return KLT_CNT_PARSER(parser, KLT_CNT_PARSER_DEALT); }
inline unsigned deal_drop_counter(unsigned group) { return KLT_CNT_FE(4 * group, KLT_CNT_FE_DEAL_DROP); }
std::vector<unsigned> wide_counter_indices();

// a case whose pcap _g<g> goes to the 100G port of group g, lines "lane g index L" set start lanes
bool load_wide_case(Harness &h, const std::string &case_name, const std::string &file_name, u64 seed,
                    u64 start_cycle);

// tests of other files, run by name like those of the main testbench

struct TopContext {
  Harness &h;
  std::string name;
  u64 seed;
  const kltm::BuildSize &size;
};
using TestBody = std::function<void(TopContext &)>;
std::map<std::string, TestBody> &registered_tests();
struct RegisterTest {
  RegisterTest(const std::string &name, TestBody body) { registered_tests()[name] = std::move(body); }
};

// steps added to a load test of another file: after bring-up, once the traffic is queued, and after
// the test's own checks
struct LoadSteps {
  std::function<void(Harness &)> ready;
  std::function<void(Harness &)> traffic;
  std::function<void(Harness &)> done;
};
void run_full_load(TopContext &context, const LoadSteps &steps);
void run_wide_full_load(TopContext &context, const LoadSteps &steps);

// bring-up, model run and comparisons of one traffic test

class TopBench {
 public:
  TopBench(TopContext &context);

  Harness &h;
  Checker &check;
  std::string name;
  u64 seed;
  kltm::Config cfg;
  kltm::Model model;
  u64 traffic_start = 0;

  bool bring_up();
  bool set_group_mode(unsigned group, bool wide, u64 limit = 20000);
  void drain(u64 limit = 2000000);
  void run_model();
  void compare_records(std::vector<HostRecord> &host);
  void compare_counters();
  void compare_live_stats(unsigned streams);
  void compare_snapshots();
  void check_invariants(const std::vector<HostRecord> &host);
  void check_all(std::vector<HostRecord> &host);

 private:
  void replay_timebase();
  void check_counter(unsigned index, u64 seen);
};

}  // namespace tb
