// Socket port, reset and home tracker pool scenarios
#include "scenarios_port.h"

#include <algorithm>
#include <functional>
#include <string>
#include <vector>

namespace glc {

namespace {

void access(Plane& plane, int socket, int core, OpKind kind, uint64_t line, int delay = 0) {
  plane.socket(socket).enqueue(core, CoreOp{kind, line, delay});
}

// A script that ends when its steps say so, or at once on stop()
class Steps : public Script {
 public:
  bool done(Plane&) override { return next_ >= steps_.size() && finished_; }

 protected:
  void stop() {
    next_ = steps_.size();
    finished_ = true;
  }
  void last() {
    add([this](Plane&) { finished_ = true; });
  }

  bool finished_ = false;
};

// Socket 1 holds lines A and B in M, C in S and W in M, all homed at
// socket 0, whose cores then write A, read B and write C, so that the home
// snoops socket 1 three times. Socket 1 parks the three answers and presents
// them together with a WriteBack of W: SNP_I_DATA, SNP_I and SNP_S_DATA on
// s_rsp, both snoop lines on lane 0 with the WriteBack's beats behind them,
// and the WriteBack's s_req zero to two cycles after the answers. Socket 1
// takes m_* in 80% of the cycles. Every round must end, every answer and
// the WriteBack accepted and every transaction complete, within the
// transaction bound.
class PortDeadlock : public Steps {
 public:
  explicit PortDeadlock(const RunOptions& options) : rng_(options.seed, 41) {}
  void tune(PlaneConfig& config) override { config.socket.readyLow = 0.2; }
  void begin(Plane& plane) override {
    plane.socket(kSnooped).tracePort(true);
    plane.onSample([this, &plane]() { watchSnoops(plane); });
    for (int round = 0; round < kRounds; ++round) {
      add([this, round](Plane& p) { hold(p, round); });
      add([this, round](Plane& p) { snoop(p, round); });
      add([this, round](Plane& p) { judge(p, round); });
    }
    last();
    (void)plane;
  }
  void finish(Plane& plane) override {
    int reached = 0;
    for (const Socket::ParkRelease& release : plane.socket(kSnooped).parkReleases()) reached += pattern(release);
    std::printf("port-deadlock: %d of %d rounds presented three answers and the WriteBack together\n", reached,
                kRounds);
    if (!reached) plane.errors().report(plane.cycle(), "port-deadlock: no round reached the pattern, case not reached");
  }

 private:
  static constexpr int kRounds = 6;
  static constexpr int kSnooped = 1;

  uint64_t line(Plane& plane, int round, int which) const {
    return lineAddress(0, 0x5100 + 16 * round + which, plane.config().socket.half);
  }

  void hold(Plane& plane, int round) {
    for (int which = 0; which < 4; ++which) seedLine(plane, line(plane, round, which), rng_);
    access(plane, kSnooped, 0, OpKind::Write, line(plane, round, 0));
    access(plane, kSnooped, 1, OpKind::Write, line(plane, round, 1));
    access(plane, kSnooped, 2, OpKind::Read, line(plane, round, 2));
    access(plane, kSnooped, 3, OpKind::Write, line(plane, round, 3));
  }

  void snoop(Plane& plane, int round) {
    Socket& snooped = plane.socket(kSnooped);
    Mesi want[4] = {Mesi::M, Mesi::M, Mesi::S, Mesi::M};
    for (int which = 0; which < 4; ++which) {
      if (snooped.socketState(line(plane, round, which)) != want[which]) {
        plane.errors().report(plane.cycle(), "port-deadlock: round %d: socket %d does not hold line 0x%09llx as "
                              "set up, case not reached", round, kSnooped,
                              (unsigned long long)line(plane, round, which));
        stop();
        return;
      }
    }
    releases_ = snooped.parkReleases().size();
    snooped.parkSnoopAnswers(3, line(plane, round, 3), round % 3);
    access(plane, 0, 0, OpKind::Write, line(plane, round, 0));
    access(plane, 0, 1, OpKind::Read, line(plane, round, 1));
    access(plane, 0, 2, OpKind::Write, line(plane, round, 2));
    startedAt_ = plane.cycle();
    draining_ = true;
    round_ = round;
  }

