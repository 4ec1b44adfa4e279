// Power scenarios: clock gates under light load, wake, reset and toggling
#include "scenarios_power.h"

#include <algorithm>
#include <cstring>

namespace glc {

namespace {

constexpr int kHold = 16;            // PM_CFG.HOLD after reset
constexpr uint32_t kPmCfgReset = 0x1003;
constexpr uint64_t kGateLimit = 4000;  // quiet plane to every enable low

// Every enable that the table assigns, disabled links included
uint64_t assignedMask() {
  uint64_t mask = 0;
  for (int row = 0; row < kEnableCount; ++row) {
    if (enableAssigned(row)) mask |= uint64_t(1) << row;
  }
  return mask;
}

uint64_t unitMask() {
  uint64_t mask = 0;
  for (int row = 0; row < kEnableCount; ++row) {
    if (enableAssigned(row) && kEnableRows[row].link < 0) mask |= uint64_t(1) << row;
  }
  return mask;
}

// The unit gates, which the hold time keeps open after reset; a tracker
// bank has no hold time
uint64_t gateMask() {
  uint64_t mask = 0;
  for (int row = 0; row < kEnableCount; ++row) {
    if (enableAssigned(row) && kEnableRows[row].under < 0) mask |= uint64_t(1) << row;
  }
  return mask;
}

uint64_t rowMask(const char* unit) {
  uint64_t mask = 0;
  for (int row = 0; row < kEnableCount; ++row) {
    if (std::strcmp(kEnableRows[row].unit, unit) == 0) mask |= uint64_t(1) << row;
  }
  return mask;
}

bool allLow(Plane& plane, uint64_t mask) {
  for (int i = 0; i < plane.sockets(); ++i) {
    if (plane.enablesSeen(i) & mask) return false;
  }
  return true;
}

std::string rowList(uint64_t bits) {
  std::string text;
  for (int row = 0; row < kEnableCount; ++row) {
    if (!((bits >> row) & 1)) continue;
    if (!text.empty()) text += " ";
    text += kEnableRows[row].unit;
  }
  return text.empty() ? "none" : text;
}

void printWindow(Plane& plane, const std::vector<Plane::EnableCounts>& counts,
                 const std::vector<Plane::EnableCounts>& cycles) {
  std::printf("  socket");
  for (int row = 0; row < kEnableCount; ++row) {
    if (enableAssigned(row)) std::printf(" %7s", kEnableRows[row].unit);
  }
  std::printf("   (UNITn_EN rise over the window, equal to the cycles seen high)\n");
  for (int i = 0; i < plane.sockets(); ++i) {
    std::printf("  %6d", i);
    for (int row = 0; row < kEnableCount; ++row) {
      if (enableAssigned(row)) std::printf(" %7llu", (unsigned long long)counts[i][row]);
    }
    std::printf("   of %llu\n", (unsigned long long)cycles[i][0]);
  }
}

// A raw RdShared of a line at the farthest home and a ConsultShared of an own
// line on every socket, presented in the next cycle
void firstRequests(Plane& plane, Rng& rng, uint64_t index) {
  int half = plane.config().socket.half;
  for (int s = 0; s < plane.sockets(); ++s) {
    int far = s ^ (plane.sockets() - 1);
    uint64_t remote = lineAddress(far, index + s, half);
    uint64_t own = lineAddress(s, index + 0x100 + s, half);
    seedLine(plane, remote, rng);
    seedLine(plane, own, rng);
    plane.socket(s).issueRaw(kSreqRdShared, remote);
    plane.socket(s).issueRawConsult(kConsultShared, own);
  }
}

// Light load. One core of socket 0 reads lines of socket 1 one at a time,
// or (fan-in) two cores of every other socket read lines of socket 0, each
// one at a time, or (two hops) one core of socket 0 reads lines of the
// farthest socket. Inside the window the units that the traffic never
// reaches must stay gated: every enable of the sockets off the path, every
// unit but the router and links of a socket that only forwards, the home
// tracker and directory of a requester, the requester tracker of the home,
// and the disabled links everywhere. Both directions follow the reset route
// tables, ascending e-cube. The home tracker takes its lowest free
// entry, and with at most 15 entries busy every allocation goes into bank 0.
// Fan-in keeps at most 12 busy, two a core while the last CompAck is on its
// way. The socket's 64 tags all fall in the requester tracker's bank 0, so
// no tracker bank above 0 may be clocked.
class LightLoad : public Scenario {
 public:
  enum class Kind { OneHop, FanIn, TwoHop };
  LightLoad(const RunOptions& options, Kind kind)
      : options_(options), rng_(options.seed, 31), fanIn_(kind == Kind::FanIn), twoHop_(kind == Kind::TwoHop) {}
  void tune(PlaneConfig& config) override { config.socket.coreOutstanding = 1; }
  void begin(Plane& plane) override {
    int half = plane.config().socket.half;
    plane.checkBankSlack(true);
    home_ = fanIn_ ? 0 : twoHop_ ? plane.sockets() - 1 : 1;
    for (int s = 0; s < plane.sockets(); ++s) {
      if (s == home_ || (!fanIn_ && s != 0)) continue;
      requesters_.push_back(s);
      for (int core = 0; core < (fanIn_ ? 2 : 1); ++core) {
        for (uint64_t n = 0; n < options_.steps; ++n) {
          uint64_t line = lineAddress(home_, 0x7000 + (static_cast<uint64_t>(s * 4 + core) << 12) + 2 * n, half);
          seedLine(plane, line, rng_);
          plane.socket(s).enqueue(core, CoreOp{OpKind::Read, line, 0});
        }
      }
    }
    startAt_ = plane.cycle() + kWarm;
  }
  void tick(Plane& plane) override {
    if (!begun_ && plane.cycle() >= startAt_) {
      if (coresIdle(plane)) {
        plane.errors().report(plane.cycle(), "power-light: the reads were done before the window, case not reached");
        begun_ = ended_ = true;
        return;
      }
      plane.enableWindowBegin();
      begun_ = true;
    }
    if (begun_ && !ended_ && coresIdle(plane) && plane.quiet()) {
      ended_ = true;
      judge(plane);
    }
  }
  bool done(Plane&) override { return ended_; }

