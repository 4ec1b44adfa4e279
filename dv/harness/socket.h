// Socket model behind one bridge instance: cores, caches, on-die home, memory
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "../ref/ref_model.h"
#include "../ref/ideal_bridge.h"
#include "Vglc_top.h"
#include "common.h"
#include "monitors.h"

namespace glc {

enum class Mesi : uint8_t { I, S, E, M };

enum class OpKind { Read, Write, Flush };

struct CoreOp {
  OpKind kind;
  uint64_t line;
  int delay = 0;  // idle cycles before the op starts
};

struct SocketConfig {
  int id = 0;
  int sockets = 2;
  int half = 0;
  int cores = 4;
  int coreCapacity = 4;
  int remoteCapacity = 6;
  int coreOutstanding = 1;
  int memLatency = 100;
  int hitLatency = 8;
  int writeLatency = 20;
  double readyLow = 0.2;
  int reqTags = 64;
  int consultTags = 32;
  uint64_t seed = 1;
};

// Outbound channel indices for forced backpressure
enum Channel { kChMreq, kChMsnp, kChMrsp, kChMdat0, kChMdat1, kChannels };

struct Presented {
  bool valid = false;
  int op = 0;
  int tag = 0;
  uint64_t line = 0;
};

class Socket {
 public:
  Socket(const SocketConfig& config, RefModel& ref, Errors& errors, PlaneChecks& checks);

  // One cycle: inputs, transfers at the clock edge, then the model's own work
  // Pins is the Verilated glc_top or the stand-in's BridgePins
  template <class Pins>
  void drive(Pins& top, uint64_t cycle, bool inReset);
  template <class Pins>
  void sample(const Pins& top, uint64_t cycle, bool inReset);
  void advance(uint64_t cycle);
  void planeReset(uint64_t cycle);

  // Workload side
  void enqueue(int core, const CoreOp& op) { cores_[core].queue.push_back(op); }
  bool quiet() const;
  bool coresIdle() const;
  void issueRaw(int op, uint64_t line);  // a request that bypasses the caches
  void issueRawConsult(int op, uint64_t line);
  uint64_t requestAcceptedAt() const { return lastAccepted_; }
  void holdReady(Channel channel, uint64_t untilCycle) { holdUntil_[channel] = untilCycle; }
  void holdMemory(uint64_t line, bool on);
  bool memoryHeld(uint64_t line) const { return heldMemory_.count(line) && !heldMemory_.at(line).empty(); }
  void snoopAfterWriteBack(bool on) { wbLeavesCache_ = on; }
  bool writeBackTaken(uint64_t line) const;
  const Presented& presented(Channel channel) const { return presented_[channel]; }
  uint64_t memoryStamp(uint64_t line) const;
  void setMemory(uint64_t line, uint64_t stamp) { memory_[line] = stamp; }
  void checkTimeouts(uint64_t cycle, uint64_t bound);
  std::string describeOutstanding() const;
  std::string describePort() const;  // what waits at the head of each s_* channel

  // Holder queries for the plane checks
  Mesi coreState(int core, uint64_t line) const;
  Mesi socketState(uint64_t line) const;  // remote-homed lines only
  bool holds(uint64_t line, bool onlyWriter) const;
  const std::set<uint64_t>& remoteHeld() const { return resident_; }
  void touchedLines(std::vector<uint64_t>& out) { out.insert(out.end(), touched_.begin(), touched_.end()); touched_.clear(); }

  // Every completed s_req that read remote data, for workload figures
  struct ReadDone {
    int op;
    uint64_t line;
    uint32_t latency;
    bool pushHit;
  };
  void onReadDone(std::function<void(const ReadDone&)> hook) { readHook_ = std::move(hook); }
  // Every s_req transfer, at the cycle of its edge
  void onRequestAccepted(std::function<void(int op, uint64_t line, int tag, uint64_t cycle)> hook) {
    acceptHook_ = std::move(hook);
  }

