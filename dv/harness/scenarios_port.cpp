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

// An Upgrade sent while the home's SnpInv of its line is on its way to the
// socket. Socket 0 is the home of line X, and its writes of X are trained to
// push X to socket 1. When the next push takes its copy (m_req RD_SHARED),
// socket 1 reads X so that the PushData serves the read while it waits at the
// home, and socket 0 writes X again just after the push's MEM_RD_DONE, so
// that the home orders the consult ahead of the read and its SnpInv ahead of
// the read's DataS. Socket 1 holds m_snp_ready low, has its UPGRADE of X
// accepted a given number of cycles after the SnpInv reaches its link, and
// takes the SnpInv a fixed number of cycles after that arrival. The offset
// rises by one a round until the Upgrade meets the take. Every such Upgrade
// must leave as RdOwn and complete with GRANT_M and two RD beats of socket
// 0's newest data. Socket 1 then writes X back, socket 0 reads it, and
// memory must hold socket 1's write. In the queued form socket 1 also holds
// one to four other lines in S, which socket 0 writes together with X, so
// that their SnpInvs wait ahead of X's inside the bridge. Each count of
// lines gets its own sweep. In the tag form the Upgrade takes the tag of the
// push-served read, which stays busy at the bridge until the home's DataS,
// so the Upgrade is offered from the given cycle and waits on s_req_ready
// until long after the take. One round offers it before the SnpInv arrives.
class UpgradeSnoopRace : public Steps {
 public:
  enum class Form { kAlone, kQueued, kTag };

  UpgradeSnoopRace(const RunOptions& options, Form form)
      : rng_(options.seed, form == Form::kQueued ? 61 : form == Form::kTag ? 67 : 59),
        queued_(form == Form::kQueued), tagged_(form == Form::kTag),
        name_(form == Form::kQueued ? "upgrade-snoop-queue" : form == Form::kTag ? "upgrade-snoop-tag"
                                                                                  : "upgrade-snoop-race"),
        hold_(queued_ ? kHoldQueued : kHold), lineCount_(queued_ ? kRoundsQueued : tagged_ ? kRoundsTag : kRounds),
        offset_(tagged_ ? -kEarly : 0), ahead_(queued_ ? 1 : 0) {}

  void tune(PlaneConfig& config) override {
    config.socket.memLatency = 90;
    config.socket.readyLow = 0;
    config.socket.coreOutstanding = 2;
  }

  void begin(Plane& plane) override {
    for (int i = 0; i < plane.sockets(); ++i) {
      plane.apb(i, true, kRegPushDelayMin, kPushDelay);
      plane.apb(i, true, kRegPushDelayMax, kPushDelay);
    }
    plane.socket(kReader).onRequestAccepted([this](int op, uint64_t line, int tag, uint64_t cycle) {
      accepted(op, line, tag, cycle);
    });
    plane.socket(kReader).preferFreedTags(tagged_);
    plane.onSample([this, &plane]() { watchPorts(plane); });
    plane.onFlit([this, &plane](int socket, int, bool transmit, const Flit& flit) {
      watchLinks(plane, socket, transmit, flit);
    });

    // Four writes by the home, each read by socket 1, train the push of every line
    int half = plane.config().socket.half;
    for (int n = 0; n < lineCount_; ++n) {
      lines_.push_back(lineAddress(kHome, (queued_ ? 0x5c00 : tagged_ ? 0x5b00 : 0x5a00) + n, half));
      seedLine(plane, lines_.back(), rng_);
    }
    for (int n = 0; n < 4; ++n) {
      add([this](Plane& p) {
        for (size_t j = 0; j < lines_.size(); ++j) access(p, kHome, static_cast<int>(j % 4), OpKind::Write, lines_[j]);
      });
      add([this](Plane& p) {
        for (size_t j = 0; j < lines_.size(); ++j) {
          access(p, kReader, static_cast<int>(j % 4), OpKind::Read, lines_[j]);
        }
      });
    }

    for (int round = 0; round < lineCount_; ++round) {
      add([this, round](Plane& p) { prepare(p, round); });
      add([this, round](Plane& p) { start(p, round); });
      add([this](Plane& p) { judge(p); });
      add([this](Plane& p) { access(p, kReader, 1, OpKind::Flush, race_.line); });
      add([this](Plane& p) { access(p, kHome, 2, OpKind::Read, race_.line); });
      add([this](Plane& p) { checkMemory(p); });
    }
    last();
  }

