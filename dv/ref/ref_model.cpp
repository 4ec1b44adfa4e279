// Transaction-level model of the cross-socket protocol
#include "ref_model.h"

namespace glc {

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

void RefModel::coreWrite(uint64_t, int, uint64_t addr, uint64_t stamp) { latest_[addr] = stamp; }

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
  if (!mapped(addr) || homeOf(addr) == socket) return kReqError;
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
  unsigned long long addr = request.line;

  // Expected op
  int expected = predictRequest(socket, request.op, request.line);
  bool opOk;
  if (expected >= 0) {
    opOk = op == expected;
  } else {
    // Upgrade: a requester that still holds S may be answered without data.
    // One that lost its copy while the Upgrade travelled must get the data.
    bool holds = state(socket, request.line) == SocketState::Shared;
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

void RefModel::snoopSeen(uint64_t cycle, int socket, int, uint64_t addr) {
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
  if (!withData && entry.holder[socket] == SocketState::Modified) {
    errors_.report(cycle, "socket %d dropped dirty data of line 0x%09llx in a snoop", socket,
                   (unsigned long long)addr);
  }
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

void RefModel::silentDrop(int socket, uint64_t addr) {
  LineState& entry = line(addr);
  if (entry.holder[socket] == SocketState::Shared) entry.holder[socket] = SocketState::Invalid;
}

}  // namespace glc