  // Directed port patterns. A freed request tag can go to the front of the
  // pool, so that the next request takes the tag of the one just completed.
  // Snoop answers can be parked until a number of them are in, or for at
  // most the memory latency, and then presented together: one answer with
  // data, the answers without data, the other answers with data, every line
  // on lane 0, and a WriteBack of a line held in M behind them on s_req and
  // on lane 0, its s_req a given number of cycles after the answers.
  void preferFreedTags(bool on) { preferFreed_ = on; }
  void tracePort(bool on) { tracePort_ = on; }  // print every s_* transfer
  void parkSnoopAnswers(int count, uint64_t writeBackLine, int requestDelay);
  struct ParkRelease {
    uint64_t cycle = 0;
    int answers = 0;
    int withData = 0;
    int writeBackTag = -1;
  };
  const std::vector<ParkRelease>& parkReleases() const { return releases_; }

  int id() const { return config_.id; }
  int cores() const { return config_.cores; }
  SocketStats& stats() { return stats_; }
  const SocketStats& stats() const { return stats_; }

 private:
  struct CacheEntry {
    uint64_t line;
    Mesi state;
    uint64_t stamp;
    uint64_t used;
  };
  struct Active {
    CoreOp op;
    bool done = false;
    uint64_t doneAt = 0;
  };
  struct Core {
    std::vector<CacheEntry> cache;
    std::deque<CoreOp> queue;
    std::vector<Active> active;
    uint64_t readyAt = 0;
  };
  struct Miss {
    int core;
    bool own;
  };
  struct Agent {
    // Socket-level copy of a remote-homed line
    Mesi state = Mesi::I;
    uint64_t stamp = 0;
    uint64_t used = 0;
    int reqTag = -1;
    int wbTag = -1;
    uint64_t wbStamp = 0;
    bool wbSurrendered = false;
    // Home side of a local line
    int consultTag = -1;
    std::deque<Miss> waiting;
  };
  struct Outstanding {
    int op;
    uint64_t line;
    uint64_t issued;
    uint64_t accepted = 0;
    bool rspSeen = false;
    int rspOp = 0;
    int beats = 0;
    LineData data{};
    bool raw = false;
    bool timedOut = false;
  };
  struct MemWrite {
    bool reqSeen = false;
    uint64_t line = 0;
    int beats = 0;
    LineData data{};
    uint64_t since = 0;
    bool timedOut = false;
  };
  struct ReqMsg {
    int op;
    uint64_t line;
    int tag;
  };
  struct RspMsg {
    int op;
    int tag;
  };
  struct DatLine {
    int kind;
    int tag;
    LineData data;
    int beat = 0;
  };
  struct Beat {
    int kind, tag, beat;
    LineData data;
  };

  bool isHome(uint64_t line) const { return homeOf(line) == config_.id; }
  uint64_t newStamp();
  uint64_t& memory(uint64_t line);

  // Core caches
  CacheEntry* find(int core, uint64_t line);
  void install(int core, uint64_t line, Mesi state, uint64_t stamp, uint64_t cycle);
  void dropFromCore(int core, uint64_t line);
  void invalidateCores(uint64_t line, int keep);
  void downgradeCores(uint64_t line);
  void finishOp(int core, uint64_t line, uint64_t doneAt);

  // Line agents
  void startOps(uint64_t cycle);
  void miss(int core, uint64_t line, bool own, uint64_t cycle);
  void runAgent(uint64_t line, uint64_t cycle);
  void serveRemote(uint64_t line, const Miss& miss, uint64_t cycle, uint64_t latency);
  void flush(uint64_t line, uint64_t cycle);
  void writeBack(uint64_t line, uint64_t cycle);
  void fitRemote(uint64_t cycle);
  int allocTag(std::deque<int>& pool);

