// Directed cases of the link, home tracker and test_mode rules
#include "scenarios_fault.h"

#include <algorithm>
#include <string>
#include <vector>

namespace glc {

namespace {

enum LinkCommand { kCmdReplay = 1, kCmdInit = 6 };
constexpr int kUnitRt = 1, kUnitHt = 2;
constexpr int kErrUnexpectedHome = 4;

int command(const Flit& flit) { return static_cast<int>(flit.bits(kCtrlLsb + 2, 3)); }

// Firmware clears the log and every interrupt status bit
void clearLog(Plane& plane, int i) {
  plane.apb(i, true, kRegErrInfo, 3);
  plane.apb(i, true, kRegIrqStatus, 0x3f);
}

// Rising edges of irq, by socket
class IrqWatch {
 public:
  void attach(Plane& plane) {
    level_.assign(plane.sockets(), false);
    first_.assign(plane.sockets(), 0);
    rises_.assign(plane.sockets(), 0);
    log_.assign(plane.sockets(), {});
    plane.onSample([this, &plane] {
      for (int i = 0; i < plane.sockets(); ++i) {
        bool irq = plane.top(i).irq;
        if (irq && !level_[i]) {
          ++rises_[i];
          if (!first_[i]) first_[i] = plane.cycle();
          if (log_[i].size() < kLogged) log_[i].push_back(plane.cycle());
        }
        level_[i] = irq;
      }
    });
  }
  void arm() { std::fill(first_.begin(), first_.end(), 0); }
  uint64_t first(int i) const { return first_[i]; }
  uint64_t rises(int i) const { return rises_[i]; }
  std::string risesText(int i) const {
    std::string text;
    for (uint64_t cycle : log_[i]) text += " " + std::to_string(cycle);
    return text;
  }

