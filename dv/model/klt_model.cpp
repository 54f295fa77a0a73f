#include "klt_model.h"

#include <algorithm>
#include <cmath>
#include <cstring>
#include <limits>

#include "klt_regs.h"

namespace kltm {

const char *kind_name(int kind) {
  static const char *names[] = {"none", "update", "order", "ack", "fill", "seq-only", "?", "token"};
  return (kind >= 0 && kind < 8) ? names[kind] : "?";
}

const char *outcome_name(int outcome) {
  static const char *names[] = {"none",    "stored",    "measured",   "negative", "expired",  "missing",
                                "stale",   "unmatched", "duplicate",  "subsequent", "late-fill", "dropped"};
  return (outcome >= 0 && outcome < 12) ? names[outcome] : "?";
}

u32 crc32(const u8 *data, size_t length) {
  static u32 table[256];
  static bool ready = false;
  if (!ready) {
    for (u32 n = 0; n < 256; n++) {
      u32 c = n;
      for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
      table[n] = c;
    }
    ready = true;
  }
  u32 crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; i++) crc = table[(crc ^ data[i]) & 0xFF] ^ (crc >> 8);
  return crc ^ 0xFFFFFFFFu;
}

// bins

unsigned bin_of(i128 latency) {
  const i128 one = (i128)1 << TimeFrac;
  if (latency < one) return 0;
  if (latency >= (one << 30)) return BinOverflow;
  int exponent = 0;
  while ((latency >> (TimeFrac + exponent + 1)) != 0) exponent++;

  // the sub-bin edges 2^(j/32) are irrational for j > 0, so only j = 0 can tie
  long double mantissa = (long double)(u64)latency / (long double)((u64)1 << (TimeFrac + exponent));
  unsigned sub = 0;
  for (unsigned j = 1; j < 32; j++) {
    if (mantissa >= powl(2.0L, (long double)j / 32.0L)) sub = j;
  }
  return 1 + 32 * exponent + sub;
}

double bin_edge_ns(unsigned bin) {
  if (bin == 0) return 0.0;
  return std::exp2((double)(bin - 1) / 32.0);
}

double log2_of(i128 latency) {
  unsigned bin = bin_of(latency);
  if (bin == 0) return 0.0;
  if (bin == BinOverflow) return 30.0;
  return (double)std::log2((long double)(u64)latency / 65536.0L);
}

PctResult percentile(const std::vector<u64> &bins, u64 count, u32 q) {
  PctResult result;
  if (count == 0) return result;
  result.empty = false;
  result.rank = (u128)q * count;
  u128 cum = 0;
  for (unsigned m = 0; m < bins.size(); m++) {
    u128 next = cum + bins[m];
    if ((cum << QFrac) < result.rank && result.rank <= (next << QFrac)) {
      result.bin = m;
      result.below = (u64)cum;
      result.bin_count = bins[m];
      break;
    }
    cum = next;
  }
  result.value_ns = pct_value_ns(result);
  return result;
}

double pct_value_ns(const PctResult &result) {
  if (result.empty || result.bin == 0 || result.bin >= (unsigned)BinOverflow || result.bin_count == 0) return 0.0;
  long double fraction = ((long double)result.rank / (long double)(1u << QFrac) - (long double)result.below) /
                         (long double)result.bin_count;
  return (double)exp2l(((long double)result.bin - 1.0L + fraction) / 32.0L);
}

// time base

u64 Model::incr_at(i64 k) const {
  u64 value = 0x28F5C28F6ull;
  for (const auto &change : incr_changes)
    if (tb_cycle(change.first) <= k) value = change.second;
  return value;
}

// increment for cycle m + 1 from I(m) with the active slew, before and after the clamp to one unit
i128 Model::slewed(i64 m, u64 incr) const {
  i128 value = incr;
  for (size_t i = 0; i < slews.size(); i++) {
    const Slew &slew = slews[i];
    if (!slew.fire || m + 1 < (i64)slew.fire || m + 1 >= (i64)slew.fire + (i64)slew.cycles) continue;
    bool replaced = false;
    for (const Slew &later : slews)
      if (later.fire > slew.fire && (i64)later.fire <= m + 1) replaced = true;
    if (!replaced) value += slew.offset;
  }
  return value;
}

u64 Model::slew_incr(i64 m, u64 incr) const {
  i128 value = slewed(m, incr);
  return value < 1 ? 1 : (u64)value;
}

u64 Model::incr_clamped(i64 n) const {
  // E is constant between these cycles
  std::vector<i64> edges = {0, n};
  for (const auto &change : incr_changes) edges.push_back(tb_cycle(change.first) + 1);
  for (const Slew &slew : slews) {
    if (!slew.fire) continue;
    edges.push_back((i64)slew.fire);
    edges.push_back((i64)slew.fire + (i64)slew.cycles);
  }
  std::sort(edges.begin(), edges.end());
  edges.erase(std::unique(edges.begin(), edges.end()), edges.end());

  u64 count = 0;
  for (size_t i = 0; i + 1 < edges.size(); i++) {
    i64 first = edges[i], next = edges[i + 1];
    if (first < 0 || next > n || first >= next) continue;
    if (slewed(first - 1, incr_at(first - 1)) < 1) count += (u64)(next - first);
  }
  return std::min<u64>(count, 0xFFFFFFFFull);
}

// sum of E(k + 1) for k = -1 .. last, E being I(k) with the slew and the floor of one unit
i128 Model::incr_sum(i64 last) const {
  if (last < -1) return 0;
  std::vector<std::pair<i64, u64>> pieces = {{-1, 0x28F5C28F6ull}};
  for (const auto &change : incr_changes) pieces.push_back({std::max<i64>(tb_cycle(change.first), -1), change.second});
  i128 sum = 0;
  for (size_t i = 0; i < pieces.size(); i++) {
    i64 from = pieces[i].first;
    i64 to = i + 1 < pieces.size() ? pieces[i + 1].first - 1 : last;
    to = std::min(to, last);
    if (to < from) continue;
    u64 floor_value = std::max<u64>(pieces[i].second, 1);
    sum += (i128)floor_value * (i128)(to - from + 1);

    // cycles under a slew, which a later slew cuts short
    for (const Slew &slew : slews) {
      if (!slew.fire) continue;
      i64 end = (i64)slew.fire + (i64)slew.cycles - 2;
      for (const Slew &other : slews)
        if (other.fire > slew.fire) end = std::min<i64>(end, (i64)other.fire - 2);
      i64 first = std::max<i64>(from, (i64)slew.fire - 1);
      end = std::min(end, to);
      if (end < first) continue;
      i128 value = (i128)pieces[i].second + slew.offset;
      i128 slewed = value < 1 ? 1 : value;
      sum += (slewed - (i128)floor_value) * (i128)(end - first + 1);
    }
  }
  return sum;
}

// internal time A(n) in 2^-32 ns
i128 Model::fine(i64 n) const {
  if (n <= TimeLag) return 0;
  i128 value = incr_sum(n - TimeLag - 2);
  for (const Step &step : steps)
    if (step.fire && (i64)step.fire + TimeLag + 1 <= n) value += step.offset << 16;
  return value & (((i128)1 << 96) - 1);
}

unsigned Model::step_count(i64 n) const {
  unsigned count = 0;
  for (const Step &step : steps)
    if (step.fire && (i64)step.fire + TimeLag + 1 <= n) count++;
  return count;
}

// no step becomes visible between from and limit, so once reached a time stays reached
i64 Model::reaching_between(i64 from, i128 time, i64 limit) const {
  if (time_reached(now(from), time)) return from;
  i64 stride = 1;
  i64 low = from;
  i64 high = from + 1;
  while (high < limit && !time_reached(now(high), time)) {
    low = high;
    stride *= 2;
    high = from + stride;
  }
  if (high >= limit && !time_reached(now(limit), time)) return -1;
  high = std::min(high, limit);
  while (high - low > 1) {
    i64 mid = low + (high - low) / 2;
    if (time_reached(now(mid), time))
      high = mid;
    else
      low = mid;
  }
  return high;
}

// first cycle from which on the time reaches a scheduled time, searched between the cycles in
// which the steps fired so far become visible
i64 Model::first_reaching(i64 from, i128 time, i64 limit) const {
  std::vector<i64> cuts;
  for (const Step &step : steps) {
    i64 visible = (i64)step.fire + TimeLag + 1;
    if (step.fire && visible > from && visible <= limit) cuts.push_back(visible);
  }
  std::sort(cuts.begin(), cuts.end());
  cuts.push_back(limit + 1);
  i64 first = from;
  for (i64 cut : cuts) {
    if (cut > first) {
      i64 found = reaching_between(first, time, cut - 1);
      if (found >= 0) return found;
    }
    first = cut;
  }
  return -1;
}

bool Model::slew_pending(i64 n) const {
  for (size_t i = 0; i < slews.size(); i++) {
    i64 arm = tb_cycle(slews[i].arm_cycle);
    if (arm >= n) continue;
    if (i + 1 < slews.size() && tb_cycle(slews[i + 1].arm_cycle) < n) continue;
    if (!slews[i].fire || n < (i64)slews[i].fire) return true;
  }
  return false;
}

// a slew ends early when a later one fires, one of zero cycles included
bool Model::slew_active(i64 n) const {
  for (const Slew &slew : slews) {
    if (!slew.fire || n < (i64)slew.fire || n >= (i64)slew.fire + (i64)slew.cycles) continue;
    bool replaced = false;
    for (const Slew &later : slews)
      if (later.fire > slew.fire && (i64)later.fire <= n) replaced = true;
    if (!replaced) return true;
  }
  return false;
}

// firing cycle of a step, with its hold from the later of its arm and the last length switch
// and the steps decided so far, -1 for never
i64 Model::step_candidate(const Step &step, i64 &hold) const {
  std::vector<LengthSwitch> known = compute_switches();
  hold = tb_cycle(step.arm_cycle);
  for (;;) {
    i64 fire = first_reaching(hold + StepHold, step.at, hold + StepHold + (1ll << 40));
    if (fire < 0) return -1;
    i64 later = hold;
    for (const LengthSwitch &change : known)
      if (change.cycle > hold && change.cycle <= fire) later = std::max(later, change.cycle);
    if (later == hold) return fire;
    hold = later;
  }
}

