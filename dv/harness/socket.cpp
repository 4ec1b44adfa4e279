// Socket model: cores with private MESI caches, a socket-level copy of
// remote lines, the on-die home of local lines and its memory
#include "socket.h"

#include <algorithm>

namespace glc {

namespace {

constexpr uint64_t kTxnRequest = 1ULL << 40;
constexpr uint64_t kTxnConsult = 2ULL << 40;
constexpr uint64_t kTxnMemory = 3ULL << 40;
constexpr uint64_t kTxnSnoop = 4ULL << 40;

const char* kChannelNames[kChannels] = {"m_req", "m_snp", "m_rsp", "m_dat0", "m_dat1"};
const char* kSrspNames[8] = {"SNP_I", "SNP_S", "SNP_I_DATA", "SNP_S_DATA", "MEM_WR_DONE", "MEM_RD_DONE", "op 6",
                            "op 7"};
const char* kSdatNames[4] = {"WB", "SNP", "MEM", "kind 3"};

uint64_t hashFields(std::initializer_list<uint64_t> fields) {
  uint64_t h = 0xcbf29ce484222325ULL;
  for (uint64_t f : fields) h = (h ^ f) * 0x100000001b3ULL;
  return h;
}

template <typename Wide>
uint64_t hashWide(const Wide& wide, int words) {
  uint64_t h = 0;
  for (int i = 0; i < words; ++i) h = (h ^ wide[i]) * 0x100000001b3ULL;
  return h;
}

}  // namespace

Socket::Socket(const SocketConfig& config, RefModel& ref, Errors& errors, PlaneChecks& checks)
    : config_(config), ref_(ref), errors_(errors), checks_(checks), rng_(config.seed, 100 + config.id) {
  cores_.resize(config_.cores);
  for (int t = 0; t < config_.reqTags; ++t) reqPool_.push_back(t);
  for (int t = 0; t < config_.consultTags; ++t) consultPool_.push_back(t);
}

uint64_t Socket::newStamp() {
  return (static_cast<uint64_t>(config_.id + 1) << 56) | ++stampCounter_;
}

uint64_t& Socket::memory(uint64_t line) {
  auto it = memory_.find(line);
  if (it == memory_.end()) it = memory_.emplace(line, 0).first;
  return it->second;
}

uint64_t Socket::memoryStamp(uint64_t line) const {
  auto it = memory_.find(line);
  return it == memory_.end() ? 0 : it->second;
}

// Inputs for this cycle

template <class Pins>
void Socket::drive(Pins& top, uint64_t cycle, bool) {
  top.s_req_valid = !sReq_.empty();
  if (!sReq_.empty()) {
    top.s_req_op = sReq_.front().op;
    top.s_req_addr = sReq_.front().line;
    top.s_req_tag = sReq_.front().tag;
  }
  top.s_snp_valid = !sSnp_.empty();
  if (!sSnp_.empty()) {
    top.s_snp_op = sSnp_.front().op;
    top.s_snp_addr = sSnp_.front().line;
    top.s_snp_tag = sSnp_.front().tag;
  }
  top.s_rsp_valid = !sRsp_.empty();
  if (!sRsp_.empty()) {
    top.s_rsp_op = sRsp_.front().op;
    top.s_rsp_tag = sRsp_.front().tag;
  }
  for (int lane = 0; lane < 2; ++lane) {
    bool valid = !sDat_[lane].empty();
    int kind = 0, tag = 0, beat = 0;
    uint32_t words[8] = {};
    if (valid) {
      const DatLine& line = sDat_[lane].front();
      kind = line.kind;
      tag = line.tag;
      beat = line.beat;
      for (int i = 0; i < 4; ++i) {
        uint64_t word = line.data[beat * 4 + i];
        words[2 * i] = static_cast<uint32_t>(word);
        words[2 * i + 1] = static_cast<uint32_t>(word >> 32);
      }
    }
    if (lane == 0) {
      top.s_dat0_valid = valid;
      top.s_dat0_kind = kind;
      top.s_dat0_tag = tag;
      top.s_dat0_beat = beat;
      for (int i = 0; i < 8; ++i) top.s_dat0_data[i] = words[i];
    } else {
      top.s_dat1_valid = valid;
      top.s_dat1_kind = kind;
      top.s_dat1_tag = tag;
      top.s_dat1_beat = beat;
      for (int i = 0; i < 8; ++i) top.s_dat1_data[i] = words[i];
    }
  }

  // Random backpressure on every bridge-to-socket channel
  for (int ch = 0; ch < kChannels; ++ch) {
    ready_[ch] = cycle >= holdUntil_[ch] && !rng_.chance(config_.readyLow);
  }
  top.m_req_ready = ready_[kChMreq];
  top.m_snp_ready = ready_[kChMsnp];
  top.m_rsp_ready = ready_[kChMrsp];
  top.m_dat0_ready = ready_[kChMdat0];
  top.m_dat1_ready = ready_[kChMdat1];
}

// Transfers at the clock edge

template <class Pins>
void Socket::sample(const Pins& top, uint64_t cycle, bool inReset) {
  if (inReset) {
    for (auto& watch : watch_) watch.reset();
    for (auto& p : presented_) p.valid = false;
    return;
  }
  bool active = false;

  // Socket to bridge
  if (tracePort_) traceTransfers(top, cycle);
  if (!sReq_.empty() && top.s_req_ready) {
    auto it = requests_.find(sReq_.front().tag);
    if (it != requests_.end()) it->second.accepted = cycle;
    ref_.requestAccepted(cycle, config_.id, sReq_.front().tag);
    lastAccepted_ = cycle;
    if (acceptHook_) acceptHook_(sReq_.front().op, sReq_.front().line, sReq_.front().tag, cycle);
    sReq_.pop_front();
    active = true;
  }
  if (!sSnp_.empty() && top.s_snp_ready) {
    auto it = consults_.find(sSnp_.front().tag);
    if (it != consults_.end()) it->second.accepted = cycle;
    sSnp_.pop_front();
    active = true;
  }
  if (!sRsp_.empty() && top.s_rsp_ready) {
    sRsp_.pop_front();
    active = true;
  }
  bool datReady[2] = {static_cast<bool>(top.s_dat0_ready), static_cast<bool>(top.s_dat1_ready)};
  for (int lane = 0; lane < 2; ++lane) {
    if (!sDat_[lane].empty() && datReady[lane]) {
      if (++sDat_[lane].front().beat == 2) sDat_[lane].pop_front();
      active = true;
    }
  }

  // Bridge to socket: handshake checks, line order, then the transfers
  struct Out {
    bool valid;
    int op;
    int tag;
    uint64_t line;
    uint64_t signature;
  };
  Out out[kChannels];
  out[kChMreq] = {static_cast<bool>(top.m_req_valid), top.m_req_op, top.m_req_tag,
                  static_cast<uint64_t>(top.m_req_addr),
                  hashFields({top.m_req_op, top.m_req_addr, top.m_req_tag})};
  out[kChMsnp] = {static_cast<bool>(top.m_snp_valid), top.m_snp_op, top.m_snp_tag,
                  static_cast<uint64_t>(top.m_snp_addr),
                  hashFields({top.m_snp_op, top.m_snp_addr, top.m_snp_tag})};
  out[kChMrsp] = {static_cast<bool>(top.m_rsp_valid), top.m_rsp_op, top.m_rsp_tag, 0,
                  hashFields({top.m_rsp_op, top.m_rsp_tag})};
  out[kChMdat0] = {static_cast<bool>(top.m_dat0_valid), top.m_dat0_kind, top.m_dat0_tag, 0,
                   hashFields({top.m_dat0_kind, top.m_dat0_tag, top.m_dat0_beat,
                               hashWide(top.m_dat0_data, 8)})};
  out[kChMdat1] = {static_cast<bool>(top.m_dat1_valid), top.m_dat1_kind, top.m_dat1_tag, 0,
                   hashFields({top.m_dat1_kind, top.m_dat1_tag, top.m_dat1_beat,
                               hashWide(top.m_dat1_data, 8)})};

  for (int ch = 0; ch < kChannels; ++ch) {
    const Out& o = out[ch];
    bool wasHeld = presented_[ch].valid && watch_[ch].heldFlag();
    watch_[ch].observe(cycle, o.valid, ready_[ch], o.signature, kChannelNames[ch], config_.id,
                       errors_);
    bool known = true;
    uint64_t line = o.line;
    uint64_t txn = 0;
    if (ch == kChMrsp) {
      line = lineOfOutbound(ch, o.op, o.tag, &known);
      txn = (o.op >= kConsultDone ? kTxnConsult : kTxnRequest) | o.tag;
    } else if (ch == kChMdat0 || ch == kChMdat1) {
      line = lineOfOutbound(ch, o.op, o.tag, &known);
      txn = (o.op == kMdatRd ? kTxnRequest : o.op == kMdatConsult ? kTxnConsult : kTxnMemory) | o.tag;
    } else if (ch == kChMreq) {
      txn = kTxnMemory | o.tag;
    } else {
      if (o.valid && !wasHeld) snoopTxn_[o.tag] = ++snoopSerial_;
      txn = kTxnSnoop | snoopTxn_[o.tag];
    }
    presented_[ch] = {o.valid, o.op, o.tag, line};
    if (o.valid && !wasHeld && known) orderPresent(line, txn, 0, cycle, kChannelNames[ch]);
    if (!o.valid || !ready_[ch]) continue;
    active = true;
    switch (ch) {
      case kChMreq: inReq_.push_back({o.op, o.line, o.tag}); break;
      case kChMsnp:
        inSnp_.push_back({o.op, o.line, o.tag});
        if (known) orderAccept(line, txn, cycle);
        break;
      case kChMrsp: inRsp_.push_back({o.op, o.tag}); break;
      default: {
        Beat beat;
        beat.kind = o.op;
        beat.tag = o.tag;
        beat.beat = ch == kChMdat0 ? top.m_dat0_beat : top.m_dat1_beat;
        for (int i = 0; i < 8; ++i) beat.data[i] = 0;
        for (int i = 0; i < 4; ++i) {
          const auto& wide = ch == kChMdat0 ? top.m_dat0_data : top.m_dat1_data;
          beat.data[beat.beat * 4 + i] =
              static_cast<uint64_t>(wide[2 * i]) | (static_cast<uint64_t>(wide[2 * i + 1]) << 32);
        }
        inBeats_.push_back(beat);
      }
    }
  }
  if (active) stats_.lastActivity = cycle;
}

template <class Pins>
void Socket::traceTransfers(const Pins& top, uint64_t cycle) const {
  std::string text;
  char part[64];
  if (!sRsp_.empty() && top.s_rsp_ready) {
    snprintf(part, sizeof part, " s_rsp %s tag %d", kSrspNames[sRsp_.front().op & 7], sRsp_.front().tag);
    text += part;
  }
  bool datReady[2] = {static_cast<bool>(top.s_dat0_ready), static_cast<bool>(top.s_dat1_ready)};
  for (int lane = 0; lane < 2; ++lane) {
    if (sDat_[lane].empty() || !datReady[lane]) continue;
    const DatLine& line = sDat_[lane].front();
    snprintf(part, sizeof part, " s_dat%d %s beat %d tag %d", lane, kSdatNames[line.kind & 3], line.beat, line.tag);
    text += part;
  }
  if (!sReq_.empty() && top.s_req_ready) {
    snprintf(part, sizeof part, " s_req %s tag %d of 0x%09llx", sreqName(sReq_.front().op), sReq_.front().tag,
             (unsigned long long)sReq_.front().line);
    text += part;
  }
  if (!text.empty()) std::printf("cycle %llu: socket %d took%s\n", (unsigned long long)cycle, config_.id, text.c_str());
}

template void Socket::drive<Vglc_top>(Vglc_top&, uint64_t, bool);
template void Socket::drive<BridgePins>(BridgePins&, uint64_t, bool);
template void Socket::sample<Vglc_top>(const Vglc_top&, uint64_t, bool);
template void Socket::sample<BridgePins>(const BridgePins&, uint64_t, bool);

// The order rule: a new message about a line while another transaction on
// that line still has a message unaccepted toward the socket
void Socket::orderPresent(uint64_t line, uint64_t txn, int, uint64_t cycle, const char* what) {
  auto& open = open_[line];
  for (const auto& other : open) {
    if (other.first != txn) {
      errors_.report(cycle,
                     "socket %d: bridge presented %s for line 0x%09llx while an earlier message "
                     "about that line is unaccepted",
                     config_.id, what, (unsigned long long)line);
      break;
    }
  }
  open[txn] = 1;
}

void Socket::orderAccept(uint64_t line, uint64_t txn, uint64_t) {
  auto it = open_.find(line);
  if (it == open_.end()) return;
  it->second.erase(txn);
  if (it->second.empty()) open_.erase(it);
}

uint64_t Socket::lineOfOutbound(int channel, int kindOrOp, int tag, bool* known) const {
  *known = false;
  if (channel == kChMrsp) {
    const auto& table = kindOrOp >= kConsultDone ? consults_ : requests_;
    auto it = table.find(tag);
    if (it == table.end()) return 0;
    *known = true;
    return it->second.line;
  }
  if (kindOrOp == kMdatRd || kindOrOp == kMdatConsult) {
    const auto& table = kindOrOp == kMdatRd ? requests_ : consults_;
    auto it = table.find(tag);
    if (it == table.end()) return 0;
    *known = true;
    return it->second.line;
  }
  auto it = memWrites_.find(tag);
  if (it == memWrites_.end() || !it->second.reqSeen) return 0;
  *known = true;
  return it->second.line;
}

// The model's own work after the edge

void Socket::advance(uint64_t cycle) {
  now_ = cycle;
  std::vector<Beat> beats;
  beats.swap(inBeats_);
  for (const Beat& beat : beats) onBeat(beat, cycle);
  std::vector<RspMsg> responses;
  responses.swap(inRsp_);
  for (const RspMsg& rsp : responses) onResponse(rsp.op, rsp.tag, cycle);
  std::vector<ReqMsg> memRequests;
  memRequests.swap(inReq_);
  for (const ReqMsg& req : memRequests) onMemRequest(req.op, req.line, req.tag, cycle);
  std::vector<ReqMsg> snoops;
  snoops.swap(inSnp_);
  for (const ReqMsg& snp : snoops) onSnoop(snp.op, snp.line, snp.tag, cycle);

  if (!parked_.empty() && cycle >= parkDeadline_) releaseParked(cycle);

  while (!timed_.empty() && timed_.begin()->first <= cycle) {
    auto action = std::move(timed_.begin()->second);
    timed_.erase(timed_.begin());
    action();
  }

  if (!blocked_.empty()) {
    std::set<uint64_t> lines;
    lines.swap(blocked_);
    for (uint64_t line : lines) runAgent(line, cycle);
  }
  startOps(cycle);
}

void Socket::planeReset(uint64_t) {
  for (Core& core : cores_) {
    for (const CacheEntry& entry : core.cache) touched_.insert(entry.line);
    core.cache.clear();
    core.active.clear();
    core.readyAt = 0;
  }
  for (auto& entry : agents_) touched_.insert(entry.first);
  agents_.clear();
  resident_.clear();
  blocked_.clear();
  reqPool_.clear();
  consultPool_.clear();
  for (int t = 0; t < config_.reqTags; ++t) reqPool_.push_back(t);
  for (int t = 0; t < config_.consultTags; ++t) consultPool_.push_back(t);
  requests_.clear();
  consults_.clear();
  memWrites_.clear();
  timed_.clear();
  sReq_.clear();
  sSnp_.clear();
  sRsp_.clear();
  sDat_[0].clear();
  sDat_[1].clear();
  inBeats_.clear();
  inRsp_.clear();
  inReq_.clear();
  inSnp_.clear();
  open_.clear();
  snoopTxn_.clear();
  heldMemory_.clear();
  memoryHolds_.clear();
  parked_.clear();
  parkCount_ = 0;
  for (auto& watch : watch_) watch.reset();
  for (auto& p : presented_) p.valid = false;
}

bool Socket::coresIdle() const {
  for (const Core& core : cores_) {
    if (!core.queue.empty() || !core.active.empty()) return false;
  }
  return true;
}

bool Socket::quiet() const {
  return coresIdle() && requests_.empty() && consults_.empty() && memWrites_.empty() &&
         timed_.empty() && sReq_.empty() && sSnp_.empty() && sRsp_.empty() && sDat_[0].empty() &&
         sDat_[1].empty() && heldMemory_.empty() && parked_.empty();
}

void Socket::holdMemory(uint64_t line, bool on) {
  if (on) {
    memoryHolds_.insert(line);
    return;
  }
  memoryHolds_.erase(line);
  auto it = heldMemory_.find(line);
  if (it == heldMemory_.end()) return;
  for (auto& answer : it->second) at(now_, std::move(answer));
  heldMemory_.erase(it);
}

// The s_req of the line's WriteBack and both of its beats have been accepted
bool Socket::writeBackTaken(uint64_t line) const {
  auto agent = agents_.find(line);
  if (agent == agents_.end() || agent->second.wbTag < 0) return false;
  int tag = agent->second.wbTag;
  auto request = requests_.find(tag);
  if (request == requests_.end() || !request->second.accepted) return false;
  for (const auto& lane : sDat_) {
    for (const DatLine& data : lane) {
      if (data.kind == kSdatWb && data.tag == tag) return false;
    }
  }
  return true;
}

// Core caches

Socket::CacheEntry* Socket::find(int core, uint64_t line) {
  for (CacheEntry& entry : cores_[core].cache) {
    if (entry.line == line) return &entry;
  }
  return nullptr;
}

Mesi Socket::coreState(int core, uint64_t line) const {
  for (const CacheEntry& entry : cores_[core].cache) {
    if (entry.line == line) return entry.state;
  }
  return Mesi::I;
}

Mesi Socket::socketState(uint64_t line) const {
  auto it = agents_.find(line);
  return it == agents_.end() ? Mesi::I : it->second.state;
}

bool Socket::holds(uint64_t line, bool onlyWriter) const {
  for (int c = 0; c < config_.cores; ++c) {
    Mesi state = coreState(c, line);
    if (state == Mesi::M || (!onlyWriter && state != Mesi::I)) return true;
  }
  if (isHome(line)) return false;
  Mesi level = socketState(line);
  return level == Mesi::M || (!onlyWriter && level != Mesi::I);
}

void Socket::dropFromCore(int core, uint64_t line) {
  auto& cache = cores_[core].cache;
  for (size_t i = 0; i < cache.size(); ++i) {
    if (cache[i].line != line) continue;
    if (cache[i].state == Mesi::M) {
      if (isHome(line)) {
        memory(line) = cache[i].stamp;
      } else {
        agents_[line].stamp = cache[i].stamp;
      }
    }
    cache.erase(cache.begin() + i);
    touched_.insert(line);
    return;
  }
}

void Socket::install(int core, uint64_t line, Mesi state, uint64_t stamp, uint64_t cycle) {
  touched_.insert(line);
  if (state == Mesi::M) ref_.checkWriter(cycle, config_.id, line);
  if (CacheEntry* entry = find(core, line)) {
    entry->state = state;
    entry->stamp = stamp;
    entry->used = cycle;
    return;
  }
  auto& cache = cores_[core].cache;
  if (static_cast<int>(cache.size()) >= config_.coreCapacity) {
    auto victim = std::min_element(cache.begin(), cache.end(),
                                   [](const CacheEntry& a, const CacheEntry& b) { return a.used < b.used; });
    dropFromCore(core, victim->line);
  }
  cache.push_back({line, state, stamp, cycle});
}

void Socket::invalidateCores(uint64_t line, int keep) {
  for (int c = 0; c < config_.cores; ++c) {
    if (c != keep) dropFromCore(c, line);
  }
}

void Socket::downgradeCores(uint64_t line) {
  for (int c = 0; c < config_.cores; ++c) {
    CacheEntry* entry = find(c, line);
    if (!entry || entry->state != Mesi::M) continue;
    if (isHome(line)) {
      memory(line) = entry->stamp;
    } else {
      agents_[line].stamp = entry->stamp;
    }
    entry->state = Mesi::S;
    touched_.insert(line);
  }
}

void Socket::finishOp(int core, uint64_t line, uint64_t doneAt) {
  for (Active& active : cores_[core].active) {
    if (!active.done && active.op.line == line) {
      active.done = true;
      active.doneAt = doneAt;
      return;
    }
  }
}

// Core operations

void Socket::startOps(uint64_t cycle) {
  for (int c = 0; c < config_.cores; ++c) {
    Core& core = cores_[c];
    core.active.erase(std::remove_if(core.active.begin(), core.active.end(),
                                     [cycle](const Active& a) { return a.done && a.doneAt <= cycle; }),
                      core.active.end());
    while (!core.queue.empty() && static_cast<int>(core.active.size()) < config_.coreOutstanding &&
           cycle >= core.readyAt) {
      CoreOp op = core.queue.front();
      if (op.delay > 0) {
        core.readyAt = cycle + op.delay;
        core.queue.front().delay = 0;
        break;
      }
      bool busy = false;
      for (const Active& active : core.active) busy = busy || active.op.line == op.line;
      if (busy) break;
      core.queue.pop_front();
      Active active;
      active.op = op;
      CacheEntry* entry = find(c, op.line);
      switch (op.kind) {
        case OpKind::Read:
          if (entry) {
            ref_.coreRead(cycle, config_.id, op.line, entry->stamp);
            entry->used = cycle;
            active.done = true;
            active.doneAt = cycle + 1;
            core.active.push_back(active);
          } else {
            core.active.push_back(active);
            miss(c, op.line, false, cycle);
          }
          break;
        case OpKind::Write:
          if (entry && entry->state == Mesi::M) {
            entry->stamp = newStamp();
            entry->used = cycle;
            ref_.coreWrite(cycle, config_.id, op.line, entry->stamp);
            active.done = true;
            active.doneAt = cycle + 1;
            core.active.push_back(active);
          } else {
            core.active.push_back(active);
            miss(c, op.line, true, cycle);
          }
          break;
        case OpKind::Flush:
          flush(op.line, cycle);
          active.done = true;
          active.doneAt = cycle + 1;
          core.active.push_back(active);
          break;
      }
    }
  }
}

void Socket::miss(int core, uint64_t line, bool own, uint64_t cycle) {
  agents_[line].waiting.push_back({core, own});
  runAgent(line, cycle);
}

int Socket::allocTag(std::deque<int>& pool) {
  if (pool.empty()) return -1;
  int tag = pool.front();
  pool.pop_front();
  return tag;
}

void Socket::runAgent(uint64_t line, uint64_t cycle) {
  Agent& agent = agents_[line];
  while (!agent.waiting.empty()) {
    Miss miss = agent.waiting.front();
    if (isHome(line)) {
      // Every local read miss and ownership request consults the bridge
      if (agent.consultTag >= 0) return;
      int tag = allocTag(consultPool_);
      if (tag < 0) {
        blocked_.insert(line);
        return;
      }
      int op = miss.own ? kConsultOwn : kConsultShared;
      agent.consultTag = tag;
      Outstanding consult;
      consult.op = op;
      consult.line = line;
      consult.issued = cycle;
      consults_[tag] = consult;
      sSnp_.push_back({op, line, tag});
      ref_.consultIssued(cycle, config_.id, tag, op, line);
      stats_.consultsIssued++;
      return;
    }
    if ((!miss.own && agent.state != Mesi::I) || (miss.own && agent.state == Mesi::M)) {
      serveRemote(line, miss, cycle, config_.hitLatency);
      agent.waiting.pop_front();
      continue;
    }
    if (agent.reqTag >= 0) return;
    int tag = allocTag(reqPool_);
    if (tag < 0) {
      blocked_.insert(line);
      return;
    }
    int op = !miss.own ? kSreqRdShared : agent.state == Mesi::S ? kSreqUpgrade : kSreqRdOwn;
    agent.reqTag = tag;
    Outstanding request;
    request.op = op;
    request.line = line;
    request.issued = cycle;
    requests_[tag] = request;
    sReq_.push_back({op, line, tag});
    ref_.requestIssued(cycle, config_.id, tag, op, line);
    stats_.requestsIssued++;
    return;
  }
}

void Socket::serveRemote(uint64_t line, const Miss& miss, uint64_t cycle, uint64_t latency) {
  Agent& agent = agents_[line];
  agent.used = cycle;
  if (!miss.own) {
    downgradeCores(line);
    install(miss.core, line, Mesi::S, agent.stamp, cycle);
    ref_.coreRead(cycle, config_.id, line, agent.stamp);
  } else {
    invalidateCores(line, miss.core);
    uint64_t stamp = newStamp();
    install(miss.core, line, Mesi::M, stamp, cycle);
    ref_.coreWrite(cycle, config_.id, line, stamp);
  }
  finishOp(miss.core, line, cycle + latency);
}

void Socket::flush(uint64_t line, uint64_t cycle) {
  for (int c = 0; c < config_.cores; ++c) dropFromCore(c, line);
  if (isHome(line)) return;
  auto it = agents_.find(line);
  if (it == agents_.end()) return;
  Agent& agent = it->second;
  if (agent.reqTag >= 0 || agent.wbTag >= 0 || !agent.waiting.empty()) return;
  if (agent.state == Mesi::M) {
    writeBack(line, cycle);
  } else if (agent.state == Mesi::S) {
    agent.state = Mesi::I;
    resident_.erase(line);
    ref_.silentDrop(config_.id, line);
    touched_.insert(line);
  }
}

void Socket::writeBack(uint64_t line, uint64_t cycle) {
  int tag = allocTag(reqPool_);
  if (tag < 0) return;
  Agent& agent = agents_[line];
  invalidateCores(line, -1);
  agent.wbTag = tag;
  agent.wbStamp = agent.stamp;
  agent.wbSurrendered = false;
  agent.state = Mesi::I;
  resident_.erase(line);
  Outstanding request;
  request.op = kSreqWriteBack;
  request.line = line;
  request.issued = cycle;
  requests_[tag] = request;
  sReq_.push_back({kSreqWriteBack, line, tag});
  sendLine(kSdatWb, tag, makeLine(line, agent.wbStamp));
  ref_.requestIssued(cycle, config_.id, tag, kSreqWriteBack, line);
  stats_.requestsIssued++;
  touched_.insert(line);
}

// Socket-level capacity for remote lines; a modified victim is written back
void Socket::fitRemote(uint64_t cycle) {
  while (static_cast<int>(resident_.size()) > config_.remoteCapacity) {
    uint64_t victim = 0;
    uint64_t oldest = UINT64_MAX;
    for (uint64_t line : resident_) {
      const Agent& agent = agents_[line];
      if (agent.reqTag >= 0 || agent.wbTag >= 0 || !agent.waiting.empty()) continue;
      if (agent.used < oldest) {
        oldest = agent.used;
        victim = line;
      }
    }
    if (oldest == UINT64_MAX) return;
    Agent& agent = agents_[victim];
    if (agent.state == Mesi::M) {
      if (reqPool_.empty()) return;
      writeBack(victim, cycle);
    } else {
      invalidateCores(victim, -1);
      agent.state = Mesi::I;
      resident_.erase(victim);
      ref_.silentDrop(config_.id, victim);
      touched_.insert(victim);
    }
  }
}

void Socket::sendLine(int kind, int tag, const LineData& data) {
  int lane = sDat_[0].size() <= sDat_[1].size() ? 0 : 1;
  if (sDat_[0].size() == sDat_[1].size()) lane = static_cast<int>(rng_.below(2));
  if (forceLane_ >= 0) lane = forceLane_;
  DatLine line;
  line.kind = kind;
  line.tag = tag;
  line.data = data;
  sDat_[lane].push_back(line);
}

void Socket::issueRaw(int op, uint64_t line) {
  int tag = allocTag(reqPool_);
  if (tag < 0) return;
  Outstanding request;
  request.op = op;
  request.line = line;
  request.issued = now_;
  request.raw = true;
  requests_[tag] = request;
  lastAccepted_ = 0;
  sReq_.push_back({op, line, tag});
  ref_.requestIssued(now_, config_.id, tag, op, line);
}

void Socket::issueRawConsult(int op, uint64_t line) {
  int tag = allocTag(consultPool_);
  if (tag < 0) return;
  Outstanding consult;
  consult.op = op;
  consult.line = line;
  consult.issued = now_;
  consult.raw = true;
  consults_[tag] = consult;
  sSnp_.push_back({op, line, tag});
  ref_.consultIssued(now_, config_.id, tag, op, line);
}

// Messages from the bridge

void Socket::onBeat(const Beat& beat, uint64_t cycle) {
  auto store = [&](int& mask, LineData& data) {
    int bit = 1 << beat.beat;
    if (mask & bit) {
      errors_.report(cycle, "socket %d: beat %d of tag %d kind %d delivered twice", config_.id,
                     beat.beat, beat.tag, beat.kind);
    }
    mask |= bit;
    for (int i = 0; i < 4; ++i) data[beat.beat * 4 + i] = beat.data[beat.beat * 4 + i];
  };
  if (beat.kind == kMdatRd) {
    auto it = requests_.find(beat.tag);
    if (it == requests_.end()) {
      errors_.report(cycle, "socket %d: read data beat for tag %d with no request outstanding",
                     config_.id, beat.tag);
      return;
    }
    store(it->second.beats, it->second.data);
    tryCompleteRequest(beat.tag, cycle);
  } else if (beat.kind == kMdatConsult) {
    auto it = consults_.find(beat.tag);
    if (it == consults_.end()) {
      errors_.report(cycle, "socket %d: consult data beat for tag %d with no consult outstanding",
                     config_.id, beat.tag);
      return;
    }
    store(it->second.beats, it->second.data);
    tryCompleteConsult(beat.tag, cycle);
  } else if (beat.kind == kMdatMemWr) {
    MemWrite& write = memWrites_[beat.tag];
    if (!write.reqSeen && write.beats == 0) write.since = cycle;
    store(write.beats, write.data);
    tryCompleteMemWrite(beat.tag, cycle);
  } else {
    errors_.report(cycle, "socket %d: m_dat beat with unknown kind %d", config_.id, beat.kind);
  }
}

void Socket::onResponse(int op, int tag, uint64_t cycle) {
  bool consult = op >= kConsultDone;
  auto& table = consult ? consults_ : requests_;
  auto it = table.find(tag);
  if (it == table.end()) {
    errors_.report(cycle, "socket %d: %s for tag %d with nothing outstanding", config_.id,
                   mrspName(op), tag);
    return;
  }
  if (it->second.rspSeen) {
    errors_.report(cycle, "socket %d: second completion %s for tag %d", config_.id, mrspName(op), tag);
    return;
  }
  it->second.rspSeen = true;
  it->second.rspOp = op;
  if (consult) {
    tryCompleteConsult(tag, cycle);
  } else {
    tryCompleteRequest(tag, cycle);
  }
}

void Socket::tryCompleteRequest(int tag, uint64_t cycle) {
  Outstanding& request = requests_[tag];
  if (!request.rspSeen) return;
  bool wantsData = request.rspOp == kGrantS || request.rspOp == kGrantM;
  if (wantsData && request.beats != 3) return;
  if (!wantsData && request.beats != 0) {
    errors_.report(cycle, "socket %d tag %d: read data beats with a %s completion", config_.id, tag,
                   mrspName(request.rspOp));
  }
  Outstanding done = request;
  requests_.erase(tag);
  requestDone(tag, done, cycle);
}

void Socket::tryCompleteConsult(int tag, uint64_t cycle) {
  Outstanding& consult = consults_[tag];
  if (!consult.rspSeen) return;
  bool wantsData = consult.rspOp == kConsultData;
  if (wantsData && consult.beats != 3) return;
  if (!wantsData && consult.beats != 0) {
    errors_.report(cycle, "socket %d consult tag %d: data beats with %s", config_.id, tag,
                   mrspName(consult.rspOp));
  }
  Outstanding done = consult;
  consults_.erase(tag);
  consultDone(tag, done, cycle);
}

void Socket::requestDone(int tag, const Outstanding& request, uint64_t cycle) {
  uint64_t line = request.line;
  bool hasData = request.beats == 3;
  uint64_t stamp = 0;
  bool good = !hasData || decodeLine(line, request.data, &stamp);
  ref_.requestCompleted(cycle, config_.id, tag, request.rspOp, hasData, stamp, good);
  stats_.oldest = std::max(stats_.oldest, cycle - request.issued);
  bool pushHit = ref_.lastCompletionWasHit();
  stats_.completions[request.rspOp & 7]++;
  orderAccept(line, kTxnRequest | tag, cycle);
  if (preferFreed_) {
    reqPool_.push_front(tag);
  } else {
    reqPool_.push_back(tag);
  }

  if (request.op == kSreqRdShared || request.op == kSreqRdOwn) {
    int hops = popcount(static_cast<unsigned>(config_.id ^ homeOf(line)));
    uint64_t start = request.accepted ? request.accepted : request.issued;
    uint32_t latency = static_cast<uint32_t>(cycle - start);
    stats_.readLatency[hops].push_back(latency);
    if (readHook_ && (request.rspOp == kGrantS || request.rspOp == kGrantM)) {
      readHook_(ReadDone{request.op, line, latency, pushHit});
    }
  }
  if (pushHit) stats_.pushUsed++;
  if (request.op == kSreqUpgrade && request.rspOp == kGrantM) stats_.upgradeWithData++;
  if (request.raw) return;

  Agent& agent = agents_[line];
  agent.used = cycle;
  touched_.insert(line);
  if (request.op == kSreqWriteBack) {
    agent.wbTag = -1;
    runAgent(line, cycle);
    return;
  }
  agent.reqTag = -1;
  switch (request.rspOp) {
    case kGrantS:
      agent.state = Mesi::S;
      agent.stamp = stamp;
      resident_.insert(line);
      break;
    case kGrantM:
      agent.state = Mesi::M;
      agent.stamp = stamp;
      resident_.insert(line);
      ref_.checkWriter(cycle, config_.id, line);
      break;
    case kUpgradeDone:
      agent.state = Mesi::M;
      resident_.insert(line);
      ref_.checkWriter(cycle, config_.id, line);
      break;
    default:
      // An error completion ends the core's access without data
      if (!agent.waiting.empty()) {
        finishOp(agent.waiting.front().core, line, cycle);
        agent.waiting.pop_front();
      }
      break;
  }
  runAgent(line, cycle);
  fitRemote(cycle);
}

void Socket::consultDone(int tag, const Outstanding& consult, uint64_t cycle) {
  uint64_t line = consult.line;
  bool hasData = consult.beats == 3;
  uint64_t stamp = 0;
  bool good = !hasData || decodeLine(line, consult.data, &stamp);
  ref_.consultCompleted(cycle, config_.id, tag, consult.rspOp, hasData, stamp, good);
  stats_.oldest = std::max(stats_.oldest, cycle - consult.issued);
  stats_.completions[consult.rspOp & 7]++;
  orderAccept(line, kTxnConsult | tag, cycle);
  consultPool_.push_back(tag);
  if (consult.raw) return;
  if (consult.rspOp != kConsultError) checks_.consultDone(config_.id, line, consult.op, cycle);

  Agent& agent = agents_[line];
  agent.consultTag = -1;
  if (agent.waiting.empty()) return;
  Miss miss = agent.waiting.front();
  agent.waiting.pop_front();
  if (consult.rspOp == kConsultError) {
    finishOp(miss.core, line, cycle);
    runAgent(line, cycle);
    return;
  }

  // The result takes effect now, before any m_req accepted later
  if (hasData && good) memory(line) = stamp;
  if (!miss.own) {
    downgradeCores(line);
    install(miss.core, line, Mesi::S, memory(line), cycle);
    ref_.coreRead(cycle, config_.id, line, memory(line));
  } else {
    invalidateCores(line, miss.core);
    uint64_t written = newStamp();
    install(miss.core, line, Mesi::M, written, cycle);
    ref_.coreWrite(cycle, config_.id, line, written);
  }
  finishOp(miss.core, line, cycle + config_.memLatency);
  runAgent(line, cycle);
}

void Socket::onMemRequest(int op, uint64_t line, int tag, uint64_t cycle) {
  ref_.memRequestSeen(cycle, config_.id, op, line);
  stats_.memRequests[op & 3]++;
  if (op == kMreqWr) {
    MemWrite& write = memWrites_[tag];
    if (write.reqSeen) {
      errors_.report(cycle, "socket %d: m_req tag %d reused before MEM_WR_DONE", config_.id, tag);
    }
    if (!write.reqSeen && write.beats == 0) write.since = cycle;
    write.reqSeen = true;
    write.line = line;
    tryCompleteMemWrite(tag, cycle);
    return;
  }
  if (op == kMreqRdShared) {
    downgradeCores(line);
  } else if (op == kMreqRdOwn) {
    invalidateCores(line, -1);
  } else {
    errors_.report(cycle, "socket %d: m_req with unknown op %d", config_.id, op);
    return;
  }
  LineData data = makeLine(line, memory(line));
  orderAccept(line, kTxnMemory | tag, cycle);
  auto answer = [this, tag, data]() {
    sRsp_.push_back({kSrspMemRdDone, tag});
    sendLine(kSdatMem, tag, data);
  };
  if (memoryHolds_.count(line)) {
    heldMemory_[line].push_back(answer);
    return;
  }
  at(cycle + config_.memLatency, answer);
}

void Socket::tryCompleteMemWrite(int tag, uint64_t cycle) {
  MemWrite& write = memWrites_[tag];
  if (!write.reqSeen || write.beats != 3) return;
  uint64_t stamp = 0;
  bool good = decodeLine(write.line, write.data, &stamp);
  ref_.memoryWritten(cycle, config_.id, write.line, stamp, good);
  for (int c = 0; c < config_.cores; ++c) {
    if (coreState(c, write.line) != Mesi::I) {
      errors_.report(cycle, "socket %d: memory write of line 0x%09llx while core %d holds it",
                     config_.id, (unsigned long long)write.line, c);
    }
  }
  if (good) memory(write.line) = stamp;
  orderAccept(write.line, kTxnMemory | tag, cycle);
  memWrites_.erase(tag);
  at(cycle + config_.writeLatency, [this, tag]() { sRsp_.push_back({kSrspMemWrDone, tag}); });
}

void Socket::onSnoop(int op, uint64_t line, int tag, uint64_t cycle) {
  ref_.snoopSeen(cycle, config_.id, op, line);
  Agent& agent = agents_[line];
  int rsp = kSrspSnpI;
  bool withData = false;
  uint64_t stamp = 0;
  bool gone = wbLeavesCache_ && writeBackTaken(line);
  if (gone) stats_.snoopsAfterWriteBack++;
  if (agent.wbTag >= 0 && !agent.wbSurrendered && !gone) {
    // Write-back not yet taken by the bridge: the data goes with the answer
    rsp = kSrspSnpIData;
    withData = true;
    stamp = agent.wbStamp;
    agent.wbSurrendered = true;
  } else if (agent.state == Mesi::M) {
    withData = true;
    if (op == kMsnpShared) {
      downgradeCores(line);
      agent.state = Mesi::S;
      rsp = kSrspSnpSData;
    } else {
      invalidateCores(line, -1);
      agent.state = Mesi::I;
      rsp = kSrspSnpIData;
    }
    stamp = agent.stamp;
  } else if (agent.state == Mesi::S) {
    if (op == kMsnpShared) {
      rsp = kSrspSnpS;
    } else {
      invalidateCores(line, -1);
      agent.state = Mesi::I;
    }
  }
  if (agent.state == Mesi::I) resident_.erase(line);
  touched_.insert(line);
  ref_.snoopAnswered(cycle, config_.id, line, rsp);
  answerSnoop(rsp, tag, withData, makeLine(line, stamp), cycle);
  stats_.snoops++;
}

void Socket::answerSnoop(int rsp, int tag, bool withData, const LineData& data, uint64_t cycle) {
  if (parkCount_ > 0) {
    if (parked_.empty()) parkDeadline_ = cycle + static_cast<uint64_t>(config_.memLatency);
    parked_.push_back({rsp, tag, withData, data});
    if (static_cast<int>(parked_.size()) >= parkCount_) releaseParked(cycle);
    return;
  }
  sRsp_.push_back({rsp, tag});
  if (withData) sendLine(kSdatSnp, tag, data);
}

void Socket::parkSnoopAnswers(int count, uint64_t writeBackLine, int requestDelay) {
  parkCount_ = count;
  parkWriteBack_ = writeBackLine;
  parkRequestDelay_ = requestDelay;
  parked_.clear();
}

// First one answer with data, then those without, then the rest
void Socket::releaseParked(uint64_t cycle) {
  std::vector<ParkedAnswer> order;
  auto first = std::find_if(parked_.begin(), parked_.end(), [](const ParkedAnswer& a) { return a.withData; });
  if (first != parked_.end()) order.push_back(*first);
  for (auto it = parked_.begin(); it != parked_.end(); ++it) {
    if (!it->withData) order.push_back(*it);
  }
  for (auto it = parked_.begin(); it != parked_.end(); ++it) {
    if (it->withData && it != first) order.push_back(*it);
  }

  ParkRelease release;
  release.cycle = cycle;
  release.answers = static_cast<int>(order.size());
  forceLane_ = 0;
  for (const ParkedAnswer& answer : order) {
    sRsp_.push_back({answer.rsp, answer.tag});
    if (answer.withData) {
      sendLine(kSdatSnp, answer.tag, answer.data);
      ++release.withData;
    }
  }

  // The WriteBack's beats queue behind the snoop lines at once, and its
  // s_req follows after the delay
  auto agent = agents_.find(parkWriteBack_);
  bool owned = agent != agents_.end() && agent->second.state == Mesi::M && agent->second.reqTag < 0 &&
               agent->second.wbTag < 0 && agent->second.waiting.empty() && !reqPool_.empty();
  if (owned) {
    writeBack(parkWriteBack_, cycle);
    ReqMsg request = sReq_.back();
    release.writeBackTag = request.tag;
    if (parkRequestDelay_ > 0) {
      sReq_.pop_back();
      at(cycle + static_cast<uint64_t>(parkRequestDelay_), [this, request]() { sReq_.push_back(request); });
    }
  }
  forceLane_ = -1;
  releases_.push_back(release);
  parked_.clear();
  parkCount_ = 0;
}

void Socket::checkTimeouts(uint64_t cycle, uint64_t bound) {
  for (auto& entry : requests_) {
    Outstanding& request = entry.second;
    if (request.timedOut || cycle - request.issued <= bound) continue;
    request.timedOut = true;
    errors_.report(cycle,
                   "timeout: socket %d s_req tag %d %s line 0x%09llx issued at %llu: %s",
                   config_.id, entry.first, sreqName(request.op), (unsigned long long)request.line,
                   (unsigned long long)request.issued,
                   !request.accepted ? "never accepted on s_req"
                   : request.rspSeen ? "data beats missing"
                                     : "no completion on m_rsp");
  }
  for (auto& entry : consults_) {
    Outstanding& consult = entry.second;
    if (consult.timedOut || cycle - consult.issued <= bound) continue;
    consult.timedOut = true;
    errors_.report(cycle, "timeout: socket %d consult tag %d %s line 0x%09llx issued at %llu: %s",
                   config_.id, entry.first, consult.op ? "ConsultOwn" : "ConsultShared",
                   (unsigned long long)consult.line, (unsigned long long)consult.issued,
                   !consult.accepted ? "never accepted on s_snp"
                   : consult.rspSeen ? "data beats missing"
                                     : "no result on m_rsp");
  }
  for (auto& entry : memWrites_) {
    MemWrite& write = entry.second;
    if (write.timedOut || cycle - write.since <= bound) continue;
    write.timedOut = true;
    errors_.report(cycle, "timeout: socket %d MEM_WR tag %d line 0x%09llx incomplete since %llu",
                   config_.id, entry.first, (unsigned long long)write.line,
                   (unsigned long long)write.since);
  }
}

std::string Socket::describeOutstanding() const {
  char text[160];
  snprintf(text, sizeof text, "socket %d: %zu requests, %zu consults, %zu memory writes outstanding",
           config_.id, requests_.size(), consults_.size(), memWrites_.size());
  return text;
}

std::string Socket::describePort() const {
  std::string text = "socket " + std::to_string(config_.id) + ":";
  char part[96];
  if (!sReq_.empty()) {
    snprintf(part, sizeof part, " s_req %s tag %d (%zu queued)", sreqName(sReq_.front().op), sReq_.front().tag,
             sReq_.size());
    text += part;
  }
  if (!sRsp_.empty()) {
    snprintf(part, sizeof part, " s_rsp %s tag %d (%zu queued)", kSrspNames[sRsp_.front().op & 7], sRsp_.front().tag,
             sRsp_.size());
    text += part;
  }
  for (int lane = 0; lane < 2; ++lane) {
    if (sDat_[lane].empty()) continue;
    const DatLine& line = sDat_[lane].front();
    snprintf(part, sizeof part, " s_dat%d %s tag %d beat %d (%zu lines queued)", lane, kSdatNames[line.kind & 3],
             line.tag, line.beat, sDat_[lane].size());
    text += part;
  }
  if (text.back() == ':') text += " nothing waiting";
  return text;
}

}  // namespace glc
