// Workloads and directed scenarios
#include "workloads.h"

#include <algorithm>
#include <fstream>
#include <set>
#include <sstream>

#include "probe.h"
#include "symbols.h"

namespace glc {

// Random initial memory contents, known to the reference model
void seedLine(Plane& plane, uint64_t line, Rng& rng) {
  uint64_t stamp = 0xee00000000000000ULL | rng.below(1ULL << 40);
  plane.socket(homeOf(line)).setMemory(line, stamp);
  plane.ref().setMemory(line, stamp);
}

void randomShare(Plane& plane, Rng& rng, int opsPerCore, int linesPerHome, int maxDelay, uint64_t firstIndex) {
  std::vector<uint64_t> lines;
  int half = plane.config().socket.half;
  for (int home = 0; home < plane.sockets(); ++home) {
    for (int j = 0; j < linesPerHome; ++j) {
      uint64_t line = lineAddress(home, firstIndex + rng.below(1 << 20), half);
      seedLine(plane, line, rng);
      lines.push_back(line);
    }
  }
  for (int s = 0; s < plane.sockets(); ++s) {
    for (int c = 0; c < plane.socket(s).cores(); ++c) {
      for (int n = 0; n < opsPerCore; ++n) {
        uint64_t pick = rng.below(100);
        OpKind kind = pick < 50 ? OpKind::Read : pick < 85 ? OpKind::Write : OpKind::Flush;
        plane.socket(s).enqueue(c, CoreOp{kind, lines[rng.below(lines.size())], static_cast<int>(rng.below(maxDelay))});
      }
    }
  }
}

ErrorLog readLog(Plane& plane, int i) {
  ErrorLog log;
  log.info = plane.apb(i, false, kRegErrInfo, 0).data;
  log.irqStatus = plane.apb(i, false, kRegIrqStatus, 0).data;
  log.addr = plane.apb(i, false, kRegErrAddrLo, 0).data |
             (static_cast<uint64_t>(plane.apb(i, false, kRegErrAddrHi, 0).data & 3) << 32);
  log.irq = plane.top(i).irq;
  return log;
}

bool coresIdle(Plane& plane) {
  for (int i = 0; i < plane.sockets(); ++i) {
    if (!plane.socket(i).coresIdle()) return false;
  }
  return true;
}

// Per home: the bucket cap, every slot and every push entry of the home
// tracker charged after the bucket last allowed an arm, and one drain per
// THROTTLE_LEAK remote reads
uint64_t throttleBound(Plane& plane, bool print) {
  uint64_t total = 0;
  for (int h = 0; h < plane.sockets(); ++h) {
    uint32_t config = plane.apb(h, false, kRegPushCfg, 0).data;
    uint32_t reserve = plane.apb(h, false, kRegHtRsv, 0).data;
    uint64_t cap = (config >> 8) & 0xff, leak = (config >> 16) & 0xff, pushEntries = (reserve >> 8) & 0xf;
    uint64_t reads = plane.figures().homeRemoteReads[h];
    uint64_t home = cap + 32 + pushEntries + (leak ? reads / leak : 0);
    if (print) {
      std::printf("  throttle at socket %d: cap %llu + 32 slots + %llu push entries + %llu remote reads / %llu = %llu\n", h,
                  (unsigned long long)cap, (unsigned long long)pushEntries, (unsigned long long)reads,
                  (unsigned long long)leak, (unsigned long long)home);
    }
    total += home;
  }
  return total;
}

namespace {

void access(Plane& plane, int socket, int core, OpKind kind, uint64_t line, int delay = 0) {
  plane.socket(socket).enqueue(core, CoreOp{kind, line, delay});
}

// Random reads, writes and flushes on a small set of lines with many homes
void enqueueRandomShare(Plane& plane, Rng& rng, uint64_t steps, int linesPerHome) {
  std::vector<uint64_t> lines;
  for (int home = 0; home < plane.sockets(); ++home) {
    for (int j = 0; j < linesPerHome; ++j) {
      uint64_t line = lineAddress(home, 0x1000 + rng.below(1 << 20), 0);
      seedLine(plane, line, rng);
      lines.push_back(line);
    }
  }
  for (int s = 0; s < plane.sockets(); ++s) {
    for (int c = 0; c < plane.socket(s).cores(); ++c) {
      for (uint64_t n = 0; n < steps; ++n) {
        uint64_t pick = rng.below(100);
        OpKind kind = pick < 50 ? OpKind::Read : pick < 85 ? OpKind::Write : OpKind::Flush;
        access(plane, s, c, kind, lines[rng.below(lines.size())], static_cast<int>(rng.below(40)));
      }
    }
  }
}

// Push engine figures per home, counted every cycle from the engine's own
// signals and printed at the end of each halo step, and whether every
// home's armed and taken pushes have settled
class PushTrace {
 public:
  // Without the engine's signals (a netlist build has no symbol table) the
  // trace holds no home, so it reads as settled and prints nothing
  bool attach(Plane& plane, bool report = true) {
    homes_.assign(plane.sockets(), Home());
    for (int i = 0; i < plane.sockets(); ++i) {
      std::string error;
      auto find = [&](const char* name, SymbolSignal* signal) {
        return findSocketSignal(plane.context(), i, name, signal, &error);
      };
      Home& h = homes_[i];
      if (!find("arm_take", &h.armTake) || !find("throttle_block", &h.block) || !find("taken", &h.taken) ||
          !find("kill", &h.kill) || !find("ht_push_kill_late", &h.killLate) || !find("ht_push_rpt_valid", &h.rptValid) ||
          !find("ht_push_rpt_kind", &h.rptKind) || !find("ht_push_rpt_reader", &h.rptReader) ||
          !find("push_ht_req_reader", &h.takenReader) || !find("delay_reg", &h.delays) ||
          !find("bucket_reg", &h.bucket) || !find("committed", &h.committed) ||
          !find("dir_push_arm_valid", &h.armValid)) {
        if (report) std::fprintf(stderr, "push trace: %s\n", error.c_str());
        homes_.clear();
        return false;
      }
    }
    return true;
  }

  // No push armed or taken by a home tracker and still unsettled
  bool settled() const {
    for (const Home& h : homes_) {
      if (value(h.committed) != value(h.bucket)) return false;
    }
    return true;
  }

  void sample() {
    for (Home& h : homes_) {
      if (value(h.armValid) && !value(h.armTake) && value(h.block)) ++h.holds;
      if (value(h.armTake)) ++h.arms;
      if (value(h.taken)) ++h.taken_;
      if (value(h.kill)) {
        ++h.kills;
        if (value(h.killLate)) ++h.lateKills;
      }
      if (value(h.rptValid)) {
        uint64_t kind = value(h.rptKind);
        if (kind < kReportKinds) ++h.reports[kind];
      }
      h.maxCommitted = std::max(h.maxCommitted, value(h.committed));
    }
  }

  void print(uint64_t step, int sockets) {
    for (int i = 0; i < static_cast<int>(homes_.size()); ++i) {
      Home& h = homes_[i];
      std::printf("push trace: step %llu home %d: arms %llu, throttle holds %llu, taken %llu, kills %llu (late %llu), "
                  "issued %llu, used %llu, unused %llu, dropped %llu, late %llu, cancelled %llu, served late %llu, "
                  "bucket %llu, committed at most %llu; delays",
                  (unsigned long long)step, i, (unsigned long long)h.arms, (unsigned long long)h.holds,
                  (unsigned long long)h.taken_, (unsigned long long)h.kills, (unsigned long long)h.lateKills,
                  (unsigned long long)h.reports[0], (unsigned long long)h.reports[1], (unsigned long long)h.reports[2],
                  (unsigned long long)h.reports[3], (unsigned long long)h.reports[4], (unsigned long long)h.reports[5],
                  (unsigned long long)h.reports[6], (unsigned long long)value(h.bucket), (unsigned long long)h.maxCommitted);
      const uint32_t* words = static_cast<const uint32_t*>(h.delays.data);
      for (int c = 0; c < sockets; ++c) {
        if ((c ^ i) == 0 || ((c ^ i) & ((c ^ i) - 1))) continue;
        int bit = c * kDelayBits;
        uint64_t pair = words[bit / 32] | (static_cast<uint64_t>(words[bit / 32 + 1]) << 32);
        std::printf(" %d:%llu", c, (unsigned long long)((pair >> (bit % 32)) & ((1u << kDelayBits) - 1)));
      }
      std::printf("\n");
      h.arms = h.holds = h.taken_ = h.kills = h.lateKills = h.maxCommitted = 0;
      for (auto& r : h.reports) r = 0;
    }
  }

 private:
  static constexpr int kDelayBits = 13;
  static constexpr int kReportKinds = 7;
  struct Home {
    SymbolSignal armValid, armTake, block, taken, kill, killLate, rptValid, rptKind, rptReader, takenReader, delays, bucket,
        committed;
    uint64_t arms = 0, holds = 0, taken_ = 0, kills = 0, lateKills = 0, maxCommitted = 0;
    uint64_t reports[kReportKinds] = {};
  };
  std::vector<Home> homes_;
};

class RandomShare : public Scenario {
 public:
  explicit RandomShare(const RunOptions& options) : options_(options), rng_(options.seed, 7) {}
  void begin(Plane& plane) override {
    pushes_.attach(plane, false);
    enqueueRandomShare(plane, rng_, options_.steps, plane.sockets() == 2 ? 4 : 3);
  }
  void tick(Plane&) override {}
  bool done(Plane& plane) override { return coresIdle(plane) && pushes_.settled(); }

 protected:
  RunOptions options_;
  Rng rng_;
  // A learned push delay can reach past the last transaction, so the run
  // ends once the pushes that it armed have left and been reported
  PushTrace pushes_;
};

// DR12: random sharing with the threshold at 0, so that every ownership
// grant with another last reader arms a push and most pushes go unread. The
// throttle bucket of each home (issued, less used reports and LATE PushAcks,
// less one per 128 remote reads) may pass the cap by at most one charge, the
// 32 armed slots and the push in the issue register.
class ThrottleShare : public RandomShare {
 public:
  using RandomShare::RandomShare;
  void begin(Plane& plane) override {
    for (int i = 0; i < plane.sockets(); ++i) plane.apb(i, true, kRegPushCfg, 0x00802000);
    RandomShare::begin(plane);
  }
  void finish(Plane& plane) override {
    const PushFigures& f = plane.figures();
    if (!f.read) return;
    uint64_t used = plane.ref().pushCounts().usedReports;
    uint64_t late = plane.ref().pushCounts().lateAcks;
    uint64_t drains = f.remoteReads / 128;
    int64_t bucket = static_cast<int64_t>(f.issued) - static_cast<int64_t>(used) - static_cast<int64_t>(late) -
                     static_cast<int64_t>(drains);
    int64_t limit = static_cast<int64_t>(plane.sockets()) * (0x20 + 1 + 32 + 1);
    uint64_t neverRead = f.issued - std::min(f.issued, f.used);
    std::printf("DR12: %llu pushes issued, %llu used reports, %llu LATE PushAcks, %llu remote reads; buckets sum to at "
                "least %lld, limit %lld; pushes never read %.2f%% of remote reads\n",
                (unsigned long long)f.issued, (unsigned long long)used, (unsigned long long)late,
                (unsigned long long)f.remoteReads,
                (long long)bucket, (long long)limit, f.remoteReads ? 100.0 * neverRead / f.remoteReads : 0.0);
    if (!f.issued) plane.errors().report(plane.cycle(), "DR12: no push was issued, case not reached");
    if (bucket > limit) {
      plane.errors().report(plane.cycle(), "DR12: issued less used less drained pushes reach %lld, over the throttle's %lld",
                            (long long)bucket, (long long)limit);
    }
  }
};


// Idle after a burst. Once the burst is done, every link must be in
// standby within 1,000 cycles of the last transaction, and the clock-enable
// duty of every instance over the next 1,000 cycles must stay below 5%.
// Pushes armed in the burst may leave later, and each is a transaction.
// Then a single read wakes the plane, a second burst runs with every check
// on, and the plane is reset once with its links in standby and once while
// they wake, each time with a request in the first cycle after reset.
class IdleAfterBurst : public RandomShare {
 public:
  // After the burst a trained producer arms pushes: in kArmedAcross their
  // delay outlasts the idle window, and in kReadFirst the consumers read
  // every armed line before its deadline, which falls in the window. In
  // kArmedIdle the delay outlasts the window too, and the pushes then leave
  // at their deadlines, after which the standby limit and the duty window
  // are judged again from their last flit. That run ends there.
  enum class Tail { kNone, kArmedAcross, kReadFirst, kArmedIdle };

  IdleAfterBurst(const RunOptions& options, Tail tail = Tail::kNone) : RandomShare(options), tail_(tail) {}

  void begin(Plane& plane) override {
    RandomShare::begin(plane);
    if (tail_ != Tail::kNone && plane.sockets() < 4) {
      plane.errors().report(0, "the idle tails need at least 4 sockets, for a producer and a consumer apart from the home");
      tail_ = Tail::kNone;
    }
    if (tail_ != Tail::kNone) {
      uint32_t delay = tailDelay();
      for (int i = 0; i < plane.sockets(); ++i) {
        plane.apb(i, true, kRegPushDelayMin, delay);
        plane.apb(i, true, kRegPushDelayMax, delay);
      }
      for (int h = 0; h < plane.sockets(); ++h) {
        for (int n = 0; n < kTailLines; ++n) {
          uint64_t line = lineAddress(h, 0x7000 + n, plane.config().socket.half);
          seedLine(plane, line, rng_);
          tailLines_.push_back(line);
        }
      }
    }
    plane.onFlit([this, &plane](int, int, bool transmit, const Flit& flit) {
      if (transmit && flit.kind() == kKindPayload && flit.pos() == 0 && flit.msgClass() == kClassDat &&
          flit.op() == kOpPushData) {
        pushSent_.push_back(plane.cycle());
      }
    });
  }

  void tick(Plane& plane) override {
    uint64_t now = plane.cycle();
    switch (phase_) {
      case Phase::Burst:
        if (coresIdle(plane) && plane.quiet()) {
          if (tail_ == Tail::kNone) beginIdle(plane, now);
          else phase_ = Phase::Tail;
        }
        break;
      case Phase::Tail:
        if (coresIdle(plane) && plane.quiet() && tailStep(plane)) beginIdle(plane, now);
        break;
      case Phase::Idle:
        watchIdle(plane, now);
        if (!windowRead_ && now >= last_ + kStandbyLimit) {
          plane.enableWindowBegin();
          windowRead_ = true;
        }
        if (now >= last_ + kStandbyLimit + kWindow) {
          if (pushesOut_) {
            std::printf("armed pushes out, last transaction at cycle %llu\n", (unsigned long long)last_);
          } else {
            std::printf("burst done, last transaction at cycle %llu\n", (unsigned long long)last_);
          }
          judgeIdle(plane);
          judgeTail(plane);
          if (tail_ == Tail::kArmedIdle) {
            phase_ = pushesOut_ ? Phase::Done : Phase::PushesOut;
            break;
          }
          startRead(plane, 0x5001);
          phase_ = Phase::WakeRead;
        }
        break;
      case Phase::PushesOut:
        // The links wake ahead of the first PushData, so the standby limit
        // is left alone until the pushes are out and then counts from their
        // last flit
        if (now < armedAt_ + kArmedIdleDelay + kPushSpan) break;
        judgePushesOut(plane);
        pushesOut_ = true;
        last_ = plane.lastActivity();
        asleepSince_ = 0;
        standbyMissed_ = false;
        windowRead_ = false;
        plane.powerWindow(last_ + kStandbyLimit, last_ + kStandbyLimit + kWindow);
        phase_ = Phase::Idle;
        break;
      case Phase::WakeRead:
        if (readDone(plane)) {
          std::printf("first read after idle: %llu cycles from s_req to its completion (%d hops)\n",
                      (unsigned long long)latency_, hops_);
          startRead(plane, 0x5002);
          phase_ = Phase::AwakeRead;
        }
        break;
      case Phase::AwakeRead:
        if (readDone(plane)) {
          std::printf("a second read from the same home right after it: %llu cycles\n",
                      (unsigned long long)latency_);
          enqueueRandomShare(plane, rng_, std::max<uint64_t>(4, options_.steps / 4), 3);
          phase_ = Phase::SecondBurst;
        }
        break;
      case Phase::SecondBurst:
        if (coresIdle(plane) && plane.quiet()) beginSettle(plane, Phase::ResetInStandby);
        break;
      case Phase::ResetInStandby:
        if (settled(plane, now)) {
          std::printf("plane reset with every link in standby at cycle %llu\n", (unsigned long long)now);
          resetWithRequests(plane);
          phase_ = Phase::AfterFirstReset;
        }
        break;
      case Phase::AfterFirstReset:
        if (coresIdle(plane) && plane.quiet()) beginSettle(plane, Phase::WakeForReset);
        break;
      case Phase::WakeForReset:
        if (settled(plane, now)) {
          startRead(plane, 0x5003);
          wakeStart_ = now;
          phase_ = Phase::ResetWhileWaking;
        }
        break;
      case Phase::ResetWhileWaking:
        if (plane.anyLinkWaking() || now > wakeStart_ + 400) {
          if (!plane.anyLinkWaking()) {
            plane.errors().report(now, "idle-after-burst: no link started to wake within 400 cycles of a read");
          }
          std::printf("plane reset while links wake at cycle %llu\n", (unsigned long long)now);
          resetWithRequests(plane);
          phase_ = Phase::AfterSecondReset;
        }
        break;
      case Phase::AfterSecondReset:
        if (coresIdle(plane) && plane.quiet()) phase_ = Phase::Done;
        break;
      case Phase::Done:
        break;
    }
  }

  bool done(Plane&) override { return phase_ == Phase::Done; }

 private:
  enum class Phase {
    Burst,
    Tail,
    Idle,
    PushesOut,
    WakeRead,
    AwakeRead,
    SecondBurst,
    ResetInStandby,
    AfterFirstReset,
    WakeForReset,
    ResetWhileWaking,
    AfterSecondReset,
    Done
  };
  static constexpr uint64_t kStandbyLimit = 1000;
  static constexpr uint64_t kWindow = 1000;
  static constexpr double kDutyLimit = 0.05;
  static constexpr uint64_t kSettleLimit = 4000;
  static constexpr uint64_t kTailLimit = 500;
  static constexpr uint64_t kPushSpan = 1000;
  static constexpr int kTailLines = 9;
  static constexpr uint32_t kAcrossDelay = 4000;
  static constexpr uint32_t kReadFirstDelay = 1600;
  static constexpr uint32_t kArmedIdleDelay = 3000;

  uint32_t tailDelay() const {
    if (tail_ == Tail::kArmedAcross) return kAcrossDelay;
    return tail_ == Tail::kReadFirst ? kReadFirstDelay : kArmedIdleDelay;
  }

  void beginIdle(Plane& plane, uint64_t now) {
    burstEnd_ = now;
    last_ = plane.lastActivity();
    plane.powerWindow(last_ + kStandbyLimit, last_ + kStandbyLimit + kWindow);
    phase_ = Phase::Idle;
  }

  static uint64_t sum(Plane& plane, uint32_t reg) {
    uint64_t total = 0;
    for (int h = 0; h < plane.sockets(); ++h) total += plane.apb(h, false, reg, 0).data;
    return total;
  }

  // Home h's tail lines are written by socket h^1 and read by socket h^2,
  // four rounds to train, then the writes that arm, 30 cycles apart.
  // Returns true once the tail is done.
  bool tailStep(Plane& plane) {
    auto each = [&](bool write) {
      for (int h = 0; h < plane.sockets(); ++h) {
        for (int n = 0; n < kTailLines; ++n) {
          uint64_t line = tailLines_[h * kTailLines + n];
          if (write) access(plane, h ^ 1, n % 4, OpKind::Write, line, 30 * (n / 4));
          else access(plane, h ^ 2, n % 4, OpKind::Read, line);
        }
      }
    };
    int last = tail_ == Tail::kReadFirst ? 10 : 9;
    if (tailRound_ == 8) {
      issuedBefore_ = sum(plane, kRegPushIssued);
      droppedBefore_ = sum(plane, kRegPushDropped);
      armedAt_ = plane.cycle();
    }
    if (tailRound_ >= last) return true;
    each(tailRound_ % 2 == 0);
    ++tailRound_;
    return false;
  }

  // The tail's pushes must still be armed at every home at the end of the
  // window, or every one must have been killed by its consumer's read
  void judgeTail(Plane& plane) {
    if (tail_ == Tail::kNone || pushesOut_) return;
    uint64_t issued = sum(plane, kRegPushIssued) - issuedBefore_;
    uint64_t dropped = sum(plane, kRegPushDropped) - droppedBefore_;
    int armedHomes = 0;
    for (int h = 0; h < plane.sockets(); ++h) armedHomes += !((plane.apb(h, false, kRegPmStatus, 0).data >> 9) & 1);
    uint64_t lines = tailLines_.size();
    std::printf("tail: %llu lines written to arm at cycle %llu; by the end of the idle window %llu pushes issued, "
                "%llu dropped, %d homes with a line armed\n",
                (unsigned long long)lines, (unsigned long long)armedAt_, (unsigned long long)issued,
                (unsigned long long)dropped, armedHomes);
    // A producer that writes a line back kills its push, so drops are allowed
    bool across = tail_ == Tail::kArmedAcross || tail_ == Tail::kArmedIdle;
    if (across && (issued || armedHomes != plane.sockets())) {
      plane.errors().report(plane.cycle(), "idle-after-push: %llu tail pushes issued and %d of %d homes armed at the "
                            "end of the idle window",
                            (unsigned long long)issued, armedHomes, plane.sockets());
    }
    if (tail_ == Tail::kReadFirst && (issued || dropped != lines)) {
      plane.errors().report(plane.cycle(), "idle-after-read: %llu of %llu armed lines killed by their consumer's read "
                            "and %llu pushes issued",
                            (unsigned long long)dropped, (unsigned long long)lines, (unsigned long long)issued);
    }
  }