// steps and slews in the order of their firing, each on the time that the earlier ones made; a
// firing in cycle c moves the time from c + 5, so the earliest candidate is exact
void Model::compute_firing() {
  std::sort(steps.begin(), steps.end(), [](const Step &a, const Step &b) { return a.arm_cycle < b.arm_cycle; });
  std::sort(slews.begin(), slews.end(), [](const Slew &a, const Slew &b) { return a.arm_cycle < b.arm_cycle; });
  for (Step &step : steps) {
    step.fire = 0;
    step.hold = 0;
  }
  for (Slew &slew : slews) slew.fire = 0;

  constexpr i64 Never = std::numeric_limits<i64>::max();
  size_t next_step = 0, next_slew = 0;
  while (next_step < steps.size() || next_slew < slews.size()) {
    // an arm up to the cycle before the firing one replaces the pending item
    i64 step_fire = -1, step_hold = 0, step_key = Never;
    if (next_step < steps.size()) {
      step_fire = step_candidate(steps[next_step], step_hold);
      if (step_fire >= 0) step_key = step_fire;
      if (next_step + 1 < steps.size()) {
        i64 replaced = tb_cycle(steps[next_step + 1].arm_cycle) + 1;
        if (step_fire >= replaced) step_fire = -1;
        step_key = std::min(step_key, replaced);
      }
    }
    i64 slew_fire = -1, slew_key = Never;
    if (next_slew < slews.size()) {
      i64 from = tb_cycle(slews[next_slew].arm_cycle) + SlewHold;
      slew_fire = first_reaching(from, slews[next_slew].at, from + (1ll << 40));
      if (slew_fire >= 0) slew_key = slew_fire;
      if (next_slew + 1 < slews.size()) {
        i64 replaced = tb_cycle(slews[next_slew + 1].arm_cycle) + 1;
        if (slew_fire >= replaced) slew_fire = -1;
        slew_key = std::min(slew_key, replaced);
      }
    }
    i64 key = std::min(step_key, slew_key);
    if (key == Never) break;

    // a step and a slew of the same cycle are both decided on the time before either
    if (step_key == key) {
      if (step_fire == key) {
        steps[next_step].fire = (u64)step_fire;
        steps[next_step].hold = step_hold;
      }
      next_step++;
    }
    if (slew_key == key) {
      if (slew_fire == key) slews[next_slew].fire = (u64)slew_fire;
      next_slew++;
    }
  }
  switches = compute_switches();
}

// new lengths in force, with the steps fired so far restarting a running lead
std::vector<LengthSwitch> Model::compute_switches() const {
  std::map<i64, u64> requested;
  requested[0] = 1000000;
  for (const auto &change : interval_changes) requested[std::max<i64>(tb_cycle(change.first), 0)] = change.second;

  struct Start {
    i64 cycle;
    bool step;
    u64 length;
  };
  std::vector<Start> starts;
  u64 previous = 0;
  for (const auto &entry : requested) {
    if (entry.second != previous) starts.push_back({entry.first, false, entry.second});
    previous = entry.second;
  }
  for (const Step &step : steps)
    if (step.fire) starts.push_back({(i64)step.fire, true, 0});
  std::stable_sort(starts.begin(), starts.end(), [](const Start &a, const Start &b) { return a.cycle < b.cycle; });

  std::vector<LengthSwitch> result;
  bool running = false;
  LengthSwitch lead;
  i64 restart_until = -1;
  u64 value = 0;
  for (const Start &start : starts) {
    if (running && lead.lead + LengthLead < start.cycle) {
      lead.cycle = lead.lead + LengthLead;
      result.push_back(lead);
      running = false;
    }
    if (start.step) {
      restart_until = start.cycle + TimeLag + 1;
      if (running) lead.lead = restart_until;
      continue;
    }
    value = start.length;
    running = true;
    lead.length = value;
    lead.lead = start.cycle <= restart_until ? restart_until : start.cycle;
  }
  if (running) {
    lead.cycle = lead.lead + LengthLead;
    result.push_back(lead);
  }
  return result;
}

// a negative age, seen by an event released late, is live
bool Model::aged(u32 stamp, u64 key, u32 limit) const {
  u32 now = (u32)(key >> 10) & 0x3FFFFF;
  u32 age = (now - stamp) & 0x3FFFFF;
  if (age & 0x200000) return false;
  return age > std::min<u64>(limit, AgeLimitMax);
}

unsigned Model::order_set(unsigned session, u64 order_id) const {
  unsigned bits = 0;
  while ((1u << bits) < cfg.order_sets) bits++;
  u32 salt = cfg.order_salt;
  u128 key = ((u128)(session & 0x3F) << 64) | order_id;
  u128 pattern = ((u128)(salt & 0x3F) << 64) | ((u128)salt << 32) | salt;
  key ^= pattern;
  unsigned set = 0;
  for (unsigned at = 0; at < 70; at += bits) set ^= (unsigned)(key >> at) & ((1u << bits) - 1);
  return set;
}

void Model::count_feed(unsigned channel, unsigned item, u64 amount) { counters.add(KLT_CNT_FEED(channel, item), amount); }

// front end

static u64 read_field(const u8 *data, size_t available, unsigned offset, unsigned width, bool big_endian) {
  u64 value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned at = big_endian ? offset + i : offset + width - 1 - i;
    u8 byte = at < available ? data[at] : 0;
    value = (value << 8) | byte;
  }
  return value;
}

unsigned Model::parser_index(unsigned item) const {
  return KLT_CNT_PARSER(parser_ >= 0 ? parser_ : 4 * (port_ / 4), item);
}

void Model::count_parser(unsigned item) {
  if (parser_ >= 0)
    counters.add(parser_index(item));
  else
    counters.add_shared(parser_index(item));
}

u64 Model::parser_count(unsigned item) const {
  return parser_ >= 0 ? counters.get(parser_index(item)) : counters.get_shared(parser_index(item));
}

void Model::widen_parser(unsigned item, u64 below, u64 above) {
  if (parser_ >= 0)
    counters.widen(parser_index(item), below, above);
  else
    counters.widen_shared(parser_index(item), below, above);
}

bool Model::group_wide(unsigned group, u64 cycle) const {
  bool wide = cfg.group_wide[group];
  for (const ModeChange &change : mode_changes)
    if (change.group == group && change.cycle <= cycle) wide = change.wide;
  return wide;
}

void Model::parse_counting_only(const WireFrame &frame, u64 index) {
  counting_only_ = true;
  rules_ = &cfg;
  set_ = 0;
  parse(frame, index, 0, 0);
  counting_only_ = false;
}

void Model::front_end(const WireFrame &frame, u64 index) {
  // the lanes of a group reach only the front end of the group's mode
  if (frame.wide != group_wide(frame.port / 4, frame.cycle)) return;
  parser_ = port_ = frame.port;
  if (frame.wide) return wide_front_end(frame, index);
  const PortCfg &port = cfg.port[frame.port];
  size_t length = frame.bytes.size();
  if (!port.enable) {
    counters.add(KLT_CNT_FE(frame.port, KLT_CNT_FE_DISCARD));
    return;
  }

  // every flag counts on its own
  bool cut = length > port.max_len;
  if (cut) length = 8 * (port.max_len / 8 + 1);
  bool ended_at_t = !frame.truncated && !frame.ended_other;
  bool crc_bad = ended_at_t && !cut && crc32(frame.bytes.data(), length) != 0x2144DF1Cu;
  bool runt = length < 64;
  bool oversize = length > port.max_len;
  bool err_char = frame.err_char || frame.ended_other;
  bool good = !crc_bad && !runt && !oversize && !err_char && !frame.truncated;
  counters.add(KLT_CNT_FE(frame.port, KLT_CNT_FE_FRAME));
  if (good) counters.add(KLT_CNT_FE(frame.port, KLT_CNT_FE_BYTES), length);
  if (crc_bad) counters.add(KLT_CNT_FE(frame.port, KLT_CNT_FE_CRC_ERR));
  if (runt) counters.add(KLT_CNT_FE(frame.port, KLT_CNT_FE_RUNT));
  if (oversize) counters.add(KLT_CNT_FE(frame.port, KLT_CNT_FE_OVERSIZE));
  if (err_char) counters.add(KLT_CNT_FE(frame.port, KLT_CNT_FE_ERR_CHAR));
  if (frame.truncated) counters.add(KLT_CNT_FE(frame.port, KLT_CNT_FE_TRUNCATED));
  // the parser still works on a bad frame and counts it, then rolls its events back
  if (!good) return parse_counting_only(frame, index);

  i64 start = tb_cycle(frame.cycle);
  i128 correction = (i128)port.corr_ps * 65536;
  i128 rounded = correction >= 0 ? (correction + 500) / 1000 : -((-correction + 500) / 1000);
  i128 ts = wrap_time(now(start) + (frame.lane4 ? half_incr(start) : 0) + rounded);
  u64 key = 2 * (u64)start + (frame.lane4 ? 1 : 0);
  port_ts[frame.port].push_back(ts);
  correction_ = rounded;
  set_ = 0;
  while (set_ < apply_keys_.size() && key >= apply_keys_[set_]) set_++;
  rules_ = sets_[set_];
  parse(frame, index, key, step_count(start));
}

// 100G front end and dealer

static i128 correction_of(i64 corr_ps) {
  i128 correction = (i128)corr_ps * 65536;
  return correction >= 0 ? (correction + 500) / 1000 : -((-correction + 500) / 1000);
}

i128 Model::byte_ts(const WireFrame &frame, size_t frame_byte) const {
  i64 start = tb_cycle(frame.cycle);
  size_t lane = frame.lane + 1 + frame_byte / 8;
  i64 cycle = start + (i64)(lane / 4);
  i128 time = now(cycle) + (i128)(lane % 4) * (half_incr(cycle) >> 1) + correction_;
  if (frame_byte % 8 >= 4) time += half_incr(start) >> 2;
  return wrap_time(time);
}