 private:
  static constexpr uint64_t kWarm = 3000;

  bool requester(int socket) const {
    return std::find(requesters_.begin(), requesters_.end(), socket) != requesters_.end();
  }

  // Sockets between the ends of a request or its answer, lowest dimension first
  bool forwards(int socket) const {
    for (int from : requesters_) {
      for (int to : {home_, from}) {
        int at = to == home_ ? from : home_;
        for (int k = 0; k < 3; ++k) {
          if (((at ^ to) >> k) & 1) at ^= 1 << k;
          if (at == socket && at != to) return true;
        }
      }
    }
    return false;
  }

  void judge(Plane& plane) {
    std::vector<Plane::EnableCounts> counts, cycles;
    bool read = plane.enableWindowEnd(&counts, &cycles);
    std::printf("power-light: window of reads from %s to socket %d, one at a time a core%s\n",
                fanIn_ ? "every other socket" : "socket 0", home_, twoHop_ ? ", forwarded" : "");
    if (counts.empty()) return;
    printWindow(plane, counts, cycles);
    if (!read) return;
    for (int i = 0; i < plane.sockets(); ++i) {
      for (int row = 0; row < kEnableCount; ++row) {
        const EnableRow& entry = kEnableRows[row];
        if (!enableAssigned(row) || !counts[i][row]) continue;
        bool transit = forwards(i) && !requester(i) && i != home_;
        bool offPath = !requester(i) && i != home_ && !transit;
        bool forwardOnly = transit && entry.side != 'F';
        bool disabled = entry.link >= plane.dimension();
        bool homeOnly = requester(i) && entry.side == 'H';
        bool requesterOnly = i == home_ && entry.side == 'R';
        bool upperBank = entry.under >= 0 && entry.bit > 0;
        if (offPath || forwardOnly || disabled || homeOnly || requesterOnly || upperBank) {
          plane.errors().report(plane.cycle(), "power-light: socket %d %s enable high %llu cycles in the window, "
                                "the unit had nothing to do and must stay gated",
                                i, entry.unit, (unsigned long long)counts[i][row]);
        }
      }
    }
    for (int row = 0; row < kEnableCount; ++row) {
      const EnableRow& entry = kEnableRows[row];
      if (!enableAssigned(row) || (entry.side != 'H' && entry.side != 'R') || (entry.under >= 0 && entry.bit > 0)) {
        continue;
      }
      bool used = entry.side == 'R' ? counts[requesters_.front()][row] : counts[home_][row];
      if (!used) {
        plane.errors().report(plane.cycle(), "power-light: %s was never clocked at the %s in the window, case not "
                              "reached", entry.unit, entry.side == 'R' ? "requester" : "home");
      }
    }
  }