  void judge(Plane& plane, int round) {
    draining_ = false;
    const auto& releases = plane.socket(kSnooped).parkReleases();
    if (releases.size() == releases_) {
      plane.errors().report(plane.cycle(), "port-deadlock: round %d: socket %d never presented its parked answers",
                            round, kSnooped);
      return;
    }
    const Socket::ParkRelease& release = releases.back();
    std::printf("port-deadlock: round %d: %d answers (%d with data) and WriteBack tag %d presented at cycle %llu, "
                "s_req %d cycles later, all done %llu cycles after the snoops began\n",
                round, release.answers, release.withData, release.writeBackTag, (unsigned long long)release.cycle,
                round % 3, (unsigned long long)(plane.cycle() - startedAt_));
    if (!pattern(release)) std::printf("port-deadlock: round %d did not reach the pattern\n", round);
  }

  static bool pattern(const Socket::ParkRelease& release) {
    return release.answers == 3 && release.withData == 2 && release.writeBackTag >= 0;
  }

  // The snoops that socket 1 takes, printed beside its own transfers
  void watchSnoops(Plane& plane) {
    const Vglc_top& top = plane.top(kSnooped);
    if (!draining_ || !top.m_snp_valid || !top.m_snp_ready) return;
    std::printf("cycle %llu: socket %d took m_snp %s tag %d of 0x%09llx\n", (unsigned long long)plane.cycle(),
                kSnooped, top.m_snp_op == kMsnpInv ? "SnpInv" : "SnpShared", top.m_snp_tag,
                (unsigned long long)top.m_snp_addr);
  }

  // A round that does not drain within the bound has wedged
  void react(Plane& plane) override {
    if (!draining_ || reported_ || plane.cycle() <= startedAt_ + plane.config().txnBound) return;
    reported_ = true;
    plane.errors().report(plane.cycle(), "port-deadlock: round %d: the snoop answers and the WriteBack did not all "
                          "leave within the transaction bound of %llu cycles; %s; %s",
                          round_, (unsigned long long)plane.config().txnBound,
                          plane.socket(kSnooped).describePort().c_str(),
                          plane.socket(kSnooped).describeOutstanding().c_str());
  }

  Rng rng_;
  size_t releases_ = 0;
  uint64_t startedAt_ = 0;
  bool draining_ = false, reported_ = false;
  int round_ = 0;
};

// A WriteBack on the tag of a read that a push served. Socket 1 is the home
// of lines X and Y, and its writes of X are trained to push X to socket 0,
// which holds Y in M and hands out its freed tags first. Socket 1 writes X,
// and when the push takes its copy from the home socket (m_req RD_SHARED),
// socket 0 reads X, so that PushData meets the read on its way to the home.
// As soon as the read has completed, socket 0 flushes Y, whose WriteBack
// takes the read's tag while the home's DataS for the read is still to come.
// s_req may not accept the WriteBack before that DataS has arrived at the
// bridge, and memory must then hold Y's own data.
class PushTagWriteBack : public Steps {
 public:
  explicit PushTagWriteBack(const RunOptions& options) : rng_(options.seed, 43) {}
  void begin(Plane& plane) override {
    Socket& reader = plane.socket(kReader);
    reader.preferFreedTags(true);
    reader.onRequestAccepted([this](int op, uint64_t line, int tag, uint64_t cycle) {
      if (!armed_) return;
      if (op == kSreqRdShared && line == x_) {
        readTag_ = tag;
        readAt_ = cycle;
      } else if (op == kSreqWriteBack && line == y_) {
        writeBackTag_ = tag;
        writeBackAt_ = cycle;
      }
    });
    reader.onReadDone([this, &plane](const Socket::ReadDone& done) {
      if (!armed_ || done.line != x_ || done.op != kSreqRdShared || servedAt_) return;
      if (plane.ref().pushCounts().racedReads <= racedBefore_) return;
      servedAt_ = plane.cycle();
      access(plane, kReader, 1, OpKind::Flush, y_);
    });
    plane.onFlit([this, &plane](int socket, int, bool transmit, const Flit& flit) {
      if (!armed_ || socket != kReader || flit.kind() != kKindPayload) return;
      bool good = flit.computeCrc() == flit.crcField();
      if (!transmit && good && flit.dest() == kReader && flit.msgClass() == kClassDat && flit.op() == kOpDataS &&
          flit.pos() == 1 && readTag_ >= 0 && flit.tag() == readTag_ && !dataAt_) {
        dataAt_ = plane.cycle();
      }
      if (transmit && flit.msgClass() == kClassRsp && flit.op() == kOpPushAck && flit.addr() == x_) {
        ackFlags_ = flit.flags();
        acked_ = true;
      }
    });

    int half = plane.config().socket.half;
    for (int round = 0; round < kRounds; ++round) {
      uint64_t x = lineAddress(kHome, 0x5800 + round, half);
      uint64_t y = lineAddress(kHome, 0x5900 + round, half);
      add([this, x, y](Plane& p) {
        seedLine(p, x, rng_);
        seedLine(p, y, rng_);
      });
      for (int n = 0; n < 4; ++n) {
        add([x](Plane& p) { access(p, kHome, 0, OpKind::Write, x); });
        add([x](Plane& p) { access(p, kReader, 0, OpKind::Read, x); });
      }
      add([y](Plane& p) { access(p, kReader, 1, OpKind::Write, y); });
      add([this, x, y, round](Plane& p) {
        x_ = x;
        y_ = y;
        delay_ = 4 * round;
        readTag_ = writeBackTag_ = -1;
        readAt_ = writeBackAt_ = servedAt_ = dataAt_ = 0;
        ackFlags_ = 0;
        acked_ = false;
        armed_ = true;
        watching_ = true;
        access(p, kHome, 0, OpKind::Write, x);
      });
      pause(300);
      add([this, round](Plane& p) { judge(p, round); });
    }
    last();
  }
  void finish(Plane& plane) override {
    std::printf("push-tag-wb: %d of %d rounds presented the WriteBack on the tag of a push-served read before the "
                "home's DataS\n", reached_, kRounds);
    if (!reached_) {
      plane.errors().report(plane.cycle(), "push-tag-wb: no round presented the WriteBack before the DataS, case not "
                            "reached");
    }
  }