void Model::wide_front_end(const WireFrame &frame, u64 index) {
  const PortCfg &port = cfg.port[frame.port];
  auto count = [&](unsigned item, u64 amount = 1) { counters.add(KLT_CNT_FE(frame.port, item), amount); };
  if (!port.enable) return count(KLT_CNT_FE_DISCARD);
  if (frame.bytes.empty()) return count(KLT_CNT_FE_RUNT);

  // a frame that grows past the block holding max_len is cut there
  size_t cut_length = 8 * (port.max_len / 8 + 1);
  bool cut = frame.bytes.size() > cut_length;
  size_t length = cut ? cut_length : frame.bytes.size();
  bool error_char = false;
  for (const auto &control : frame.controls) error_char = error_char || control.first < length;
  bool ended_at_t = frame.end_char == 0xFD;
  bool truncated = !cut && frame.end_char == 0xFB;
  bool crc_bad = ended_at_t && !cut && crc32(frame.bytes.data(), length) != 0x2144DF1Cu;
  bool runt = length < 64;
  bool oversize = length > port.max_len;
  bool err_char = error_char || (!cut && !ended_at_t && !truncated);
  bool good = !crc_bad && !runt && !oversize && !err_char && !truncated;
  count(KLT_CNT_FE_FRAME);
  if (good) count(KLT_CNT_FE_BYTES, std::min<size_t>(length, 16383));
  if (crc_bad) count(KLT_CNT_FE_CRC_ERR);
  if (runt) count(KLT_CNT_FE_RUNT);
  if (oversize) count(KLT_CNT_FE_OVERSIZE);
  if (err_char) count(KLT_CNT_FE_ERR_CHAR);
  if (truncated) count(KLT_CNT_FE_TRUNCATED);

  int parser = deal(frame, length);
  if (parser == -1) return count(KLT_CNT_FE_DEAL_DROP);
  parser_ = parser >= 0 ? parser : -1;
  count_parser(KLT_CNT_PARSER_DEALT);

  i64 start = tb_cycle(frame.cycle);
  correction_ = correction_of(port.corr_ps);
  if (!good) return parse_counting_only(frame, index);
  i128 ts = wrap_time(now(start) + (i128)frame.lane * (half_incr(start) >> 1) + correction_);
  u64 key = 2 * (u64)start + (frame.lane >= 2 ? 1 : 0);
  port_ts[frame.port].push_back(ts);
  set_ = 0;
  while (set_ < apply_keys_.size() && key >= apply_keys_[set_]) set_++;
  rules_ = sets_[set_];
  parse(frame, index, key, step_count(start));
}

// ipv4 addresses and tcp ports of a frame the dealer takes for a tcp segment, by its first 88 bytes
static bool tcp_ports_present(const std::vector<u8> &b, size_t delivered, u32 &source, u32 &destination,
                              unsigned &source_port, unsigned &destination_port) {
  auto byte = [&](size_t at) { return at < std::min<size_t>(delivered, 88) ? b[at] : -1; };
  auto tag = [&](size_t at) {
    int high = byte(at), low = byte(at + 1);
    return high >= 0 && low >= 0 && (((high << 8) | low) == 0x8100 || ((high << 8) | low) == 0x88A8);
  };
  auto ipv4 = [&](size_t at) { return byte(at) == 0x08 && byte(at + 1) == 0x00; };
  size_t start = 0;
  if (ipv4(12))
    start = 14;
  else if (tag(12) && ipv4(16))
    start = 18;
  else if (tag(12) && tag(16) && ipv4(20))
    start = 22;
  else
    return false;
  if (byte(start) < 0 || (byte(start) >> 4) != 4 || (byte(start) & 0xF) < 5) return false;
  if (byte(start + 6) < 0 || byte(start + 7) < 0 || (byte(start + 6) & 0x3F) || byte(start + 7)) return false;
  if (byte(start + 9) != 6) return false;
  size_t ports = start + 4 * (size_t)(byte(start) & 0xF);
  if (ports + 4 > delivered) return false;
  auto word = [&](size_t at) { return ((u32)b[at] << 24) | ((u32)b[at + 1] << 16) | ((u32)b[at + 2] << 8) | b[at + 3]; };
  source = word(start + 12);
  destination = word(start + 16);
  source_port = (b[ports] << 8) | b[ports + 1];
  destination_port = (b[ports + 2] << 8) | b[ports + 3];
  return true;
}

// start records and verdicts per parser, Cfg.PayloadBufDepth / 8
constexpr u64 DealSlots = 64;

// the wait limit, Cfg.PayloadBufDepth - 2
constexpr u64 DealWaitLimit = 510;

static unsigned fold2(u32 value, unsigned bits) {
  unsigned folded = 0;
  for (unsigned j = 0; j < bits; j += 2) folded ^= (value >> j) & 3;
  return folded;
}

// the dealer's parser for a frame (port number), -1 for a drop, -2 where it is not predicted.
// Blocks of lane word c reach the dealer in cycle c + 5 and the verdict of a frame whose last word
// is E in cycle E + 6, which fixes every figure of the placement rule except the parser's payload level.
int Model::deal(const WireFrame &frame, size_t delivered) {
  unsigned group = frame.port / 4;
  auto &log = dealt_[group];
  Dealt next;
  i64 sof_arrival = (i64)wide_byte_cycle(frame, 0) + 5;
  i64 last_word = (i64)wide_byte_cycle(frame, delivered - 1);
  next.decision = sof_arrival + 5;
  next.wire_cycle = (i64)frame.cycle;
  next.offset = 8 * frame.lane + 8;
  next.eof_arrival = last_word + 5;
  next.words = (delivered + 7) / 8;
  next.reserved = cfg.port[frame.port].max_len / 8 + 1;
  i64 verdict_arrival = last_word + 6;
  i64 d = next.decision;

  u32 source = 0, destination = 0;
  unsigned source_port = 0, destination_port = 0;
  bool tcp = tcp_ports_present(frame.bytes, delivered, source, destination, source_port, destination_port);

  // Figures of each parser in the decision cycle. The fit is checked against free space, slots and the
  // wait figure plus R, which is the whole wait limit while the parser's payload level is 0. A drop or
  // a move to another parser caused by a nonzero level is not predicted, because the model does not
  // follow that level. A test that can reach it marks the frames it expects dropped (dealer_drop).
  std::array<u64, 4> used{}, wait{}, held{}, slots{};
  for (const Dealt &old : log) {
    if (old.parser < 0 || old.decision >= d) continue;
    u64 started = old.first_start >= d ? 0 : std::min<u64>(old.words, (u64)(d - old.first_start));
    u64 presented = old.first_start + 3 >= d ? 0 : std::min<u64>(old.words, (u64)(d - 3 - old.first_start));
    u64 counted = old.eof_arrival >= d ? old.reserved : old.words;
    used[old.parser] += counted - started;
    wait[old.parser] += counted - presented;
    slots[old.parser] += old.verdict >= d;
    for (u64 j = started; j < old.words; j++) held[old.parser] += old.wire_cycle + (i64)((old.offset + 8 * j) / 32) + 5 <= d - 7;
  }
  // a tcp segment goes to parser h only, any other frame to the lowest held figure among the parsers
  // it fits, the lowest index on a tie
  auto fits = [&](int i) {
    return cfg.deal_buffer_words >= used[i] + next.reserved && wait[i] + next.reserved <= DealWaitLimit &&
           slots[i] < DealSlots;
  };
  int offered = -1;
  bool fit = false;
  if (tcp) {
    offered = (int)(fold2(source ^ destination, 32) ^ fold2(source_port ^ destination_port, 16));
    fit = fits(offered);
  } else {
    for (int i = 0; i < 4; i++)
      if (fits(i) && (offered < 0 || held[i] < held[offered])) offered = i;
    fit = offered >= 0;
  }
  bool placed = fit && !frame.dealer_drop;
  if (!deal_exact) placed = !frame.dealer_drop;
  bool known = tcp || deal_exact;

  i64 last_pair = 0;
  for (const Dealt &old : log) last_pair = std::max(last_pair, old.pair);
  next.pair = std::max({verdict_arrival + 1, d + 1, last_pair + 1});
  if (placed && known) {
    next.parser = offered;
    i64 first = sof_arrival + 7;
    i64 previous_verdict = 0;
    for (const Dealt &old : log) {
      if (old.parser != offered) continue;
      first = std::max({first, old.first_start + (i64)old.words - 1 + 2, old.first_start + 10, old.pair + 1});
      previous_verdict = std::max(previous_verdict, old.verdict);
    }
    next.first_start = first;
    i64 eof_presented = first + (i64)next.words - 1 + 3;
    next.verdict = std::max({eof_presented + 1, next.pair + 2, previous_verdict + 1});
  }
  log.push_back(next);
  if (!placed) return -1;
  return known ? (int)(4 * group) + offered : -2;
}

// parser

static bool prefix_match(u32 address, u32 prefix, unsigned length) {
  if (length == 0) return true;
  if (length >= 32) return address == prefix;
  return ((address ^ prefix) >> (32 - length)) == 0;
}

// kind of an event by the type field, KindNone for a message that is skipped
static int message_kind(const Profile &profile, bool feed, const u8 *message, size_t available, bool &unmapped) {
  unsigned type = (unsigned)read_field(message, available, profile.type.offset, profile.type.width,
                                       profile.type.big_endian);
  int kind = KindNone;
  for (const TypeMap &map : profile.type_map) {
    if (map.valid && map.value == type) {
      kind = map.kind;
      break;
    }
  }
  bool usable = feed ? (kind == KindUpdate || kind == KindSeqOnly)
                     : (kind == KindOrder || kind == KindAck || kind == KindFill);
  unmapped = !usable;
  if (usable) return kind;
  return feed ? KindSeqOnly : KindNone;
}

