#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace kltm {

using u8 = uint8_t;
using u16 = uint16_t;
using u32 = uint32_t;
using u64 = uint64_t;
using i64 = int64_t;
using u128 = unsigned __int128;
using i128 = __int128;
using i32 = int32_t;

constexpr int NumPorts = 8;
constexpr int NumPct = 3;
constexpr int NumBins = 1024;
constexpr int BinOverflow = 961;
constexpr int TimeFrac = 16;
constexpr int QFrac = 24;
constexpr int Log2Frac = 18;
constexpr int TimeLag = 4;  // cycles from an increment or step to the time it moves
constexpr int LengthLead = 134;
constexpr int StepHold = 135;
constexpr int SlewHold = 4;
constexpr int SerialCycles = 133;
constexpr u64 AgeLimitMax = 1u << 20;

// time arithmetic modulo 2^64 ns: the time in 64.16 ns, stored times in 40.16
constexpr i128 TimeMask = ((i128)1 << 80) - 1;
constexpr i128 StoredMask = ((i128)1 << 56) - 1;
inline i128 wrap_time(i128 time) { return time & TimeMask; }
// a scheduled time is reached when the signed 64.16 difference is zero or positive
inline bool time_reached(i128 now, i128 at) { return ((now - at) & TimeMask) < ((i128)1 << 79); }
inline bool ns_reached(u64 now, u64 at) { return (int64_t)(now - at) >= 0; }
// the next multiple of a length above an integer time, 2^64 counting as 0
inline u64 next_multiple(u64 time, u64 length) {
  unsigned __int128 next = ((unsigned __int128)(time / length) + 1) * length;
  return (next >> 64) ? 0 : (u64)next;
}
// latency from two stored times
inline i128 stored_difference(i128 later, i128 earlier) {
  i128 d = (later - earlier) & StoredMask;
  return d > (StoredMask >> 1) ? d - StoredMask - 1 : d;
}

enum Kind { KindNone = 0, KindUpdate = 1, KindOrder = 2, KindAck = 3, KindFill = 4, KindSeqOnly = 5, KindToken = 7 };

enum Outcome {
  OutNone = 0,
  OutStored = 1,
  OutMeasured = 2,
  OutNegative = 3,
  OutExpired = 4,
  OutMissing = 5,
  OutStale = 6,
  OutUnmatched = 7,
  OutDuplicate = 8,
  OutSubsequent = 9,
  OutLateFill = 10,
  OutDropped = 11
};

enum Insert { InsNone = 0, InsInserted = 1, InsDuplicate = 2, InsOverflow = 3 };

enum Role { RoleNone = 0, RoleFeed = 1, RoleOrder = 2 };

const char *kind_name(int kind);
const char *outcome_name(int outcome);

// configuration, as the host programs it

struct Field {
  unsigned offset = 0;
  unsigned width = 0;
  bool big_endian = true;
};

struct TypeMap {
  bool valid = false;
  u16 value = 0;
  int kind = KindNone;
};

struct Profile {
  unsigned first_offset = 0;
  Field len, type, chan, seq, oid;
  int len_adjust = 0;
  unsigned min_len = 0;
  bool seq_per_packet = false;
  unsigned pkt_seq_offset = 0;
  unsigned pkt_seq_width = 0;
  bool pkt_seq_big_endian = true;
  std::array<TypeMap, 8> type_map{};
};

struct Action {
  int role = RoleNone;
  unsigned profile = 0;
  unsigned channel = 0;
  bool channel_from_field = false;
  bool line_b = false;
  unsigned session = 0;
  bool inbound = false;
  bool stream_a_en = false;
  unsigned stream_a = 0;
  bool stream_b_en = false;
  unsigned stream_b = 0;
  bool stream_c_en = false;
  unsigned stream_c = 0;
};