 private:
  static constexpr size_t kLogged = 8;
  std::vector<bool> level_;
  std::vector<uint64_t> first_, rises_;
  std::vector<std::vector<uint64_t>> log_;
};

// The window in which a tracker timeout must be reported, from the
// specification's "Tracker timeouts": no earlier than TRK_TIMEOUT after
// allocation and no later than 1.25 times TRK_TIMEOUT plus 16 cycles, and
// for the requester tracker one more cycle for each of its entries, which
// its scan visits one a cycle. No other error is logged in these runs. The
// entry is allocated after the first port event given and before the
// second, so the window starts from the first and ends from the second. The
// window is checked at the irq pin, so its end moves out by the status
// register and the irq register.
constexpr uint64_t kIrqDelay = 2;
constexpr uint64_t kReportSlack = 16;

struct TimeoutWindow {
  uint64_t earliest = 0, latest = 0;
};

TimeoutWindow timeoutWindow(uint64_t timeout, uint64_t scan, uint64_t allocatedAfter, uint64_t allocatedBefore) {
  TimeoutWindow window;
  window.earliest = allocatedAfter + timeout;
  window.latest = allocatedBefore + timeout + timeout / 4 + kReportSlack + scan + kIrqDelay;
  return window;
}

// One tracker timeout report against its window: the interrupt's rise and
// the log's code, unit and line. The entry is held at least until
// heldUntil. A report is owed only when that is past the window's end,
// because an entry that frees inside the window may free before its report
// is due.
void judgeTimeout(Plane& plane, const char* who, int socket, int unit, int code, uint64_t line,
                  uint64_t irqAt, const ErrorLog& log, TimeoutWindow window, uint64_t heldUntil) {
  Errors& errors = plane.errors();
  const char* tracker = unit == kUnitHt ? "home" : "requester";
  if (!irqAt && heldUntil <= window.latest) {
    std::printf("%s: socket %d freed the %s tracker entry of line 0x%09llx by cycle %llu, inside its window, "
                "with no report\n", who, socket, tracker, (unsigned long long)line, (unsigned long long)heldUntil);
    return;
  }
  if (!irqAt) {
    errors.report(plane.cycle(), "%s: socket %d raised no interrupt for the %s tracker timeout of line 0x%09llx, "
                  "due from cycle %llu to %llu (ERR_INFO 0x%03x)", who, socket, tracker, (unsigned long long)line,
                  (unsigned long long)window.earliest, (unsigned long long)window.latest, log.info);
    return;
  }
  if (irqAt < window.earliest || irqAt > window.latest) {
    errors.report(plane.cycle(), "%s: socket %d raised the interrupt at cycle %llu, outside the window from %llu to "
                  "%llu for the %s tracker timeout of line 0x%09llx", who, socket, (unsigned long long)irqAt,
                  (unsigned long long)window.earliest, (unsigned long long)window.latest, tracker,
                  (unsigned long long)line);
  }
  if (!log.valid() || log.code() != code || log.unit() != unit || log.addr != line) {
    errors.report(plane.cycle(), "%s: socket %d should log code %d unit %d for line 0x%09llx; ERR_INFO 0x%03x, "
                  "line 0x%09llx", who, socket, code, unit, (unsigned long long)line, log.info,
                  (unsigned long long)log.addr);
  }
}

// A PHY that stays awake when its link asks it to sleep, which the PHY
// rules allow. The link of the chosen end must still enter standby, and a
// read from socket 1 of a line homed at socket 0 must then wake the link and
// complete within the transaction bound. With socket 1's PHY awake the
// link wakes for its own flit, and with socket 0's PHY awake it wakes for
// the partner's phy_wake_in.
class PhyStayAwake : public Scenario {
 public:
  PhyStayAwake(int awakeEnd, uint64_t seed) : awakeEnd_(awakeEnd), rng_(seed, 41) {}
  void begin(Plane& plane) override {
    line_ = lineAddress(0, 0x7100 + awakeEnd_, plane.config().socket.half);
    seedLine(plane, line_, rng_);
    plane.phyEnd(awakeEnd_, kLink).stayAwake(true);
    std::printf("phy-awake: the PHY of socket %d link %d stays awake from cycle %llu\n", awakeEnd_, kLink,
                (unsigned long long)plane.cycle());
    start_ = plane.cycle();
  }
  void tick(Plane& plane) override {
    uint64_t now = plane.cycle();
    const Vglc_top& top = plane.top(awakeEnd_);
    bool sleeping = top.phy_sleep & 1;
    switch (phase_) {
      case Phase::Standby:
        sleepRun_ = sleeping ? sleepRun_ + 1 : 0;
        if (sleepRun_ >= kSleepHold) {
          std::printf("phy-awake: socket %d has held phy_sleep high for %llu cycles with its PHY awake at cycle %llu; "
                      "socket 1 reads line 0x%09llx\n",
                      awakeEnd_, (unsigned long long)kSleepHold, (unsigned long long)now, (unsigned long long)line_);
          grants_ = plane.socket(1).stats().completions[kGrantS];
          plane.socket(1).enqueue(0, CoreOp{OpKind::Read, line_, 0});
          readAt_ = now;
          phase_ = Phase::Read;
        } else if (now > start_ + kStandbyLimit) {
          plane.errors().report(now, "phy-awake: socket %d never held phy_sleep high for %llu cycles within %llu "
                                "cycles, case not reached", awakeEnd_, (unsigned long long)kSleepHold,
                                (unsigned long long)kStandbyLimit);
          phase_ = Phase::Done;
        }
        break;
      case Phase::Read:
        if (!sleeping && !sleepFell_) {
          sleepFell_ = now;
          std::printf("phy-awake: socket %d lowered phy_sleep %llu cycles after the read with its PHY awake\n",
                      awakeEnd_, (unsigned long long)(now - readAt_));
        }
        if (plane.socket(1).coresIdle() && plane.quiet()) {
          uint64_t took = now - readAt_;
          std::printf("phy-awake: the read completed %llu cycles after it was issued, bound %llu\n",
                      (unsigned long long)took, (unsigned long long)plane.config().txnBound);
          if (plane.socket(1).stats().completions[kGrantS] != grants_ + 1) {
            plane.errors().report(now, "phy-awake: the read of line 0x%09llx did not complete with GRANT_S",
                                  (unsigned long long)line_);
          }
          if (took > plane.config().txnBound) {
            plane.errors().report(now, "phy-awake: the read took %llu cycles, over the transaction bound of %llu",
                                  (unsigned long long)took, (unsigned long long)plane.config().txnBound);
          }
          phase_ = Phase::Done;
        } else if (!overdue_ && now > readAt_ + plane.config().txnBound) {
          overdue_ = true;
          const Vglc_top& other = plane.top(awakeEnd_ ^ 1);
          plane.errors().report(now, "phy-awake: the read of line 0x%09llx is still open after the transaction bound "
                                "of %llu cycles; socket %d (PHY awake) phy_sleep %d phy_wake_out %d phy_wake_in %d, "
                                "socket %d phy_sleep %d phy_awake %d phy_wake_out %d",
                                (unsigned long long)line_, (unsigned long long)plane.config().txnBound, awakeEnd_,
                                top.phy_sleep & 1, top.phy_wake_out & 1, top.phy_wake_in & 1, awakeEnd_ ^ 1,
                                other.phy_sleep & 1, other.phy_awake & 1, other.phy_wake_out & 1);
        }
        break;
      case Phase::Done:
        break;
    }
  }
  bool done(Plane&) override { return phase_ == Phase::Done; }

 private:
  enum class Phase { Standby, Read, Done };
  static constexpr int kLink = 0;
  static constexpr uint64_t kSleepHold = 64;
  static constexpr uint64_t kStandbyLimit = 6000;