// length of the message at data, 0 for a framing error, -1 when the length field is incomplete
static i64 message_length(const Profile &profile, const u8 *data, size_t available) {
  if (profile.len.width == 0) return profile.min_len;
  if (profile.len.offset + profile.len.width > available) return -1;
  u64 value = read_field(data, available, profile.len.offset, profile.len.width, profile.len.big_endian);
  if (value >= 65536) return 0;
  i64 length = (i64)value + profile.len_adjust;
  if (length < (i64)profile.min_len || length < 1) return 0;
  return length;
}

void Model::parse(const WireFrame &frame, u64 index, u64 key, unsigned step_cnt) {
  const u8 *b = frame.bytes.data();
  size_t delivered = std::min(frame.bytes.size(), (size_t)8 * (cfg.port[frame.port].max_len / 8 + 1));
  size_t frame_end = delivered >= 4 ? delivered - 4 : 0;
  auto count = [&](unsigned item) { count_parser(item); };

  // ethernet and up to two vlan tags
  if (delivered <= 16) return count(KLT_CNT_PARSER_NON_IP);
  size_t at = 12;
  bool vlan_valid = false;
  unsigned vlan_id = 0;
  unsigned ethertype = (b[at] << 8) | b[at + 1];
  int tags = 0;
  while (ethertype == 0x8100 || ethertype == 0x88A8) {
    if (++tags > 2 || at + 8 > delivered) return count(KLT_CNT_PARSER_NON_IP);
    if (!vlan_valid) vlan_id = ((b[at + 2] << 8) | b[at + 3]) & 0xFFF;
    vlan_valid = true;
    at += 4;
    ethertype = (b[at] << 8) | b[at + 1];
  }
  at += 2;
  if (ethertype != 0x0800) return count(KLT_CNT_PARSER_NON_IP);

  // ipv4
  const u8 *ip = b + at;
  if (at + 20 > delivered || (ip[0] >> 4) != 4 || (ip[0] & 0xF) < 5) return count(KLT_CNT_PARSER_IP_BAD_CKSUM);
  unsigned ihl = (ip[0] & 0xF) * 4;
  if (at + ihl > delivered) return count(KLT_CNT_PARSER_IP_BAD_CKSUM);
  u32 sum = 0;
  for (unsigned i = 0; i < ihl; i += 2) sum += (ip[i] << 8) | ip[i + 1];
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  if (sum != 0xFFFF) return count(KLT_CNT_PARSER_IP_BAD_CKSUM);
  unsigned proto = ip[9];
  unsigned total = (ip[2] << 8) | ip[3];
  size_t payload_end = std::min(at + total, frame_end);
  size_t l4_at = at + ihl;
  size_t header = 0;
  if (proto == 17 || proto == 6) {
    header = 8;
    if (proto == 6) {
      if (l4_at + 13 > delivered) return count(KLT_CNT_PARSER_IP_BAD_CKSUM);
      header = (size_t)(b[l4_at + 12] >> 4) * 4;
      if (header < 20) return count(KLT_CNT_PARSER_IP_BAD_CKSUM);
    }
    size_t last_word = (l4_at + header - 1) / 8;
    if (delivered <= 8 * last_word || l4_at + header > payload_end) return count(KLT_CNT_PARSER_IP_BAD_CKSUM);
  }
  if ((ip[6] & 0x20) || (((ip[6] & 0x1F) << 8) | ip[7])) return count(KLT_CNT_PARSER_IP_FRAGMENT);
  if (proto != 6 && proto != 17) return count(KLT_CNT_PARSER_NON_UDP_TCP);

  // rule lookup
  const u8 *l4 = b + l4_at;
  u32 src = ((u32)ip[12] << 24) | (ip[13] << 16) | (ip[14] << 8) | ip[15];
  u32 dst = ((u32)ip[16] << 24) | (ip[17] << 16) | (ip[18] << 8) | ip[19];
  unsigned sport = (l4[0] << 8) | l4[1];
  unsigned dport = (l4[2] << 8) | l4[3];
  int hit = -1;
  for (unsigned r = 0; r < rules_->num_rules && hit < 0; r++) {
    const Rule &rule = rules_->rules[r];
    if (!rule.valid || !((rule.port_mask >> frame.port) & 1)) continue;
    if (rule.vlan_en && (!vlan_valid || vlan_id != rule.vlan_id)) continue;
    if (!prefix_match(src, rule.src_ip, rule.src_plen)) continue;
    if (!prefix_match(dst, rule.dst_ip, rule.dst_plen)) continue;
    if (rule.proto != proto) continue;
    if (rule.sport_en && rule.sport != sport) continue;
    if (rule.dport_en && rule.dport != dport) continue;
    hit = (int)r;
  }
  if (hit < 0 || rules_->rules[hit].action.role == RoleNone) return count(KLT_CNT_PARSER_NO_RULE);

  // a short frame is rolled back whatever its verdict, and a short tcp segment leaves its stream as a
  // bad segment does; only the udp counts are widened to the range of early decisions
  bool short_frame = at + total > frame_end;
  bool short_udp = proto == 17 && short_frame;
  if (counting_only_ || short_frame) count(KLT_CNT_PARSER_ROLLBACK);

  const Rule &rule = rules_->rules[hit];
  size_t payload_offset = l4_at + header;
  bool tcp = proto == 6;
  u32 tcp_seq = tcp ? ((u32)l4[4] << 24) | (l4[5] << 16) | (l4[6] << 8) | l4[7] : 0;
  bool syn = tcp && (l4[13] & 0x02);
  u64 framing_before = parser_count(KLT_CNT_PARSER_FRAMING_ERR);
  bool counting_before = counting_only_;
  counting_only_ = counting_only_ || short_frame;
  tcp_framed_from_ = SIZE_MAX;
  extract(rule, hit, frame, index, b + payload_offset, payload_end - payload_offset, payload_offset, key, step_cnt,
          tcp, tcp_seq, syn);
  counting_only_ = counting_before;

  // the count above is that of the cut frame, the lower end of the range
  if (short_udp)
    widen_short(rule, b + payload_offset, rules_->profiles[rule.action.profile].first_offset,
                at + total - payload_offset, delivered - payload_offset, payload_end - payload_offset,
                parser_count(KLT_CNT_PARSER_FRAMING_ERR) - framing_before, false);
  else if (short_frame && tcp && tcp_framed_from_ != SIZE_MAX)
    widen_short(rule, b + payload_offset, tcp_framed_from_, at + total - payload_offset, delivered - payload_offset,
                payload_end - payload_offset, 0, true);
}

// messages of a short frame that run past its cut but may have been decided early, against
// the ip length, because their length field and first 32 bytes were delivered. A udp frame is
// framed from the profile's first message. A tcp segment is framed from its first message
// framed in order, and its cut message counts nothing, so a carried message or a resynchronized
// segment is not widened.
void Model::widen_short(const Rule &rule, const u8 *payload, size_t from, size_t ip_length, size_t delivered,
                        size_t cut, u64 framing_counted, bool tcp) {
  const Profile &profile = rules_->profiles[rule.action.profile];
  bool feed = rule.action.role == RoleFeed;
  size_t length_end = profile.len.width ? profile.len.offset + profile.len.width : 0;
  u64 events = 0, unmapped = 0;
  bool early = false;
  size_t at = from;
  while (at < ip_length && at + length_end <= delivered) {
    i64 msg_len = message_length(profile, payload + at, delivered - at);
    // a bad length field can still be decided early: past the cut for udp, and split or left
    // out by the cut for tcp, where a length beyond the ip length only ends the walk
    if (tcp ? msg_len == 0 : (msg_len <= 0 || (size_t)msg_len > ip_length - at)) {
      early = early || (tcp ? at + length_end > cut : at >= cut);
      break;
    }
    if ((size_t)msg_len > ip_length - at) break;
    size_t decided = std::max(length_end, std::min<size_t>(32, (size_t)msg_len));
    if (at + decided > delivered) break;
    if (at + (size_t)msg_len > cut) {
      bool skipped = false;
      int kind = message_kind(profile, feed, payload + at, std::min((size_t)msg_len, delivered - at), skipped);
      events += kind != KindNone;
      unmapped += skipped;
      early = true;
    }
    at += (size_t)msg_len;
  }
  if (!early) return;
  widen_parser(KLT_CNT_PARSER_MESSAGES, 0, events);
  widen_parser(KLT_CNT_PARSER_UNMAPPED, 0, unmapped);
  widen_parser(KLT_CNT_PARSER_FRAMING_ERR, framing_counted, 1 - framing_counted);
}

void Model::make_event(const Rule &rule, int rule_index, const WireFrame &frame, u64 index, const u8 *message,
                       size_t available, unsigned msg_index, i128 ts, u64 key, unsigned step_cnt,
                       const u8 *packet_payload, size_t packet_length) {
  const Profile &profile = rules_->profiles[rule.action.profile];
  bool unmapped = false;
  int kind = message_kind(profile, rule.action.role == RoleFeed, message, available, unmapped);
  if (unmapped) count_parser(KLT_CNT_PARSER_UNMAPPED);
  if (kind == KindNone) return;
  count_parser(KLT_CNT_PARSER_MESSAGES);
  if (counting_only_) return;
  Event event;
  event.kind = kind;
  event.port = frame.port;
  event.rule = rule_index;
  event.line_b = rule.action.line_b;
  event.session = rule.action.session;
  event.action = rule.action;
  event.key = key;
  event.ts = ts;
  event.step_cnt = step_cnt;
  event.frame_index = index;
  event.last_byte = message_end_;
  u64 channel = read_field(message, available, profile.chan.offset, profile.chan.width, profile.chan.big_endian);
  event.channel = rule.action.channel_from_field ? (unsigned)(channel & 3) : rule.action.channel;
  if (profile.seq_per_packet) {
    event.seq = read_field(packet_payload, packet_length, profile.pkt_seq_offset, profile.pkt_seq_width,
                           profile.pkt_seq_big_endian) +
                msg_index;
  } else {
    event.seq = read_field(message, available, profile.seq.offset, profile.seq.width, profile.seq.big_endian);
  }
  event.order_id = read_field(message, available, profile.oid.offset, profile.oid.width, profile.oid.big_endian);
  if (holding_)
    held_.push_back(event);
  else
    events.push_back(event);
}