 private:
  static constexpr int kRounds = 4;
  static constexpr int kReader = 0, kHome = 1;

  void react(Plane& plane) override {
    const Presented& request = plane.socket(kHome).presented(kChMreq);
    if (!watching_ || !request.valid || request.line != x_ || request.op != kMreqRdShared) return;
    watching_ = false;
    racedBefore_ = plane.ref().pushCounts().racedReads;
    access(plane, kReader, 0, OpKind::Read, x_, delay_);
  }

  void judge(Plane& plane, int round) {
    armed_ = false;
    std::printf("push-tag-wb: round %d: read tag %d accepted at %llu, served by the push at %llu, PushAck flags %d, "
                "WriteBack tag %d accepted at %llu, the home's DataS at %llu\n",
                round, readTag_, (unsigned long long)readAt_, (unsigned long long)servedAt_, ackFlags_,
                writeBackTag_, (unsigned long long)writeBackAt_, (unsigned long long)dataAt_);
    uint64_t stamp = plane.socket(kHome).memoryStamp(y_), latest = plane.ref().latest(y_);
    if (stamp != latest) {
      plane.errors().report(plane.cycle(), "push-tag-wb: round %d: memory of line 0x%09llx holds version %016llx after "
                            "its WriteBack, the line's latest is %016llx", round, (unsigned long long)y_,
                            (unsigned long long)stamp, (unsigned long long)latest);
    }
    if (!servedAt_ || readTag_ < 0) {
      std::printf("push-tag-wb: round %d: the push did not serve the read, case not reached in this round\n", round);
      return;
    }
    if (!acked_ || (ackFlags_ & (kFlagKept | kFlagLate)) != (kFlagKept | kFlagLate)) {
      plane.errors().report(plane.cycle(), "push-tag-wb: round %d: the push served the read, but its PushAck %s", round,
                            acked_ ? "lacks KEPT or LATE" : "was never sent");
    }
    if (!dataAt_) {
      plane.errors().report(plane.cycle(), "push-tag-wb: round %d: the home's DataS for the push-served read with tag "
                            "%d never reached socket %d", round, readTag_, kReader);
      return;
    }
    if (writeBackTag_ != readTag_ || dataAt_ < servedAt_) {
      std::printf("push-tag-wb: round %d: the WriteBack was not presented on the read's tag before the DataS, case not "
                  "reached in this round\n", round);
      return;
    }
    ++reached_;
    if (writeBackAt_ <= dataAt_) {
      plane.errors().report(writeBackAt_, "push-tag-wb: round %d: s_req accepted WRITE_BACK tag %d of line 0x%09llx "
                            "%llu cycles before the home's DataS for the push-served read with that tag arrived "
                            "(cycle %llu)", round, writeBackTag_, (unsigned long long)y_,
                            (unsigned long long)(dataAt_ - writeBackAt_), (unsigned long long)dataAt_);
    }
  }