  // Every armed line has left at its deadline or was dropped, at least one
  // push went out, and no home holds an armed line any longer
  void judgePushesOut(Plane& plane) {
    uint64_t issued = sum(plane, kRegPushIssued) - issuedBefore_;
    uint64_t dropped = sum(plane, kRegPushDropped) - droppedBefore_;
    int armedHomes = 0;
    for (int h = 0; h < plane.sockets(); ++h) armedHomes += !((plane.apb(h, false, kRegPmStatus, 0).data >> 9) & 1);
    uint64_t sent = 0;
    for (uint64_t at : pushSent_) sent += at > armedAt_;
    uint64_t lines = tailLines_.size();
    std::printf("idle-after-armed: %llu cycles after the arming writes, %llu pushes issued and %llu dropped of %llu "
                "armed lines, %llu PushData on the links, %d homes with a line armed\n",
                (unsigned long long)(plane.cycle() - armedAt_), (unsigned long long)issued,
                (unsigned long long)dropped, (unsigned long long)lines, (unsigned long long)sent, armedHomes);
    if (!issued || issued + dropped != lines || armedHomes) {
      plane.errors().report(plane.cycle(), "idle-after-armed: %llu of %llu armed lines issued and %llu dropped, %d homes "
                            "still armed, %llu cycles after the arming writes",
                            (unsigned long long)issued, (unsigned long long)lines, (unsigned long long)dropped,
                            armedHomes, (unsigned long long)(plane.cycle() - armedAt_));
    }
  }

  // Acks and credits of the burst may still cross the links once the
  // sockets are quiet, and they move the last transaction. Later traffic
  // must belong to a push armed in the burst: a PushData within kPushSpan
  // cycles of it, before (its PushAck) or after (its snoop or memory read).
  // Every link must sleep by the limit and stay asleep through the window.
  void watchIdle(Plane& plane, uint64_t now) {
    uint64_t latest = plane.lastActivity();
    if (latest != last_) {
      if (latest > burstEnd_ + kTailLimit) late_.push_back(latest);
      last_ = latest;
      plane.powerWindow(last_ + kStandbyLimit, last_ + kStandbyLimit + kWindow);
    }
    bool asleep = plane.allLinksAsleep();
    if (asleep && !asleepSince_) asleepSince_ = now;
    if (!asleep) asleepSince_ = 0;
    if (now >= last_ + kStandbyLimit && !asleep && !standbyMissed_) {
      standbyMissed_ = true;
      plane.errors().report(now, "idle-after-burst: not every link is in standby %llu cycles after the last transaction",
                            (unsigned long long)(now - last_));
    }
  }

  void judgeIdle(Plane& plane) {
    uint64_t pushes = 0;
    for (uint64_t sent : pushSent_) pushes += sent > burstEnd_;
    std::printf("after the burst: %llu PushData sent, %zu moves of the last transaction past the tail of %llu cycles\n",
                (unsigned long long)pushes, late_.size(), (unsigned long long)kTailLimit);
    for (uint64_t at : late_) {
      bool explained = false;
      for (uint64_t sent : pushSent_) explained |= sent + kPushSpan >= at && at + kPushSpan >= sent;
      if (!explained) {
        plane.errors().report(plane.cycle(), "idle-after-burst: traffic at cycle %llu, %llu cycles after the sockets "
                              "went quiet, with no PushData within %llu cycles",
                              (unsigned long long)at, (unsigned long long)(at - burstEnd_),
                              (unsigned long long)kPushSpan);
        break;
      }
    }
    if (asleepSince_) {
      std::printf("every link in standby %llu cycles after the last transaction (limit %llu)\n",
                  (unsigned long long)(asleepSince_ - last_), (unsigned long long)kStandbyLimit);
    } else {
      std::printf("not every link reached standby\n");
    }
    double highest = 0;
    for (int i = 0; i < plane.sockets(); ++i) {
      double duty = plane.instanceDuty(i);
      highest = std::max(highest, duty);
      if (duty >= kDutyLimit) {
        plane.errors().report(plane.cycle(), "idle-after-burst: socket %d clock-enable duty %.2f%% in the idle window, limit 5%%",
                              i, 100.0 * duty);
      }
    }
    std::printf("clock-enable duty in the idle window: highest instance %.2f%% (limit 5%%)\n", 100.0 * highest);
    // No tracker holds an entry once the plane is idle, so every bank is off
    for (int i = 0; i < plane.sockets(); ++i) {
      for (int u = kUnitBank0; u < kUnitBank0 + kTrackerBanks; ++u) {
        if (plane.windowDuty(i, u) > 0) {
          plane.errors().report(plane.cycle(), "idle-after-burst: socket %d %s enable high in %.2f%% of the idle window",
                                i, unitName(u), 100.0 * plane.windowDuty(i, u));
        }
      }
    }
    plane.enableWindowEnd();
  }

  // One read from socket 0 of a line at the farthest home
  void startRead(Plane& plane, uint64_t index) {
    int home = plane.sockets() - 1;
    hops_ = __builtin_popcount(static_cast<unsigned>(home));
    uint64_t line = lineAddress(home, index, plane.config().socket.half);
    seedLine(plane, line, rng_);
    before_ = plane.socket(0).stats().readLatency[hops_].size();
    access(plane, 0, 0, OpKind::Read, line);
  }

  bool readDone(Plane& plane) {
    if (!coresIdle(plane) || !plane.quiet()) return false;
    const std::vector<uint32_t>& seen = plane.socket(0).stats().readLatency[hops_];
    if (seen.size() <= before_) {
      plane.errors().report(plane.cycle(), "idle-after-burst: the read completed without a latency record");
      latency_ = 0;
    } else {
      latency_ = seen[before_];
    }
    return true;
  }

  void beginSettle(Plane& plane, Phase next) {
    settleStart_ = plane.cycle();
    phase_ = next;
  }

  bool settled(Plane& plane, uint64_t now) {
    if (plane.allLinksAsleep()) return true;
    if (now < settleStart_ + kSettleLimit) return false;
    plane.errors().report(now, "idle-after-burst: the links did not return to standby within %llu cycles",
                          (unsigned long long)kSettleLimit);
    return true;
  }

  void resetWithRequests(Plane& plane) {
    plane.reset(12);
    access(plane, 1, 0, OpKind::Read, lineAddress(0, 0x3101, plane.config().socket.half));
    access(plane, 0, 1, OpKind::Write, lineAddress(0, 0x3102, plane.config().socket.half));
  }

  Phase phase_ = Phase::Burst;
  uint64_t burstEnd_ = 0;
  uint64_t last_ = 0;
  uint64_t asleepSince_ = 0;
  std::vector<uint64_t> late_;
  std::vector<uint64_t> pushSent_;
  bool standbyMissed_ = false;
  bool windowRead_ = false;
  int hops_ = 0;
  size_t before_ = 0;
  uint64_t latency_ = 0;
  uint64_t settleStart_ = 0;
  uint64_t wakeStart_ = 0;
  Tail tail_;
  std::vector<uint64_t> tailLines_;
  int tailRound_ = 0;
  uint64_t armedAt_ = 0, issuedBefore_ = 0, droppedBefore_ = 0;
  bool pushesOut_ = false;
};

// Pushes never read (issued less PUSH_USED) against the smaller of the
// confidence rule's bound and the throttle's
void judgeWrongGuesses(Plane& plane, const PushFigures& counters, const char* name, uint64_t predicted,
                       uint64_t flitsPerPush, RunFigures& figures) {
  uint64_t throttle = throttleBound(plane, true);
  uint64_t bound = std::min(predicted, throttle);
  uint64_t neverRead = counters.issued - std::min(counters.issued, counters.used);
  double reads = static_cast<double>(counters.remoteReads);
  std::printf("%s: pushes never read %llu (issued %llu, used %llu, unread %llu, dropped %llu, arm lost %llu)\n", name,
              (unsigned long long)neverRead, (unsigned long long)counters.issued, (unsigned long long)counters.used,
              (unsigned long long)counters.unread, (unsigned long long)counters.dropped,
              (unsigned long long)counters.armLost);
  std::printf("%s: bound %llu, the smaller of %llu from the confidence rule and %llu from the throttle\n", name,
              (unsigned long long)bound, (unsigned long long)predicted, (unsigned long long)throttle);
  if (reads > 0) {
    std::printf("%s: per remote read %.4f never read, bound %.4f (%llu remote reads)\n", name, neverRead / reads,
                bound / reads, (unsigned long long)counters.remoteReads);
  }
  if (neverRead > bound) {
    plane.errors().report(plane.cycle(), "%s: %llu pushes were never read, over the bound of %llu", name,
                          (unsigned long long)neverRead, (unsigned long long)bound);
  }
  figures.wrongGuess = true;
  figures.neverReadBound = bound;
  figures.flitsPerWrongPush = flitsPerPush;
}


// Halo exchange. In every step each socket's cores write the halo lines
// they own for each neighbor, a barrier passes, and each neighbor's cores
// read them. A halo is a run of consecutive lines at the producer, and only
// the lines of this plane's half take part (about half of them). Two
// variants make the predictor guess wrong: the shifted halo hands every
// block to another neighbor every four steps, and the skipping halo reads
// its blocks only in even steps. In the quiet halo each producer computes
// for four PM_IDLE periods after its halo writes before it reaches the
// barrier, and rewrites every other line of its blocks half way through.
class Halo : public Scenario {
 public:
  enum class Pattern { kFixed, kShift, kSkip, kQuiet };
  static constexpr uint64_t kShiftPeriod = 4;

  // Quiet phase, counted in periods of PM_IDLE at its reset value
  static constexpr uint64_t kIdlePeriod = 128;
  static constexpr uint64_t kQuietCycles = 4 * kIdlePeriod;
  static constexpr int kRewriteDelay = 2 * kIdlePeriod;

  // The hit rate is judged from the step in which the predictor first
  // reaches the threshold, the fourth. The quiet halo waits three steps
  // more, while the consumer's delay climbs from PUSH_DELAY_MIN by one
  // PUSH_DELAY_STEP for every rewritten line whose push left before the
  // rewrite.
  static constexpr uint64_t kFixedWarmup = 3;
  static constexpr uint64_t kQuietWarmup = 6;
  static constexpr double kHitTarget = 0.70;

  Halo(const RunOptions& options, Pattern pattern) : options_(options), pattern_(pattern), rng_(options.seed, 8) {}
  void tune(PlaneConfig& config) override {
    config.socket.coreCapacity = 32;
    config.socket.remoteCapacity = 192;
  }
  void begin(Plane& plane) override {
    int half = plane.config().socket.half;
    for (int s = 0; s < plane.sockets(); ++s) {
      for (int k = 0; k < plane.dimension(); ++k) {
        uint64_t base = (static_cast<uint64_t>(s) << kHomeLsb) | (0x40000 + 0x1000 * k);
        for (int j = 0; j < options_.haloLines; ++j) {
          uint64_t line = base + j;
          if (parityOf(line) != half) continue;
          seedLine(plane, line, rng_);
          halo_[s][k].push_back(line);
          haloSet_.insert(line);
        }
      }
    }
    for (int s = 0; s < plane.sockets(); ++s) {
      plane.socket(s).onReadDone([this](const Socket::ReadDone& read) {
        if (read.op != kSreqRdShared || !haloSet_.count(read.line)) return;
        ++figures_.haloReads;
        figures_.haloHits += read.pushHit;
        latencySum_ += read.latency;
        if (step_ >= warmup()) {
          ++judgedReads_;
          judgedHits_ += read.pushHit;
        }
      });
    }
    for (int i = 0; i < plane.sockets(); ++i) {
      if (options_.pushDelay) {
        plane.apb(i, true, kRegPushDelayMin, options_.pushDelay);
        plane.apb(i, true, kRegPushDelayMax, options_.pushDelay);
      }
      if (options_.pmIdle) plane.apb(i, true, kRegPmIdle, options_.pmIdle);
    }
    figures_.steps = options_.steps;
    // The run ends once the pushes that it armed have left, since a learned
    // delay can reach past the last step
    bool traced = trace_.attach(plane, options_.pushTrace);
    if (options_.pushTrace) {
      if (!traced) {
        plane.errors().report(plane.cycle(), "halo: --push-trace needs the push engine's signals");
      } else {
        plane.onSample([this] { trace_.sample(); });
      }
    }
  }

  // Block k of producer p goes to the neighbor across dimension k, turned
  // by one dimension every period in the shifted halo
  int blockOf(int dimension, int neighborBit) const {
    if (pattern_ != Pattern::kShift) return neighborBit;
    int turn = static_cast<int>((step_ / kShiftPeriod) % dimension);
    return (neighborBit - turn + dimension) % dimension;
  }
  bool readStep() const { return pattern_ != Pattern::kSkip || step_ % 2 == 0; }

  void tick(Plane& plane) override {
    switch (phase_) {
      case kWrite:
        if (step_ >= options_.steps) return;
        for (int s = 0; s < plane.sockets(); ++s) {
          for (int k = 0; k < plane.dimension(); ++k) {
            const auto& lines = halo_[s][k];
            for (size_t j = 0; j < lines.size(); ++j) {
              access(plane, s, static_cast<int>(j % plane.socket(s).cores()), OpKind::Write, lines[j]);
            }
          }
        }
        writeStart_ = plane.cycle();
        phase_ = kWaitWrites;
        break;
      case kWaitWrites:
        if (!coresIdle(plane)) return;
        writeWindow_ = std::max(writeWindow_, plane.cycle() - writeStart_);
        if (options_.pushTrace) std::printf("push trace: step %llu write phase %llu cycles\n", (unsigned long long)step_,
                                            (unsigned long long)(plane.cycle() - writeStart_));
        if (pattern_ == Pattern::kQuiet) {
          rewrite(plane);
          quietEnd_ = plane.cycle() + kQuietCycles;
          consultsBefore_ = consults(plane);
          phase_ = kCompute;
          return;
        }
        readsAt_ = plane.cycle() + options_.barrier;
        phase_ = kBarrier;
        break;
      case kCompute:
        if (!coresIdle(plane) || plane.cycle() < quietEnd_) return;
        computeConsults_ = consults(plane) - consultsBefore_;
        readsAt_ = plane.cycle() + options_.barrier;
        phase_ = kBarrier;
        break;
      case kBarrier:
        if (plane.cycle() < readsAt_) return;
        if (readStep()) {
          for (int s = 0; s < plane.sockets(); ++s) {
            for (int k = 0; k < plane.dimension(); ++k) {
              const auto& lines = halo_[s ^ (1 << k)][blockOf(plane.dimension(), k)];
              for (size_t j = 0; j < lines.size(); ++j) {
                access(plane, s, static_cast<int>(j % plane.socket(s).cores()), OpKind::Read, lines[j]);
              }
            }
          }
        }
        phase_ = kWaitReads;
        break;
      case kWaitReads:
        if (!coresIdle(plane)) return;
        if (pattern_ == Pattern::kQuiet) {
          std::printf("halo-quiet: step %llu, %llu of %llu halo reads hit the push buffer, %llu consults in the "
                      "compute phase\n",
                      (unsigned long long)step_, (unsigned long long)(figures_.haloHits - stepHits_),
                      (unsigned long long)(figures_.haloReads - stepReads_), (unsigned long long)computeConsults_);
          stepHits_ = figures_.haloHits;
          stepReads_ = figures_.haloReads;
        }
        if (options_.pushTrace) trace_.print(step_, plane.sockets());
        ++step_;
        phase_ = kWrite;
        break;
    }
  }
  bool done(Plane& plane) override {
    return step_ >= options_.steps && coresIdle(plane) && trace_.settled();
  }
  void finish(Plane& plane) override {
    RunFigures f;
    figures(f);
    const PushFigures& counters = plane.figures();
    if (plane.pushEnabled() && counters.read && !counters.issued) {
      plane.errors().report(plane.cycle(), "halo: no push was issued in %llu steps", (unsigned long long)options_.steps);
    }
    std::printf("halo: %zu lines of this half, %d per neighbor of both halves; barrier %llu cycles\n",
                haloSet_.size(), options_.haloLines, (unsigned long long)options_.barrier);
    std::printf("halo: %llu neighbor reads of halo lines, %llu served by the push buffer at the sockets (%.1f%%; "
                "PUSH_USED %llu), mean latency %.1f cycles\n",
                (unsigned long long)f.haloReads, (unsigned long long)f.haloHits,
                f.haloReads ? 100.0 * f.haloHits / f.haloReads : 0.0, (unsigned long long)counters.used,
                f.haloLatency);
    if (counters.read) checkArmLost(plane, counters);
    bool wrongGuesses = pattern_ == Pattern::kShift || pattern_ == Pattern::kSkip;
    if (wrongGuesses && counters.read && plane.pushEnabled()) checkWrongGuesses(plane, counters);
    bool hitTarget = pattern_ == Pattern::kFixed || pattern_ == Pattern::kQuiet;
    if (hitTarget && counters.read && plane.pushEnabled()) checkHits(plane, counters);
  }
  void figures(RunFigures& out) const override {
    out = figures_;
    out.haloLatency = figures_.haloReads ? static_cast<double>(latencySum_) / figures_.haloReads : 0;
  }

 private:
  enum Phase { kWrite, kWaitWrites, kCompute, kBarrier, kWaitReads };
  static constexpr uint64_t kPushSlots = 32;
  static constexpr uint64_t kPushBufferLines = 64;

  uint64_t warmup() const { return pattern_ == Pattern::kQuiet ? kQuietWarmup : kFixedWarmup; }
  const char* name() const { return pattern_ == Pattern::kQuiet ? "halo-quiet" : "halo"; }

  uint64_t linesAt(int home, int dimension) const {
    uint64_t lines = 0;
    for (int k = 0; k < dimension; ++k) lines += halo_[home][k].size();
    return lines;
  }

  // A re-arm reuses its line's slot, so a home with at most 32 distinct
  // lines never fills the engine. With more, a fixed delay longer than every
  // write phase and nothing armed before, the first step that arms takes 32
  // lines and loses the rest.
  void checkArmLost(Plane& plane, const PushFigures& counters) {
    bool timed = options_.pushDelay && writeWindow_ < options_.pushDelay;
    uint64_t expected = 0;
    for (int h = 0; h < plane.sockets(); ++h) {
      uint64_t lines = linesAt(h, plane.dimension());
      uint64_t lost = counters.homeArmLost[h];
      if (!plane.pushEnabled() || lines <= kPushSlots) {
        if (lost) {
          plane.errors().report(plane.cycle(), "halo: socket %d lost %llu arm requests with %llu distinct lines to arm%s",
                                h, (unsigned long long)lost, (unsigned long long)lines,
                                plane.pushEnabled() ? ", at most 32" : " and push off");
        }
        continue;
      }
      if (!timed) continue;
      expected += lines - kPushSlots;
      if (lost < lines - kPushSlots) {
        plane.errors().report(plane.cycle(),
                              "halo: socket %d lost %llu arm requests, but its first armed step must lose %llu of its %llu "
                              "lines",
                              h, (unsigned long long)lost, (unsigned long long)(lines - kPushSlots),
                              (unsigned long long)lines);
      }
    }
    if (options_.pushDelay) {
      std::printf("halo: push delay fixed at %u cycles, longest write phase %llu cycles%s\n", options_.pushDelay,
                  (unsigned long long)writeWindow_, timed ? "" : ", too long for the lost-arm bound");
      if (!timed && plane.pushEnabled()) {
        plane.errors().report(plane.cycle(), "halo: a write phase of %llu cycles is not shorter than the push delay %u, "
                              "so the lost-arm bound cannot be checked",
                              (unsigned long long)writeWindow_, options_.pushDelay);
      }
    }
    std::printf("halo: PUSH_ARM_LOST %llu, at least %llu expected\n", (unsigned long long)counters.armLost,
                (unsigned long long)expected);
  }

  static uint64_t consults(Plane& plane) {
    uint64_t total = 0;
    for (int s = 0; s < plane.sockets(); ++s) total += plane.socket(s).stats().consultsIssued;
    return total;
  }

  // Every other line of each block, written again by the core that wrote it.
  // The producer still owns them unless their push has left, so in steady
  // state the rewrite makes no bridge traffic.
  void rewrite(Plane& plane) {
    for (int s = 0; s < plane.sockets(); ++s) {
      std::vector<bool> delayed(plane.socket(s).cores(), false);
      for (int k = 0; k < plane.dimension(); ++k) {
        const auto& lines = halo_[s][k];
        for (size_t j = 1; j < lines.size(); j += 2) {
          int core = static_cast<int>(j % plane.socket(s).cores());
          access(plane, s, core, OpKind::Write, lines[j], delayed[core] ? 0 : kRewriteDelay);
          delayed[core] = true;
        }
      }
    }
  }