  void finish(Plane& plane) override {
    std::printf("%s: %d rounds, %d with the Upgrade while the SnpInv was inside the bridge and %d while it was "
                "offered on m_snp\n", name_, rounds_, inside_, offered_);
    for (const Sweep& sweep : sweeps_) {
      std::printf("%s: %d SnpInvs ahead, Upgrade %s %d to %d cycles after the SnpInv reached socket %d, which "
                  "took it %d cycles after that\n", name_, sweep.ahead, verb(), sweep.first, sweep.last, kReader,
                  sweep.take);
    }
    // A run cut short by an earlier error has said why already
    if (!done_ && plane.errors().count()) {
      std::printf("%s: the sweep stopped at offset %d after an error\n", name_, offset_);
      return;
    }
    if (!done_) {
      plane.errors().report(plane.cycle(), "%s: the sweep did not reach the cycle in which socket %d took the SnpInv "
                            "within %d rounds, case not reached", name_, kReader, lineCount_);
    }
    if (!inside_ || !offered_) {
      plane.errors().report(plane.cycle(), "%s: no Upgrade came while the SnpInv was %s, case not reached", name_,
                            inside_ ? "offered on m_snp" : "inside the bridge");
    }
  }

 private:
  static constexpr int kHome = 0, kReader = 1;
  static constexpr uint32_t kPushDelay = 107;
  // Socket 1 takes the SnpInv this many cycles after it reaches its link
  static constexpr int kHold = 26, kHoldQueued = 16;
  static constexpr int kRounds = 32, kRoundsQueued = 84, kRoundsTag = 34;
  // The tag form's first round offers the Upgrade this many cycles before the arrival
  static constexpr int kEarly = 4;
  static constexpr int kMostAhead = 4;
  // Socket 1's read reaches the home a few cycles after the consult and
  // still waits there when the PushData reaches socket 1. The consult waits
  // for the push's MEM_RD_DONE, because the on-die home may not consult about
  // a line while it serves an m_req for it.
  static constexpr int kReadAfterPush = 70, kConsultAfterMemory = 3;
  static constexpr uint64_t kRoundLimit = 20000;

  enum class Phase { kIdle, kWaitPush, kRace };

  struct Race {
    uint64_t line = 0;
    int offset = 0;
    std::vector<uint64_t> ahead;
    std::vector<uint64_t> aheadArrived, aheadTaken;
    uint64_t pushAt = 0, memoryDoneAt = 0, consultAt = 0, pushDataAt = 0;
    int pushTag = -1;
    int readTag = -1;
    uint64_t readAt = 0;
    int ackFlags = 0;
    bool acked = false;
    uint64_t snoopSentAt = 0, arrivedAt = 0, offeredAt = 0, takenAt = 0, dataSentAt = 0;
    int upgradeOp = -1, upgradeTag = -1;
    uint64_t upgradeAt = 0;
    uint64_t raisedAt = 0, dataArrivedAt = 0;
    int raisedTag = -1;
    bool withdrawn = false;
    int sentOp = -1;
    uint64_t sentAt = 0;
    int completion = -1;
    uint64_t completedAt = 0;
    int beats = 0;
    LineData data{};
    uint64_t newest = 0;
    bool complete() const {
      bool wantsData = completion == kGrantS || completion == kGrantM;
      return completion >= 0 && (!wantsData || beats == 2);
    }
  };

  struct Sweep {
    int ahead = 0;
    int first = 0;
    int last = -1;
    int take = 0;
  };

  const char* verb() const { return tagged_ ? "offered" : "accepted"; }