void Model::extract(const Rule &rule, int rule_index, const WireFrame &frame, u64 index, const u8 *payload,
                    size_t length, size_t payload_offset, u64 key, unsigned step_cnt, bool tcp, u32 tcp_seq,
                    bool syn) {
  const Profile &profile = rules_->profiles[rule.action.profile];
  i64 start = tb_cycle(frame.cycle);
  i128 half = half_incr(start);
  auto column_ts = [&](size_t frame_byte) {
    if (frame.wide) return byte_ts(frame, frame_byte);
    i64 word_cycle = start + 1 + (i64)(frame_byte / 8);
    i128 time = now(word_cycle) + (frame.lane4 ? half_incr(word_cycle) : 0) + correction_;
    if (frame_byte % 8 >= 4) time += half;
    return wrap_time(time);
  };
  auto framing = [&]() { count_parser(KLT_CNT_PARSER_FRAMING_ERR); };

  if (!tcp) {
    size_t at = profile.first_offset;
    unsigned msg_index = 0;
    while (at < length) {
      i64 msg_len = message_length(profile, payload + at, length - at);
      if (msg_len <= 0 || (size_t)msg_len > length - at) {
        framing();
        break;
      }
      message_end_ = payload_offset + at + (size_t)msg_len - 1;
      make_event(rule, rule_index, frame, index, payload + at, (size_t)msg_len, msg_index,
                 column_ts(payload_offset + at), key, step_cnt, payload, length);
      msg_index++;
      at += (size_t)msg_len;
    }
    return;
  }

  // tcp: one byte stream per rule, changed only by good segments
  // a rule changed at the apply starts a new generation at the boundary key
  size_t generation = set_;
  while (generation > 0 && !changed_[generation][rule_index]) generation--;
  TcpState &kept = tcp_[{rule_index, generation}];
  TcpState scratch = kept;
  TcpState &state = counting_only_ ? scratch : kept;
  auto tcp_count = [&](unsigned item) {
    if (!counting_only_) count_parser(item);
  };
  size_t skip = 0;
  bool resync = state.resync;
  if (syn) {
    if (state.carry_valid) tcp_count(KLT_CNT_PARSER_TCP_CARRY_DROP);
    state = TcpState();
    state.valid = true;
    state.expected = tcp_seq + 1;
    resync = false;
    if (length == 0) return;
    tcp_seq += 1;
  } else if (!state.valid) {
    state = TcpState();
    state.valid = true;
    state.expected = tcp_seq;
    resync = false;
  }
  if (length == 0) return;
  i32 diff = (i32)(tcp_seq - state.expected);
  if (diff < 0) {
    tcp_count(KLT_CNT_PARSER_TCP_RETRANS);
    if ((i32)(tcp_seq + (u32)length - state.expected) <= 0) return;
    skip = (size_t)(state.expected - tcp_seq);
  } else if (diff > 0) {
    tcp_count(KLT_CNT_PARSER_TCP_GAP);
    if (state.carry_valid) tcp_count(KLT_CNT_PARSER_TCP_CARRY_DROP);
    state.carry_valid = false;
    state.carry.clear();
    resync = true;
  }
  state.expected = tcp_seq + (u32)length;

  // a resynchronized segment must chain exactly to its end
  if (resync) {
    holding_ = true;
    held_.clear();
    size_t at = skip;
    bool chained = false;
    while (at < length) {
      i64 msg_len = message_length(profile, payload + at, length - at);
      if (msg_len <= 0 || (size_t)msg_len > length - at) break;
      message_end_ = payload_offset + at + (size_t)msg_len - 1;
      make_event(rule, rule_index, frame, index, payload + at, (size_t)msg_len, 0, column_ts(payload_offset + at),
                 key, step_cnt, payload, length);
      at += (size_t)msg_len;
      if (at == length) chained = true;
    }
    holding_ = false;
    if (chained) {
      if (!counting_only_)
        for (const Event &event : held_) events.push_back(event);
      state.resync = false;
    } else {
      tcp_count(KLT_CNT_PARSER_TCP_RESYNC_FAIL);
      state.resync = true;
    }
    held_.clear();
    return;
  }

  size_t at = skip;
  holding_ = true;
  held_.clear();
  bool failed = false;

  // complete the carried message first
  if (state.carry_valid) {
    std::vector<u8> joined = state.carry;
    size_t seen = state.carry_seen;
    i64 total = state.carry_remaining ? (i64)(seen + state.carry_remaining) : -1;
    while (at < length) {
      if (total < 0) {
        if (joined.size() < 32) joined.push_back(payload[at]);
        seen++;
        at++;
        total = message_length(profile, joined.data(), joined.size());
        if (total == 0) break;
        if (total > 0 && (size_t)total <= seen) break;
        continue;
      }
      size_t take = std::min((size_t)total - seen, length - at);
      for (size_t i = 0; i < take; i++)
        if (joined.size() < 32) joined.push_back(payload[at + i]);
      seen += take;
      at += take;
      break;
    }
    if (total == 0 || (total > 0 && (size_t)total < seen)) {
      framing();
      failed = true;
    } else if (total > 0 && seen == (size_t)total) {
      state.carry_valid = false;
      state.carry.clear();
      message_end_ = payload_offset + at - 1;
      make_event(rule, rule_index, frame, index, joined.data(), joined.size(), 0, column_ts(payload_offset + skip),
                 key, step_cnt, payload, length);
    } else {
      state.carry = joined;
      state.carry_seen = seen;
      state.carry_remaining = total > 0 ? (unsigned)(total - (i64)seen) : 0;
      at = length;
    }
  }

  if (!failed && !state.carry_valid) tcp_framed_from_ = at;
  while (!failed && at < length) {
    i64 msg_len = message_length(profile, payload + at, length - at);
    if (msg_len == 0) {
      framing();
      failed = true;
      break;
    }
    if (msg_len < 0 || (size_t)msg_len > length - at) {
      state.carry_valid = true;
      state.carry.assign(payload + at, payload + std::min(length, at + 32));
      state.carry_seen = length - at;
      state.carry_remaining = msg_len < 0 ? 0 : (unsigned)((size_t)msg_len - (length - at));
      break;
    }
    message_end_ = payload_offset + at + (size_t)msg_len - 1;
    make_event(rule, rule_index, frame, index, payload + at, (size_t)msg_len, 0, column_ts(payload_offset + at), key,
               step_cnt, payload, length);
    at += (size_t)msg_len;
  }
  holding_ = false;

  // a framing error removes the segment's events and resynchronizes the next one
  if (failed) {
    tcp_count(KLT_CNT_PARSER_TCP_RESYNC_FAIL);
    state.carry_valid = false;
    state.carry.clear();
    state.resync = true;
  } else if (!counting_only_) {
    for (const Event &event : held_) events.push_back(event);
  }
  held_.clear();
}

// rules whose definition, or the profile their new action names, differs in the applied set
static bool same_field(const Field &a, const Field &b) {
  return a.offset == b.offset && a.width == b.width && a.big_endian == b.big_endian;
}

static bool same_profile(const Profile &a, const Profile &b) {
  bool same = a.first_offset == b.first_offset && same_field(a.len, b.len) && same_field(a.type, b.type) &&
              same_field(a.chan, b.chan) && same_field(a.seq, b.seq) && same_field(a.oid, b.oid) &&
              a.len_adjust == b.len_adjust && a.min_len == b.min_len && a.seq_per_packet == b.seq_per_packet &&
              a.pkt_seq_offset == b.pkt_seq_offset && a.pkt_seq_width == b.pkt_seq_width &&
              a.pkt_seq_big_endian == b.pkt_seq_big_endian;
  for (size_t i = 0; i < a.type_map.size(); i++)
    same = same && a.type_map[i].valid == b.type_map[i].valid && a.type_map[i].value == b.type_map[i].value &&
           a.type_map[i].kind == b.type_map[i].kind;
  return same;
}

static bool same_action(const Action &a, const Action &b) {
  return a.role == b.role && a.profile == b.profile && a.channel == b.channel &&
         a.channel_from_field == b.channel_from_field && a.line_b == b.line_b && a.session == b.session &&
         a.inbound == b.inbound && a.stream_a_en == b.stream_a_en && a.stream_a == b.stream_a &&
         a.stream_b_en == b.stream_b_en && a.stream_b == b.stream_b && a.stream_c_en == b.stream_c_en &&
         a.stream_c == b.stream_c;
}

static bool same_rule(const Rule &a, const Rule &b) {
  return a.valid == b.valid && a.port_mask == b.port_mask && a.vlan_en == b.vlan_en && a.vlan_id == b.vlan_id &&
         a.src_ip == b.src_ip && a.src_plen == b.src_plen && a.dst_ip == b.dst_ip && a.dst_plen == b.dst_plen &&
         a.proto == b.proto && a.sport_en == b.sport_en && a.sport == b.sport && a.dport_en == b.dport_en &&
         a.dport == b.dport && same_action(a.action, b.action);
}

void Model::find_changed_rules() {
  changed_.assign(sets_.size(), std::vector<bool>(cfg.rules.size(), false));
  for (size_t k = 1; k < sets_.size(); k++) {
    const Config &before = *sets_[k - 1], &after = *sets_[k];
    for (size_t r = 0; r < cfg.rules.size() && r < after.rules.size(); r++) {
      const Rule &next = after.rules[r];
      bool same = same_rule(before.rules[r], next);
      if (next.action.profile < after.profiles.size() && next.action.profile < before.profiles.size())
        same = same && same_profile(before.profiles[next.action.profile], after.profiles[next.action.profile]);
      changed_[k][r] = !same;
    }
  }
}

// intervals

