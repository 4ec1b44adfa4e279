// Helpers of the plane harness
#include "common.h"

#include <zlib.h>

#include <cstdarg>

namespace glc {

const char* sreqName(int op) {
  static const char* names[] = {"RdShared", "RdOwn", "Upgrade", "WriteBack"};
  return (op >= 0 && op < 4) ? names[op] : "?";
}

const char* mrspName(int op) {
  static const char* names[] = {"GRANT_S",     "GRANT_M",      "UPGRADE_DONE", "WB_DONE",
                                "REQ_ERROR",   "CONSULT_DONE", "CONSULT_DATA", "CONSULT_ERROR"};
  return (op >= 0 && op < 8) ? names[op] : "?";
}

uint64_t Flit::bits(int lsb, int width) const {
  int word = lsb / 32;
  unsigned __int128 window = 0;
  for (int k = 0; k < 3 && word + k < kFlitWords; ++k) {
    window |= static_cast<unsigned __int128>(w[word + k]) << (32 * k);
  }
  uint64_t value = static_cast<uint64_t>(window >> (lsb % 32));
  return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
}

bool Flit::samePayloadHeader(const Flit& other) const {
  for (int i = 0; i < kCtrlLsb / 32; ++i) {
    if (w[i] != other.w[i]) return false;
  }
  return true;
}

// zlib CRC-32 over bytes data[8i+7:8i], i = 0..43, of bits [351:0]
uint32_t Flit::computeCrc() const {
  unsigned char bytes[44];
  for (int i = 0; i < 44; ++i) bytes[i] = static_cast<unsigned char>(w[i / 4] >> (8 * (i % 4)));
  return static_cast<uint32_t>(crc32(0L, bytes, 44));
}

static uint64_t mix64(uint64_t x) {
  x ^= x >> 30;
  x *= 0xbf58476d1ce4e5b9ULL;
  x ^= x >> 27;
  x *= 0x94d049bb133111ebULL;
  x ^= x >> 31;
  return x;
}

LineData makeLine(uint64_t addr, uint64_t stamp) {
  LineData data;
  data[0] = addr;
  data[1] = stamp;
  for (int i = 2; i < 8; ++i) data[i] = mix64(addr * 0x9e3779b97f4a7c15ULL ^ stamp ^ (uint64_t)i << 56);
  return data;
}

bool decodeLine(uint64_t addr, const LineData& data, uint64_t* stamp) {
  *stamp = data[1];
  return makeLine(addr, data[1]) == data;
}

Rng::Rng(uint64_t seed, uint64_t stream) {
  uint64_t x = seed * 0x9e3779b97f4a7c15ULL + stream * 0xd1b54a32d192ed03ULL + 1;
  for (auto& word : s_) {
    x += 0x9e3779b97f4a7c15ULL;
    word = mix64(x);
  }
}

static inline uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t Rng::next() {
  uint64_t result = rotl(s_[1] * 5, 7) * 9;
  uint64_t t = s_[1] << 17;
  s_[2] ^= s_[0];
  s_[3] ^= s_[1];
  s_[1] ^= s_[2];
  s_[0] ^= s_[3];
  s_[2] ^= t;
  s_[3] = rotl(s_[3], 45);
  return result;
}

int homeOf(uint64_t addr) { return static_cast<int>((addr >> kHomeLsb) & 7); }

int parityOf(uint64_t addr) { return __builtin_parityll(addr & ((1ULL << kLineAddrBits) - 1)); }

int popcount(unsigned v) { return __builtin_popcount(v); }

uint64_t lineAddress(int home, uint64_t index, int half) {
  uint64_t addr = (static_cast<uint64_t>(home) << kHomeLsb) | ((index & ((1ULL << 29) - 1)) << 1);
  if (parityOf(addr) != half) addr ^= 1;
  return addr;
}

void Errors::report(uint64_t cycle, const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  if (count_ == 0) first_ = text;
  if (count_ < limit_) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, text);
  if (count_ == limit_) std::printf("ERROR further errors are counted but not printed\n");
  ++count_;
}

}  // namespace glc