  // Socket 1 reads the lines that will wait ahead of X
  void prepare(Plane& plane, int round) {
    race_ = Race();
    race_.line = lines_[round];
    race_.offset = offset_;
    if (!queued_) return;
    int half = plane.config().socket.half;
    for (int j = 0; j < ahead_; ++j) {
      uint64_t line = lineAddress(kHome, 0x5e00 + kMostAhead * round + j, half);
      seedLine(plane, line, rng_);
      race_.ahead.push_back(line);
      access(plane, kReader, 2 + j % 2, OpKind::Read, line);
    }
    race_.aheadArrived.assign(ahead_, 0);
    race_.aheadTaken.assign(ahead_, 0);
  }

  // The home's write arms the push of X
  void start(Plane& plane, int round) {
    for (uint64_t line : race_.ahead) {
      if (plane.socket(kReader).socketState(line) != Mesi::S) {
        plane.errors().report(plane.cycle(), "%s: round %d: socket %d does not hold line 0x%09llx in S, case not "
                              "reached", name_, round, kReader, (unsigned long long)line);
        stop();
        return;
      }
    }
    phase_ = Phase::kWaitPush;
    deadline_ = plane.cycle() + kRoundLimit;
    settled_ = [this](Plane& p) { return (race_.complete() && p.quiet()) || p.cycle() >= deadline_; };
    access(plane, kHome, 0, OpKind::Write, race_.line);
  }

  // The push takes its copy: socket 1 holds m_snp and reads X
  void react(Plane& plane) override {
    if (phase_ != Phase::kWaitPush) return;
    const Presented& request = plane.socket(kHome).presented(kChMreq);
    if (!request.valid || request.line != race_.line || request.op != kMreqRdShared) return;
    phase_ = Phase::kRace;
    race_.pushAt = plane.cycle() - 1;
    race_.pushTag = request.tag;
    plane.socket(kReader).holdReady(kChMsnp, UINT64_MAX);
    access(plane, kReader, 0, OpKind::Read, race_.line, kReadAfterPush - 2);
  }

  void accepted(int op, uint64_t line, int tag, uint64_t cycle) {
    if (phase_ != Phase::kRace || line != race_.line) return;
    if (op == kSreqRdShared && race_.readTag < 0) {
      race_.readTag = tag;
      race_.readAt = cycle;
    } else if (op != kSreqRdShared && race_.upgradeTag < 0) {
      race_.upgradeOp = op;
      race_.upgradeTag = tag;
      race_.upgradeAt = cycle;
    }
  }