  int awakeEnd_;
  Rng rng_;
  Phase phase_ = Phase::Standby;
  uint64_t line_ = 0, start_ = 0, sleepRun_ = 0, readAt_ = 0, sleepFell_ = 0, grants_ = 0;
  bool overdue_ = false;
};

// A retrain crossed by a REPLAY, on two sockets with the replay limit at 1
// and standby off. Socket 1 (A) reads a line homed at socket 0 (B), and
// from A's request flit on, every flit from A to B arrives with a bad CRC.
// In case A the errors stop when A starts to train again. In case B socket
// 0 also reads a line homed at socket 1, so that B has flits of its own
// unacknowledged, and the errors last until both ends have started to
// train. The link must come back up with nothing lost, no error may be
// logged and both reads must complete. Every idle flit that A sends from its
// first INIT to its first payload flit after the retrain must carry that
// payload flit's sequence number.
class RetrainReplay : public Scenario {
 public:
  RetrainReplay(bool bothTrain, uint64_t seed) : bothTrain_(bothTrain), rng_(seed, 43) {}
  void begin(Plane& plane) override {
    int half = plane.config().socket.half;
    lineA_ = lineAddress(kB, 0x7200, half);
    lineB_ = lineAddress(kA, 0x7201, half);
    seedLine(plane, lineA_, rng_);
    seedLine(plane, lineB_, rng_);
    for (int i = 0; i < plane.sockets(); ++i) {
      plane.apb(i, true, kRegStbyIdle, 0);
      plane.apb(i, true, kRegReplayLimit, 1);
    }
    timeout_ = plane.apb(kA, false, kRegReplayTimeout, 0).data & 0xffff;
    plane.onFlit([this, &plane](int socket, int link, bool transmit, const Flit& flit) {
      if (link == kLink && transmit) watch(plane, socket, flit);
    });
    start_ = plane.cycle() + kSettle;
  }
  void tick(Plane& plane) override {
    uint64_t now = plane.cycle();
    if (!issued_ && now >= start_) {
      issued_ = true;
      grantsA_ = plane.socket(kA).stats().completions[kGrantS];
      grantsB_ = plane.socket(kB).stats().completions[kGrantS];
      plane.socket(kA).enqueue(0, CoreOp{OpKind::Read, lineA_, 0});
      if (bothTrain_) plane.socket(kB).enqueue(0, CoreOp{OpKind::Read, lineB_, 0});
    }
    PhyLane& lane = plane.lane(kA, kLink);
    if (lane.bursting() && now > faultAt_ + kFaultLimit * timeout_) {
      lane.burst(false);
      plane.errors().report(now, "retrain-replay: the error burst lasted %llu cycles without %s, case not reached",
                            (unsigned long long)(now - faultAt_),
                            bothTrain_ ? "both ends starting to train" : "socket 1 starting to train");
    }
  }
  bool done(Plane& plane) override { return issued_ && !plane.lane(kA, kLink).bursting() && coresIdle(plane); }
  void finish(Plane& plane) override {
    Errors& errors = plane.errors();
    std::printf("retrain-replay: burst from cycle %llu to %llu (%llu flits hit); socket 1 sent INIT at %llu, socket 0 "
                "at %llu; %d REPLAY from socket 0 after the burst; socket 1 resumed with payload flit %d, its idle "
                "flits in the retrain carried SEQ %d to %d\n",
                (unsigned long long)faultAt_, (unsigned long long)faultEnd_,
                (unsigned long long)plane.lane(kA, kLink).counts.corrupted,
                (unsigned long long)initA_, (unsigned long long)initB_, replaysAfter_, resumeSeq_, seqLow_, seqHigh_);
    if (!faultAt_) {
      errors.report(plane.cycle(), "retrain-replay: socket 1 sent no request flit, case not reached");
      return;
    }
    if (!initA_) errors.report(plane.cycle(), "retrain-replay: socket 1 never retrained, case not reached");
    if (bothTrain_ && !initB_) errors.report(plane.cycle(), "retrain-replay: socket 0 never retrained, case not reached");
    if (resumeSeq_ >= 0 && badIdle_) {
      errors.report(plane.cycle(), "retrain-replay: socket 1 sent %d idle flits from its first INIT on with SEQ other "
                    "than %d, the sequence number of its next payload flit (first at cycle %llu with SEQ %d)",
                    badIdle_, resumeSeq_, (unsigned long long)badIdleAt_, badIdleSeq_);
    }
    if (initA_ && resumeSeq_ < 0) errors.report(plane.cycle(), "retrain-replay: socket 1 sent no payload flit after the retrain");
    if (!plane.linkDowns().empty()) errors.report(plane.cycle(), "retrain-replay: a link went down");
    for (int i = 0; i < plane.sockets(); ++i) {
      ErrorLog log = readLog(plane, i);
      if (log.valid()) {
        errors.report(plane.cycle(), "retrain-replay: socket %d logged error code %d unit %d (ERR_INFO 0x%03x)", i,
                      log.code(), log.unit(), log.info);
      }
    }
    if (plane.socket(kA).stats().completions[kGrantS] != grantsA_ + 1) {
      errors.report(plane.cycle(), "retrain-replay: the read of socket 1 did not complete with GRANT_S");
    }
    if (bothTrain_ && plane.socket(kB).stats().completions[kGrantS] != grantsB_ + 1) {
      errors.report(plane.cycle(), "retrain-replay: the read of socket 0 did not complete with GRANT_S");
    }
  }

