// Transaction-level model of the cross-socket protocol
#include "ref_model.h"

#include <cstdlib>
#include <cstring>

namespace glc {

// GLC_TRACE_LINE=0x... prints the push events of one line, "all" of every line
static bool traced(uint64_t addr) {
  static const char* text = std::getenv("GLC_TRACE_LINE");
  static const uint64_t line = text ? std::strtoull(text, nullptr, 0) : ~0ULL;
  return text && (addr == line || std::strcmp(text, "all") == 0);
}
#define TRACE(addr, ...)                                        \
  do {                                                          \
    if (traced(addr)) {                                         \
      std::printf("line 0x%09llx ", (unsigned long long)(addr)); \
      std::printf(__VA_ARGS__);                                 \
    }                                                           \
  } while (0)

static const char* stateName(SocketState s) {
  return s == SocketState::Modified ? "M" : s == SocketState::Shared ? "S" : "I";
}

RefModel::RefModel(int sockets, int half, Errors& errors)
    : sockets_(sockets), half_(half), errors_(errors) {}

void RefModel::planeReset(const std::function<uint64_t(uint64_t)>& memoryStamp) {
  for (auto& entry : latest_) entry.second = memoryStamp(entry.first);
  lines_.clear();
  requests_.clear();
  consults_.clear();
  pushed_.clear();
  taken_.clear();
  snoopIn_.clear();
  pushCounts_ = PushCounts();
}

uint64_t RefModel::latest(uint64_t line) const {
  auto it = latest_.find(line);
  return it == latest_.end() ? 0 : it->second;
}

SocketState RefModel::state(int socket, uint64_t addr) const {
  auto it = lines_.find(addr);
  return it == lines_.end() ? SocketState::Invalid : it->second.holder[socket];
}

bool RefModel::mapped(uint64_t addr) const {
  return parityOf(addr) == half_ && homeOf(addr) < sockets_;
}

void RefModel::coreWrite(uint64_t, int, uint64_t addr, uint64_t stamp) {
  latest_[addr] = stamp;
  auto it = lines_.find(addr);
  if (it != lines_.end()) it->second.cleanOwner = -1;
}

void RefModel::coreRead(uint64_t cycle, int socket, uint64_t addr, uint64_t stamp) {
  uint64_t expected = latest(addr);
  if (stamp != expected) {
    errors_.report(cycle, "socket %d read line 0x%09llx: got version %016llx, expected %016llx",
                   socket, (unsigned long long)addr, (unsigned long long)stamp,
                   (unsigned long long)expected);
  }
}

// Completion op that the specification gives for a request, or -1 when it
// depends on the state at completion (Upgrade)
int RefModel::predictRequest(int socket, int op, uint64_t addr) const {
  if (!mapped(addr) || homeOf(addr) == socket || misrouted_.count({socket, addr})) return kReqError;
  switch (op) {
    case kSreqRdShared: return kGrantS;
    case kSreqRdOwn: return kGrantM;
    case kSreqWriteBack: return kWbDone;
    default: return -1;
  }
}

void RefModel::requestIssued(uint64_t cycle, int socket, int tag, int op, uint64_t addr) {
  auto key = std::make_pair(socket, tag);
  if (requests_.count(key)) {
    errors_.report(cycle, "socket %d reused s_req tag %d before its completion", socket, tag);
  }
  requests_[key] = Pending{op, addr, cycle};
  if (op == kSreqWriteBack && mapped(addr) && homeOf(addr) != socket) {
    LineState& entry = line(addr);
    if (entry.holder[socket] != SocketState::Modified) {
      errors_.report(cycle, "socket %d wrote back line 0x%09llx in state %s", socket,
                     (unsigned long long)addr, stateName(entry.holder[socket]));
    }
    entry.holder[socket] = SocketState::Invalid;
    entry.bridgeDirty = true;
  }
}

void RefModel::requestCompleted(uint64_t cycle, int socket, int tag, int op, bool hasData,
                                uint64_t stamp, bool dataGood) {
  auto key = std::make_pair(socket, tag);
  auto it = requests_.find(key);
  if (it == requests_.end()) {
    errors_.report(cycle, "socket %d: %s for tag %d with no request outstanding", socket,
                   mrspName(op), tag);
    return;
  }
  Pending request = it->second;
  requests_.erase(it);
  completions_[op & 7]++;
  TRACE(request.line, "trace %llu: socket %d %s tag %d completed %s\n", (unsigned long long)cycle, socket,
        sreqName(request.op), tag, mrspName(op));
  unsigned long long addr = request.line;
  lastHit_ = false;
  bool remote = mapped(request.line) && homeOf(request.line) != socket;
  if (followLinks_ && remote && request.op != kSreqWriteBack && !request.sent && op != kReqError) {
    // Nothing left for the home: only a RdShared may be served by the
    // push buffer, and only from a copy that PushData brought
    auto copy = pushed_.find({socket, request.line});
    if (request.op != kSreqRdShared) {
      errors_.report(cycle, "socket %d tag %d %s line 0x%09llx: completed with %s without a request to the home",
                     socket, tag, sreqName(request.op), addr, mrspName(op));
    } else if (copy == pushed_.end()) {
      errors_.report(cycle,
                     "socket %d tag %d RdShared line 0x%09llx: completed without a request to the home, "
                     "and no pushed copy of the line is at the socket",
                     socket, tag, addr);
    } else {
      if (op != kGrantS) {
        errors_.report(cycle, "socket %d tag %d: push-buffer hit on line 0x%09llx granted %s, not GRANT_S",
                       socket, tag, addr, mrspName(op));
      }
      if (hasData && dataGood && stamp != copy->second.stamp) {
        errors_.report(cycle,
                       "socket %d tag %d: push-buffer hit on line 0x%09llx returned version %016llx, "
                       "the pushed copy is %016llx",
                       socket, tag, addr, (unsigned long long)stamp, (unsigned long long)copy->second.stamp);
      }
      if (!copy->second.used) pushCounts_.firstHits++;
      copy->second.used = true;
      // A read taken by the tracker just before PushData may be served by
      // the push without leaving, so either PushAck is right then
      if (!copy->second.acked) copy->second.hitBeforeAck = true;
      pushCounts_.hits++;
      lastHit_ = true;
    }
  } else if (remote && request.op == kSreqRdShared && op == kGrantS) {
    // The home holds the line until PushAck, so a read that completes
    // before its push is acknowledged was served by the push
    auto copy = pushed_.find({socket, request.line});
    if (copy != pushed_.end() && !copy->second.acked) {
      if (!copy->second.used) pushCounts_.racedReads++;
      copy->second.used = true;
      copy->second.servedRead = true;
    }
  }

  // Expected op
  int expected = predictRequest(socket, request.op, request.line);
  bool opOk;
  if (expected >= 0) {
    opOk = op == expected;
  } else {
    // Upgrade: a requester that still holds S may be answered without data.
    // One that lost its copy while the Upgrade travelled must get the data.
    bool holds = state(socket, request.line) == SocketState::Shared && !request.tookPush;
    opOk = op == kGrantM || (holds && op == kUpgradeDone);
    expected = holds ? kUpgradeDone : kGrantM;
  }
  if (!opOk) {
    errors_.report(cycle, "socket %d tag %d %s line 0x%09llx: completed with %s, expected %s",
                   socket, tag, sreqName(request.op), addr, mrspName(op), mrspName(expected));
  }
  bool wantsData = op == kGrantS || op == kGrantM;
  if (hasData != wantsData) {
    errors_.report(cycle, "socket %d tag %d %s: %s %s data", socket, tag, mrspName(op),
                   hasData ? "came with" : "came without", hasData ? "unexpected" : "its");
  }
  if (!opOk || op == kReqError) return;

  // Data value
  if (hasData) {
    if (!dataGood) {
      errors_.report(cycle, "socket %d tag %d line 0x%09llx: corrupt grant data", socket, tag, addr);
    } else if (stamp != latest(request.line)) {
      errors_.report(cycle,
                     "socket %d tag %d %s line 0x%09llx: grant data version %016llx, "
                     "latest write is %016llx",
                     socket, tag, sreqName(request.op), addr, (unsigned long long)stamp,
                     (unsigned long long)latest(request.line));
    }
  }

  // New state
  LineState& entry = line(request.line);
  if (op == kGrantS) entry.holder[socket] = SocketState::Shared;
  if (op == kGrantM) entry.cleanOwner = -1;
  if (op == kUpgradeDone) entry.cleanOwner = socket;
  if (op == kGrantM || op == kUpgradeDone) {
    for (int s = 0; s < sockets_; ++s) {
      if (s != socket && s != homeOf(request.line) && entry.holder[s] != SocketState::Invalid) {
        errors_.report(cycle, "socket %d granted M on line 0x%09llx while socket %d holds %s",
                       socket, addr, s, stateName(entry.holder[s]));
      }
    }
    entry.holder[socket] = SocketState::Modified;
    entry.bridgeDirty = false;
  }
}

// The socket port has taken an s_req. An own RdOwn, WriteBack or Upgrade
// takes a kept pushed copy out of the push buffer: the Upgrade takes its data
// along when no other own request is on the line, the others drop it.
void RefModel::requestAccepted(uint64_t cycle, int socket, int tag) {
  auto it = requests_.find({socket, tag});
  if (it == requests_.end() || it->second.accepted) return;
  Pending& request = it->second;
  request.accepted = cycle;
  TRACE(request.line, "trace %llu: socket %d accepted %s tag %d\n", (unsigned long long)cycle, socket,
        sreqName(request.op), tag);
  if (request.op == kSreqRdShared) return;
  auto copy = pushed_.find({socket, request.line});
  if (copy == pushed_.end()) return;
  bool others = false;
  for (const auto& entry : requests_) {
    others = others || (entry.first.first == socket && entry.first.second != tag && entry.second.line == request.line);
  }
  if (!copy->second.acked) {
    // The tracker may have kept the push a few cycles before its PushAck
    // leaves, so an Upgrade now may take it or see it dropped
    if (request.op == kSreqUpgrade && !others && !copy->second.used) pushCounts_.upgradeTakes++;
    copy->second.dropOnAck = true;
    return;
  }
  if (copy->second.servedRead) return;
  if (request.op == kSreqUpgrade && !others) {
    request.tookPush = true;
    if (!copy->second.used) pushCounts_.upgradeTakes++;
  } else if (!copy->second.used) {
    pushCounts_.ownDrops++;
  }
  Taken& taken = taken_[copy->first];
  taken = Taken();
  taken.accepted = cycle;
  taken.tag = tag;
  taken.copy = copy->second;
  pushed_.erase(copy);
}

// The tracker allocated an own request: the oldest one of the socket on the
// line that the socket port has passed on
void RefModel::requestAllocated(uint64_t cycle, int socket, int op, uint64_t addr) {
  TRACE(addr, "trace %llu: socket %d tracker allocated %s\n", (unsigned long long)cycle, socket, sreqName(op));
  Pending* oldest = nullptr;
  int oldestTag = -1;
  for (auto& entry : requests_) {
    Pending& request = entry.second;
    if (entry.first.first != socket || request.line != addr || request.op != op || !request.accepted ||
        request.allocated) {
      continue;
    }
    if (!oldest || request.accepted < oldest->accepted) {
      oldest = &request;
      oldestTag = entry.first.second;
    }
  }
  if (!oldest) return;
  oldest->allocated = cycle;
  auto taken = taken_.find({socket, addr});
  if (taken != taken_.end() && taken->second.tag == oldestTag && !taken->second.allocated) {
    taken->second.allocated = cycle;
  }
}

void RefModel::snoopReachedTracker(uint64_t cycle, int socket, uint64_t addr) {
  TRACE(addr, "trace %llu: socket %d tracker took SnpInv\n", (unsigned long long)cycle, socket);
  snoopIn_[{socket, addr}] = cycle;
}

// A REQ flit that a socket's own bridge sent toward the line's home
void RefModel::requestSentOnLink(uint64_t cycle, int socket, int op, uint64_t addr) {
  TRACE(addr, "trace %llu: socket %d sent request op %d\n", (unsigned long long)cycle, socket, op);
  for (auto& entry : requests_) {
    Pending& request = entry.second;
    if (entry.first.first != socket || request.line != addr || request.op == kSreqWriteBack) continue;
    request.sent = true;
  }
}

// PushData taken by the consumer's link: the copy must be the newest data,
// shared, and must not meet the consumer's own RdOwn, Upgrade or WriteBack
void RefModel::pushArrived(uint64_t cycle, int consumer, uint64_t addr, uint64_t stamp, bool dataGood) {
  pushCounts_.arrived++;
  TRACE(addr, "trace %llu: PushData reached socket %d\n", (unsigned long long)cycle, consumer);
  if (!mapped(addr) || homeOf(addr) == consumer) {
    errors_.report(cycle, "PushData of line 0x%09llx reached socket %d, which is its home or outside the plane",
                   (unsigned long long)addr, consumer);
    return;
  }
  if (!dataGood) {
    errors_.report(cycle, "PushData of line 0x%09llx to socket %d: corrupt data", (unsigned long long)addr, consumer);
  } else if (stamp != latest(addr)) {
    errors_.report(cycle, "PushData of line 0x%09llx to socket %d: version %016llx, latest write is %016llx",
                   (unsigned long long)addr, consumer, (unsigned long long)stamp,
                   (unsigned long long)latest(addr));
  }
  const LineState& entry = line(addr);
  for (int s = 0; s < sockets_; ++s) {
    if (s != consumer && entry.holder[s] == SocketState::Modified) {
      errors_.report(cycle, "PushData of line 0x%09llx reached socket %d while socket %d holds it in M",
                     (unsigned long long)addr, consumer, s);
    }
  }
  PushedCopy copy;
  copy.stamp = stamp;
  copy.arrived = cycle;
  int own = 0;
  for (const auto& request : requests_) own += request.first.first == consumer && request.second.line == addr;
  for (auto& request : requests_) {
    Pending& pending = request.second;
    if (request.first.first != consumer || pending.line != addr) continue;
    // An own request counts from its allocation in the tracker, which can
    // follow the s_req transfer by some cycles (a WriteBack waits for its
    // beats). A request queued behind another own one is left to the tracker.
    uint64_t margin = pending.op == kSreqWriteBack ? 64 : 16;
    bool settled = own == 1 && pending.accepted && pending.accepted + margin <= cycle;
    if (pending.op == kSreqRdShared && pending.sent) {
      copy.mustKeep = true;
    }
    if (settled && pending.op != kSreqRdShared) copy.mustDrop = true;
    if (pending.accepted && pending.op != kSreqRdShared) copy.dropOnAck = true;
  }
  if (copy.mustDrop) copy.mustKeep = false;
  if (copy.mustDrop) pushCounts_.mustDrop++;
  pushed_[{consumer, addr}] = copy;
}

void RefModel::pushAcked(uint64_t cycle, int consumer, uint64_t addr, bool kept, bool late) {
  TRACE(addr, "trace %llu: socket %d PushAck kept %d late %d\n", (unsigned long long)cycle, consumer, kept, late);
  auto it = pushed_.find({consumer, addr});
  if (it == pushed_.end() || it->second.acked) {
    errors_.report(cycle, "socket %d sent PushAck for line 0x%09llx with no PushData waiting for it", consumer,
                   (unsigned long long)addr);
    return;
  }
  if (kept && it->second.mustDrop) {
    errors_.report(cycle,
                   "socket %d kept the push of line 0x%09llx although its own RdOwn, Upgrade or WriteBack of the "
                   "line was outstanding",
                   consumer, (unsigned long long)addr);
  }
  if (!kept && it->second.mustKeep) {
    errors_.report(cycle,
                   "socket %d dropped the push of line 0x%09llx although its own RdShared of the line was waiting at "
                   "the home",
                   consumer, (unsigned long long)addr);
  }
  // LATE goes with KEPT, and exactly when the push served a RdShared that
  // had left for the home
  const PushedCopy& copy = it->second;
  if (late && !kept) {
    errors_.report(cycle, "socket %d sent PushAck for line 0x%09llx with LATE but without KEPT", consumer,
                   (unsigned long long)addr);
  } else if (late && !copy.servedRead && !copy.hitBeforeAck) {
    errors_.report(cycle, "socket %d sent PushAck for line 0x%09llx with LATE, but the push served no read of the "
                   "socket", consumer, (unsigned long long)addr);
  } else if (kept && !late && copy.servedRead) {
    errors_.report(cycle, "socket %d sent PushAck for line 0x%09llx without LATE, although the push served the "
                   "socket's RdShared that was waiting at the home", consumer, (unsigned long long)addr);
  }
  if (late) pushCounts_.lateAcks++;
  it->second.acked = true;
  if (kept) {
    pushCounts_.kept++;
  } else {
    pushCounts_.dropped++;
  }
  // A push that served a waiting read never enters the push buffer
  if (!kept || it->second.dropOnAck || it->second.servedRead) pushed_.erase(it);
}

// SnpRsp or SnpRspData leaving a socket: the push flags must match what
// the socket was pushed and what it read
void RefModel::snoopAnsweredOnLink(uint64_t cycle, int socket, uint64_t addr, int flags) {
  bool shared = flags & 1, used = flags & 2, pushedFlag = flags & 4;
  TRACE(addr, "trace %llu: socket %d snoop answer flags %d\n", (unsigned long long)cycle, socket, flags);
  auto it = pushed_.find({socket, addr});
  // A SnpInv that the tracker took no later than the own request's
  // allocation may still have found the copy, however late its answer
  // leaves. Without a view of the tracker's ports (a netlist) an answer up
  // to 16 cycles after the s_req transfer is let through instead.
  auto taken = taken_.find({socket, addr});
  auto in = snoopIn_.find({socket, addr});
  bool recent = false;
  if (taken != taken_.end() && seesTrackers_) {
    const Taken& t = taken->second;
    auto request = requests_.find({socket, t.tag});
    bool waiting = request != requests_.end() && request->second.line == addr && !t.allocated;
    recent = waiting || (t.allocated && in != snoopIn_.end() && in->second <= t.allocated);
  } else if (taken != taken_.end()) {
    recent = taken->second.accepted + 16 >= cycle;
  }
  if (in != snoopIn_.end()) snoopIn_.erase(in);
  if (pushedFlag && it == pushed_.end() && !recent && taken != taken_.end() && taken->second.allocated) {
    errors_.report(cycle,
                   "socket %d answered a SnpInv of line 0x%09llx with PUSHED, but its tracker allocated the own "
                   "request that took the copy in cycle %llu, before it took the snoop",
                   socket, (unsigned long long)addr, (unsigned long long)taken->second.allocated);
  } else if (pushedFlag && it == pushed_.end() && !recent) {
    errors_.report(cycle, "socket %d answered a snoop of line 0x%09llx with PUSHED but holds no pushed copy",
                   socket, (unsigned long long)addr);
  }
  if (used && it == pushed_.end() && recent && !taken->second.copy.used) {
    errors_.report(cycle, "socket %d reported the pushed copy of line 0x%09llx used, but the socket never read it",
                   socket, (unsigned long long)addr);
  }
  // Such an answer reports the unread copy that the own request dropped, which
  // the socket counts once
  if (pushedFlag && it == pushed_.end() && recent) pushCounts_.snoopFirst++;
  if (pushedFlag && !used && it == pushed_.end() && recent && !taken->second.copy.used &&
      pushCounts_.ownDrops > 0) {
    pushCounts_.ownDrops--;
  }
  if (taken != taken_.end()) taken_.erase(taken);
  if (pushedFlag && shared) {
    errors_.report(cycle, "socket %d answered a snoop of line 0x%09llx with both PUSHED and SHARED", socket,
                   (unsigned long long)addr);
  }
  if (used && !pushedFlag) {
    errors_.report(cycle, "socket %d answered a snoop of line 0x%09llx with PUSH_USED but without PUSHED", socket,
                   (unsigned long long)addr);
  }
  if (used && it != pushed_.end() && !it->second.used) {
    errors_.report(cycle, "socket %d reported the pushed copy of line 0x%09llx used, but the socket never read it",
                   socket, (unsigned long long)addr);
  }
  if (pushedFlag) {
    if (used) {
      pushCounts_.usedReports++;
    } else {
      pushCounts_.unusedReports++;
    }
  }
  if (!shared && it != pushed_.end()) pushed_.erase(it);
}

bool RefModel::pushedCopy(int socket, uint64_t addr) const { return pushed_.count({socket, addr}) != 0; }

// A socket became a writer of the line: nobody else may hold a pushed copy
void RefModel::checkWriter(uint64_t cycle, int socket, uint64_t addr) const {
  for (int s = 0; s < sockets_; ++s) {
    if (s != socket && pushed_.count({s, addr})) {
      errors_.report(cycle, "socket %d holds line 0x%09llx in M while socket %d holds a pushed copy", socket,
                     (unsigned long long)addr, s);
    }
  }
}

uint64_t RefModel::unreadCopies() const {
  uint64_t count = 0;
  for (const auto& entry : pushed_) count += !entry.second.used;
  return count;
}

void RefModel::consultIssued(uint64_t cycle, int socket, int tag, int op, uint64_t addr) {
  auto key = std::make_pair(socket, tag);
  if (consults_.count(key)) {
    errors_.report(cycle, "socket %d reused consult tag %d before its result", socket, tag);
  }
  consults_[key] = Pending{op, addr, cycle};
}

void RefModel::consultCompleted(uint64_t cycle, int socket, int tag, int op, bool hasData,
                                uint64_t stamp, bool dataGood) {
  auto key = std::make_pair(socket, tag);
  auto it = consults_.find(key);
  if (it == consults_.end()) {
    errors_.report(cycle, "socket %d: %s for consult tag %d with no consult outstanding", socket,
                   mrspName(op), tag);
    return;
  }
  Pending consult = it->second;
  consults_.erase(it);
  completions_[op & 7]++;
  unsigned long long addr = consult.line;
  const char* kind = consult.op == kConsultOwn ? "ConsultOwn" : "ConsultShared";

  bool error = parityOf(consult.line) != half_ || homeOf(consult.line) != socket;
  LineState& entry = line(consult.line);
  int expected = error ? kConsultError : entry.bridgeDirty ? kConsultData : kConsultDone;
  if (op != expected) {
    errors_.report(cycle, "socket %d consult tag %d %s line 0x%09llx: result %s, expected %s",
                   socket, tag, kind, addr, mrspName(op), mrspName(expected));
  }
  if (hasData != (op == kConsultData)) {
    errors_.report(cycle, "socket %d consult tag %d: %s with %d data beats mismatch", socket, tag,
                   mrspName(op), hasData ? 2 : 0);
  }
  if (error || op == kConsultError) return;
  if (hasData) {
    if (!dataGood) {
      errors_.report(cycle, "socket %d consult tag %d: corrupt consult data", socket, tag);
    } else if (stamp != latest(consult.line)) {
      errors_.report(cycle, "socket %d consult line 0x%09llx: data version %016llx, latest %016llx",
                     socket, addr, (unsigned long long)stamp,
                     (unsigned long long)latest(consult.line));
    }
    entry.bridgeDirty = false;
  }

  // What remote sockets may still hold once the result is in
  for (int s = 0; s < sockets_; ++s) {
    if (s == socket) continue;
    SocketState held = entry.holder[s];
    bool bad = consult.op == kConsultOwn ? held != SocketState::Invalid
                                         : held == SocketState::Modified;
    if (bad) {
      errors_.report(cycle, "socket %d %s line 0x%09llx done while socket %d still holds %s",
                     socket, kind, addr, s, stateName(held));
    }
  }
}

void RefModel::snoopSeen(uint64_t cycle, int socket, int op, uint64_t addr) {
  TRACE(addr, "trace %llu: socket %d m_snp op %d\n", (unsigned long long)cycle, socket, op);
  if (!mapped(addr) || homeOf(addr) == socket) {
    errors_.report(cycle, "socket %d snooped for line 0x%09llx that it does not request remotely",
                   socket, (unsigned long long)addr);
  }
}

void RefModel::snoopAnswered(uint64_t cycle, int socket, uint64_t addr, int rspOp) {
  LineState& entry = line(addr);
  bool withData = rspOp == kSrspSnpIData || rspOp == kSrspSnpSData;
  bool writingBack = false;
  for (const auto& request : requests_) {
    writingBack = writingBack || (request.first.first == socket && request.second.op == kSreqWriteBack &&
                                  request.second.line == addr);
  }
  if (withData && entry.holder[socket] != SocketState::Modified && !writingBack) {
    errors_.report(cycle, "socket %d answered a snoop with data from state %s", socket,
                   stateName(entry.holder[socket]));
  }
  if (!withData && entry.holder[socket] == SocketState::Modified && entry.cleanOwner != socket) {
    errors_.report(cycle, "socket %d dropped dirty data of line 0x%09llx in a snoop", socket,
                   (unsigned long long)addr);
  }
  if (entry.cleanOwner == socket) entry.cleanOwner = -1;
  if (rspOp == kSrspSnpI || rspOp == kSrspSnpIData) {
    entry.holder[socket] = SocketState::Invalid;
  } else if (entry.holder[socket] == SocketState::Modified) {
    entry.holder[socket] = SocketState::Shared;
  }
  if (withData) entry.bridgeDirty = true;
}

void RefModel::memRequestSeen(uint64_t cycle, int socket, int op, uint64_t addr) {
  if (!mapped(addr) || homeOf(addr) != socket) {
    errors_.report(cycle, "socket %d got m_req op %d for line 0x%09llx that it does not home",
                   socket, op, (unsigned long long)addr);
  }
}

void RefModel::memoryWritten(uint64_t cycle, int socket, uint64_t addr, uint64_t stamp,
                             bool dataGood) {
  if (!dataGood) {
    errors_.report(cycle, "socket %d memory write of line 0x%09llx: corrupt data", socket,
                   (unsigned long long)addr);
  } else if (stamp != latest(addr)) {
    errors_.report(cycle,
                   "socket %d memory write of line 0x%09llx: version %016llx, latest %016llx "
                   "(a stale write-back reached memory)",
                   socket, (unsigned long long)addr, (unsigned long long)stamp,
                   (unsigned long long)latest(addr));
  }
  line(addr).bridgeDirty = false;
}

void RefModel::misroute(int socket, uint64_t addr, bool on) {
  if (on) {
    misrouted_.insert({socket, addr});
  } else {
    misrouted_.erase({socket, addr});
  }
}

void RefModel::silentDrop(int socket, uint64_t addr) {
  LineState& entry = line(addr);
  if (entry.holder[socket] == SocketState::Shared) entry.holder[socket] = SocketState::Invalid;
}

}  // namespace glc