  // Transfers at both sockets' ports, before the clock edge
  void watchPorts(Plane& plane) {
    if (phase_ != Phase::kRace) return;
    uint64_t cycle = plane.cycle();
    const Vglc_top& home = plane.top(kHome);
    if (!race_.memoryDoneAt && home.s_rsp_valid && home.s_rsp_ready && home.s_rsp_op == kSrspMemRdDone &&
        home.s_rsp_tag == race_.pushTag) {
      race_.memoryDoneAt = cycle;
      access(plane, kHome, 1, OpKind::Write, race_.line, kConsultAfterMemory - 1);
      for (size_t j = 0; j < race_.ahead.size(); ++j) {
        access(plane, kHome, static_cast<int>((2 + j) % 4), OpKind::Write, race_.ahead[j], kConsultAfterMemory - 1);
      }
    }
    if (!race_.consultAt && home.s_snp_valid && home.s_snp_ready && home.s_snp_addr == race_.line) {
      race_.consultAt = cycle;
    }

    const Vglc_top& reader = plane.top(kReader);
    if (reader.m_snp_valid && reader.m_snp_op == kMsnpInv) {
      uint64_t line = reader.m_snp_addr;
      if (line == race_.line) {
        if (!race_.offeredAt) race_.offeredAt = cycle;
        if (reader.m_snp_ready && !race_.takenAt) race_.takenAt = cycle;
      }
      for (size_t j = 0; j < race_.ahead.size(); ++j) {
        if (line == race_.ahead[j] && reader.m_snp_ready && !race_.aheadTaken[j]) race_.aheadTaken[j] = cycle;
      }
    }
    if (!race_.upgradeAt) watchOffer(reader, cycle);
    if (race_.upgradeTag < 0 || race_.complete()) return;
    if (reader.m_rsp_valid && reader.m_rsp_ready && reader.m_rsp_tag == race_.upgradeTag &&
        reader.m_rsp_op < kConsultDone) {
      race_.completion = reader.m_rsp_op;
      race_.completedAt = cycle;
    }
    for (int lane = 0; lane < 2; ++lane) {
      bool valid = lane ? reader.m_dat1_valid && reader.m_dat1_ready : reader.m_dat0_valid && reader.m_dat0_ready;
      int kind = lane ? reader.m_dat1_kind : reader.m_dat0_kind;
      int tag = lane ? reader.m_dat1_tag : reader.m_dat0_tag;
      if (!valid || kind != kMdatRd || tag != race_.upgradeTag) continue;
      int beat = lane ? reader.m_dat1_beat : reader.m_dat0_beat;
      const auto& wide = lane ? reader.m_dat1_data : reader.m_dat0_data;
      for (int i = 0; i < 4; ++i) {
        race_.data[beat * 4 + i] = static_cast<uint64_t>(wide[2 * i]) | (static_cast<uint64_t>(wide[2 * i + 1]) << 32);
      }
      if (!race_.beats++) race_.newest = plane.ref().latest(race_.line);
    }
  }

  // The first cycle in which s_req offers the Upgrade, and whether it stays
  // offered unchanged until the bridge takes it
  void watchOffer(const Vglc_top& reader, uint64_t cycle) {
    bool upgrade = reader.s_req_valid && reader.s_req_op == kSreqUpgrade && reader.s_req_addr == race_.line;
    if (!race_.raisedAt) {
      if (!upgrade) return;
      race_.raisedAt = cycle;
      race_.raisedTag = reader.s_req_tag;
      return;
    }
    if (!upgrade || reader.s_req_tag != race_.raisedTag) race_.withdrawn = true;
  }

  // The SnpInv leaving the home places the Upgrade and the take
  void watchLinks(Plane& plane, int socket, bool transmit, const Flit& flit) {
    if (phase_ != Phase::kRace || flit.kind() != kKindPayload) return;
    uint64_t cycle = plane.cycle();
    if (!transmit && socket == kReader && flit.dest() == kReader && flit.msgClass() == kClassDat &&
        flit.op() == kOpDataS && flit.pos() == 1 && race_.readTag >= 0 && flit.tag() == race_.readTag &&
        flit.computeCrc() == flit.crcField() && !race_.dataArrivedAt) {
      race_.dataArrivedAt = cycle;
    }
    if (flit.pos() != 0) return;
    bool snoop = flit.msgClass() == kClassSnp && flit.op() == kOpSnpInv && flit.dest() == kReader;
    if (transmit && socket == kHome && snoop && flit.addr() == race_.line && !race_.snoopSentAt) {
      race_.snoopSentAt = cycle;
      int latency = plane.config().phyLatency;
      access(plane, kReader, 1, OpKind::Write, race_.line, latency + race_.offset - 1);
      plane.socket(kReader).holdReady(kChMsnp, cycle + latency + hold_);
    }
    if (transmit && socket == kHome && flit.dest() == kReader && flit.msgClass() == kClassDat &&
        flit.op() == kOpDataS && race_.readTag >= 0 && flit.tag() == race_.readTag && !race_.dataSentAt) {
      race_.dataSentAt = cycle;
    }
    if (!transmit && socket == kReader && snoop) {
      if (flit.addr() == race_.line && !race_.arrivedAt) race_.arrivedAt = cycle;
      for (size_t j = 0; j < race_.ahead.size(); ++j) {
        if (flit.addr() == race_.ahead[j] && !race_.aheadArrived[j]) race_.aheadArrived[j] = cycle;
      }
    }
    if (!transmit && socket == kReader && flit.dest() == kReader && flit.msgClass() == kClassDat &&
        flit.op() == kOpPushData && flit.addr() == race_.line && !race_.pushDataAt) {
      race_.pushDataAt = cycle;
    }
    if (transmit && socket == kReader && flit.src() == kReader && flit.addr() == race_.line) {
      if (flit.msgClass() == kClassRsp && flit.op() == kOpPushAck && !race_.acked) {
        race_.acked = true;
        race_.ackFlags = flit.flags();
      }
      if (flit.msgClass() == kClassReq && race_.upgradeAt && !race_.sentAt) {
        race_.sentOp = flit.op();
        race_.sentAt = cycle;
      }
    }
  }