 private:
  static constexpr int kA = 1, kB = 0, kLink = 0;
  static constexpr uint64_t kSettle = 400;
  static constexpr uint64_t kFaultLimit = 40;  // replay timeouts

  void watch(Plane& plane, int socket, const Flit& flit) {
    uint64_t now = plane.cycle();
    bool idle = flit.kind() == kKindIdle;
    int cmd = idle ? command(flit) : 0;
    PhyLane& lane = plane.lane(kA, kLink);
    if (socket == kB) {
      if (faultAt_ && idle && cmd == kCmdInit && !initB_) initB_ = now;
      if (faultEnd_ && idle && cmd == kCmdReplay) ++replaysAfter_;
    } else {
      if (!faultAt_ && !idle && flit.msgClass() == kClassReq && flit.pos() == 0 && flit.addr() == lineA_) {
        faultAt_ = now;
        lane.burst(true);
        std::printf("retrain-replay: request flit %d of socket 1 at cycle %llu, every flit to socket 0 hit from here\n",
                    flit.seq(), (unsigned long long)now);
      }
      if (faultAt_ && idle && cmd == kCmdInit && !initA_) initA_ = now;
      if (initA_ && resumeSeq_ < 0) {
        if (idle) {
          idleSeqs_.push_back({now, flit.seq()});
        } else {
          resumeSeq_ = flit.seq();
          for (const auto& seen : idleSeqs_) {
            seqLow_ = seqLow_ < 0 ? seen.second : std::min(seqLow_, seen.second);
            seqHigh_ = std::max(seqHigh_, seen.second);
            if (seen.second == resumeSeq_) continue;
            if (!badIdle_++) {
              badIdleAt_ = seen.first;
              badIdleSeq_ = seen.second;
            }
          }
        }
      }
    }
    if (lane.bursting() && initA_ && (!bothTrain_ || initB_)) {
      lane.burst(false);
      faultEnd_ = now;
    }
  }

