// Transaction-level model of the cross-socket protocol, as seen at the socket ports
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>

#include "../harness/common.h"

namespace glc {

enum class SocketState { Invalid, Shared, Modified };

class RefModel {
 public:
  RefModel(int sockets, int half, Errors& errors);

  void setMemory(uint64_t line, uint64_t stamp) { latest_[line] = stamp; }
  void planeReset(const std::function<uint64_t(uint64_t)>& memoryStamp);
  uint64_t latest(uint64_t line) const;
  SocketState state(int socket, uint64_t line) const;

  // Core accesses
  void coreWrite(uint64_t cycle, int socket, uint64_t line, uint64_t stamp);
  void coreRead(uint64_t cycle, int socket, uint64_t line, uint64_t stamp);

  // Requests on s_req and their completions on m_rsp and m_dat
  int predictRequest(int socket, int op, uint64_t line) const;
  void requestIssued(uint64_t cycle, int socket, int tag, int op, uint64_t line);
  void requestCompleted(uint64_t cycle, int socket, int tag, int op, bool hasData, uint64_t stamp,
                        bool dataGood);

  // Consults on s_snp and their results
  void consultIssued(uint64_t cycle, int socket, int tag, int op, uint64_t line);
  void consultCompleted(uint64_t cycle, int socket, int tag, int op, bool hasData, uint64_t stamp,
                        bool dataGood);

  // Bridge-initiated traffic at a socket
  void snoopSeen(uint64_t cycle, int socket, int op, uint64_t line);
  void snoopAnswered(uint64_t cycle, int socket, uint64_t line, int rspOp);
  void memRequestSeen(uint64_t cycle, int socket, int op, uint64_t line);
  void memoryWritten(uint64_t cycle, int socket, uint64_t line, uint64_t stamp, bool dataGood);

  // A shared copy left the socket without a message
  void silentDrop(int socket, uint64_t line);

  // The route tables deliver this socket's requests for the line to a
  // socket that does not home it, so they complete with REQ_ERROR
  void misroute(int socket, uint64_t line, bool on);

  // Push, as seen on the links: PushData arriving at a consumer, its PushAck,
  // the consumer's snoop answers and the requests that left for the home
  void followLinks(bool on) { followLinks_ = on; }  // off for the stand-in, which has no links
  void requestAccepted(uint64_t cycle, int socket, int tag);
  void requestSentOnLink(uint64_t cycle, int socket, int op, uint64_t line);
  void pushArrived(uint64_t cycle, int consumer, uint64_t line, uint64_t stamp, bool dataGood);
  void pushAcked(uint64_t cycle, int consumer, uint64_t line, bool kept, bool late);
  void snoopAnsweredOnLink(uint64_t cycle, int socket, uint64_t line, int flags);

  // The requester tracker's own ports, where the harness can see them: an
  // own request allocated (sp_rt_req) and a SnpInv taken (msg_rt_snp)
  void seeTrackers(bool on) { seesTrackers_ = on; }
  void requestAllocated(uint64_t cycle, int socket, int op, uint64_t line);
  void snoopReachedTracker(uint64_t cycle, int socket, uint64_t line);
  bool pushedCopy(int socket, uint64_t line) const;
  void checkWriter(uint64_t cycle, int socket, uint64_t line) const;
  bool lastCompletionWasHit() const { return lastHit_; }
  template <class Visit>
  void forEachLine(Visit visit) const {
    for (const auto& entry : lines_) visit(entry.first);
  }
  template <class Visit>
  void forEachPushedCopy(Visit visit) const {
    for (const auto& entry : pushed_) visit(entry.first.first, entry.first.second);
  }

  struct PushCounts {
    uint64_t arrived = 0;        // PushData taken by a consumer
    uint64_t hits = 0;           // RdShared served from the push buffer
    uint64_t firstHits = 0;      // the first of them for each pushed copy
    uint64_t racedReads = 0;     // RdShared outstanding when its push arrived
    uint64_t upgradeTakes = 0;   // Upgrades that took an unread pushed copy
    uint64_t ownDrops = 0;       // unread copies dropped by an own RdOwn, WriteBack or Upgrade
    uint64_t kept = 0, dropped = 0;
    uint64_t lateAcks = 0;       // PushAck with LATE: the push served a read in flight
    uint64_t usedReports = 0, unusedReports = 0;
    uint64_t mustDrop = 0;       // pushes that met the consumer's own RdOwn, Upgrade or WriteBack
    uint64_t snoopFirst = 0;     // PUSHED answers to a SnpInv taken before an own request took the copy
  };
  const PushCounts& pushCounts() const { return pushCounts_; }
  uint64_t unreadCopies() const;

  int outstanding() const { return static_cast<int>(requests_.size() + consults_.size()); }
  uint64_t completions(int op) const { return completions_[op & 7]; }

 private:
  struct Pending {
    int op;
    uint64_t line;
    uint64_t issued;
    uint64_t accepted = 0;
    uint64_t allocated = 0;
    bool sent = false;
    bool tookPush = false;
  };
  struct PushedCopy {
    uint64_t stamp = 0;
    uint64_t arrived = 0;
    bool acked = false;
    bool used = false;
    bool mustDrop = false;
    bool mustKeep = false;
    bool dropOnAck = false;
    bool servedRead = false;
    bool hitBeforeAck = false;
  };
  struct LineState {
    SocketState holder[kMaxSockets] = {};
    // The newest data is held by the bridge (a snoop or write-back returned
    // it) and has reached neither memory nor a new owner.
    bool bridgeDirty = false;
    // Owner whose copy is its S data, taken by an Upgrade without data and
    // not written since, so it may answer a snoop without data
    int cleanOwner = -1;
  };

  bool mapped(uint64_t line) const;
  LineState& line(uint64_t addr) { return lines_[addr]; }

  int sockets_;
  int half_;
  Errors& errors_;
  std::unordered_map<uint64_t, uint64_t> latest_;
  std::unordered_map<uint64_t, LineState> lines_;
  std::map<std::pair<int, int>, Pending> requests_;
  std::map<std::pair<int, int>, Pending> consults_;
  uint64_t completions_[8] = {};
  std::map<std::pair<int, uint64_t>, PushedCopy> pushed_;  // (consumer, line)
  // Copies taken by an own request, for snoop answers that the tracker
  // formed before the request reached it
  struct Taken {
    uint64_t accepted = 0;
    uint64_t allocated = 0;
    int tag = 0;
    PushedCopy copy;
  };
  std::map<std::pair<int, uint64_t>, Taken> taken_;
  std::map<std::pair<int, uint64_t>, uint64_t> snoopIn_;  // last SnpInv taken by the tracker
  bool seesTrackers_ = false;
  std::set<std::pair<int, uint64_t>> misrouted_;          // (requester, line)
  PushCounts pushCounts_;
  bool lastHit_ = false;
  bool followLinks_ = true;
};

}  // namespace glc