  // The hit target on the reads after the warm-up, counted where the
  // sockets saw them served by the push buffer. PUSH_USED also counts pushes
  // that met a read already on its way to the home, so it is only printed.
  // The error gives PUSH_DROPPED and PUSH_ISSUED, so that a miss caused by
  // armed pushes dropped at instance idle reads as such. A home with more
  // lines than push slots loses arms (the overflowing halo), and that run
  // has no hit target.
  void checkHits(Plane& plane, const PushFigures& counters) {
    const char* who = name();
    for (int h = 0; h < plane.sockets(); ++h) {
      if (linesAt(h, plane.dimension()) > kPushSlots) {
        std::printf("%s: no hit target, socket %d homes %llu halo lines for %llu push slots\n", who, h,
                    (unsigned long long)linesAt(h, plane.dimension()), (unsigned long long)kPushSlots);
        return;
      }
    }
    if (options_.steps <= warmup()) {
      plane.errors().report(plane.cycle(), "%s: %llu steps leave nothing after the warm-up of %llu steps", who,
                            (unsigned long long)options_.steps, (unsigned long long)warmup());
      return;
    }
    double rate = judgedReads_ ? static_cast<double>(judgedHits_) / judgedReads_ : 0;
    std::printf("%s: %llu of %llu halo reads from step %llu on hit the push buffer at the sockets (%.1f%%, target "
                "70%%); PUSH_ISSUED %llu, PUSH_USED %llu, PUSH_DROPPED %llu; longest write phase %llu cycles\n",
                who, (unsigned long long)judgedHits_, (unsigned long long)judgedReads_, (unsigned long long)warmup(),
                100 * rate, (unsigned long long)counters.issued, (unsigned long long)counters.used,
                (unsigned long long)counters.dropped, (unsigned long long)writeWindow_);
    if (!judgedReads_ || rate < kHitTarget) {
      plane.errors().report(plane.cycle(), "%s: %llu of %llu halo reads from step %llu on hit the push buffer "
                            "(%.1f%%), below the 70%% target, with %llu armed pushes dropped and %llu issued", who,
                            (unsigned long long)judgedHits_, (unsigned long long)judgedReads_,
                            (unsigned long long)warmup(), 100 * rate, (unsigned long long)counters.dropped,
                            (unsigned long long)counters.issued);
    }
  }

  // The confidence rule's bound on pushes never read, and the throttle's
  void checkWrongGuesses(Plane& plane, const PushFigures& counters) {
    int dimension = plane.dimension();
    uint64_t lines = haloSet_.size();
    uint64_t predicted = 0;
    if (pattern_ == Pattern::kShift) {
      uint64_t periods = (options_.steps + kShiftPeriod - 1) / kShiftPeriod;
      predicted = lines * (periods ? periods - 1 : 0);

      // No unread line may be replaced: a consumer holds at most the lines
      // of two steps
      for (int s = 0; s < plane.sockets(); ++s) {
        for (uint64_t turn = 0; turn < static_cast<uint64_t>(dimension); ++turn) {
          uint64_t held = 0;
          for (int k = 0; k < dimension; ++k) held += halo_[s ^ (1 << k)][(k - turn + dimension) % dimension].size();
          if (2 * held > kPushBufferLines) {
            plane.errors().report(plane.cycle(), "halo-shift: socket %d reads %llu lines a step, more than half its push "
                                  "buffer, so the bound does not apply",
                                  s, (unsigned long long)held);
          }
        }
      }
    } else {
      predicted = lines * (options_.steps / 2);
    }
    judgeWrongGuesses(plane, counters, pattern_ == Pattern::kShift ? "halo-shift" : "halo-skip", predicted, 5,
                      figures_);
  }

  RunOptions options_;
  Pattern pattern_;
  Rng rng_;
  std::vector<uint64_t> halo_[kMaxSockets][kLinks];
  std::set<uint64_t> haloSet_;
  uint64_t step_ = 0, readsAt_ = 0, latencySum_ = 0;
  uint64_t writeStart_ = 0, writeWindow_ = 0, quietEnd_ = 0;
  uint64_t judgedReads_ = 0, judgedHits_ = 0;
  uint64_t stepReads_ = 0, stepHits_ = 0, consultsBefore_ = 0, computeConsults_ = 0;
  Phase phase_ = kWrite;
  RunFigures figures_;
  PushTrace trace_;
};

// Migratory sharing after training. Each home's lines go through cycles
// of eight steps: in the first four the home writes them and its neighbor
// across dimension 0 reads them, which trains the predictor, and in the
// last four they are written, without reads, by four other sockets one
// after another, each at most two hops from the home.
class Migratory : public Scenario {
 public:
  static constexpr int kLines = 8;
  static constexpr uint64_t kCycle = 8, kTrainSteps = 4;
  static constexpr uint64_t kWrongFlits = 3 * 2 + 5;

  explicit Migratory(const RunOptions& options) : options_(options), rng_(options.seed, 10) {}
  void tune(PlaneConfig& config) override {
    config.socket.coreCapacity = 32;
    config.socket.remoteCapacity = 192;
  }
  void begin(Plane& plane) override {
    int half = plane.config().socket.half;
    for (int h = 0; h < plane.sockets(); ++h) {
      for (int j = 0; j < kLines; ++j) {
        uint64_t line = lineAddress(h, 0x50000 + j, half);
        seedLine(plane, line, rng_);
        lines_[h].push_back(line);
      }
    }
    figures_.steps = options_.steps;
    pushes_.attach(plane, false);
  }

  // The writer of a home's lines in a step, and whether the neighbor reads
  int writer(int home, int sockets) const {
    uint64_t place = step_ % kCycle;
    if (place < kTrainSteps) return home;
    return home ^ static_cast<int>(1 + (place - kTrainSteps + 1) % (sockets - 1));
  }
  bool training() const { return step_ % kCycle < kTrainSteps; }

  void tick(Plane& plane) override {
    switch (phase_) {
      case kWrite:
        if (step_ >= options_.steps) return;
        for (int h = 0; h < plane.sockets(); ++h) {
          int w = writer(h, plane.sockets());
          for (size_t j = 0; j < lines_[h].size(); ++j) {
            access(plane, w, static_cast<int>(j % plane.socket(w).cores()), OpKind::Write, lines_[h][j]);
          }
        }
        phase_ = kWaitWrites;
        break;
      case kWaitWrites:
        if (!coresIdle(plane)) return;
        readsAt_ = plane.cycle() + options_.barrier;
        phase_ = kBarrier;
        break;
      case kBarrier:
        if (plane.cycle() < readsAt_) return;
        if (training()) {
          for (int h = 0; h < plane.sockets(); ++h) {
            int reader = h ^ 1;
            for (size_t j = 0; j < lines_[h].size(); ++j) {
              access(plane, reader, static_cast<int>(j % plane.socket(reader).cores()), OpKind::Read, lines_[h][j]);
            }
          }
        }
        phase_ = kWaitReads;
        break;
      case kWaitReads:
        if (!coresIdle(plane)) return;
        ++step_;
        phase_ = kWrite;
        break;
    }
  }
  bool done(Plane& plane) override {
    return step_ >= options_.steps && coresIdle(plane) && pushes_.settled();
  }

  // At most two pushes per line and migration, all to the trained reader
  void finish(Plane& plane) override {
    const PushFigures& counters = plane.figures();
    uint64_t migrations = options_.steps / kCycle + (options_.steps % kCycle > kTrainSteps ? 1 : 0);
    uint64_t lines = static_cast<uint64_t>(kLines) * plane.sockets();
    std::printf("migratory: %llu lines, %llu steps, %llu migrations; barrier %llu cycles\n", (unsigned long long)lines,
                (unsigned long long)options_.steps, (unsigned long long)migrations,
                (unsigned long long)options_.barrier);
    if (!counters.read) return;
    for (int h = 0; h < plane.sockets(); ++h) {
      if (counters.homeArmLost[h]) {
        plane.errors().report(plane.cycle(), "migratory: socket %d lost %llu arm requests with only %d lines to arm", h,
                              (unsigned long long)counters.homeArmLost[h], kLines);
      }
    }
    if (!plane.pushEnabled()) return;
    if (!counters.issued) plane.errors().report(plane.cycle(), "migratory: no push was issued, so nothing was trained");
    judgeWrongGuesses(plane, counters, "migratory", 2 * lines * migrations, kWrongFlits, figures_);
  }
  void figures(RunFigures& out) const override { out = figures_; }

 private:
  enum Phase { kWrite, kWaitWrites, kBarrier, kWaitReads };
  RunOptions options_;
  Rng rng_;
  std::vector<uint64_t> lines_[kMaxSockets];
  uint64_t step_ = 0, readsAt_ = 0;
  Phase phase_ = kWrite;
  RunFigures figures_;
  PushTrace pushes_;
};

// One-hop reads between every neighbor pair, many in flight, no sharing
class AllToAll : public Scenario {
 public:
  explicit AllToAll(const RunOptions& options) : options_(options) {}
  void tune(PlaneConfig& config) override {
    config.socket.cores = 8;
    config.socket.coreOutstanding = 24;
    config.socket.reqTags = 224;
    config.socket.remoteCapacity = 64;
  }
  void begin(Plane& plane) override {
    for (int s = 0; s < plane.sockets(); ++s) {
      for (uint64_t n = 0; n < options_.steps; ++n) {
        int neighbor = s ^ (1 << (n % plane.dimension()));
        uint64_t line = lineAddress(neighbor, (static_cast<uint64_t>(s) << 20) + n, 0);
        access(plane, s, static_cast<int>(n % plane.socket(s).cores()), OpKind::Read, line);
      }
    }
  }
  void tick(Plane&) override {}
  bool done(Plane& plane) override { return coresIdle(plane); }

 protected:
  RunOptions options_;
};

// The refused requests of plane2 in the socket port's log: the first
// refusal of each socket with the others as overflow. Firmware then clears
// both logs, so that any later error raises the interrupt again.
void checkRefusals(Plane& p) {
  const int first[2] = {12, 2};
  for (int i = 0; i < 2; ++i) {
    uint32_t info = p.apb(i, false, kRegErrInfo, 0).data;
    uint32_t irqStatus = p.apb(i, false, kRegIrqStatus, 0).data;
    int code = (info >> 8) & 0xf, unit = (info >> 4) & 7;
    if (!(info & 1) || !(info & 2) || code != first[i] || unit != 0 || irqStatus != 1 || !p.top(i).irq) {
      p.errors().report(p.cycle(), "plane2: socket %d should log code %d at the socket port with overflow and raise "
                        "irq; ERR_INFO 0x%03x, IRQ_STATUS 0x%02x, irq %d",
                        i, first[i], info, irqStatus, p.top(i).irq);
    }
    p.apb(i, true, kRegErrInfo, 3);
    p.apb(i, true, kRegIrqStatus, 0x3f);
  }
  p.run(4);
  for (int i = 0; i < 2; ++i) {
    if ((p.apb(i, false, kRegErrInfo, 0).data & 1) || p.top(i).irq) {
      p.errors().report(p.cycle(), "plane2: socket %d still shows its error log or irq after the clear", i);
    }
  }
  p.clearExpectedErrors();
}

// Two sockets end to end: refused requests, then each grant and consult
// kind once in order, then random sharing. Every kind must be seen.
class PlaneTwo : public Script {
 public:
  explicit PlaneTwo(const RunOptions& options) : options_(options), rng_(options.seed, 9) {}
  void begin(Plane& plane) override {
    uint64_t x = lineAddress(0, 0x2001, 0), y = lineAddress(1, 0x2002, 0);
    seedLine(plane, x, rng_);
    seedLine(plane, y, rng_);
    add([](Plane& p) { p.socket(1).issueRaw(kSreqRdShared, lineAddress(5, 0x10, 0)); });
    add([](Plane& p) { p.socket(1).issueRaw(kSreqRdShared, lineAddress(0, 0x11, 1)); });
    add([](Plane& p) { p.socket(1).issueRaw(kSreqRdOwn, lineAddress(1, 0x12, 0)); });
    add([](Plane& p) { p.socket(0).issueRawConsult(kConsultShared, lineAddress(1, 0x13, 0)); });
    add([](Plane& p) { p.socket(0).issueRawConsult(kConsultOwn, lineAddress(0, 0x14, 1)); });
    for (int code : {2, 1, 11}) plane.expectError(1, 0, code);
    for (int code : {12, 3}) plane.expectError(0, 0, code);
    pause(8);
    add([](Plane& p) { checkRefusals(p); });
    add([=](Plane& p) { access(p, 1, 0, OpKind::Read, x); });    // RdShared
    add([=](Plane& p) { access(p, 1, 0, OpKind::Write, x); });   // Upgrade
    add([=](Plane& p) { access(p, 0, 0, OpKind::Read, x); });    // ConsultShared, dirty
    add([=](Plane& p) { access(p, 0, 1, OpKind::Write, x); });   // ConsultOwn
    add([=](Plane& p) { access(p, 1, 2, OpKind::Write, x); });   // RdOwn
    add([=](Plane& p) { access(p, 1, 2, OpKind::Flush, x); });   // WriteBack
    add([=](Plane& p) { access(p, 0, 3, OpKind::Read, x); });    // ConsultShared, clean
    add([=](Plane& p) { access(p, 0, 0, OpKind::Write, y); });   // RdOwn of the other home
    add([=](Plane& p) { access(p, 1, 0, OpKind::Read, y); });    // ConsultShared, dirty
    add([this](Plane& p) { enqueueRandomShare(p, rng_, options_.steps, 4); });
  }
  void finish(Plane& plane) override {
    const int wanted[] = {kGrantS, kGrantM, kUpgradeDone, kWbDone, kReqError, kConsultDone, kConsultData, kConsultError};
    for (int op : wanted) {
      if (plane.ref().completions(op) == 0) {
        plane.errors().report(plane.cycle(), "plane2: no %s completion was seen", mrspName(op));
      }
    }
    if (!kSeesInside) {
      std::printf("plane2: HT bank rule under light load not checked on a netlist\n");
      return;
    }
    int light = plane.checkLightHtBanks("plane2");
    std::printf("plane2: HT bank rule under light load checked on %d of %d instances\n", light, plane.sockets());
    if (!light) plane.errors().report(plane.cycle(), "plane2: the HT bank rule under light load was never checked");
  }

 private:
  RunOptions options_;
  Rng rng_;
};

// Whole-plane reset in mid-traffic, with a request and a consult waiting
// on s_req and s_snp in the first cycle after reset
class ResetScenario : public RandomShare {
 public:
  using RandomShare::RandomShare;
  void begin(Plane& plane) override {
    RandomShare::begin(plane);
    resetAt_ = plane.cycle() + 1500 + rng_.below(1500);
  }
  void tick(Plane& plane) override {
    if (done_ || plane.cycle() < resetAt_) return;
    done_ = true;
    std::printf("plane reset at cycle %llu\n", (unsigned long long)plane.cycle());
    plane.reset(12);
    access(plane, 1, 0, OpKind::Read, lineAddress(0, 0x3001, 0));
    access(plane, 0, 1, OpKind::Write, lineAddress(0, 0x3002, 0));
  }
  bool done(Plane& plane) override { return done_ && coresIdle(plane); }

 private:
  uint64_t resetAt_ = 0;
  bool done_ = false;
};

// Uncontended latency at the pins: s_req to first flit, and a pass-through
// hop from phy_rx to phy_tx at an intermediate socket
class Latency : public Script {
 public:
  void tune(PlaneConfig& config) override { config.socket.readyLow = 0; }
  void begin(Plane& plane) override {
    // The targets are for awake links, so standby is turned off here
    for (int i = 0; i < plane.sockets(); ++i) plane.apb(i, true, kRegStbyIdle, 0);
    plane.onFlit([this, &plane](int socket, int link, bool transmit, const Flit& flit) {
      if (flit.kind() != kKindPayload || flit.pos() != 0) return;
      uint64_t key = (static_cast<uint64_t>(flit.src()) << 60) | (static_cast<uint64_t>(flit.msgClass()) << 56) |
                     (static_cast<uint64_t>(flit.op()) << 52) | (static_cast<uint64_t>(flit.tag()) << 40) | flit.addr();
      if (!transmit) {
        arrived_[key * 8 + socket] = plane.cycle();
        return;
      }
      if (flit.src() == socket && flit.addr() == line_ && flit.msgClass() == kClassReq && !firstFlit_) {
        firstFlit_ = plane.cycle();
      }
      auto it = arrived_.find(key * 8 + socket);
      if (it != arrived_.end()) {
        uint64_t hop = plane.cycle() - it->second;
        hops_.push_back(hop);
        if (hop > 4) {
          plane.errors().report(plane.cycle(), "pass-through at socket %d onto link %d took %llu cycles, limit 4",
                                socket, link, (unsigned long long)hop);
        }
        arrived_.erase(it);
      }
    });
    pause(1200);  // link init and directory clear
    for (int n = 0; n < 6; ++n) {
      // The plane is quiet once the socket has its data, but the bridge still
      // owes the home a CompAck on the same injection lane. We wait for it to
      // leave so that the measured request is uncontended.
      pause(kSettle);
      add([this, n](Plane& p) {
        line_ = lineAddress(3, 0x5000 + n, 0);
        firstFlit_ = 0;
        accepted_ = 0;
        p.socket(0).issueRaw(n % 2 ? kSreqRdOwn : kSreqRdShared, line_);
        watching_ = true;
      });
      add([this](Plane& p) { check(p); });
    }
  }
  void react(Plane& plane) override {
    if (watching_ && !accepted_ && plane.socket(0).requestAcceptedAt()) accepted_ = plane.socket(0).requestAcceptedAt();
  }
  void check(Plane& plane) {
    watching_ = false;
    if (!accepted_ || !firstFlit_) {
      plane.errors().report(plane.cycle(), "latency: request or its first flit was not seen");
      return;
    }
    uint64_t cycles = firstFlit_ - accepted_;
    requestLatency_.push_back(cycles);
    if (cycles > 6) {
      plane.errors().report(plane.cycle(), "s_req accepted at %llu reached phy_tx at %llu: %llu cycles, limit 6",
                            (unsigned long long)accepted_, (unsigned long long)firstFlit_,
                            (unsigned long long)cycles);
    }
  }
  void finish(Plane& plane) override {
    if (hops_.empty()) plane.errors().report(plane.cycle(), "latency: no pass-through hop was measured");
    uint64_t worstHop = 0, worstRequest = 0;
    for (uint64_t h : hops_) worstHop = std::max(worstHop, h);
    for (uint64_t r : requestLatency_) worstRequest = std::max(worstRequest, r);
    std::printf("latency: %zu pass-through hops, worst %llu cycles; %zu requests, worst %llu cycles to the first flit\n",
                hops_.size(), (unsigned long long)worstHop, requestLatency_.size(),
                (unsigned long long)worstRequest);
    // One request at a time: only bank 0 of each tracker may be clocked.
    // A netlist build still reads every counter at the port.
    if (!kSeesInside) {
      for (int i = 0; i < plane.sockets(); ++i) plane.checkUnitCounters(i);
      std::printf("latency: tracker bank enables not checked on a netlist\n");
      return;
    }
    uint64_t lowest[2] = {};
    for (int i = 0; i < plane.sockets(); ++i) {
      for (int t = 0; t < 2; ++t) {
        int bank0 = kUnitBank0 + 4 * t;
        lowest[t] += plane.enabledCycles(i, bank0);
        for (int u = bank0 + 1; u < bank0 + 4; ++u) {
          if (plane.enabledCycles(i, u)) {
            plane.errors().report(plane.cycle(), "latency: socket %d %s clocked %llu cycles under light load", i,
                                  unitName(u), (unsigned long long)plane.enabledCycles(i, u));
          }
        }
      }
      plane.checkUnitCounters(i);
    }
    if (!lowest[0] || !lowest[1]) plane.errors().report(plane.cycle(), "latency: a tracker's bank 0 was never clocked");
    std::printf("latency: tracker bank 0 clocked %llu (HT) and %llu (RT) cycles over the plane, upper banks never\n",
                (unsigned long long)lowest[0], (unsigned long long)lowest[1]);
  }

 private:
  static constexpr uint64_t kSettle = 32;
  uint64_t line_ = 0, firstFlit_ = 0, accepted_ = 0;
  bool watching_ = false;
  std::map<uint64_t, uint64_t> arrived_;
  std::vector<uint64_t> hops_, requestLatency_;
};

// DR1: the consult result is held on m_rsp while a remote RdOwn arrives
class DesignReview1 : public Script {
 public:
  void begin(Plane& plane) override {
    for (int n = 0; n < 6; ++n) {
      uint64_t x = lineAddress(0, 0x6000 + n, 0);
      add([=](Plane& p) { access(p, 1, 0, OpKind::Read, x); });
      add([=](Plane& p) {
        line_ = x;
        hold_ = 100 + 60 * n;
        p.socket(0).holdReady(kChMrsp, UINT64_MAX);
        armed_ = true;
        access(p, 0, 0, OpKind::Write, x);
      });
    }
    (void)plane;
  }
  void react(Plane& plane) override {
    const Presented& rsp = plane.socket(0).presented(kChMrsp);
    if (armed_ && rsp.valid && rsp.line == line_ && rsp.op >= kConsultDone) {
      armed_ = false;
      ++reached_;
      access(plane, 1, 1, OpKind::Write, line_);
      plane.socket(0).holdReady(kChMrsp, plane.cycle() + hold_);
    }
  }
  void finish(Plane& plane) override {
    if (reached_ == 0) plane.errors().report(plane.cycle(), "DR1: no consult result was ever held");
  }

 private:
  uint64_t line_ = 0, hold_ = 0;
  bool armed_ = false;
  int reached_ = 0;
};

// Push cases: a writer and a reader are trained on their lines first, so
// that the directory's confidence for the pair reaches the threshold
class PushScript : public Script {
 public:
  void begin(Plane& plane) override {
    plane.onFlit([this, &plane](int socket, int, bool transmit, const Flit& flit) {
      if (flit.kind() != kKindPayload || flit.pos() != 0 || transmit || flit.dest() != socket) return;
      if (flit.msgClass() == kClassDat && flit.op() == kOpPushData) {
        pushed_[flit.addr()]++;
        lastPush_[flit.addr()] = plane.cycle();
        pushedTo_[flit.addr()] = socket;
      }
    });
  }