  RunOptions options_;
  Rng rng_;
  bool fanIn_, twoHop_;
  int home_ = 1;
  std::vector<int> requesters_;
  uint64_t startAt_ = 0;
  bool begun_ = false, ended_ = false;
};

// Burst after idle. Once the plane is quiet, the first requests go out in
// the first cycle after the unit enables of every instance have fallen, and
// again in the first cycle after every enable, links included, has fallen.
// Every check stays on, and each burst must complete.
class WakeBurst : public Scenario {
 public:
  explicit WakeBurst(const RunOptions& options) : options_(options), rng_(options.seed, 32) {}
  void begin(Plane& plane) override {
    plane.checkBankSlack(true);
    randomShare(plane, rng_, 4, 2, 30);
    plane.enableWindowBegin();
  }
  void tick(Plane& plane) override {
    uint64_t now = plane.cycle();
    switch (phase_) {
      case Phase::Burst:
        if (rounds_ < 2 && coresIdle(plane)) {
          quietAt_ = now;
          sawHigh_ = false;
          phase_ = Phase::WaitFall;
        } else if (rounds_ == 2 && coresIdle(plane) && plane.quiet()) {
          phase_ = Phase::Done;
        }
        break;
      case Phase::WaitFall: {
        // The enables must be seen high and then all low, so that the
        // requests go out in the very first cycle after the last one fell
        uint64_t mask = rounds_ == 0 ? unitMask() : assignedMask();
        bool low = allLow(plane, mask);
        // Units that went gated before the cores ran out of work are woken
        // for the hold time by a write of PM_CFG with its own value, so
        // that their fall can be seen
        if (low && !sawHigh_ && now == quietAt_ + 1) {
          for (int i = 0; i < plane.sockets(); ++i) {
            ApbResult cfg = plane.apb(i, false, kRegPmCfg, 0);
            plane.apb(i, true, kRegPmCfg, cfg.data);
          }
          low = allLow(plane, mask);
        }
        if (!low) sawHigh_ = true;
        if (low && (sawHigh_ || now > quietAt_ + kGateLimit)) {
          fallAt_ = now - 1;
          std::printf("wake-burst: %s enables of every instance %s at cycle %llu, %llu cycles after the cores ran out "
                      "of work; first requests in the next cycle\n",
                      rounds_ == 0 ? "the unit" : "all the", sawHigh_ ? "fell" : "were already low",
                      (unsigned long long)fallAt_, (unsigned long long)(fallAt_ - quietAt_));
          if (!sawHigh_) {
            plane.errors().report(now, "wake-burst: the enables were low from the end of the burst on, so the first "
                                  "cycle after their fall was not reached");
          }
          firstRequests(plane, rng_, 0x8000 + 0x400 * rounds_);
          phase_ = Phase::Presented;
        } else if (!low && now > quietAt_ + kGateLimit) {
          plane.errors().report(now, "wake-burst: enables still high %llu cycles after the plane went quiet: %s",
                                (unsigned long long)kGateLimit, stillHigh(plane, mask).c_str());
          phase_ = Phase::Done;
        }
        break;
      }
      case Phase::Presented:
        for (int i = 0; i < plane.sockets(); ++i) {
          if (!plane.top(i).s_req_valid || !plane.top(i).s_snp_valid) {
            plane.errors().report(now, "wake-burst: socket %d had no request and consult in the first cycle after "
                                  "the enables fell, case not reached", i);
          }
        }
        randomShare(plane, rng_, 3, 2, 20);
        ++rounds_;
        phase_ = Phase::Burst;
        break;
      case Phase::Done:
        if (!ended_) {
          ended_ = true;
          plane.enableWindowEnd();
        }
        break;
    }
  }
  bool done(Plane&) override { return ended_; }

 private:
  enum class Phase { Burst, WaitFall, Presented, Done };

  std::string stillHigh(Plane& plane, uint64_t mask) {
    std::string text;
    for (int i = 0; i < plane.sockets(); ++i) {
      uint64_t high = plane.enablesSeen(i) & mask;
      if (high) text += "socket " + std::to_string(i) + ": " + rowList(high) + "; ";
    }
    return text;
  }

