// Stand-in plane of bridges at the socket ports
#include "ideal_bridge.h"

#include <algorithm>

namespace glc {

IdealBridge::IdealBridge(int sockets, int half, uint64_t seed, int delay)
    : sockets_(sockets), half_(half), delay_(delay), rng_(seed, 77), ports_(sockets) {}

void IdealBridge::reset() {
  ports_.assign(sockets_, Port());
  dir_.clear();
  arriving_.clear();
  sets_.clear();
  retry_.clear();
}

static void putBeat(std::array<uint32_t, 8>& pins, const LineData& data, int beat) {
  for (int i = 0; i < 4; ++i) {
    pins[2 * i] = static_cast<uint32_t>(data[beat * 4 + i]);
    pins[2 * i + 1] = static_cast<uint32_t>(data[beat * 4 + i] >> 32);
  }
}

static void getBeat(const std::array<uint32_t, 8>& pins, LineData& data, int beat) {
  for (int i = 0; i < 4; ++i) {
    data[beat * 4 + i] = pins[2 * i] | static_cast<uint64_t>(pins[2 * i + 1]) << 32;
  }
}

void IdealBridge::drive(int socket, BridgePins& pins, uint64_t cycle) {
  Port& port = ports_[socket];
  auto head = [cycle](const std::deque<Msg>& q) { return !q.empty() && q.front().at <= cycle; };
  pins.m_req_valid = head(port.req);
  if (pins.m_req_valid) {
    pins.m_req_op = port.req.front().op;
    pins.m_req_tag = port.req.front().tag;
    pins.m_req_addr = port.req.front().line;
  }
  pins.m_snp_valid = head(port.snp);
  if (pins.m_snp_valid) {
    pins.m_snp_op = port.snp.front().op;
    pins.m_snp_tag = port.snp.front().tag;
    pins.m_snp_addr = port.snp.front().line;
  }
  pins.m_rsp_valid = head(port.rsp);
  if (pins.m_rsp_valid) {
    pins.m_rsp_op = port.rsp.front().op;
    pins.m_rsp_tag = port.rsp.front().tag;
  }
  for (int lane = 0; lane < 2; ++lane) {
    bool valid = !port.dat[lane].empty() && port.dat[lane].front().at <= cycle;
    const DatMsg* d = valid ? &port.dat[lane].front() : nullptr;
    if (lane == 0) {
      pins.m_dat0_valid = valid;
      if (d) {
        pins.m_dat0_kind = d->kind;
        pins.m_dat0_tag = d->tag;
        pins.m_dat0_beat = d->beat;
        putBeat(pins.m_dat0_data, d->data, d->beat);
      }
    } else {
      pins.m_dat1_valid = valid;
      if (d) {
        pins.m_dat1_kind = d->kind;
        pins.m_dat1_tag = d->tag;
        pins.m_dat1_beat = d->beat;
        putBeat(pins.m_dat1_data, d->data, d->beat);
      }
    }
  }
  pins.s_req_ready = !rng_.chance(0.2);
  pins.s_snp_ready = !rng_.chance(0.2);
  pins.s_rsp_ready = !rng_.chance(0.2);
  pins.s_dat0_ready = !rng_.chance(0.2);
  pins.s_dat1_ready = !rng_.chance(0.2);
}

void IdealBridge::sample(int socket, const BridgePins& pins, uint64_t cycle) {
  Port& port = ports_[socket];
  now_ = cycle;

  // Toward the socket: what was taken, and completions that are now whole
  auto taken = [&](std::shared_ptr<Txn> txn) {
    if (txn && --txn->partsLeft == 0) finish(txn);
  };
  if (pins.m_req_valid && pins.m_req_ready) port.req.pop_front();
  if (pins.m_snp_valid && pins.m_snp_ready) port.snp.pop_front();
  if (pins.m_rsp_valid && pins.m_rsp_ready) {
    int key = pins.m_rsp_tag + (pins.m_rsp_op >= kConsultDone ? 256 : 0);
    port.rsp.pop_front();
    auto it = port.grants.find(key);
    if (it != port.grants.end()) taken(it->second);
  }
  bool datTaken[2] = {pins.m_dat0_valid && pins.m_dat0_ready, pins.m_dat1_valid && pins.m_dat1_ready};
  for (int lane = 0; lane < 2; ++lane) {
    if (!datTaken[lane]) continue;
    DatMsg& d = port.dat[lane].front();
    int key = d.tag + (d.kind == kMdatConsult ? 256 : 0);
    bool fromGrant = d.kind != kMdatMemWr;
    if (++d.beat == 2) port.dat[lane].pop_front();
    if (fromGrant) {
      auto it = port.grants.find(key);
      if (it != port.grants.end()) taken(it->second);
    }
  }

  // From the socket
  if (pins.s_req_valid && pins.s_req_ready) {
    auto txn = std::make_shared<Txn>();
    txn->op = pins.s_req_op;
    txn->src = socket;
    txn->tag = pins.s_req_tag;
    txn->line = pins.s_req_addr;
    if (txn->op == kSreqWriteBack) {
      auto early = port.earlyWb.find(txn->tag);
      if (early != port.earlyWb.end()) {
        txn->wbBeats = early->second.first;
        txn->wbData = early->second.second;
        port.earlyWb.erase(early);
      }
      port.writeBacks[txn->tag] = txn;
    }
    arriving_.emplace(cycle + delay_, txn);
  }
  if (pins.s_snp_valid && pins.s_snp_ready) {
    auto txn = std::make_shared<Txn>();
    txn->consult = true;
    txn->op = pins.s_snp_op;
    txn->src = socket;
    txn->tag = pins.s_snp_tag;
    txn->line = pins.s_snp_addr;
    arriving_.emplace(cycle + delay_, txn);
  }
  if (pins.s_rsp_valid && pins.s_rsp_ready) {
    int op = pins.s_rsp_op, tag = pins.s_rsp_tag;
    if (op <= kSrspSnpSData) {
      port.snoopRsp[tag] = op;
      onSnoopAnswer(socket, tag);
    } else {
      port.memRsp[tag] = op;
      onMemAnswer(socket, tag);
    }
  }
  for (int lane = 0; lane < 2; ++lane) {
    bool valid = lane ? pins.s_dat1_valid && pins.s_dat1_ready : pins.s_dat0_valid && pins.s_dat0_ready;
    if (!valid) continue;
    int kind = lane ? pins.s_dat1_kind : pins.s_dat0_kind;
    int tag = lane ? pins.s_dat1_tag : pins.s_dat0_tag;
    int beat = lane ? pins.s_dat1_beat : pins.s_dat0_beat;
    const auto& wires = lane ? pins.s_dat1_data : pins.s_dat0_data;
    if (kind == kSdatWb) {
      auto it = port.writeBacks.find(tag);
      if (it != port.writeBacks.end()) {
        getBeat(wires, it->second->wbData, beat);
        it->second->wbBeats |= 1 << beat;
        auto wb = it->second;
        if (wb->wbBeats == 3 && wb->snoopWaiting >= 0) {
          int slot = wb->snoopWaiting;
          wb->snoopWaiting = -1;
          onSnoopAnswer(socket, slot);
        }
        if (wb->wbBeats == 3 && wb->wbWaiting) step(wb);
      } else {
        getBeat(wires, port.earlyWb[tag].second, beat);
        port.earlyWb[tag].first |= 1 << beat;
      }
    } else if (kind == kSdatSnp) {
      getBeat(wires, port.snoopData[tag].second, beat);
      port.snoopData[tag].first |= 1 << beat;
      onSnoopAnswer(socket, tag);
    } else {
      getBeat(wires, port.memData[tag].second, beat);
      port.memData[tag].first |= 1 << beat;
      onMemAnswer(socket, tag);
    }
  }
}

void IdealBridge::advance(uint64_t cycle) {
  while (!arriving_.empty() && arriving_.begin()->first <= cycle) {
    auto txn = arriving_.begin()->second;
    arriving_.erase(arriving_.begin());
    arrive(txn);
  }
  while (!retry_.empty() && retry_.begin()->first <= cycle) {
    auto txn = retry_.begin()->second;
    retry_.erase(retry_.begin());
    start(txn);
  }
}

// Address checks first, then the line's queue
void IdealBridge::arrive(std::shared_ptr<Txn> txn) {
  int home = homeOf(txn->line);
  bool bad = parityOf(txn->line) != half_ || home >= sockets_ ||
             (txn->consult ? home != txn->src : home == txn->src);
  if (bad) {
    if (!txn->consult && txn->op == kSreqWriteBack) ports_[txn->src].writeBacks.erase(txn->tag);
    txn->phase = 9;
    complete(txn, txn->consult ? kConsultError : kReqError, false);
    return;
  }
  Dir& dir = dir_[txn->line];
  dir.queue.push_back(txn);
  if (dir.queue.size() == 1) start(txn);
}

// A directory entry for the line, evicting a way that no active
// transaction holds. False when every way of the set is held.
bool IdealBridge::place(std::shared_ptr<Txn> txn) {
  const size_t kWays = 16;
  std::vector<uint64_t>& ways = sets_[(txn->line >> 1) & 2047];
  if (std::find(ways.begin(), ways.end(), txn->line) != ways.end()) return true;
  if (ways.size() < kWays) {
    ways.push_back(txn->line);
    return true;
  }
  auto locked = [this](uint64_t line) {
    auto it = dir_.find(line);
    return it != dir_.end() && !it->second.queue.empty();
  };
  auto held = [this](uint64_t line) {
    auto it = dir_.find(line);
    return it != dir_.end() && (it->second.owner >= 0 || it->second.sharers);
  };
  int victim = -1;
  for (size_t w = 0; w < kWays && victim < 0; ++w) {
    if (!locked(ways[w]) && !held(ways[w])) victim = static_cast<int>(w);
  }
  size_t first = rng_.below(kWays);
  for (size_t i = 0; i < kWays && victim < 0; ++i) {
    size_t w = (first + i) % kWays;
    if (!locked(ways[w])) victim = static_cast<int>(w);
  }
  if (victim < 0) return false;
  uint64_t old = ways[victim];
  ways[victim] = txn->line;
  if (held(old)) {
    auto evict = std::make_shared<Txn>();
    evict->evict = true;
    evict->src = homeOf(old);
    evict->line = old;
    dir_[old].queue.push_back(evict);
    start(evict);
  }
  return true;
}

void IdealBridge::start(std::shared_ptr<Txn> txn) {
  Dir& dir = dir_[txn->line];
  int src = txn->src;
  bool read = !txn->consult && txn->op == kSreqRdShared;
  bool own = !txn->consult && (txn->op == kSreqRdOwn || txn->op == kSreqUpgrade);
  if (txn->evict) {
    txn->phase = 1;
    unsigned holders = dir.sharers | (dir.owner >= 0 ? 1u << dir.owner : 0);
    for (int s = 0; s < sockets_; ++s) {
      if ((holders >> s) & 1) snoop(txn, s, kMsnpInv);
    }
    if (txn->snoopsLeft == 0) step(txn);
    return;
  }
  bool allocates = read || own || (txn->consult && txn->op == kConsultOwn);
  if (allocates && !place(txn)) {
    retry_.emplace(now_ + 8, txn);
    return;
  }
  txn->srcWasSharer = (dir.sharers >> src) & 1;
  txn->phase = 1;
  if (!txn->consult && txn->op == kSreqWriteBack) {
    txn->wbWaiting = true;
    if (txn->wbBeats == 3) step(txn);
    return;
  }
  if (read || (txn->consult && txn->op == kConsultShared)) {
    if (dir.owner >= 0 && dir.owner != src) snoop(txn, dir.owner, kMsnpShared);
  } else if (own || txn->consult) {
    unsigned holders = dir.sharers | (dir.owner >= 0 ? 1u << dir.owner : 0);
    for (int s = 0; s < sockets_; ++s) {
      if (s != src && ((holders >> s) & 1)) snoop(txn, s, kMsnpInv);
    }
  }
  if (txn->snoopsLeft == 0) step(txn);
}

void IdealBridge::snoop(std::shared_ptr<Txn> txn, int target, int op) {
  Port& port = ports_[target];
  int slot = port.nextSlot++ & 31;
  port.snoops[slot] = txn;
  port.snp.push_back({now_ + delay_, op, slot, txn->line});
  txn->snoopsLeft++;
}

void IdealBridge::onSnoopAnswer(int socket, int slot) {
  Port& port = ports_[socket];
  auto rsp = port.snoopRsp.find(slot);
  if (rsp == port.snoopRsp.end()) return;
  bool withData = rsp->second == kSrspSnpIData || rsp->second == kSrspSnpSData;
  if (withData && port.snoopData[slot].first != 3) return;
  auto txn = port.snoops[slot];

  // No data, but a WriteBack of the line has been taken: answer from its copy
  if (!withData && dir_[txn->line].owner == socket) {
    for (auto& entry : port.writeBacks) {
      auto wb = entry.second;
      if (wb->line != txn->line) continue;
      if (wb->wbBeats != 3) {
        wb->snoopWaiting = slot;
        return;
      }
      withData = true;
      port.snoopData[slot] = {3, wb->wbData};
    }
  }
  Dir& dir = dir_[txn->line];
  bool keeps = rsp->second == kSrspSnpS || rsp->second == kSrspSnpSData;
  if (dir.owner == socket) dir.owner = -1;
  dir.sharers &= ~(1u << socket);
  if (keeps) dir.sharers |= 1u << socket;
  if (withData) {
    txn->haveData = true;
    txn->data = port.snoopData[slot].second;
  }
  port.snoopRsp.erase(rsp);
  port.snoopData.erase(slot);
  port.snoops.erase(slot);
  if (--txn->snoopsLeft == 0) step(txn);
}

void IdealBridge::memory(std::shared_ptr<Txn> txn, int op) {
  int home = homeOf(txn->line);
  Port& port = ports_[home];
  int tag = port.nextMemTag++ & 255;
  port.mem[tag] = txn;
  txn->memTag = tag;
  txn->memDone = false;
  port.req.push_back({now_ + delay_, op, tag, txn->line});
  if (op == kMreqWr) sendData(home, kMdatMemWr, tag, txn->data);
}

void IdealBridge::onMemAnswer(int socket, int tag) {
  Port& port = ports_[socket];
  auto rsp = port.memRsp.find(tag);
  if (rsp == port.memRsp.end()) return;
  bool read = rsp->second == kSrspMemRdDone;
  if (read && port.memData[tag].first != 3) return;
  auto txn = port.mem[tag];
  if (read) {
    txn->haveData = true;
    txn->data = port.memData[tag].second;
  }
  port.memRsp.erase(rsp);
  port.memData.erase(tag);
  port.mem.erase(tag);
  txn->memDone = true;
  step(txn);
}

// Next phase once snoops, memory or write-back data are in
void IdealBridge::step(std::shared_ptr<Txn> txn) {
  Dir& dir = dir_[txn->line];
  int src = txn->src;
  if (txn->evict) {
    if (txn->phase == 1 && txn->haveData) {
      txn->phase = 2;
      memory(txn, kMreqWr);
      return;
    }
    release(txn);
    return;
  }
  if (txn->consult) {
    if (txn->op == kConsultOwn) {
      dir.owner = -1;
      dir.sharers = 0;
    }
    complete(txn, txn->haveData ? kConsultData : kConsultDone, txn->haveData);
    return;
  }
  switch (txn->op) {
    case kSreqWriteBack:
      if (txn->phase == 1) {
        txn->wbWaiting = false;
        ports_[src].writeBacks.erase(txn->tag);
        if (dir.owner == src) {
          dir.owner = -1;
          txn->data = txn->wbData;
          txn->phase = 2;
          memory(txn, kMreqWr);
          return;
        }
      }
      complete(txn, kWbDone, false);
      return;
    case kSreqRdShared:
      if (txn->phase == 1) {
        txn->phase = 2;
        memory(txn, txn->haveData ? kMreqWr : kMreqRdShared);
        return;
      }
      dir.sharers |= 1u << src;
      complete(txn, kGrantS, true);
      return;
    default:
      if (txn->phase == 1 && !txn->haveData) {
        txn->phase = 2;
        memory(txn, kMreqRdOwn);
        return;
      }
      dir.owner = src;
      dir.sharers = 0;
      if (txn->op == kSreqUpgrade && txn->srcWasSharer) {
        complete(txn, kUpgradeDone, false);
      } else {
        complete(txn, kGrantM, true);
      }
  }
}

void IdealBridge::complete(std::shared_ptr<Txn> txn, int op, bool withData) {
  Port& port = ports_[txn->src];
  int key = txn->tag + (txn->consult ? 256 : 0);
  port.grants[key] = txn;
  txn->partsLeft = withData ? 3 : 1;
  port.rsp.push_back({now_ + delay_, op, txn->tag, txn->line});
  if (withData) sendData(txn->src, txn->consult ? kMdatConsult : kMdatRd, txn->tag, txn->data);
}

void IdealBridge::sendData(int socket, int kind, int tag, const LineData& data) {
  Port& port = ports_[socket];
  int lane = static_cast<int>(rng_.below(2));
  port.dat[lane].push_back({now_ + delay_, kind, tag, data, 0});
}

// The socket took the whole completion: the line is free
void IdealBridge::finish(std::shared_ptr<Txn> txn) {
  ports_[txn->src].grants.erase(txn->tag + (txn->consult ? 256 : 0));
  if (txn->phase == 9) return;
  release(txn);
}

// The line is free for the next transaction in its queue
void IdealBridge::release(std::shared_ptr<Txn> txn) {
  Dir& dir = dir_[txn->line];
  dir.queue.pop_front();
  if (!dir.queue.empty()) start(dir.queue.front());
}

}  // namespace glc
