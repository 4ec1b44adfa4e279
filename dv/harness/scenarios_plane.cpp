// Plane-level scenarios: failed and cut links, long error runs, resets
#include "scenarios_plane.h"
#include "scenarios_fault.h"
#include "scenarios_power.h"
#include "scenarios_port.h"

#include <algorithm>

namespace glc {

namespace {

// A workload or scenario with the plane checks of the options around it
class Checked : public Scenario {
 public:
  Checked(std::unique_ptr<Scenario> base, const PlaneOptions& options) : base_(std::move(base)), options_(options) {}
  void tune(PlaneConfig& config) override { base_->tune(config); }
  void begin(Plane& plane) override {
    base_->begin(plane);
    start_ = plane.cycle();
    if (options_.cutLink >= 0) {
      replayTimeout_ = plane.apb(options_.cutSocket, false, kRegReplayTimeout, 0).data & 0xffff;
      replayLimit_ = plane.apb(options_.cutSocket, false, kRegReplayLimit, 0).data & 0xff;
    }
  }
  void tick(Plane& plane) override {
    base_->tick(plane);
    if (options_.cutLink >= 0 && !cutAt_ && plane.cycle() >= start_ + options_.cutAfter) {
      cutAt_ = plane.cycle();
      errorsAtCut_ = plane.errors().count();
      std::printf("cutting link %d:%d in traffic at cycle %llu\n", options_.cutSocket, options_.cutLink,
                  (unsigned long long)cutAt_);
      plane.cutLink(options_.cutSocket, options_.cutLink);
    }
  }
  bool done(Plane& plane) override { return base_->done(plane); }
  void finish(Plane& plane) override {
    base_->finish(plane);
    if (options_.expectFill) checkFill(plane);
    if (options_.minReplays || options_.minDataSecond) checkErrors(plane);
    if (options_.cutLink >= 0) checkCut(plane);
  }

 private:
  // The detour hop leaves each end of the failed link on dimension
  // (d + 1) mod n, into the input buffer of the next router
  void checkFill(Plane& plane) {
    const PlaneConfig& config = plane.config();
    if (config.failLink < 0) {
      plane.errors().report(plane.cycle(), "detour fill: no failed link in this run");
      return;
    }
    int d = config.failLink, n = plane.dimension();
    int detour = (d + 1) % n;
    for (int end : {config.failSocket, config.failSocket ^ (1 << d)}) {
      const LaneBuffer& buffer = plane.laneBuffer(end, detour);
      std::printf("detour %d->%d: peak %d flits in the partner's input buffer, shared part %d of %d, "
                  "%llu cycles with the shared part full\n",
                  end, end ^ (1 << detour), buffer.peakTotal, buffer.peakShared, kSharedPool,
                  (unsigned long long)buffer.cyclesShared);
      if (buffer.peakShared < kSharedFull) {
        plane.errors().report(plane.cycle(), "detour fill: the input buffer behind detour %d->%d never filled "
                              "(shared part peaked at %d of %d), case not reached",
                              end, end ^ (1 << detour), buffer.peakShared, kSharedPool);
      }
    }
  }

  void checkErrors(Plane& plane) {
    uint64_t dataSecond = 0, forced = 0, fewest = ~0ULL;
    for (int i = 0; i < plane.sockets(); ++i) {
      for (int k = 0; k < plane.dimension(); ++k) {
        if (!plane.linkUsed(i, k)) continue;
        dataSecond += plane.laneErrors(i, k).dataSecondHit;
        forced += plane.laneErrors(i, k).forced;
        uint64_t replayed = plane.lane(i, k).monitor.replayed();
        fewest = std::min(fewest, replayed);
        if (replayed < options_.minReplays) {
          plane.errors().report(plane.cycle(), "errors: link %d->%d replayed %llu flits, fewer than %llu, "
                                "case not reached", i, i ^ (1 << k), (unsigned long long)replayed,
                                (unsigned long long)options_.minReplays);
        }
      }
    }
    std::printf("errors: second flits of data packets hit %llu times (%llu forced), fewest replayed flits "
                "on a link direction %llu\n",
                (unsigned long long)dataSecond, (unsigned long long)forced, (unsigned long long)fewest);
    if (dataSecond < options_.minDataSecond) {
      plane.errors().report(plane.cycle(), "errors: %llu second flits of data packets hit, fewer than %llu, "
                            "case not reached", (unsigned long long)dataSecond,
                            (unsigned long long)options_.minDataSecond);
    }
  }

