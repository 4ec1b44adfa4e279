// Shared constants and helpers of the plane harness
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace glc {

// Widths and encodings, kept equal to rtl/glc_defines.vh
constexpr int kMaxSockets = 8;
constexpr int kLinks = 3;
constexpr int kLineAddrBits = 34;
constexpr int kHomeLsb = 31;
constexpr int kTagCount = 256;
constexpr int kRtEntries = 256;
constexpr int kFlitBits = 384;
constexpr int kFlitWords = kFlitBits / 32;

enum SreqOp { kSreqRdShared = 0, kSreqRdOwn = 1, kSreqUpgrade = 2, kSreqWriteBack = 3 };
enum SsnpOp { kConsultShared = 0, kConsultOwn = 1 };
enum SrspOp {
  kSrspSnpI = 0,
  kSrspSnpS = 1,
  kSrspSnpIData = 2,
  kSrspSnpSData = 3,
  kSrspMemWrDone = 4,
  kSrspMemRdDone = 5
};
enum SdatKind { kSdatWb = 0, kSdatSnp = 1, kSdatMem = 2 };
enum MreqOp { kMreqRdShared = 0, kMreqRdOwn = 1, kMreqWr = 2 };
enum MsnpOp { kMsnpShared = 0, kMsnpInv = 1 };
enum MrspOp {
  kGrantS = 0,
  kGrantM = 1,
  kUpgradeDone = 2,
  kWbDone = 3,
  kReqError = 4,
  kConsultDone = 5,
  kConsultData = 6,
  kConsultError = 7
};
enum MdatKind { kMdatRd = 0, kMdatConsult = 1, kMdatMemWr = 2 };

// Link flit fields (bit positions in the 384-bit flit)
constexpr int kHdrLsb = 256;
constexpr int kCtrlLsb = 320;
constexpr int kCrcLsb = 352;
enum FlitKind { kKindIdle = 0, kKindPayload = 1 };
enum MsgClass { kClassReq = 0, kClassSnp = 1, kClassRsp = 2, kClassDat = 3 };
enum LinkOp {
  kOpRdShared = 0,
  kOpRdOwn = 1,
  kOpUpgrade = 2,
  kOpSnpShared = 0,
  kOpSnpInv = 1,
  kOpSnpRsp = 0,
  kOpCompAck = 1,
  kOpPushAck = 2,
  kOpRetry = 5,
  kOpCreditGrant = 6,
  kOpDataS = 0,
  kOpDataM = 1,
  kOpSnpRspData = 2,
  kOpPushData = 4
};
enum LinkFlag { kFlagShared = 1, kFlagPushUsed = 2, kFlagPushed = 4, kFlagKept = 1, kFlagLate = 2 };

const char* sreqName(int op);
const char* mrspName(int op);

// A 384-bit flit as twelve 32-bit words, bit 0 in word 0
struct Flit {
  std::array<uint32_t, kFlitWords> w{};
  uint64_t bits(int lsb, int width) const;
  void flip(int bit) { w[bit / 32] ^= 1u << (bit % 32); }
  bool samePayloadHeader(const Flit& other) const;
  uint32_t computeCrc() const;
  uint32_t crcField() const { return w[kCrcLsb / 32]; }
  int kind() const { return static_cast<int>(bits(kCtrlLsb, 2)); }
  int seq() const { return static_cast<int>(bits(kCtrlLsb + 5, 8)); }
  int dest() const { return static_cast<int>(bits(kHdrLsb + 0, 3)); }
  int src() const { return static_cast<int>(bits(kHdrLsb + 3, 3)); }
  int msgClass() const { return static_cast<int>(bits(kHdrLsb + 6, 2)); }
  int pos() const { return static_cast<int>(bits(kHdrLsb + 12, 1)); }
  int op() const { return static_cast<int>(bits(kHdrLsb + 13, 3)); }
  int tag() const { return static_cast<int>(bits(kHdrLsb + 16, 8)); }
  uint64_t addr() const { return bits(kHdrLsb + 24, kLineAddrBits); }
  int flags() const { return static_cast<int>(bits(kHdrLsb + 58, 3)); }
  uint64_t payloadWord(int i) const { return bits(64 * i, 64); }
};

// A line of data. Word 0 holds the address and word 1 the version stamp;
// the rest is a hash of both, so any flipped or misrouted bit is seen.
using LineData = std::array<uint64_t, 8>;
LineData makeLine(uint64_t addr, uint64_t stamp);
bool decodeLine(uint64_t addr, const LineData& data, uint64_t* stamp);

// Seeded generator (xoshiro256**), one stream per component
class Rng {
 public:
  Rng(uint64_t seed = 1, uint64_t stream = 0);
  uint64_t next();
  uint64_t below(uint64_t n) { return n ? next() % n : 0; }
  bool chance(double p) { return (next() >> 11) * (1.0 / 9007199254740992.0) < p; }
  double unit() { return (next() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  uint64_t s_[4];
};

// Line addresses of one half: the home is bits [33:31], parity is the half
int homeOf(uint64_t addr);
int parityOf(uint64_t addr);
uint64_t lineAddress(int home, uint64_t index, int half);
int popcount(unsigned v);

// Error collection shared by every checker
class Errors {
 public:
  void report(uint64_t cycle, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
  int count() const { return count_; }
  const std::string& first() const { return first_; }
  void setQuietLimit(int limit) { limit_ = limit; }

 private:
  int count_ = 0;
  int limit_ = 20;
  std::string first_;
};

}  // namespace glc