  void judge(Plane& plane) {
    settled_ = nullptr;
    phase_ = Phase::kIdle;
    Race& race = race_;
    unsigned long long line = race.line;
    uint64_t raised = tagged_ ? race.raisedAt : race.upgradeAt;
    long offset = static_cast<long>(raised) - static_cast<long>(race.arrivedAt);
    long take = static_cast<long>(race.takenAt) - static_cast<long>(race.arrivedAt);
    std::printf("%s: line 0x%09llx, offset %d: push m_req %llu, read tag %d accepted %llu, PushData %llu, PushAck "
                "flags %d, consult %llu; SnpInv left %llu, reached socket %d %llu, offered %llu, taken %llu (%+ld); "
                "%s tag %d accepted %llu (%+ld), left as %s %llu; DataS left %llu; %s with %d beats %llu\n",
                name_, line, race.offset, (unsigned long long)race.pushAt, race.readTag,
                (unsigned long long)race.readAt, (unsigned long long)race.pushDataAt, race.ackFlags,
                (unsigned long long)race.consultAt, (unsigned long long)race.snoopSentAt, kReader,
                (unsigned long long)race.arrivedAt, (unsigned long long)race.offeredAt,
                (unsigned long long)race.takenAt, take, race.upgradeOp >= 0 ? sreqName(race.upgradeOp) : "no request",
                race.upgradeTag, (unsigned long long)race.upgradeAt,
                static_cast<long>(race.upgradeAt) - static_cast<long>(race.arrivedAt),
                race.sentOp == kOpRdOwn ? "RdOwn" : race.sentOp == kOpUpgrade ? "Upgrade" : "nothing",
                (unsigned long long)race.sentAt, (unsigned long long)race.dataSentAt,
                race.completion >= 0 ? mrspName(race.completion) : "no completion", race.beats,
                (unsigned long long)race.completedAt);
    if (tagged_) {
      std::printf("%s: line 0x%09llx: UPGRADE tag %d offered %llu (%+ld), the read's DataS reached socket %d %llu\n",
                  name_, line, race.raisedTag, (unsigned long long)race.raisedAt, offset, kReader,
                  (unsigned long long)race.dataArrivedAt);
    }
    for (size_t j = 0; j < race.ahead.size(); ++j) {
      std::printf("%s: line 0x%09llx ahead of it: SnpInv reached socket %d %llu, taken %llu\n", name_,
                  (unsigned long long)race.ahead[j], kReader, (unsigned long long)race.aheadArrived[j],
                  (unsigned long long)race.aheadTaken[j]);
    }
    ++rounds_;

    // The sequence must have been played as planned
    if (!race.pushAt || !race.snoopSentAt || !race.arrivedAt || !race.takenAt || race.upgradeTag < 0) {
      plane.errors().report(plane.cycle(), "%s: line 0x%09llx: %s, case not reached", name_, line,
                            !race.pushAt ? "no push of the line took its copy from the home"
                            : !race.snoopSentAt ? "no SnpInv of the line left the home"
                            : !race.takenAt ? "socket 1 never took the SnpInv"
                                             : "socket 1 sent no request for the line after its read");
      stop();
      return;
    }
    if (race.upgradeOp != kSreqUpgrade) {
      plane.errors().report(plane.cycle(), "%s: line 0x%09llx: socket %d sent %s, not UPGRADE, case not reached",
                            name_, line, kReader, sreqName(race.upgradeOp));
      stop();
      return;
    }
    if (offset != race.offset) {
      plane.errors().report(plane.cycle(), "%s: line 0x%09llx: the Upgrade was %s %ld cycles after the SnpInv "
                            "reached socket %d, not %d, case not reached", name_, line, verb(), offset, kReader,
                            race.offset);
    }
    if (tagged_) judgeTag(plane, take);
    if (!race.acked || (race.ackFlags & (kFlagKept | kFlagLate)) != (kFlagKept | kFlagLate)) {
      plane.errors().report(plane.cycle(), "%s: line 0x%09llx: the push did not serve socket %d's read (PushAck %s), "
                            "case not reached", name_, line, kReader, race.acked ? "without KEPT and LATE" : "never sent");
    }
    if (!race.dataSentAt || race.dataSentAt < race.snoopSentAt) {
      plane.errors().report(plane.cycle(), "%s: line 0x%09llx: the home's DataS for the push-served read left at cycle "
                            "%llu, not after the SnpInv, case not reached", name_, line,
                            (unsigned long long)race.dataSentAt);
    }
    for (size_t j = 0; j < race.ahead.size(); ++j) {
      if (!race.aheadArrived[j] || race.aheadArrived[j] >= race.arrivedAt || !race.aheadTaken[j] ||
          race.aheadTaken[j] >= race.takenAt) {
        plane.errors().report(plane.cycle(), "%s: line 0x%09llx: the SnpInv of line 0x%09llx did not wait ahead of "
                              "it, case not reached", name_, line, (unsigned long long)race.ahead[j]);
      }
    }

    // The outcome of every Upgrade sent before the socket took the SnpInv
    if (offset > take) {
      std::printf("%s: line 0x%09llx: the Upgrade came after the take and is not counted\n", name_, line);
    } else {
      if (raised < race.offeredAt || !race.offeredAt) {
        ++inside_;
      } else {
        ++offered_;
      }
      if (race.sentOp != kOpRdOwn) {
        plane.errors().report(race.sentAt, "%s: line 0x%09llx: UPGRADE tag %d, %s %ld cycles after the SnpInv "
                              "reached socket %d and %ld cycles before the socket took it, left the bridge as %s, not "
                              "RdOwn", name_, line, race.upgradeTag, verb(), offset, kReader, take - offset,
                              race.sentOp == kOpUpgrade ? "Upgrade" : "nothing");
      }
      if (race.completion != kGrantM) {
        plane.errors().report(race.completedAt, "%s: line 0x%09llx: UPGRADE tag %d, %s %ld cycles after the "
                              "SnpInv reached socket %d and %ld cycles before the socket took it, completed with %s, "
                              "not GRANT_M with two RD beats", name_, line, race.upgradeTag, verb(), offset, kReader,
                              take - offset, race.completion >= 0 ? mrspName(race.completion) : "nothing");
      } else {
        uint64_t stamp = 0;
        bool good = race.beats == 2 && decodeLine(race.line, race.data, &stamp);
        if (!good || stamp != race.newest || (race.newest >> 56) != kHome + 1) {
          plane.errors().report(race.completedAt, "%s: line 0x%09llx: GRANT_M for UPGRADE tag %d came with %d beats "
                                "holding version %016llx, socket %d's newest write is %016llx", name_, line,
                                race.upgradeTag, race.beats, (unsigned long long)stamp, kHome,
                                (unsigned long long)race.newest);
        }
      }
    }

    // Next offset, or the next count of lines ahead once the take is reached
    if (sweeps_.empty() || sweeps_.back().ahead != ahead_) sweeps_.push_back(Sweep{ahead_, race.offset, -1, 0});
    sweeps_.back().take = static_cast<int>(take);
    if (offset <= take) sweeps_.back().last = race.offset;
    if (race.offset < take) {
      offset_ = race.offset < 0 ? 0 : race.offset + 1;
    } else if (queued_ && ahead_ < kMostAhead) {
      ++ahead_;
      offset_ = 0;
    } else {
      done_ = true;
    }
  }