  // A link cut in traffic: every end that has flits to deliver must reach
  // the replay limit, fail its retrain and go down with error 8 and the
  // interrupt, and the harness must stop with that report
  void checkCut(Plane& plane) {
    Errors& errors = plane.errors();
    int s = options_.cutSocket, k = options_.cutLink;
    if (!cutAt_) {
      errors.report(plane.cycle(), "link-cut: the traffic ended before the cut, case not reached");
      return;
    }
    if (errorsAtCut_) errors.report(plane.cycle(), "link-cut: %d errors before the cut", errorsAtCut_);
    uint64_t bound = 4ULL * (replayLimit_ + 1) * replayTimeout_;
    bool asSpecified = errorsAtCut_ == 0;
    int downEnds = 0;
    for (int end : {s, s ^ (1 << k)}) {
      const LaneErrors& lane = plane.laneErrors(end, k);
      bool owes = plane.lane(end, k).monitor.missing() > 0 || lane.payloadAfterCut > 0;
      const LinkDownEvent* event = nullptr;
      for (const LinkDownEvent& e : plane.linkDowns()) {
        if (e.socket == end && e.link == k) event = &e;
      }
      if (!event) {
        if (owes) {
          errors.report(plane.cycle(), "link-cut: socket %d had flits to deliver on link %d but the link never "
                        "went down", end, k);
          asSpecified = false;
        }
        continue;
      }
      ++downEnds;
      int code = (event->errInfo >> 8) & 0xf, unit = (event->errInfo >> 4) & 7;
      if (event->cycle > cutAt_ + bound) {
        errors.report(plane.cycle(), "link-cut: socket %d link %d went down %llu cycles after the cut, bound %llu",
                      end, k, (unsigned long long)(event->cycle - cutAt_), (unsigned long long)bound);
        asSpecified = false;
      }
      if (!(event->errInfo & 1) || code != kErrReplayLimit || unit != 3 + k) {
        errors.report(plane.cycle(), "link-cut: socket %d logged code %d unit %d, not code %d for link %d", end, code,
                      unit, kErrReplayLimit, k);
        asSpecified = false;
      }
      if (!event->irq || !((event->irqStatus >> 3) & (1u << k)) || !((event->status >> 4) & (1u << k))) {
        asSpecified = false;
      }
    }
    for (const LinkDownEvent& e : plane.linkDowns()) {
      if (e.link != k || (e.socket != s && e.socket != (s ^ (1 << k)))) {
        errors.report(plane.cycle(), "link-cut: socket %d link %d went down as well", e.socket, e.link);
        asSpecified = false;
      }
    }
    if (downEnds == 0) {
      errors.report(plane.cycle(), "link-cut: no end of the cut link went down");
      asSpecified = false;
    }
    if (asSpecified) {
      std::printf("link-cut: the plane stopped as specified: link %d:%d down at %d end%s with error code %d "
                  "and the interrupt within %llu cycles of the cut\n",
                  s, k, downEnds, downEnds == 1 ? "" : "s", kErrReplayLimit, (unsigned long long)bound);
    }
  }