struct Rule {
  bool valid = false;
  u8 port_mask = 0;
  bool vlan_en = false;
  unsigned vlan_id = 0;
  u32 src_ip = 0;
  unsigned src_plen = 0;
  u32 dst_ip = 0;
  unsigned dst_plen = 0;
  unsigned proto = 0;
  bool sport_en = false;
  unsigned sport = 0;
  bool dport_en = false;
  unsigned dport = 0;
  Action action;
};

struct Threshold {
  bool enable = false;
  unsigned threshold = 0;
  unsigned hysteresis = 0;
  u32 min_count = 0;
};

struct PortCfg {
  bool enable = false;
  unsigned max_len = 1522;
  i64 corr_ps = 0;
};

// the shipped configurations of klt_pkg (KltCfgFull, KltCfgReduced)
struct BuildSize {
  const char *name;
  unsigned rules, profiles, streams, ring_depth, order_sets, order_ways, deal_buffer_words, event_fifo_depth;
};

inline constexpr BuildSize FullSize = {"full", 64, 8, 64, 16384, 4096, 4, 512, 256};
inline constexpr BuildSize ReducedSize = {"reduced", 16, 4, 4, 256, 64, 4, 256, 64};
#ifdef KLT_REDUCED
inline constexpr BuildSize DefaultSize = ReducedSize;
#else
inline constexpr BuildSize DefaultSize = FullSize;
#endif

struct Config {
  // block size
  unsigned num_rules = DefaultSize.rules;
  unsigned num_profiles = DefaultSize.profiles;
  unsigned num_streams = DefaultSize.streams;
  unsigned ring_depth = DefaultSize.ring_depth;
  unsigned order_sets = DefaultSize.order_sets;
  unsigned order_ways = DefaultSize.order_ways;
  unsigned deal_buffer_words = DefaultSize.deal_buffer_words;
  unsigned min_boundary_cycles = 262144;

  void size_for(const BuildSize &size) {
    num_rules = size.rules;
    num_profiles = size.profiles;
    num_streams = size.streams;
    ring_depth = size.ring_depth;
    order_sets = size.order_sets;
    order_ways = size.order_ways;
    deal_buffer_words = size.deal_buffer_words;
  }

  std::array<PortCfg, NumPorts> port{};
  std::vector<Rule> rules = std::vector<Rule>(64);
  std::vector<Profile> profiles = std::vector<Profile>(8);

  // time base: increment in ns with 32 fraction bits, interval length in ns
  u64 incr = (u64)(2.56 * 4294967296.0 + 0.5);
  u64 interval_len = 1000000000ull;

  u32 feed_age_limit = 0x3fffff;
  u32 order_age_limit = 0x3fffff;
  u32 order_salt = 0;

  std::array<u32, NumPct> q{};
  std::array<std::array<bool, NumPct>, 64> alarm_en{};
  std::array<std::array<Threshold, NumPct>, 64> thresh{};

  u8 kind_en = 0xff;
  u16 outcome_en = 0xffff;

  // port groups in 100G mode from the start of traffic
  std::array<bool, 2> group_wide{};
};

// what went on the wire

struct WireFrame {
  int port = 0;
  u64 cycle = 0;          // cycle whose word carries /S/
  bool lane4 = false;
  std::vector<u8> bytes;  // frame bytes with FCS, no preamble
  bool err_char = false;
  bool truncated = false;     // ended by the next /S/
  bool ended_other = false;   // ended by a control character other than /T/ and /S/

  // 100G port of group port / 4
  bool wide = false;
  unsigned lane = 0;                             // lane of /S/
  std::vector<std::pair<size_t, u8>> controls;   // control characters among the frame bytes
  u8 end_char = 0xFD;                            // control character that ended the frame
  bool dealer_drop = false;                      // dropped whole by the dealer
};

// cycle in which frame byte k of a 100G frame is presented (its /S/ lane word holds the preamble)
inline u64 wide_byte_cycle(const WireFrame &frame, size_t k) { return frame.cycle + (8 * frame.lane + 8 + k) / 32; }
inline unsigned wide_byte_lane(const WireFrame &frame, size_t k) { return (unsigned)((8 * frame.lane + 8 + k) / 8 % 4); }