  bool bothTrain_;
  Rng rng_;
  uint64_t lineA_ = 0, lineB_ = 0, start_ = 0, faultAt_ = 0, faultEnd_ = 0, initA_ = 0, initB_ = 0;
  uint64_t grantsA_ = 0, grantsB_ = 0, badIdleAt_ = 0;
  uint32_t timeout_ = 0;
  bool issued_ = false;
  int resumeSeq_ = -1, seqLow_ = -1, seqHigh_ = -1, badIdle_ = 0, badIdleSeq_ = 0, replaysAfter_ = 0;
  std::vector<std::pair<uint64_t, int>> idleSeqs_;
};

// Home tracker timeout on two sockets: TRK_TIMEOUT 480, memory answering
// after 695 cycles, and one RdShared at a time from socket 1 of a line
// homed at socket 0. Its home entry lives about 838 cycles, past the home
// window's end of 616 cycles after allocation, so the home must log code 6
// and the requester code 7, each within its window. The reads start 1,500
// cycles apart, 60 cycles more than three timeout periods, so that eight of
// them meet every phase of a timer that counts whole periods.
class HomeTimeout : public Scenario {
 public:
  explicit HomeTimeout(uint64_t seed) : rng_(seed, 45) {}
  void tune(PlaneConfig& config) override {
    config.socket.memLatency = kMemory;
    config.socket.readyLow = 0;
  }
  void begin(Plane& plane) override {
    for (int i = 0; i < plane.sockets(); ++i) {
      plane.apb(i, true, kRegStbyIdle, 0);
      plane.apb(i, true, kRegTrkTimeout, kTimeout);
    }
    plane.expectError(kHome, kUnitHt, kErrHtTimeout);
    plane.expectError(kReader, kUnitRt, kErrRtTimeout);
    irqs_.attach(plane);
    plane.onSample([this, &plane] {
      if (!reading_) return;
      const Vglc_top& home = plane.top(kHome);
      const Vglc_top& reader = plane.top(kReader);
      if (!memoryAt_ && home.m_req_valid && home.m_req_addr == line_) memoryAt_ = plane.cycle();
      if (!acceptedAt_ && reader.s_req_valid && reader.s_req_ready && reader.s_req_addr == line_) {
        acceptedAt_ = plane.cycle();
      }
      bool delivered = (reader.m_rsp_valid && reader.m_rsp_ready) || (reader.m_dat0_valid && reader.m_dat0_ready) ||
                       (reader.m_dat1_valid && reader.m_dat1_ready);
      if (acceptedAt_ && delivered) deliveredAt_ = plane.cycle();
    });
    // The CompAck names the home's entry, not the line, and the read is the
    // only transaction in the plane
    plane.onFlit([this, &plane](int socket, int link, bool transmit, const Flit& flit) {
      if (!reading_ || link != 0 || flit.kind() != kKindPayload || flit.pos() != 0) return;
      if (flit.computeCrc() != flit.crcField()) return;
      bool request = flit.msgClass() == kClassReq && flit.addr() == line_;
      if (transmit && socket == kReader && request && !sentAt_) sentAt_ = plane.cycle();
      if (!transmit && socket == kHome && request && !arrivedAt_) arrivedAt_ = plane.cycle();
      if (!transmit && socket == kHome && arrivedAt_ && flit.msgClass() == kClassRsp && flit.op() == kOpCompAck &&
          flit.src() == kReader && !compAckAt_) {
        compAckAt_ = plane.cycle();
      }
    });
    first_ = plane.cycle() + kSettle;
  }
  void tick(Plane& plane) override {
    uint64_t now = plane.cycle();
    if (phase_ == Phase::Gap && now >= first_ + read_ * kSpacing) {
      startRead(plane);
    } else if (phase_ == Phase::Read && plane.socket(kReader).coresIdle() && plane.quiet() && compAckAt_ &&
               now > compAckAt_ + kAfterFree && now > windowsEnd()) {
      judge(plane);
      for (int i = 0; i < plane.sockets(); ++i) clearLog(plane, i);
      phase_ = ++read_ < kReads ? Phase::Gap : Phase::Done;
    } else if (phase_ == Phase::Read && now > issuedAt_ + kSpacing) {
      plane.errors().report(now, "ht-timeout: read %d of line 0x%09llx did not complete within %llu cycles", read_,
                            (unsigned long long)line_, (unsigned long long)kSpacing);
      phase_ = Phase::Done;
    }
  }
  bool done(Plane&) override { return phase_ == Phase::Done; }

 private:
  enum class Phase { Gap, Read, Done };
  static constexpr int kHome = 0, kReader = 1, kReads = 8;
  static constexpr int kMemory = 695;
  static constexpr uint32_t kTimeout = 480;
  static constexpr uint64_t kSettle = 600, kSpacing = 1500, kAfterFree = 16;

  void startRead(Plane& plane) {
    line_ = lineAddress(kHome, 0x7300 + read_, plane.config().socket.half);
    seedLine(plane, line_, rng_);
    memoryAt_ = acceptedAt_ = sentAt_ = arrivedAt_ = compAckAt_ = deliveredAt_ = 0;
    irqs_.arm();
    reading_ = true;
    issuedAt_ = plane.cycle();
    plane.socket(kReader).enqueue(0, CoreOp{OpKind::Read, line_, 0});
    phase_ = Phase::Read;
  }

  void judge(Plane& plane) {
    reading_ = false;
    ErrorLog home = readLog(plane, kHome), reader = readLog(plane, kReader);
    uint64_t homeIrq = irqs_.first(kHome), readerIrq = irqs_.first(kReader);
    std::printf("ht-timeout: read %d of line 0x%09llx: request in at the home at %llu, m_req at %llu, CompAck in at "
                "%llu (%llu cycles); home irq at %llu (+%llu), ERR_INFO 0x%03x; requester s_req at %llu, irq at %llu "
                "(+%llu), ERR_INFO 0x%03x\n",
                read_, (unsigned long long)line_, (unsigned long long)arrivedAt_, (unsigned long long)memoryAt_,
                (unsigned long long)compAckAt_, (unsigned long long)(compAckAt_ - arrivedAt_),
                (unsigned long long)homeIrq, (unsigned long long)(homeIrq ? homeIrq - arrivedAt_ : 0), home.info,
                (unsigned long long)acceptedAt_, (unsigned long long)readerIrq,
                (unsigned long long)(readerIrq ? readerIrq - acceptedAt_ : 0), reader.info);
    if (!arrivedAt_ || !memoryAt_ || !acceptedAt_ || !sentAt_ || !compAckAt_) {
      plane.errors().report(plane.cycle(), "ht-timeout: read %d was not seen at every port on its way, case not "
                            "reached", read_);
      return;
    }
    if (compAckAt_ - arrivedAt_ <= kTimeout) {
      plane.errors().report(plane.cycle(), "ht-timeout: read %d held its home entry only %llu cycles, case not "
                            "reached", read_, (unsigned long long)(compAckAt_ - arrivedAt_));
    }
    judgeTimeout(plane, "ht-timeout", kHome, kUnitHt, kErrHtTimeout, line_, homeIrq, home,
                 timeoutWindow(kTimeout, 0, arrivedAt_, memoryAt_), compAckAt_);
    judgeTimeout(plane, "ht-timeout", kReader, kUnitRt, kErrRtTimeout, line_, readerIrq, reader,
                 timeoutWindow(kTimeout, kRtEntries, acceptedAt_, sentAt_), deliveredAt_);
  }