u64 Model::skipped_by(i64 n) const {
  u64 count = 0;
  for (i64 cycle : skipped_cycles) count += cycle <= n;
  return std::min<u64>(count, 0xFFFFFFFFull);
}

void Model::compute_boundaries(i64 end) {
  boundary_keys.clear();
  boundary_cycles.clear();
  skipped_cycles.clear();
  boundaries_skipped = 0;

  // length switches and visible steps, in cycle order
  struct Change {
    i64 cycle;
    const LengthSwitch *length;
    const Step *step;
  };
  std::vector<Change> changes;
  for (const LengthSwitch &item : switches) changes.push_back({item.cycle, &item, nullptr});
  for (const Step &step : steps)
    if (step.fire) changes.push_back({(i64)step.fire + TimeLag + 1, nullptr, &step});
  std::stable_sort(changes.begin(), changes.end(), [](const Change &a, const Change &b) { return a.cycle < b.cycle; });

  u64 length = 0;
  bool have_next = false;
  u64 next = 0;
  i64 compare_from = 0, allowed_from = 0, last_accepted = 0, last_reached = -1;
  bool accepted_any = false;

  // the schedule in force up to a cycle
  auto compare_until = [&](i64 limit) {
    limit = std::min(limit, end);
    while (have_next && length) {
      i64 from = std::max(compare_from, allowed_from);
      if (from > limit) break;
      i64 reached = first_reaching(from, (i128)next << 16, limit);
      if (reached < 0 || reached > limit) break;
      if (!accepted_any || reached - last_accepted >= (i64)cfg.min_boundary_cycles) {
        boundary_keys.push_back(2 * (u64)reached);
        boundary_cycles.push_back(reached);
        last_accepted = reached;
        accepted_any = true;
      } else {
        skipped_cycles.push_back(reached);
        boundaries_skipped++;
      }
      last_reached = reached;
      next = next_multiple(next, length);
      allowed_from = reached + 4;
    }
  };

  for (const Change &change : changes) {
    i64 x = change.cycle;
    if (x > end) break;
    u64 whole = (u64)(now(x) >> 16);
    u64 new_length = change.length ? change.length->length : length;
    if (!new_length) {
      // boundaries stop in the switch cycle, and a step without a length changes nothing
      if (change.length) {
        compare_until(x - 1);
        length = 0;
        have_next = false;
      }
      continue;
    }

    // the first of the two computed ahead that lies above the time, else the serial remainder
    u64 ahead;
    if (change.length) {
      ahead = next_multiple((u64)(now(change.length->lead) >> 16), new_length);
    } else {
      const Step &step = *change.step;
      i128 start = time_reached(now(step.hold), step.at) ? now(step.hold) : step.at;
      ahead = next_multiple((u64)(wrap_time(start + step.offset) >> 16), new_length);
    }
    bool serial = false;
    u64 value = ahead;
    if (ns_reached(whole, value)) value = next_multiple(value, new_length);
    if (ns_reached(whole, value)) {
      serial = true;
      value = next_multiple(whole, new_length);
    }

    compare_until(serial ? x : x + 1);
    length = new_length;
    next = value;
    have_next = true;
    compare_from = serial ? x + SerialCycles : x + (last_reached == x + 1 ? 3 : 2);
    allowed_from = 0;
  }
  compare_until(end);
}

void Model::start_interval(u32 number, u64 key, i128 time) {
  Interval interval;
  interval.number = number;
  interval.start_key = key;
  interval.start_time = time;
  interval.q = tracker_->q;
  intervals.push_back(interval);
  for (auto &entry : trackers_) entry.second.armed.fill(true);
}

void Model::close_interval(Interval &interval) {
  for (unsigned s = 0; s < cfg.num_streams; s++) {
    StreamInterval &stream = interval.streams[s];
    for (int p = 0; p < NumPct; p++) stream.pct[p] = percentile(stream.bins, stream.stats.count, interval.q[p]);
    stream.gmean_ns = stream.stats.count ? std::exp2(stream.stats.sum_log2 / (double)stream.stats.count) : 0.0;
  }
}

// tables

bool Model::record_enabled(const Record &record) const {
  return ((cfg.kind_en >> record.kind) & 1) && ((cfg.outcome_en >> record.outcome) & 1);
}

// the histogram engine and the tracker ignore streams beyond the build's count
void Model::hist_negative(unsigned stream, u32) {
  if (stream >= cfg.num_streams) return;
  StreamInterval &si = intervals.back().streams[stream];
  si.stats.neg_count++;
}

void Model::hist_update(const Measurement &m) {
  StreamInterval &si = intervals.back().streams[m.stream];
  Stats &stats = si.stats;
  si.bins[m.bin]++;
  if (stats.count == 0 || m.latency < stats.min_lat) stats.min_lat = m.latency;
  if (stats.count == 0 || m.latency > stats.max_lat) stats.max_lat = m.latency;
  stats.count++;
  stats.sum_lat += m.latency;
  stats.sum_log2 += log2_of(m.latency);

  // threshold alarms on the exact counts
  Tracker &tracker = trackers_[m.stream];
  for (int p = 0; p < NumPct; p++) {
    const Threshold &th = tracker_->thresh[m.stream][p];
    if (!th.enable || !tracker_->alarm_en[m.stream][p]) continue;
    u128 rank = (u128)intervals.back().q[p] * stats.count;
    u64 below_threshold = 0, below_hysteresis = 0;
    for (unsigned b = 0; b < th.threshold && b < NumBins; b++) below_threshold += si.bins[b];
    for (unsigned b = 0; b < th.hysteresis && b < NumBins; b++) below_hysteresis += si.bins[b];
    if (tracker.armed[p] && ((u128)below_threshold << QFrac) < rank && stats.count >= th.min_count) {
      tracker.armed[p] = false;
      Alarm alarm;
      alarm.stream = m.stream;
      alarm.pct = p;
      alarm.interval = m.interval;
      alarm.count = stats.count;
      alarm.threshold = th.threshold;
      alarm.exact_bin = percentile(si.bins, stats.count, intervals.back().q[p]).bin;
      alarm.msg_idx = m.msg_idx;
      alarm.key = m.key;
      alarm.ts = m.ts;
      alarms.push_back(alarm);
    } else if (!tracker.armed[p] && ((u128)below_hysteresis << QFrac) >= rank) {
      tracker.armed[p] = true;
    }
  }
}

// a closed latency: binned in one stream and/or counted negative in another
void Model::measure(const Event &event, Record &record, unsigned stream, bool stream_en, unsigned neg_stream,
                    bool neg_stream_en, i128 latency, u64 msg_idx, u32 interval) {
  const i128 limit = ((i128)1 << 47) - 1;
  record.latency = std::max(-limit - 1, std::min(limit, latency));
  record.outcome = latency >= 0 ? OutMeasured : OutNegative;
  Measurement m;
  m.msg_idx = msg_idx;
  m.interval = interval;
  m.key = event.key;
  m.ts = event.ts;
  bool binned = false;
  if (stream_en) {
    m.stream = stream;
    m.latency = latency >= 0 ? latency : -latency;
    m.negative = latency < 0;
    m.bin = bin_of(m.latency);
    record.meas_valid = true;
    record.stream = stream;
    record.bin = m.bin;
    if (stream < cfg.num_streams) {
      measurements.push_back(m);
      hist_update(m);
    }
    binned = true;
  }
  if (neg_stream_en) {
    record.meas_valid = true;
    if (!binned) record.stream = neg_stream;
    hist_negative(neg_stream, interval);
  }
}

void Model::feed_update(const Event &event, Record &record, u64 msg_idx, u32 interval) {
  unsigned ch = event.channel;
  u32 seq = (u32)event.seq;
  unsigned index_bits = 0;
  while ((1u << index_bits) < cfg.ring_depth) index_bits++;
  unsigned tag_bits = 32 - index_bits;
  u32 tag_mask = (u32)((1ull << tag_bits) - 1);
  u32 index = seq & (cfg.ring_depth - 1);
  u32 tag = seq >> index_bits;
  RingEntry &entry = ring_[ch][index];
  int line = event.line_b ? 1 : 0;
  bool live = entry.written && !entry.marked && !aged(entry.stamp, event.key, cfg.feed_age_limit);
  u32 tag_diff = (entry.tag - tag) & tag_mask;
  bool entry_newer = tag_diff != 0 && tag_diff < (1u << (tag_bits - 1));

  if (live && entry.tag == tag) {
    if (entry.seen[line]) {
      record.outcome = OutDuplicate;
      count_feed(ch, KLT_CNT_FEED_DUPLICATE);
      return;
    }
    entry.seen[line] = true;
    if (event.kind == KindSeqOnly || entry.seq_only) {
      record.outcome = OutNone;
      return;
    }
    i128 t_a = line ? entry.ts : event.ts;
    i128 t_b = line ? event.ts : entry.ts;
    i128 d = stored_difference(t_b, t_a);
    if (stored_difference(event.ts, entry.ts) < 0) {
      entry.ts = event.ts;
      entry.line_b = event.line_b;
    }
    if (d > 0) count_feed(ch, KLT_CNT_FEED_A_WINS);
    if (d < 0) count_feed(ch, KLT_CNT_FEED_B_WINS);
    count_feed(ch, KLT_CNT_FEED_AB_MEASURED);
    if (d >= 0)
      measure(event, record, event.action.stream_a, event.action.stream_a_en, 0, false, d, msg_idx, interval);
    else
      measure(event, record, event.action.stream_b, event.action.stream_b_en, event.action.stream_a,
              event.action.stream_a_en, d, msg_idx, interval);
    return;
  }
  if (live && entry_newer) {
    record.outcome = OutStale;
    count_feed(ch, KLT_CNT_FEED_STALE);
    return;
  }

  // first arrival
  entry.written = true;
  entry.seq_only = event.kind == KindSeqOnly;
  entry.tag = tag;
  entry.ts = event.ts;
  entry.line_b = event.line_b;
  entry.stamp = (u32)(event.key >> 10) & 0x3FFFFF;
  entry.seen[0] = line == 0;
  entry.seen[1] = line == 1;
  entry.marked = false;

  i32 delta = (i32)(seq - high_seq_[ch]);
  if (!high_valid_[ch] || delta >= 0) {
    record.outcome = OutStored;
    count_feed(ch, KLT_CNT_FEED_STORED);
    if (high_valid_[ch] && delta > 1) {
      count_feed(ch, KLT_CNT_FEED_GAP);
      count_feed(ch, KLT_CNT_FEED_MISSING, std::min<u64>((u64)delta - 1, 65535));
    }
    if (!high_valid_[ch] || delta > 0) high_seq_[ch] = seq;
    high_valid_[ch] = true;
  } else {
    record.outcome = OutLateFill;
    count_feed(ch, KLT_CNT_FEED_LATE_FILL);
  }
}

