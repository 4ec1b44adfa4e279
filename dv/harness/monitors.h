// Plane-wide checks: handshakes, one writer or many readers, link flits
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "common.h"

namespace glc {

class Socket;

// Payload of a valid/ready channel must hold while valid and not ready
class ChannelWatch {
 public:
  void observe(uint64_t cycle, bool valid, bool ready, uint64_t signature, const char* name,
               int socket, Errors& errors);
  void reset() { held_ = false; }
  bool heldFlag() const { return held_; }

 private:
  bool held_ = false;
  uint64_t signature_ = 0;
};

struct SocketStats {
  uint64_t completions[8] = {};
  std::map<int, std::vector<uint32_t>> readLatency;  // by hop count
  uint64_t pushUsed = 0;
  uint64_t lastActivity = 0;
  uint64_t requestsIssued = 0;
  uint64_t consultsIssued = 0;
  uint64_t upgradeWithData = 0;
  uint64_t memRequests[4] = {};
  uint64_t snoops = 0;
  uint64_t snoopsAfterWriteBack = 0;
  uint64_t oldest = 0;  // largest age of a completed request or consult, from its issue
};

class PlaneChecks {
 public:
  PlaneChecks(Errors& errors) : errors_(errors) {}
  void attach(const std::vector<Socket*>& sockets) { sockets_ = sockets; }
  void consultDone(int socket, uint64_t line, int op, uint64_t cycle);
  void checkLine(uint64_t line, uint64_t cycle);
  void endOfCycle(uint64_t cycle);
  void pushSeen(uint64_t line, int consumer, uint64_t cycle);
  uint64_t pushChecks() const { return pushChecks_; }

 private:
  Errors& errors_;
  std::vector<Socket*> sockets_;
  uint64_t pushChecks_ = 0;
};

// One link direction: the payload flits that the receiver takes in order
// (good CRC, expected sequence) must be exactly the sender's new payload flits.
class LinkMonitor {
 public:
  bool sent(const Flit& flit, uint64_t cycle, Errors& errors, const char* name);
  bool received(const Flit& flit, uint64_t cycle, Errors& errors, const char* name);
  // The cable changed a flit of this direction on purpose, so the receiver
  // must take the changed flit in its place
  void substitute(const Flit& flit);
  void reset();
  uint64_t newFlits() const { return newCount_; }
  uint64_t replayed() const { return replayed_; }
  uint64_t accepted() const { return acceptedCount_; }
  uint64_t missing() const { return newCount_ - acceptedCount_; }

 private:
  bool started_ = false;
  int nextNew_ = 0;
  int expected_ = 0;
  uint64_t newCount_ = 0;
  uint64_t acceptedCount_ = 0;
  uint64_t replayed_ = 0;
  std::map<int, Flit> bySeq_;
  std::deque<Flit> inFlight_;  // sent, not yet taken by the receiver
};

// Message mix of every link direction inside a measurement window. The
// completed reads of direction i->j are the CompAck flits that j sends back
// to i, one for every read of j that home i served.
class TrafficMix {
 public:
  explicit TrafficMix(int sockets) : counts_(sockets * kLinks) {}
  void count(int socket, int link, const Flit& flit);
  uint64_t retries(int socket, int link) const { return counts_[socket * kLinks + link].retry; }
  uint64_t creditGrants(int socket, int link) const {
    return counts_[socket * kLinks + link].creditGrant;
  }
  uint64_t completedReads(int socket, int link) const;

 private:
  struct Counts {
    uint64_t retry = 0;
    uint64_t creditGrant = 0;
    uint64_t compAck = 0;
  };
  std::vector<Counts> counts_;
};

}  // namespace glc