  std::unique_ptr<Scenario> base_;
  PlaneOptions options_;
  uint64_t start_ = 0, cutAt_ = 0;
  int errorsAtCut_ = 0;
  uint32_t replayTimeout_ = 0, replayLimit_ = 0;
};

// Whole-plane reset in mid-traffic, then an access on every port in the
// first cycle after reset: s_req, s_snp, answers for idle snoop slots on
// s_rsp and both s_dat lanes, every m_* ready high, and an APB read
class ResetPorts : public Scenario {
 public:
  ResetPorts(std::unique_ptr<Scenario> base, uint64_t seed) : base_(std::move(base)), rng_(seed, 21) {}
  void tune(PlaneConfig& config) override { base_->tune(config); }
  void begin(Plane& plane) override {
    base_->begin(plane);
    resetAt_ = plane.cycle() + 1500 + rng_.below(1500);
  }
  void tick(Plane& plane) override {
    base_->tick(plane);
    if (phase_ == 0 && plane.cycle() >= resetAt_) {
      resetInTraffic(plane);
    } else if (phase_ == 1 && !plane.pokesPending() && plane.cycle() >= settleAt_) {
      checkLog(plane);
    } else if (phase_ == 1 && plane.pokesPending() && plane.cycle() > deadline_) {
      plane.errors().report(plane.cycle(), "reset-ports: the answers driven in the first cycle after reset "
                            "were not all accepted within 2,000 cycles");
      phase_ = 2;
    } else if (phase_ == 1 && plane.pokesPending()) {
      settleAt_ = plane.cycle() + 8;
    }
  }
  bool done(Plane& plane) override { return phase_ == 2 && base_->done(plane); }

 private:
  static constexpr int kPoked = 2;

  void resetInTraffic(Plane& plane) {
    std::printf("plane reset at cycle %llu\n", (unsigned long long)plane.cycle());
    plane.reset(12);
    plane.socket(1).issueRaw(kSreqRdShared, lineAddress(0, 0x3101, 0));
    plane.socket(0).issueRawConsult(kConsultShared, lineAddress(0, 0x3102, 0));
    for (int i = 0; i < plane.sockets(); ++i) {
      ResetPoke poke;
      poke.mReady = true;
      if (i == kPoked) {
        poke.rsp = true;
        poke.rspOp = kSrspSnpI;
        poke.rspTag = 5;
        for (int lane = 0; lane < 2; ++lane) {
          poke.dat[lane] = true;
          poke.datKind[lane] = kSdatSnp;
          poke.datTag[lane] = 6 + lane;
        }
      }
      plane.pokeAfterReset(i, poke);
    }
    plane.expectError(kPoked, 1, 5);
    plane.run(12);
    ApbResult id = plane.apb(3, false, kRegId, 0);
    if (!id.done || id.error || id.data != kIdValue) {
      plane.errors().report(plane.cycle(), "reset-ports: ID read started in the first cycle after reset gave "
                            "0x%08x%s", id.data, id.error ? " with PSLVERR" : "");
    }
    checkFirstCycle(plane);
    phase_ = 1;
    deadline_ = plane.cycle() + 2000;
    settleAt_ = plane.cycle() + 8;
  }

  void checkFirstCycle(Plane& plane) {
    const FirstCycle& poked = plane.firstCycle(kPoked);
    bool reached = plane.firstCycle(1).sReq && plane.firstCycle(0).sSnp && poked.sRsp && poked.sDat0 &&
                   poked.sDat1 && plane.firstCycle(3).apb;
    for (int i = 0; i < plane.sockets(); ++i) {
      const FirstCycle& f = plane.firstCycle(i);
      reached = reached && f.seen && f.mReadyHigh;
      if (f.mValid) {
        plane.errors().report(plane.cycle(), "reset-ports: socket %d presents an m_* transfer in the first cycle "
                              "after reset", i);
      }
    }
    if (!reached) {
      plane.errors().report(plane.cycle(), "reset-ports: not every port had an access in the first cycle after "
                            "reset, case not reached");
    }
  }

  // Answers for idle snoop slots are dropped and logged as code 5 at the
  // requester tracker, and the three reports overflow the log
  void checkLog(Plane& plane) {
    phase_ = 2;
    uint32_t info = plane.apb(kPoked, false, kRegErrInfo, 0).data;
    uint32_t irqStatus = plane.apb(kPoked, false, kRegIrqStatus, 0).data;
    int code = (info >> 8) & 0xf, unit = (info >> 4) & 7;
    std::printf("reset-ports: idle-slot answers accepted by cycle %llu, socket %d logs code %d unit %d%s, "
                "IRQ_STATUS 0x%02x, irq %d\n",
                (unsigned long long)plane.cycle(), kPoked, code, unit, info & 2 ? " with overflow" : "", irqStatus,
                plane.top(kPoked).irq);
    if (!(info & 1) || code != 5 || unit != 1 || !(info & 2) || !(irqStatus & 2) || !plane.top(kPoked).irq) {
      plane.errors().report(plane.cycle(), "reset-ports: answers for idle snoop slots should log code 5 at the "
                            "requester tracker with overflow and raise irq; ERR_INFO 0x%03x, IRQ_STATUS 0x%02x",
                            info, irqStatus);
    }
  }

