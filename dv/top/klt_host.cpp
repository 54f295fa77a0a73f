#include "klt_host.h"

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace tb {

static u32 field_word(const kltm::Field &field) {
  return (field.offset & 0x1F) | ((field.width & 0xF) << 8) | (field.big_endian ? KLT_FIELD_BIG_ENDIAN : 0);
}

const kltm::BuildSize *size_from_caps(u32 caps) {
  for (const kltm::BuildSize *size : {&kltm::FullSize, &kltm::ReducedSize}) {
    u32 want = 8u | (size->rules << KLT_CAPS_RULES_SHIFT) | (size->streams << KLT_CAPS_STREAMS_SHIFT) |
               (size->profiles << KLT_CAPS_PROFILES_SHIFT);
    if (caps == want) return size;
  }
  return nullptr;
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

  auto feed_rule = [](bool line_b) {
    kltm::Rule rule;
    rule.valid = true;
    rule.port_mask = line_b ? 0xAA : 0x55;
    rule.proto = 17;
    rule.dport_en = true;
    rule.dport = line_b ? 6001 : 6000;
    rule.action.role = kltm::RoleFeed;
    rule.action.profile = 0;
    rule.action.channel_from_field = true;
    rule.action.line_b = line_b;
    rule.action.stream_a_en = true;
    rule.action.stream_a = StreamAb;
    rule.action.stream_b_en = true;
    rule.action.stream_b = StreamBLeads;
    return rule;
  };
  cfg.rules[0] = feed_rule(false);
  cfg.rules[1] = feed_rule(true);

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
                             "err char", "truncated", "link faults", "discards"};
  static const char *parser[] = {"non-ip",   "ip checksum", "ip fragments", "non udp/tcp", "no rule",
                                 "messages", "framing",     "unmapped",     "fifo drops",  "rollbacks",
                                 "tcp retrans", "tcp gaps", "tcp carry drops", "tcp resync fails", "tcp stale wb"};
  static const char *feed[] = {"stored", "ab measured", "a wins", "b wins", "duplicates", "stale", "gaps",
                               "missing", "late fills", "t2t measured", "t2t expired", "t2t missing", "scrubbed"};
  static const char *order[] = {"inserted",  "dup orders", "overflow", "acks measured", "fills measured", "dup acks",
                                "subsequent fills", "unmatched", "expired", "negative", "scrubbed"};
  char text[64];
  if (index < 128)
    std::snprintf(text, sizeof text, "port %u %s", index / 16, index % 16 < 9 ? fe[index % 16] : "?");
  else if (index < 256)
    std::snprintf(text, sizeof text, "parser %u %s", (index - 128) / 16, index % 16 < 15 ? parser[index % 16] : "?");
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

bool load_case(Harness &h, const std::string &case_name, const std::string &file_name, u64 seed, u64 start_cycle) {
  std::string out = "dv/tests/cases";
  std::string command = "python3 dv/stim/klt_stim.py " + case_name + " --name " + file_name +
                        " --seed " + std::to_string(seed) + " --out " + out;
  FILE *pipe = popen(command.c_str(), "r");
  if (!pipe) return h.check.check(false, "cannot start %s", command.c_str());
  std::vector<std::string> lines;
  char buffer[256];
  while (std::fgets(buffer, sizeof buffer, pipe)) lines.push_back(buffer);
  if (pclose(pipe) != 0) return h.check.check(false, "stimulus script failed: %s", command.c_str());

  int loaded = 0;
  for (int port = 0; port < 8; port++) {
    std::string path = out + "/" + file_name + "_p" + std::to_string(port) + ".pcap";
    std::ifstream probe(path);
    if (!probe) continue;
    h.queue_pcap(port, path, start_cycle);
    loaded++;
  }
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
  return h.check.check(loaded > 0, "case %s has no pcap", case_name.c_str());
}

}  // namespace tb