  // The Upgrade on the served read's tag must have waited on s_req_ready
  // past the take, and the bridge may take it only once the home's DataS for
  // the read has arrived
  void judgeTag(Plane& plane, long take) {
    const Race& race = race_;
    unsigned long long line = race.line;
    if (race.upgradeTag != race.readTag || race.withdrawn) {
      plane.errors().report(plane.cycle(), "%s: line 0x%09llx: the Upgrade %s, case not reached", name_, line,
                            race.withdrawn ? "did not stay offered unchanged until the bridge took it"
                                           : "did not take the tag of the push-served read");
    }
    if (!race.dataArrivedAt) {
      plane.errors().report(plane.cycle(), "%s: line 0x%09llx: the home's DataS for the push-served read with tag %d "
                            "never reached socket %d", name_, line, race.readTag, kReader);
      return;
    }
    if (race.upgradeAt <= race.dataArrivedAt) {
      plane.errors().report(race.upgradeAt, "%s: line 0x%09llx: s_req accepted UPGRADE tag %d %llu cycles before "
                            "the home's DataS for the push-served read with that tag arrived (cycle %llu)", name_,
                            line, race.upgradeTag, (unsigned long long)(race.dataArrivedAt - race.upgradeAt),
                            (unsigned long long)race.dataArrivedAt);
    }
    long acceptedAfter = static_cast<long>(race.upgradeAt) - static_cast<long>(race.arrivedAt);
    if (acceptedAfter <= take) {
      plane.errors().report(plane.cycle(), "%s: line 0x%09llx: the Upgrade was accepted %ld cycles after the SnpInv "
                            "reached socket %d, not after the take at %ld, case not reached", name_, line,
                            acceptedAfter, kReader, take);
    }
  }