  std::unique_ptr<Scenario> base_;
  Rng rng_;
  uint64_t resetAt_ = 0, deadline_ = 0, settleAt_ = 0;
  int phase_ = 0;
};

enum LinkCommand { kCmdStbyReq = 2, kCmdStbyAck = 3, kCmdAwake = 5, kCmdInit = 6, kCmdInitAck = 7 };

int command(const Flit& flit) { return static_cast<int>(flit.bits(kCtrlLsb + 2, 3)); }
int ackOf(const Flit& flit) { return static_cast<int>(flit.bits(kCtrlLsb + 13, 8)); }

// The flit that socket i sent on link k in the last cycle, still in the
// cable of the PHY model
bool lastSent(Plane& plane, int socket, int link, Flit* flit) {
  return plane.linkUsed(socket, link) && plane.lane(socket, link).pop(plane.cycle() - 1, flit);
}

// One bit error on that flit, so that it reaches the partner with a bad CRC
void corruptLastSent(Plane& plane, int socket, int link, Flit flit) {
  flit.flip(0);
  plane.lane(socket, link).push(plane.cycle() - 1, true, flit);
}

// Bit errors on standby and wake commands. After a burst the first three
// STBY_REQ and the first three STBY_ACK flits on the wire are hit, and once
// every link sleeps, a read wakes the links on its path and the first three
// AWAKE flits are hit. Commands repeat until answered, so each error may
// only delay: every link must still sleep within 1,000 cycles of the last
// transaction, the read must complete, each hit must be counted once at its
// receiver, and no link may replay, retrain, go down or log an error.
class CommandErrors : public Scenario {
 public:
  CommandErrors(std::unique_ptr<Scenario> base, uint64_t seed) : base_(std::move(base)), rng_(seed, 25) {}
  void tune(PlaneConfig& config) override { base_->tune(config); }
  void begin(Plane& plane) override {
    base_->begin(plane);
    plane.onFlit([this](int, int, bool transmit, const Flit& flit) {
      if (transmit && flit.kind() == kKindIdle && command(flit) == kCmdInit && seenPayload_) ++inits_;
      if (transmit && flit.kind() == kKindPayload) seenPayload_ = true;
    });
  }
  void tick(Plane& plane) override {
    base_->tick(plane);
    uint64_t now = plane.cycle();
    switch (phase_) {
      case Phase::Burst:
        if (base_->done(plane) && plane.quiet()) {
          last_ = plane.lastActivity();
          before_ = counters(plane);
          phase_ = Phase::Standby;
        }
        break;
      case Phase::Standby:
        hit(plane, kCmdStbyReq, &standbyRequests_);
        hit(plane, kCmdStbyAck, &standbyAcks_);
        last_ = std::max(last_, plane.lastActivity());
        if (plane.allLinksAsleep()) {
          std::printf("command-crc: every link in standby %llu cycles after the last transaction, %d STBY_REQ and %d "
                      "STBY_ACK hit\n",
                      (unsigned long long)(now - last_), standbyRequests_, standbyAcks_);
          if (now > last_ + kStandbyLimit) {
            plane.errors().report(now, "command-crc: links in standby %llu cycles after the last transaction, limit %llu",
                                  (unsigned long long)(now - last_), (unsigned long long)kStandbyLimit);
          }
          int home = plane.sockets() - 1;
          uint64_t line = lineAddress(home, 0x6f00, plane.config().socket.half);
          seedLine(plane, line, rng_);
          reads_ = plane.socket(0).stats().completions[kGrantS];
          plane.socket(0).enqueue(0, CoreOp{OpKind::Read, line, 0});
          wakeStart_ = now;
          phase_ = Phase::Wake;
        } else if (now > last_ + kSettleLimit) {
          plane.errors().report(now, "command-crc: the links did not reach standby within %llu cycles",
                                (unsigned long long)kSettleLimit);
          phase_ = Phase::Done;
        }
        break;
      case Phase::Wake:
        hit(plane, kCmdAwake, &awakes_);
        if (plane.socket(0).coresIdle() && plane.quiet()) {
          std::printf("command-crc: the read that woke the links took %llu cycles, %d AWAKE hit\n",
                      (unsigned long long)(now - wakeStart_), awakes_);
          if (plane.socket(0).stats().completions[kGrantS] != reads_ + 1) {
            plane.errors().report(now, "command-crc: the read after standby did not complete with GRANT_S");
          }
          judge(plane);
          phase_ = Phase::Done;
        } else if (now > wakeStart_ + kSettleLimit) {
          plane.errors().report(now, "command-crc: the read after standby did not complete within %llu cycles",
                                (unsigned long long)kSettleLimit);
          phase_ = Phase::Done;
        }
        break;
      case Phase::Done:
        break;
    }
  }
  bool done(Plane& plane) override { return phase_ == Phase::Done && base_->done(plane); }

