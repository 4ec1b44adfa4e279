// Plane-wide checks
#include "monitors.h"

#include <algorithm>

#include "socket.h"

namespace glc {

void ChannelWatch::observe(uint64_t cycle, bool valid, bool ready, uint64_t signature,
                           const char* name, int socket, Errors& errors) {
  if (held_) {
    if (!valid) {
      errors.report(cycle, "socket %d %s: valid dropped before ready", socket, name);
    } else if (signature != signature_) {
      errors.report(cycle, "socket %d %s: payload changed while valid and not ready", socket, name);
    }
  }
  held_ = valid && !ready;
  signature_ = signature;
}

void PlaneChecks::consultDone(int socket, uint64_t line, int op, uint64_t cycle) {
  for (Socket* other : sockets_) {
    if (other->id() == socket) continue;
    bool held = other->holds(line, op == kConsultShared);
    if (held) {
      errors_.report(cycle, "socket %d %s on line 0x%09llx: socket %d still holds a %s copy", socket,
                     op == kConsultOwn ? "ConsultOwn" : "ConsultShared", (unsigned long long)line,
                     other->id(), op == kConsultOwn ? "valid" : "modified");
    }
  }
}

// One writer or many readers, across sockets and among the cores of each
void PlaneChecks::checkLine(uint64_t line, uint64_t cycle) {
  int writers = 0, holders = 0;
  for (Socket* socket : sockets_) {
    int coreM = 0, coreValid = 0;
    for (int c = 0; c < socket->cores(); ++c) {
      Mesi state = socket->coreState(c, line);
      if (state == Mesi::M || state == Mesi::E) ++coreM;
      if (state != Mesi::I) ++coreValid;
    }
    if (coreM > 1 || (coreM == 1 && coreValid > 1)) {
      errors_.report(cycle, "socket %d line 0x%09llx: %d cores hold it, %d of them modified",
                     socket->id(), (unsigned long long)line, coreValid, coreM);
    }
    bool writer = coreM > 0;
    bool holder = coreValid > 0;
    if (homeOf(line) != socket->id()) {
      Mesi level = socket->socketState(line);
      if (coreM > 0 && level != Mesi::M) {
        errors_.report(cycle, "socket %d line 0x%09llx: a core holds M under a socket copy in %s",
                       socket->id(), (unsigned long long)line, level == Mesi::S ? "S" : "I");
      }
      if (coreValid > 0 && level == Mesi::I) {
        errors_.report(cycle, "socket %d line 0x%09llx: a core holds a copy the socket lost",
                       socket->id(), (unsigned long long)line);
      }
      writer = writer || level == Mesi::M;
      holder = holder || level != Mesi::I;
    }
    writers += writer;
    holders += holder;
  }
  if (writers > 1 || (writers == 1 && holders > 1)) {
    errors_.report(cycle, "line 0x%09llx: %d sockets hold it and %d of them as writer",
                   (unsigned long long)line, holders, writers);
  }
}

void PlaneChecks::endOfCycle(uint64_t cycle) {
  std::vector<uint64_t> lines;
  for (Socket* socket : sockets_) socket->touchedLines(lines);
  std::sort(lines.begin(), lines.end());
  lines.erase(std::unique(lines.begin(), lines.end()), lines.end());
  for (uint64_t line : lines) checkLine(line, cycle);
}

// While a pushed copy is on its way, the producer must already be shared
void PlaneChecks::pushSeen(uint64_t line, int consumer, uint64_t cycle) {
  ++pushChecks_;
  for (Socket* socket : sockets_) {
    if (socket->holds(line, true)) {
      errors_.report(cycle, "push of line 0x%09llx to socket %d while socket %d holds it modified",
                     (unsigned long long)line, consumer, socket->id());
    }
  }
}

void LinkMonitor::reset() { *this = LinkMonitor(); }

// Returns true for a new payload flit, false for a replay
bool LinkMonitor::sent(const Flit& flit, uint64_t cycle, Errors& errors, const char* name) {
  if (flit.kind() != kKindPayload) return false;
  int seq = flit.seq();
  if (!started_) {
    if (seq != 0) {
      errors.report(cycle, "%s: first payload flit after reset has sequence %d, not 0", name, seq);
    }
    started_ = true;
    nextNew_ = seq;
    expected_ = seq;
  }
  if (seq == nextNew_) {
    bySeq_[seq] = flit;
    inFlight_.push_back(flit);
    nextNew_ = (nextNew_ + 1) & 0xff;
    ++newCount_;
    return true;
  }
  // A replay resends an earlier flit unchanged
  ++replayed_;
  auto it = bySeq_.find(seq);
  int age = (nextNew_ - seq) & 0xff;
  if (it == bySeq_.end() || age > 128) {
    errors.report(cycle, "%s: payload flit with sequence %d out of order (next new is %d)", name,
                  seq, nextNew_);
  } else if (!it->second.samePayloadHeader(flit)) {
    errors.report(cycle, "%s: replayed flit %d differs from the original", name, seq);
  }
  return false;
}

void LinkMonitor::substitute(const Flit& flit) {
  if (flit.kind() != kKindPayload) return;
  for (Flit& sent : inFlight_) {
    if (sent.seq() == flit.seq()) sent = flit;
  }
}

// Returns true when the receiver takes the flit in order
bool LinkMonitor::received(const Flit& flit, uint64_t cycle, Errors& errors, const char* name) {
  if (flit.kind() != kKindPayload || flit.computeCrc() != flit.crcField()) return false;
  if (!started_ || flit.seq() != expected_) return false;
  if (inFlight_.empty()) {
    errors.report(cycle, "%s: receiver would take flit %d that was never sent", name, expected_);
    return false;
  }
  if (!inFlight_.front().samePayloadHeader(flit)) {
    errors.report(cycle, "%s: flit %d taken in order differs from the one sent", name, expected_);
  }
  inFlight_.pop_front();
  expected_ = (expected_ + 1) & 0xff;
  ++acceptedCount_;
  return true;
}

void TrafficMix::count(int socket, int link, const Flit& flit) {
  if (flit.kind() != kKindPayload || flit.pos() != 0 || flit.msgClass() != kClassRsp) return;
  Counts& c = counts_[socket * kLinks + link];
  if (flit.op() == kOpRetry) ++c.retry;
  if (flit.op() == kOpCreditGrant) ++c.creditGrant;
  if (flit.op() == kOpCompAck) ++c.compAck;
}

uint64_t TrafficMix::completedReads(int socket, int link) const {
  int partner = socket ^ (1 << link);
  return counts_[partner * kLinks + link].compAck;
}

}  // namespace glc