void Model::feed_cite(const Event &event, Record &record, u64 msg_idx, u32 interval) {
  record.cited_seq = event.seq & 0xFFFF;
  if (!event.action.stream_a_en) {
    record.outcome = OutNone;
    return;
  }
  unsigned ch = event.channel;
  u32 seq = (u32)event.seq;
  unsigned index_bits = 0;
  while ((1u << index_bits) < cfg.ring_depth) index_bits++;
  u32 index = seq & (cfg.ring_depth - 1);
  u32 tag = seq >> index_bits;
  RingEntry &entry = ring_[ch][index];
  bool live = entry.written && !entry.marked && !aged(entry.stamp, event.key, cfg.feed_age_limit);
  if (!entry.written || (live && entry.tag == tag && entry.seq_only)) {
    record.outcome = OutMissing;
    count_feed(ch, KLT_CNT_FEED_T2T_MISSING);
  } else if (!live || entry.tag != tag) {
    record.outcome = OutExpired;
    count_feed(ch, KLT_CNT_FEED_T2T_EXPIRED);
  } else {
    count_feed(ch, KLT_CNT_FEED_T2T_MEASURED);
    i128 latency = stored_difference(event.ts, entry.ts);
    if (latency >= 0)
      measure(event, record, event.action.stream_a, true, 0, false, latency, msg_idx, interval);
    else
      measure(event, record, 0, false, event.action.stream_a, true, latency, msg_idx, interval);
  }
}

void Model::order_insert(const Event &event, Record &record) {
  auto &set = order_[order_set(event.session, event.order_id)];
  int free_way = -1;
  for (unsigned w = 0; w < set.size(); w++) {
    OrderEntry &entry = set[w];
    bool live = entry.valid && !aged(entry.stamp, event.key, cfg.order_age_limit);
    if (live && entry.session == event.session && entry.order_id == event.order_id) {
      record.ins = InsDuplicate;
      counters.add(KLT_CNT_ORDER(KLT_CNT_ORDER_DUP_ORDER));
      return;
    }
    if (!live && free_way < 0) free_way = (int)w;
  }
  if (free_way < 0) {
    record.ins = InsOverflow;
    counters.add(KLT_CNT_ORDER(KLT_CNT_ORDER_OVERFLOW));
    return;
  }
  OrderEntry &entry = set[free_way];
  entry = OrderEntry();
  entry.valid = true;
  entry.session = event.session;
  entry.order_id = event.order_id;
  entry.ts = event.ts;
  entry.stamp = (u32)(event.key >> 10) & 0x3FFFFF;
  record.ins = InsInserted;
  counters.add(KLT_CNT_ORDER(KLT_CNT_ORDER_INSERTED));
}

void Model::order_lookup(const Event &event, Record &record, u64 msg_idx, u32 interval) {
  auto &set = order_[order_set(event.session, event.order_id)];
  OrderEntry *live_hit = nullptr;
  bool dead_hit = false;
  for (OrderEntry &entry : set) {
    if (!entry.valid || entry.session != event.session || entry.order_id != event.order_id) continue;
    if (aged(entry.stamp, event.key, cfg.order_age_limit))
      dead_hit = true;
    else if (!live_hit)
      live_hit = &entry;
  }
  if (!live_hit) {
    record.outcome = dead_hit ? OutExpired : OutUnmatched;
    counters.add(KLT_CNT_ORDER(dead_hit ? KLT_CNT_ORDER_EXPIRED : KLT_CNT_ORDER_UNMATCHED));
    return;
  }
  bool ack = event.kind == KindAck;
  bool &flag = ack ? live_hit->acked : live_hit->filled;
  if (flag) {
    record.outcome = ack ? OutDuplicate : OutSubsequent;
    counters.add(KLT_CNT_ORDER(ack ? KLT_CNT_ORDER_DUP_ACK : KLT_CNT_ORDER_SUBSEQUENT_FILL));
    return;
  }
  flag = true;
  i128 latency = stored_difference(event.ts, live_hit->ts);
  counters.add(KLT_CNT_ORDER(ack ? KLT_CNT_ORDER_ACK_MEASURED : KLT_CNT_ORDER_FILL_MEASURED));
  if (latency < 0) counters.add(KLT_CNT_ORDER(KLT_CNT_ORDER_NEGATIVE));
  bool enable = ack ? event.action.stream_a_en : event.action.stream_b_en;
  unsigned stream = ack ? event.action.stream_a : event.action.stream_b;
  if (latency >= 0)
    measure(event, record, stream, enable, 0, false, latency, msg_idx, interval);
  else
    measure(event, record, 0, false, stream, enable, latency, msg_idx, interval);
}

void Model::process(const Event &event, u64 msg_idx, u32 interval) {
  Record record;
  record.kind = event.kind;
  record.port = event.port;
  record.line_b = event.line_b;
  record.rule = event.rule;
  record.session = event.session;
  record.channel = event.channel;
  record.interval = interval;
  record.step_cnt = event.step_cnt;
  record.ts = event.ts;
  record.key = event.key;
  bool feed = event.kind == KindUpdate || event.kind == KindSeqOnly;
  record.ident = feed ? event.seq : event.order_id;

  if (feed) {
    feed_update(event, record, msg_idx, interval);
  } else if (event.kind == KindOrder) {
    feed_cite(event, record, msg_idx, interval);
    order_insert(event, record);
  } else if (event.kind == KindAck || event.kind == KindFill) {
    order_lookup(event, record, msg_idx, interval);
  }
  records.push_back(record);
}

void Model::run(u64 end_cycle) {
  events.clear();
  records.clear();
  measurements.clear();
  intervals.clear();
  alarms.clear();
  tcp_.clear();
  trackers_.clear();
  counters = Counters();
  for (auto &list : port_ts) list.clear();
  for (auto &log : dealt_) log.clear();
  ring_.assign(4, std::vector<RingEntry>(cfg.ring_depth));
  order_.assign(cfg.order_sets, std::vector<OrderEntry>(cfg.order_ways));
  high_valid_.fill(false);
  compute_firing();
  compute_boundaries(tb_cycle(end_cycle));
  tracker_ = &cfg;
  sets_.assign(1, &cfg);
  apply_keys_.clear();
  apply_boundaries_.clear();
  size_t boundary = 0;
  for (const Apply &apply : applies) {
    while (boundary < boundary_cycles.size() && boundary_cycles[boundary] <= tb_cycle(apply.cycle)) boundary++;
    if (boundary == boundary_cycles.size()) break;
    if (!apply_boundaries_.empty() && apply_boundaries_.back() == boundary) {
      sets_.back() = &apply.shadow;
      continue;
    }
    apply_boundaries_.push_back(boundary);
    apply_keys_.push_back(boundary_keys[boundary]);
    sets_.push_back(&apply.shadow);
  }
  find_changed_rules();

  // front ends and parsers in wire order
  std::stable_sort(frames_.begin(), frames_.end(), [](const WireFrame &a, const WireFrame &b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.lane4 < b.lane4;
  });
  for (u64 i = 0; i < frames_.size(); i++) front_end(frames_[i], i);

  // merge by key, ties by port, ports keep their own order
  std::stable_sort(events.begin(), events.end(), [](const Event &a, const Event &b) {
    return a.key != b.key ? a.key < b.key : a.port < b.port;
  });

  for (unsigned s = 0; s < cfg.num_streams; s++) trackers_[s].armed.fill(true);
  start_interval(0, 0, 0);
  size_t next_boundary = 0;
  u64 msg_idx = 0;
  auto swap = [&]() {
    close_interval(intervals.back());
    i128 time = now(boundary_cycles[next_boundary]);
    intervals.back().end_time = time;
    for (size_t k = 0; k < apply_boundaries_.size(); k++)
      if (apply_boundaries_[k] == next_boundary) tracker_ = sets_[k + 1];
    start_interval(intervals.back().number + 1, boundary_keys[next_boundary], time);
    next_boundary++;
  };
  for (const Event &event : events) {
    while (next_boundary < boundary_keys.size() && event.key >= boundary_keys[next_boundary]) swap();
    process(event, msg_idx++, intervals.back().number);
  }
  while (next_boundary < boundary_keys.size()) swap();
}

// inline pass-through

bool InlineModel::forwarding(unsigned q) const {
  if (mode_100g_) return forward_[4 * ((q / 4) ^ 1)];
  return forward_[q ^ 4];
}

u32 InlineModel::status() const {
  u32 word = (ready() ? 1u : 0u) | (reset_seen_ ? 2u : 0u) | (mode_100g_ ? 4u : 0u);
  for (unsigned q = 0; q < NumPorts; q++)
    if (forwarding(q)) word |= 1u << (8 + q);
  return word;
}

u64 InlineModel::frames_since_reset_at(unsigned q, u64 c) const {
  i64 last = last_checked();
  if ((i64)c >= last) return since_reset_[q];
  if (last - (i64)c >= (i64)History || (i64)c < 0) return ~0ull;
  return count_ring_[c % History][q];
}

i64 InlineModel::decision(u64 h) const { return std::max({(i64)h + 1, regs_release_ + 2, closed_from_}); }