// time base settings as the host wrote them, by harness cycle

struct Step {
  u64 arm_cycle = 0;  // cycle of the one-cycle arm pulse
  i128 at = 0;        // 64.16 ns
  i128 offset = 0;    // signed 64.16 ns
  u64 fire = 0;       // time base cycle in which it fires (computed)
  i64 hold = 0;       // time base cycle p, the later of the arm and the last length switch (computed)
};

// a new interval length taking effect
struct LengthSwitch {
  i64 cycle = 0;  // s
  i64 lead = 0;   // c, the last lead start
  u64 length = 0;
};

struct Slew {
  u64 arm_cycle = 0;
  i128 at = 0;      // 64.16 ns
  i64 offset = 0;   // signed 0.32 ns, added to the increment per cycle
  u32 cycles = 0;
  u64 fire = 0;     // time base cycle in which it fires, 0 when replaced or never reached (computed)
};

// results

struct Event {
  int kind = KindNone;
  int port = 0;
  int rule = 0;
  bool line_b = false;
  unsigned channel = 0;
  unsigned session = 0;
  u64 seq = 0;
  u64 order_id = 0;
  u64 key = 0;   // unwrapped tap time in columns
  i128 ts = 0;   // 64.16
  unsigned step_cnt = 0;
  Action action;
  u64 frame_index = 0;
  size_t last_byte = 0;  // frame byte that completes the message
};

struct Record {
  int kind = 0;
  int outcome = 0;
  int port = 0;
  bool line_b = false;
  int rule = 0;
  unsigned session = 0;
  unsigned channel = 0;
  unsigned stream = 0;
  bool meas_valid = false;
  u32 interval = 0;
  unsigned bin = 0;
  int ins = 0;
  unsigned step_cnt = 0;
  i128 ts = 0;
  i128 latency = 0;
  u64 cited_seq = 0;
  u64 ident = 0;
  u64 key = 0;
};

struct Measurement {
  u64 msg_idx = 0;
  u32 interval = 0;
  unsigned stream = 0;
  bool negative = false;
  i128 latency = 0;  // 64.16, magnitude when binned in a B-leads stream
  unsigned bin = 0;
  u64 key = 0;
  i128 ts = 0;
  u64 ident = 0;
};

struct Stats {
  u64 count = 0;
  u64 neg_count = 0;
  i128 min_lat = 0;
  i128 max_lat = 0;
  i128 sum_lat = 0;
  double sum_log2 = 0;  // exact log2, the design's may differ by 2^-12 per sample
};

struct PctResult {
  bool empty = true;
  unsigned bin = 0;
  u128 rank = 0;  // 32.24
  u64 below = 0;
  u64 bin_count = 0;
  double value_ns = 0;
};

struct StreamInterval {
  std::vector<u64> bins = std::vector<u64>(NumBins, 0);
  Stats stats;
  std::array<PctResult, NumPct> pct{};
  double gmean_ns = 0;
};

struct Alarm {
  unsigned stream = 0;
  unsigned pct = 0;
  u32 interval = 0;
  u64 count = 0;
  unsigned threshold = 0;
  unsigned exact_bin = 0;
  u64 msg_idx = 0;
  u64 key = 0;
  i128 ts = 0;
  u64 ident = 0;
};

struct Interval {
  u32 number = 0;
  u64 start_key = 0;
  i128 start_time = 0;
  i128 end_time = 0;
  std::map<unsigned, StreamInterval> streams;
  std::array<u32, NumPct> q{};
};

