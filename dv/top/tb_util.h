#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <string>
#include <vector>

namespace tb {

using u8 = uint8_t;
using u32 = uint32_t;
using u64 = uint64_t;

// bits of a packed struct port, lsb first in 32-bit words

template <typename Wide>
inline u64 get_bits(const Wide &wide, unsigned lsb, unsigned width) {
  u64 value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= (u64)((wide[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

template <typename Wide>
inline void set_bits(Wide &wide, unsigned lsb, unsigned width, u64 value) {
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    u32 mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      wide[bit / 32] |= mask;
    else
      wide[bit / 32] &= ~mask;
  }
}

inline u64 get_bits64(u64 word, unsigned lsb, unsigned width) {
  return width >= 64 ? word >> lsb : (word >> lsb) & ((1ull << width) - 1);
}

inline void set_bits64(u64 &word, unsigned lsb, unsigned width, u64 value) {
  u64 mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  word = (word & ~mask) | ((value << lsb) & mask);
}

// a field of a frame in network byte order
inline u64 wire_field(const std::vector<u8> &bytes, size_t at, unsigned width) {
  u64 value = 0;
  for (unsigned i = 0; i < width; i++) value = (value << 8) | bytes[at + i];
  return value;
}

// fields of a packed struct, declared msb first as in the package
struct Layout {
  struct Entry {
    std::string name;
    unsigned width;
    unsigned lsb;
  };
  std::vector<Entry> fields;
  unsigned total = 0;

  Layout(std::initializer_list<std::pair<const char *, unsigned>> list) {
    for (auto &item : list) total += item.second;
    unsigned msb = total;
    for (auto &item : list) {
      msb -= item.second;
      fields.push_back({item.first, item.second, msb});
    }
  }
  const Entry &at(const std::string &name) const {
    for (auto &entry : fields)
      if (entry.name == name) return entry;
    std::fprintf(stderr, "layout has no field %s\n", name.c_str());
    std::abort();
  }
  unsigned lsb(const std::string &name) const { return at(name).lsb; }
  unsigned width(const std::string &name) const { return at(name).width; }
};

// a byte image of a 256-bit beat, lane 0 at bit 0
struct Beat {
  u8 bytes[32] = {};
  u64 field(unsigned lsb, unsigned width) const {
    u64 value = 0;
    for (unsigned i = 0; i < width; i++) {
      unsigned bit = lsb + i;
      value |= (u64)((bytes[bit / 8] >> (bit % 8)) & 1) << i;
    }
    return value;
  }
  __int128 sfield(unsigned lsb, unsigned width) const {
    __int128 value = 0;
    for (unsigned i = 0; i < width; i++) {
      unsigned bit = lsb + i;
      value |= (__int128)((bytes[bit / 8] >> (bit % 8)) & 1) << i;
    }
    if (width < 128 && ((value >> (width - 1)) & 1)) value -= (__int128)1 << width;
    return value;
  }
};

// checks of one test

class Checker {
 public:
  u64 checks = 0;
  u64 failures = 0;
  u64 max_prints = 200;

  bool check(bool ok, const char *format, ...) __attribute__((format(printf, 3, 4))) {
    checks++;
    if (ok) return true;
    failures++;
    if (failures <= max_prints) {
      std::va_list args;
      va_start(args, format);
      std::printf("CHECK FAILED: ");
      std::vprintf(format, args);
      std::printf("\n");
      va_end(args);
    }
    return false;
  }

  void note(const char *format, ...) __attribute__((format(printf, 2, 3))) {
    std::va_list args;
    va_start(args, format);
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }

  int finish() {
    std::printf("checks: %llu, failures: %llu\n", (unsigned long long)checks, (unsigned long long)failures);
    if (checks > 0 && failures == 0) {
      std::printf("TEST PASSED\n");
      return 0;
    }
    if (checks == 0) std::printf("no check ran\n");
    std::printf("TEST FAILED\n");
    return 1;
  }
};

// pcap files as scapy writes them

struct PcapPacket {
  u64 time_ns;
  std::vector<u8> bytes;
};

inline bool read_pcap(const std::string &path, std::vector<PcapPacket> &packets) {
  std::ifstream in(path, std::ios::binary);
  if (!in) return false;
  u8 header[24];
  if (!in.read((char *)header, 24)) return false;
  u32 magic = header[0] | (header[1] << 8) | (header[2] << 16) | ((u32)header[3] << 24);
  bool swapped = false, nano = false;
  if (magic == 0xa1b2c3d4u || magic == 0xa1b23c4du) {
    nano = magic == 0xa1b23c4du;
  } else if (magic == 0xd4c3b2a1u || magic == 0x4d3cb2a1u) {
    swapped = true;
    nano = magic == 0x4d3cb2a1u;
  } else {
    return false;
  }
  auto word = [&](const u8 *p) {
    return swapped ? ((u32)p[0] << 24) | (p[1] << 16) | (p[2] << 8) | p[3]
                   : p[0] | (p[1] << 8) | (p[2] << 16) | ((u32)p[3] << 24);
  };
  u8 record[16];
  while (in.read((char *)record, 16)) {
    u32 sec = word(record), sub = word(record + 4), caplen = word(record + 8);
    PcapPacket packet;
    packet.time_ns = (u64)sec * 1000000000ull + (nano ? sub : (u64)sub * 1000);
    packet.bytes.resize(caplen);
    if (!in.read((char *)packet.bytes.data(), caplen)) return false;
    packets.push_back(std::move(packet));
  }
  return true;
}

}  // namespace tb