 private:
  enum class Phase { Burst, Standby, Wake, Done };
  static constexpr uint64_t kStandbyLimit = 1000;
  static constexpr uint64_t kSettleLimit = 6000;
  static constexpr int kHitsPerKind = 3;

  struct Counts {
    uint64_t crc[kMaxSockets][kLinks] = {};
    uint64_t replays[kMaxSockets][kLinks] = {};
  };

  Counts counters(Plane& plane) {
    Counts c;
    for (int i = 0; i < plane.sockets(); ++i) {
      for (int k = 0; k < plane.dimension(); ++k) {
        c.crc[i][k] = plane.apb(i, false, kRegLinkCrcErr + 0x20 * k, 0).data;
        c.replays[i][k] = plane.apb(i, false, kRegLinkReplay + 0x20 * k, 0).data;
      }
    }
    return c;
  }

  // The first flits of a command kind anywhere in the plane
  void hit(Plane& plane, int kind, int* count) {
    for (int i = 0; i < plane.sockets(); ++i) {
      for (int k = 0; k < plane.dimension(); ++k) {
        Flit flit;
        if (*count >= kHitsPerKind || !lastSent(plane, i, k, &flit)) continue;
        if (flit.kind() != kKindIdle || command(flit) != kind) continue;
        corruptLastSent(plane, i, k, flit);
        ++*count;
        ++hits_[i ^ (1 << k)][k];
      }
    }
  }

  void judge(Plane& plane) {
    if (!standbyRequests_ || !standbyAcks_ || !awakes_) {
      plane.errors().report(plane.cycle(), "command-crc: hit %d STBY_REQ, %d STBY_ACK and %d AWAKE, case not reached",
                            standbyRequests_, standbyAcks_, awakes_);
    }
    Counts after = counters(plane);
    for (int i = 0; i < plane.sockets(); ++i) {
      for (int k = 0; k < plane.dimension(); ++k) {
        if (!plane.linkUsed(i, k)) continue;
        uint64_t crc = after.crc[i][k] - before_.crc[i][k], replays = after.replays[i][k] - before_.replays[i][k];
        if (crc != hits_[i][k]) {
          plane.errors().report(plane.cycle(), "command-crc: socket %d link %d counted %llu CRC errors, %d command "
                                "flits reached it with one", i, k, (unsigned long long)crc, hits_[i][k]);
        }
        if (replays) {
          plane.errors().report(plane.cycle(), "command-crc: socket %d link %d replayed %llu times, though no payload "
                                "flit was lost", i, k, (unsigned long long)replays);
        }
      }
      uint32_t info = plane.apb(i, false, kRegErrInfo, 0).data;
      if (info & 1) {
        plane.errors().report(plane.cycle(), "command-crc: socket %d logged error code %d unit %d", i, (info >> 8) & 0xf,
                              (info >> 4) & 7);
      }
    }
    if (inits_) plane.errors().report(plane.cycle(), "command-crc: %d INIT flits after traffic, a link retrained", inits_);
  }