// counters by their register index
struct Counters {
  std::map<unsigned, u64> value;
  // counters that may lie this far below or above their value, where the specification gives a range
  std::map<unsigned, std::pair<u64, u64>> spread;
  void add(unsigned index, u64 amount = 1) {
    u64 &count = value[index];
    count = std::min<u64>(count + amount, 0xFFFFFFFFull);
  }
  void widen(unsigned index, u64 below, u64 above) {
    auto &range = spread[index];
    range.first += below;
    range.second += above;
  }
  u64 get(unsigned index) const {
    auto it = value.find(index);
    return it == value.end() ? 0 : it->second;
  }
  u64 lowest(unsigned index) const {
    auto it = spread.find(index);
    u64 below = it == spread.end() ? 0 : it->second.first;
    return get(index) - std::min(below, get(index));
  }
  u64 highest(unsigned index) const {
    auto it = spread.find(index);
    u64 above = it == spread.end() ? 0 : it->second.second;
    return std::min<u64>(get(index) + above, 0xFFFFFFFFull);
  }
  bool allows(unsigned index, u64 seen) const { return seen >= lowest(index) && seen <= highest(index); }

  // counts of a 100G group whose parser is not predicted, by the index of the group's first parser;
  // the four counters at index, index + 16, index + 32 and index + 48 share them
  std::map<unsigned, u64> shared;
  std::map<unsigned, std::pair<u64, u64>> shared_spread;
  void add_shared(unsigned index, u64 amount = 1) { shared[index] += amount; }
  void widen_shared(unsigned index, u64 below, u64 above) {
    auto &range = shared_spread[index];
    range.first += below;
    range.second += above;
  }
  u64 get_shared(unsigned index) const {
    auto it = shared.find(index);
    return it == shared.end() ? 0 : it->second;
  }
  bool shared_allows(unsigned index, u64 seen) const {
    auto it = shared_spread.find(index);
    u64 below = it == shared_spread.end() ? 0 : it->second.first;
    u64 above = it == shared_spread.end() ? 0 : it->second.second;
    u64 count = get_shared(index);
    return seen + std::min(below, count) >= count && seen <= count + above;
  }
};

// exact bin of a latency in 64.16 ns (non-negative)
unsigned bin_of(i128 latency);
// lower edge of a bin in ns
double bin_edge_ns(unsigned bin);
double log2_of(i128 latency);
u32 crc32(const u8 *data, size_t length);

class Model {
 public:
  Config cfg;
  u64 cycle0 = 0;  // harness cycle of time base cycle 0 (first cycle after reset)
  std::vector<std::pair<u64, u64>> incr_changes;      // harness cycle from which, increment 8.32
  std::vector<std::pair<u64, u64>> interval_changes;  // harness cycle from which, length in ns
  std::vector<Step> steps;
  std::vector<Slew> slews;

  // a group's mode in effect from a harness cycle on, after cfg.group_wide
  struct ModeChange {
    u64 cycle = 0;
    unsigned group = 0;
    bool wide = false;
  };
  std::vector<ModeChange> mode_changes;
  bool group_wide(unsigned group, u64 cycle) const;

  // with deal_exact false a frame that is not a tcp segment counts in the group sums, and no drop
  // is predicted
  bool deal_exact = true;

  // shadow sets, each applied at the first boundary after its request cycle; a later request
  // that meets the same boundary stands for the shadow as it then was
  struct Apply {
    u64 cycle = 0;
    Config shadow;
  };
  std::vector<Apply> applies;
  void request_apply(u64 cycle, const Config &shadow) { applies.push_back({cycle, shadow}); }

  void add_frame(const WireFrame &frame) { frames_.push_back(frame); }
  void run(u64 end_cycle);

  // time base outputs in time base cycle n
  i128 now(i64 n) const { return fine(n) >> 16; }
  i128 half_incr(i64 n) const {
    return n >= TimeLag ? (i128)(slew_incr(n - TimeLag - 1, incr_at(n - TimeLag - 1)) >> 17) : 0;
  }
  unsigned step_count(i64 n) const;
  bool slew_pending(i64 n) const;
  bool slew_active(i64 n) const;
  i64 tb_cycle(u64 harness_cycle) const { return (i64)harness_cycle - (i64)cycle0; }