  // The later end of the two windows, once both entries have been seen
  uint64_t windowsEnd() const {
    if (!memoryAt_ || !sentAt_) return ~0ull;
    return std::max(timeoutWindow(kTimeout, 0, arrivedAt_, memoryAt_).latest,
                    timeoutWindow(kTimeout, kRtEntries, acceptedAt_, sentAt_).latest);
  }

  Rng rng_;
  IrqWatch irqs_;
  Phase phase_ = Phase::Gap;
  int read_ = 0;
  bool reading_ = false;
  uint64_t line_ = 0, first_ = 0, issuedAt_ = 0;
  uint64_t memoryAt_ = 0, acceptedAt_ = 0, sentAt_ = 0, arrivedAt_ = 0, compAckAt_ = 0, deliveredAt_ = 0;
};

// An unknown request opcode at the home. Socket 1's RdShared of a line
// homed at socket 0 is replaced on the link by the same flit with another
// OP and a good CRC. The home must drop it, log code 4 at the home tracker
// with the line, set HT_ERR and raise irq. Nothing answers the request, so
// the requester tracker must report it as timed out with code 7, and
// firmware then resets the plane, after which a read of the line completes.
class UnknownOpcode : public Scenario {
 public:
  UnknownOpcode(int op, uint64_t seed) : op_(op), rng_(seed, 47) {}
  void begin(Plane& plane) override {
    line_ = lineAddress(kHome, 0x7400, plane.config().socket.half);
    seedLine(plane, line_, rng_);
    for (int i = 0; i < plane.sockets(); ++i) plane.apb(i, true, kRegTrkTimeout, kTimeout);
    plane.expectError(kHome, kUnitHt, kErrUnexpectedHome);
    plane.expectError(kReader, kUnitRt, kErrRtTimeout);
    irqs_.attach(plane);
    plane.lane(kReader, 0).rewrite([this](Flit& flit) {
      if (!armed_ || flit.kind() != kKindPayload || flit.msgClass() != kClassReq || flit.op() != kOpRdShared ||
          flit.src() != kReader || flit.addr() != line_) {
        return false;
      }
      constexpr int kOpBit = kHdrLsb + 13;
      flit.w[kOpBit / 32] = (flit.w[kOpBit / 32] & ~(7u << (kOpBit % 32))) | (static_cast<uint32_t>(op_) << (kOpBit % 32));
      ++rewritten_;
      return true;
    });
    plane.onSample([this, &plane] {
      if (!armed_) return;
      const Vglc_top& home = plane.top(kHome);
      const Vglc_top& reader = plane.top(kReader);
      if (home.m_req_valid && home.m_req_addr == line_) ++memoryReads_;
      if (!acceptedAt_ && reader.s_req_valid && reader.s_req_ready && reader.s_req_addr == line_) {
        acceptedAt_ = plane.cycle();
      }
    });
    plane.onFlit([this, &plane](int socket, int link, bool transmit, const Flit& flit) {
      if (!armed_ || link != 0 || flit.kind() != kKindPayload || flit.pos() != 0 || flit.addr() != line_) return;
      if (transmit && socket == kReader && flit.msgClass() == kClassReq && !sentAt_) sentAt_ = plane.cycle();
      if (transmit && socket == kHome) ++answers_;
      if (!transmit && socket == kHome && flit.msgClass() == kClassReq && flit.op() == op_ &&
          flit.computeCrc() == flit.crcField() && !arrivedAt_) {
        arrivedAt_ = plane.cycle();
      }
    });
    issueAt_ = plane.cycle() + kSettle;
  }
  void tick(Plane& plane) override {
    uint64_t now = plane.cycle();
    switch (phase_) {
      case Phase::Settle:
        if (now < issueAt_) break;
        armed_ = true;
        irqs_.arm();
        plane.socket(kReader).issueRaw(kSreqRdShared, line_);
        phase_ = Phase::Lost;
        break;
      case Phase::Lost: {
        uint64_t readerIrq = irqs_.first(kReader);
        uint64_t limit = sentAt_ ? timeoutWindow(kTimeout, kRtEntries, acceptedAt_, sentAt_).latest : now + 1;
        if ((readerIrq && now >= readerIrq + 8) || (sentAt_ && now > limit + 100) || now > issueAt_ + kLostLimit) {
          judge(plane);
          std::printf("unknown-op: firmware resets the plane at cycle %llu\n", (unsigned long long)now);
          armed_ = false;
          plane.clearExpectedErrors();
          plane.reset(12);
          readAt_ = plane.cycle() + kSettle;
          phase_ = Phase::Reset;
        }
        break;
      }
      case Phase::Reset:
        if (now < readAt_) break;
        grants_ = plane.socket(kReader).stats().completions[kGrantS];
        plane.socket(kReader).enqueue(0, CoreOp{OpKind::Read, line_, 0});
        phase_ = Phase::Read;
        break;
      case Phase::Read:
        if (!plane.socket(kReader).coresIdle() || !plane.quiet()) break;
        if (plane.socket(kReader).stats().completions[kGrantS] != grants_ + 1) {
          plane.errors().report(now, "unknown-op: the read of line 0x%09llx after the reset did not complete with "
                                "GRANT_S", (unsigned long long)line_);
        }
        phase_ = Phase::Done;
        break;
      case Phase::Done:
        break;
    }
  }
  bool done(Plane&) override { return phase_ == Phase::Done; }

