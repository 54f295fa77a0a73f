#include "klt_host.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <set>
#include <sstream>

#include "klt_probe.h"

namespace tb {

static u32 field_word(const kltm::Field &field) {
  return (field.offset & 0x1F) | ((field.width & 0xF) << 8) | (field.big_endian ? KLT_FIELD_BIG_ENDIAN : 0);
}

const kltm::BuildSize *size_from_caps(u32 caps) {
  for (const kltm::BuildSize *size : {&kltm::FullSize, &kltm::ReducedSize}) {
    u32 want = 8u | (size->rules << KLT_CAPS_RULES_SHIFT) | (size->streams << KLT_CAPS_STREAMS_SHIFT) |
               (size->profiles << KLT_CAPS_PROFILES_SHIFT);
    if (caps == (want | KLT_CAPS_PORT_GROUPS | KLT_CAPS_INLINE)) return size;
  }
  return nullptr;
}

kltm::Rule lab_feed_rule(u8 port_mask, unsigned dport, bool line_b) {
  kltm::Rule rule;
  rule.valid = true;
  rule.port_mask = port_mask;
  rule.proto = 17;
  rule.dport_en = true;
  rule.dport = dport;
  rule.action.role = kltm::RoleFeed;
  rule.action.profile = 0;
  rule.action.channel_from_field = true;
  rule.action.line_b = line_b;
  rule.action.stream_a_en = true;
  rule.action.stream_a = StreamAb;
  rule.action.stream_b_en = true;
  rule.action.stream_b = StreamBLeads;
  return rule;
}

kltm::Rule lab_session_rule(unsigned port, unsigned session, bool inbound, const kltm::Config &cfg) {
  kltm::Rule rule;
  rule.valid = true;
  rule.port_mask = (u8)(1u << port);
  rule.proto = 6;
  rule.sport_en = rule.dport_en = true;
  rule.sport = inbound ? LabExchangePort : LabClientPort + session;
  rule.dport = inbound ? LabClientPort + session : LabExchangePort;
  rule.action.role = kltm::RoleOrder;
  rule.action.profile = 1;
  rule.action.session = session;
  rule.action.inbound = inbound;
  rule.action.channel_from_field = true;
  rule.action.stream_a_en = true;
  rule.action.stream_a = inbound ? StreamOrderAck : StreamTickToTrade;
  if (inbound) {
    rule.action.stream_b_en = true;
    rule.action.stream_b = stream_order_fill(cfg);
  }
  return rule;
}

kltm::Config lab_config(const kltm::BuildSize &size) {
  kltm::Config cfg;
  cfg.size_for(size);

  // feed updates: length, type, channel, sequence
  kltm::Profile feed;
  feed.len = {0, 2, true};
  feed.type = {2, 1, true};
  feed.chan = {3, 1, true};
  feed.seq = {4, 8, true};
  feed.min_len = 12;
  feed.type_map[0] = {true, TypeUpdate, kltm::KindUpdate};
  cfg.profiles[0] = feed;

  // order entry: the same header plus the client order id
  kltm::Profile orders = feed;
  orders.oid = {12, 8, true};
  orders.min_len = 20;
  orders.type_map[0] = {true, TypeOrder, kltm::KindOrder};
  orders.type_map[1] = {true, TypeAck, kltm::KindAck};
  orders.type_map[2] = {true, TypeFill, kltm::KindFill};
  cfg.profiles[1] = orders;

  cfg.rules[0] = lab_feed_rule(0x55, 6000, false);
  cfg.rules[1] = lab_feed_rule(0xAA, 6001, true);

  kltm::Rule out;
  out.valid = true;
  out.port_mask = 1u << 2;
  out.proto = 6;
  out.dport_en = true;
  out.dport = 9000;
  out.action.role = kltm::RoleOrder;
  out.action.profile = 1;
  out.action.session = 0;
  out.action.channel_from_field = true;
  out.action.stream_a_en = true;
  out.action.stream_a = StreamTickToTrade;
  cfg.rules[2] = out;

  kltm::Rule in = out;
  in.port_mask = 1u << 3;
  in.dport_en = false;
  in.sport_en = true;
  in.sport = 9000;
  in.action.inbound = true;
  in.action.stream_a = StreamOrderAck;
  in.action.stream_b_en = true;
  in.action.stream_b = stream_order_fill(cfg);
  cfg.rules[3] = in;

  for (auto &port : cfg.port) port.enable = true;
  cfg.q = {KLT_PCT_Q0_RESET, KLT_PCT_Q1_RESET, KLT_PCT_Q2_RESET};
  cfg.feed_age_limit = KLT_FEED_AGE_LIMIT_RESET;
  cfg.order_age_limit = KLT_ORDER_AGE_LIMIT_RESET;
  cfg.interval_len = KLT_TB_INTERVAL_RESET_LO;
  cfg.incr = ((u64)KLT_TB_INCR_RESET_HI << 32) | KLT_TB_INCR_RESET_LO;
  return cfg;
}

u32 rule_word(const kltm::Rule &rule, unsigned word) {
  const kltm::Action &a = rule.action;
  switch (word) {
    case 0:
      return (rule.valid ? KLT_RULE_VALID : 0) | (rule.vlan_en ? KLT_RULE_VLAN_EN : 0) |
             (rule.sport_en ? KLT_RULE_SPORT_EN : 0) | (rule.dport_en ? KLT_RULE_DPORT_EN : 0) |
             ((u32)rule.port_mask << KLT_RULE_PORT_MASK_SHIFT) | ((rule.proto & 0xFF) << KLT_RULE_PROTO_SHIFT);
    case 1:
      return (rule.vlan_id & 0xFFF) | ((rule.src_plen & 0x3F) << KLT_RULE_SRC_PLEN_SHIFT) |
             ((rule.dst_plen & 0x3F) << KLT_RULE_DST_PLEN_SHIFT);
    case 2:
      return rule.src_ip;
    case 3:
      return rule.dst_ip;
    case 4:
      return (rule.sport & 0xFFFF) | ((rule.dport & 0xFFFF) << KLT_RULE_DPORT_SHIFT);
    case 5:
      return (a.role & 3) | ((a.profile & 7) << KLT_RULE_PROFILE_SHIFT) | ((a.channel & 3) << KLT_RULE_CHANNEL_SHIFT) |
             (a.channel_from_field ? KLT_RULE_CHANNEL_FROM_FIELD : 0) | (a.line_b ? KLT_RULE_LINE_B : 0) |
             (a.inbound ? KLT_RULE_INBOUND : 0) | ((a.session & 0x3F) << KLT_RULE_SESSION_SHIFT);
    default:
      return (a.stream_a & 0x3F) | (a.stream_a_en ? KLT_RULE_STREAM_A_EN : 0) |
             ((a.stream_b & 0x3F) << KLT_RULE_STREAM_B_SHIFT) | (a.stream_b_en ? KLT_RULE_STREAM_B_EN : 0) |
             ((a.stream_c & 0x3F) << KLT_RULE_STREAM_C_SHIFT) | (a.stream_c_en ? KLT_RULE_STREAM_C_EN : 0);
  }
}

void write_rule(Harness &h, unsigned index, const kltm::Rule &rule) {
  for (unsigned w = 0; w < 7; w++) h.write32(KLT_RULE(index, w), rule_word(rule, w));
}

u32 thresh_ctrl_word(const kltm::Threshold &th) {
  return (th.threshold & 0x3FF) | ((th.hysteresis & 0x3FF) << KLT_THRESH_HYST_SHIFT) | (th.enable ? KLT_THRESH_ENABLE : 0);
}

void write_threshold(Harness &h, unsigned stream, unsigned pct, const kltm::Threshold &th) {
  h.write32(KLT_THRESH_CTRL(stream, pct), thresh_ctrl_word(th));
  h.write32(KLT_THRESH_MIN_COUNT(stream, pct), th.min_count);
}

void write_profile(Harness &h, unsigned index, const kltm::Profile &p) {
  h.write32(KLT_PROFILE(index, 0), (p.first_offset & 0x7FF) | (p.seq_per_packet ? KLT_PROFILE_SEQ_PER_PACKET : 0) |
                                       (p.pkt_seq_big_endian ? KLT_PROFILE_PKT_SEQ_BIG_ENDIAN : 0) |
                                       ((p.pkt_seq_width & 0xF) << KLT_PROFILE_PKT_SEQ_WIDTH_SHIFT));
  h.write32(KLT_PROFILE(index, 1), (p.pkt_seq_offset & 0x7FF) | (((u32)p.len_adjust & 0xFF) << 16) |
                                       ((p.min_len & 0xFF) << KLT_PROFILE_MIN_LEN_SHIFT));
  h.write32(KLT_PROFILE(index, 2), field_word(p.len) | (field_word(p.type) << 16));
  h.write32(KLT_PROFILE(index, 3), field_word(p.chan) | (field_word(p.seq) << 16));
  h.write32(KLT_PROFILE(index, 4), field_word(p.oid));
  for (unsigned e = 0; e < 8; e++) {
    const kltm::TypeMap &map = p.type_map[e];
    h.write32(KLT_PROFILE(index, KLT_PROFILE_TYPE_MAP(e)),
              map.value | ((u32)(map.kind & 7) << KLT_TYPE_MAP_KIND_SHIFT) | (map.valid ? KLT_TYPE_MAP_VALID : 0));
  }
}

void write_config(Harness &h, const kltm::Config &cfg) {
  h.write32(KLT_TB_INCR_LO, (u32)cfg.incr);
  h.write32(KLT_TB_INCR_HI, (u32)(cfg.incr >> 32) & KLT_TB_INCR_HI_MASK);
  h.write32(KLT_TB_INTERVAL_LO, (u32)cfg.interval_len);
  h.write32(KLT_TB_INTERVAL_HI, (u32)(cfg.interval_len >> 32) & KLT_TB_INTERVAL_HI_MASK);

  for (unsigned r = 0; r < cfg.num_rules; r++)
    if (cfg.rules[r].valid) write_rule(h, r, cfg.rules[r]);
  for (unsigned p = 0; p < cfg.num_profiles; p++)
    if (cfg.profiles[p].min_len) write_profile(h, p, cfg.profiles[p]);

  h.write32(KLT_FEED_AGE_LIMIT, cfg.feed_age_limit);
  h.write32(KLT_ORDER_AGE_LIMIT, cfg.order_age_limit);
  h.write32(KLT_ORDER_SALT, cfg.order_salt);
  for (unsigned p = 0; p < 3; p++) h.write32(KLT_PCT_Q(p), cfg.q[p]);
  for (unsigned s = 0; s < cfg.num_streams; s++) {
    for (unsigned p = 0; p < 3; p++) {
      const kltm::Threshold &th = cfg.thresh[s][p];
      if (th.enable) write_threshold(h, s, p, th);
    }
  }
  for (unsigned n = 0; n < 8; n++) {
    h.write32(KLT_PORT_MAX_LEN(n), cfg.port[n].max_len);
    h.write32(KLT_PORT_CORR_PS(n), (u32)cfg.port[n].corr_ps);
  }
  h.write32(KLT_EXPORT_KIND_EN, cfg.kind_en);
  h.write32(KLT_EXPORT_OUTCOME_EN, cfg.outcome_en);
  h.write32(KLT_CTRL, KLT_CTRL_APPLY_NOW);
  h.run(4);
}

void setup_rings(Harness &h) {
  for (unsigned k = 0; k < 3; k++) {
    h.write32(KLT_RING_BASE_LO(k), (u32)RingBase[k]);
    h.write32(KLT_RING_BASE_HI(k), (u32)(RingBase[k] >> 32));
    h.write32(KLT_RING_SIZE_LOG2(k), RingSizeLog2[k]);
    h.write32(KLT_RING_CONSUMER(k), 0);
    h.write32(KLT_RING_CTRL(k), KLT_RING_CTRL_ENABLE);
  }
}

void enable_ports(Harness &h, const kltm::Config &cfg) {
  for (unsigned n = 0; n < 8; n++)
    if (cfg.port[n].enable) h.write32(KLT_PORT_CTRL(n), KLT_PORT_CTRL_ENABLE);
}

bool wait_init_done(Harness &h) {
  for (int i = 0; i < 200; i++) {
    if (h.read32(KLT_STATUS) & KLT_STATUS_INIT_DONE) return true;
    h.run(200);
  }
  return h.check.check(false, "INIT_DONE not set within 40,000 cycles");
}

u32 read_counter(Harness &h, unsigned index) { return h.read32(KLT_CNT(index)); }

std::string counter_name(unsigned index) {
  static const char *fe[] = {"frames",   "bytes",  "crc errors",   "runts",   "oversize",
                             "err char", "truncated", "link faults", "discards", "dealer drops"};
  static const char *parser[] = {"non-ip",   "ip checksum", "ip fragments", "non udp/tcp", "no rule",
                                 "messages", "framing",     "unmapped",     "fifo drops",  "rollbacks",
                                 "tcp retrans", "tcp gaps", "tcp carry drops", "tcp resync fails", "tcp stale wb",
                                 "frames dealt"};
  static const char *feed[] = {"stored", "ab measured", "a wins", "b wins", "duplicates", "stale", "gaps",
                               "missing", "late fills", "t2t measured", "t2t expired", "t2t missing", "scrubbed"};
  static const char *order[] = {"inserted",  "dup orders", "overflow", "acks measured", "fills measured", "dup acks",
                                "subsequent fills", "unmatched", "expired", "negative", "scrubbed"};
  char text[64];
  if (index < 128)
    std::snprintf(text, sizeof text, "port %u %s", index / 16, index % 16 < 10 ? fe[index % 16] : "?");
  else if (index < 256)
    std::snprintf(text, sizeof text, "parser %u %s", (index - 128) / 16, parser[index % 16]);
  else if (index == 256 || index == 257)
    std::snprintf(text, sizeof text, "merger %s", index == 256 ? "late" : "skew excluded");
  else if (index >= 272 && index < 336)
    std::snprintf(text, sizeof text, "feed %u %s", (index - 272) / 16, index % 16 < 13 ? feed[index % 16] : "?");
  else if (index >= 336 && index < 347)
    std::snprintf(text, sizeof text, "order %s", order[index - 336]);
  else if (index >= 384 && index < 448)
    std::snprintf(text, sizeof text, "hist drop stream %u", index - 384);
  else if (index >= 456 && index < 459)
    std::snprintf(text, sizeof text, "ring %u drops", index - 456);
  else if (index >= 460 && index < 463)
    std::snprintf(text, sizeof text, "ring %u writes", index - 460);
  else
    std::snprintf(text, sizeof text, "counter %u", index);
  return text;
}

std::vector<unsigned> counter_indices(unsigned ports, unsigned streams) {
  std::vector<unsigned> list;
  for (unsigned n = 0; n < ports; n++)
    for (unsigned j = 0; j < 9; j++) list.push_back(KLT_CNT_FE(n, j));
  for (unsigned n = 0; n < ports; n++)
    for (unsigned j = 0; j < 15; j++) list.push_back(KLT_CNT_PARSER(n, j));
  list.push_back(KLT_CNT_MERGER_LATE);
  list.push_back(KLT_CNT_MERGER_SKEW_EXCLUDED);
  for (unsigned c = 0; c < 4; c++)
    for (unsigned j = 0; j < 13; j++) list.push_back(KLT_CNT_FEED(c, j));
  for (unsigned j = 0; j < 11; j++) list.push_back(KLT_CNT_ORDER(j));
  list.push_back(KLT_CNT_HIST_PROBES);
  list.push_back(KLT_CNT_HIST_SNAP_TRUNCATED);
  for (unsigned s = 0; s < streams; s++) list.push_back(KLT_CNT_HIST_DROP(s));
  for (unsigned i = 448; i <= 450; i++) list.push_back(i);
  for (unsigned k = 0; k < 3; k++) list.push_back(KLT_CNT_EXPORT_DROP(k));
  for (unsigned k = 0; k < 3; k++) list.push_back(KLT_CNT_EXPORT_WRITE(k));
  return list;
}

TimeSample read_time(Harness &h) {
  TimeSample sample;
  u32 w0 = h.read32(KLT_TB_TIME(0));
  sample.read_cycle = h.last_ar_cycle;
  u32 w1 = h.read32(KLT_TB_TIME(1));
  u32 w2 = h.read32(KLT_TB_TIME(2)) & KLT_TB_TIME_WORD2_MASK;
  sample.time = ((__int128)w2 << 64) | ((__int128)w1 << 32) | w0;
  sample.tap = h.read32(KLT_TB_TAP);
  return sample;
}

void arm_step(Harness &h, __int128 at, __int128 offset) {
  for (unsigned w = 0; w < 3; w++) {
    h.write32(KLT_TB_STEP_OFFSET(w), (u32)(offset >> (32 * w)) & (w == 2 ? 0xFFFFu : 0xFFFFFFFFu));
    h.write32(KLT_TB_STEP_AT(w), (u32)(at >> (32 * w)) & (w == 2 ? 0xFFFFu : 0xFFFFFFFFu));
  }
  h.write32(KLT_TB_ARM, KLT_TB_ARM_STEP);
}

// klt_record_t, lsb first
HostRecord decode_record(const Beat &beat) {
  HostRecord r;
  r.kind = (unsigned)beat.field(0, 3);
  r.outcome = (unsigned)beat.field(3, 4);
  r.port = (unsigned)beat.field(7, 3);
  r.line_b = beat.field(10, 1);
  r.rule = (unsigned)beat.field(11, 6);
  r.session = (unsigned)beat.field(17, 6);
  r.channel = (unsigned)beat.field(23, 2);
  r.stream = (unsigned)beat.field(25, 6);
  r.meas_valid = beat.field(31, 1);
  r.interval = (unsigned)beat.field(32, 16);
  r.bin = (unsigned)beat.field(48, 10);
  r.ins = (unsigned)beat.field(58, 2);
  r.step_cnt = (unsigned)beat.field(60, 4);
  r.ts = beat.field(64, 64);
  r.latency = beat.sfield(128, 48);
  r.cited_seq = (u32)beat.field(176, 16);
  r.ident = beat.field(192, 64);
  return r;
}

std::vector<Beat> read_ring(Harness &h, unsigned ring, u32 *producer_out) {
  u32 producer = h.read32(KLT_RING_PRODUCER(ring));
  if (producer_out) *producer_out = producer;
  std::vector<Beat> entries;
  u64 size = 1ull << RingSizeLog2[ring];
  u64 count = std::min<u64>(producer, size);
  for (u64 i = producer - count; i < producer; i++)
    entries.push_back(h.memory.read_beat(RingBase[ring] + 32 * (i % size)));
  return entries;
}

// the pcaps <stem>_<tag><n>.pcap for n below count that exist, each handed to queue
static unsigned queue_pcaps(const std::string &stem, const char *tag, int count,
                            const std::function<void(int, const std::string &)> &queue) {
  unsigned loaded = 0;
  for (int n = 0; n < count; n++) {
    std::string path = stem + "_" + tag + std::to_string(n) + ".pcap";
    if (!std::ifstream(path)) continue;
    queue(n, path);
    loaded++;
  }
  return loaded;
}

unsigned queue_port_pcaps(Harness &h, const std::string &stem, u64 start_cycle) {
  return queue_pcaps(stem, "p", 8, [&](int port, const std::string &path) { h.queue_pcap(port, path, start_cycle); });
}

unsigned queue_group_pcaps(Harness &h, const std::string &stem, u64 start_cycle) {
  return queue_pcaps(stem, "g", 2,
                     [&](int group, const std::string &path) { h.queue_wide_pcap(group, path, start_cycle); });
}

std::string run_file(const std::string &name) {
  const char *run = std::getenv("KLT_RUN");
  return run && *run ? std::string(run) + "." + name : name;
}

// pcaps of the 25G ports with their error marks, and the script's listing
static bool queue_case(Harness &h, const std::string &case_name, const std::string &file_name, u64 seed,
                       u64 start_cycle, std::vector<std::string> &lines, int &loaded) {
  std::string out = "dv/tests/cases";
  std::string stem = run_file(file_name);
  std::string command = "python3 dv/stim/klt_stim.py " + case_name + " --name " + stem +
                        " --seed " + std::to_string(seed) + " --out " + out;
  FILE *pipe = popen(command.c_str(), "r");
  if (!pipe) return h.check.check(false, "cannot start %s", command.c_str());
  char buffer[256];
  while (std::fgets(buffer, sizeof buffer, pipe)) lines.push_back(buffer);
  if (pclose(pipe) != 0) return h.check.check(false, "stimulus script failed: %s", command.c_str());

  loaded += queue_port_pcaps(h, out + "/" + stem, start_cycle);
  for (const std::string &line : lines) {
    std::istringstream words(line);
    std::string tag, kind;
    int port;
    size_t index;
    if (!(words >> tag >> port >> index >> kind) || tag != "error") continue;
    if (port < 0 || port >= 8 || index >= h.ports[port].queue.size()) continue;

    // a truncation may name the bytes it keeps (trunc:N)
    TxFrame &frame = h.ports[port].queue[index];
    size_t colon = kind.find(':');
    if (colon != std::string::npos) {
      frame.cut = std::stoul(kind.substr(colon + 1));
      kind.resize(colon);
    }
    frame.error = parse_error(kind);
  }
  return true;
}

bool load_case(Harness &h, const std::string &case_name, const std::string &file_name, u64 seed, u64 start_cycle) {
  std::vector<std::string> lines;
  int loaded = 0;
  if (!queue_case(h, case_name, file_name, seed, start_cycle, lines, loaded)) return false;
  return h.check.check(loaded > 0, "case %s has no pcap", case_name.c_str());
}

// 100G port groups

bool load_wide_case(Harness &h, const std::string &case_name, const std::string &file_name, u64 seed,
                    u64 start_cycle) {
  std::vector<std::string> lines;
  int loaded = 0;
  if (!queue_case(h, case_name, file_name, seed, start_cycle, lines, loaded)) return false;
  loaded += queue_group_pcaps(h, "dv/tests/cases/" + run_file(file_name), start_cycle);

  for (const std::string &line : lines) {
    std::istringstream words(line);
    std::string tag, kind;
    int group;
    size_t index;
    if (!(words >> tag >> group >> index >> kind) || group < 0 || group > 1) continue;
    auto &queue = h.wide_ports[group].queue;
    if (!h.check.check(index < queue.size(), "mark of frame %zu beyond group %d's pcap", index, group)) continue;
    TxFrame &frame = queue[index];
    if (tag == "lane") {
      frame.lane = std::stoi(kind);
      continue;
    }
    if (tag != "werror") continue;
    size_t at = kind.find('@');
    if (at != std::string::npos) {
      frame.truncate_lane = std::stoi(kind.substr(at + 1));
      kind.resize(at);
    }
    size_t colon = kind.find(':');
    long number = -1;
    if (colon != std::string::npos) {
      number = std::stol(kind.substr(colon + 1), nullptr, 0);
      kind.resize(colon);
    }
    frame.error = parse_error(kind);
    h.check.check(frame.error != FrameError::None, "unknown error mark %s", kind.c_str());
    if (number < 0) continue;
    if (frame.error == FrameError::Truncate) frame.cut = (size_t)number;
    if (frame.error == FrameError::Runt) frame.runt_len = (size_t)number;
    if (frame.error == FrameError::ErrorChar || frame.error == FrameError::StartMisplaced) frame.error_at = (size_t)number;
    if (frame.error == FrameError::ErrorEnd) frame.end_char = (u8)number;
  }
  return h.check.check(loaded > 0, "case %s has no pcap", case_name.c_str());
}

std::vector<unsigned> wide_counter_indices() {
  std::vector<unsigned> list;
  for (unsigned n = 0; n < 8; n++) list.push_back(dealt_counter(n));
  for (unsigned g = 0; g < 2; g++) list.push_back(deal_drop_counter(g));
  return list;
}

std::map<std::string, TestBody> &registered_tests() {
  static std::map<std::string, TestBody> tests;
  return tests;
}

TopBench::TopBench(TopContext &context)
    : h(context.h), check(context.h.check), name(context.name), seed(context.seed), cfg(lab_config(context.size)) {}

bool TopBench::set_group_mode(unsigned group, bool wide, u64 limit) {
  u32 mode = h.read32(PortGroupMode);
  mode = wide ? mode | (1u << group) : mode & ~(1u << group);
  u64 earliest = h.cycle;
  h.write32(PortGroupMode, mode);

  // the change falls after every status read that still showed the old mode, and no later than the
  // response of the first read that shows the new one
  u64 latest = 0, start = h.cycle;
  bool done = false;
  while (h.cycle - start < limit) {
    if (((h.read32(PortGroupStatus) >> group) & 1) == (u32)wide) {
      latest = h.last_r_cycle;
      done = true;
      break;
    }
    earliest = h.last_ar_cycle + 1;
    h.run(20);
  }
  if (!check.check(done, "group %u not in %s mode %llu cycles after the request (mode 0x%x, status 0x%x)", group,
                   wide ? "100G" : "25G", (unsigned long long)limit, h.read32(PortGroupMode),
                   h.read32(PortGroupStatus)))
    return false;
  h.wide_lanes[group] = wide;

  if (probe_bound()) {
    check.check(probe_group_wide(group) == wide, "group %u: status and probe disagree on the mode", group);
    u64 changed = probe_mode_cycle(group);
    check.check(changed >= earliest && changed <= latest,
                "group %u: mode changed in cycle %llu, the status reads place it in cycles %llu to %llu", group,
                (unsigned long long)changed, (unsigned long long)earliest, (unsigned long long)latest);
    model.mode_changes.push_back({changed, group, wide});
    return true;
  }

  // Without the probe the change is known only to lie within the status reads' window, and the
  // model takes its last cycle. That is exact for every frame outside the window, so a frame of the
  // group that starts inside it fails the test. The cross-check of the status against the mode the
  // groups use is lost.
  u64 inside = 0;
  for (const auto &frame : h.sent)
    inside += frame.port / 4 == (int)group && frame.cycle >= earliest && frame.cycle <= latest;
  check.check(inside == 0, "group %u: %llu frames started in cycles %llu to %llu, while the mode changed", group,
              (unsigned long long)inside, (unsigned long long)earliest, (unsigned long long)latest);
  model.mode_changes.push_back({latest, group, wide});
  return true;
}

bool TopBench::bring_up() {
  h.reset(10);
  h.write_log.clear();
  wait_init_done(h);
  TimeSample sample = read_time(h);
  model.cycle0 = sample.read_cycle + 1 - sample.tap / 2;
  check.check(model.cycle0 >= h.release_cycle && model.cycle0 <= h.release_cycle + 4,
              "tap time starts %lld cycles after the reset release",
              (long long)model.cycle0 - (long long)h.release_cycle);
  write_config(h, cfg);
  setup_rings(h);
  for (unsigned g = 0; g < 2; g++)
    if (cfg.group_wide[g] && !set_group_mode(g, true)) return false;
  enable_ports(h, cfg);
  h.run(20);
  traffic_start = h.cycle + 50;
  return true;
}

std::set<unsigned> counters_left_out() {
  std::set<unsigned> skipped = {KLT_CNT_HIST_PROBES, KLT_CNT_TRACKER_MISS, KLT_CNT_EXPORT_WRITE(1),
                                KLT_CNT_EXPORT_WRITE(2), KLT_CNT_TRACKER_ALARM, KLT_CNT_ORDER(KLT_CNT_ORDER_SCRUBBED)};
  for (unsigned n = 0; n < 8; n++) {
    skipped.insert(KLT_CNT_PARSER(n, KLT_CNT_PARSER_TCP_STALE_WB));
    skipped.insert(KLT_CNT_FE(n, KLT_CNT_FE_LINK_FAULT));
  }
  for (unsigned ch = 0; ch < 4; ch++) skipped.insert(KLT_CNT_FEED(ch, KLT_CNT_FEED_SCRUBBED));
  return skipped;
}

void drain_traffic(Harness &h, Checker &check, u64 limit) {
  check.check(h.run_until([&] { return h.ports_idle(); }, limit), "traffic did not finish within %llu cycles",
              (unsigned long long)limit);
  h.run(3000);
  for (int i = 0; i < 100; i++) {
    if ((h.read32(KLT_STATUS) & KLT_STATUS_DMA_IDLE) && h.memory.idle()) break;
    h.run(100);
  }
  h.run(200);
}

void TopBench::drain(u64 limit) { drain_traffic(h, check, limit); }

// register writes act two cycles after their handshake, an increment one cycle later, because the
// time base takes it through a register of its own
void replay_timebase(const std::vector<Harness::WriteEvent> &writes, kltm::Model &model, Checker *no_slew) {
  u64 incr = 0x28F5C28F6ull, length = KLT_TB_INTERVAL_RESET_LO;
  u64 step_words[3] = {0, 0, 0}, at_words[3] = {0, 0, 0};
  u64 slew_at_words[3] = {0, 0, 0};
  u32 slew_offset = 0, slew_cycles = 0;
  for (const auto &write : writes) {
    u64 effective = write.cycle + 2;
    switch (write.addr) {
      case KLT_TB_INCR_LO:
        incr = (incr & ~0xFFFFFFFFull) | write.data;
        model.incr_changes.push_back({effective + 1, incr});
        break;
      case KLT_TB_INCR_HI:
        incr = (incr & 0xFFFFFFFFull) | ((u64)(write.data & KLT_TB_INCR_HI_MASK) << 32);
        model.incr_changes.push_back({effective + 1, incr});
        break;
      case KLT_TB_INTERVAL_LO:
        length = (length & ~0xFFFFFFFFull) | write.data;
        model.interval_changes.push_back({effective, length});
        break;
      case KLT_TB_INTERVAL_HI:
        length = (length & 0xFFFFFFFFull) | ((u64)(write.data & KLT_TB_INTERVAL_HI_MASK) << 32);
        model.interval_changes.push_back({effective, length});
        break;
      case KLT_TB_ARM:
        if (write.data & KLT_TB_ARM_STEP) {
          kltm::Step step;
          step.arm_cycle = effective;
          step.offset = ((kltm::i128)(int16_t)step_words[2] << 64) | ((kltm::i128)step_words[1] << 32) | step_words[0];
          step.at = ((kltm::i128)(at_words[2] & 0xFFFF) << 64) | ((kltm::i128)at_words[1] << 32) | at_words[0];
          model.steps.push_back(step);
        }
        if (no_slew) {
          no_slew->check(!(write.data & KLT_TB_ARM_SLEW), "the bench replays no slew");
        } else if (write.data & KLT_TB_ARM_SLEW) {
          kltm::Slew slew;
          slew.arm_cycle = effective;
          slew.offset = (int32_t)slew_offset;
          slew.cycles = slew_cycles;
          slew.at = ((kltm::i128)(slew_at_words[2] & 0xFFFF) << 64) | ((kltm::i128)slew_at_words[1] << 32) |
                    slew_at_words[0];
          model.slews.push_back(slew);
        }
        break;
      case KLT_TB_SLEW_OFFSET:
        slew_offset = write.data;
        break;
      case KLT_TB_SLEW_CYCLES:
        slew_cycles = write.data;
        break;
      default:
        for (unsigned w = 0; w < 3; w++) {
          if (write.addr == KLT_TB_STEP_OFFSET(w)) step_words[w] = write.data;
          if (write.addr == KLT_TB_STEP_AT(w)) at_words[w] = write.data;
          if (write.addr == KLT_TB_SLEW_AT(w)) slew_at_words[w] = write.data;
        }
    }
  }
}

void TopBench::replay_timebase() { tb::replay_timebase(h.write_log, model, &check); }

void TopBench::run_model() {
  model.cfg = cfg;
  replay_timebase();
  for (const auto &frame : h.sent) model.add_frame(frame);
  model.run(h.cycle);
  std::printf("model: %zu frames, %zu messages, %zu measurements\n", h.sent.size(), model.records.size(),
              model.measurements.size());
}

void TopBench::compare_records(std::vector<HostRecord> &host) {
  for (const Beat &beat : read_ring(h, KLT_RING_RECORDS)) host.push_back(decode_record(beat));
  std::vector<const kltm::Record *> expected;
  for (const auto &record : model.records)
    if (model.record_enabled(record)) expected.push_back(&record);
  check.check(host.size() == expected.size(), "record ring holds %zu records, model %zu", host.size(),
              expected.size());

  u64 mismatches = 0;
  for (size_t i = 0; i < std::min(host.size(), expected.size()); i++) {
    const HostRecord &got = host[i];
    const kltm::Record &want = *expected[i];
    bool same = got.kind == (unsigned)want.kind && got.outcome == (unsigned)want.outcome &&
                got.port == (unsigned)want.port && got.line_b == want.line_b && got.rule == (unsigned)want.rule &&
                got.channel == want.channel && got.meas_valid == want.meas_valid &&
                got.interval == (want.interval & 0xFFFF) && got.step_cnt == (want.step_cnt & 0xF) &&
                got.ts == (u64)want.ts && got.ident == want.ident;
    if (want.kind == kltm::KindOrder) same = same && got.ins == (unsigned)want.ins;
    if (want.meas_valid) same = same && got.stream == want.stream && got.bin == want.bin;
    if (want.outcome == kltm::OutMeasured || want.outcome == kltm::OutNegative)
      same = same && got.latency == want.latency;
    if (same || ++mismatches > 5) continue;
    check.note("record %zu differs", i);
    check.note("  seen     kind %s outcome %s port %u rule %u ch %u meas %d stream %u bin %u lat %lld ts %llu ident %llu",
               kltm::kind_name(got.kind), kltm::outcome_name(got.outcome), got.port, got.rule, got.channel,
               got.meas_valid, got.stream, got.bin, (long long)got.latency, (unsigned long long)got.ts,
               (unsigned long long)got.ident);
    check.note("  expected kind %s outcome %s port %d rule %d ch %u meas %d stream %u bin %u lat %lld ts %llu ident %llu",
               kltm::kind_name(want.kind), kltm::outcome_name(want.outcome), want.port, want.rule, want.channel,
               want.meas_valid, want.stream, want.bin, (long long)want.latency, (unsigned long long)(u64)want.ts,
               (unsigned long long)want.ident);
  }
  check.check(mismatches == 0, "%llu records differ", (unsigned long long)mismatches);
}

void TopBench::check_counter(unsigned index, u64 seen) {
  const kltm::Counters &counters = model.counters;
  check.check(counters.allows(index, seen), "counter %u (%s) = %llu, model %llu to %llu", index,
              counter_name(index).c_str(), (unsigned long long)seen, (unsigned long long)counters.lowest(index),
              (unsigned long long)counters.highest(index));
}

// a count shared by a group's parsers: each parser at or above its own part, the rest split freely
void TopBench::compare_counters() {
  std::set<unsigned> skipped = counters_left_out();
  std::vector<unsigned> indices = counter_indices(8, cfg.num_streams);
  for (unsigned index : wide_counter_indices()) indices.push_back(index);

  std::map<unsigned, u64> seen;
  for (unsigned index : indices) {
    if (skipped.count(index)) continue;
    seen[index] = read_counter(h, index);
  }
  std::set<unsigned> in_shares;
  for (const auto &share : model.counters.shared) {
    u64 extra = 0;
    bool readable = true;
    for (unsigned i = 0; i < 4; i++) {
      unsigned index = share.first + 16 * i;
      in_shares.insert(index);
      if (!seen.count(index)) {
        readable = false;
        continue;
      }
      u64 own = model.counters.get(index);
      check.check(seen[index] >= own, "counter %u (%s) = %llu, below its own part %llu", index,
                  counter_name(index).c_str(), (unsigned long long)seen[index], (unsigned long long)own);
      extra += seen[index] - std::min(seen[index], own);
    }
    check.check(readable && model.counters.shared_allows(share.first, extra),
                "counters %u to %u (%s): %llu above their own parts, model %llu",
                share.first, share.first + 48, counter_name(share.first).c_str(), (unsigned long long)extra,
                (unsigned long long)share.second);
  }
  for (const auto &item : seen) {
    if (in_shares.count(item.first)) continue;
    u64 expected = model.counters.get(item.first);
    if (item.first == KLT_CNT_EXPORT_WRITE(0)) {
      expected = 0;
      for (const auto &record : model.records) expected += model.record_enabled(record);
      check.check(item.second == expected, "record writes %llu, model %llu", (unsigned long long)item.second,
                  (unsigned long long)expected);
      continue;
    }
    check_counter(item.first, item.second);
  }
}

void TopBench::compare_live_stats(unsigned streams) {
  const kltm::Interval &interval = model.intervals.back();
  for (unsigned s = 0; s < std::min(streams, cfg.num_streams); s++) {
    h.write32(KLT_LIVE_REQ, s);
    bool done = h.run_until([&] { return (h.read32(KLT_LIVE_STATUS) & KLT_LIVE_STATUS_DONE) != 0; }, 2000);
    if (!check.check(done, "live statistics of stream %u never arrived", s)) continue;
    auto found = interval.streams.find(s);
    kltm::Stats want = found == interval.streams.end() ? kltm::Stats() : found->second.stats;
    u64 count = h.read32(KLT_LIVE_COUNT), negative = h.read32(KLT_LIVE_NEG_COUNT);
    u64 min = h.read32(KLT_LIVE_MIN(0)) | ((u64)h.read32(KLT_LIVE_MIN(1)) << 32);
    u64 max = h.read32(KLT_LIVE_MAX(0)) | ((u64)h.read32(KLT_LIVE_MAX(1)) << 32);
    kltm::i128 sum = (kltm::i128)h.read32(KLT_LIVE_SUM(0)) | ((kltm::i128)h.read32(KLT_LIVE_SUM(1)) << 32) |
                     ((kltm::i128)h.read32(KLT_LIVE_SUM(2)) << 64);
    u64 want_min = want.count ? (u64)want.min_lat & ((1ull << 56) - 1) : (1ull << 56) - 1;
    u64 want_max = want.count ? (u64)want.max_lat & ((1ull << 56) - 1) : 0;
    check.check(count == want.count && negative == want.neg_count, "live stream %u: count %llu neg %llu, model %llu %llu",
                s, (unsigned long long)count, (unsigned long long)negative, (unsigned long long)want.count,
                (unsigned long long)want.neg_count);
    check.check(min == want_min && max == want_max, "live stream %u: min %llu max %llu, model %llu %llu", s,
                (unsigned long long)min, (unsigned long long)max, (unsigned long long)want_min,
                (unsigned long long)want_max);
    check.check(sum == (want.sum_lat & (((kltm::i128)1 << 96) - 1)), "live stream %u: sum of latencies differs", s);
  }
}

// bins and counts of every finished interval
void TopBench::compare_snapshots() {
  auto beats = read_ring(h, KLT_RING_SNAPSHOTS);
  unsigned streams = cfg.num_streams;
  size_t at = 0;
  unsigned snapshots = 0;
  while (at < beats.size()) {
    if (!check.check(beats[at].field(224, 32) == 0x4B4C5448, "snapshot entry %zu is not a header", at)) break;
    unsigned number = (unsigned)beats[at].field(0, 32);
    if (!check.check(at + 2 + 133 * (size_t)streams <= beats.size(), "snapshot of interval %u is incomplete", number))
      break;
    const kltm::Interval *want = nullptr;
    for (const auto &interval : model.intervals)
      if (interval.number == number && number + 1 < model.intervals.size()) want = &interval;
    at++;
    if (!check.check(want != nullptr, "snapshot of interval %u the model did not finish", number)) {
      at += 133 * streams + 1;
      continue;
    }
    snapshots++;
    for (unsigned s = 0; s < streams; s++) {
      auto found = want->streams.find(s);
      kltm::StreamInterval empty;
      const kltm::StreamInterval &si = found == want->streams.end() ? empty : found->second;
      u64 bin_errors = 0;
      for (unsigned w = 0; w < 128; w++, at++)
        for (unsigned i = 0; i < 8; i++) bin_errors += beats[at].field(32 * i, 32) != si.bins[8 * w + i];
      check.check(bin_errors == 0, "interval %u stream %u: %llu bins differ", number, s,
                  (unsigned long long)bin_errors);
      check.check(beats[at].field(0, 32) == si.stats.count && beats[at].field(32, 32) == si.stats.neg_count,
                  "interval %u stream %u: count %llu neg %llu, model %llu %llu", number, s,
                  (unsigned long long)beats[at].field(0, 32), (unsigned long long)beats[at].field(32, 32),
                  (unsigned long long)si.stats.count, (unsigned long long)si.stats.neg_count);
      at += 5;
    }
    at++;
  }
  check.check(snapshots + 1 == model.intervals.size(), "%u snapshots, model finished %zu intervals", snapshots,
              model.intervals.size() - 1);
}

// per-port timestamps never decrease except by a negative step, once per step and port, and no
// order pairs twice
void TopBench::check_invariants(const std::vector<HostRecord> &host) {
  std::vector<kltm::i128> back_steps;
  for (const kltm::Step &step : model.steps)
    if (step.fire && step.offset < 0) back_steps.push_back(-step.offset);
  std::map<unsigned, u64> last_ts;
  std::map<unsigned, size_t> decreases;
  std::set<std::pair<unsigned, u64>> orders;
  for (const HostRecord &r : host) {
    if (last_ts.count(r.port)) {
      int64_t difference = (int64_t)(r.ts - last_ts[r.port]);
      size_t &used = decreases[r.port];
      bool explained = difference >= 0 || (used < back_steps.size() && -(kltm::i128)difference <= back_steps[used]);
      if (difference < 0) used++;
      check.check(explained, "port %u timestamp decreased: %llu after %llu", r.port, (unsigned long long)r.ts,
                  (unsigned long long)last_ts[r.port]);
    }
    last_ts[r.port] = r.ts;
    if (r.kind != kltm::KindOrder || r.ins == kltm::InsDuplicate) continue;
    check.check(orders.insert({r.session, r.ident}).second, "order %llu of session %u paired twice",
                (unsigned long long)r.ident, r.session);
  }
}

void TopBench::check_all(std::vector<HostRecord> &host) {
  run_model();
  compare_records(host);
  compare_counters();
  compare_live_stats(6);
  compare_snapshots();
  check_invariants(host);
}

// snapshots of finished intervals

SnapValue snap_value(const Beat &beat, unsigned lsb) {
  return {beat.field(lsb, 46), (bool)beat.field(lsb + 48, 1), (bool)beat.field(lsb + 49, 1),
          (bool)beat.field(lsb + 50, 1)};
}

bool value_close(const SnapValue &got, double want_ns, bool empty, unsigned bin, bool percentile) {
  if (empty) return got.empty && got.value == 0;
  if (percentile && bin == 0) return got.underflow && got.value == 0;
  if (percentile && bin >= kltm::BinOverflow) return got.overflow;
  if (want_ns >= 1073741824.0) return got.overflow;
  double ns = (double)got.value / 65536.0;
  return std::fabs(ns - want_ns) <= 1e-3 * want_ns + 1.0 / 65536.0;
}

unsigned compare_snapshots(Harness &h, const kltm::Model &m, unsigned streams, std::vector<ScanRow> &rows,
                           u64 &marker_checks, u64 &marker_misses) {
  Checker &c = h.check;
  auto beats = read_ring(h, KLT_RING_SNAPSHOTS);
  size_t at = 0;
  unsigned snapshots = 0;
  u64 miss_flags = 0;
  while (at < beats.size()) {
    const Beat &header = beats[at];
    if (!c.check(header.field(224, 32) == 0x4B4C5448, "snapshot entry %zu is not a header", at)) break;
    unsigned number = (unsigned)header.field(0, 32);
    c.check(header.field(32, 8) == streams && header.field(40, 8) == 1, "snapshot header stream count or version");
    if (at + 2 + 133 * (size_t)streams > beats.size()) {
      c.check(false, "snapshot of interval %u is incomplete", number);
      break;
    }
    const kltm::Interval *want = nullptr;
    for (const auto &interval : m.intervals)
      if (interval.number == number) want = &interval;
    if (!c.check(want != nullptr && number + 1 < m.intervals.size(), "snapshot of interval %u the model did not finish",
                 number)) {
      at += 2 + 133 * streams;
      continue;
    }
    c.check((kltm::i128)header.field(64, 64) == (want->start_time & (((kltm::i128)1 << 64) - 1)) &&
                (kltm::i128)header.field(144, 64) == (want->end_time & (((kltm::i128)1 << 64) - 1)),
            "snapshot %u start or end time", number);
    snapshots++;
    at++;
    for (unsigned s = 0; s < streams; s++) {
      auto found = want->streams.find(s);
      kltm::StreamInterval empty;
      const kltm::StreamInterval &si = found == want->streams.end() ? empty : found->second;
      u64 bin_errors = 0;
      for (unsigned w = 0; w < 128; w++, at++)
        for (unsigned i = 0; i < 8; i++)
          if (beats[at].field(32 * i, 32) != si.bins[8 * w + i]) bin_errors++;
      c.check(bin_errors == 0, "interval %u stream %u: %llu bins differ", number, s, (unsigned long long)bin_errors);
      const Beat *t = &beats[at];
      at += 5;
      const kltm::Stats &st = si.stats;
      u64 want_min = st.count ? (u64)st.min_lat & ((1ull << 56) - 1) : (1ull << 56) - 1;
      u64 want_max = st.count ? (u64)st.max_lat & ((1ull << 56) - 1) : 0;
      c.check(t[0].field(0, 32) == st.count && t[0].field(32, 32) == st.neg_count,
              "interval %u stream %u: count %llu neg %llu, model %llu %llu", number, s,
              (unsigned long long)t[0].field(0, 32), (unsigned long long)t[0].field(32, 32),
              (unsigned long long)st.count, (unsigned long long)st.neg_count);
      c.check(t[0].field(64, 56) == want_min && t[0].field(128, 56) == want_max, "interval %u stream %u: min or max",
              number, s);
      double log2_error = std::fabs((double)t[0].field(192, 64) / 262144.0 - st.sum_log2);
      c.check(log2_error <= (double)st.count / 4096.0 + 1e-5, "interval %u stream %u: sum of log2 off by %g", number, s,
              log2_error);
      kltm::i128 sum = (kltm::i128)t[1].field(0, 64) | ((kltm::i128)t[1].field(64, 32) << 64);
      c.check(sum == (st.sum_lat & (((kltm::i128)1 << 96) - 1)), "interval %u stream %u: sum of latencies", number, s);
      c.check(t[1].field(96, 32) == number && t[1].field(128, 6) == s, "interval %u stream %u: trailer labels", number,
              s);
      c.check(value_close(snap_value(t[1], 192), si.gmean_ns, st.count == 0, 1, false),
              "interval %u stream %u: geometric mean %.4f ns, model %.4f", number, s,
              (double)t[1].field(192, 46) / 65536.0, si.gmean_ns);
      for (unsigned p = 0; p < 3; p++) {
        const Beat &b = t[2 + p];
        const kltm::PctResult &r = si.pct[p];
        kltm::u128 rank = b.field(0, 56);
        unsigned bin = (unsigned)b.field(128, 10), marker = (unsigned)b.field(144, 10);
        bool expect_zero = r.rank == 0;
        unsigned want_bin = expect_zero ? 0 : r.bin;
        u64 want_below = expect_zero ? 0 : r.below;
        u64 want_count = expect_zero ? si.bins[0] : r.bin_count;
        c.check(rank == r.rank && bin == want_bin && b.field(64, 32) == want_below && b.field(96, 32) == want_count,
                "interval %u stream %u p%u: bin %u below %llu count %llu, model bin %u below %llu count %llu", number,
                s, p, bin, (unsigned long long)b.field(64, 32), (unsigned long long)b.field(96, 32), want_bin,
                (unsigned long long)want_below, (unsigned long long)want_count);
        bool miss = b.field(160, 1);
        c.check(miss == (std::abs((int)marker - (int)bin) > 1), "interval %u stream %u p%u: miss flag", number, s, p);
        miss_flags += miss;
        if (st.count) {
          marker_checks++;
          if (miss) {
            marker_misses++;
            std::printf("marker miss: interval %u stream %u p%u marker bin %u scan bin %u\n", number, s, p, marker,
                        bin);
          }
          rows.push_back({number, s, p, want->q[p], t[0].field(0, 32), bin});
        }
        c.check(value_close(snap_value(b, 192), r.value_ns, st.count == 0, want_bin, true),
                "interval %u stream %u p%u: value %.4f ns, model %.4f", number, s, p,
                (double)b.field(192, 46) / 65536.0, r.value_ns);
      }
    }
    const Beat &end = beats[at++];
    c.check(end.field(224, 32) == 0x4B4C5445 && end.field(0, 32) == number && end.field(32, 8) == streams &&
                !end.field(40, 1),
            "snapshot %u end beat", number);
  }
  size_t finished = m.intervals.size() - 1;
  c.check(snapshots == finished, "%u snapshots, model finished %zu intervals", snapshots, finished);

  // the marker miss counter against the flags of every trailer, empty streams included
  u32 truncated = read_counter(h, KLT_CNT_HIST_SNAP_TRUNCATED);
  u32 dropped = read_counter(h, KLT_CNT_EXPORT_DROP(KLT_RING_SNAPSHOTS));
  u32 counted = read_counter(h, KLT_CNT_TRACKER_MISS);
  std::printf("miss flags: %llu in %u snapshots, CNT(%u) = %u\n", (unsigned long long)miss_flags, snapshots,
              KLT_CNT_TRACKER_MISS, counted);
  if (c.check(truncated == 0 && dropped == 0,
              "miss counter not compared: %u snapshots truncated and %u snapshot entries dropped", truncated, dropped))
    c.check(counted == miss_flags, "CNT(%u) (%s) = %u, %llu miss flags in the snapshots", KLT_CNT_TRACKER_MISS,
            counter_name(KLT_CNT_TRACKER_MISS).c_str(), counted, (unsigned long long)miss_flags);
  return snapshots;
}

// message accounting

// The ring holds one record per released event only while it dropped none, took every kind and
// outcome, got no error response and was read whole. The rule is judged from the end state, so a
// test that disables the ring in mid-run must not rely on it.
static bool ring_took_every_record(Harness &h, size_t records_read) {
  u32 producer = h.read32(KLT_RING_PRODUCER(KLT_RING_RECORDS));
  u32 dropped = read_counter(h, KLT_CNT_EXPORT_DROP(KLT_RING_RECORDS));
  u32 written = read_counter(h, KLT_CNT_EXPORT_WRITE(KLT_RING_RECORDS));
  u32 status = h.read32(KLT_RING_STATUS(KLT_RING_RECORDS));
  u32 enabled = h.read32(KLT_RING_CTRL(KLT_RING_RECORDS)) & KLT_RING_CTRL_ENABLE;
  u32 kinds = h.read32(KLT_EXPORT_KIND_EN), outcomes = h.read32(KLT_EXPORT_OUTCOME_EN);
  const u32 every_kind = 0x3E, every_outcome = 0x7FF;
  bool whole = dropped == 0 && written == producer && status == 0 && enabled && (kinds & every_kind) == every_kind &&
               (outcomes & every_outcome) == every_outcome && records_read == producer;
  if (!whole)
    std::printf("record ring: %u drops, %u writes, producer %u, %zu read, status 0x%x, enable %u, kinds 0x%x, "
                "outcomes 0x%x, so the records stand for a part of the released events\n",
                dropped, written, producer, records_read, status, enabled, kinds, outcomes);
  return whole;
}

// Event drops and frame drops share the FIFO drops counter, so event drops are taken as messages
// less records, and frame drops are known only as the rest of the FIFO drops. The equality of the
// two sides therefore holds by construction, and only event drops <= FIFO drops is asserted. The messages of the frames dropped whole are bounded by
// those of the frames that left no record. The rules hold for good frames only, so a parser that
// rolled a frame back has its events that never leave in the messages counter, and only
// records <= messages is checked for it.
void check_message_accounting(Harness &h, Checker &check, const kltm::Model &model,
                              const std::vector<HostRecord> &host) {
  bool ring_whole = ring_took_every_record(h, host.size());
  for (unsigned g = 0; g < 2; g++) {
    bool wide = model.cfg.group_wide[g];
    for (const auto &change : model.mode_changes) wide = wide || change.group == g;
    for (unsigned first = 4 * g; first < 4 * g + 4; first += wide ? 4 : 1) {
      unsigned last = wide ? first + 3 : first;
      char name[32];
      if (wide)
        std::snprintf(name, sizeof name, "ports %u to %u", first, last);
      else
        std::snprintf(name, sizeof name, "port %u", first);

      // counters
      u64 messages = 0, fifo_drops = 0, rollbacks = 0, sent_low = 0, sent_high = 0;
      for (unsigned p = first; p <= last; p++) {
        unsigned index = KLT_CNT_PARSER(p, KLT_CNT_PARSER_MESSAGES);
        messages += read_counter(h, index);
        fifo_drops += read_counter(h, KLT_CNT_PARSER(p, KLT_CNT_PARSER_FIFO_DROP));
        rollbacks += read_counter(h, KLT_CNT_PARSER(p, KLT_CNT_PARSER_ROLLBACK));
        sent_low += model.counters.lowest(index);
        sent_high += model.counters.highest(index);
      }
      if (wide) {
        unsigned index = KLT_CNT_PARSER(first, KLT_CNT_PARSER_MESSAGES);
        u64 shared = model.counters.get_shared(index);
        auto spread = model.counters.shared_spread.find(index);
        u64 below = spread == model.counters.shared_spread.end() ? 0 : spread->second.first;
        u64 above = spread == model.counters.shared_spread.end() ? 0 : spread->second.second;
        sent_low += shared - std::min(below, shared);
        sent_high += shared + above;
      }

      // records against the model's messages, each frame's released and sent
      std::map<u64, std::pair<u64, u64>> frames;
      u64 records = 0, sent = 0;
      bool ordered = true;
      auto ident = [](const kltm::Event &event) {
        bool feed = event.kind == kltm::KindUpdate || event.kind == kltm::KindSeqOnly;
        return feed ? event.seq : event.order_id;
      };
      for (unsigned q = first; q <= last; q++) {
        std::vector<const kltm::Event *> events;
        for (const auto &event : model.events)
          if ((unsigned)event.port == q) events.push_back(&event);
        size_t at = 0;
        for (const HostRecord &r : host) {
          if (r.port != q) continue;
          records++;
          while (at < events.size() &&
                 !((unsigned)events[at]->kind == r.kind && (unsigned)events[at]->rule == r.rule &&
                   events[at]->line_b == r.line_b && events[at]->channel == r.channel && ident(*events[at]) == r.ident))
            at++;
          if (at == events.size()) {
            ordered = false;
            continue;
          }
          frames[events[at]->frame_index].second++;
          at++;
        }
        for (const kltm::Event *event : events) frames[event->frame_index].first++;
        sent += events.size();
      }
      u64 partial = 0, unreleased = 0;
      for (const auto &frame : frames) {
        if (frame.second.second)
          partial += frame.second.first - frame.second.second;
        else
          unreleased += frame.second.first;
      }
      std::printf("%s: messages %llu, FIFO drops %llu, rollbacks %llu, records %llu, model sent %llu to %llu (%llu "
                  "events), missing from frames with records %llu, in frames without records %llu\n",
                  name, (unsigned long long)messages, (unsigned long long)fifo_drops, (unsigned long long)rollbacks,
                  (unsigned long long)records, (unsigned long long)sent_low, (unsigned long long)sent_high,
                  (unsigned long long)sent, (unsigned long long)partial, (unsigned long long)unreleased);

      // released <= messages and messages <= messages sent
      check.check(records <= messages, "%s: %llu records, more than the messages counter %llu", name,
                  (unsigned long long)records, (unsigned long long)messages);
      check.check(messages <= sent_high, "%s: messages counter %llu, above the %llu messages sent (model)", name,
                  (unsigned long long)messages, (unsigned long long)sent_high);

      // nothing dropped at the parser: messages = messages sent
      if (fifo_drops == 0)
        check.check(messages >= sent_low, "%s: no FIFO drop, messages counter %llu, model sent %llu to %llu", name,
                    (unsigned long long)messages, (unsigned long long)sent_low, (unsigned long long)sent_high);
      check.check(ordered, "%s: the %llu records are not the model's messages in order", name,
                  (unsigned long long)records);
      if (!ring_whole || rollbacks || !ordered || records > messages) {
        std::printf("%s: event drop relations not checked (%s)\n", name,
                    !ring_whole ? "records lost or filtered at the export"
                    : rollbacks ? "frames rolled back"
                                : "records do not match");
        continue;
      }

      // released = messages - event drops, fifo drops = event drops + frame drops
      u64 event_drops = messages - records;
      check.check(event_drops <= fifo_drops,
                  "%s: event drops (messages %llu - records %llu = %llu) above the FIFO drops counter %llu", name,
                  (unsigned long long)messages, (unsigned long long)records, (unsigned long long)event_drops,
                  (unsigned long long)fifo_drops);
      check.check(event_drops >= partial,
                  "%s: %llu messages missing from frames that left records, above the event drops (messages %llu - "
                  "records %llu = %llu)",
                  name, (unsigned long long)partial, (unsigned long long)messages, (unsigned long long)records,
                  (unsigned long long)event_drops);

      // messages sent = messages + the messages of the frames dropped whole
      check.check(messages + unreleased >= sent,
                  "%s: %llu messages sent (model) - messages counter %llu, above the %llu messages of frames "
                  "without a record",
                  name, (unsigned long long)sent, (unsigned long long)messages, (unsigned long long)unreleased);
      if (fifo_drops == 0)
        check.check(records == sent, "%s: no FIFO drop, %llu records, %llu messages sent (model)", name,
                    (unsigned long long)records, (unsigned long long)sent);
    }
  }
}

// tracked markers against the exact scan over the interval ends of one run
void check_markers(Checker &check, u64 checks, u64 misses) {
  check.check(checks > 0, "no interval end to compare the markers with");
  check.check(misses * 100 <= checks, "markers within one bin of the exact scan at %llu of %llu interval ends",
              (unsigned long long)(checks - misses), (unsigned long long)checks);
}

}  // namespace tb