u64 InlineModel::answered(u64 h, u64 b, u32 addr, u32 data, u32 strb, unsigned resp) {
  i64 w = decision(h);
  bool ctrl = (addr & ~3u) == InlineCtrlAddr;
  if (resp == 0) {
    loads_.push_back({(i64)b - 4, ctrl, data, strb, false});
    // the request drops with the response and the acknowledge is seen low five cycles later
    closed_from_ = (i64)b + 5;
    return (u64)(w + 7);
  }
  // a write refused at once raises no request
  if ((i64)b > w + 1) closed_from_ = (i64)b + 1;
  return 0;
}

bool InlineModel::abandoned(u64 h, u64 r, u32 addr, u32 data, u32 strb) {
  i64 w = decision(h);
  if ((i64)r < w + 2) return false;
  if (!ready_at(w - 2)) return false;
  // loaded in w + 3, unless the link domain is not ready then
  loads_.push_back({w + 3, (addr & ~3u) == InlineCtrlAddr, data, strb, true});
  return true;
}

void InlineModel::reset_link() {
  enables_ = 0;
  mode_100g_ = false;
  reset_seen_ = true;
  for (unsigned p = 0; p < NumPorts; p++) {
    open_[p] = true;
    age_[p] = 0;
    forward_[p] = false;
  }
}

void InlineModel::apply(const Load &load) {
  if (load.needs_ready && !ready_at(load.from)) return;
  if (!load.ctrl) {
    if ((load.strb & 1) && (load.data & 2)) reset_seen_ = false;
    return;
  }

  // bytes with a low strobe keep the settings in effect
  u32 mask = ((load.strb & 1) ? 0xFFu : 0u) | ((load.strb & 2) ? 0x100u : 0u);
  u32 current = enables_ | (mode_100g_ ? 0x100u : 0u);
  u32 value = (load.data & mask) | (current & ~mask);
  bool mode = (value >> 8) & 1;

  // a mode change while any port may forward ignores the whole load
  if (mode != mode_100g_) {
    bool idle = enables_ == 0;
    for (unsigned p = 0; p < NumPorts; p++) idle = idle && !forward_[p];
    if (!idle) {
      refused_loads++;
      return;
    }
    mode_100g_ = mode;
    for (unsigned p = 0; p < NumPorts; p++) {
      open_[p] = true;
      age_[p] = 0;
    }
  }
  enables_ = value & 0xFF;
}

unsigned InlineModel::word(i64 t, Mismatch *out) {
  last_word_ = t;
  const Slot &source = slot(t);
  i64 c = t + (i64)InlineDelay;
  const Slot &sent = slot(c);

  u64 data[NumPorts];
  u8 ctrl[NumPorts];
  u8 forwarded[NumPorts] = {};
  unsigned starts[NumPorts] = {};

  // settings and reset
  bool tracked = !link_in_reset(t + 1);
  if (!tracked) {
    reset_link();
    loads_.erase(std::remove_if(loads_.begin(), loads_.end(), [&](const Load &load) { return load.from <= t; }),
                 loads_.end());
    words_untracked++;
  } else if (!loads_.empty()) {
    size_t used = 0;
    while (used < loads_.size() && loads_[used].from <= t) {
      if (loads_[used].from < t) late_loads++;
      apply(loads_[used]);
      used++;
    }
    loads_.erase(loads_.begin(), loads_.begin() + used);
  }
  bool wide = tracked && mode_100g_;
  bool fault = !tracked || sent.link_low;

  // one source stream: port p at 25G, group g in columns of lane words at 100G
  unsigned columns = wide ? 4 : 2;
  unsigned streams = wide ? 2 : NumPorts;
  for (unsigned stream = 0; stream < streams; stream++) {
    unsigned base = wide ? 4 * stream : stream;
    unsigned target = wide ? 4 * (stream ^ 1) : stream ^ 4;
    const u64 *word_data = &source.rxd[base];
    const u8 *word_ctrl = &source.rxc[base];
    auto byte = [&](unsigned column, unsigned index) -> std::pair<u8, bool> {
      unsigned lane = wide ? column : 0;
      unsigned position = wide ? index : 4 * column + index;
      return {(u8)(word_data[lane] >> (8 * position)), ((word_ctrl[lane] >> position) & 1) != 0};
    };
    auto start = [&](unsigned column) {
      auto first = byte(column, 0);
      return first.second && first.first == 0xFB;
    };

    bool enable = (enables_ >> target) & 1;
    bool &open = open_[base];
    unsigned &age = age_[base];
    bool &forward = forward_[base];
    bool old = forward;
    int at = -1;
    if (tracked) {
      bool frame_data = false, has_start = false;
      for (unsigned column = 0; column < columns; column++) {
        auto first = byte(column, 0);
        frame_data = frame_data || !first.second || first.first == 0xFB || first.first == 0xFD;
        has_start = has_start || start(column);
      }
      bool began_open = open;
      if (!frame_data || age >= InlineOpenLimit) open = false;

      if (forward != enable) {
        if (!open || start(0)) at = 0;
        for (unsigned column = 1; column < columns && at < 0; column++)
          if (start(column)) at = (int)column;
        if (at >= 0) forward = enable;
      }

      unsigned bytes = wide ? 8 : 4;
      for (unsigned column = 0; column < columns; column++)
        for (unsigned index = 0; index < bytes; index++) {
          auto item = byte(column, index);
          if (!item.second) continue;
          if (index == 0 && item.first == 0xFB) open = true;
          if (item.first == 0xFD) open = false;
        }
      if (has_start)
        age = 0;
      else if (began_open && age < InlineOpenLimit)
        age++;
    }

    // expected transmit words
    if (wide) {
      for (unsigned column = 0; column < columns; column++) {
        unsigned q = target + column;
        bool on = at >= 0 && (int)column >= at ? forward : old;
        if (at >= 0) switches[q]++;
        if (on && !fault) {
          data[q] = word_data[column];
          ctrl[q] = word_ctrl[column];
          forwarded[q] = 1;
          if (start(column)) starts[q]++;
        } else {
          data[q] = LocalFaultData;
          ctrl[q] = LocalFaultCtrl;
        }
      }
    } else {
      unsigned q = target;
      if (at >= 0) switches[q]++;
      data[q] = 0;
      ctrl[q] = 0;
      for (unsigned column = 0; column < columns; column++) {
        bool on = at >= 0 && (int)column >= at ? forward : old;
        u64 data_mask = 0xFFFFFFFFull << (32 * column);
        u8 ctrl_mask = (u8)(0xF << (4 * column));
        if (on && !fault) {
          data[q] |= word_data[0] & data_mask;
          ctrl[q] |= word_ctrl[0] & ctrl_mask;
          forwarded[q] |= 1 << column;
          if (start(column)) starts[q]++;
        } else {
          data[q] |= LocalFaultData & data_mask;
          ctrl[q] |= LocalFaultCtrl & ctrl_mask;
        }
      }
    }
  }
  if (fault)
    for (unsigned q = 0; q < NumPorts; q++) {
      data[q] = LocalFaultData;
      ctrl[q] = LocalFaultCtrl;
    }

  // forwarded frames
  for (unsigned q = 0; q < NumPorts; q++) {
    total_[q] += starts[q];
    since_reset_[q] = sent.regs_reset ? 0 : since_reset_[q] + starts[q];
    if (c >= 0) count_ring_[c % History][q] = since_reset_[q];
  }

  // compare, per 4-byte column at 25G and per lane word at 100G
  unsigned found = 0;
  if (c < (i64)check_from) return 0;
  bool lanes = wide && !fault;
  unsigned port_columns = lanes ? 1 : 2;
  u64 data_mask = lanes ? ~0ull : 0xFFFFFFFFull;
  u8 ctrl_mask = lanes ? 0xFF : 0xF;
  for (unsigned q = 0; q < NumPorts; q++)
    for (unsigned column = 0; column < port_columns; column++) {
      unsigned shift = lanes ? 0 : 32 * column;
      unsigned ctrl_shift = lanes ? 0 : 4 * column;
      u64 expected = (data[q] >> shift) & data_mask, seen = (sent.txd[q] >> shift) & data_mask;
      u8 expected_ctrl = (ctrl[q] >> ctrl_shift) & ctrl_mask, seen_ctrl = (sent.txc[q] >> ctrl_shift) & ctrl_mask;
      columns_checked++;
      if ((forwarded[q] >> column) & 1)
        columns_forwarded++;
      else
        columns_fault++;
      if (expected != seen || expected_ctrl != seen_ctrl)
        out[found++] = {(u64)c, q, column, expected, seen, expected_ctrl, seen_ctrl};
    }
  return found;
}

unsigned InlineModel::clock(u64 cycle, bool link_low, bool regs_reset, const u64 rxd[NumPorts], const u8 rxc[NumPorts],
                            const u64 txd[NumPorts], const u8 txc[NumPorts], Mismatch out[2 * NumPorts]) {
  i64 c = (i64)cycle;
  bool link_was_low = link_low_at(c - 1);
  bool regs_were_reset = c == 0 || slot(c - 1).regs_reset;
  Slot &now = slot(c);
  for (unsigned p = 0; p < NumPorts; p++) {
    now.rxd[p] = rxd[p];
    now.rxc[p] = rxc[p];
    now.txd[p] = txd[p];
    now.txc[p] = txc[p];
  }
  now.link_low = link_low;
  now.regs_reset = regs_reset;
  recorded_ = c;
  if (link_was_low && !link_low) link_release_ = c;
  if (regs_reset) closed_from_ = 0;
  if (regs_were_reset && !regs_reset) regs_release_ = c;
  // set once the link domain has left reset and its synchronizers have settled
  now.ready = !link_in_reset(c) && c >= link_release_ + 5;

  if (c - (i64)Settle <= last_word_) return 0;
  return word(c - (i64)Settle, out);
}

unsigned InlineModel::flush(u64 last, Mismatch out[4 * NumPorts]) {
  unsigned found = 0;
  while (last_word_ + (i64)InlineDelay < (i64)last && last_word_ + (i64)InlineDelay < recorded_)
    found += word(last_word_ + 1, out + found);
  return found;
}

}  // namespace kltm