 protected:
  // Four rounds take the confidence of a new entry past the reset threshold of 2
  void train(std::vector<uint64_t> lines, int writer = 0, int reader = 1, bool arm = true, uint64_t wait = 2000) {
    for (int n = 0; n < 4; ++n) {
      add([=](Plane& p) {
        for (size_t j = 0; j < lines.size(); ++j) access(p, writer, static_cast<int>(j % 4), OpKind::Write, lines[j]);
      });
      add([=](Plane& p) {
        for (size_t j = 0; j < lines.size(); ++j) access(p, reader, static_cast<int>(j % 4), OpKind::Read, lines[j]);
      });
    }
    if (!arm) return;
    add([=](Plane& p) {
      for (uint64_t line : lines) pushed_.erase(line);
      for (size_t j = 0; j < lines.size(); ++j) access(p, writer, static_cast<int>(j % 4), OpKind::Write, lines[j]);
    });
    pause(wait);
  }
  void train(uint64_t line, int writer = 0, int reader = 1) { train(std::vector<uint64_t>{line}, writer, reader); }

  bool needPush(Plane& plane, uint64_t line, const char* name) {
    if (pushed_[line] == 0) {
      plane.errors().report(plane.cycle(), "%s: no push of line 0x%09llx reached its reader, so the case was not reached",
                            name, (unsigned long long)line);
      next_ = steps_.size();
      return false;
    }
    return true;
  }

  // A long armed window, so that a case can act on an armed line
  static void holdArmed(Plane& plane, uint32_t cycles) {
    for (int i = 0; i < plane.sockets(); ++i) {
      plane.apb(i, true, kRegPushDelayMin, cycles);
      plane.apb(i, true, kRegPushDelayMax, cycles);
    }
  }
  uint64_t dropped(Plane& plane, int instance) {
    ApbResult r = plane.apb(instance, false, kRegPushDropped, 0);
    return r.data;
  }

  std::map<uint64_t, int> pushed_;
  std::map<uint64_t, uint64_t> lastPush_;
  std::map<uint64_t, int> pushedTo_;
};

// DR2: a push-buffer hit stalled on m_dat while the home's write snoops the line
class DesignReview2 : public PushScript {
 public:
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    for (int n = 0; n < 3; ++n) {
      uint64_t x = lineAddress(0, 0x6100 + n, 0);
      train(x);
      add([=](Plane& p) {
        if (!needPush(p, x, "DR2")) return;
        line_ = x;
        hits_ = p.ref().pushCounts().hits;
        p.socket(1).holdReady(kChMdat0, UINT64_MAX);
        p.socket(1).holdReady(kChMdat1, UINT64_MAX);
        p.socket(1).holdReady(kChMrsp, UINT64_MAX);
        armed_ = true;
        access(p, 1, 0, OpKind::Read, x);
      });
      add([=](Plane& p) {
        if (p.ref().pushCounts().hits == hits_) {
          p.errors().report(p.cycle(), "DR2: the read of line 0x%09llx was not served by the push buffer",
                            (unsigned long long)x);
        } else {
          ++reached_;
        }
        access(p, 1, 1, OpKind::Read, x);
      });
    }
  }
  void react(Plane& plane) override {
    if (!armed_) return;
    Socket& consumer = plane.socket(1);
    bool offered = (consumer.presented(kChMrsp).valid && consumer.presented(kChMrsp).line == line_) ||
                   (consumer.presented(kChMdat0).valid && consumer.presented(kChMdat0).line == line_) ||
                   (consumer.presented(kChMdat1).valid && consumer.presented(kChMdat1).line == line_);
    if (!offered) return;
    armed_ = false;
    access(plane, 0, 1, OpKind::Write, line_);
    uint64_t until = plane.cycle() + 300;
    consumer.holdReady(kChMdat0, until);
    consumer.holdReady(kChMdat1, until);
    consumer.holdReady(kChMrsp, until + 100);
  }
  void finish(Plane& plane) override {
    std::printf("DR2: %d of 3 push-buffer hits stalled against a SnpInv\n", reached_);
    if (!reached_) plane.errors().report(plane.cycle(), "DR2: no push-buffer hit was stalled, case not reached");
  }

 private:
  uint64_t line_ = 0, hits_ = 0;
  bool armed_ = false;
  int reached_ = 0;
};

// DR3: RdOwn after a push, an Upgrade that hits the push buffer, and an
// Upgrade whose copy was lost before a push re-added the reader's bit
class DesignReview3 : public PushScript {
 public:
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    uint64_t a = lineAddress(0, 0x6200, 0);
    train(a);
    add([=](Plane& p) {
      if (!needPush(p, a, "DR3 RdOwn")) return;
      grants_ = p.ref().completions(kGrantM);
      access(p, 1, 0, OpKind::Write, a);
    });
    add([=](Plane& p) {
      if (p.ref().completions(kGrantM) == grants_) {
        p.errors().report(p.cycle(), "DR3: the RdOwn after a push did not complete with GRANT_M");
      }
    });

    uint64_t c = lineAddress(0, 0x6201, 0);
    train(c);
    add([=](Plane& p) {
      if (!needPush(p, c, "DR3 Upgrade")) return;
      hits_ = p.ref().pushCounts().hits;
      access(p, 1, 0, OpKind::Read, c);
    });
    add([this, c](Plane& p) {
      if (p.ref().pushCounts().hits == hits_) {
        p.errors().report(p.cycle(), "DR3: the read of line 0x%09llx was not served by the push buffer",
                          (unsigned long long)c);
      }
      upgradesWithData_ = p.socket(1).stats().upgradeWithData;
      access(p, 1, 0, OpKind::Write, c);
    });
    add([this](Plane& p) {
      if (p.socket(1).stats().upgradeWithData == upgradesWithData_) {
        p.errors().report(p.cycle(), "DR3: an Upgrade that hit the push buffer completed without data");
      }
    });

    // The reader holds S, the writer's ConsultOwn invalidates it while the
    // reader's Upgrade is on the way, and the push re-adds the reader
    std::vector<uint64_t> lines;
    for (int n = 0; n < 8; ++n) lines.push_back(lineAddress(0, 0x6210 + n, 0));
    train(lines, 0, 1, false);
    for (int offset = 0; offset < 8; ++offset) {
      uint64_t b = lines[offset];
      add([=](Plane& p) { access(p, 1, 0, OpKind::Read, b); });
      add([=](Plane& p) {
        access(p, 1, 0, OpKind::Write, b, offset * 8);
        access(p, 0, 0, OpKind::Write, b);
      });
    }
  }
  void finish(Plane& plane) override {
    std::printf("DR3: %llu Upgrades of socket 1 completed with GRANT_M\n",
                (unsigned long long)plane.socket(1).stats().upgradeWithData);
  }

 private:
  uint64_t upgradesWithData_ = 0, hits_ = 0, grants_ = 0;
};

// A push that meets the consumer's own read of the line: the read is sent
// when the push takes its copy from the home socket (m_req RD_SHARED), so
// that PushData reaches the consumer while the read waits at the home
class PushReadRace : public PushScript {
 public:
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    for (int n = 0; n < 4; ++n) {
      uint64_t x = lineAddress(0, 0x6800 + n, 0);
      train(std::vector<uint64_t>{x}, 0, 1, false);
      add([=](Plane& p) {
        line_ = x;
        delay_ = 8 * n;
        watching_ = true;
        access(p, 0, 0, OpKind::Write, x);
      });
      pause(2000);
      add([=](Plane& p) {
        watching_ = false;
        access(p, 2, 0, OpKind::Read, x);
      });
    }
  }
  void react(Plane& plane) override {
    const Presented& req = plane.socket(0).presented(kChMreq);
    if (!watching_ || !req.valid || req.line != line_ || req.op != kMreqRdShared) return;
    watching_ = false;
    access(plane, 1, 1, OpKind::Read, line_, delay_);
  }
  void finish(Plane& plane) override {
    uint64_t raced = plane.ref().pushCounts().racedReads;
    std::printf("push-read race: %llu reads met their push\n", (unsigned long long)raced);
    if (!raced) plane.errors().report(plane.cycle(), "push-read race: no read met its push, case not reached");
  }

 private:
  uint64_t line_ = 0;
  int delay_ = 0;
  bool watching_ = false;
};

// The producer is a remote socket. When the push's SnpShared has downgraded
// it, it writes again, so its Upgrade follows its snoop answer on the link.
class ProducerReown : public PushScript {
 public:
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    for (int n = 0; n < 4; ++n) {
      uint64_t x = lineAddress(0, 0x6900 + n, 0);
      train(std::vector<uint64_t>{x}, 2, 1, false);
      add([=](Plane& p) {
        line_ = x;
        phase_ = kWaitSnoop;
        access(p, 2, 0, OpKind::Write, x);
      });
      pause(2000);
      add([=](Plane& p) {
        phase_ = kIdle;
        access(p, 1, 2, OpKind::Read, x);
        access(p, 0, 2, OpKind::Read, x);
      });
    }
  }
  void react(Plane& plane) override {
    if (phase_ == kWaitSnoop) {
      const Presented& snoop = plane.socket(2).presented(kChMsnp);
      if (snoop.valid && snoop.line == line_ && snoop.op == kMsnpShared) phase_ = kWaitDowngrade;
    } else if (phase_ == kWaitDowngrade && plane.socket(2).socketState(line_) == Mesi::S) {
      access(plane, 2, 1, OpKind::Write, line_);
      phase_ = kIdle;
      ++reached_;
    }
  }
  void finish(Plane& plane) override {
    std::printf("producer re-own: %d of 4 writes started while the downgrade answer was on its way\n", reached_);
    if (!reached_) plane.errors().report(plane.cycle(), "producer re-own: no push downgraded the producer, case not reached");
  }

 private:
  enum Phase { kIdle, kWaitSnoop, kWaitDowngrade };
  uint64_t line_ = 0;
  Phase phase_ = kIdle;
  int reached_ = 0;
};

// Back-invalidation of an armed line: the line's directory set is full of
// lines with holders, and a run of misses on the set evicts it while its
// push waits. No PushData may follow the back-invalidation.
class ArmedBackInvalidation : public PushScript {
 public:
  void tune(PlaneConfig& config) override {
    config.socket.remoteCapacity = 512;
    config.socket.coreCapacity = 16;
  }
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    holdArmed(plane, 4000);
    for (int k = 0; k < 80; ++k) lines_.push_back(lineAddress(0, 0x1a5 + 2048ULL * k, 0));
    uint64_t x = lines_[0];
    train(std::vector<uint64_t>{x}, 2, 1, false);
    add([=](Plane& p) {
      for (int k = 1; k < 16; ++k) access(p, 3, k % 4, OpKind::Write, lines_[k]);
    });
    add([=](Plane& p) {
      droppedBefore_ = dropped(p, 0);
      watching_ = true;
      pushed_.erase(x);
      lastPush_.erase(x);
      access(p, 2, 0, OpKind::Write, x);
    });
    add([=](Plane& p) {
      for (int k = 16; k < 48; ++k) access(p, 1 + 2 * (k % 2), k % 4, OpKind::Read, lines_[k]);
    });
    add([=](Plane& p) {
      for (int k = 48; k < 80; ++k) access(p, 1 + 2 * (k % 2), k % 4, OpKind::Read, lines_[k]);
    });
    pause(5000);
    add([=](Plane& p) {
      watching_ = false;
      std::printf("armed back-invalidation: %zu lines of the set back-invalidated during 64 misses\n", evicted_.size());
      if (!evictedAt_) {
        p.errors().report(p.cycle(), "armed back-invalidation: line 0x%09llx was never evicted, case not reached",
                          (unsigned long long)x);
        return;
      }
      if (lastPush_.count(x) && lastPush_[x] > evictedAt_) {
        p.errors().report(p.cycle(), "armed back-invalidation: PushData of line 0x%09llx at cycle %llu, after its "
                          "back-invalidation at cycle %llu",
                          (unsigned long long)x, (unsigned long long)lastPush_[x], (unsigned long long)evictedAt_);
      }
      uint64_t after = dropped(p, 0);
      std::printf("armed back-invalidation: evicted at cycle %llu, %s, PUSH_DROPPED %llu to %llu\n",
                  (unsigned long long)evictedAt_, pushed_[x] ? "pushed before the eviction" : "no push",
                  (unsigned long long)droppedBefore_, (unsigned long long)after);
      if (!pushed_[x] && after == droppedBefore_) {
        p.errors().report(p.cycle(), "armed back-invalidation: the armed push was neither issued nor counted dropped");
      }
      for (size_t k = 0; k < lines_.size(); ++k) access(p, 0, k % 4, OpKind::Read, lines_[k]);
    });
  }
  void react(Plane& plane) override {
    if (!watching_) return;
    for (int s = 1; s < plane.sockets(); ++s) {
      const Presented& snoop = plane.socket(s).presented(kChMsnp);
      if (!snoop.valid || snoop.op != kMsnpInv) continue;
      if (std::find(lines_.begin(), lines_.end(), snoop.line) != lines_.end()) evicted_.insert(snoop.line);
      if (s == 2 && !evictedAt_ && snoop.line == lines_[0]) evictedAt_ = plane.cycle();
    }
  }

 private:
  std::vector<uint64_t> lines_;
  std::set<uint64_t> evicted_;
  bool watching_ = false;
  uint64_t evictedAt_ = 0, droppedBefore_ = 0;
};

// More pushes to one consumer than its push buffer holds, then the
// consumer reads every line
class FullPushBuffer : public PushScript {
 public:
  void tune(PlaneConfig& config) override {
    config.socket.remoteCapacity = 256;
    config.socket.coreCapacity = 32;
  }
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    // The throttle would hold the pushes back below the buffer size
    for (int i = 0; i < plane.sockets(); ++i) plane.apb(i, true, kRegPushCfg, 0x0080ff02);
    std::vector<uint64_t> all;
    for (int home : {0, 2, 3}) {
      std::vector<uint64_t> lines;
      for (int n = 0; n < 24; ++n) lines.push_back(lineAddress(home, 0x6a00 + n, 0));
      train(lines, home, 1, false);
      all.insert(all.end(), lines.begin(), lines.end());
    }
    add([=](Plane& p) {
      arrived_ = p.ref().pushCounts().arrived;
      for (int home : {0, 2, 3}) {
        for (int n = 0; n < 24; ++n) access(p, home, n % 4, OpKind::Write, lineAddress(home, 0x6a00 + n, 0));
      }
    });
    pause(3000);
    add([=](Plane& p) {
      uint64_t pushes = p.ref().pushCounts().arrived - arrived_;
      hits_ = p.ref().pushCounts().hits;
      std::printf("full push buffer: %llu pushes reached socket 1 for 72 armed lines\n", (unsigned long long)pushes);
      if (pushes <= 64) {
        p.errors().report(p.cycle(), "full push buffer: only %llu pushes reached socket 1, case not reached",
                          (unsigned long long)pushes);
      }
      for (size_t j = 0; j < all.size(); ++j) access(p, 1, static_cast<int>(j % 4), OpKind::Read, all[j]);
    });
    add([this](Plane& p) {
      uint64_t hits = p.ref().pushCounts().hits - hits_;
      std::printf("full push buffer: %llu of 72 reads served by the push buffer\n", (unsigned long long)hits);
      if (hits > 64) {
        p.errors().report(p.cycle(), "full push buffer: %llu reads served by a 64-line push buffer",
                          (unsigned long long)hits);
      }
    });
  }

 private:
  uint64_t arrived_ = 0, hits_ = 0;
};

// DR8: quiesce with an armed push, rewrite the route tables, release. Nothing
// may move on the links while the plane is quiesced, and quiesce drops the push.
class QuiesceArmed : public PushScript {
 public:
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    plane.onFlit([this](int, int, bool transmit, const Flit& flit) {
      if (transmit && quiesced_ && flit.kind() == kKindPayload) ++duringQuiesce_;
    });
    holdArmed(plane, 2000);
    uint64_t x = lineAddress(0, 0x6b00, 0);
    train(std::vector<uint64_t>{x}, 0, 1, false);
    add([=](Plane& p) {
      droppedBefore_ = dropped(p, 0);
      pushed_.erase(x);
      access(p, 0, 0, OpKind::Write, x);
    });
    pause(200);
    add([=](Plane& p) {
      droppedAtQuiesce_ = dropped(p, 0);
      if (droppedAtQuiesce_ != droppedBefore_) p.errors().report(p.cycle(), "DR8: the push was dropped before quiesce");
      for (int i = 0; i < p.sockets(); ++i) p.apb(i, true, kRegCtrl, kCtrlPushEn | kCtrlQuiesce);
      for (int i = 0; i < p.sockets(); ++i) {
        bool done = false;
        for (int poll = 0; poll < 200 && !done; ++poll) {
          done = p.apb(i, false, kRegStatus, 0).data & 1;
          if (!done) p.run(20);
        }
        if (!done) p.errors().report(p.cycle(), "DR8: socket %d never reports quiesced", i);
      }
      quiesced_ = true;
      for (int i = 0; i < p.sockets(); ++i) {
        for (int set = 0; set < 2; ++set) {
          ApbResult r = p.apb(i, true, kRegRouteOwn + 4 * set, Plane::routeWord(i, set, p.sockets(), -1, -1));
          if (r.error) p.errors().report(p.cycle(), "DR8: route table write refused while quiesced");
        }
      }
      p.run(3000);
      quiesced_ = false;
      for (int i = 0; i < p.sockets(); ++i) p.apb(i, true, kRegCtrl, kCtrlPushEn);
    });
    pause(3000);
    add([=](Plane& p) {
      uint64_t after = dropped(p, 0);
      std::printf("DR8: %llu payload flits while quiesced, PUSH_DROPPED %llu to %llu, %d pushes of the line\n",
                  (unsigned long long)duringQuiesce_, (unsigned long long)droppedBefore_, (unsigned long long)after,
                  pushed_[x]);
      if (duringQuiesce_) p.errors().report(p.cycle(), "DR8: %llu payload flits on the links while quiesced",
                                            (unsigned long long)duringQuiesce_);
      if (after <= droppedAtQuiesce_) p.errors().report(p.cycle(), "DR8: quiesce did not count the armed push dropped");
      if (pushed_[x]) p.errors().report(p.cycle(), "DR8: the push dropped by quiesce was issued after the release");
      access(p, 1, 0, OpKind::Read, x);
    });
  }

 private:
  bool quiesced_ = false;
  uint64_t duringQuiesce_ = 0, droppedBefore_ = 0, droppedAtQuiesce_ = 0;
};

// Link standby around armed pushes: the first cycle in which every link is
// asleep before any watched push has arrived, and once one has, the first
// cycle in which every link is asleep again after the latest flit
struct LinkSleepWatch {
  uint64_t sleptAt = 0, lastSeen = 0, asleepAfter = 0;

  void update(Plane& plane, bool pushed) {
    bool asleep = plane.allLinksAsleep();
    if (!pushed) {
      if (asleep && !sleptAt) sleptAt = plane.cycle();
      return;
    }
    uint64_t last = plane.lastActivity();
    if (last != lastSeen) {
      lastSeen = last;
      asleepAfter = 0;
    }
    if (asleep && !asleepAfter) asleepAfter = plane.cycle();
  }
};

// DR13: an armed push outlasts an idle instance. The push armed by the last
// write of a trained burst must leave at its deadline after every link has
// gone to standby, nothing may be dropped, and every link must be back in
// standby within 1,000 cycles of the push's last flit.
class ArmedThroughIdle : public PushScript {
 public:
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    holdArmed(plane, kDelay);
    line_ = lineAddress(0, 0x6c00, 0);
    train(std::vector<uint64_t>{line_}, 0, 1, false);
    add([this](Plane& p) {
      droppedBefore_ = dropped(p, 0);
      pushed_.erase(line_);
      access(p, 0, 0, OpKind::Write, line_);
      writeAt_ = p.cycle();
      watching_ = true;
    });
    pause(kDelay + 2500);
    add([this](Plane& p) {
      watching_ = false;
      uint64_t after = dropped(p, 0);
      uint64_t last = p.lastActivity();
      std::printf("DR13: write at cycle %llu, every link asleep %s, %d pushes of the line, PushData at cycle %llu, "
                  "PUSH_DROPPED %llu to %llu\n",
                  (unsigned long long)writeAt_, sleep_.sleptAt ? "before the push" : "never before the push",
                  pushed_[line_], (unsigned long long)(pushed_[line_] ? lastPush_[line_] : 0),
                  (unsigned long long)droppedBefore_, (unsigned long long)after);
      if (pushed_[line_] != 1) {
        p.errors().report(p.cycle(), "DR13: %d pushes of the line armed by the last write, expected 1", pushed_[line_]);
        return;
      }
      if (after != droppedBefore_) p.errors().report(p.cycle(), "DR13: the idle instance dropped its armed push");
      if (!sleep_.sleptAt) p.errors().report(p.cycle(), "DR13: the links never all slept while the push was armed");
      if (lastPush_[line_] < writeAt_ + kDelay || lastPush_[line_] > writeAt_ + kDelay + kLateLimit) {
        p.errors().report(p.cycle(), "DR13: PushData at cycle %llu, %llu cycles after the write, outside %llu to %llu",
                          (unsigned long long)lastPush_[line_], (unsigned long long)(lastPush_[line_] - writeAt_),
                          (unsigned long long)kDelay, (unsigned long long)(kDelay + kLateLimit));
      }
      if (!sleep_.asleepAfter || sleep_.asleepAfter < last) {
        p.errors().report(p.cycle(), "DR13: the links did not return to standby after the push's last flit at cycle %llu",
                          (unsigned long long)last);
      } else {
        std::printf("DR13: last flit of the push at cycle %llu, every link in standby %llu cycles later (limit 1000)\n",
                    (unsigned long long)last, (unsigned long long)(sleep_.asleepAfter - last));
        if (sleep_.asleepAfter - last > 1000) {
          p.errors().report(p.cycle(), "DR13: every link in standby only %llu cycles after the push's last flit",
                            (unsigned long long)(sleep_.asleepAfter - last));
        }
      }
    });
  }
  void react(Plane& plane) override {
    if (watching_) sleep_.update(plane, pushed_[line_] != 0);
  }

 private:
  // The push waits in the engine for kDelay cycles and then wakes the link
  // to its consumer, so its PushData may come that much later
  static constexpr uint32_t kDelay = 2000;
  static constexpr uint64_t kLateLimit = 1000;
  uint64_t line_ = 0;
  bool watching_ = false;
  uint64_t writeAt_ = 0, droppedBefore_ = 0;
  LinkSleepWatch sleep_;
};