  // Socket 1's write back and socket 0's read of it
  void checkMemory(Plane& plane) {
    uint64_t stamp = plane.socket(kHome).memoryStamp(race_.line), latest = plane.ref().latest(race_.line);
    if (stamp != latest || (stamp >> 56) != kReader + 1) {
      plane.errors().report(plane.cycle(), "%s: line 0x%09llx: memory holds version %016llx after socket %d's "
                            "write back, the latest write is %016llx and must be socket %d's", name_,
                            (unsigned long long)race_.line, (unsigned long long)stamp, kReader,
                            (unsigned long long)latest, kReader);
    }
    if (done_) stop();
  }

  Rng rng_;
  bool queued_, tagged_;
  const char* name_;
  int hold_, lineCount_;
  std::vector<uint64_t> lines_;
  Race race_;
  Phase phase_ = Phase::kIdle;
  uint64_t deadline_ = 0;
  int offset_, ahead_;
  bool done_ = false;
  int rounds_ = 0, inside_ = 0, offered_ = 0;
  std::vector<Sweep> sweeps_;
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

std::unique_ptr<Scenario> upgradeSnoop(const RunOptions& options, UpgradeSnoopRace::Form form) {
  return std::unique_ptr<Scenario>(new UpgradeSnoopRace(options, form));
}

}  // namespace

std::unique_ptr<Scenario> makePortScenario(const RunOptions& options) {
  const std::string& name = options.scenario;
  if (name == "port-deadlock") return std::unique_ptr<Scenario>(new PortDeadlock(options));
  if (name == "push-tag-wb") return std::unique_ptr<Scenario>(new PushTagWriteBack(options));
  if (name == "upgrade-snoop-race") return upgradeSnoop(options, UpgradeSnoopRace::Form::kAlone);
  if (name == "upgrade-snoop-queue") return upgradeSnoop(options, UpgradeSnoopRace::Form::kQueued);
  if (name == "upgrade-snoop-tag") return upgradeSnoop(options, UpgradeSnoopRace::Form::kTag);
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