  std::vector<Event> events;
  std::vector<Record> records;  // every message in merger order, before the enables
  std::vector<Measurement> measurements;
  std::vector<Interval> intervals;
  std::vector<Alarm> alarms;
  std::vector<u64> boundary_keys;
  std::vector<i64> boundary_cycles;
  std::vector<i64> skipped_cycles;
  std::vector<LengthSwitch> switches;
  u64 boundaries_skipped = 0;

  // cycles m < n whose increment was clamped, as status_o.incr_clamped shows in cycle n
  u64 incr_clamped(i64 n) const;
  u64 skipped_by(i64 n) const;
  Counters counters;
  std::array<std::vector<i128>, NumPorts> port_ts;

  bool record_enabled(const Record &record) const;

 private:
  struct TcpState {
    bool valid = false;
    u32 expected = 0;
    bool resync = false;
    bool carry_valid = false;
    std::vector<u8> carry;  // first 32 bytes of a cut message
    size_t carry_seen = 0;
    unsigned carry_remaining = 0;  // 0 while the length field is incomplete
  };
  struct RingEntry {
    bool written = false;
    bool seq_only = false;
    u32 tag = 0;
    i128 ts = 0;
    bool line_b = false;
    u32 stamp = 0;
    bool seen[2] = {false, false};
    bool marked = false;
  };
  struct OrderEntry {
    bool valid = false;
    unsigned session = 0;
    u64 order_id = 0;
    i128 ts = 0;
    u32 stamp = 0;
    bool acked = false;
    bool filled = false;
  };
  struct Tracker {
    std::array<bool, NumPct> armed{};
  };

  std::vector<WireFrame> frames_;

  // frames decided by a dealer, in decision order
  struct Dealt {
    int parser = -1;  // of the group, -1 when dropped
    i64 decision = 0;
    i64 wire_cycle = 0;   // cycle of /S/
    unsigned offset = 0;  // position of frame byte 0 in the /S/ word
    i64 eof_arrival = 0;
    u64 words = 0;
    u64 reserved = 0;
    i64 first_start = 0;  // cycle the reader starts the sof word
    i64 pair = 0;
    i64 verdict = 0;      // cycle the verdict is presented to the parser
  };
  std::array<std::vector<Dealt>, 2> dealt_;
  std::map<std::pair<int, size_t>, TcpState> tcp_;  // by rule and the set that started its generation
  std::vector<const Config *> sets_;                  // rule sets in force, the first until the first apply
  std::vector<u64> apply_keys_;                       // boundary key from which set k + 1 is in force
  std::vector<size_t> apply_boundaries_;
  std::vector<std::vector<bool>> changed_;            // rules whose definition set k brought
  size_t set_ = 0;                                    // set of the frame being parsed
  std::vector<std::vector<RingEntry>> ring_;
  std::vector<std::vector<OrderEntry>> order_;
  std::array<bool, 4> high_valid_{};
  std::array<u32, 4> high_seq_{};
  std::map<unsigned, Tracker> trackers_;
  i128 correction_ = 0;
  bool counting_only_ = false;
  bool holding_ = false;
  size_t message_end_ = 0;
  size_t tcp_framed_from_ = SIZE_MAX;  // payload byte of the first message framed in an in-order segment
  std::vector<Event> held_;
  const Config *rules_ = &cfg;    // rule set in force for the frame being parsed
  const Config *tracker_ = &cfg;  // thresholds in force for the current interval

  void front_end(const WireFrame &frame, u64 index);
  void wide_front_end(const WireFrame &frame, u64 index);
  int deal(const WireFrame &frame, size_t delivered);
  i128 byte_ts(const WireFrame &frame, size_t frame_byte) const;