// Bits of PM_STATUS
constexpr uint32_t kPushEngineIdle = 1u << 9, kInstanceIdle = 1u << 10, kPushEngineGated = 1u << 24;

// Pushes armed across the idle window on eight sockets. One write of each
// producer arms a push to each consumer, one to three hops from the home
// and with a remote producer, and the delay lets every link sleep first.
// The home must hold the lines while idle, every push must leave at its
// deadline and be read from the push buffer, and every link must be back
// in standby within 1,000 cycles of the last push. With --test-mode the
// same run is compared with test_mode high.
class ArmedAcrossIdle : public PushScript {
 public:
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    if (plane.sockets() != 8) {
      plane.errors().report(plane.cycle(), "armed-idle: runs on 8 sockets, not %d", plane.sockets());
      return;
    }
    holdArmed(plane, kDelay);
    const int pairs[kLines][2] = {{0, 1}, {0, 3}, {0, 7}, {6, 5}};
    for (int n = 0; n < kLines; ++n) {
      writer_[n] = pairs[n][0];
      reader_[n] = pairs[n][1];
      line_[n] = lineAddress(0, 0x6e00 + n, 0);
    }

    // Training, every pair side by side
    for (int round = 0; round < 4; ++round) {
      add([this](Plane& p) {
        for (int n = 0; n < kLines; ++n) access(p, writer_[n], n, OpKind::Write, line_[n]);
      });
      add([this](Plane& p) {
        for (int n = 0; n < kLines; ++n) access(p, reader_[n], n, OpKind::Read, line_[n]);
      });
    }

    // The arming writes
    add([this](Plane& p) {
      droppedBefore_ = dropped(p, 0);
      issuedBefore_ = p.apb(0, false, kRegPushIssued, 0).data;
      for (int n = 0; n < kLines; ++n) {
        pushed_.erase(line_[n]);
        access(p, writer_[n], n, OpKind::Write, line_[n]);
      }
      writeAt_ = p.cycle();
      watching_ = true;
    });

    // Idle with the lines armed
    add([this](Plane& p) { waitUntil_ = writeAt_ + kDelay - 500; });
    add([this](Plane& p) {
      uint32_t status = p.apb(0, false, kRegPmStatus, 0).data;
      std::printf("armed-idle: PM_STATUS of the home 0x%08x at cycle %llu, %llu cycles after the writes\n", status,
                  (unsigned long long)p.cycle(), (unsigned long long)(p.cycle() - writeAt_));
      if (!(status & kInstanceIdle)) {
        p.errors().report(p.cycle(), "armed-idle: the home is not idle before the deadline");
      }
      if (status & kPushEngineIdle) {
        p.errors().report(p.cycle(), "armed-idle: the home's push engine holds no armed line while the instance is idle");
      }
      // The engine's gate may close with lines armed, since only its cycle
      // count and deadline compares must keep running
      std::printf("armed-idle: the home's push engine is %s\n", status & kPushEngineGated ? "gated" : "clocked");
      waitUntil_ = writeAt_ + kDelay + kLateLimit + 1500;
    });

    // The pushes and the return to standby
    add([this](Plane& p) {
      watching_ = false;
      uint64_t droppedAfter = dropped(p, 0);
      uint64_t issued = p.apb(0, false, kRegPushIssued, 0).data - issuedBefore_;
      uint64_t first = UINT64_MAX;
      for (int n = 0; n < kLines; ++n) {
        uint64_t line = line_[n];
        if (pushed_[line] != 1 || pushedTo_[line] != reader_[n]) {
          p.errors().report(p.cycle(), "armed-idle: %d pushes of line 0x%09llx to socket %d, expected 1",
                            pushed_[line], (unsigned long long)line, reader_[n]);
          continue;
        }
        uint64_t after = lastPush_[line] - writeAt_;
        first = std::min(first, lastPush_[line]);
        std::printf("armed-idle: line 0x%09llx, producer %d, consumer %d: PushData %llu cycles after the write\n",
                    (unsigned long long)line, writer_[n], reader_[n], (unsigned long long)after);
        if (after < kDelay || after > kDelay + kLateLimit) {
          p.errors().report(p.cycle(), "armed-idle: PushData of line 0x%09llx %llu cycles after the write, outside "
                            "%llu to %llu", (unsigned long long)line, (unsigned long long)after,
                            (unsigned long long)kDelay, (unsigned long long)(kDelay + kLateLimit));
        }
      }
      std::printf("armed-idle: PUSH_ISSUED at the home %llu, PUSH_DROPPED %llu to %llu\n", (unsigned long long)issued,
                  (unsigned long long)droppedBefore_, (unsigned long long)droppedAfter);
      if (issued != kLines) p.errors().report(p.cycle(), "armed-idle: PUSH_ISSUED rose by %llu, expected %d",
                                              (unsigned long long)issued, kLines);
      if (droppedAfter != droppedBefore_) p.errors().report(p.cycle(), "armed-idle: the home dropped an armed push");
      if (!sleep_.sleptAt || sleep_.sleptAt > first) {
        p.errors().report(p.cycle(), "armed-idle: the links did not all sleep between the writes and the first push");
      }
      uint64_t last = p.lastActivity();
      if (!sleep_.asleepAfter || sleep_.asleepAfter < last) {
        p.errors().report(p.cycle(), "armed-idle: the links did not return to standby after the last flit at cycle %llu",
                          (unsigned long long)last);
      } else {
        std::printf("armed-idle: last flit at cycle %llu, every link in standby %llu cycles later (limit 1000)\n",
                    (unsigned long long)last, (unsigned long long)(sleep_.asleepAfter - last));
        if (sleep_.asleepAfter - last > 1000) {
          p.errors().report(p.cycle(), "armed-idle: every link in standby only %llu cycles after the last flit",
                            (unsigned long long)(sleep_.asleepAfter - last));
        }
      }
      hits_ = p.ref().pushCounts().hits;
      for (int n = 0; n < kLines; ++n) access(p, reader_[n], n, OpKind::Read, line_[n]);
    });

    // Every consumer reads its line from the push buffer
    add([this](Plane& p) {
      uint64_t hits = p.ref().pushCounts().hits - hits_;
      std::printf("armed-idle: %llu of %d reads after the pushes hit the push buffer\n", (unsigned long long)hits,
                  kLines);
      if (hits != kLines) {
        p.errors().report(p.cycle(), "armed-idle: %llu of %d reads hit the push buffer", (unsigned long long)hits,
                          kLines);
      }
    });
  }

  void react(Plane& plane) override {
    if (!watching_) return;
    bool any = false;
    for (int n = 0; n < kLines; ++n) any = any || pushed_[line_[n]];
    sleep_.update(plane, any);
  }

 private:
  // A push to a far consumer wakes every link on its way and, with a remote
  // producer, the links to the producer first
  static constexpr int kLines = 4;
  static constexpr uint32_t kDelay = 3000;
  static constexpr uint64_t kLateLimit = 2000;
  int writer_[kLines] = {}, reader_[kLines] = {};
  uint64_t line_[kLines] = {};
  bool watching_ = false;
  uint64_t writeAt_ = 0;
  uint64_t droppedBefore_ = 0, issuedBefore_ = 0, hits_ = 0;
  LinkSleepWatch sleep_;
};

// Armed lines that their consumer reads before the deadline, on eight
// sockets. The home's own cores write nine trained lines, each arming a
// push to one consumer, and the consumer reads them at once, so its last
// CompAck is the last transaction. Each deadline would fall in the idle
// window, but the consumer's RdShared kills its line at the home, so no
// push is left armed, none is sent and every kill counts in PUSH_DROPPED.
// Every link must be in standby within 1,000 cycles of the last transaction
// and every instance's clock-enable duty must stay below 5% over the next
// 1,000 cycles.
class ArmedReadBeforeIdle : public PushScript {
 public:
  // A core for every line, so that the writes start 30 cycles apart
  void tune(PlaneConfig& config) override {
    config.socket.cores = kLines;
    config.socket.readyLow = 0;
  }
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    if (plane.sockets() != 8) {
      plane.errors().report(plane.cycle(), "armed-read-idle: runs on 8 sockets, not %d", plane.sockets());
      return;
    }
    // A push armed in the training would leave if it were in the issue
    // register when its line is written again, so the training pushes get
    // a short delay and are done before the writes
    holdArmed(plane, kTrainDelay);
    for (int n = 0; n < kLines; ++n) lines_.push_back(lineAddress(0, 0x6f00 + n, 0));
    train(lines_, 0, kConsumer, false);

    // Writes about 30 cycles apart, then the consumer's reads
    add([this](Plane& p) {
      holdArmed(p, kDelay);
      droppedBefore_ = dropped(p, 0);
      issuedBefore_ = p.apb(0, false, kRegPushIssued, 0).data;
      for (int n = 0; n < kLines; ++n) {
        pushed_.erase(lines_[n]);
        access(p, 0, n, OpKind::Write, lines_[n], 30 * n);
      }
      writeAt_ = p.cycle();
    });
    add([this](Plane& p) {
      readAt_ = p.cycle();
      for (int n = 0; n < kLines; ++n) access(p, kConsumer, n, OpKind::Read, lines_[n]);
    });

    // Acks of the reads may still cross the links once the sockets are
    // quiet, so the last transaction is taken after a tail
    add([this](Plane& p) { waitUntil_ = p.cycle() + kTail; });

    // The idle window
    add([this](Plane& p) {
      last_ = p.lastActivity();
      p.powerWindow(last_ + kStandbyLimit, last_ + kStandbyLimit + kWindow);
      watching_ = true;
      // Each line is armed between its write's start and the reads
      uint64_t earliest = writeAt_ + kDelay, latest = readAt_ + kDelay;
      std::printf("armed-read-idle: writes from cycle %llu, reads from cycle %llu, last transaction at cycle %llu, "
                  "deadlines %lld to %lld cycles after it\n", (unsigned long long)writeAt_,
                  (unsigned long long)readAt_, (unsigned long long)last_, (long long)earliest - (long long)last_,
                  (long long)latest - (long long)last_);
      if (earliest < last_ + kStandbyLimit || latest >= last_ + kStandbyLimit + kWindow) {
        p.errors().report(p.cycle(), "armed-read-idle: the deadlines do not all fall in the idle window, case not "
                          "reached");
      }
      waitUntil_ = last_ + 700;
    });
    add([this](Plane& p) {
      uint32_t status = p.apb(0, false, kRegPmStatus, 0).data;
      std::printf("armed-read-idle: PM_STATUS of the home 0x%08x, %llu cycles after the last transaction\n", status,
                  (unsigned long long)(p.cycle() - last_));
      if (!(status & kInstanceIdle)) p.errors().report(p.cycle(), "armed-read-idle: the home is not idle");
      if (!(status & kPushEngineIdle)) {
        p.errors().report(p.cycle(), "armed-read-idle: the home's push engine still holds an armed line that its "
                          "consumer has read");
      }
      waitUntil_ = last_ + kStandbyLimit;
    });
    add([this](Plane& p) {
      p.enableWindowBegin();
      waitUntil_ = last_ + kStandbyLimit + kWindow;
    });
    add([this](Plane& p) { judge(p); });
  }

  void react(Plane& plane) override {
    if (!watching_) return;
    uint64_t now = plane.cycle();
    uint64_t latest = plane.lastActivity();
    if (latest != last_ && !moved_) {
      moved_ = true;
      plane.errors().report(now, "armed-read-idle: traffic at cycle %llu, %llu cycles after the last transaction",
                            (unsigned long long)latest, (unsigned long long)(latest - last_));
    }
    bool asleep = plane.allLinksAsleep();
    if (asleep && !asleepSince_) asleepSince_ = now;
    if (!asleep) asleepSince_ = 0;
    if (now >= last_ + kStandbyLimit && now < last_ + kStandbyLimit + kWindow && !asleep && !standbyMissed_) {
      standbyMissed_ = true;
      plane.errors().report(now, "armed-read-idle: not every link is in standby %llu cycles after the last transaction",
                            (unsigned long long)(now - last_));
    }
  }

  void judge(Plane& plane) {
    watching_ = false;
    if (asleepSince_) {
      std::printf("armed-read-idle: every link in standby %llu cycles after the last transaction (limit %llu)\n",
                  (unsigned long long)(asleepSince_ - last_), (unsigned long long)kStandbyLimit);
    }
    double highest = 0;
    for (int i = 0; i < plane.sockets(); ++i) {
      double duty = plane.instanceDuty(i);
      highest = std::max(highest, duty);
      if (duty >= kDutyLimit) {
        plane.errors().report(plane.cycle(), "armed-read-idle: socket %d clock-enable duty %.2f%% in the idle window, "
                              "limit 5%%", i, 100.0 * duty);
      }
    }
    std::printf("armed-read-idle: duty in the idle window, highest instance %.2f%% (limit 5%%); at the home HT %.1f%%, "
                "directory %.1f%%\n", 100.0 * highest, 100.0 * plane.windowDuty(0, 0), 100.0 * plane.windowDuty(0, 2));
    plane.enableWindowEnd();

    int sent = 0;
    for (uint64_t line : lines_) {
      sent += pushed_[line];
      if (pushed_[line]) {
        std::printf("armed-read-idle: PushData of line 0x%09llx at cycle %llu, %llu cycles after the writes began\n",
                    (unsigned long long)line, (unsigned long long)lastPush_[line],
                    (unsigned long long)(lastPush_[line] - writeAt_));
      }
    }
    uint64_t issued = plane.apb(0, false, kRegPushIssued, 0).data - issuedBefore_;
    uint64_t droppedAfter = dropped(plane, 0);
    std::printf("armed-read-idle: %d PushData, PUSH_ISSUED at the home +%llu, PUSH_DROPPED %llu to %llu\n", sent,
                (unsigned long long)issued, (unsigned long long)droppedBefore_, (unsigned long long)droppedAfter);
    if (sent || issued) plane.errors().report(plane.cycle(), "armed-read-idle: a push of a line its consumer holds left");
    if (droppedAfter - droppedBefore_ != (uint64_t)kLines) {
      plane.errors().report(plane.cycle(), "armed-read-idle: the home killed %llu armed pushes, not the %d that "
                            "their consumer read", (unsigned long long)(droppedAfter - droppedBefore_), kLines);
    }
  }

 private:
  static constexpr int kLines = 9;
  static constexpr int kConsumer = 5;
  static constexpr uint32_t kDelay = 2000;
  static constexpr uint32_t kTrainDelay = 200;
  static constexpr uint64_t kTail = 300;
  static constexpr uint64_t kStandbyLimit = 1000;
  static constexpr uint64_t kWindow = 1000;
  static constexpr double kDutyLimit = 0.05;
  std::vector<uint64_t> lines_;
  bool watching_ = false, moved_ = false, standbyMissed_ = false;
  uint64_t writeAt_ = 0, readAt_ = 0, last_ = 0, asleepSince_ = 0;
  uint64_t droppedBefore_ = 0, issuedBefore_ = 0;
};

// Pushes that meet their consumer's read on its way to the home, over
// several steps. The home's cores write four trained lines and the
// consumer, two hops away, reads them just before their pushes fall due,
// so that each read reaches the home behind its push and is served by the
// PushData. Each such PushAck carries LATE, and the home's report of it
// shortens the consumer's delay by PUSH_DELAY_STEP, so later pushes leave
// earlier and the reads of later steps hit the push buffer. A read that
// reaches the home first shortens the delay too, through the late kill or
// the LATE cancel. Every read must complete with the latest data.
class PushLate : public PushScript {
 public:
  explicit PushLate(const RunOptions& options) : options_(options) {}
  void tune(PlaneConfig& config) override {
    config.socket.cores = kLines;
    config.socket.readyLow = 0;
  }
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    if (plane.sockets() < 4) {
      plane.errors().report(plane.cycle(), "push-late: needs a consumer two hops from the home, so at least 4 sockets");
      return;
    }
    for (int n = 0; n < kLines; ++n) lines_.push_back(lineAddress(0, 0x6a00 + n, 0));
    if (options_.pushTrace) {
      if (trace_.attach(plane)) {
        plane.onSample([this] { trace_.sample(); });
      } else {
        plane.errors().report(plane.cycle(), "push-late: --push-trace needs the push engine's signals");
      }
    }

    // The training's last reads kill the armed pushes late, which writes
    // the consumer's delay at the fixed bound. The lower bound then drops,
    // so that the delay can come down from there.
    for (int i = 0; i < plane.sockets(); ++i) plane.apb(i, true, kRegPushDelayStep, kStep);
    holdArmed(plane, kFirstDelay);
    train(lines_, 0, kConsumer, false);
    add([this](Plane& p) {
      for (int i = 0; i < p.sockets(); ++i) p.apb(i, true, kRegPushDelayMin, kMinDelay);
    });

    for (int step = 0; step < kSteps; ++step) {
      add([this](Plane& p) {
        const RefModel::PushCounts& seen = p.ref().pushCounts();
        hitsBefore_ = seen.hits;
        racedBefore_ = seen.racedReads;
        lateBefore_ = seen.lateAcks;
        for (uint64_t line : lines_) pushed_.erase(line);
        writeAt_ = p.cycle();
        for (int n = 0; n < kLines; ++n) access(p, 0, n, OpKind::Write, lines_[n]);
        waitUntil_ = writeAt_ + kReadAt;
      });
      add([this](Plane& p) {
        for (int n = 0; n < kLines; ++n) access(p, kConsumer, n, OpKind::Read, lines_[n]);
      });
      pause(kSettle);
      add([this](Plane& p) { record(p); });
    }
    add([this](Plane& p) { judge(p); });
  }

 private:
  struct Step {
    uint64_t hits = 0, raced = 0, late = 0, pushes = 0;
    double arrival = 0;  // mean cycles from the writes to PushData at the consumer
  };

  void record(Plane& plane) {
    const RefModel::PushCounts& seen = plane.ref().pushCounts();
    Step step;
    step.hits = seen.hits - hitsBefore_;
    step.raced = seen.racedReads - racedBefore_;
    step.late = seen.lateAcks - lateBefore_;
    uint64_t sum = 0;
    for (uint64_t line : lines_) {
      if (!pushed_[line]) continue;
      ++step.pushes;
      sum += lastPush_[line] - writeAt_;
    }
    step.arrival = step.pushes ? static_cast<double>(sum) / step.pushes : 0;
    std::printf("push-late: step %zu: %llu of %d reads hit the push buffer, %llu met their push, %llu PushAck with "
                "LATE; %llu PushData, %.1f cycles after the writes on average\n",
                recorded_.size(), (unsigned long long)step.hits, kLines, (unsigned long long)step.raced,
                (unsigned long long)step.late, (unsigned long long)step.pushes, step.arrival);
    recorded_.push_back(step);
    if (options_.pushTrace) trace_.print(recorded_.size() - 1, plane.sockets());
  }

  void judge(Plane& plane) {
    if (recorded_.size() != static_cast<size_t>(kSteps)) {
      plane.errors().report(plane.cycle(), "push-late: %zu of %d steps recorded", recorded_.size(), kSteps);
      return;
    }
    const Step& first = recorded_.front();
    const Step& last = recorded_.back();
    if (!first.raced) {
      plane.errors().report(plane.cycle(), "push-late: no read of the first step met its push, case not reached");
    }
    if (!first.pushes || !last.pushes) {
      plane.errors().report(plane.cycle(), "push-late: %llu PushData in the first step and %llu in the last",
                            (unsigned long long)first.pushes, (unsigned long long)last.pushes);
    } else if (last.arrival + kStep > first.arrival) {
      plane.errors().report(plane.cycle(), "push-late: pushes of the last step arrive %.1f cycles after the writes, "
                            "against %.1f in the first, not a PUSH_DELAY_STEP (%u) earlier",
                            last.arrival, first.arrival, kStep);
    }
    if (last.hits != static_cast<uint64_t>(kLines) || last.hits <= first.hits) {
      plane.errors().report(plane.cycle(), "push-late: %llu of %d reads of the last step hit the push buffer, "
                            "against %llu in the first", (unsigned long long)last.hits, kLines,
                            (unsigned long long)first.hits);
    }
  }

  // The reads start 10 cycles before the earliest first deadline, and each
  // waits for the consumer's link to wake, so it reaches the home after its
  // push was taken. However short the delay, a push waits in its line's queue
  // behind the write's own SnpInv to the consumer, which wakes two sleeping
  // links, so PushData reaches the consumer 710 to 790 cycles after the
  // writes at the earliest. The first delay puts the reads about 200 cycles
  // after that.
  static constexpr int kLines = 4;
  static constexpr int kConsumer = 3;
  static constexpr int kSteps = 8;
  static constexpr uint32_t kFirstDelay = 1000;
  static constexpr uint32_t kMinDelay = 64;
  static constexpr uint32_t kStep = 64;
  static constexpr uint64_t kReadAt = kFirstDelay - 10;
  static constexpr uint64_t kSettle = 1000;
  RunOptions options_;
  PushTrace trace_;
  std::vector<uint64_t> lines_;
  std::vector<Step> recorded_;
  uint64_t writeAt_ = 0, hitsBefore_ = 0, racedBefore_ = 0, lateBefore_ = 0;
};

