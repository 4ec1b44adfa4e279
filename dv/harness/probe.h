// Throughput probe: why each link slot was idle, and where the reads spend
// their time, in the probe build of the harness only
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

#include "plane.h"

namespace glc {

class ThroughputProbe {
 public:
  // Idle causes of one link direction, counted at the router's output
  // allocation, which fills the link slot two cycles later
  enum Cause {
    kBusy,
    kLinkStall,       // the link holds the router off (replay, command, full)
    kRouterHeld,      // a flit waits at the local input, not offered or not granted
    kLaneCredit,      // queued at the message layer, held by local-port credits
    kLaneOther,       // the lane loaded something that did not reach the router
    kHomeData,        // nothing queued, partner's read data inside the home tracker
    kHomeBeforeMemory,// nothing queued, partner's reads before their memory request
    kHomeMemory,      // nothing queued, partner's reads all waiting for memory
    kNoPartnerReads,  // nothing queued, no partner read at this home
    kCauses
  };

  ThroughputProbe(Plane& plane, uint64_t start, uint64_t stop) : plane_(plane), start_(start), stop_(stop) {}
  bool attach(std::string* error);
  void sample();  // before the clock edge, outside reset
  void flit(int socket, int link, bool transmit, const Flit& flit);
  void readDone(int socket, uint64_t line);
  void report() const;

 private:
  struct Signal {
    const void* data = nullptr;
    int bits = 0;
    bool bit(int index) const;
    int count() const;
  };
  struct Instance {
    Signal winValid, inEmpty, reqValid, outStall, fitsOne, fitsTwo, outHeld, injValid;
    Signal candValid, laneReq, lockReg, chValid, chReady, route;
    Signal newAvail[kLinks], sendNew[kLinks], sendReplay[kLinks];
    Signal sameSet, bankWrite, sweep, dirValid, dirFire, lookupHeld, bankValid, bankBusy, demote, dirReq, entryValid;
    Signal mreqValid, mreqReady, htReqValid, htReqReady, htDatValid, htDatReady, rtDatValid, rtDatReady;
    Signal wantDat, pickValid, datRoom, fifoCount, laneWrValid, laneStaged, lane0Go, lane1Go, lineRdValid, lineRdGrant;
    Signal laneGrant, stageValid, stageFull;
    Signal ejCount[kLinks], ejPend[kLinks], ejFree[kLinks], ejHead[kLinks], ejPop[kLinks];
    Signal rtLineWrite, deliverCur, deliverNext;
  };
  // One stage of the read data path: items moved, items held summed over the
  // cycles, and cycles in which an item was held and could not move
  struct Stage {
    uint64_t moved = 0, stalled = 0;
    double held = 0;
  };
  enum PathStage {
    kSocketIn,       // s_dat0/1 beats into the bridge
    kHtWrite,        // HT line buffer lane writes (beats in the staging registers)
    kHtWaitPick,     // HT lines ready to send, waiting for the data pick
    kHtRead,         // HT line buffer line reads (stall: pick refused by a bank write)
    kHtOutQueue,     // HT data output queue toward the message layer
    kMsgStage,       // message layer HT DAT staging queues, all lanes
    kLaneInject,     // injection lanes, flits
    kLink,           // link transmit, flits
    kEjectWait,      // DAT flits between the link input and the ejection queue
    kEjectQueue,     // ejection DAT queues, flits
    kRtChannel,      // msg_rt_dat channel register
    kRtDeliver,      // RT delivery registers, lines
    kSocketOut,      // m_dat0/1 beats to the socket
    kPathStages
  };
  // Timestamps of one read; every line is read once in this workload
  struct Read {
    int requester = -1, home = -1;
    uint64_t issued = 0, accepted = 0, reqSent = 0, reqArrived = 0, memRequest = 0, memDone = 0;
    uint64_t dataSent = 0, dataArrived = 0, done = 0;
  };
  enum Phase { kPhaseRequester, kPhaseRequestLink, kPhaseHomeEarly, kPhaseMemory, kPhaseHomeData, kPhaseDataLink,
               kPhaseDelivery, kPhases };
  struct DirCounts {
    uint64_t cycles = 0, fired = 0, held = 0, sameSet = 0, bankWrite = 0, sweep = 0, refusedOther = 0;
    uint64_t emptyWanted = 0, emptyBankBusy = 0, wanting = 0, entries = 0, entriesPeak = 0;
    uint64_t mreqStalled = 0, htReqStalled = 0, htReqOffered = 0, htDatStalled = 0, rtDatStalled = 0;
    uint64_t sreqStalled = 0;
    // Data path counts since attach, and their differences summed over the
    // window: lines between two points, for Little's law
    uint64_t memDone = 0, htDatOut = 0, dataSent = 0, dataArrived = 0, rtTaken = 0, granted = 0;
    double homeData = 0, homeOut = 0, ejection = 0, rtLine = 0;
    uint64_t ejectStall[kLinks] = {};  // DAT waits at link input k for ejection credits
    uint64_t freeBacklog = 0, freeSent = 0;  // cycles with ejection frees owed on some lane and VC
    uint64_t pickIdle = 0, pickNoRoom = 0;  // lines ready, no pick; pick held by a full queue
    std::array<Stage, kPathStages> path{};
  };

  bool find(int instance, const std::string& scopeEnd, const char* name, Signal* signal, std::string* error);
  void samplePath(int socket);
  void reportPath() const;
  Read& read(uint64_t line) { return reads_[line]; }
  void enter(const Read& read, Phase phase, int delta);
  void noteLanes(int socket);
  int pairIndex(int requester, int home) const { return requester * kMaxSockets + home; }

  Plane& plane_;
  uint64_t start_, stop_;
  std::vector<Instance> instances_;
  std::unordered_map<uint64_t, Read> reads_;
  std::vector<std::array<int, kPhases>> live_;  // reads in each phase by requester and home
  std::vector<std::array<uint64_t, kCauses>> causes_;  // by socket * kLinks + link
  // Reads by phase, summed over the slots with nothing queued: the partner's
  // reads at this home and this socket's own reads from the partner
  std::vector<std::array<double, kPhases>> idlePartner_, idleOwn_;
  std::vector<uint64_t> idleSamples_, routerCredit_, routerVcHeld_, linkHeld_;
  std::vector<std::array<int, kLinks>> laneBefore_;  // lane state of the cycle before: 0 empty, 1 credit, 2 sent
  // Flits at the local input of each link output, other than one granted in
  // the cycle before: arrivals less grants. With one-hop traffic every grant
  // of a link output goes to its own injection lane.
  std::vector<std::array<int, kLinks>> localFlits_;
  std::vector<uint64_t> linkIdle_;
  std::vector<DirCounts> dir_;
  std::vector<std::array<uint64_t, kTagCount>> memTag_;  // home tracker tag to line, per home
  std::vector<std::array<uint64_t, kTagCount>> requestTag_;  // request tag to line, per requester
  std::vector<std::array<double, kPhases>> phaseSum_;  // by pair, reads completed in the window
  std::vector<uint64_t> phaseReads_;
};

}  // namespace glc