  Rng rng_;
  uint64_t x_ = 0, y_ = 0;
  int delay_ = 0;
  bool armed_ = false, watching_ = false, acked_ = false;
  int readTag_ = -1, writeBackTag_ = -1, ackFlags_ = 0, reached_ = 0;
  uint64_t readAt_ = 0, writeBackAt_ = 0, servedAt_ = 0, dataAt_ = 0, racedBefore_ = 0;
};

// Resets of one to eight cycles in random traffic, rst_n falling between
// two edges. In every reset cycle the sockets offer on every s_* channel
// and take every m_* channel, and the plane's port check applies from the
// first of them, the power-up reset included. New traffic starts after
// each reset, and the last must finish with every check on.
class ResetFirstCycle : public Scenario {
 public:
  explicit ResetFirstCycle(const RunOptions& options) : rng_(options.seed, 47) {}
  void tune(PlaneConfig& config) override {
    config.offerInReset = true;
  }
  void begin(Plane& plane) override {
    randomShare(plane, rng_, kOpsPerCore, 3, 40, 0x20000);
    resetAt_ = plane.cycle() + 400 + rng_.below(600);
  }
  void tick(Plane& plane) override {
    if (resets_ >= kResets || plane.cycle() < resetAt_) return;
    if (plane.quiet()) {
      randomShare(plane, rng_, kOpsPerCore, 3, 40, 0x20000);
      resetAt_ = plane.cycle() + 100 + rng_.below(200);
      return;
    }
    int length = resets_ == 0 ? 1 : resets_ == 1 ? 8 : 1 + static_cast<int>(rng_.below(8));
    std::printf("reset-first: plane reset of %d cycle%s in traffic at cycle %llu\n", length, length == 1 ? "" : "s",
                (unsigned long long)plane.cycle());
    plane.reset(length);
    plane.run(length);
    ++resets_;
    randomShare(plane, rng_, kOpsPerCore, 3, 40, 0x20000);
    resetAt_ = plane.cycle() + 400 + rng_.below(600);
  }
  bool done(Plane& plane) override { return resets_ >= kResets && coresIdle(plane); }
  void finish(Plane& plane) override {
    std::printf("reset-first: %d resets in traffic\n", resets_);
    if (resets_ < kResets) {
      plane.errors().report(plane.cycle(), "reset-first: %d of %d resets, case not reached", resets_, kResets);
    }
  }

 private:
  static constexpr int kResets = 6;
  static constexpr int kOpsPerCore = 12;