constexpr int kOpErrRsp = 7;

// Firmware's table change: quiesce every instance, wait until each reports
// quiesced, write the tables, release. Returns false when an instance never
// quiesced or refused a write.
bool underQuiesce(Plane& p, const char* who, const std::function<bool(Plane&)>& write) {
  uint32_t ctrl = p.pushEnabled() ? kCtrlPushEn : 0;
  bool good = true;
  for (int i = 0; i < p.sockets(); ++i) p.apb(i, true, kRegCtrl, ctrl | kCtrlQuiesce);
  for (int i = 0; i < p.sockets(); ++i) {
    bool quiesced = false;
    for (int poll = 0; poll < 200 && !quiesced; ++poll) {
      quiesced = p.apb(i, false, kRegStatus, 0).data & 1;
      if (!quiesced) p.run(20);
    }
    if (!quiesced) {
      p.errors().report(p.cycle(), "%s: socket %d never reports quiesced", who, i);
      good = false;
    }
  }
  if (good && !write(p)) {
    p.errors().report(p.cycle(), "%s: a route table write was refused while the plane was quiesced", who);
    good = false;
  }
  for (int i = 0; i < p.sockets(); ++i) p.apb(i, true, kRegCtrl, ctrl);
  return good;
}

// The table of one socket, set 0, in its own copy and in the copies that its
// neighbors hold
bool writeTable(Plane& p, int owner, uint32_t word) {
  bool good = true;
  auto write = [&](int instance, uint32_t addr) {
    ApbResult result = p.apb(instance, true, addr, word);
    if (result.error || !result.done) {
      std::printf("route table write of 0x%06x to socket %d at 0x%03x refused, STATUS 0x%x\n", word, instance, addr,
                  p.apb(instance, false, kRegStatus, 0).data);
      good = false;
    }
  };
  write(owner, kRegRouteOwn);
  for (int k = 0; k < p.dimension(); ++k) write(owner ^ (1 << k), kRegRouteOwn + 8 + 8 * k);
  return good;
}

// ErrRsp after a wrong route-table entry. Under quiesce, the table of
// socket 0 (its own copy and its neighbors' copies) sends destination 2 to
// the local port, so socket 1's RdShared of a line homed at socket 2 ends
// at socket 0's home tracker. That home must log code 4 with the line,
// answer ErrRsp, and forward nothing to socket 2, and socket 1 must complete
// the request with REQ_ERROR and log nothing. The reset tables then go back
// under quiesce, and the plane must serve the line and random sharing.
class WrongRoute : public Script {
 public:
  explicit WrongRoute(const RunOptions& options) : options_(options), rng_(options.seed, 23) {}
  void begin(Plane& plane) override {
    if (plane.sockets() < 4) {
      plane.errors().report(plane.cycle(), "err-rsp: needs 4 or 8 sockets, so that the request passes socket 0");
      return;
    }
    line_ = lineAddress(2, 0x6d00, plane.config().socket.half);
    seedLine(plane, line_, rng_);
    plane.onFlit([this](int socket, int link, bool transmit, const Flit& flit) {
      if (!transmit || flit.kind() != kKindPayload || flit.pos() != 0 || flit.addr() != line_) return;
      if (flit.msgClass() == kClassReq && socket == 0 && link == 1) ++forwarded_;
      if (flit.msgClass() == kClassRsp && flit.op() == kOpErrRsp) {
        if (socket == 0 && flit.src() == 0 && flit.dest() == 1) {
          ++errRsp_;
        } else {
          ++strayErrRsp_;
        }
      }
    });
    settled_ = [this](Plane& p) { return p.quiet() || (deadline_ && p.cycle() >= deadline_); };

    // The plane has trained its links before the first table change, since
    // a quiesce right after reset is the case of test-quiesce-init
    uint32_t reset = Plane::routeWord(0, 0, plane.sockets(), -1, -1);
    uint32_t wrong = (reset & ~(7u << 6)) | (3u << 6);
    pause(1000);
    add([=](Plane& p) {
      underQuiesce(p, "err-rsp", [=](Plane& q) { return writeTable(q, 0, wrong); });
    });
    add([this](Plane& p) {
      p.ref().misroute(1, line_, true);
      refusedBefore_ = p.socket(1).stats().completions[kReqError];
      deadline_ = p.cycle() + kAnswerLimit;
      p.expectError(0, 2, 4);
      p.socket(1).issueRaw(kSreqRdShared, line_);
    });
    add([this](Plane& p) {
      deadline_ = 0;
      if (!checkRefused(p)) next_ = steps_.size();
    });
    add([=](Plane& p) {
      underQuiesce(p, "err-rsp", [=](Plane& q) { return writeTable(q, 0, reset); });
    });
    add([this](Plane& p) {
      grantsBefore_ = p.socket(1).stats().completions[kGrantS];
      access(p, 1, 0, OpKind::Read, line_);
    });
    add([this](Plane& p) {
      if (p.socket(1).stats().completions[kGrantS] != grantsBefore_ + 1) {
        p.errors().report(p.cycle(), "err-rsp: the read after the tables were restored was not granted");
      }
      enqueueRandomShare(p, rng_, options_.steps, 3);
    });
    add([this](Plane& p) { checkAfter(p); });
  }

 private:
  // A message over two hops and back takes a few hundred cycles
  static constexpr uint64_t kAnswerLimit = 3000;

  bool checkRefused(Plane& p) {
    bool refused = p.socket(1).stats().completions[kReqError] == refusedBefore_ + 1;
    ErrorLog home = readLog(p, 0), requester = readLog(p, 1);
    std::printf("err-rsp: REQ_ERROR at socket 1 %s, %d ErrRsp from socket 0, %d requests passed on to socket 2; "
                "socket 0 logs code %d unit %d line 0x%09llx, IRQ_STATUS 0x%02x, irq %d; socket 1 logs code %d unit %d%s\n",
                refused ? "seen" : "missing", errRsp_, forwarded_, home.code(), home.unit(),
                (unsigned long long)home.addr, home.irqStatus, home.irq, requester.code(), requester.unit(),
                requester.valid() ? "" : " (log empty)");
    if (errRsp_ != 1) p.errors().report(p.cycle(), "err-rsp: socket 0 sent %d ErrRsp to socket 1, not 1", errRsp_);
    if (strayErrRsp_) p.errors().report(p.cycle(), "err-rsp: %d ErrRsp from another socket", strayErrRsp_);
    if (forwarded_) p.errors().report(p.cycle(), "err-rsp: socket 0 passed the request on toward socket 2");
    if (!home.valid() || home.code() != 4 || home.unit() != 2 || home.addr != line_) {
      p.errors().report(p.cycle(), "err-rsp: socket 0 should log code 4 at the home tracker for line 0x%09llx; "
                        "ERR_INFO 0x%03x, line 0x%09llx",
                        (unsigned long long)line_, home.info, (unsigned long long)home.addr);
    }
    if (!(home.irqStatus & 4) || !home.irq) {
      p.errors().report(p.cycle(), "err-rsp: socket 0 did not raise the interrupt (IRQ_STATUS 0x%02x, irq %d)",
                        home.irqStatus, home.irq);
    }
    for (int i = 2; i < p.sockets(); ++i) {
      if (readLog(p, i).valid()) p.errors().report(p.cycle(), "err-rsp: socket %d logged an error", i);
    }
    p.ref().misroute(1, line_, false);

    // The request hangs when the ErrRsp is not taken. It is reported as one
    // error, and a plane reset then clears it so that the run ends cleanly.
    if (!refused) {
      p.errors().report(p.cycle(), "err-rsp: socket 1 took the ErrRsp for its RdShared of line 0x%09llx, %s and gave "
                        "no REQ_ERROR within %llu cycles",
                        (unsigned long long)line_, requester.valid() ? logText(requester).c_str() : "logged nothing",
                        (unsigned long long)kAnswerLimit);
      p.reset(12);
      return false;
    }
    if (requester.valid() || requester.irq) {
      p.errors().report(p.cycle(), "err-rsp: socket 1 completed with REQ_ERROR but %s", logText(requester).c_str());
    }

    // Firmware clears the log and the interrupt
    p.apb(0, true, kRegErrInfo, 3);
    p.apb(0, true, kRegIrqStatus, 0x3f);
    p.run(4);
    p.clearExpectedErrors();
    ErrorLog cleared = readLog(p, 0);
    if (cleared.valid() || cleared.irq) {
      p.errors().report(p.cycle(), "err-rsp: socket 0 still shows ERR_INFO 0x%03x, irq %d after the clear", cleared.info,
                        cleared.irq);
    }
    return true;
  }

  static std::string logText(const ErrorLog& log) {
    char text[64];
    snprintf(text, sizeof text, "logged code %d unit %d", log.code(), log.unit());
    return text;
  }

  void checkAfter(Plane& p) {
    std::printf("err-rsp: %d ErrRsp in the run\n", errRsp_);
    if (errRsp_ != 1) p.errors().report(p.cycle(), "err-rsp: %d ErrRsp in the run, the restored tables must send none", errRsp_);
    for (int i = 0; i < p.sockets(); ++i) {
      ErrorLog log = readLog(p, i);
      if (log.valid()) {
        p.errors().report(p.cycle(), "err-rsp: socket %d %s after the tables were restored", i, logText(log).c_str());
      }
    }
  }

  RunOptions options_;
  Rng rng_;
  uint64_t line_ = 0, refusedBefore_ = 0, grantsBefore_ = 0, deadline_ = 0;
  int errRsp_ = 0, strayErrRsp_ = 0, forwarded_ = 0;
};

// Quiesce at plane init, as the failed-link procedure of the specification
// does it: firmware sets quiesce on every instance right after reset, polls
// each until it reads quiesced, then writes every route table. Quiesced
// must hold from the poll until the release, and no write may be refused.
// Random sharing then runs on the reset tables.
class QuiesceAtInit : public Script {
 public:
  explicit QuiesceAtInit(const RunOptions& options) : options_(options), rng_(options.seed, 26) {}
  void begin(Plane& plane) override {
    add([this](Plane& p) {
      uint32_t ctrl = p.pushEnabled() ? kCtrlPushEn : 0;
      uint64_t start = p.cycle();
      for (int i = 0; i < p.sockets(); ++i) p.apb(i, true, kRegCtrl, ctrl | kCtrlQuiesce);
      for (int i = 0; i < p.sockets(); ++i) {
        bool quiesced = false;
        for (int poll = 0; poll < 200 && !quiesced; ++poll) quiesced = p.apb(i, false, kRegStatus, 0).data & 1;
        if (!quiesced) p.errors().report(p.cycle(), "quiesce-init: socket %d never reads quiesced", i);
      }
      uint64_t polled = p.cycle();
      std::printf("quiesce-init: quiesce requested at cycle %llu, every instance read quiesced by cycle %llu\n",
                  (unsigned long long)start, (unsigned long long)polled);

      // Every instance, every table, while each status is read again in turn
      int refused = 0, dropped = 0;
      uint64_t firstDrop = 0;
      int firstSocket = -1;
      for (int round = 0; round < kRounds; ++round) {
        for (int i = 0; i < p.sockets(); ++i) {
          if (!(p.apb(i, false, kRegStatus, 0).data & 1)) {
            if (!dropped++) {
              firstDrop = p.cycle();
              firstSocket = i;
            }
          }
          if (round >= 2) continue;
          int set = round;
          refused += p.apb(i, true, kRegRouteOwn + 4 * set, Plane::routeWord(i, set, p.sockets(), -1, -1)).error;
          for (int k = 0; k < p.dimension(); ++k) {
            uint32_t word = Plane::routeWord(i ^ (1 << k), set, p.sockets(), -1, -1);
            refused += p.apb(i, true, kRegRouteOwn + 8 + 8 * k + 4 * set, word).error;
          }
        }
      }
      std::printf("quiesce-init: %d status reads of 0 and %d refused table writes up to cycle %llu\n", dropped, refused,
                  (unsigned long long)p.cycle());
      if (dropped || refused) {
        p.errors().report(p.cycle(), "quiesce-init: with quiesce held, %d status reads gave 0 (the first at socket %d, "
                          "%llu cycles after every instance had read 1) and %d route table writes were refused",
                          dropped, firstSocket, (unsigned long long)(dropped ? firstDrop - polled : 0), refused);
      }
      for (int i = 0; i < p.sockets(); ++i) p.apb(i, true, kRegCtrl, ctrl);

      // Traffic on tables that may be only partly written would only add
      // errors of its own
      if (dropped || refused) next_ = steps_.size();
    });
    add([this](Plane& p) { enqueueRandomShare(p, rng_, options_.steps, 3); });
  }

 private:
  static constexpr int kRounds = 12;

  RunOptions options_;
  Rng rng_;
};

// A SnpShared answered SNP_S at the socket port. Socket 1 reads the line and
// then takes ownership with an Upgrade that no core follows with a write (a
// raw request, so its caches keep the clean copy). The home's next
// SnpShared, for socket 2's read or for a local read at the home, finds that
// clean copy, and the socket answers SNP_S. The bridge must answer SnpRsp
// with SHARED and no data, the home must then read memory for the reader
// (m_req RD_SHARED) or answer the consult with CONSULT_DONE, and a later
// write by socket 3 must still invalidate socket 1's copy.
class CleanOwnerSnoop : public Script {
 public:
  explicit CleanOwnerSnoop(const RunOptions& options) : rng_(options.seed, 24) {}
  void begin(Plane& plane) override {
    if (plane.sockets() < 4) {
      plane.errors().report(plane.cycle(), "snoop-shared: needs 4 or 8 sockets");
      return;
    }
    plane.onSample([this, &plane]() {
      const Vglc_top& t = plane.top(1);
      if (t.s_rsp_valid && t.s_rsp_ready && t.s_rsp_op == kSrspSnpS) ++answers_;
    });
    plane.onFlit([this](int socket, int, bool transmit, const Flit& flit) {
      if (!transmit || flit.kind() != kKindPayload || flit.pos() != 0 || flit.addr() != line_) return;
      if (socket == 1 && flit.src() == 1 && flit.msgClass() == kClassRsp && flit.op() == kOpSnpRsp) {
        ++snoopRsp_;
        sharedFlag_ += flit.flags() & 1;
      }
      if (socket == 1 && flit.src() == 1 && flit.msgClass() == kClassDat && flit.op() == kOpSnpRspData) ++snoopData_;
      if (flit.msgClass() == kClassSnp && flit.op() == kOpSnpInv && flit.dest() == 1 && flit.src() == 0) ++invalidates_;
    });
    int half = plane.config().socket.half;
    for (int n = 0; n < 6; ++n) {
      uint64_t x = lineAddress(0, 0x6e00 + n, half);
      bool consult = n % 2;
      seedLine(plane, x, rng_);
      add([=](Plane& p) {
        line_ = x;
        access(p, 1, n % 4, OpKind::Read, x);
      });
      add([=](Plane& p) {
        upgrades_ = p.socket(1).stats().completions[kUpgradeDone];
        p.socket(1).issueRaw(kSreqUpgrade, x);
      });
      add([=](Plane& p) {
        if (p.socket(1).stats().completions[kUpgradeDone] != upgrades_ + 1) {
          p.errors().report(p.cycle(), "snoop-shared: socket 1's Upgrade of line 0x%09llx with its S copy in place "
                            "did not complete with UPGRADE_DONE", (unsigned long long)x);
        }
        answersBefore_ = answers_;
        snoopRspBefore_ = snoopRsp_;
        sharedBefore_ = sharedFlag_;
        dataBefore_ = snoopData_;
        memReadsBefore_ = p.socket(0).stats().memRequests[kMreqRdShared];
        consultDoneBefore_ = p.socket(0).stats().completions[kConsultDone];
        access(p, consult ? 0 : 2, n % 4, OpKind::Read, x);
      });
      add([=](Plane& p) {
        checkAnswer(p, x, consult);
        invalidatesBefore_ = invalidates_;
        access(p, 3, n % 4, OpKind::Write, x);
      });
      add([=](Plane& p) {
        if (invalidates_ == invalidatesBefore_) {
          p.errors().report(p.cycle(), "snoop-shared: socket 3's write of line 0x%09llx sent no SnpInv to socket 1, "
                            "which kept an S copy", (unsigned long long)x);
        }
      });
    }
    add([this](Plane& p) {
      std::printf("snoop-shared: %d SNP_S answers at socket 1's port, %d SnpRsp with SHARED, %d SnpRspData\n", answers_,
                  sharedFlag_, snoopData_);
    });
  }

 private:
  void checkAnswer(Plane& p, uint64_t x, bool consult) {
    const char* reader = consult ? "the home's consult" : "socket 2's read";
    if (answers_ != answersBefore_ + 1) {
      p.errors().report(p.cycle(), "snoop-shared: socket 1 answered %d SNP_S for %s of line 0x%09llx, not 1, case not "
                        "reached", answers_ - answersBefore_, reader, (unsigned long long)x);
    }
    if (snoopRsp_ != snoopRspBefore_ + 1 || sharedFlag_ != sharedBefore_ + 1 || snoopData_ != dataBefore_) {
      p.errors().report(p.cycle(), "snoop-shared: for %s of line 0x%09llx socket 1 sent %d SnpRsp, %d with SHARED, and "
                        "%d SnpRspData, not one SnpRsp with SHARED", reader, (unsigned long long)x,
                        snoopRsp_ - snoopRspBefore_, sharedFlag_ - sharedBefore_, snoopData_ - dataBefore_);
    }
    uint64_t memReads = p.socket(0).stats().memRequests[kMreqRdShared] - memReadsBefore_;
    if (!consult && memReads != 1) {
      p.errors().report(p.cycle(), "snoop-shared: the home read memory %llu times for socket 2's read of line 0x%09llx "
                        "after an answer without data, not once", (unsigned long long)memReads, (unsigned long long)x);
    }
    if (consult && p.socket(0).stats().completions[kConsultDone] != consultDoneBefore_ + 1) {
      p.errors().report(p.cycle(), "snoop-shared: the home's consult of line 0x%09llx did not end with CONSULT_DONE",
                        (unsigned long long)x);
    }
  }

  Rng rng_;
  uint64_t line_ = 0;
  uint64_t upgrades_ = 0, memReadsBefore_ = 0, consultDoneBefore_ = 0;
  int answers_ = 0, answersBefore_ = 0, snoopRsp_ = 0, snoopRspBefore_ = 0, sharedFlag_ = 0, sharedBefore_ = 0;
  int snoopData_ = 0, dataBefore_ = 0, invalidates_ = 0, invalidatesBefore_ = 0;
};

// R2 with push: a push serves socket 1's read, then socket 1's Upgrade
// crosses a third socket's RdOwn at several offsets
class PushUpgradeCross : public PushScript {
 public:
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    std::vector<uint64_t> lines;
    for (int n = 0; n < 8; ++n) lines.push_back(lineAddress(0, 0x6d00 + n, 0));
    train(lines);
    for (int n = 0; n < 8; ++n) {
      uint64_t x = lines[n];
      add([=](Plane& p) {
        hits_ = p.ref().pushCounts().hits;
        access(p, 1, 0, OpKind::Read, x);
      });
      add([=](Plane& p) {
        if (p.ref().pushCounts().hits > hits_) ++served_;
        access(p, 1, 1, OpKind::Write, x);
        access(p, 3, 1, OpKind::Write, x, 6 * n);
      });
      add([=](Plane& p) { access(p, 0, 0, OpKind::Read, x); });
    }
  }
  void finish(Plane& plane) override {
    std::printf("R2 push: %d of 8 reads served by a push before the crossing Upgrade, %llu Upgrades with GRANT_M\n",
                served_, (unsigned long long)plane.socket(1).stats().upgradeWithData);
    if (!served_) plane.errors().report(plane.cycle(), "R2 push: no read was served by a push, case not reached");
  }

 private:
  uint64_t hits_ = 0;
  int served_ = 0;
};