  std::unique_ptr<Scenario> base_;
  Rng rng_;
  Phase phase_ = Phase::Burst;
  uint64_t last_ = 0, wakeStart_ = 0, reads_ = 0;
  Counts before_;
  int standbyRequests_ = 0, standbyAcks_ = 0, awakes_ = 0, inits_ = 0;
  int hits_[kMaxSockets][kLinks] = {};
  bool seenPayload_ = false;
};

// A retrain in traffic. From 3,000 cycles into the run, every payload flit
// that socket 0 sends on link 0 gets a bit error, until the link starts to
// retrain. The sender must reach its replay limit, retrain with its partner
// only answering INIT, and replay from its oldest unacknowledged flit, and
// the run must then finish with nothing lost, no error logged and no link
// down. Firmware sets the replay limit to 4, so that the link is stalled for
// about 1,100 cycles, within the 2,000 cycles that the presence check gives
// a snoop on its way.
class Retrain : public Scenario {
 public:
  explicit Retrain(std::unique_ptr<Scenario> base) : base_(std::move(base)) {}
  void tune(PlaneConfig& config) override { base_->tune(config); }
  void begin(Plane& plane) override {
    base_->begin(plane);
    start_ = plane.cycle();
    for (int i = 0; i < plane.sockets(); ++i) plane.apb(i, true, kRegReplayLimit, kReplayLimit);
    timeout_ = plane.apb(kSender, false, kRegReplayTimeout, 0).data & 0xffff;
    limit_ = plane.apb(kSender, false, kRegReplayLimit, 0).data & 0xff;
    replaysBefore_ = plane.apb(kSender, false, kRegLinkReplay + 0x20 * kLink, 0).data;
    plane.onFlit([this](int socket, int link, bool transmit, const Flit& flit) {
      if (link != kLink) return;
      if (!transmit && socket == kSender && flit.computeCrc() == flit.crcField()) ack_ = ackOf(flit);
      if (!transmit) return;
      bool idle = flit.kind() == kKindIdle;
      if (socket != kSender) {
        if (idle && command(flit) == kCmdInit && faultAt_) ++partnerInits_;
        if (idle && command(flit) == kCmdInitAck && faultAt_) ++initAcks_;
        return;
      }
      if (idle && command(flit) == kCmdInit && faultAt_ && !retrainAt_) retrainAt_ = now_;
      if (!idle && retrainAt_ && !resumed_) {
        resumed_ = true;
        resumeSeq_ = flit.seq();
        resumeAck_ = ack_;
      }
    });
  }
  void tick(Plane& plane) override {
    base_->tick(plane);
    now_ = plane.cycle();
    if (!faultAt_ && now_ >= start_ + kFaultAfter) {
      faultAt_ = now_;
      std::printf("retrain: bit errors on every payload flit of socket %d link %d from cycle %llu\n", kSender, kLink,
                  (unsigned long long)now_);
    }
    Flit flit;
    if (faultAt_ && !retrainAt_ && lastSent(plane, kSender, kLink, &flit) && flit.kind() == kKindPayload) {
      corruptLastSent(plane, kSender, kLink, flit);
      ++corrupted_;
    }
  }
  bool done(Plane& plane) override { return base_->done(plane); }
  void finish(Plane& plane) override {
    base_->finish(plane);
    Errors& errors = plane.errors();
    uint64_t replays = plane.apb(kSender, false, kRegLinkReplay + 0x20 * kLink, 0).data - replaysBefore_;
    std::printf("retrain: %llu payload flits hit, retrain started %llu cycles after the fault with %llu replays, "
                "partner sent %d INIT_ACK and %d INIT; first payload flit after it has sequence %d, last ACK %d\n",
                (unsigned long long)corrupted_, (unsigned long long)(retrainAt_ ? retrainAt_ - faultAt_ : 0),
                (unsigned long long)replays, initAcks_, partnerInits_, resumeSeq_, resumeAck_);
    if (!faultAt_ || !corrupted_) {
      errors.report(plane.cycle(), "retrain: the traffic ended before the fault, case not reached");
      return;
    }
    if (!retrainAt_) {
      errors.report(plane.cycle(), "retrain: socket %d never retrained link %d, case not reached", kSender, kLink);
      return;
    }
    uint64_t bound = (limit_ + 2) * (timeout_ + 4ULL * plane.config().phyLatency + kReplayFlits);
    if (retrainAt_ - faultAt_ > bound) {
      errors.report(plane.cycle(), "retrain: the retrain started %llu cycles after the fault, bound %llu",
                    (unsigned long long)(retrainAt_ - faultAt_), (unsigned long long)bound);
    }
    if (replays < limit_) {
      errors.report(plane.cycle(), "retrain: socket %d link %d retrained after %llu replays, below the limit of %u",
                    kSender, kLink, (unsigned long long)replays, limit_);
    }
    if (partnerInits_) errors.report(plane.cycle(), "retrain: the partner sent %d INIT flits, it must stay up", partnerInits_);
    if (!initAcks_) errors.report(plane.cycle(), "retrain: the partner never answered INIT with INIT_ACK");
    if (!resumed_) {
      errors.report(plane.cycle(), "retrain: socket %d sent no payload flit after the retrain", kSender);
    } else if (resumeSeq_ != ((resumeAck_ + 1) & 0xff)) {
      errors.report(plane.cycle(), "retrain: the first payload flit after the retrain has sequence %d, the oldest "
                    "unacknowledged flit is %d", resumeSeq_, (resumeAck_ + 1) & 0xff);
    }
    if (!plane.linkDowns().empty()) errors.report(plane.cycle(), "retrain: a link went down");
    for (int i = 0; i < plane.sockets(); ++i) {
      uint32_t info = plane.apb(i, false, kRegErrInfo, 0).data;
      if (info & 1) {
        errors.report(plane.cycle(), "retrain: socket %d logged error code %d unit %d", i, (info >> 8) & 0xf,
                      (info >> 4) & 7);
      }
    }
  }