  Rng rng_;
  uint64_t resetAt_ = 0;
  int resets_ = 0;
};

// HT_RSV and HT_SHARED rewritten in traffic. Random sharing with the push
// threshold at 0, so that pushes are armed all the time, and every 100 to
// 260 cycles the instance with the most home tracker entries in use, at
// least 4, gets a new value in one of the two registers. The values keep
// the reservations of eight sources and the pool within the tracker's
// entries. The bound checkers built into the harness must stay quiet and
// every other check of the run must hold.
class HomeSplit : public Scenario {
 public:
  HomeSplit(std::unique_ptr<Scenario> base, uint64_t seed) : base_(std::move(base)), rng_(seed, 53) {}
  void tune(PlaneConfig& config) override {
    base_->tune(config);
    config.socket.coreOutstanding = 4;
    config.homeShared = kSharedLeast;
    config.homeReserve = 1;
  }
  void begin(Plane& plane) override {
    for (int i = 0; i < plane.sockets(); ++i) plane.apb(i, true, kRegPushCfg, 0x00802000);
    base_->begin(plane);
    for (int i = 0; i < plane.sockets(); ++i) {
      reserve_.push_back(plane.apb(i, false, kRegHtRsv, 0).data);
      shared_.push_back(plane.apb(i, false, kRegHtShared, 0).data);
    }
    writeAt_ = plane.cycle() + 200;
  }
  void tick(Plane& plane) override {
    base_->tick(plane);
    if (plane.cycle() < writeAt_ || base_->done(plane)) return;
    int i = 0, busy = 0;
    for (int s = 0; s < plane.sockets(); ++s) {
      int entries = plane.htBusy(s);
      if (entries > busy) {
        i = s;
        busy = entries;
      }
    }
    if (busy < kBusyLeast) return;
    writeAt_ = plane.cycle() + 100 + rng_.below(160);
    bool reserve = rng_.chance(0.5);
    uint32_t value = reserve ? pickReserve(shared_[i]) : pickShared(reserve_[i]);
    (reserve ? reserve_ : shared_)[i] = value;
    std::printf("ht-split: cycle %llu: socket %d %s 0x%05x with %d home tracker entries in use\n",
                (unsigned long long)plane.cycle(), i, reserve ? "HT_RSV" : "HT_SHARED", value, busy);
    plane.apb(i, true, reserve ? kRegHtRsv : kRegHtShared, value);
    ++writes_;
    mostBusy_ = std::max(mostBusy_, busy);
  }
  bool done(Plane& plane) override { return base_->done(plane); }
  void finish(Plane& plane) override {
    base_->finish(plane);
    std::printf("ht-split: %d writes of HT_RSV or HT_SHARED with 4 or more home tracker entries in use (up to %d), "
                "%llu pushes issued\n", writes_, mostBusy_, (unsigned long long)plane.pushesIssued());
    if (writes_ < kWritesLeast || !plane.pushesIssued()) {
      plane.errors().report(plane.cycle(), "ht-split: %d writes in traffic and %llu pushes, fewer than %d writes or no "
                            "push, case not reached", writes_, (unsigned long long)plane.pushesIssued(), kWritesLeast);
    }
  }

 private:
#ifdef GLC_PNR_SIZE
  static constexpr uint32_t kEntries = 64, kPushReset = 4;
#else
  static constexpr uint32_t kEntries = 256, kPushReset = 8;
#endif
  static constexpr uint32_t kSharedLeast = 8;
  static constexpr int kBusyLeast = 4, kWritesLeast = 20;

  static uint32_t used(uint32_t reserve) {
    return 8 * (reserve & 0xf) + ((reserve >> 8) & 0xf) + ((reserve >> 16) & 0xf);
  }

  uint32_t pickReserve(uint32_t shared) {
    static const uint32_t socks[] = {1, 2, 3, 4};
    static const uint32_t others[] = {1, 2, kPushReset / 2, kPushReset};
    uint32_t value = 0x00010101;
    for (int attempt = 0; attempt < 8; ++attempt) {
      uint32_t sock = socks[rng_.below(4)], push = others[rng_.below(4)], evict = others[rng_.below(4)];
      uint32_t candidate = sock | (push << 8) | (evict << 16);
      if (used(candidate) + shared <= kEntries) return candidate;
    }
    return value;
  }

  uint32_t pickShared(uint32_t reserve) {
    uint32_t room = kEntries - used(reserve);
    uint32_t choices[] = {room, room / 2, room / 4, kSharedLeast + static_cast<uint32_t>(rng_.below(room - kSharedLeast + 1))};
    return std::max(kSharedLeast, choices[rng_.below(4)]);
  }

  std::unique_ptr<Scenario> base_;
  Rng rng_;
  std::vector<uint32_t> reserve_, shared_;
  uint64_t writeAt_ = 0;
  int writes_ = 0, mostBusy_ = 0;
};

}  // namespace

std::unique_ptr<Scenario> makePortScenario(const RunOptions& options) {
  const std::string& name = options.scenario;
  if (name == "port-deadlock") return std::unique_ptr<Scenario>(new PortDeadlock(options));
  if (name == "push-tag-wb") return std::unique_ptr<Scenario>(new PushTagWriteBack(options));
  if (name == "reset-first") return std::unique_ptr<Scenario>(new ResetFirstCycle(options));
  if (name == "ht-split") {
    RunOptions base = options;
    base.scenario.clear();
    base.workload = "random-share";
    std::string error;
    std::unique_ptr<Scenario> workload = makeScenario(base, &error);
    if (!workload) return nullptr;
    return std::unique_ptr<Scenario>(new HomeSplit(std::move(workload), options.seed));
  }
  return nullptr;
}

}  // namespace glc