// R4: a push that reaches a consumer whose own RdOwn, or whose WriteBack,
// of the line is outstanding must be dropped (PushAck without KEPT). The
// threshold is 0 so that a push is armed whatever the owners in between.
class PushMeetsOwnRequest : public PushScript {
 public:
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    for (int i = 0; i < plane.sockets(); ++i) {
      plane.apb(i, true, kRegPushCfg, 0x00802000);
      plane.socket(i).snoopAfterWriteBack(true);
    }
    for (int n = 0; n < 2; ++n) {
      // RdOwn sent as the push starts at the producer
      uint64_t x = lineAddress(0, 0x6e00 + n, 0);
      add([=](Plane& p) { access(p, 2, 0, OpKind::Write, x); });
      add([=](Plane& p) { access(p, 1, 0, OpKind::Read, x); });
      add([=](Plane& p) {
        line_ = x;
        phase_ = kWaitPushSnoop;
        access(p, 2, 0, OpKind::Write, x);
      });
      pause(2000);

      // WriteBack held at the consumer while the push arrives
      uint64_t y = lineAddress(0, 0x6e10 + n, 0);
      add([=](Plane& p) { access(p, 2, 0, OpKind::Write, y); });
      add([=](Plane& p) { access(p, 1, 0, OpKind::Read, y); });
      add([=](Plane& p) { access(p, 1, 0, OpKind::Write, y); });
      add([=](Plane& p) {
        line_ = y;
        phase_ = kWaitOwnerSnoop;
        p.socket(1).holdReady(kChMsnp, UINT64_MAX);
        access(p, 2, 0, OpKind::Write, y);
        // The held channels keep the plane from going quiet
        settled_ = [](Plane&) { return true; };
      });
      pause(3000);
      add([=](Plane& p) {
        settled_ = nullptr;
        phase_ = kIdle;
        p.socket(1).holdReady(kChMsnp, 0);
        p.socket(1).holdReady(kChMrsp, 0);
        access(p, 0, 0, OpKind::Read, x);
        access(p, 0, 1, OpKind::Read, y);
        access(p, 1, 0, OpKind::Read, y);
      });
    }
  }
  void react(Plane& plane) override {
    Socket& consumer = plane.socket(1);
    if (phase_ == kWaitPushSnoop) {
      const Presented& snoop = plane.socket(2).presented(kChMsnp);
      if (snoop.valid && snoop.line == line_ && snoop.op == kMsnpShared) {
        access(plane, 1, 1, OpKind::Write, line_);
        phase_ = kIdle;
      }
    } else if (phase_ == kWaitOwnerSnoop) {
      const Presented& snoop = consumer.presented(kChMsnp);
      if (snoop.valid && snoop.line == line_) {
        access(plane, 1, 1, OpKind::Flush, line_);
        phase_ = kWaitWriteBack;
      }
    } else if (phase_ == kWaitWriteBack && consumer.writeBackTaken(line_)) {
      // The WriteBack stays outstanding until WB_DONE is accepted
      consumer.holdReady(kChMrsp, UINT64_MAX);
      consumer.holdReady(kChMsnp, 0);
      phase_ = kIdle;
    }
  }
  void finish(Plane& plane) override {
    uint64_t met = plane.ref().pushCounts().mustDrop;
    std::printf("R4: %llu pushes met the consumer's own RdOwn or WriteBack of the line\n", (unsigned long long)met);
    if (!met) plane.errors().report(plane.cycle(), "R4: no push met an outstanding request of its consumer, case not reached");
  }

 private:
  enum Phase { kIdle, kWaitPushSnoop, kWaitOwnerSnoop, kWaitWriteBack };
  Phase phase_ = kIdle;
  uint64_t line_ = 0;
};

// DR4: RdOwn from a third socket against a remote dirty owner; the home
// must not read memory for it
class DesignReview4 : public Script {
 public:
  void begin(Plane&) override {
    for (int n = 0; n < 6; ++n) {
      uint64_t x = lineAddress(0, 0x6300 + n, 0);
      int owner = 1 + n % 3, requester = 1 + (n + 1) % 3;
      add([=](Plane& p) { access(p, owner, 0, OpKind::Write, x); });
      add([=](Plane& p) {
        reads_ = p.socket(0).stats().memRequests[kMreqRdShared] + p.socket(0).stats().memRequests[kMreqRdOwn];
        access(p, requester, 1, OpKind::Write, x);
      });
      add([=](Plane& p) {
        uint64_t now = p.socket(0).stats().memRequests[kMreqRdShared] + p.socket(0).stats().memRequests[kMreqRdOwn];
        if (now != reads_) {
          p.errors().report(p.cycle(), "DR4: RdOwn of line 0x%09llx against a dirty owner read memory %llu times",
                            (unsigned long long)x, (unsigned long long)(now - reads_));
        }
        access(p, owner, 2, OpKind::Read, x);
      });
    }
  }

 private:
  uint64_t reads_ = 0;
};

// R1: the owner writes the line back while the home's snoop waits on its
// m_snp, then answers that snoop without data. The bridge must answer from
// the write-back copy, so the reader and everyone after it see the owner's
// data. The reader is a remote socket, or with consult the home itself.
class RaceWriteBack : public Script {
 public:
  RaceWriteBack(const RunOptions& options, bool consult) : rng_(options.seed, 11), consult_(consult) {}
  void begin(Plane& plane) override {
    for (int i = 0; i < plane.sockets(); ++i) plane.socket(i).snoopAfterWriteBack(true);
    int remotes = plane.sockets() - 1;
    for (int n = 0; n < 6; ++n) {
      uint64_t x = lineAddress(0, (consult_ ? 0x6480 : 0x6400) + n, 0);
      seedLine(plane, x, rng_);
      int owner = 1 + n % remotes, reader = consult_ ? 0 : 1 + (n + 1) % remotes;
      int third = 1 + (n + 2) % remotes;
      add([=](Plane& p) { access(p, owner, 0, OpKind::Write, x); });
      add([=](Plane& p) {
        line_ = x;
        owner_ = owner;
        written_ = p.ref().latest(x);
        answered_ = p.socket(owner).stats().snoopsAfterWriteBack;
        p.socket(owner).holdReady(kChMsnp, UINT64_MAX);
        phase_ = kWaitSnoop;
        deadline_ = p.cycle() + 6000;
        access(p, reader, 0, OpKind::Read, x);
      });
      add([=](Plane& p) {
        if (p.socket(owner).stats().snoopsAfterWriteBack == answered_) {
          p.errors().report(p.cycle(), "write-back race: socket %d never answered a snoop of line 0x%09llx after its "
                            "WriteBack was taken, so the case was not reached", owner, (unsigned long long)x);
        } else {
          ++reached_;
        }
        access(p, 0, 0, OpKind::Read, x);
      });
      add([=](Plane& p) {
        uint64_t stored = p.socket(0).memoryStamp(x);
        if (stored != written_) {
          p.errors().report(p.cycle(), "write-back race: line 0x%09llx holds version %016llx at its home after the home's "
                            "read, the owner wrote %016llx", (unsigned long long)x,
                            (unsigned long long)stored, (unsigned long long)written_);
        }
        access(p, third, 0, OpKind::Read, x);
        access(p, owner, 2, OpKind::Read, x);
      });
    }
  }
  void react(Plane& plane) override {
    if (phase_ == kWaitSnoop) {
      const Presented& snoop = plane.socket(owner_).presented(kChMsnp);
      if (snoop.valid && snoop.line == line_) {
        access(plane, owner_, 1, OpKind::Flush, line_);
        phase_ = kWaitWriteBack;
        deadline_ = plane.cycle() + 4000;
      } else if (plane.cycle() >= deadline_) {
        plane.errors().report(plane.cycle(), "write-back race: no snoop of line 0x%09llx reached socket %d",
                              (unsigned long long)line_, owner_);
        plane.socket(owner_).holdReady(kChMsnp, 0);
        phase_ = kIdle;
      }
    } else if (phase_ == kWaitWriteBack) {
      bool taken = plane.socket(owner_).writeBackTaken(line_);
      if (!taken && plane.cycle() < deadline_) return;
      if (!taken) {
        plane.errors().report(plane.cycle(), "write-back race: the WriteBack of line 0x%09llx was not taken within 4000 "
                              "cycles while its snoop waited", (unsigned long long)line_);
      }
      plane.socket(owner_).holdReady(kChMsnp, 0);
      phase_ = kIdle;
    }
  }
  void finish(Plane&) override {
    std::printf("%s: %d of 6 crossings reached\n", consult_ ? "consult" : "remote read", reached_);
  }

 private:
  enum Phase { kIdle, kWaitSnoop, kWaitWriteBack };
  Rng rng_;
  bool consult_;
  Phase phase_ = kIdle;
  uint64_t line_ = 0, written_ = 0, answered_ = 0, deadline_ = 0;
  int owner_ = 0, reached_ = 0;
};

// R3: a directory set full of lines with remote sharers, one of them kept
// busy by a transaction, then a run of misses on further lines of the set.
// Each miss evicts a way with holders, and the busy line must never be the
// one. The set index is line address bits [11:1], so lines 2,048 indices
// apart share a set at both sizes.
class RaceVictim : public Script {
 public:
  explicit RaceVictim(const RunOptions& options)
      : misses_(static_cast<int>(options.steps)), rng_(options.seed, 12) {}
  void tune(PlaneConfig& config) override {
    config.socket.remoteCapacity = 512;
    config.socket.coreCapacity = 8;
  }
  void begin(Plane& plane) override {
    for (int variant = 0; variant < 2; ++variant) {
      std::vector<uint64_t> lines;
      uint64_t base = variant ? 0x2a5 : 0x15a;
      for (int k = 0; k < 16 + misses_; ++k) lines.push_back(lineAddress(0, base + 2048ULL * k, 0));
      for (uint64_t line : lines) seedLine(plane, line, rng_);

      // Fill: socket 1 owns each line, then socket 2 reads it, so both share
      add([=](Plane& p) {
        for (int k = 0; k < 16; ++k) access(p, 1, k % 4, OpKind::Write, lines[k]);
      });
      add([=](Plane& p) {
        for (int k = 0; k < 16; ++k) access(p, 2, k % 4, OpKind::Read, lines[k]);
      });

      // Lock the first line with a transaction that does not end on its own
      add([=](Plane& p) {
        lines_ = lines;
        variant_ = variant;
        if (variant == 0) {
          p.socket(0).holdReady(kChMrsp, UINT64_MAX);
          access(p, 0, 0, OpKind::Read, lines[0]);
        } else {
          p.socket(0).holdMemory(lines[0], true);
          access(p, 3, 0, OpKind::Read, lines[0]);
        }
        deadline_ = p.cycle() + 8000;
        reported_ = false;
        settled_ = [this](Plane& q) { return locked(q); };
      });

      // Misses, one at a time, from the two sharers in turn
      for (int k = 16; k < 16 + misses_; ++k) {
        add([=](Plane& p) {
          if (k == 16) {
            watching_ = true;
            settled_ = [](Plane& q) { return q.socket(1).quiet() && q.socket(2).quiet(); };
          }
          access(p, 1 + k % 2, 0, OpKind::Read, lines[k]);
        });
      }

      // Release the lock, then read every line from elsewhere
      add([=](Plane& p) {
        watching_ = false;
        settled_ = nullptr;
        if (variant == 0) {
          p.socket(0).holdReady(kChMrsp, 0);
        } else {
          p.socket(0).holdMemory(lines[0], false);
        }
        std::printf("R3 %s lock: %zu lines of the set back-invalidated during %d misses\n",
                    variant ? "memory-read" : "consult", evicted_.size(), misses_);
        if (evicted_.empty()) {
          p.errors().report(p.cycle(), "R3: no back-invalidation was seen in the full set, case not reached");
        }
        evicted_.clear();
      });
      add([=](Plane& p) {
        for (size_t k = 0; k < lines.size(); ++k) access(p, 3, k % 4, OpKind::Read, lines[k]);
      });
      add([=](Plane& p) {
        for (size_t k = 0; k < lines.size(); ++k) access(p, 0, k % 4, OpKind::Read, lines[k]);
      });
      add([=](Plane& p) {
        access(p, 1, 0, OpKind::Write, lines[0]);
        access(p, 2, 0, OpKind::Read, lines[0], 400);
      });
    }
  }

  void react(Plane& plane) override {
    if (!watching_) return;
    for (int s = 1; s < plane.sockets(); ++s) {
      const Presented& snoop = plane.socket(s).presented(kChMsnp);
      if (!snoop.valid || snoop.op != kMsnpInv) continue;
      if (snoop.line == lines_[0]) {
        if (!reported_) {
          plane.errors().report(plane.cycle(),
                                "R3: SnpInv of line 0x%09llx at socket %d while its %s is active",
                                (unsigned long long)snoop.line, s,
                                variant_ ? "RdShared from socket 3" : "consult from the home");
        }
        reported_ = true;
      } else if (std::find(lines_.begin(), lines_.end(), snoop.line) != lines_.end()) {
        evicted_.insert(snoop.line);
      }
    }
  }

 private:
  // The lock is in place once the consult result waits on m_rsp, or the
  // memory read of the line is parked at the home
  bool locked(Plane& plane) {
    bool held = variant_ == 0 ? plane.socket(0).presented(kChMrsp).valid
                              : plane.socket(0).memoryHeld(lines_[0]);
    if (held) return true;
    if (plane.cycle() >= deadline_) {
      plane.errors().report(plane.cycle(), "R3: the lock on line 0x%09llx never took hold",
                            (unsigned long long)lines_[0]);
      return true;
    }
    return false;
  }

  int misses_;
  Rng rng_;
  int variant_ = 0;
  std::vector<uint64_t> lines_;
  std::set<uint64_t> evicted_;
  bool watching_ = false, reported_ = false;
  uint64_t deadline_ = 0;
};

// An Upgrade that got Retry, then a SnpInv of its line at the requester
// before the CreditGrant. The resent request must leave as RdOwn, and the
// socket must get M with the current data. Tiny pools make the Retry happen:
// one reserved entry per socket and one shared, both taken by two reads of
// socket 1 whose memory answers are parked at the home.
class RetriedUpgrade : public Script {
 public:
  void tune(PlaneConfig& config) override {
    config.homeShared = 1;
    config.homeReserve = 1;
  }
  void begin(Plane& plane) override {
    for (int i = 0; i < plane.sockets(); ++i) {
      plane.apb(i, true, kRegHtRsv, 0x010101);
      plane.apb(i, true, kRegHtShared, 1);
    }
    plane.onFlit([this](int socket, int, bool transmit, const Flit& flit) {
      if (flit.kind() != kKindPayload || flit.pos() != 0 || flit.addr() != line_) return;
      if (!transmit && socket == 1 && flit.dest() == 1 && flit.msgClass() == kClassRsp &&
          flit.op() == kOpRetry) {
        ++retries_;
      }
      if (transmit && socket == 1 && flit.src() == 1 && flit.msgClass() == kClassReq && snooped_) {
        ++resent_;
        if (flit.op() != kOpRdOwn) badOp_ = flit.op();
      }
    });
    for (int n = 0; n < 4; ++n) {
      uint64_t x = lineAddress(0, 0x6600 + n, 0);
      uint64_t z1 = lineAddress(0, 0x6610 + 2 * n, 0), z2 = lineAddress(0, 0x6611 + 2 * n, 0);
      add([=](Plane& p) { access(p, 2, 0, OpKind::Write, x); });
      add([=](Plane& p) { access(p, 1, 0, OpKind::Read, x); });
      add([=](Plane& p) {
        line_ = x;
        retries_ = resent_ = 0;
        badOp_ = -1;
        snooped_ = false;
        p.socket(0).holdMemory(z1, true);
        p.socket(0).holdMemory(z2, true);
        access(p, 1, 1, OpKind::Read, z1);
        access(p, 1, 2, OpKind::Read, z2);
        deadline_ = p.cycle() + 6000;
        settled_ = [=](Plane& q) {
          return (q.socket(0).memoryHeld(z1) && q.socket(0).memoryHeld(z2)) || q.cycle() >= deadline_;
        };
      });
      add([=](Plane& p) {
        access(p, 1, 0, OpKind::Write, x);
        deadline_ = p.cycle() + 6000;
        settled_ = [this](Plane& q) { return retries_ > 0 || q.cycle() >= deadline_; };
      });
      add([=](Plane& p) {
        if (retries_ == 0) {
          p.errors().report(p.cycle(), "retried Upgrade: no Retry reached socket 1 for line 0x%09llx, "
                            "case not reached", (unsigned long long)x);
        }
        snooped_ = true;
        access(p, 3, 0, OpKind::Write, x);
        settled_ = [](Plane& q) { return q.socket(3).coresIdle() && q.socket(2).quiet(); };
      });
      add([=](Plane& p) {
        settled_ = nullptr;
        p.socket(0).holdMemory(z1, false);
        p.socket(0).holdMemory(z2, false);
      });
      add([=](Plane& p) {
        if (resent_ == 0) {
          p.errors().report(p.cycle(), "retried Upgrade: socket 1 sent no request for line 0x%09llx after "
                            "the SnpInv", (unsigned long long)x);
        }
        if (badOp_ >= 0) {
          p.errors().report(p.cycle(), "retried Upgrade: socket 1 resent line 0x%09llx with request op %d, "
                            "not RdOwn, after a SnpInv of the line", (unsigned long long)x, badOp_);
        }
        access(p, 0, 0, OpKind::Read, x);
        access(p, 2, 1, OpKind::Read, x);
        if (retries_ > 0 && resent_ > 0 && badOp_ < 0) ++reached_;
      });
    }
  }
  void finish(Plane&) override { std::printf("retried Upgrade: %d of 4 resent as RdOwn after Retry and SnpInv\n", reached_); }

 private:
  int reached_ = 0;
  uint64_t line_ = ~0ULL, deadline_ = 0;
  int retries_ = 0, resent_ = 0, badOp_ = -1;
  bool snooped_ = false;
};

// Upgrades that cross a SnpInv of their line on the link: two sharers
// upgrade together, or one upgrades while a third socket takes ownership,
// with the second request started 0 to 45 cycles later. An Upgrade whose copy
// was invalidated on the way must complete with GRANT_M and the current data.
class CrossedUpgrade : public Script {
 public:
  explicit CrossedUpgrade(const RunOptions& options) : rng_(options.seed, 14) {}
  void begin(Plane& plane) override {
    for (int n = 0; n < 32; ++n) {
      uint64_t x = lineAddress(0, 0x6700 + n, 0);
      seedLine(plane, x, rng_);
      int offset = 3 * (n / 2 % 16);
      add([=](Plane& p) { access(p, 3, 0, OpKind::Write, x); });
      add([=](Plane& p) {
        access(p, 1, 0, OpKind::Read, x);
        access(p, 2, 0, OpKind::Read, x);
      });
      add([=](Plane& p) {
        access(p, 1, 1, OpKind::Write, x);
        access(p, n % 2 ? 3 : 2, 1, OpKind::Write, x, offset);
      });
      add([=](Plane& p) { access(p, 0, 0, OpKind::Read, x); });
    }
  }
  void finish(Plane& plane) override {
    uint64_t withData = plane.socket(1).stats().upgradeWithData + plane.socket(2).stats().upgradeWithData;
    std::printf("crossed Upgrade: %llu Upgrades completed with GRANT_M\n", (unsigned long long)withData);
    if (withData == 0) {
      plane.errors().report(plane.cycle(), "crossed Upgrade: no Upgrade lost its copy on the way, case not reached");
    }
  }

 private:
  Rng rng_;
};

// Random reads, writes and flushes from every socket on more lines than one
// directory set holds, so that victim choices keep meeting new requests for
// lines that have just been evicted or are about to be
class SetThrash : public Scenario {
 public:
  explicit SetThrash(const RunOptions& options) : options_(options), rng_(options.seed, 13) {}
  void tune(PlaneConfig& config) override {
    config.socket.coreOutstanding = 2;
    config.socket.remoteCapacity = 64;
    config.socket.coreCapacity = 8;
  }
  void begin(Plane& plane) override {
    std::vector<uint64_t> lines;
    for (int k = 0; k < 24; ++k) {
      lines.push_back(lineAddress(0, 0x0c3 + 2048ULL * k, 0));
      seedLine(plane, lines.back(), rng_);
    }
    for (int s = 0; s < plane.sockets(); ++s) {
      for (int c = 0; c < plane.socket(s).cores(); ++c) {
        for (uint64_t n = 0; n < options_.steps; ++n) {
          uint64_t pick = rng_.below(100);
          OpKind kind = pick < 55 ? OpKind::Read : pick < 85 ? OpKind::Write : OpKind::Flush;
          access(plane, s, c, kind, lines[rng_.below(lines.size())], static_cast<int>(rng_.below(12)));
        }
      }
    }
  }
  void tick(Plane&) override {}
  bool done(Plane& plane) override { return coresIdle(plane); }

 private:
  RunOptions options_;
  Rng rng_;
};

// DR5: a tiny home tracker pool, flooded from every remote socket with
// ownership reads and write-backs of distinct lines
class DesignReview5 : public Script {
 public:
  explicit DesignReview5(const RunOptions& options) : options_(options), rng_(options.seed, 10) {}
  void tune(PlaneConfig& config) override {
    config.socket.cores = 8;
    config.socket.coreOutstanding = 8;
    config.socket.reqTags = 128;
    config.socket.remoteCapacity = 256;
    config.homeShared = 2;
    config.homeReserve = 1;
  }
  void begin(Plane& plane) override {
    for (int i = 0; i < plane.sockets(); ++i) {
      plane.apb(i, true, kRegHtRsv, 0x010101);
      plane.apb(i, true, kRegHtShared, 2);
    }
    add([](Plane& p) {
      for (int s = 1; s < p.sockets(); ++s) {
        for (int c = 0; c < 8; ++c) {
          for (int n = 0; n < 8; ++n) {
            uint64_t line = lineAddress(0, 0x7000 + s * 256 + c * 16 + n, 0);
            access(p, s, c, n % 2 ? OpKind::Read : OpKind::Write, line);
          }
          for (int n = 0; n < 8; n += 2) access(p, s, c, OpKind::Flush, lineAddress(0, 0x7000 + s * 256 + c * 16 + n, 0));
        }
      }
    });
    add([this](Plane& p) { enqueueRandomShare(p, rng_, options_.steps, 3); });
  }
  void finish(Plane& plane) override {
    std::printf("DR5: %llu Retry, %llu CreditGrant\n", (unsigned long long)plane.retries(),
                (unsigned long long)plane.creditGrants());
    if (plane.retries() == 0) plane.errors().report(plane.cycle(), "DR5: no Retry was sent, case not reached");
    if (plane.retries() != plane.creditGrants()) {
      plane.errors().report(plane.cycle(), "DR5: %llu Retry answered by %llu CreditGrant",
                            (unsigned long long)plane.retries(), (unsigned long long)plane.creditGrants());
    }
  }