 private:
  enum class Phase { Settle, Lost, Reset, Read, Done };
  static constexpr int kHome = 0, kReader = 1;
  static constexpr uint32_t kTimeout = 1500;
  static constexpr uint64_t kSettle = 600, kLostLimit = 4000;

  void judge(Plane& plane) {
    Errors& errors = plane.errors();
    ErrorLog home = readLog(plane, kHome), reader = readLog(plane, kReader);
    uint64_t homeIrq = irqs_.first(kHome);
    std::printf("unknown-op: RdShared of line 0x%09llx sent at %llu, %d flit rewritten to OP %d, in at the home at "
                "%llu; home irq at %llu, ERR_INFO 0x%03x, line 0x%09llx, IRQ_STATUS 0x%02x, irq %d, %d m_req for "
                "the line, %d messages back; requester irq at %llu, ERR_INFO 0x%03x\n",
                (unsigned long long)line_, (unsigned long long)sentAt_, rewritten_, op_,
                (unsigned long long)arrivedAt_, (unsigned long long)homeIrq, home.info,
                (unsigned long long)home.addr, home.irqStatus, home.irq, memoryReads_, answers_,
                (unsigned long long)irqs_.first(kReader), reader.info);
    if (!rewritten_ || !arrivedAt_) {
      errors.report(plane.cycle(), "unknown-op: the rewritten request never reached the home, case not reached");
      return;
    }
    if (!home.valid() || home.code() != kErrUnexpectedHome || home.unit() != kUnitHt || home.addr != line_) {
      errors.report(plane.cycle(), "unknown-op: socket 0 should log code 4 at the home tracker for line 0x%09llx "
                    "after a request with OP %d; ERR_INFO 0x%03x, line 0x%09llx",
                    (unsigned long long)line_, op_, home.info, (unsigned long long)home.addr);
    }
    if (!(home.irqStatus & (1u << kUnitHt)) || !home.irq || !homeIrq) {
      errors.report(plane.cycle(), "unknown-op: socket 0 did not raise HT_ERR and irq (IRQ_STATUS 0x%02x, irq %d)",
                    home.irqStatus, home.irq);
    }
    if (memoryReads_) errors.report(plane.cycle(), "unknown-op: the home read memory for the dropped request");
    if (answers_) errors.report(plane.cycle(), "unknown-op: the home sent %d messages about the dropped request", answers_);
    judgeTimeout(plane, "unknown-op", kReader, kUnitRt, kErrRtTimeout, line_, irqs_.first(kReader), reader,
                 timeoutWindow(kTimeout, kRtEntries, acceptedAt_, sentAt_), ~0ull);
  }