  RunOptions options_;
  Rng rng_;
  Phase phase_ = Phase::Burst;
  int rounds_ = 0;
  uint64_t quietAt_ = 0, fallAt_ = 0;
  bool sawHigh_ = false;
  bool ended_ = false;
};

// Resets of the whole plane while every gate is closed, in the cycle a gate
// opens again, while links wake, and with clock gating turned off. Every
// enable must be high from the first reset edge to the end of reset and for
// the hold time after it, and a request and a consult wait on every socket
// in the first cycle after reset.
class GatedReset : public Scenario {
 public:
  explicit GatedReset(const RunOptions& options) : options_(options), rng_(options.seed, 33) {}
  void begin(Plane& plane) override { randomShare(plane, rng_, 3, 2, 30); }
  void tick(Plane& plane) override {
    watchReset(plane);
    uint64_t now = plane.cycle();
    switch (phase_) {
      case Phase::Burst:
        if (resetLeft_ || postLeft_ || !coresIdle(plane) || !plane.quiet()) break;
        quietAt_ = now;
        phase_ = Phase::WaitFall;
        break;
      case Phase::WaitFall:
        if (allLow(plane, assignedMask())) {
          next(plane);
        } else if (now > quietAt_ + kGateLimit) {
          plane.errors().report(now, "gated-reset: enables still high %llu cycles after the plane went quiet",
                                (unsigned long long)kGateLimit);
          phase_ = Phase::Done;
        }
        break;
      case Phase::WaitRise:
        if (plane.enablesSeen(0) & assignedMask()) {
          std::printf("gated-reset: socket 0 gate opened (%s) at cycle %llu, plane reset in the next cycle\n",
                      rowList(plane.enablesSeen(0)).c_str(), (unsigned long long)(now - 1));
          resetNow(plane, "in the cycle after a gate opened");
        } else if (now > wakeAt_ + 50) {
          plane.errors().report(now, "gated-reset: no gate of socket 0 opened within 50 cycles of a request");
          resetNow(plane, "after a request");
        }
        break;
      case Phase::WaitWake:
        if (plane.anyLinkWaking()) {
          resetNow(plane, "while a link wakes");
        } else if (now > wakeAt_ + 400) {
          plane.errors().report(now, "gated-reset: no link started to wake within 400 cycles of a request");
          resetNow(plane, "after a request");
        }
        break;
      case Phase::GateOff:
        if (now >= gateOffAt_ + kOpenWindow) {
          std::vector<Plane::EnableCounts> counts, cycles;
          plane.enableWindowEnd(&counts, &cycles);
          std::printf("gated-reset: clock gating off (PM_CFG.GATE_EN 0), counters over the window:\n");
          if (!counts.empty()) printWindow(plane, counts, cycles);
          for (int i = 0; i < plane.sockets() && !counts.empty(); ++i) {
            for (int row = 0; row < kEnableCount; ++row) {
              if (enableAssigned(row) && counts[i][row] != cycles[i][row]) {
                plane.errors().report(now, "gated-reset: socket %d %s enable high %llu of %llu cycles with PM_CFG.GATE_EN "
                                      "0, every gate must be open", i, kEnableRows[row].unit,
                                      (unsigned long long)counts[i][row], (unsigned long long)cycles[i][row]);
              }
            }
          }
          resetNow(plane, "with clock gating off");
        }
        break;
      case Phase::Final:
        if (resetLeft_ || postLeft_ || !coresIdle(plane) || !plane.quiet()) break;
        for (int i = 0; i < plane.sockets(); ++i) {
          ApbResult cfg = plane.apb(i, false, kRegPmCfg, 0);
          if (!cfg.done || cfg.error || cfg.data != kPmCfgReset) {
            plane.errors().report(plane.cycle(), "gated-reset: socket %d PM_CFG reads 0x%08x after reset, reset value "
                                  "0x%08x", i, cfg.data, kPmCfgReset);
          }
        }
        phase_ = Phase::Done;
        break;
      case Phase::Done:
        break;
    }
  }
  bool done(Plane&) override { return phase_ == Phase::Done && !resetLeft_ && !postLeft_; }
  void finish(Plane& plane) override {
    if (resetsDone_ < 4) {
      plane.errors().report(plane.cycle(), "gated-reset: %d of 4 resets reached", resetsDone_);
    }
  }

 private:
  enum class Phase { Burst, WaitFall, WaitRise, WaitWake, GateOff, Final, Done };
  static constexpr int kResetCycles = 12;
  static constexpr uint64_t kOpenWindow = 2000;