  // parser of the frame being parsed, -1 while a 100G frame's parser is not predicted
  int parser_ = 0;
  int port_ = 0;
  unsigned parser_index(unsigned item) const;
  void count_parser(unsigned item);
  u64 parser_count(unsigned item) const;
  void widen_parser(unsigned item, u64 below, u64 above);
  void parse(const WireFrame &frame, u64 index, u64 key, unsigned step_cnt);
  // a bad frame's parse, for its counts only
  void parse_counting_only(const WireFrame &frame, u64 index);
  void extract(const Rule &rule, int rule_index, const WireFrame &frame, u64 index, const u8 *payload, size_t length,
               size_t payload_offset, u64 key, unsigned step_cnt, bool tcp, u32 tcp_seq, bool syn);
  void widen_short(const Rule &rule, const u8 *payload, size_t from, size_t ip_length, size_t delivered, size_t cut,
                   u64 framing_counted, bool tcp);
  void make_event(const Rule &rule, int rule_index, const WireFrame &frame, u64 index, const u8 *message,
                  size_t available, unsigned msg_index, i128 ts, u64 key, unsigned step_cnt, const u8 *packet_payload,
                  size_t packet_length);

  void find_changed_rules();
  void compute_firing();
  i64 step_candidate(const Step &step, i64 &hold) const;
  std::vector<LengthSwitch> compute_switches() const;
  i128 slewed(i64 m, u64 incr) const;
  u64 slew_incr(i64 m, u64 incr) const;
  void compute_boundaries(i64 end);
  u64 incr_at(i64 k) const;
  i128 fine(i64 n) const;
  i128 incr_sum(i64 last) const;
  i64 reaching_between(i64 from, i128 time, i64 limit) const;
  i64 first_reaching(i64 from, i128 time, i64 limit) const;
  void process(const Event &event, u64 msg_idx, u32 interval);
  void feed_update(const Event &event, Record &record, u64 msg_idx, u32 interval);
  void feed_cite(const Event &event, Record &record, u64 msg_idx, u32 interval);
  void order_insert(const Event &event, Record &record);
  void order_lookup(const Event &event, Record &record, u64 msg_idx, u32 interval);
  void measure(const Event &event, Record &record, unsigned stream, bool stream_en, unsigned neg_stream,
               bool neg_stream_en, i128 latency, u64 msg_idx, u32 interval);
  void hist_update(const Measurement &measurement);
  void hist_negative(unsigned stream, u32 interval);
  void close_interval(Interval &interval);
  void start_interval(u32 number, u64 key, i128 time);
  bool aged(u32 stamp, u64 key, u32 limit) const;
  unsigned order_set(unsigned session, u64 order_id) const;
  void count_feed(unsigned channel, unsigned item, u64 amount = 1);
};

// inline pass-through

constexpr unsigned InlineDelay = 2;
constexpr unsigned InlineOpenLimit = 2048;
// the local fault ordered set and four idles, in both modes
constexpr u64 LocalFaultData = 0x070707070100009Cull;
constexpr u8 LocalFaultCtrl = 0xF1;
constexpr u32 InlineCtrlAddr = 0x4090;
constexpr u32 InlineStatusAddr = 0x4094;
constexpr unsigned InlineCounterBase = 464;

// Source words are switched, and the transmit words checked, Settle cycles after they are
// received, because a write answered in cycle b switches the source words from b - 4 on.
class InlineModel {
 public:
  static constexpr unsigned Settle = 4;

  InlineModel() {
    for (auto &open : open_) open = true;
  }

  struct Mismatch {
    u64 cycle;
    unsigned port;
    unsigned column;  // 4-byte column at 25G, lane word at 100G
    u64 expected_data, seen_data;
    u8 expected_ctrl, seen_ctrl;
  };

  // monitor totals
  u64 columns_checked = 0;
  u64 columns_forwarded = 0;
  u64 columns_fault = 0;
  u64 words_untracked = 0;  // source words not tracked while the link domain was in reset
  u64 late_loads = 0;       // loads that reached the model after their first source word
  u64 refused_loads = 0;    // loads ignored for a mode change while a port might forward
  u64 switches[NumPorts] = {};  // forwarding changes per transmit port
  u64 check_from = 0;           // first transmit cycle compared