 private:
  static constexpr int kSender = 0, kLink = 0;
  static constexpr uint64_t kFaultAfter = 3000;
  static constexpr uint32_t kReplayLimit = 4;

  std::unique_ptr<Scenario> base_;
  uint64_t start_ = 0, now_ = 0, faultAt_ = 0, retrainAt_ = 0, corrupted_ = 0, replaysBefore_ = 0;
  uint32_t timeout_ = 0, limit_ = 0;
  int ack_ = 0, resumeSeq_ = -1, resumeAck_ = -1, partnerInits_ = 0, initAcks_ = 0;
  bool resumed_ = false;
};

}  // namespace

std::unique_ptr<Scenario> makePlaneScenario(const RunOptions& options, const PlaneOptions& plane,
                                            std::string* error) {
  if (options.scenario == "reset-ports") {
    RunOptions base = options;
    base.scenario.clear();
    base.workload = "random-share";
    std::unique_ptr<Scenario> workload = makeScenario(base, error);
    if (!workload) return nullptr;
    return std::unique_ptr<Scenario>(new ResetPorts(std::move(workload), options.seed));
  }
  if (options.scenario == "command-crc" || options.scenario == "retrain") {
    RunOptions base = options;
    base.scenario.clear();
    base.workload = "random-share";
    std::unique_ptr<Scenario> workload = makeScenario(base, error);
    if (!workload) return nullptr;
    if (options.scenario == "retrain") return std::unique_ptr<Scenario>(new Retrain(std::move(workload)));
    return std::unique_ptr<Scenario>(new CommandErrors(std::move(workload), options.seed));
  }
  if (std::unique_ptr<Scenario> fault = makeFaultScenario(options)) return fault;
  if (std::unique_ptr<Scenario> power = makePowerScenario(options)) return power;
  if (std::unique_ptr<Scenario> port = makePortScenario(options)) return port;
  std::unique_ptr<Scenario> scenario = makeScenario(options, error);
  if (!scenario) return nullptr;
  if (plane.cutLink >= 0 || plane.expectFill || plane.minReplays || plane.minDataSecond) {
    return std::unique_ptr<Scenario>(new Checked(std::move(scenario), plane));
  }
  return scenario;
}

}  // namespace glc