  int op_;
  Rng rng_;
  IrqWatch irqs_;
  Phase phase_ = Phase::Settle;
  bool armed_ = false;
  int rewritten_ = 0, memoryReads_ = 0, answers_ = 0;
  uint64_t line_ = 0, issueAt_ = 0, readAt_ = 0, grants_ = 0, acceptedAt_ = 0, sentAt_ = 0, arrivedAt_ = 0;
};

// Short bursts of random sharing with idle gaps, so that the units gate off
// and wake between them, and TRK_TIMEOUT at 200 cycles, so that the
// trackers report timeouts in every burst. Firmware clears both logs after
// each burst, so that irq rises again in the next. Run with --test-mode, the
// ports of both runs must be equal in every cycle.
class GatedBursts : public Scenario {
 public:
  explicit GatedBursts(const RunOptions& options) : rng_(options.seed, 49) {}
  void begin(Plane& plane) override {
    int half = plane.config().socket.half;
    for (int home = 0; home < plane.sockets(); ++home) {
      for (int j = 0; j < kLinesPerHome; ++j) {
        uint64_t line = lineAddress(home, 0x7500 + rng_.below(1 << 16), half);
        seedLine(plane, line, rng_);
        lines_.push_back(line);
      }
    }
    for (int i = 0; i < plane.sockets(); ++i) {
      plane.apb(i, true, kRegTrkTimeout, kTimeout);
      plane.expectError(i, kUnitHt, kErrHtTimeout);
      plane.expectError(i, kUnitRt, kErrRtTimeout);
    }
    irqs_.attach(plane);
    nextAt_ = plane.cycle() + kSettle;
  }
  void tick(Plane& plane) override {
    uint64_t now = plane.cycle();
    if (phase_ == Phase::Gap && now >= nextAt_) {
      enqueueBurst(plane);
      burstAt_ = now;
      phase_ = Phase::Burst;
    } else if (phase_ == Phase::Burst && coresIdle(plane) && plane.quiet()) {
      for (int i = 0; i < plane.sockets(); ++i) clearLog(plane, i);
      nextAt_ = plane.cycle() + kGapMin + rng_.below(kGapSpread);
      phase_ = ++burst_ < kBursts ? Phase::Gap : Phase::Done;
    } else if (phase_ == Phase::Burst && now > burstAt_ + kBurstLimit) {
      plane.errors().report(now, "gated-bursts: burst %d did not finish within %llu cycles", burst_,
                            (unsigned long long)kBurstLimit);
      phase_ = Phase::Done;
    }
  }
  bool done(Plane&) override { return phase_ == Phase::Done; }
  void finish(Plane& plane) override {
    for (int i = 0; i < plane.sockets(); ++i) {
      std::printf("gated-bursts: socket %d raised irq %llu times in %d bursts, first at cycles%s\n", i,
                  (unsigned long long)irqs_.rises(i), burst_, irqs_.risesText(i).c_str());
      if (!irqs_.rises(i)) {
        plane.errors().report(plane.cycle(), "gated-bursts: socket %d reported no tracker timeout, case not reached", i);
      }
    }
  }

 private:
  enum class Phase { Gap, Burst, Done };
  static constexpr int kLinesPerHome = 4, kBursts = 6, kOpsMin = 3, kOpsSpread = 4;
  static constexpr uint32_t kTimeout = 200;
  static constexpr uint64_t kSettle = 600, kGapMin = 400, kGapSpread = 800, kBurstLimit = 20000;

  void enqueueBurst(Plane& plane) {
    for (int s = 0; s < plane.sockets(); ++s) {
      for (int c = 0; c < plane.socket(s).cores(); ++c) {
        uint64_t ops = kOpsMin + rng_.below(kOpsSpread);
        for (uint64_t n = 0; n < ops; ++n) {
          uint64_t pick = rng_.below(100);
          OpKind kind = pick < 50 ? OpKind::Read : pick < 85 ? OpKind::Write : OpKind::Flush;
          uint64_t line = lines_[rng_.below(lines_.size())];
          plane.socket(s).enqueue(c, CoreOp{kind, line, static_cast<int>(rng_.below(40))});
        }
      }
    }
  }

  Rng rng_;
  IrqWatch irqs_;
  std::vector<uint64_t> lines_;
  Phase phase_ = Phase::Gap;
  int burst_ = 0;
  uint64_t nextAt_ = 0, burstAt_ = 0;
};

}  // namespace

std::unique_ptr<Scenario> makeFaultScenario(const RunOptions& options) {
  const std::string& name = options.scenario;
  if (name == "phy-awake-own") return std::unique_ptr<Scenario>(new PhyStayAwake(1, options.seed));
  if (name == "phy-awake-partner") return std::unique_ptr<Scenario>(new PhyStayAwake(0, options.seed));
  if (name == "retrain-replay-a") return std::unique_ptr<Scenario>(new RetrainReplay(false, options.seed));
  if (name == "retrain-replay-b") return std::unique_ptr<Scenario>(new RetrainReplay(true, options.seed));
  if (name == "ht-timeout") return std::unique_ptr<Scenario>(new HomeTimeout(options.seed));
  if (name == "unknown-op-3") return std::unique_ptr<Scenario>(new UnknownOpcode(3, options.seed));
  if (name == "unknown-op-7") return std::unique_ptr<Scenario>(new UnknownOpcode(7, options.seed));
  if (name == "gated-bursts") return std::unique_ptr<Scenario>(new GatedBursts(options));
  return nullptr;
}

}  // namespace glc