  // one call per cycle: rst_link_ni as driven, whether the register block is in reset, the receive
  // words and the sampled transmit words of that cycle; returns the mismatches of the transmit
  // words of cycle - Settle + InlineDelay
  unsigned clock(u64 cycle, bool link_low, bool regs_reset, const u64 rxd[NumPorts], const u8 rxc[NumPorts],
                 const u64 txd[NumPorts], const u8 txc[NumPorts], Mismatch out[2 * NumPorts]);
  // the words received up to cycle last - InlineDelay, switched without waiting for later responses
  unsigned flush(u64 last, Mismatch out[4 * NumPorts]);

  // a write to INLINE_CTRL or INLINE_STATUS with its later handshake in h and its B response in b;
  // returns the cycle in which an OKAY response is due, or 0 for SLVERR
  u64 answered(u64 h, u64 b, u32 addr, u32 data, u32 strb, unsigned resp);
  // the same write left without a response because rst_ni was first low in cycle r; returns
  // whether it is loaded
  bool abandoned(u64 h, u64 r, u32 addr, u32 data, u32 strb);

  // link domain state after the last source word switched
  u8 enables() const { return enables_; }
  bool mode_100g() const { return mode_100g_; }
  bool forwarding(unsigned q) const;
  bool reset_seen() const { return reset_seen_; }
  bool ready() const { return ready_at(last_word_); }
  u32 status() const;  // INLINE_STATUS image: LINK_READY, LINK_RESET, MODE_100G, FORWARDING
  i64 last_word() const { return last_word_; }

  // /S/ sent per transmit port, since the last rst_ni release and in total; the _at form gives
  // the count of the transmit words up to cycle c, for c within the last History cycles checked
  static constexpr unsigned History = 64;
  u64 frames_since_reset(unsigned q) const { return since_reset_[q]; }
  u64 frames_total(unsigned q) const { return total_[q]; }
  u64 frames_since_reset_at(unsigned q, u64 c) const;
  i64 last_checked() const { return last_word_ + (i64)InlineDelay; }

 private:
  static constexpr unsigned Ring = 16;
  struct Slot {
    u64 rxd[NumPorts] = {}, txd[NumPorts] = {};
    u8 rxc[NumPorts] = {}, txc[NumPorts] = {};
    bool link_low = true;
    bool regs_reset = true;
    bool ready = false;  // link domain ready flag
  };
  struct Load {
    i64 from;
    bool ctrl;
    u32 data;
    u32 strb;
    bool needs_ready;
  };
  Slot ring_[Ring];
  i64 recorded_ = -1;   // last cycle recorded
  i64 last_word_ = -3;  // last source word switched
  i64 link_release_ = 0;
  i64 regs_release_ = 0;
  i64 closed_from_ = 0;  // first cycle in which the previous handshake is seen closed
  std::vector<Load> loads_;

  u8 enables_ = 0;
  bool mode_100g_ = false;
  bool reset_seen_ = true;
  // per source stream: port p at 25G, 4g for group g at 100G
  bool open_[NumPorts];
  unsigned age_[NumPorts] = {};
  bool forward_[NumPorts] = {};

  u64 since_reset_[NumPorts] = {};
  u64 total_[NumPorts] = {};
  u64 count_ring_[History][NumPorts] = {};

  Slot &slot(i64 c) { return ring_[(u64)(c + Ring) % Ring]; }
  const Slot &slot(i64 c) const { return ring_[(u64)(c + Ring) % Ring]; }
  bool link_low_at(i64 c) const { return c < 0 || c > recorded_ || slot(c).link_low; }
  bool link_in_reset(i64 c) const { return link_low_at(c) || link_low_at(c - 1) || link_low_at(c - 2); }
  bool ready_at(i64 c) const { return c >= 0 && c <= recorded_ && slot(c).ready; }
  i64 decision(u64 h) const;
  void reset_link();
  void apply(const Load &load);
  unsigned word(i64 t, Mismatch *out);
};

// percentile of a histogram by the rank rule, rank in 32.24
PctResult percentile(const std::vector<u64> &bins, u64 count, u32 q);
double pct_value_ns(const PctResult &result);

}  // namespace kltm
