// One plane of bridge instances joined through PHY models
#include "plane.h"

#include <algorithm>
#include <cmath>
#include <cstring>

#ifndef GLC_NETLIST
#include "Vglc_top___024root.h"
#endif
#include "../coverage/write_coverage.h"

namespace glc {

Plane::Plane(const PlaneConfig& config, Errors& errors)
    : config_(config),
      dim_(config.sockets == 8 ? 3 : config.sockets == 4 ? 2 : 1),
      errors_(errors),
      ref_(config.sockets, config.socket.half, errors),
      checks_(errors),
      presence_(errors, ref_),
      trackerPorts_(ref_),
      forceRng_(config.seed, 77) {
  // Random initial state of every register, seeded
  context_.reset(new VerilatedContext);
  context_->randReset(2);
  context_->randSeed(static_cast<int>(config.seed & 0x7fffffff));
  context_->assertOn(true);
  // The models are single-threaded, so the context needs no thread pool of its own
  context_->threads(1);

  ref_.followLinks(!config_.standIn);
  if (config_.standIn) {
    standIn_.reset(new IdealBridge(config_.sockets, config_.socket.half, config_.seed, config_.phyLatency));
    pins_.resize(config_.sockets);
  }
  std::vector<Socket*> raw;
  for (int i = 0; i < config_.sockets; ++i) {
    std::string name = "socket" + std::to_string(i);
    if (!standIn_) tops_.emplace_back(new Vglc_top(context_.get(), name.c_str()));
    SocketConfig socketConfig = config_.socket;
    socketConfig.id = i;
    socketConfig.sockets = config_.sockets;
    socketConfig.seed = config_.seed;
    sockets_.emplace_back(new Socket(socketConfig, ref_, errors_, checks_));
    raw.push_back(sockets_.back().get());
  }
  checks_.attach(raw);
  if (!standIn_) {
    pool_.reset(new EvalPool(EvalPool::choose(config_.threads, config_.sockets)));
    // A failed assertion on a worker thread must not exit the process under
    // the other threads, so it is only noted there and ends the run from
    // this thread after the pass
    if (pool_->threads() > 1) context_->fatalOnError(false);
  }

  lanes_.assign(config_.sockets, std::vector<PhyLane>(kLinks));
  ends_.assign(config_.sockets, std::vector<PhyEnd>(kLinks));
  wires_.assign(config_.sockets, std::vector<WakeWire>(kLinks));
  for (int i = 0; i < config_.sockets; ++i) {
    for (int k = 0; k < kLinks; ++k) {
      lanes_[i][k].configure(config_.phyLatency, config_.ber, config_.seed, 1000 + i * 8 + k);
      wires_[i][k].configure(config_.phyLatency);
    }
  }
  apb_.resize(config_.sockets);
  enSeen_.assign(config_.sockets, {});
  enRing_.assign(config_.sockets, {});
  bankBefore_.assign(config_.sockets, 0);
  enWindow_.assign(config_.sockets, {});
  enTotal_.assign(config_.sockets, {});
  lastEnables_.assign(config_.sockets, 0);
  busyBefore_.assign(config_.sockets, 0);
  bankReported_.assign(config_.sockets, false);
  rawRing_.assign(config_.sockets, {});
  busyRing_.assign(config_.sockets, {});
  slackReported_.assign(config_.sockets, false);
  totalRing_.assign(config_.sockets, {});
  windowReads_.assign(config_.sockets, {});
  htBusyMost_.assign(config_.sockets, 0);
  txPayload_.assign(config_.sockets, {});
  bounced_.assign(config_.sockets, {});
  laneErrors_.assign(config_.sockets, std::vector<LaneErrors>(kLinks));
  buffers_.assign(config_.sockets, std::vector<LaneBuffer>(kLinks));
  shadow_.assign(config_.sockets, std::vector<std::vector<Flit>>(kLinks, std::vector<Flit>(config_.phyLatency)));
  cut_.assign(config_.sockets, std::vector<bool>(kLinks, false));
  txSeen_.assign(config_.sockets, std::vector<bool>(kLinks, false));
  awakeBefore_.assign(config_.sockets, std::vector<bool>(kLinks, false));
  awakeTwoBefore_.assign(config_.sockets, std::vector<bool>(kLinks, false));
  txDown_.assign(config_.sockets, std::vector<bool>(kLinks, false));
  irqLevel_.assign(config_.sockets, false);
  pokes_.resize(config_.sockets);
  first_.resize(config_.sockets);

  for (int i = 0; i < static_cast<int>(tops_.size()); ++i) {
    Vglc_top& t = *tops_[i];
    t.strap_socket_id = i;
    t.strap_dim = dim_;
    t.strap_half = config_.socket.half;
    t.test_mode = config_.testMode;
    t.clk = 0;
    t.rst_n = 0;
    t.phy_awake = 0x7;
  }
  if (!standIn_ && !kSeesInside) {
    std::printf("netlist build: clock enable, tracker bank, presence vector and bound assertion checks are off\n");
  }
  if (!standIn_ && kSeesInside) {
    std::string error;
    if (!presence_.attach(*context_, config_.sockets, &error)) errors_.report(0, "presence check: %s", error.c_str());
    probes_.assign(config_.sockets, EnableProbe());
    for (int i = 0; i < config_.sockets; ++i) {
      if (!probes_[i].attach(*context_, "socket" + std::to_string(i), &error)) {
        errors_.report(0, "clock enables: %s", error.c_str());
        break;
      }
    }
    if (!coverage_.attach(*context_, config_.sockets, &error)) {
      errors_.report(0, "functional coverage: %s", error.c_str());
    }
    if (!trackerPorts_.attach(*context_, config_.sockets, &error)) {
      errors_.report(0, "requester tracker ports: %s", error.c_str());
    }
  }
}

Plane::~Plane() {
  if (context_) writeCoverage(context_.get());
  if (!standIn_) coverage_.write();
  for (auto& t : tops_) t->final();
}

// The budget of the specification's "Failed link" section. A message
// crosses the longest path at PHY latency plus the 4-cycle hop, with 6
// cycles at each end and one for the second flit of a line. A transaction
// holds its line for a snoop round trip, the socket's answer, a memory access,
// the grant and its CompAck. Up to N + 2 transactions can be ahead on one line.
TransactionBound transactionBound(const PlaneConfig& config) {
  TransactionBound bound;
  int dimension = config.sockets == 8 ? 3 : config.sockets == 4 ? 2 : 1;
  uint64_t sockets = static_cast<uint64_t>(config.sockets);
  uint64_t memory = static_cast<uint64_t>(std::max(config.socket.memLatency, config.socket.writeLatency));
  uint64_t hop = static_cast<uint64_t>(config.phyLatency) + kHopCycles;
  bound.hops = dimension + (config.failLink >= 0 ? 2 : 0);
  bound.message = 2 * kEndCycles + bound.hops * hop + 1;
  bound.hold = 4 * bound.message + 2 * memory;
  bound.line = (sockets + 3) * bound.hold;
  bound.retry = 3 * bound.message;

  // Outstanding transactions are capped by the sockets' tags. A home frees
  // each entry open to them at least once a line hold, and CreditGrant goes
  // round the owed sources, so a retried request waits one line hold for
  // every round of entries that the plane's transactions can fill.
  uint64_t tags = static_cast<uint64_t>(config.socket.reqTags + config.socket.consultTags);
  uint64_t entries = static_cast<uint64_t>(config.homeShared + config.sockets * config.homeReserve);
  bound.entry = (sockets * tags + entries - 1) / entries * bound.hold;

  // Each outstanding transaction puts at most a line, its request, a resend,
  // Retry or CreditGrant, CompAck and one snoop or answer for every socket on
  // one link direction
  bound.load = sockets * tags * (sockets + 5);
  uint64_t quiet = bound.line + bound.retry + bound.entry + bound.load;

  // Every link on the path may replay as often as a busy link direction
  // takes a bad flit in that time, and each replay can wait out the replay
  // timer and resend the whole replay buffer
  if (config.ber > 0) {
    double perLink = config.ber * kFlitBits * static_cast<double>(quiet);
    bound.replays = static_cast<uint64_t>(bound.hops) * (static_cast<uint64_t>(std::ceil(perLink)) + 1);
    bound.replay = bound.replays * (kReplayTimeout + 2 * hop + kReplayFlits);
  }
  bound.total = quiet + bound.replay;
  return bound;
}

bool Plane::linkUsed(int socket, int link) const {
  if (link >= dim_) return false;
  int partner = socket ^ (1 << link);
  bool cut = (socket == config_.failSocket || partner == config_.failSocket) &&
             link == config_.failLink;
  return !cut;
}

// Whole-plane reset: every instance in the same cycles, and the sockets,
// PHYs and checkers with them. Memory keeps its contents.
void Plane::reset(int cycles) {
  resetLeft_ = cycles;
  resetEdges_ = 0;
  powerUp_ = cycle_ == 0;
  resetReported_.assign(config_.sockets, false);
  ++resets_;
  coverage_.reset();
  trackerPorts_.reset();
  for (auto& ring : rawRing_) ring.fill(0);
  for (auto& socket : sockets_) socket->planeReset(cycle_);
  ref_.planeReset([this](uint64_t line) { return sockets_[homeOf(line)]->memoryStamp(line); });
  for (int i = 0; i < config_.sockets; ++i) {
    for (int k = 0; k < kLinks; ++k) {
      lanes_[i][k].clear();
      lanes_[i][k].monitor.reset();
      ends_[i][k].reset();
      wires_[i][k].clear();
      laneErrors_[i][k] = LaneErrors();
      buffers_[i][k] = LaneBuffer();
      txSeen_[i][k] = false;
      txDown_[i][k] = false;
      awakeBefore_[i][k] = false;
      awakeTwoBefore_[i][k] = false;
    }
    apb_[i] = ApbPort();
    irqLevel_[i] = false;
    pokes_[i] = ResetPoke();
    first_[i] = FirstCycle();
  }
  presence_.reset();
  pushHalves_.clear();
  for (auto& flits : bounced_) flits.clear();
  // Reset clears the event counters, and the harness's counts with them
  for (auto& links : txPayload_) links.fill(0);
  pushesIssued_ = dataSent_ = passedBack_ = 0;
  irqPending_.clear();
  downPending_.clear();
  firstAfterReset_ = false;
  if (standIn_) standIn_->reset();
}

void Plane::cutLink(int socket, int link) {
  int partner = socket ^ (1 << link);
  cut_[socket][link] = cut_[partner][link] = true;
  lanes_[socket][link].clear();
  lanes_[partner][link].clear();
}

bool Plane::linkCut(int socket, int link) const { return cut_[socket][link]; }

bool Plane::pokesPending() const {
  for (const ResetPoke& poke : pokes_) {
    if (poke.rsp || poke.dat[0] || poke.dat[1]) return true;
  }
  return false;
}

// Idle-slot answers beside the socket model, only while its own channel is empty
void Plane::drivePokes(int i) {
  Vglc_top& t = *tops_[i];
  ResetPoke& poke = pokes_[i];
  if (poke.rsp && !t.s_rsp_valid) {
    t.s_rsp_valid = 1;
    t.s_rsp_op = poke.rspOp;
    t.s_rsp_tag = poke.rspTag;
  }
  if (poke.dat[0] && !t.s_dat0_valid) {
    t.s_dat0_valid = 1;
    t.s_dat0_kind = poke.datKind[0];
    t.s_dat0_tag = poke.datTag[0];
    t.s_dat0_beat = poke.datBeat[0];
    for (int w = 0; w < 8; ++w) t.s_dat0_data[w] = 0x5a5a0000u + w;
  }
  if (poke.dat[1] && !t.s_dat1_valid) {
    t.s_dat1_valid = 1;
    t.s_dat1_kind = poke.datKind[1];
    t.s_dat1_tag = poke.datTag[1];
    t.s_dat1_beat = poke.datBeat[1];
    for (int w = 0; w < 8; ++w) t.s_dat1_data[w] = 0xa5a50000u + w;
  }
}

void Plane::samplePokes(int i) {
  Vglc_top& t = *tops_[i];
  ResetPoke& poke = pokes_[i];
  bool ours[2] = {poke.dat[0] && t.s_dat0_kind == poke.datKind[0] && t.s_dat0_tag == poke.datTag[0],
                  poke.dat[1] && t.s_dat1_kind == poke.datKind[1] && t.s_dat1_tag == poke.datTag[1]};
  if (poke.rsp && t.s_rsp_valid && t.s_rsp_ready && t.s_rsp_op == poke.rspOp && t.s_rsp_tag == poke.rspTag) {
    poke.rsp = false;
    poke.acceptedAt = cycle_;
  }
  bool ready[2] = {static_cast<bool>(t.s_dat0_ready), static_cast<bool>(t.s_dat1_ready)};
  for (int lane = 0; lane < 2; ++lane) {
    if (!ours[lane] || !ready[lane]) continue;
    if (++poke.datBeat[lane] == 2) {
      poke.dat[lane] = false;
      poke.acceptedAt = cycle_;
    }
  }
}

// The same cycle against the stand-in bridge: its outputs, the sockets'
// inputs, the transfers seen by both, then the model work
void Plane::tickStandIn() {
  bool inReset = resetLeft_ > 0;
  for (int i = 0; i < config_.sockets; ++i) {
    standIn_->drive(i, pins_[i], cycle_);
    sockets_[i]->drive(pins_[i], cycle_, inReset);
    if (inReset) {
      pins_[i].s_req_ready = pins_[i].s_snp_ready = pins_[i].s_rsp_ready = 0;
      pins_[i].s_dat0_ready = pins_[i].s_dat1_ready = 0;
    }
  }
  for (int i = 0; i < config_.sockets; ++i) {
    sockets_[i]->sample(pins_[i], cycle_, inReset);
    if (!inReset) standIn_->sample(i, pins_[i], cycle_);
  }
  if (inReset) --resetLeft_;
  standIn_->advance(cycle_);
  for (auto& socket : sockets_) socket->advance(cycle_);
  checks_.endOfCycle(cycle_);
  if ((cycle_ & 255) == 0) {
    for (auto& socket : sockets_) socket->checkTimeouts(cycle_, config_.txnBound);
  }
  ++cycle_;
}

// Every instance at one clock level, on the pool's threads
void Plane::evalAll(bool clock) {
  clockLevel_ = clock;
  pool_->run(static_cast<int>(tops_.size()), [](void* context, int item) {
    Plane& plane = *static_cast<Plane*>(context);
    Vglc_top& top = *plane.tops_[item];
    top.clk = plane.clockLevel_;
    top.eval();
  }, this);
  if (pool_->threads() > 1 && context_->gotError()) {
    std::printf("Aborting...\n");
    std::fflush(stdout);
    std::exit(1);
  }
}

void Plane::tick() {
  if (standIn_) return tickStandIn();
  bool inReset = resetLeft_ > 0;
  bool first = !inReset && firstAfterReset_;
  firstAfterReset_ = false;
  for (int i = 0; i < config_.sockets; ++i) {
    Vglc_top& t = *tops_[i];
    t.rst_n = !inReset;
    sockets_[i]->drive(t, cycle_, inReset);
    if (!inReset) drivePokes(i);
    if (inReset && config_.offerInReset) offerInReset(i);
    if (first && pokes_[i].mReady) {
      t.m_req_ready = t.m_snp_ready = t.m_rsp_ready = t.m_dat0_ready = t.m_dat1_ready = 1;
    }
    drivePhy(i);
    ApbPort& port = apb_[i];
    t.s_apb_psel = port.active;
    t.s_apb_penable = port.active && port.access;
    t.s_apb_pwrite = port.write;
    t.s_apb_paddr = port.addr;
    t.s_apb_pwdata = port.data;
    t.s_apb_pstrb = port.strobe;
    t.s_apb_pprot = 0;
    if (first) {
      FirstCycle& f = first_[i];
      f.seen = true;
      f.sReq = t.s_req_valid;
      f.sSnp = t.s_snp_valid;
      f.sRsp = t.s_rsp_valid;
      f.sDat0 = t.s_dat0_valid;
      f.sDat1 = t.s_dat1_valid;
      f.apb = t.s_apb_psel;
      f.mReadyHigh = t.m_req_ready && t.m_snp_ready && t.m_rsp_ready && t.m_dat0_ready && t.m_dat1_ready;
    }
  }
  evalAll(false);
  if (!inReset) {
    for (auto& hook : sampleHooks_) hook();
    for (int i = 0; i < config_.sockets; ++i) coverage_.sample(i, *tops_[i], cycle_);
    trackerPorts_.sample(cycle_);
  }
  for (int i = 0; i < config_.sockets; ++i) {
    Vglc_top& t = *tops_[i];
    // Before the first edge of the power-up reset the registers hold the
    // simulator's random initial values, and the outputs must be low all the
    // same. Findings of that cycle are reported at the end of the run, so
    // that they do not hide the run's own.
    if (inReset) checkResetOutputs(i);
    // Enabled cycles, counted like the UNITn_EN counters from the first
    // cycle after reset
    uint64_t raw = 0;
    uint64_t enables = unitEnables(i, &raw);
    lastEnables_[i] = enables;

    // A tracker bank that held a busy entry in the cycle before must be clocked
    uint64_t unclocked = busyBefore_[i] & ~raw;
    if (unclocked && !inReset && !bankReported_[i]) {
      bankReported_[i] = true;
      for (int u = 0; u < kUnitCounters; ++u) {
        if ((unclocked >> u) & 1) {
          errors_.report(cycle_, "socket %d: %s enable (%s bit %d) low with a busy entry in the bank in the cycle "
                         "before", i, kEnableRows[u].unit, kEnableRows[u].signal, kEnableRows[u].bit);
        }
      }
    }
    // An entry that is busy in a reset cycle is cleared by its edge
    busyBefore_[i] = probes_.empty() || inReset ? 0 : probes_[i].busyBanks();

    // The bank enables of cycle t-kBankSlack against the busy entries from
    // the cycle before it to this one
    rawRing_[i][cycle_ & 15] = inReset ? 0 : raw;
    busyRing_[i][cycle_ & 15] = busyBefore_[i];
    if (bankSlack_ && !inReset && cycle_ > static_cast<uint64_t>(kBankSlack + 1) && !slackReported_[i]) {
      uint64_t judged = cycle_ - kBankSlack;
      uint64_t busy = 0;
      for (uint64_t c = judged - 1; c <= cycle_; ++c) busy |= busyRing_[i][c & 15];
      uint64_t banks = 0;
      for (int u = 0; u < kUnitCounters; ++u) {
        if (kEnableRows[u].busy[0]) banks |= uint64_t(1) << u;
      }
      uint64_t idleOpen = rawRing_[i][judged & 15] & banks & ~busy;
      if (idleOpen) {
        slackReported_[i] = true;
        for (int u = 0; u < kUnitCounters; ++u) {
          if ((idleOpen >> u) & 1) {
            errors_.report(judged, "socket %d: %s enable high with no busy entry in the bank from the cycle before "
                           "to %d cycles after", i, kEnableRows[u].unit, kBankSlack);
          }
        }
      }
    }
    bool inWindow = cycle_ >= windowStart_ && cycle_ < windowEnd_;
    // The power manager registers the tracker bank bits before their
    // counters, so those counters see each cycle one cycle late
    uint64_t counted = (enables & ~kBankRows) | bankBefore_[i];
    bankBefore_[i] = inReset ? 0 : enables & kBankRows;
    for (int u = 0; u < kUnitCounters; ++u) {
      bool on = (enables >> u) & 1;
      if (inReset) enSeen_[i][u] = 0;
      else enSeen_[i][u] += (counted >> u) & 1;
      if (!inReset) enTotal_[i][u] += (counted >> u) & 1;
      if (inWindow) enWindow_[i][u] += on;
    }
    // CTRL.CNT_CLEAR restarts the counters from the cycle after its setup cycle
    const ApbPort& request = apb_[i];
    if (!inReset && request.active && !request.access && request.write && request.addr == kRegCtrl &&
        (request.data & kCtrlCntClear) && (request.strobe & 0x2)) {
      enSeen_[i].fill(0);
      ++clears_;
    }
    enRing_[i][cycle_ & 3] = enSeen_[i];
    totalRing_[i][cycle_ & 3] = enTotal_[i];
    if (inReset) htBusyMost_[i] = 0;
    else if (!standIn_) htBusyMost_[i] = std::max(htBusyMost_[i], htBusy(i));
    if (first) {
      first_[i].mValid = t.m_req_valid || t.m_snp_valid || t.m_rsp_valid || t.m_dat0_valid || t.m_dat1_valid;
    }
    sockets_[i]->sample(t, cycle_, inReset);
    if (!inReset) samplePokes(i);
    samplePhy(i, inReset);
    bool irq = !inReset && t.irq;
    if (irq && !irqLevel_[i]) irqPending_.push_back(i);
    irqLevel_[i] = irq;
    ApbPort& port = apb_[i];
    if (port.active && port.access && !inReset && t.s_apb_pready) {
      port.result.done = true;
      port.result.error = t.s_apb_pslverr;
      port.result.data = t.s_apb_prdata;
      port.active = false;
    } else if (port.active) {
      port.access = true;
    }
  }
  evalAll(true);
  if (inReset) {
    --resetLeft_;
    ++resetEdges_;
    firstAfterReset_ = resetLeft_ == 0;
  }

  for (auto& socket : sockets_) socket->advance(cycle_);
  checks_.endOfCycle(cycle_);
  if (!inReset) presence_.endOfCycle(cycle_, sockets_);
  if ((cycle_ & 255) == 0) {
    for (auto& socket : sockets_) socket->checkTimeouts(cycle_, config_.txnBound);
  }
  ++cycle_;
}

// Link traffic that the reference model follows: PushData taken by its
// consumer once both flits are in
void Plane::noteReceived(int i, int k, const Flit& flit) {
  if (flit.dest() != i || flit.msgClass() != kClassDat || flit.op() != kOpPushData) return;
  std::array<int, 4> key{i, k, flit.src(), flit.tag()};
  if (flit.pos() == 0) {
    pushHalves_[key] = flit;
    return;
  }
  auto first = pushHalves_.find(key);
  if (first == pushHalves_.end()) {
    errors_.report(cycle_, "socket %d link %d: second PushData flit without the first", i, k);
    return;
  }
  LineData data;
  for (int w = 0; w < 4; ++w) {
    data[w] = first->second.payloadWord(w);
    data[4 + w] = flit.payloadWord(w);
  }
  uint64_t stamp = 0;
  bool good = decodeLine(flit.addr(), data, &stamp);
  ref_.pushArrived(cycle_, i, flit.addr(), stamp, good);
  pushHalves_.erase(first);
}

// Header without the fields that change from hop to hop
uint64_t Plane::routeFree(const Flit& flit) {
  return flit.bits(kHdrLsb, 64) & ~(uint64_t{0xf} << 8);
}

// A detour can take a packet back through its source. With link 3:2 failed,
// 2 sends a message for 7 toward 3, and 3 turns it back to 2 on dimension 0.
// On its second pass it leaves 2 as a new flit with 2 as its source, so we
// remember every own flit that 2 takes from a link and skip it once when it
// leaves again.
bool Plane::passedBack(int i, const Flit& flit) {
  auto it = bounced_[i].find(routeFree(flit));
  if (it == bounced_[i].end()) return false;
  if (--it->second == 0) bounced_[i].erase(it);
  ++passedBack_;
  return true;
}

// A new payload flit that socket i's own bridge started
void Plane::noteSent(int i, const Flit& flit) {
  int cls = flit.msgClass(), op = flit.op();
  uint64_t addr = flit.addr();
  if (cls == kClassReq) {
    ref_.requestSentOnLink(cycle_, i, op, addr);
  } else if (cls == kClassRsp) {
    if (op == kOpRetry) ++retries_;
    if (op == kOpCreditGrant) ++creditGrants_;
    if (op == kOpPushAck) ref_.pushAcked(cycle_, i, addr, flit.flags() & kFlagKept, flit.flags() & kFlagLate);
    if (op == kOpSnpRsp) ref_.snoopAnsweredOnLink(cycle_, i, addr, flit.flags());
  } else if (cls == kClassDat) {
    if (op == kOpSnpRspData) ref_.snoopAnsweredOnLink(cycle_, i, addr, flit.flags());
    if (op == kOpDataS) ++dataSent_;
    if (op == kOpPushData) {
      ++pushesIssued_;
      checks_.pushSeen(addr, flit.dest(), cycle_);
    }
  }
}

// While rst_n is low no port may accept, and nothing may be offered, from
// the cycle in which rst_n falls. Reported once per socket and reset, with
// the outputs that are high and the transfers that the edge then makes.
void Plane::checkResetOutputs(int i) {
  if (resetReported_[i]) return;
  const Vglc_top& t = *tops_[i];
  struct Output {
    const char* name;
    bool high;
    bool offered;  // the other side's valid or ready, so that the edge transfers
  };
  const Output readies[] = {
      {"s_req_ready", static_cast<bool>(t.s_req_ready), static_cast<bool>(t.s_req_valid)},
      {"s_snp_ready", static_cast<bool>(t.s_snp_ready), static_cast<bool>(t.s_snp_valid)},
      {"s_rsp_ready", static_cast<bool>(t.s_rsp_ready), static_cast<bool>(t.s_rsp_valid)},
      {"s_dat0_ready", static_cast<bool>(t.s_dat0_ready), static_cast<bool>(t.s_dat0_valid)},
      {"s_dat1_ready", static_cast<bool>(t.s_dat1_ready), static_cast<bool>(t.s_dat1_valid)},
      {"s_apb_pready", static_cast<bool>(t.s_apb_pready), t.s_apb_psel && t.s_apb_penable},
  };
  const Output others[] = {
      {"m_req_valid", static_cast<bool>(t.m_req_valid), static_cast<bool>(t.m_req_ready)},
      {"m_snp_valid", static_cast<bool>(t.m_snp_valid), static_cast<bool>(t.m_snp_ready)},
      {"m_rsp_valid", static_cast<bool>(t.m_rsp_valid), static_cast<bool>(t.m_rsp_ready)},
      {"m_dat0_valid", static_cast<bool>(t.m_dat0_valid), static_cast<bool>(t.m_dat0_ready)},
      {"m_dat1_valid", static_cast<bool>(t.m_dat1_valid), static_cast<bool>(t.m_dat1_ready)},
      {"phy_tx_valid", t.phy_tx_valid != 0, false},
      {"irq", static_cast<bool>(t.irq), false},
      {"phy_sleep", t.phy_sleep != 0, false},
      {"phy_wake_out", t.phy_wake_out != 0, false},
  };
  std::string high[2], transfers;
  for (const Output& o : readies) {
    if (!o.high) continue;
    high[0] += std::string(" ") + o.name;
    if (o.offered) transfers += " " + std::string(o.name).substr(0, std::string(o.name).rfind('_'));
  }
  for (const Output& o : others) {
    if (!o.high) continue;
    high[1] += std::string(" ") + o.name;
    if (o.offered) transfers += " " + std::string(o.name).substr(0, std::string(o.name).rfind('_'));
  }
  int cycleInReset = resetEdges_ + 1;
  auto note = [&](const std::string& text) {
    char prefix[96];
    snprintf(prefix, sizeof prefix, "socket %d, reset cycle %d: ", i, cycleInReset);
    if (powerUp_ && resetEdges_ == 0) {
      deferred_.push_back("cycle " + std::to_string(cycle_) + ", power-up " + prefix + text);
    } else {
      errors_.report(cycle_, "%s%s", prefix, text.c_str());
    }
  };
  if (!high[0].empty()) note("a ready output is high during reset:" + high[0]);
  if (!high[1].empty()) note("a valid, irq, sleep or wake output is high during reset:" + high[1]);
  if (!transfers.empty()) note("the edge in reset transfers on" + transfers);
  resetReported_[i] = !high[0].empty() || !high[1].empty();
}

// Every s_* channel offered and every m_* channel taken
void Plane::offerInReset(int i) {
  Vglc_top& t = *tops_[i];
  int half = config_.socket.half;
  t.s_req_valid = 1;
  t.s_req_op = kSreqRdShared;
  t.s_req_addr = lineAddress((i + 1) % config_.sockets, 0x7e01, half);
  t.s_req_tag = 0;
  t.s_snp_valid = 1;
  t.s_snp_op = kConsultShared;
  t.s_snp_addr = lineAddress(i, 0x7e02, half);
  t.s_snp_tag = 0;
  t.s_rsp_valid = 1;
  t.s_rsp_op = kSrspSnpI;
  t.s_rsp_tag = 0;
  t.s_dat0_valid = t.s_dat1_valid = 1;
  t.s_dat0_kind = t.s_dat1_kind = kSdatSnp;
  t.s_dat0_tag = t.s_dat1_tag = 0;
  t.s_dat0_beat = t.s_dat1_beat = 0;
  for (int w = 0; w < 8; ++w) t.s_dat0_data[w] = t.s_dat1_data[w] = 0x7e7e0000u + w;
  t.m_req_ready = t.m_snp_ready = t.m_rsp_ready = t.m_dat0_ready = t.m_dat1_ready = 1;
}

void Plane::drivePhy(int i) {
  Vglc_top& t = *tops_[i];
  unsigned valid = 0, awake = 0, wake = 0;
  for (int k = 0; k < kLinks; ++k) {
    Flit flit;
    bool present = false;
    if (linkUsed(i, k)) {
      int partner = i ^ (1 << k);
      PhyLane& lane = lanes_[partner][k];
      present = !cut_[i][k] && lane.pop(cycle_, &flit);
      if (!ends_[i][k].receive(&present, flit, lane.counts)) {
        errors_.report(cycle_, "link %d->%d: payload flit reached a sleeping PHY", partner, i);
      }
      if (present) {
        LaneErrors& errors = laneErrors_[partner][k];
        const Flit& sent = shadow_[partner][k][cycle_ % shadow_[partner][k].size()];
        if (flit.computeCrc() != flit.crcField()) {
          errors.corrupted++;
          errors.corruptedUp += errors.goodPayloadSeen;
          if (sent.kind() == kKindPayload) {
            errors.payloadHit++;
            if (sent.msgClass() == kClassDat && sent.pos() == 1) errors.dataSecondHit++;
          }
        } else {
          if (flit.kind() == kKindPayload) errors.goodPayloadSeen = true;
          watchCredits(i, k, flit);
        }
        char name[48];
        snprintf(name, sizeof name, "link %d->%d (dimension %d)", partner, i, k);
        bool taken = lane.monitor.received(flit, cycle_, errors_, name);
        if (taken) noteReceived(i, k, flit);
        if (taken && flit.src() == i && flit.dest() != i) bounced_[i][routeFree(flit)]++;
        for (auto& hook : hooks_) hook(i, k, false, flit);
        coverage_.received(i, k, flit, sent, taken, flit.computeCrc() == flit.crcField());
      }
      if (wires_[partner][k].output(cycle_)) wake |= 1u << k;
    }
    if (present) valid |= 1u << k;
    if (ends_[i][k].awake()) awake |= 1u << k;
    for (int w = 0; w < kFlitWords; ++w) t.phy_rx_flit[k * kFlitWords + w] = present ? flit.w[w] : 0;
  }
  t.phy_rx_valid = valid;
  t.phy_awake = awake;
  t.phy_wake_in = wake;
}

void Plane::samplePhy(int i, bool inReset) {
  Vglc_top& t = *tops_[i];
  for (int k = 0; k < kLinks; ++k) {
    if (!linkUsed(i, k)) {
      lanes_[i][k].push(cycle_, false, Flit());
      continue;
    }
    PhyLane& lane = lanes_[i][k];
    bool valid = !inReset && ((t.phy_tx_valid >> k) & 1);

    // A link must send in every cycle two after one in which its PHY was
    // awake, because it registers phy_awake, so one that stops then has gone
    // down
    bool awakeBefore = awakeBefore_[i][k] && awakeTwoBefore_[i][k];
    awakeTwoBefore_[i][k] = awakeBefore_[i][k];
    awakeBefore_[i][k] = !inReset && ((t.phy_awake >> k) & 1);
    if (!inReset) {
      bool sleeping = (t.phy_sleep >> k) & 1;
      if (valid) {
        txSeen_[i][k] = true;
      } else if (txSeen_[i][k] && !txDown_[i][k] && awakeBefore && ends_[i][k].awake() && !sleeping) {
        txDown_[i][k] = true;
        downPending_.push_back({i, k});
        std::printf("cycle %llu: socket %d stopped sending on link %d (to socket %d), phy_sleep %d phy_awake %d "
                    "phy_wake_out %d phy_wake_in %d\n",
                    (unsigned long long)cycle_, i, k, i ^ (1 << k), sleeping, (t.phy_awake >> k) & 1,
                    (t.phy_wake_out >> k) & 1, (t.phy_wake_in >> k) & 1);
      }
    }
    if (cut_[i][k]) {
      bool payload = valid && (t.phy_tx_flit[k * kFlitWords + kCtrlLsb / 32] & 3) == kKindPayload;
      laneErrors_[i][k].payloadAfterCut += payload;
      lane.push(cycle_, false, Flit());
      continue;
    }
    Flit flit;
    for (int w = 0; w < kFlitWords; ++w) flit.w[w] = t.phy_tx_flit[k * kFlitWords + w];
    if (valid && !ends_[i][k].awake()) {
      if (flit.kind() == kKindPayload) {
        errors_.report(cycle_, "socket %d link %d: payload flit sent while the PHY is asleep", i, k);
      }
      valid = false;
    }
    if (valid) {
      if (flit.computeCrc() != flit.crcField()) {
        errors_.report(cycle_, "socket %d link %d: transmitted flit has CRC %08x, zlib gives %08x",
                       i, k, flit.crcField(), flit.computeCrc());
      }
      bool payload = flit.kind() == kKindPayload;
      if (measuring_) {
        lane.counts.payload += payload;
        lane.counts.idle += !payload;
      }
      if (payload) {
        lastLinkActivity_ = cycle_;
        txPayload_[i][k]++;
      }
      char name[48];
      snprintf(name, sizeof name, "link %d->%d (dimension %d)", i, i ^ (1 << k), k);
      bool fresh = payload && lane.monitor.sent(flit, cycle_, errors_, name);
      if (fresh && flit.src() == i && !passedBack(i, flit) && flit.pos() == 0) noteSent(i, flit);
      laneErrors_[i][k].payload += payload;
      if (fresh) {
        LaneBuffer& buffer = buffers_[i][k];
        buffer.occupancy[flit.bits(kHdrLsb + 6, 3)]++;
        int total = 0, shared = 0;
        for (int v = 0; v < 8; ++v) {
          total += buffer.occupancy[v];
          shared += std::max(0, buffer.occupancy[v] - kVcReserve);
        }
        buffer.peakTotal = std::max(buffer.peakTotal, total);
        buffer.peakShared = std::max(buffer.peakShared, shared);
      }
      for (auto& hook : hooks_) hook(i, k, true, flit);
      coverage_.transmitted(i, k, flit, fresh);
    }
    if (measuring_) lane.counts.cycles++;

    // The customer's corner case: a bit error on the second flit of a data
    // packet, forced on top of the random ones. The shadow keeps the flit as
    // sent, so that errors can be told apart at the receiver.
    Flit wire = flit;
    if (valid && config_.forceDataSecond > 0 && flit.kind() == kKindPayload && flit.msgClass() == kClassDat &&
        flit.pos() == 1 && forceRng_.chance(config_.forceDataSecond)) {
      wire.flip(static_cast<int>(forceRng_.below(kFlitBits)));
      laneErrors_[i][k].forced++;
    }
    shadow_[i][k][cycle_ % shadow_[i][k].size()] = valid ? flit : Flit();
    if (buffers_[i][k].peakShared > 0) {
      int shared = 0;
      for (int v = 0; v < 8; ++v) shared += std::max(0, buffers_[i][k].occupancy[v] - kVcReserve);
      buffers_[i][k].cyclesShared += shared >= kSharedFull;
    }
    lane.push(cycle_, valid, wire);
    ends_[i][k].step((t.phy_sleep >> k) & 1);
    if (!ends_[i][k].awake()) lane.counts.asleepCycles++;
    wires_[i][k].input(cycle_, (t.phy_wake_out >> k) & 1);
  }
}

bool Plane::quiet() const {
  for (const auto& socket : sockets_) {
    if (!socket->quiet()) return false;
  }
  return true;
}

uint64_t Plane::lastActivity() const {
  uint64_t last = lastLinkActivity_;
  for (const auto& socket : sockets_) last = std::max(last, socket->stats().lastActivity);
  return last;
}

ApbResult Plane::apb(int instance, bool write, uint32_t addr, uint32_t data, uint32_t strobe) {
  if (standIn_) {
    tick();
    return ApbResult{true, false, 0};
  }
  ApbPort& port = apb_[instance];
  port = ApbPort();
  port.active = true;
  port.write = write;
  port.addr = addr;
  port.data = data;
  port.strobe = write ? strobe : 0;
  for (int wait = 0; wait < 32 && !port.result.done; ++wait) tick();
  if (!port.result.done) {
    errors_.report(cycle_, "socket %d: APB %s of 0x%03x got no PREADY in 32 cycles", instance,
                   write ? "write" : "read", addr);
    port.active = false;
  }
  return port.result;
}

// Route tables. Set 0 is ascending e-cube. Around a failed link in dimension
// L, the two routers at its ends go one hop on dimension (L+1) mod n into
// set 1, which crosses L first and then the rest in ascending order.
uint32_t Plane::routeWord(int owner, int set, int sockets, int failSocket, int failLink) {
  int dim = sockets == 8 ? 3 : sockets == 4 ? 2 : 1;
  uint32_t word = 0;
  for (int dest = 0; dest < 8; ++dest) {
    int diff = owner ^ dest;
    int port = 3, nextSet = set;
    if (diff) {
      int lowest = __builtin_ctz(diff);
      if (failLink < 0) {
        port = lowest;
        nextSet = 0;
      } else if (set == 0) {
        bool atFailure = lowest == failLink && (owner == failSocket || (owner ^ (1 << failLink)) == failSocket);
        port = atFailure ? (failLink + 1) % dim : lowest;
        nextSet = atFailure ? 1 : 0;
      } else {
        port = (diff >> failLink) & 1 ? failLink : lowest;
        nextSet = 1;
      }
    } else if (failLink < 0) {
      nextSet = 0;
    }
    word |= static_cast<uint32_t>((nextSet << 2) | port) << (3 * dest);
  }
  return word;
}

// Credits carried back by the partner free flits of this side's lane
void Plane::watchCredits(int i, int k, const Flit& flit) {
  LaneBuffer& buffer = buffers_[i][k];
  int vc = static_cast<int>(flit.bits(kCtrlLsb + 21, 3));
  uint32_t count = static_cast<uint32_t>(flit.bits(kCtrlLsb + 24, 8));
  int freed = static_cast<int>((count - buffer.freed[vc]) & 0xff);
  buffer.freed[vc] = count;
  buffer.occupancy[vc] -= freed;
  if (buffer.occupancy[vc] < 0) {
    errors_.report(cycle_, "link %d->%d: VC %d credits return %d flits more than were sent", i, i ^ (1 << k), vc,
                   -buffer.occupancy[vc]);
    buffer.occupancy[vc] = 0;
  }
}

// Firmware procedure for a failed link: quiesce every instance, mark the
// link failed at both ends, rewrite every route table, release. Returns
// false if the plane never reports quiesced.
bool Plane::declareFailedLink() {
  int s = config_.failSocket, l = config_.failLink;
  int partner = s ^ (1 << l);
  std::vector<uint32_t> ctrl(config_.sockets);
  for (int i = 0; i < config_.sockets; ++i) {
    ctrl[i] = apb(i, false, kRegCtrl, 0).data & 0x3;
    apb(i, true, kRegCtrl, ctrl[i] | 0x1);
  }
  for (int i = 0; i < config_.sockets; ++i) {
    bool quiesced = false;
    for (int poll = 0; poll < 200 && !quiesced; ++poll) {
      ApbResult r = apb(i, false, kRegStatus, 0);
      quiesced = r.done && (r.data & 1);
      if (!r.done) break;
      run(20);
    }
    if (!quiesced) {
      errors_.report(cycle_, "socket %d never reports quiesced after the quiesce request", i);
      return false;
    }
  }
  for (int i : {s, partner}) {
    uint32_t failed = apb(i, false, kRegLinkFailed, 0).data;
    apb(i, true, kRegLinkFailed, failed | (1u << l));
  }
  for (int i = 0; i < config_.sockets; ++i) {
    for (int set = 0; set < 2; ++set) {
      uint32_t own = routeWord(i, set, config_.sockets, s, l);
      ApbResult r = apb(i, true, kRegRouteOwn + 4 * set, own);
      if (r.error) errors_.report(cycle_, "socket %d: route table write refused while quiesced", i);
      for (int k = 0; k < kLinks; ++k) {
        uint32_t copy = routeWord(i ^ (1 << k), set, config_.sockets, s, l);
        apb(i, true, 0x088 + 8 * k + 4 * set, copy);
      }
    }
  }
  for (int i = 0; i < config_.sockets; ++i) apb(i, true, kRegCtrl, ctrl[i]);
  return true;
}

const char* unitName(int unit) {
  return unit >= 0 && unit < kEnableCount ? kEnableRows[unit].unit : "none";
}

int Plane::htBusy(int i) const {
#ifdef GLC_NETLIST
  (void)i;
  return 0;
#else
  const auto& valid = tops_[i]->rootp->glc_top__DOT__u_ht__DOT__e_valid;
  int busy = 0;
  for (int w = 0; w < kHtEntries / 32; ++w) busy += __builtin_popcount(valid[w]);
  return busy;
#endif
}

int Plane::checkLightHtBanks(const char* who) {
  int applied = 0;
  for (int i = 0; i < config_.sockets && !standIn_ && kSeesInside; ++i) {
    if (htBusyMost_[i] >= 15 || apb(i, false, kRegHtRetry, 0).data != 0) continue;
    ++applied;
    for (int u = kUnitBank0 + 1; u < kUnitBank0 + 4; ++u) {
      if (enSeen_[i][u]) {
        errors_.report(cycle_, "%s: socket %d %s clocked %llu cycles with at most %d HT entries busy", who, i,
                       unitName(u), (unsigned long long)enSeen_[i][u], htBusyMost_[i]);
      }
    }
  }
  return applied;
}

void Plane::checkHeavyBanks(const char* who) {
  constexpr int kBankEntries = kHtEntries / 4;
  for (int i = 0; i < config_.sockets && !standIn_ && kSeesInside; ++i) {
    std::printf("%s: socket %d, at most %d HT entries busy, banks clocked", who, i, htBusyMost_[i]);
    for (int u = kUnitBank0; u < kUnitBank0 + kTrackerBanks; ++u) {
      if (enSeen_[i][u]) std::printf(" %s", unitName(u));
    }
    std::printf("\n");
    for (int b = 0; b < 4; ++b) {
      int rt = kUnitBank0 + 4 + b;
      if (b * kBankEntries < config_.socket.reqTags && !enSeen_[i][rt]) {
        errors_.report(cycle_, "%s: socket %d %s never clocked, though the socket uses its tags", who, i, unitName(rt));
      }
      uint64_t above = 0;
      for (int u = kUnitBank0 + b; u < kUnitBank0 + 4; ++u) above += enSeen_[i][u];
      if (htBusyMost_[i] > b * kBankEntries && !above) {
        errors_.report(cycle_, "%s: socket %d had %d HT entries busy, but no HT bank from %d up was clocked", who, i,
                       htBusyMost_[i], b);
      }
    }
  }
}

uint64_t Plane::unitEnables(int i, uint64_t* raw) const {
  if (raw) *raw = 0;
  if (standIn_ || probes_.empty()) return 0;
  return probes_[i].sample(raw);
}

// The duty figure counts the five unit enables, the push engine and the
// links of the plane
bool Plane::unitCounted(int unit) const {
  const EnableRow& row = kEnableRows[unit];
  return row.duty && (row.link < 0 || row.link < dim_);
}

// A link end is in standby when its design asks the PHY to sleep and the
// PHY is asleep
bool Plane::linkAsleep(int i, int k) const {
  if (standIn_) return false;
  return ((tops_[i]->phy_sleep >> k) & 1) && !ends_[i][k].awake();
}

bool Plane::allLinksAsleep() const {
  for (int i = 0; i < config_.sockets; ++i) {
    for (int k = 0; k < dim_; ++k) {
      if (linkUsed(i, k) && !linkAsleep(i, k)) return false;
    }
  }
  return true;
}

bool Plane::anyLinkWaking() const {
  for (int i = 0; i < config_.sockets; ++i) {
    if (standIn_) return false;
    for (int k = 0; k < dim_; ++k) {
      if (!linkUsed(i, k)) continue;
      bool sleepPin = (tops_[i]->phy_sleep >> k) & 1;
      if (((tops_[i]->phy_wake_out >> k) & 1) || (!sleepPin && !ends_[i][k].awake())) return true;
    }
  }
  return false;
}

void Plane::powerWindow(uint64_t start, uint64_t end) {
  windowStart_ = start;
  windowEnd_ = end;
  enWindow_.assign(config_.sockets, {});
}

double Plane::windowDuty(int i, int unit) const {
  uint64_t cycles = windowEnd_ > windowStart_ ? windowEnd_ - windowStart_ : 0;
  return cycles ? static_cast<double>(enWindow_[i][unit]) / cycles : 0.0;
}

// Mean of the counted enables of one instance over the window
double Plane::instanceDuty(int i) const {
  double sum = 0;
  int counted = 0;
  for (int u = 0; u < kGatedUnits; ++u) {
    if (!unitCounted(u)) continue;
    sum += windowDuty(i, u);
    ++counted;
  }
  return counted ? sum / counted : 0.0;
}

// Each UNITn_EN counter against the enables seen at the pins of the power
// manager. A read returns the count of the cycles up to two before its
// setup cycle, the first cycle of the transfer.
bool Plane::checkUnitCounters(int i, uint32_t* values) {
  bool good = true;
  for (int u = 0; u < kUnitCounters; ++u) {
    CounterRead read = readUnitCounter(i, u);
    good = good && read.done;
    if (values) values[u] = read.value;
  }
  return good;
}

// One counter read, checked against the enable seen up to two cycles
// before the setup cycle. A counter without an enable must read 0.
Plane::CounterRead Plane::readUnitCounter(int i, int row) {
  CounterRead read;
  uint64_t setup = cycle_;
  uint64_t expected = enRing_[i][(setup - 2) & 3][row];
  read.total = totalRing_[i][(setup - 2) & 3][row];
  read.cycle = setup;
  const EnableRow& entry = kEnableRows[row];
  ApbResult r = apb(i, false, entry.offset, 0);
  read.value = r.data;
  read.done = r.done && !r.error;
  if (!r.done || r.error) {
    errors_.report(cycle_, "socket %d: UNIT%d_EN read at 0x%03x %s", i, entry.counter, entry.offset,
                   r.done ? "gave PSLVERR" : "did not complete");
  } else if (!enableAssigned(row) && r.data != 0) {
    errors_.report(cycle_, "socket %d: UNIT%d_EN has no enable assigned and must read 0, reads %u", i, entry.counter,
                   r.data);
    read.done = false;
  } else if (kSeesInside && r.data != static_cast<uint32_t>(expected)) {
    errors_.report(cycle_, "socket %d: UNIT%d_EN reads %u, %s (%s bit %d) was seen high %llu cycles", i,
                   entry.counter, r.data, entry.unit, entry.signal, entry.bit, (unsigned long long)expected);
    read.done = false;
  }
  return read;
}

void Plane::enableWindowBegin() {
  if (standIn_) return;
  windowOpen_ = true;
  windowResets_ = resets_;
  windowClears_ = clears_;
  for (int i = 0; i < config_.sockets; ++i) {
    for (int u = 0; u < kUnitCounters; ++u) windowReads_[i][u] = readUnitCounter(i, u);
  }
}

// The difference of the two reads of each counter must equal the cycles in
// which the harness saw the enable high between them, modulo 2**32
bool Plane::enableWindowEnd(std::vector<EnableCounts>* counts, std::vector<EnableCounts>* cycles) {
  if (standIn_) return true;
  if (!windowOpen_) {
    errors_.report(cycle_, "enable window: ended without a start");
    return false;
  }
  windowOpen_ = false;
  if (resets_ != windowResets_ || clears_ != windowClears_) {
    errors_.report(cycle_, "enable window: a %s fell inside the window, so its counters cannot be compared",
                   resets_ != windowResets_ ? "plane reset" : "counter clear");
    return false;
  }
  bool good = true;
  if (counts) counts->assign(config_.sockets, {});
  if (cycles) cycles->assign(config_.sockets, {});
  for (int i = 0; i < config_.sockets; ++i) {
    for (int u = 0; u < kUnitCounters; ++u) {
      const CounterRead& start = windowReads_[i][u];
      CounterRead end = readUnitCounter(i, u);
      uint64_t seen = end.total - start.total;
      uint32_t counted = end.value - start.value;
      if (counts) (*counts)[i][u] = seen;
      if (cycles) (*cycles)[i][u] = end.cycle - start.cycle;
      if (!start.done || !end.done) {
        good = false;
        continue;
      }
      if (counted != static_cast<uint32_t>(seen)) {
        errors_.report(cycle_, "socket %d: UNIT%d_EN rose by %u between cycles %llu and %llu, %s was seen high %llu "
                       "cycles", i, kEnableRows[u].counter, counted, (unsigned long long)start.cycle,
                       (unsigned long long)end.cycle, kEnableRows[u].unit, (unsigned long long)seen);
        good = false;
      }
    }
  }
  return good;
}

void Plane::setPush(bool on) {
  config_.push = on;
  for (int i = 0; i < config_.sockets; ++i) apb(i, true, kRegCtrl, ctrlWord(0));
}

// Every event counter of every instance starts from zero here, and so do
// the harness counts that are checked against them
void Plane::clearCounters() {
  for (int i = 0; i < config_.sockets; ++i) apb(i, true, kRegCtrl, ctrlWord(kCtrlCntClear));
  for (auto& links : txPayload_) links.fill(0);
  pushesIssued_ = dataSent_ = passedBack_ = 0;
}

InstanceCounters Plane::readCounters(int instance) {
  InstanceCounters c;
  auto read = [&](uint32_t addr) -> uint64_t {
    ApbResult r = apb(instance, false, addr, 0);
    if (r.done && r.error) errors_.report(cycle_, "socket %d: counter read of 0x%03x gave PSLVERR", instance, addr);
    return r.data;
  };
  c.pushIssued = read(kRegPushIssued);
  c.pushUsed = read(kRegPushUsed);
  c.pushUnread = read(kRegPushUnread);
  c.pushDropped = read(kRegPushDropped);
  c.pushArmLost = read(kRegPushArmLost);
  c.remoteReads = read(kRegHtRemoteRead);
  for (int k = 0; k < kLinks; ++k) c.txPayload[k] = read(kRegLinkTxPayload + 0x20 * k);
  return c;
}

// The counters that the report prints, each against the harness's own
// count of the same events
void Plane::checkCounters() {
  figures_ = PushFigures();
  for (int i = 0; i < config_.sockets; ++i) {
    InstanceCounters c = readCounters(i);
    figures_.issued += c.pushIssued;
    figures_.used += c.pushUsed;
    figures_.unread += c.pushUnread;
    figures_.dropped += c.pushDropped;
    figures_.armLost += c.pushArmLost;
    figures_.remoteReads += c.remoteReads;
    figures_.homeIssued[i] = c.pushIssued;
    figures_.homeArmLost[i] = c.pushArmLost;
    figures_.homeRemoteReads[i] = c.remoteReads;
    for (int k = 0; k < kLinks; ++k) {
      uint64_t seen = linkUsed(i, k) ? txPayload_[i][k] : 0;
      figures_.linkFlits += c.txPayload[k];
      if (c.txPayload[k] != seen) {
        errors_.report(cycle_, "socket %d LINK%d_TX_PAYLOAD reads %llu, the PHY model saw %llu payload flits", i, k,
                       (unsigned long long)c.txPayload[k], (unsigned long long)seen);
      }
    }
  }
  figures_.read = true;
  if (!config_.push && figures_.armLost) {
    errors_.report(cycle_, "PUSH_ARM_LOST sums to %llu with push off, where no arm request counts",
                   (unsigned long long)figures_.armLost);
  }
  const RefModel::PushCounts& seen = ref_.pushCounts();
  if (figures_.issued != pushesIssued_) {
    errors_.report(cycle_, "PUSH_ISSUED sums to %llu, but %llu PushData left the homes",
                   (unsigned long long)figures_.issued, (unsigned long long)pushesIssued_);
  }
  // Upgrades that take a pushed copy are counted when the socket port takes
  // them, a few cycles before the tracker decides, so they only widen the range
  uint64_t least = seen.firstHits + seen.racedReads, most = least + seen.upgradeTakes;
  if (figures_.used < least || figures_.used > most) {
    errors_.report(cycle_,
                   "PUSH_USED sums to %llu, but the sockets read %llu pushed copies for the first time from the push "
                   "buffer and %llu through reads that met their push (and up to %llu through Upgrades)",
                   (unsigned long long)figures_.used, (unsigned long long)seen.firstHits,
                   (unsigned long long)seen.racedReads, (unsigned long long)seen.upgradeTakes);
  }
  if (figures_.unread < seen.dropped + seen.unusedReports + seen.ownDrops) {
    errors_.report(cycle_,
                   "PUSH_UNREAD sums to %llu, fewer than the %llu PushAck without KEPT, %llu snoop answers with "
                   "PUSHED and without PUSH_USED and %llu unread copies dropped by own requests",
                   (unsigned long long)figures_.unread, (unsigned long long)seen.dropped,
                   (unsigned long long)seen.unusedReports, (unsigned long long)seen.ownDrops);
  }
  if (figures_.issued < figures_.used + figures_.unread) {
    errors_.report(cycle_, "PUSH_USED %llu plus PUSH_UNREAD %llu exceed PUSH_ISSUED %llu",
                   (unsigned long long)figures_.used, (unsigned long long)figures_.unread,
                   (unsigned long long)figures_.issued);
  } else if (figures_.left() > ref_.unreadCopies()) {
    errors_.report(cycle_,
                   "PUSH_ISSUED - PUSH_USED - PUSH_UNREAD leaves %llu pushes unread in the push buffers, but at most "
                   "%llu pushed copies can still be there",
                   (unsigned long long)figures_.left(), (unsigned long long)ref_.unreadCopies());
  }
  if (figures_.remoteReads != dataSent_) {
    errors_.report(cycle_, "HT_REMOTE_READ sums to %llu, but the homes sent %llu DataS",
                   (unsigned long long)figures_.remoteReads, (unsigned long long)dataSent_);
  }
}


// Interrupts and links that went down since the last call. A link that goes
// down in traffic is fatal to the plane by the specification, so it ends the
// run with the error log of both ends.
bool Plane::service() {
  if (standIn_) return false;
  bool fatal = false;
  for (int rounds = 0; rounds < 8 && (!downPending_.empty() || !irqPending_.empty()); ++rounds) {
    std::vector<std::pair<int, int>> downs;
    downs.swap(downPending_);
    std::vector<int> irqs;
    irqs.swap(irqPending_);
    for (auto& down : downs) {
      int i = down.first, k = down.second;
      LinkDownEvent event;
      event.socket = i;
      event.link = k;
      event.cycle = cycle_;
      event.status = apb(i, false, kRegStatus, 0).data;
      event.irqStatus = apb(i, false, kRegIrqStatus, 0).data;
      event.errInfo = apb(i, false, kRegErrInfo, 0).data;
      event.errAddr = apb(i, false, kRegErrAddrLo, 0).data |
                      (static_cast<uint64_t>(apb(i, false, kRegErrAddrHi, 0).data & 3) << 32);
      event.irq = tops_[i]->irq;
      int code = (event.errInfo >> 8) & 0xf, unit = (event.errInfo >> 4) & 7;
      std::printf("link down: socket %d link %d (to socket %d) at cycle %llu: STATUS.LINK_DOWN 0x%x, "
                  "IRQ_STATUS 0x%02x, irq %d, error log %s code %d unit %d%s\n",
                  i, k, i ^ (1 << k), (unsigned long long)cycle_, (event.status >> 4) & 7, event.irqStatus,
                  event.irq, event.errInfo & 1 ? "valid" : "empty", code, unit,
                  event.errInfo & 2 ? " with overflow" : "");
      if (!((event.status >> 4) & (1u << k))) {
        errors_.report(cycle_, "socket %d link %d stopped sending but STATUS.LINK_DOWN does not show it", i, k);
      }
      if (!((event.irqStatus >> 3) & (1u << k)) || !event.irq) {
        errors_.report(cycle_, "socket %d link %d is down but its interrupt is not raised (IRQ_STATUS 0x%02x, irq %d)",
                       i, k, event.irqStatus, event.irq);
      }
      errors_.report(cycle_, "fatal: socket %d link %d is down (error code %d in the log), the plane must be reset",
                     i, k, code);
      linkDowns_.push_back(event);
      fatal = true;
    }
    for (int i : irqs) {
      uint32_t info = apb(i, false, kRegErrInfo, 0).data;
      uint32_t irqStatus = apb(i, false, kRegIrqStatus, 0).data;
      uint64_t addr = apb(i, false, kRegErrAddrLo, 0).data |
                      (static_cast<uint64_t>(apb(i, false, kRegErrAddrHi, 0).data & 3) << 32);
      int code = (info >> 8) & 0xf, unit = (info >> 4) & 7;
      std::printf("interrupt: socket %d at cycle %llu, IRQ_STATUS 0x%02x, error log code %d unit %d line 0x%09llx%s\n",
                  i, (unsigned long long)cycle_, irqStatus, code, unit, (unsigned long long)addr,
                  info & 2 ? " with overflow" : "");
      bool timeout = code == kErrHtTimeout || code == kErrRtTimeout;
      bool expected = expectedErrors_.count(std::make_tuple(i, unit, code)) > 0;
      if (timeout && !expected) {
        errors_.report(cycle_, "socket %d: tracker timeout (error code %d) on line 0x%09llx", i, code,
                       (unsigned long long)addr);
      }
      int link = unit - 3;
      bool linkCode = code == kErrReplayLimit || code == kErrInitFail || code == kErrPhyAsleep;
      if (!timeout && !(linkCode && link >= 0 && link < dim_) && !expected) {
        errors_.report(cycle_, "socket %d: unexpected error-log interrupt, code %d unit %d line 0x%09llx", i, code,
                       unit, (unsigned long long)addr);
      }
      // A link marked failed does not train, so it cannot fail its init. This
      // is counted at the end, so that the run still goes through its traffic.
      if (linkCode && link >= 0 && link < dim_ && !linkUsed(i, link)) {
        char text[160];
        snprintf(text, sizeof text, "socket %d logged error code %d for link %d, which firmware declared failed", i,
                 code, link);
        std::printf("%s\n", text);
        deferred_.push_back(text);
      }
      if (linkCode && link >= 0 && link < dim_ && linkUsed(i, link) && !txDown_[i][link]) {
        errors_.report(cycle_, "fatal: socket %d link %d logged error code %d while it still sends", i, link, code);
        fatal = true;
      }
    }
  }
  return fatal;
}

// Every transaction left open once a link has gone down, with its state
void Plane::listStuck() {
  std::printf("\nStuck transactions at cycle %llu\n", (unsigned long long)cycle_);
  errors_.setQuietLimit(80);
  for (auto& socket : sockets_) {
    std::printf("  %s\n", socket->describeOutstanding().c_str());
    socket->checkTimeouts(cycle_, 0);
  }
}

double Plane::utilization(int socket, int link) const {
  const LinkCounts& c = lanes_[socket][link].counts;
  return c.cycles ? static_cast<double>(c.payload) / c.cycles : 0.0;
}

void Plane::finalChecks() {
  if (!standIn_) checkCounters();
  for (const std::string& text : deferred_) errors_.report(cycle_, "%s", text.c_str());
  for (auto& socket : sockets_) {
    if (!socket->quiet()) errors_.report(cycle_, "unfinished at the end: %s", socket->describeOutstanding().c_str());
  }
  if (!linkDowns_.empty()) listStuck();
  for (int i = 0; i < config_.sockets; ++i) {
    for (int k = 0; k < dim_; ++k) {
      if (!linkUsed(i, k) || cut_[i][k] || txDown_[i][k] || txDown_[i ^ (1 << k)][k]) continue;
      const LinkMonitor& m = lanes_[i][k].monitor;
      if (m.missing()) {
        errors_.report(cycle_, "link %d->%d: %llu payload flits sent were never taken in order", i,
                       i ^ (1 << k), (unsigned long long)m.missing());
      }
    }
  }
}

static void latencyLine(int hops, std::vector<uint32_t> values) {
  std::sort(values.begin(), values.end());
  double sum = 0;
  for (uint32_t v : values) sum += v;
  size_t n = values.size();
  std::printf("  %4d  %7zu  %5u  %7.1f  %5u  %5u  %5u\n", hops, n, values.front(), sum / n,
              values[n / 2], values[(n * 9) / 10], values.back());
}

// Link flits from the PHY side, then the bridge's own counters over APB
void Plane::reportLinks() {
  std::printf("\nLink flits (transmit side, measured window)\n");
  std::printf("  link      payload       idle   util  replayed  corrupted\n");
  for (int i = 0; i < config_.sockets; ++i) {
    for (int k = 0; k < dim_; ++k) {
      if (!linkUsed(i, k)) {
        std::printf("  %d->%d     failed\n", i, i ^ (1 << k));
        continue;
      }
      const PhyLane& lane = lanes_[i][k];
      std::printf("  %d->%d  %11llu  %9llu  %5.1f%%  %8llu  %9llu%s\n", i, i ^ (1 << k),
                  (unsigned long long)lane.counts.payload, (unsigned long long)lane.counts.idle,
                  100.0 * utilization(i, k), (unsigned long long)lane.monitor.replayed(),
                  (unsigned long long)lane.counts.corrupted, cut_[i][k] ? "  cut" : "");
    }
  }

  std::printf("\nLink errors since reset (bad CRC at the receiver; bridge counters: replays at the sender,\n"
              "CRC errors and payload taken at the receiver; peak: partner's input buffer, sender's view)\n");
  std::printf("  link   bad-CRC  payload  data-2nd  forced   replays  crc-err   rx-payload  peak  shared-full\n");
  // The counters are compared only after a clean drain, when no flit moves
  bool counters = !standIn_;
  bool compare = counters && errors_.count() == static_cast<int>(deferred_.size());
  for (int i = 0; i < config_.sockets; ++i) {
    for (int k = 0; k < dim_; ++k) {
      if (!linkUsed(i, k)) continue;
      int j = i ^ (1 << k);
      const LaneErrors& e = laneErrors_[i][k];
      const LaneBuffer& b = buffers_[i][k];
      std::printf("  %d->%d  %8llu  %7llu  %8llu  %6llu", i, j, (unsigned long long)e.corrupted,
                  (unsigned long long)e.payloadHit, (unsigned long long)e.dataSecondHit,
                  (unsigned long long)e.forced);
      if (!counters) {
        std::printf("   no bridge (stand-in)  %4d  %llu\n", b.peakTotal, (unsigned long long)b.cyclesShared);
        continue;
      }
      uint32_t replays = apb(i, false, kRegLinkReplay + 0x20 * k, 0).data;
      uint32_t crc = apb(j, false, kRegLinkCrcErr + 0x20 * k, 0).data;
      uint32_t rx = apb(j, false, kRegLinkRxPayload + 0x20 * k, 0).data;
      std::printf("  %8u  %7u  %11u  %4d  %llu\n", replays, crc, rx, b.peakTotal,
                  (unsigned long long)b.cyclesShared);
      if (!compare || cut_[i][k] || txDown_[i][k] || txDown_[j][k]) continue;
      if (crc < e.corruptedUp || crc > e.corrupted) {
        errors_.report(cycle_, "link %d->%d: socket %d counts %u CRC errors, %llu flits arrived corrupted "
                       "(%llu after the first good payload flit)", i, j, j, crc,
                       (unsigned long long)e.corrupted, (unsigned long long)e.corruptedUp);
      }
      if (rx != static_cast<uint32_t>(lanes_[i][k].monitor.accepted())) {
        errors_.report(cycle_, "link %d->%d: socket %d counts %u payload flits taken, %llu were taken in order",
                       i, j, j, rx, (unsigned long long)lanes_[i][k].monitor.accepted());
      }
      if (lanes_[i][k].monitor.replayed() > 0 && replays == 0) {
        errors_.report(cycle_, "link %d->%d: %llu flits were replayed but socket %d counts no replay", i, j,
                       (unsigned long long)lanes_[i][k].monitor.replayed(), i);
      }
    }
  }
}

// Pushes, read latency, standby residency and clock-enable duty
void Plane::reportPower(bool power) {
  std::printf("\nPushes (%s; counters read over APB and summed over the plane, the harness's own count in "
              "brackets)\n",
              config_.push ? "push enabled" : "push disabled by --no-push");
  const RefModel::PushCounts& seen = ref_.pushCounts();
  if (!figures_.read) {
    std::printf("  counters not read: %s\n", standIn_ ? "stand-in bridge" : "the run stopped on a watchdog");
  } else {
    auto u = [](uint64_t v) { return static_cast<unsigned long long>(v); };
    std::printf("  issued       %10llu  (%llu PushData sent by the homes)\n", u(figures_.issued), u(pushesIssued_));
    std::printf("  used         %10llu  (%llu push-buffer hits at the sockets, %llu of them first reads; %llu reads "
                "that met their push, %llu PushAck with LATE)\n",
                u(figures_.used), u(seen.hits), u(seen.firstHits), u(seen.racedReads), u(seen.lateAcks));
    std::printf("  unread       %10llu  (%llu PushAck without KEPT, %llu snoop answers with PUSHED and without "
                "PUSH_USED)\n",
                u(figures_.unread), u(seen.dropped), u(seen.unusedReports));
    std::printf("               %10s  (%llu of those answers to a SnpInv that the tracker took before the socket's "
                "own request took the copy)\n", "", u(seen.snoopFirst));
    std::printf("  left unread  %10llu  (issued - used - unread; at most %llu pushed copies unread)\n",
                u(figures_.left()), u(ref_.unreadCopies()));
    std::printf("  dropped      %10llu  armed pushes dropped before issue\n", u(figures_.dropped));
    std::printf("  arm lost     %10llu  arm requests lost to a full push engine (PUSH_ARM_LOST)\n", u(figures_.armLost));
    std::printf("  remote reads %10llu  (%llu DataS sent by the homes, %llu flits passed back through their source)\n",
                u(figures_.remoteReads), u(dataSent_), u(passedBack_));
    if (figures_.remoteReads) {
      std::printf("  pushes never read (issued - used): %.2f%% of remote reads\n",
                  100.0 * (figures_.issued - std::min(figures_.issued, figures_.used)) / figures_.remoteReads);
    } else {
      std::printf("  pushes never read: no remote reads to compare with\n");
    }
    std::printf("  link payload flits %llu (LINKk_TX_PAYLOAD)\n", u(figures_.linkFlits));
  }
  std::printf("  pushed-copy checks: %llu PushData against the writers; presence vectors: %llu lookups covering %llu "
              "holders\n",
              (unsigned long long)checks_.pushChecks(), (unsigned long long)presence_.lookups(),
              (unsigned long long)presence_.holdersSeen());

  std::printf("\nRead latency by hop count (cycles, s_req accepted to completion)\n");
  std::printf("  hops    count    min     mean    p50    p90    max\n");
  std::map<int, std::vector<uint32_t>> merged;
  for (auto& socket : sockets_) {
    for (auto& entry : socket->stats().readLatency) {
      merged[entry.first].insert(merged[entry.first].end(), entry.second.begin(), entry.second.end());
    }
  }
  if (merged.empty()) std::printf("  no reads completed\n");
  for (auto& entry : merged) latencyLine(entry.first, entry.second);

  uint64_t oldest = 0;
  for (auto& socket : sockets_) oldest = std::max(oldest, socket->stats().oldest);
  std::printf("\nLargest transaction age %llu cycles, issue to completion, against the bound of %llu\n",
              (unsigned long long)oldest, (unsigned long long)config_.txnBound);

  std::printf("\nStandby residency\n");
  for (int i = 0; i < config_.sockets; ++i) {
    for (int k = 0; k < dim_; ++k) {
      if (!linkUsed(i, k)) continue;
      std::printf("  socket %d link %d: %.1f%% of %llu cycles asleep\n", i, k,
                  100.0 * lanes_[i][k].counts.asleepCycles / std::max<uint64_t>(1, cycle_),
                  (unsigned long long)cycle_);
    }
  }

  std::printf("\nClock-enable duty per unit, whole run (UNITn_EN over CYCLES, %s)\n",
              kSeesInside ? "each counter checked" : "counters not checked on a netlist");
  if (standIn_) {
    std::printf("  not measured against the stand-in bridge\n");
    return;
  }
  std::printf("  socket");
  for (int u = 0; u < kGatedUnits; ++u) std::printf(" %6s", unitName(u));
  std::printf("\n");
  for (int i = 0; i < config_.sockets; ++i) {
    uint32_t values[kUnitCounters] = {};
    checkUnitCounters(i, values);
    ApbResult cycles = apb(i, false, kRegCycles, 0);
    std::printf("  %6d", i);
    for (int u = 0; u < kGatedUnits; ++u) {
      std::printf(" %5.1f%%", cycles.data ? 100.0 * values[u] / cycles.data : 0.0);
    }
    std::printf("\n");
  }
  std::printf("\nTracker entry bank duty, whole run (UNIT9_EN to UNIT16_EN over CYCLES)\n  socket");
  for (int u = kUnitBank0; u < kUnitBank0 + kTrackerBanks; ++u) std::printf(" %6s", unitName(u));
  std::printf("\n");
  for (int i = 0; i < config_.sockets; ++i) {
    ApbResult cycles = apb(i, false, kRegCycles, 0);
    std::printf("  %6d", i);
    for (int u = kUnitBank0; u < kUnitBank0 + kTrackerBanks; ++u) {
      ApbResult r = apb(i, false, kRegUnitEn + 4 * u, 0);
      std::printf(" %5.1f%%", cycles.data ? 100.0 * r.data / cycles.data : 0.0);
    }
    std::printf("\n");
  }
  if (power && windowEnd_ > windowStart_) {
    std::printf("\nClock-enable duty in the idle window, cycles %llu to %llu\n", (unsigned long long)windowStart_,
                (unsigned long long)windowEnd_);
    std::printf("  socket");
    for (int u = 0; u < kGatedUnits; ++u) std::printf(" %6s", unitName(u));
    std::printf("  instance\n");
    for (int i = 0; i < config_.sockets; ++i) {
      std::printf("  %6d", i);
      for (int u = 0; u < kGatedUnits; ++u) {
        if (unitCounted(u)) std::printf(" %5.1f%%", 100.0 * windowDuty(i, u));
        else std::printf(" %6s", "-");
      }
      std::printf("  %6.2f%%\n", 100.0 * instanceDuty(i));
    }
  }
}

void Plane::report(bool power) {
  reportLinks();
  reportPower(power);
}

}  // namespace glc