  // Each step starts once every gate of the quiet plane has closed
  void next(Plane& plane) {
    uint64_t now = plane.cycle();
    int half = plane.config().socket.half;
    switch (resetsDone_) {
      case 0:
        resetNow(plane, "with every gate closed");
        break;
      case 1:
      case 2: {
        uint64_t line = lineAddress(plane.sockets() - 1, 0x9000 + resetsDone_, half);
        seedLine(plane, line, rng_);
        plane.socket(0).issueRaw(kSreqRdShared, line);
        wakeAt_ = now;
        phase_ = resetsDone_ == 1 ? Phase::WaitRise : Phase::WaitWake;
        break;
      }
      default:
        for (int i = 0; i < plane.sockets(); ++i) plane.apb(i, true, kRegPmCfg, kPmCfgReset & ~1u);
        gateOffAt_ = plane.cycle();
        plane.enableWindowBegin();
        randomShare(plane, rng_, 2, 2, 200);
        phase_ = Phase::GateOff;
        break;
    }
  }

  void resetNow(Plane& plane, const char* when) {
    std::printf("gated-reset: plane reset %s at cycle %llu\n", when, (unsigned long long)plane.cycle());
    plane.reset(kResetCycles);
    firstRequests(plane, rng_, 0xa000 + 0x400 * resetsDone_);
    phase_ = Phase::Burst;
    resetLeft_ = kResetCycles;
    ++resetsDone_;
  }

  // Gates open from the first reset edge on and for the hold time after
  // reset, and the first cycle after reset has a request and a consult
  void watchReset(Plane& plane) {
    uint64_t mask = assignedMask();
    if (resetLeft_) {
      int edge = kResetCycles - resetLeft_;
      --resetLeft_;
      if (edge >= 1) expectOpen(plane, mask, "in reset");
      if (!resetLeft_) postLeft_ = kHold;
      return;
    }
    if (!postLeft_) return;
    if (postLeft_ == kHold) {
      for (int i = 0; i < plane.sockets(); ++i) {
        const FirstCycle& first = plane.firstCycle(i);
        if (!first.seen || !first.sReq || !first.sSnp) {
          plane.errors().report(plane.cycle(), "gated-reset: socket %d had no request and consult in the first cycle "
                                "after reset, case not reached", i);
        }
      }
    }
    // The push engine's hold is one cycle, whatever PM_CFG.HOLD says
    uint64_t held = gateMask();
    if (postLeft_ < kHold) held &= ~rowMask("PUSH");
    expectOpen(plane, held, "in the hold time after reset");
    if (!--postLeft_) {
      quietAt_ = plane.cycle();
      phase_ = resetsDone_ < 4 ? Phase::Burst : Phase::Final;
      if (resetsDone_ < 4) randomShare(plane, rng_, 2, 2, 30);
    }
  }

  void expectOpen(Plane& plane, uint64_t mask, const char* when) {
    for (int i = 0; i < plane.sockets(); ++i) {
      uint64_t closed = ~plane.enablesSeen(i) & mask;
      if (closed && !reported_) {
        reported_ = true;
        plane.errors().report(plane.cycle() - 1, "gated-reset: socket %d enables low %s: %s", i, when,
                              rowList(closed).c_str());
      }
    }
  }