 private:
  RunOptions options_;
  Rng rng_;
};

// DR11: all-to-all one-hop reads keep every link direction 85% busy.
// Busy slots alone could be filled with Retry traffic, so the useful work of
// each direction (completed reads) and its Retry and CreditGrant share are
// printed beside the figure.
class Throughput : public AllToAll {
 public:
  using AllToAll::AllToAll;
  void begin(Plane& plane) override {
    AllToAll::begin(plane);
    start_ = plane.cycle() + options_.warmup;
    stop_ = start_ + options_.window;
    mix_.reset(new TrafficMix(plane.sockets()));
    plane.onFlit([this, &plane](int socket, int link, bool transmit, const Flit& flit) {
      if (transmit && plane.cycle() >= start_ && plane.cycle() < stop_) mix_->count(socket, link, flit);
    });
    if (options_.probe) {
      probe_.reset(new ThroughputProbe(plane, start_, stop_));
      std::string error;
      if (!probe_->attach(&error)) {
        plane.errors().report(plane.cycle(), "probe: %s", error.c_str());
        probe_.reset();
        return;
      }
      plane.onSample([this]() { probe_->sample(); });
      plane.onFlit([this](int socket, int link, bool transmit, const Flit& flit) {
        probe_->flit(socket, link, transmit, flit);
      });
      for (int i = 0; i < plane.sockets(); ++i) {
        plane.socket(i).onReadDone([this, i](const Socket::ReadDone& done) { probe_->readDone(i, done.line); });
      }
    }
  }
  void tick(Plane& plane) override { plane.measure(plane.cycle() >= start_ && plane.cycle() < stop_); }
  void finish(Plane& plane) override {
    double window = static_cast<double>(stop_ - start_);
    std::printf("\nDR11 per link direction over %.0f cycles\n", window);
    std::printf("  link    busy   reads/cycle   Retry  CreditGrant\n");
    for (int i = 0; i < plane.sockets(); ++i) {
      for (int k = 0; k < plane.dimension(); ++k) {
        std::printf("  %d->%d  %5.1f%%  %11.3f  %5.2f%%  %10.2f%%\n", i, i ^ (1 << k),
                    100.0 * plane.utilization(i, k), mix_->completedReads(i, k) / window,
                    100.0 * mix_->retries(i, k) / window, 100.0 * mix_->creditGrants(i, k) / window);
      }
    }
    for (int i = 0; i < plane.sockets(); ++i) {
      for (int k = 0; k < plane.dimension(); ++k) {
        double busy = plane.utilization(i, k);
        if (busy < 0.85) {
          plane.errors().report(plane.cycle(), "DR11: link %d->%d carried payload in %.1f%% of slots, target 85%%",
                                i, i ^ (1 << k), 100.0 * busy);
        }
      }
    }
    plane.checkHeavyBanks("DR11");
    if (probe_) probe_->report();
  }

 private:
  uint64_t start_ = 0, stop_ = 0;
  std::unique_ptr<TrafficMix> mix_;
  std::unique_ptr<ThroughputProbe> probe_;
};

// Registers through APB at the top
class Registers : public Script {
 public:
  explicit Registers(const RunOptions& options) : options_(options) {}
  void begin(Plane& plane) override {
    std::ifstream table(options_.regTable);
    if (!table) {
      plane.errors().report(plane.cycle(), "regs: cannot open %s", options_.regTable.c_str());
      return;
    }
    std::string text;
    while (std::getline(table, text)) {
      if (text.empty() || text[0] == '#') continue;
      std::istringstream fields(text);
      Entry entry;
      std::string offset, mask, value;
      fields >> offset >> mask >> value >> entry.name;
      entry.offset = std::stoul(offset, nullptr, 0);
      entry.mask = std::stoul(mask, nullptr, 0);
      entry.value = value;
      entries_.push_back(entry);
    }
    add([this](Plane& p) { checkResetValues(p); });
    add([this](Plane& p) { checkErrors(p); });
    add([this](Plane& p) { checkQuiesce(p); });
    add([](Plane& p) {
      p.reset(8);
      p.run(8);
      ApbResult id = p.apb(0, false, kRegId, 0);
      if (!id.done || id.data != kIdValue) {
        p.errors().report(p.cycle(), "regs: ID read in the first cycle after reset gave 0x%08x", id.data);
      }
    });
  }

 private:
  struct Entry {
    uint32_t offset, mask;
    std::string value, name;
  };

  static uint32_t strapValue(const std::string& kind, int socket, int dim, int half) {
    int table = -1, set = 0;
    if (kind == "strap") return socket | (dim << 4) | (half << 8);
    if (kind == "link_en") return (1u << dim) - 1;
    if (kind.rfind("route_own_s", 0) == 0) {
      table = socket;
      set = kind.back() - '0';
    }
    if (kind.rfind("route_nbr", 0) == 0) {
      table = socket ^ (1 << (kind[9] - '0'));
      set = kind.back() - '0';
    }
    if (table < 0) return 0;
    uint32_t word = 0;
    for (int dest = 0; dest < 8; ++dest) {
      int diff = table ^ dest;
      // Set 1 entries name set 1 as the next set: nothing returns to set 0
      uint32_t entry = static_cast<uint32_t>(diff ? __builtin_ctz(diff) : 3) | (set ? 4u : 0u);
      word |= entry << (3 * dest);
    }
    return word;
  }

  void checkResetValues(Plane& p) {
    for (int i = 0; i < p.sockets(); ++i) {
      for (const Entry& entry : entries_) {
        uint32_t expected = isdigit(entry.value[0]) ? std::stoul(entry.value, nullptr, 0)
                                                    : strapValue(entry.value, i, p.dimension(), 0);
        ApbResult r = p.apb(i, false, entry.offset, 0);
        if (!r.done) return;
        if (r.error || (r.data & entry.mask) != expected) {
          p.errors().report(p.cycle(), "regs: socket %d %s (0x%03x) reads 0x%08x%s, reset value 0x%08x", i,
                            entry.name.c_str(), entry.offset, r.data & entry.mask, r.error ? " with PSLVERR" : "",
                            expected);
        }
      }
    }
  }

  void checkErrors(Plane& p) {
    for (uint32_t addr : {0x04cu, 0x0a0u, 0x118u, 0x200u, 0xffcu, 0x002u}) {
      ApbResult r = p.apb(0, false, addr, 0);
      if (r.done && !r.error) p.errors().report(p.cycle(), "regs: read of unmapped 0x%03x gave no PSLVERR", addr);
      r = p.apb(0, true, addr, 0xffffffff);
      if (r.done && !r.error) p.errors().report(p.cycle(), "regs: write of unmapped 0x%03x gave no PSLVERR", addr);
    }
    uint32_t before = p.apb(0, false, kRegRouteOwn, 0).data;
    ApbResult w = p.apb(0, true, kRegRouteOwn, before ^ 0x7);
    if (w.done && !w.error) p.errors().report(p.cycle(), "regs: route table write outside quiesce gave no PSLVERR");
    uint32_t after = p.apb(0, false, kRegRouteOwn, 0).data;
    if (after != before) p.errors().report(p.cycle(), "regs: refused route table write changed it");

    // Read-write field and byte strobes
    ApbResult r = p.apb(0, true, 0x034, 0x1234, 0x1);
    r = p.apb(0, false, 0x034, 0);
    if (r.done && (r.data & 0x1fff) != 0x34) {
      p.errors().report(p.cycle(), "regs: PUSH_DELAY_MIN written 0x34 through byte 0 reads 0x%04x", r.data);
    }
    p.apb(0, true, 0x034, 0x40);
  }

  void checkQuiesce(Plane& p) {
    for (int i = 0; i < p.sockets(); ++i) p.apb(i, true, kRegCtrl, 0x3);
    bool quiesced = false;
    for (int poll = 0; poll < 100 && !quiesced; ++poll) {
      ApbResult r = p.apb(0, false, kRegStatus, 0);
      if (!r.done) break;
      quiesced = r.data & 1;
    }
    if (!quiesced) {
      p.errors().report(p.cycle(), "regs: STATUS.QUIESCED never set after the quiesce request");
    } else {
      uint32_t own = p.apb(0, false, kRegRouteOwn, 0).data;
      ApbResult w = p.apb(0, true, kRegRouteOwn, own);
      if (w.error) p.errors().report(p.cycle(), "regs: route table write refused while quiesced");
    }
    for (int i = 0; i < p.sockets(); ++i) p.apb(i, true, kRegCtrl, 0x2);
  }

  RunOptions options_;
  std::vector<Entry> entries_;
};


// A home's SnpInv of a line in the consumer's push buffer against the
// consumer's own RdOwn of the line. The RdOwn leaves the socket a little
// earlier or later on every line, so that the requester tracker takes the
// snoop before, in and after the cycle in which it allocates the RdOwn. A
// snoop that the tracker takes after the allocation must find the line gone
// and answer without PUSHED, an answer that leaves before the allocation
// must carry PUSHED, and either way the unread line counts once in
// PUSH_UNREAD.
class PushSnoopRace : public PushScript {
 public:
  void begin(Plane& plane) override {
    PushScript::begin(plane);
    if (!plane.trackerPorts().attached()) {
      plane.errors().report(plane.cycle(), "push-snoop race: the tracker ports are not visible in this build");
      return;
    }
    plane.onFlit([this, &plane](int socket, int, bool transmit, const Flit& flit) { watch(plane, socket, transmit, flit); });
    for (int n = 0; n < kLines; ++n) lines_.push_back(lineAddress(0, 0x7100 + n, 0));
    train(lines_, 0, kConsumer, true, 3000);

    // Every line waits unread in the push buffer, and nothing more is armed
    add([this](Plane& p) {
      for (uint64_t line : lines_) {
        if (!needPush(p, line, "push-snoop race")) return;
      }
      p.setPush(false);
    });
    for (int n = 0; n < kLines; ++n) {
      add([this, n](Plane& p) {
        Race& race = races_[n];
        race.line = lines_[n];
        race.delay = n < kSteps ? kFirstDelay + n : kFirstDelay + kSteps + 8 * (n - kSteps + 1);
        race.begin = p.cycle();
        unreadBefore_ = p.apb(kConsumer, false, kRegPushUnread, 0).data;
        usedBefore_ = p.apb(kConsumer, false, kRegPushUsed, 0).data;
        current_ = n;
        access(p, 0, n % 4, OpKind::Write, race.line);
      });
      add([this, n](Plane& p) {
        current_ = -1;
        judge(p, races_[n], p.apb(kConsumer, false, kRegPushUnread, 0).data - unreadBefore_,
              p.apb(kConsumer, false, kRegPushUsed, 0).data - usedBefore_);
      });
    }
  }

  void react(Plane& plane) override {
    if (current_ < 0) return;
    Race& race = races_[current_];
    uint64_t accepted = plane.socket(kConsumer).requestAcceptedAt();
    if (race.issued && !race.accepted && accepted > race.begin) race.accepted = accepted;
  }

  void finish(Plane& plane) override {
    int before = 0, same = 0, after = 0, early = 0, pushed = 0;
    for (const Race& race : races_) {
      if (!race.snoopTaken || !race.allocated || !race.answered) continue;
      long gap = static_cast<long>(race.snoopTaken) - static_cast<long>(race.allocated);
      before += gap < 0;
      same += gap == 0;
      after += gap > 0;
      early += race.answered < race.allocated;
      pushed += (race.flags & kFlagPushed) != 0;
    }
    std::printf("push-snoop race: the tracker took the SnpInv before the RdOwn's allocation on %d lines (%d answered "
                "before it), in its cycle on %d and after it on %d; %d answers carried PUSHED\n",
                before, early, same, after, pushed);
    if (!before || !same || !after || !early) {
      plane.errors().report(plane.cycle(), "push-snoop race: the snoop did not reach the tracker before, in and after "
                            "the RdOwn's allocation cycle, or no answer left before it, case not reached");
    }
  }

 private:
  // Delays of 8 to 33 cycles move the snoop across the allocation one cycle
  // at a time, and four more, 8 apart, let the answer leave before it
  static constexpr int kLines = 30;
  static constexpr int kSteps = 26;
  static constexpr int kConsumer = 1;
  static constexpr int kFirstDelay = 8;
  static constexpr int kFlagPushed = 4, kFlagUsed = 2;

  struct Race {
    uint64_t line = 0;
    int delay = 0;
    uint64_t begin = 0, snoopSent = 0, snoopArrived = 0, accepted = 0, answered = 0;
    uint64_t snoopTaken = 0, allocated = 0;
    int flags = 0;
    bool issued = false;
  };

  // The SnpInv leaving the home starts the consumer's RdOwn, and the
  // consumer's answer ends the race
  void watch(Plane& plane, int socket, bool transmit, const Flit& flit) {
    if (current_ < 0 || flit.kind() != kKindPayload || flit.pos() != 0) return;
    Race& race = races_[current_];
    if (flit.addr() != race.line) return;
    bool snoop = flit.msgClass() == kClassSnp && flit.op() == kOpSnpInv && flit.dest() == kConsumer;
    if (snoop && transmit && socket == 0 && !race.issued) {
      race.issued = true;
      race.snoopSent = plane.cycle();
      access(plane, kConsumer, 0, OpKind::Write, race.line, race.delay);
    } else if (snoop && !transmit && socket == kConsumer && !race.snoopArrived) {
      race.snoopArrived = plane.cycle();
    }
    bool answer = (flit.msgClass() == kClassRsp && flit.op() == kOpSnpRsp) ||
                  (flit.msgClass() == kClassDat && flit.op() == kOpSnpRspData);
    if (answer && transmit && socket == kConsumer && !race.answered) {
      race.answered = plane.cycle();
      race.flags = flit.flags();
    }
  }

  void judge(Plane& p, Race& race, uint64_t unread, uint64_t used) {
    uint64_t allocated = p.trackerPorts().allocatedAt(kConsumer, race.line);
    uint64_t taken = p.trackerPorts().snoopTakenAt(kConsumer, race.line);
    race.allocated = allocated > race.begin ? allocated : 0;
    race.snoopTaken = taken > race.begin ? taken : 0;
    bool pushed = race.flags & kFlagPushed;
    std::printf("push-snoop race: line 0x%09llx, RdOwn %2d cycles after the SnpInv left: s_req taken %llu, "
                "allocated %llu; SnpInv on the link %llu, taken %llu (%+ld); answer %llu with%s PUSHED; "
                "PUSH_UNREAD +%llu\n",
                (unsigned long long)race.line, race.delay, (unsigned long long)race.accepted,
                (unsigned long long)race.allocated, (unsigned long long)race.snoopArrived,
                (unsigned long long)race.snoopTaken,
                static_cast<long>(race.snoopTaken) - static_cast<long>(race.allocated),
                (unsigned long long)race.answered, pushed ? "" : "out", (unsigned long long)unread);
    if (!race.issued || !race.accepted || !race.allocated || !race.snoopTaken || !race.answered) {
      p.errors().report(p.cycle(), "push-snoop race: line 0x%09llx: the SnpInv, the RdOwn or the answer was not seen",
                        (unsigned long long)race.line);
      return;
    }
    if (race.answered < race.allocated && !pushed) {
      p.errors().report(p.cycle(), "push-snoop race: line 0x%09llx: the SnpInv was answered at cycle %llu without "
                        "PUSHED, before the RdOwn that drops the unread line was allocated at cycle %llu",
                        (unsigned long long)race.line, (unsigned long long)race.answered,
                        (unsigned long long)race.allocated);
    }
    if (race.snoopTaken > race.allocated && pushed) {
      p.errors().report(p.cycle(), "push-snoop race: line 0x%09llx: the SnpInv taken at cycle %llu was answered with "
                        "PUSHED, but the RdOwn allocated at cycle %llu had dropped the line",
                        (unsigned long long)race.line, (unsigned long long)race.snoopTaken,
                        (unsigned long long)race.allocated);
    }
    if (race.flags & kFlagUsed) {
      p.errors().report(p.cycle(), "push-snoop race: line 0x%09llx: the answer says the unread line was used",
                        (unsigned long long)race.line);
    }
    if (unread != 1 || used != 0) {
      p.errors().report(p.cycle(), "push-snoop race: line 0x%09llx: PUSH_UNREAD rose by %llu and PUSH_USED by %llu, "
                        "expected 1 and 0", (unsigned long long)race.line, (unsigned long long)unread,
                        (unsigned long long)used);
    }
  }

  std::vector<uint64_t> lines_;
  Race races_[kLines];
  int current_ = -1;
  uint64_t unreadBefore_ = 0, usedBefore_ = 0;
};

}  // namespace

std::unique_ptr<Scenario> makeScenario(const RunOptions& options, std::string* error) {
  const std::string& name = options.scenario;
  if (name.empty()) {
    if (options.workload == "random-share") return std::unique_ptr<Scenario>(new RandomShare(options));
    if (options.workload == "halo") return std::unique_ptr<Scenario>(new Halo(options, Halo::Pattern::kFixed));
    if (options.workload == "halo-shift") return std::unique_ptr<Scenario>(new Halo(options, Halo::Pattern::kShift));
    if (options.workload == "halo-skip") return std::unique_ptr<Scenario>(new Halo(options, Halo::Pattern::kSkip));
    if (options.workload == "halo-quiet") return std::unique_ptr<Scenario>(new Halo(options, Halo::Pattern::kQuiet));
    if (options.workload == "migratory") return std::unique_ptr<Scenario>(new Migratory(options));
    if (options.workload == "all-to-all") return std::unique_ptr<Scenario>(new AllToAll(options));
    if (options.workload == "idle-after-burst") return std::unique_ptr<Scenario>(new IdleAfterBurst(options));
    if (options.workload == "idle-after-push") {
      return std::unique_ptr<Scenario>(new IdleAfterBurst(options, IdleAfterBurst::Tail::kArmedAcross));
    }
    if (options.workload == "idle-after-read") {
      return std::unique_ptr<Scenario>(new IdleAfterBurst(options, IdleAfterBurst::Tail::kReadFirst));
    }
    if (options.workload == "idle-after-armed") {
      return std::unique_ptr<Scenario>(new IdleAfterBurst(options, IdleAfterBurst::Tail::kArmedIdle));
    }
    *error = "unknown workload '" + options.workload +
             "' (random-share, halo, halo-shift, halo-skip, halo-quiet, migratory, all-to-all, idle-after-burst, "
             "idle-after-push, idle-after-read, idle-after-armed)";
    return nullptr;
  }
  if (name == "plane2") return std::unique_ptr<Scenario>(new PlaneTwo(options));
  if (name == "reset") return std::unique_ptr<Scenario>(new ResetScenario(options));
  if (name == "latency") return std::unique_ptr<Scenario>(new Latency());
  if (name == "dr1") return std::unique_ptr<Scenario>(new DesignReview1());
  if (name == "dr2") return std::unique_ptr<Scenario>(new DesignReview2());
  if (name == "dr3") return std::unique_ptr<Scenario>(new DesignReview3());
  if (name == "dr4") return std::unique_ptr<Scenario>(new DesignReview4());
  if (name == "dr5") return std::unique_ptr<Scenario>(new DesignReview5(options));
  if (name == "dr11") return std::unique_ptr<Scenario>(new Throughput(options));
  if (name == "r1") return std::unique_ptr<Scenario>(new RaceWriteBack(options, false));
  if (name == "r2-upgrade") return std::unique_ptr<Scenario>(new CrossedUpgrade(options));
  if (name == "model-fix-a") return std::unique_ptr<Scenario>(new RaceWriteBack(options, true));
  if (name == "model-fix-b") return std::unique_ptr<Scenario>(new RetriedUpgrade());
  if (name == "model-pipeline") return std::unique_ptr<Scenario>(new SetThrash(options));
  if (name == "r3") return std::unique_ptr<Scenario>(new RaceVictim(options));
  if (name == "regs") return std::unique_ptr<Scenario>(new Registers(options));
  if (name == "push-read-race") return std::unique_ptr<Scenario>(new PushReadRace());
  if (name == "push-late") return std::unique_ptr<Scenario>(new PushLate(options));
  if (name == "push-reown") return std::unique_ptr<Scenario>(new ProducerReown());
  if (name == "push-backinv") return std::unique_ptr<Scenario>(new ArmedBackInvalidation());
  if (name == "push-full") return std::unique_ptr<Scenario>(new FullPushBuffer());
  if (name == "dr8") return std::unique_ptr<Scenario>(new QuiesceArmed());
  if (name == "dr12") return std::unique_ptr<Scenario>(new ThrottleShare(options));
  if (name == "dr13") return std::unique_ptr<Scenario>(new ArmedThroughIdle());
  if (name == "armed-idle") return std::unique_ptr<Scenario>(new ArmedAcrossIdle());
  if (name == "armed-read-idle") return std::unique_ptr<Scenario>(new ArmedReadBeforeIdle());
  if (name == "r2-push") return std::unique_ptr<Scenario>(new PushUpgradeCross());
  if (name == "r4") return std::unique_ptr<Scenario>(new PushMeetsOwnRequest());
  if (name == "push-snoop-race") return std::unique_ptr<Scenario>(new PushSnoopRace());
  if (name == "err-rsp") return std::unique_ptr<Scenario>(new WrongRoute(options));
  if (name == "quiesce-init") return std::unique_ptr<Scenario>(new QuiesceAtInit(options));
  if (name == "snoop-shared") return std::unique_ptr<Scenario>(new CleanOwnerSnoop(options));
  *error = "unknown scenario '" + name + "'";
  return nullptr;
}

}  // namespace glc