  // Inbound messages
  void onBeat(const Beat& beat, uint64_t cycle);
  void onResponse(int op, int tag, uint64_t cycle);
  void onMemRequest(int op, uint64_t line, int tag, uint64_t cycle);
  void onSnoop(int op, uint64_t line, int tag, uint64_t cycle);
  void tryCompleteRequest(int tag, uint64_t cycle);
  void tryCompleteConsult(int tag, uint64_t cycle);
  void tryCompleteMemWrite(int tag, uint64_t cycle);
  void requestDone(int tag, const Outstanding& request, uint64_t cycle);
  void consultDone(int tag, const Outstanding& consult, uint64_t cycle);
  void sendLine(int kind, int tag, const LineData& data);
  void answerSnoop(int rsp, int tag, bool withData, const LineData& data, uint64_t cycle);
  void releaseParked(uint64_t cycle);
  template <class Pins>
  void traceTransfers(const Pins& top, uint64_t cycle) const;
  void at(uint64_t cycle, std::function<void()> action) { timed_.emplace(cycle, std::move(action)); }

  // Line order: the bridge must present nothing new about a line while an
  // earlier message about it is unaccepted
  void orderPresent(uint64_t line, uint64_t txn, int parts, uint64_t cycle, const char* what);
  void orderAccept(uint64_t line, uint64_t txn, uint64_t cycle);
  uint64_t lineOfOutbound(int channel, int kindOrOp, int tag, bool* known) const;

  SocketConfig config_;
  RefModel& ref_;
  Errors& errors_;
  PlaneChecks& checks_;
  Rng rng_;
  uint64_t stampCounter_ = 0;
  uint64_t now_ = 0;

  std::vector<Core> cores_;
  std::unordered_map<uint64_t, Agent> agents_;
  std::unordered_map<uint64_t, uint64_t> memory_;
  std::set<uint64_t> touched_;
  std::set<uint64_t> resident_;  // remote lines held at socket level, exactly those not in I
  std::set<uint64_t> blocked_;   // lines waiting for a free tag

  std::deque<int> reqPool_, consultPool_;
  std::map<int, Outstanding> requests_, consults_;
  std::map<int, MemWrite> memWrites_;
  std::multimap<uint64_t, std::function<void()>> timed_;

  std::deque<ReqMsg> sReq_, sSnp_;
  std::deque<RspMsg> sRsp_;
  std::deque<DatLine> sDat_[2];

  bool ready_[kChannels] = {};
  uint64_t holdUntil_[kChannels] = {};
  Presented presented_[kChannels];
  ChannelWatch watch_[kChannels];

  // Transfers seen at the edge, applied in advance()
  std::vector<Beat> inBeats_;
  std::vector<RspMsg> inRsp_;
  std::vector<ReqMsg> inReq_, inSnp_;

  std::map<uint64_t, std::map<uint64_t, int>> open_;  // line -> txn -> parts left
  uint64_t snoopSerial_ = 0;
  uint64_t lastAccepted_ = 0;
  std::map<int, uint64_t> snoopTxn_;

  std::function<void(const ReadDone&)> readHook_;
  std::function<void(int, uint64_t, int, uint64_t)> acceptHook_;
  SocketStats stats_;

  // Directed races: memory answers parked per line, and a cache that gives
  // up its copy once the bridge has taken the whole WriteBack
  std::map<uint64_t, std::vector<std::function<void()>>> heldMemory_;
  std::set<uint64_t> memoryHolds_;
  bool wbLeavesCache_ = false;

  // Directed port patterns
  struct ParkedAnswer {
    int rsp;
    int tag;
    bool withData;
    LineData data;
  };
  bool preferFreed_ = false;
  bool tracePort_ = false;
  int forceLane_ = -1;
  int parkCount_ = 0;
  int parkRequestDelay_ = 0;
  uint64_t parkWriteBack_ = 0;
  uint64_t parkDeadline_ = 0;
  std::vector<ParkedAnswer> parked_;
  std::vector<ParkRelease> releases_;
};

}  // namespace glc
