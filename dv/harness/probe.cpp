// Throughput probe: idle-slot causes per link direction and read phases
#include "probe.h"

#include <algorithm>
#include <cstring>

#ifndef GLC_NETLIST
#include "verilated_syms.h"
#endif

namespace glc {

namespace {

const char* const kCauseNames[] = {
    "busy",
    "link holds the router off",
    "flit at the router's local input, no grant",
    "queued, local-port credits",
    "lane loaded, flit not at the router",
    "nothing queued: read data in home tracker",
    "nothing queued: partner reads before memory",
    "nothing queued: partner reads in memory",
    "nothing queued: no partner read at home",
};

const char* const kPhaseNames[] = {
    "socket port and RT to link",
    "request on the link",
    "home: arrival to memory request",
    "memory",
    "home: memory data to link",
    "data on the link",
    "RT delivery to the socket",
};

constexpr int kNchan = 6;

}  // namespace

bool ThroughputProbe::Signal::bit(int index) const {
  if (bits <= 8) return (*static_cast<const uint8_t*>(data) >> index) & 1;
  if (bits <= 16) return (*static_cast<const uint16_t*>(data) >> index) & 1;
  if (bits <= 32) return (*static_cast<const uint32_t*>(data) >> index) & 1;
  if (bits <= 64) return (*static_cast<const uint64_t*>(data) >> index) & 1;
  return (static_cast<const uint32_t*>(data)[index / 32] >> (index % 32)) & 1;
}

int ThroughputProbe::Signal::count() const {
  int total = 0;
  for (int b = 0; b < bits; ++b) total += bit(b);
  return total;
}

// Finds a probe signal under one instance. Link and ejection lane signals
// come three to an instance, in link order; every other signal must be found
// exactly once.
bool ThroughputProbe::find(int instance, const std::string& scopeEnd, const char* name, Signal* signal,
                           std::string* error) {
#ifdef GLC_NETLIST
  (void)instance;
  (void)scopeEnd;
  (void)name;
  (void)signal;
  *error = "a netlist build has no symbol table to probe";
  return false;
#else
  const VerilatedScopeNameMap* scopes = plane_.top(0).contextp()->scopeNameMap();
  std::string prefix = "socket" + std::to_string(instance) + ".";
  std::vector<std::pair<std::string, VerilatedVar*>> found;
  for (const auto& entry : *scopes) {
    std::string scope = entry.first;
    if (scope.compare(0, prefix.size(), prefix) != 0) continue;
    if (scope.size() < scopeEnd.size() || scope.compare(scope.size() - scopeEnd.size(), scopeEnd.size(), scopeEnd))
      continue;
    VerilatedVar* var = entry.second->varFind(name);
    if (var) found.push_back({scope, var});
  }
  bool perLink = scopeEnd == ".u_link" || scopeEnd == ".u_lane";
  size_t wanted = perLink ? kLinks : 1;
  if (found.size() != wanted) {
    *error = "probe signal " + prefix + "*" + scopeEnd + "." + name + " found " + std::to_string(found.size()) +
             " times, expected " + std::to_string(wanted) + " (is this the probe build?)";
    return false;
  }
  std::sort(found.begin(), found.end(),
            [](const std::pair<std::string, VerilatedVar*>& a, const std::pair<std::string, VerilatedVar*>& b) {
              return a.first < b.first;
            });
  for (size_t n = 0; n < found.size(); ++n) {
    signal[n].data = found[n].second->datap();
    signal[n].bits = static_cast<int>(found[n].second->entBits());
  }
  return true;
#endif
}

bool ThroughputProbe::attach(std::string* error) {
  int sockets = plane_.sockets();
  instances_.assign(sockets, Instance());
  for (int i = 0; i < sockets; ++i) {
    Instance& s = instances_[i];
    bool ok = find(i, ".u_rtr", "win_valid", &s.winValid, error) && find(i, ".u_rtr", "in_empty", &s.inEmpty, error) &&
              find(i, ".u_rtr", "req_valid", &s.reqValid, error) &&
              find(i, ".u_rtr", "out_stall", &s.outStall, error) &&
              find(i, ".u_rtr", "out_fits_one", &s.fitsOne, error) &&
              find(i, ".u_rtr", "out_fits_two", &s.fitsTwo, error) &&
              find(i, ".u_rtr", "out_held", &s.outHeld, error) &&
              find(i, ".u_rtr", "msg_rtr_inj_valid", &s.injValid, error) &&
              find(i, ".u_inj", "cand_valid", &s.candValid, error) &&
              find(i, ".u_inj", "lane_req", &s.laneReq, error) && find(i, ".u_inj", "lock_reg", &s.lockReg, error) &&
              find(i, ".u_inj", "ch_valid", &s.chValid, error) && find(i, ".u_inj", "ch_ready", &s.chReady, error) &&
              find(i, ".u_inj", "route", &s.route, error) && find(i, ".u_link", "new_avail", s.newAvail, error) &&
              find(i, ".u_link", "send_new", s.sendNew, error) &&
              find(i, ".u_link", "send_replay", s.sendReplay, error) &&
              find(i, ".u_dir", "same_set_stall", &s.sameSet, error) &&
              find(i, ".u_dir", "bank_write_stall", &s.bankWrite, error) &&
              find(i, ".u_dir", "sweep_reg", &s.sweep, error) &&
              find(i, ".u_sched", "dir_valid_reg", &s.dirValid, error) &&
              find(i, ".u_sched", "dir_fire", &s.dirFire, error) &&
              find(i, ".u_sched", "dir_lookup_held", &s.lookupHeld, error) &&
              find(i, ".u_sched", "dir_bank_valid", &s.bankValid, error) &&
              find(i, ".u_sched", "dir_bank_busy", &s.bankBusy, error) &&
              find(i, ".u_sched", "demote_dir", &s.demote, error) &&
              find(i, ".u_sched", "dir_req", &s.dirReq, error) &&
              find(i, ".u_sched", "e_valid", &s.entryValid, error) &&
              find(i, ".u_sched", "mreq_valid_reg", &s.mreqValid, error) &&
              find(i, ".u_sched", "ht_sp_req_ready", &s.mreqReady, error) &&
              find(i, ".u_ht", "msg_ht_req_valid", &s.htReqValid, error) &&
              find(i, ".u_ht", "msg_ht_req_ready", &s.htReqReady, error) &&
              find(i, ".u_ht", "ht_msg_dat_valid", &s.htDatValid, error) &&
              find(i, ".u_ht", "ht_msg_dat_ready", &s.htDatReady, error) &&
              find(i, ".u_rt", "msg_rt_dat_valid", &s.rtDatValid, error) &&
              find(i, ".u_rt", "msg_rt_dat_ready", &s.rtDatReady, error) &&
              find(i, ".u_ht.u_data", "e_want_dat", &s.wantDat, error) &&
              find(i, ".u_ht.u_data", "dat_pick_valid", &s.pickValid, error) &&
              find(i, ".u_ht.u_data", "dat_room", &s.datRoom, error) &&
              find(i, ".u_ht.u_data", "dat_fifo_count", &s.fifoCount, error) &&
              find(i, ".u_ht.u_data", "lane_wr_valid", &s.laneWrValid, error) &&
              find(i, ".u_lbuf", "lane_stage_valid_reg", &s.laneStaged, error) &&
              find(i, ".u_lbuf", "lane0_go", &s.lane0Go, error) && find(i, ".u_lbuf", "lane1_go", &s.lane1Go, error) &&
              find(i, ".u_lbuf", "line_rd_valid", &s.lineRdValid, error) &&
              find(i, ".u_lbuf", "line_rd_grant", &s.lineRdGrant, error) &&
              find(i, ".u_inj", "lane_grant", &s.laneGrant, error) &&
              find(i, ".u_inj", "stage_valid", &s.stageValid, error) &&
              find(i, ".u_inj", "stage_full", &s.stageFull, error) && find(i, ".u_lane", "count", s.ejCount, error) &&
              find(i, ".u_lane", "pend", s.ejPend, error) && find(i, ".u_lane", "free_valid_reg", s.ejFree, error) &&
              find(i, ".u_lane", "head_valid", s.ejHead, error) && find(i, ".u_lane", "pop", s.ejPop, error) &&
              find(i, ".u_linebuf", "line_wr_valid", &s.rtLineWrite, error) &&
              find(i, ".u_deliver", "cur_valid_reg", &s.deliverCur, error) &&
              find(i, ".u_deliver", "next_valid_reg", &s.deliverNext, error);
    if (!ok) return false;
  }
  int pairs = kMaxSockets * kMaxSockets;
  int directions = sockets * kLinks;
  live_.assign(pairs, {});
  phaseSum_.assign(pairs, {});
  phaseReads_.assign(pairs, 0);
  causes_.assign(directions, {});
  idlePartner_.assign(directions, {});
  idleOwn_.assign(directions, {});
  idleSamples_.assign(directions, 0);
  routerCredit_.assign(directions, 0);
  routerVcHeld_.assign(directions, 0);
  linkHeld_.assign(directions, 0);
  linkIdle_.assign(directions, 0);
  laneBefore_.assign(sockets, {});
  localFlits_.assign(sockets, {});
  dir_.assign(sockets, DirCounts());
  memTag_.assign(sockets, {});
  requestTag_.assign(sockets, {});
  return true;
}

void ThroughputProbe::enter(const Read& r, Phase phase, int delta) {
  if (r.requester < 0 || r.home < 0) return;
  live_[pairIndex(r.requester, r.home)][phase] += delta;
}

void ThroughputProbe::flit(int socket, int link, bool transmit, const Flit& flit) {
  if (flit.kind() != kKindPayload) return;
  bool request = flit.msgClass() == kClassReq && flit.op() == kOpRdShared;
  bool data = flit.msgClass() == kClassDat && flit.op() == kOpDataS && flit.pos() == 0;
  if (!request && !data) return;
  if (data && transmit) ++dir_[socket].dataSent;
  if (data && !transmit) ++dir_[socket].dataArrived;
  // DataS carries the home tracker entry in the low address bits, so it is
  // matched through the requester's tag of the request
  uint64_t line = request ? flit.addr() : requestTag_[flit.dest()][flit.tag() & (kTagCount - 1)];
  auto it = reads_.find(line);
  if (it == reads_.end()) return;
  Read& r = it->second;
  uint64_t now = plane_.cycle();
  if (request && transmit && r.issued && !r.reqSent) {
    r.reqSent = now;
    requestTag_[socket][flit.tag() & (kTagCount - 1)] = line;
    enter(r, kPhaseRequester, -1);
    enter(r, kPhaseRequestLink, 1);
  } else if (request && !transmit && r.reqSent && !r.reqArrived) {
    r.reqArrived = now;
    enter(r, kPhaseRequestLink, -1);
    enter(r, kPhaseHomeEarly, 1);
  } else if (data && transmit && r.memDone && !r.dataSent) {
    r.dataSent = now;
    enter(r, kPhaseHomeData, -1);
    enter(r, kPhaseDataLink, 1);
  } else if (data && !transmit && r.dataSent && !r.dataArrived) {
    r.dataArrived = now;
    enter(r, kPhaseDataLink, -1);
    enter(r, kPhaseDelivery, 1);
  }
  (void)link;
}

void ThroughputProbe::readDone(int socket, uint64_t line) {
  auto it = reads_.find(line);
  if (it == reads_.end() || !it->second.dataArrived || it->second.done) return;
  Read& r = it->second;
  uint64_t now = plane_.cycle();
  r.done = now;
  enter(r, kPhaseDelivery, -1);
  if (now < start_ || now >= stop_ || socket != r.requester) return;
  int pair = pairIndex(r.requester, r.home);
  const uint64_t edges[] = {r.issued, r.reqSent, r.reqArrived, r.memRequest, r.memDone, r.dataSent, r.dataArrived,
                            r.done};
  for (int p = 0; p < kPhases; ++p) phaseSum_[pair][p] += static_cast<double>(edges[p + 1] - edges[p]);
  ++phaseReads_[pair];
}

// Flits at the router's local input and the lane state, for the next
// cycle's classification
void ThroughputProbe::noteLanes(int socket) {
  const Instance& s = instances_[socket];
  for (int k = 0; k < plane_.dimension(); ++k) {
    localFlits_[socket][k] += static_cast<int>(s.injValid.bit(k)) - static_cast<int>(s.winValid.bit(k));
  }
  for (int k = 0; k < kLinks; ++k) {
    bool any = false, requested = false;
    for (int r = 0; r < kNchan; ++r) {
      any = any || s.candValid.bit(k * kNchan + r);
      requested = requested || s.laneReq.bit(k * kNchan + r);
    }
    laneBefore_[socket][k] = s.lockReg.bit(k) || requested ? 2 : any ? 1 : 0;
  }
}

void ThroughputProbe::sample() {
  uint64_t now = plane_.cycle();
  bool window = now >= start_ && now < stop_;
  int sockets = plane_.sockets();

  // Read events at the socket pins
  for (int i = 0; i < sockets; ++i) {
    Vglc_top& t = plane_.top(i);
    if (t.s_req_valid && t.s_req_op == kSreqRdShared) {
      Read& r = read(t.s_req_addr);
      if (!r.issued) {
        r.issued = now;
        r.requester = i;
        r.home = homeOf(t.s_req_addr);
        enter(r, kPhaseRequester, 1);
      }
      if (t.s_req_ready && !r.accepted) r.accepted = now;
    }
    if (t.m_req_valid && t.m_req_ready && t.m_req_op == kMreqRdShared) {
      auto it = reads_.find(t.m_req_addr);
      if (it != reads_.end() && it->second.reqArrived && !it->second.memRequest) {
        Read& r = it->second;
        r.memRequest = now;
        memTag_[i][t.m_req_tag & (kTagCount - 1)] = t.m_req_addr;
        enter(r, kPhaseHomeEarly, -1);
        enter(r, kPhaseMemory, 1);
      }
    }
    const Instance& probe = instances_[i];
    dir_[i].htDatOut += probe.htDatValid.bit(0) && probe.htDatReady.bit(0);
    dir_[i].rtTaken += probe.rtDatValid.bit(0) && probe.rtDatReady.bit(0);
    dir_[i].granted += t.m_rsp_valid && t.m_rsp_ready && t.m_rsp_op == kGrantS;
    if (t.s_rsp_valid && t.s_rsp_ready && t.s_rsp_op == kSrspMemRdDone) {
      ++dir_[i].memDone;
      auto it = reads_.find(memTag_[i][t.s_rsp_tag & (kTagCount - 1)]);
      if (it != reads_.end() && it->second.memRequest && !it->second.memDone && it->second.home == i) {
        Read& r = it->second;
        r.memDone = now;
        enter(r, kPhaseMemory, -1);
        enter(r, kPhaseHomeData, 1);
      }
    }
  }
  if (!window) {
    for (int i = 0; i < sockets; ++i) noteLanes(i);
    return;
  }

  for (int i = 0; i < sockets; ++i) {
    const Instance& s = instances_[i];
    Vglc_top& t = plane_.top(i);
    for (int k = 0; k < plane_.dimension(); ++k) {
      int d = i * kLinks + k;
      int partner = i ^ (1 << k);

      // Link slot of this cycle
      bool sent = s.sendNew[k].bit(0) || s.sendReplay[k].bit(0);
      if (!sent) {
        ++linkIdle_[d];
        if (s.newAvail[k].bit(0)) ++linkHeld_[d];
      }

      // Allocation slot of output k
      Cause cause;
      if (s.winValid.bit(k)) {
        cause = kBusy;
      } else if (s.outStall.bit(k)) {
        cause = kLinkStall;
      } else if (localFlits_[i][k] > 0 || s.injValid.bit(k)) {
        cause = kRouterHeld;
        bool creditShort = !s.fitsTwo.bit(k * 8 + kClassDat);
        bool vcHeld = false;
        for (int v = 0; v < 8; ++v) vcHeld = vcHeld || s.outHeld.bit(k * 8 + v);
        routerCredit_[d] += creditShort;
        routerVcHeld_[d] += vcHeld;
      } else if (laneBefore_[i][k] == 1) {
        cause = kLaneCredit;
      } else if (laneBefore_[i][k] == 2) {
        cause = kLaneOther;
      } else {
        const auto& home = live_[pairIndex(partner, i)];
        const auto& own = live_[pairIndex(i, partner)];
        if (home[kPhaseHomeData] > 0) cause = kHomeData;
        else if (home[kPhaseHomeEarly] > 0) cause = kHomeBeforeMemory;
        else if (home[kPhaseMemory] > 0) cause = kHomeMemory;
        else cause = kNoPartnerReads;
        for (int p = 0; p < kPhases; ++p) {
          idlePartner_[d][p] += home[p];
          idleOwn_[d][p] += own[p];
        }
        ++idleSamples_[d];
      }
      ++causes_[d][cause];
    }
    noteLanes(i);
    samplePath(i);

    // Directory issue and tracker channels
    DirCounts& c = dir_[i];
    ++c.cycles;
    if (s.dirValid.bit(0)) {
      if (s.dirFire.bit(0)) ++c.fired;
      else if (s.lookupHeld.bit(0)) ++c.held;
      else if (s.sweep.bit(0)) ++c.sweep;
      else if (s.sameSet.bit(0)) ++c.sameSet;
      else if (s.bankWrite.bit(0)) ++c.bankWrite;
      else ++c.refusedOther;
    } else if (s.dirReq.count()) {
      ++c.emptyWanted;
      bool open = false;
      for (int b = 0; b < 4; ++b) open = open || (s.bankValid.bit(b) && !s.bankBusy.bit(b));
      if (!open) ++c.emptyBankBusy;
    }
    c.wanting += s.dirReq.count();
    uint64_t entries = static_cast<uint64_t>(s.entryValid.count());
    c.entries += entries;
    c.entriesPeak = std::max(c.entriesPeak, entries);
    c.mreqStalled += s.mreqValid.bit(0) && !s.mreqReady.bit(0);
    c.htReqOffered += s.htReqValid.bit(0);
    c.htReqStalled += s.htReqValid.bit(0) && !s.htReqReady.bit(0);
    c.htDatStalled += s.htDatValid.bit(0) && !s.htDatReady.bit(0);
    c.rtDatStalled += s.rtDatValid.bit(0) && !s.rtDatReady.bit(0);
    c.sreqStalled += t.s_req_valid && !t.s_req_ready;
    c.homeData += static_cast<double>(c.memDone - c.htDatOut);
    c.homeOut += static_cast<double>(c.htDatOut - c.dataSent);
    c.ejection += static_cast<double>(c.dataArrived - c.rtTaken);
    c.rtLine += static_cast<double>(c.rtTaken - c.granted);
    for (int k = 0; k < plane_.dimension(); ++k) {
      c.ejectStall[k] += !s.inEmpty.bit(k) && !s.fitsTwo.bit((kLinks + k) * 8 + kClassDat);
    }
  }
}

// Every stage of the read data path of one instance, in one cycle of the
// window. Items are beats at the socket pins, lines in the trackers and the
// message layer's queues, and flits at the lanes and links.
void ThroughputProbe::samplePath(int socket) {
  const Instance& s = instances_[socket];
  Vglc_top& t = plane_.top(socket);
  DirCounts& c = dir_[socket];
  auto& path = c.path;
  constexpr int kHtDatQueue = 5;
  constexpr int kDatVc = 3;
  constexpr int kEjCountBits = 3;

  // Socket data in
  bool inValid[2] = {static_cast<bool>(t.s_dat0_valid), static_cast<bool>(t.s_dat1_valid)};
  bool inReady[2] = {static_cast<bool>(t.s_dat0_ready), static_cast<bool>(t.s_dat1_ready)};
  for (int lane = 0; lane < 2; ++lane) {
    path[kSocketIn].moved += inValid[lane] && inReady[lane];
    path[kSocketIn].held += inValid[lane];
    path[kSocketIn].stalled += inValid[lane] && !inReady[lane];
  }

  // Home tracker line buffer writes
  bool go[2] = {s.lane0Go.bit(0), s.lane1Go.bit(0)};
  for (int lane = 0; lane < 2; ++lane) {
    bool staged = s.laneStaged.bit(lane);
    path[kHtWrite].moved += go[lane];
    path[kHtWrite].held += staged;
    path[kHtWrite].stalled += staged && !go[lane];
  }

  // Data pick and line read
  int want = s.wantDat.count();
  bool grant = s.lineRdGrant.bit(0);
  path[kHtWaitPick].moved += grant;
  path[kHtWaitPick].held += want;
  path[kHtWaitPick].stalled += want > 0 && !grant;
  c.pickIdle += want > 0 && !s.pickValid.bit(0);
  c.pickNoRoom += s.pickValid.bit(0) && !s.datRoom.bit(0);
  path[kHtRead].moved += grant;
  path[kHtRead].held += s.lineRdValid.bit(0);
  path[kHtRead].stalled += s.lineRdValid.bit(0) && !grant;

  // Output queue toward the message layer
  bool outValid = s.htDatValid.bit(0), outReady = s.htDatReady.bit(0);
  int fifo = 0;
  for (int b = 0; b < s.fifoCount.bits; ++b) fifo |= s.fifoCount.bit(b) << b;
  path[kHtOutQueue].moved += outValid && outReady;
  path[kHtOutQueue].held += fifo;
  path[kHtOutQueue].stalled += outValid && !outReady;

  // Message layer staging queues of the HT DAT channel, and the lanes
  int ejectPopped = 0;
  double ejectQueued = 0;
  for (int k = 0; k < plane_.dimension(); ++k) {
    int q = k * kNchan + kHtDatQueue;
    path[kMsgStage].moved += s.laneGrant.bit(q);
    path[kMsgStage].held += static_cast<int>(s.stageValid.bit(q)) + static_cast<int>(s.stageFull.bit(q));
    path[kMsgStage].stalled += s.stageValid.bit(q) && !s.laneGrant.bit(q);
    bool candidate = false, granted = false;
    for (int r = 0; r < kNchan; ++r) {
      candidate = candidate || s.candValid.bit(k * kNchan + r);
      granted = granted || s.laneGrant.bit(k * kNchan + r);
    }
    path[kLaneInject].moved += s.injValid.bit(k);
    path[kLaneInject].held += std::max(localFlits_[socket][k], 0);
    path[kLaneInject].stalled += candidate && !granted && !s.lockReg.bit(k);
    bool sent = s.sendNew[k].bit(0) || s.sendReplay[k].bit(0);
    path[kLink].moved += sent;
    path[kLink].stalled += !sent && s.newAvail[k].bit(0);

    // Ejection: the DAT queue of set 0, and the frees owed to the router
    int count = 0;
    for (int b = 0; b < kEjCountBits; ++b) count |= s.ejCount[k].bit(kDatVc * kEjCountBits + b) << b;
    bool popped = s.ejPop[k].bit(kDatVc) && s.ejHead[k].bit(kDatVc);
    ejectPopped += popped;
    ejectQueued += count / 2.0;
    path[kEjectQueue].moved += popped;
    path[kEjectQueue].held += count / 2.0;
    path[kEjectQueue].stalled += s.ejHead[k].bit(kDatVc) && !popped;
    c.freeBacklog += s.ejPend[k].count() > 0;
    c.freeSent += s.ejFree[k].bit(0);
  }
  path[kEjectWait].moved += ejectPopped;
  path[kEjectWait].held += static_cast<double>(c.dataArrived) - static_cast<double>(c.rtTaken) - ejectQueued -
                           s.rtDatValid.bit(0);
  for (int k = 0; k < plane_.dimension(); ++k) {
    path[kEjectWait].stalled += !s.inEmpty.bit(k) && !s.fitsTwo.bit((kLinks + k) * 8 + kClassDat);
  }

  // RT channel, delivery and socket data out
  bool rtValid = s.rtDatValid.bit(0), rtReady = s.rtDatReady.bit(0);
  path[kRtChannel].moved += rtValid && rtReady;
  path[kRtChannel].held += rtValid;
  path[kRtChannel].stalled += rtValid && !rtReady;
  path[kRtDeliver].held += s.deliverCur.count() + s.deliverNext.count();
  bool outLaneValid[2] = {static_cast<bool>(t.m_dat0_valid), static_cast<bool>(t.m_dat1_valid)};
  bool outLaneReady[2] = {static_cast<bool>(t.m_dat0_ready), static_cast<bool>(t.m_dat1_ready)};
  for (int lane = 0; lane < 2; ++lane) {
    path[kSocketOut].moved += outLaneValid[lane] && outLaneReady[lane];
    path[kSocketOut].held += outLaneValid[lane];
    path[kSocketOut].stalled += outLaneValid[lane] && !outLaneReady[lane];
  }
}

void ThroughputProbe::reportPath() const {
  static const char* const kStageNames[] = {
      "socket data in, s_dat0/1 (beats)",
      "HT line buffer lane writes (beats)",
      "HT lines ready, waiting for the data pick",
      "HT line buffer line reads",
      "HT data output queue",
      "message layer HT DAT staging, 3 lanes",
      "injection lanes, 3 (flits)",
      "links, 3 (flits)",
      "link input to ejection queue (lines)",
      "ejection DAT queues, 3 lanes (lines)",
      "msg_rt_dat channel register",
      "RT delivery registers (lines, occupancy only)",
      "socket data out, m_dat0/1 (beats)",
  };
  // Stalls of the stages with lanes are given per lane
  const int dim = plane_.dimension();
  const int lanes[] = {2, 2, 1, 1, 1, dim, dim, dim, dim, dim, 1, 2, 2};
  int sockets = plane_.sockets();
  std::printf("\nProbe: read data path per instance, mean over the instances\n");
  std::printf("  stage                                        moved/cycle   held   cycles held   stalled %%\n");
  for (int p = 0; p < kPathStages; ++p) {
    double moved = 0, held = 0, stalled = 0;
    for (int i = 0; i < sockets; ++i) {
      const DirCounts& c = dir_[i];
      double n = c.cycles ? static_cast<double>(c.cycles) : 1.0;
      moved += c.path[p].moved / n;
      held += c.path[p].held / n;
      stalled += c.path[p].stalled / n;
    }
    moved /= sockets;
    held /= sockets;
    stalled /= sockets * lanes[p];
    std::printf("  %-44s %11.3f %6.2f %13.1f %11.1f\n", kStageNames[p], moved, held, moved > 0 ? held / moved : 0.0,
                100.0 * stalled);
  }
  double idle = 0, noRoom = 0, backlog = 0, frees = 0;
  for (int i = 0; i < sockets; ++i) {
    const DirCounts& c = dir_[i];
    double n = c.cycles ? static_cast<double>(c.cycles) : 1.0;
    idle += c.pickIdle / n;
    noRoom += c.pickNoRoom / n;
    backlog += c.freeBacklog / n;
    frees += c.freeSent / n;
  }
  std::printf("  HT data pick: lines ready but no pick in %.1f%% of cycles, pick held by a full output queue in %.1f%%\n",
              100.0 * idle / sockets, 100.0 * noRoom / sockets);
  std::printf("  ejection frees: %.3f a cycle per instance, frees owed on a lane in %.1f%% of cycles\n",
              frees / sockets, 100.0 * backlog / sockets / dim);
}

void ThroughputProbe::report() const {
  int sockets = plane_.sockets();
  int dim = plane_.dimension();
  double window = static_cast<double>(stop_ - start_);
  std::printf("\nProbe: allocation slots of each link direction over %.0f cycles, in percent\n", window);
  std::printf("  cause                                          ");
  for (int i = 0; i < sockets; ++i) {
    for (int k = 0; k < dim; ++k) std::printf(" %d->%d", i, i ^ (1 << k));
  }
  std::printf("\n");
  for (int c = 0; c < kCauses; ++c) {
    std::printf("  %-46s ", kCauseNames[c]);
    for (int d = 0; d < sockets * kLinks; ++d) {
      if (d % kLinks >= dim) continue;
      std::printf(" %4.1f", 100.0 * causes_[d][c] / window);
    }
    std::printf("\n");
  }
  std::printf("  %-46s ", "link: idle slots");
  for (int d = 0; d < sockets * kLinks; ++d) {
    if (d % kLinks < dim) std::printf(" %4.1f", 100.0 * linkIdle_[d] / window);
  }
  std::printf("\n  %-46s ", "link: idle with a flit held");
  for (int d = 0; d < sockets * kLinks; ++d) {
    if (d % kLinks < dim) std::printf(" %4.1f", 100.0 * linkHeld_[d] / window);
  }
  std::printf("\n  %-46s ", "  of which the link's DAT credits short");
  for (int d = 0; d < sockets * kLinks; ++d) {
    if (d % kLinks < dim) std::printf(" %4.1f", 100.0 * routerCredit_[d] / window);
  }
  std::printf("\n  %-46s ", "  of which an output VC held");
  for (int d = 0; d < sockets * kLinks; ++d) {
    if (d % kLinks < dim) std::printf(" %4.1f", 100.0 * routerVcHeld_[d] / window);
  }
  std::printf("\n");

  // Directions under and over the target, side by side
  std::array<double, kCauses> under{}, over{};
  std::array<double, kPhases> underPartner{}, overPartner{}, underOwn{}, overOwn{};
  int nUnder = 0, nOver = 0;
  double underSamples = 0, overSamples = 0;
  for (int d = 0; d < sockets * kLinks; ++d) {
    if (d % kLinks >= dim) continue;
    bool low = static_cast<double>(causes_[d][kBusy]) / window < 0.85;
    auto& sum = low ? under : over;
    for (int c = 0; c < kCauses; ++c) sum[c] += 100.0 * causes_[d][c] / window;
    for (int p = 0; p < kPhases; ++p) {
      (low ? underPartner : overPartner)[p] += idlePartner_[d][p];
      (low ? underOwn : overOwn)[p] += idleOwn_[d][p];
    }
    (low ? underSamples : overSamples) += static_cast<double>(idleSamples_[d]);
    (low ? nUnder : nOver)++;
  }
  std::printf("\nProbe: mean over the %d directions under 85%% and the %d at or over, in percent of slots\n", nUnder,
              nOver);
  for (int c = 0; c < kCauses; ++c) {
    std::printf("  %-46s  %5.2f  %5.2f\n", kCauseNames[c], nUnder ? under[c] / nUnder : 0.0,
                nOver ? over[c] / nOver : 0.0);
  }
  std::printf("\nProbe: reads by phase in the slots with nothing queued (mean count, under / at or over)\n");
  std::printf("  phase                               partner reads at this home   own reads from the partner\n");
  for (int p = 0; p < kPhases; ++p) {
    std::printf("  %-34s  %7.2f %7.2f                 %7.2f %7.2f\n", kPhaseNames[p],
                underSamples ? underPartner[p] / underSamples : 0.0, overSamples ? overPartner[p] / overSamples : 0.0,
                underSamples ? underOwn[p] / underSamples : 0.0, overSamples ? overOwn[p] / overSamples : 0.0);
  }

  // Read phases of the reads completed in the window, per ordered pair
  std::printf("\nProbe: mean cycles per phase of the reads completed in the window, by requester and home\n");
  std::printf("  pair   reads  reads/cycle");
  for (int p = 0; p < kPhases; ++p) std::printf("  ph%d", p + 1);
  std::printf("  total  in flight\n");
  std::array<double, kPhases> all{};
  uint64_t allReads = 0;
  for (int r = 0; r < sockets; ++r) {
    for (int k = 0; k < dim; ++k) {
      int h = r ^ (1 << k);
      int pair = pairIndex(r, h);
      uint64_t n = phaseReads_[pair];
      if (!n) continue;
      double total = 0;
      std::printf("  %d<-%d %6llu  %11.3f", r, h, (unsigned long long)n, n / window);
      for (int p = 0; p < kPhases; ++p) {
        double mean = phaseSum_[pair][p] / n;
        total += mean;
        all[p] += phaseSum_[pair][p];
        std::printf(" %4.0f", mean);
      }
      allReads += n;
      std::printf("  %5.0f  %9.1f\n", total, total * n / window);
    }
  }
  std::printf("  phases: ");
  for (int p = 0; p < kPhases; ++p) std::printf("ph%d %s%s", p + 1, kPhaseNames[p], p + 1 < kPhases ? ", " : "\n");
  if (allReads) {
    double total = 0;
    std::printf("  all pairs:");
    for (int p = 0; p < kPhases; ++p) {
      total += all[p] / allReads;
      std::printf(" %.1f", all[p] / allReads);
    }
    std::printf(", total %.1f cycles\n", total);
  }

  // Data path occupancy per instance, and the time it stands for
  std::printf("\nProbe: lines in each part of the data path (mean over the window) and cycles by Little's law\n");
  std::printf("  inst  lines/cycle   HT memory data to msg   msg and router to link   link input to RT"
              "   RT to m_rsp    DAT waits for ejection credit, link 0 1 2\n");
  for (int i = 0; i < sockets; ++i) {
    const DirCounts& c = dir_[i];
    double n = c.cycles ? static_cast<double>(c.cycles) : 1.0;
    double rate = 0;
    for (int k = 0; k < dim; ++k) rate += static_cast<double>(phaseReads_[pairIndex(i ^ (1 << k), i)]) / window;
    double r = rate > 0 ? rate : 1.0;
    std::printf("  %4d  %11.3f   %5.1f (%5.1f cyc)     %5.1f (%5.1f cyc)      %5.1f (%5.1f cyc)  %5.1f (%5.1f cyc)  ", i,
                rate, c.homeData / n, c.homeData / n / r, c.homeOut / n, c.homeOut / n / r, c.ejection / n,
                c.ejection / n / r, c.rtLine / n, c.rtLine / n / r);
    for (int k = 0; k < dim; ++k) std::printf(" %5.1f%%", 100.0 * c.ejectStall[k] / n);
    std::printf("\n");
  }
  reportPath();

  // Directory issue and tracker channels per instance
  std::printf("\nProbe: directory issue and tracker channels per instance, in percent of cycles\n");
  std::printf("  inst  issued  victim  sweep  same-set  bank-wr  other  empty-wanted  (bank-skip)  want-mean  entries"
              "  peak  mreq-st  htreq-st  htdat-st  rtdat-st  sreq-st\n");
  for (int i = 0; i < sockets; ++i) {
    const DirCounts& c = dir_[i];
    double n = c.cycles ? static_cast<double>(c.cycles) : 1.0;
    std::printf("  %4d  %6.1f  %6.2f  %5.2f  %8.2f  %7.2f  %5.2f  %12.2f  %11.2f  %9.2f  %7.1f  %4llu  %7.2f  %8.2f"
                "  %8.2f  %8.2f  %7.2f\n",
                i, 100.0 * c.fired / n, 100.0 * c.held / n, 100.0 * c.sweep / n, 100.0 * c.sameSet / n,
                100.0 * c.bankWrite / n, 100.0 * c.refusedOther / n, 100.0 * c.emptyWanted / n,
                100.0 * c.emptyBankBusy / n, c.wanting / n, c.entries / n, (unsigned long long)c.entriesPeak,
                100.0 * c.mreqStalled / n, 100.0 * c.htReqStalled / n, 100.0 * c.htDatStalled / n,
                100.0 * c.rtDatStalled / n, 100.0 * c.sreqStalled / n);
  }
}

}  // namespace glc