  RunOptions options_;
  Rng rng_;
  Phase phase_ = Phase::Burst;
  int resetLeft_ = 0, postLeft_ = 0, resetsDone_ = 0;
  uint64_t quietAt_ = 0, wakeAt_ = 0, gateOffAt_ = 0;
  bool reported_ = false;
};

// Heavy all-to-all reads with writes on shared lines, in rounds separated
// by short gaps, in which the unit gates close, and long ones, in which the
// links sleep too. Each round is an enable window, and every enable of a
// used unit must rise and fall more than once over the run.
class Toggle : public Scenario {
 public:
  explicit Toggle(const RunOptions& options) : options_(options), rng_(options.seed, 34) {}
  void tune(PlaneConfig& config) override {
    config.socket.cores = 8;
    config.socket.coreOutstanding = 24;
    config.socket.reqTags = 224;
    config.socket.remoteCapacity = 64;
  }
  void begin(Plane& plane) override {
    rises_.assign(plane.sockets(), {});
    falls_.assign(plane.sockets(), {});
    last_.assign(plane.sockets(), 0);
    plane.checkBankSlack(true);
    startRound(plane);
  }
  void tick(Plane& plane) override {
    uint64_t now = plane.cycle();
    for (int i = 0; i < plane.sockets(); ++i) {
      uint64_t seen = plane.enablesSeen(i);
      for (int row = 0; row < kEnableCount; ++row) {
        bool before = (last_[i] >> row) & 1, after = (seen >> row) & 1;
        if (after && !before) ++rises_[i][row];
        if (before && !after) ++falls_[i][row];
      }
      last_[i] = seen;
    }
    if (gapEnd_ == 0 && coresIdle(plane) && plane.quiet()) {
      bool longGap = round_ % 2 == 0;
      gapEnd_ = now + (longGap ? 1500 + rng_.below(1000) : 40 + rng_.below(160));
    }
    if (gapEnd_ && now >= gapEnd_) {
      std::vector<Plane::EnableCounts> counts, cycles;
      plane.enableWindowEnd(&counts, &cycles);
      for (int i = 0; i < plane.sockets() && !counts.empty(); ++i) {
        for (int row = 0; row < kEnableCount; ++row) {
          if (enableAssigned(row) && kEnableRows[row].link >= plane.dimension() && counts[i][row]) {
            plane.errors().report(now, "toggle: socket %d %s is disabled but its enable was high %llu cycles",
                                  i, kEnableRows[row].unit, (unsigned long long)counts[i][row]);
          }
        }
      }
      ++round_;
      gapEnd_ = 0;
      if (round_ < options_.steps) startRound(plane);
    }
  }
  bool done(Plane&) override { return round_ >= options_.steps; }
  void finish(Plane& plane) override {
    std::printf("toggle: %llu rounds; rises of each enable, fewest over the instances:",
                (unsigned long long)round_);
    std::vector<int> missed;
    for (int row = 0; row < kEnableCount; ++row) {
      if (!enableAssigned(row) || kEnableRows[row].link >= plane.dimension()) continue;
      uint64_t fewest = ~uint64_t(0);
      for (int i = 0; i < plane.sockets(); ++i) fewest = std::min(fewest, std::min(rises_[i][row], falls_[i][row]));
      std::printf(" %s %llu", kEnableRows[row].unit, (unsigned long long)fewest);
      if (fewest < 2) missed.push_back(row);
    }
    std::printf("\n");
    for (int row : missed) {
      plane.errors().report(plane.cycle(), "toggle: the %s enable of some instance rose and fell fewer than twice, "
                            "case not reached", kEnableRows[row].unit);
    }
  }

 private:
  void startRound(Plane& plane) {
    plane.enableWindowBegin();
    int half = plane.config().socket.half;
    for (int s = 0; s < plane.sockets(); ++s) {
      for (int n = 0; n < kReads; ++n) {
        int other = (s + 1 + n % (plane.sockets() - 1)) % plane.sockets();
        uint64_t line = lineAddress(other, 0x100000 + (static_cast<uint64_t>(s) << 16) + (round_ << 9) + n, half);
        seedLine(plane, line, rng_);
        plane.socket(s).enqueue(n % plane.socket(s).cores(), CoreOp{OpKind::Read, line, 0});
      }
    }
    randomShare(plane, rng_, 2, 3, 20);
  }

  static constexpr int kReads = 384;
  RunOptions options_;
  Rng rng_;
  uint64_t round_ = 0, gapEnd_ = 0;
  std::vector<std::array<uint64_t, kEnableCount>> rises_, falls_;
  std::vector<uint64_t> last_;
};

}  // namespace

std::unique_ptr<Scenario> makePowerScenario(const RunOptions& options) {
  const std::string& name = options.scenario;
  if (name == "power-light") return std::unique_ptr<Scenario>(new LightLoad(options, LightLoad::Kind::OneHop));
  if (name == "power-light-fanin") return std::unique_ptr<Scenario>(new LightLoad(options, LightLoad::Kind::FanIn));
  if (name == "power-light-2hop") return std::unique_ptr<Scenario>(new LightLoad(options, LightLoad::Kind::TwoHop));
  if (name == "wake-burst") return std::unique_ptr<Scenario>(new WakeBurst(options));
  if (name == "gated-reset") return std::unique_ptr<Scenario>(new GatedReset(options));
  if (name == "power-toggle") return std::unique_ptr<Scenario>(new Toggle(options));
  return nullptr;
}

}  // namespace glc
