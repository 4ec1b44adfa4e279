// Functional cover points: message types per unit, races and link events
#include "fcover.h"

#include <unistd.h>

#include <cstdlib>

#include "Vglc_top.h"

namespace glc {

namespace {

const char* const kReqNames[8] = {"RdShared", "RdOwn", "Upgrade", nullptr, nullptr, nullptr, nullptr, nullptr};
const char* const kSnpNames[8] = {"SnpShared", "SnpInv", nullptr, nullptr, nullptr, nullptr, nullptr, nullptr};
const char* const kRspNames[8] = {"SnpRsp", "CompAck", "PushAck", "CompUpgrade", "WbAck", "Retry", "CreditGrant",
                                  "ErrRsp"};
const char* const kDatNames[8] = {"DataS", "DataM", "SnpRspData", "WriteBack", "PushData", nullptr, nullptr, nullptr};
const char* const* const kOpNames[4] = {kReqNames, kSnpNames, kRspNames, kDatNames};

// The unit that starts each message: requester tracker or home tracker
bool fromRequester(int cls, int op) {
  switch (cls) {
    case kClassReq:
      return true;
    case kClassSnp:
      return false;
    case kClassRsp:
      return op == kOpSnpRsp || op == kOpCompAck || op == kOpPushAck;
    default:
      return op == kOpSnpRspData || op == 3;
  }
}

enum Command { kCmdNone = 0, kCmdReplay, kCmdStbyReq, kCmdStbyAck, kCmdStbyNak, kCmdAwake, kCmdInit, kCmdInitAck };

int command(const Flit& flit) { return static_cast<int>(flit.bits(kCtrlLsb + 2, 3)); }
int routeSet(const Flit& flit) { return static_cast<int>(flit.bits(kHdrLsb + 8, 1)); }

const char* const kSreqPort[4] = {"RdShared", "RdOwn", "Upgrade", "WriteBack"};
const char* const kSsnpPort[2] = {"ConsultShared", "ConsultOwn"};
const char* const kSrspPort[6] = {"SnpI", "SnpS", "SnpIData", "SnpSData", "MemWrDone", "MemRdDone"};
const char* const kMreqPort[3] = {"RdShared", "RdOwn", "Wr"};
const char* const kMsnpPort[2] = {"SnpShared", "SnpInv"};
const char* const kMrspPort[8] = {"GrantS",     "GrantM",      "UpgradeDone", "WbDone",
                                  "ReqError",   "ConsultDone", "ConsultData", "ConsultError"};

}  // namespace

FunctionalCoverage::FunctionalCoverage() {
  for (int way = 0; way < 2; ++way) {
    for (int cls = 0; cls < 4; ++cls) {
      for (int op = 0; op < 8; ++op) {
        message_[way][cls][op] = -1;
        const char* name = kOpNames[cls][op];
        if (!name) continue;
        bool requester = fromRequester(cls, op);
        std::string unit = (way == 0) == requester ? "rt" : "ht";
        message_[way][cls][op] = bin(unit + (way == 0 ? ".sends." : ".takes.") + name);
      }
    }
  }
  for (int op = 0; op < 4; ++op) sreq_[op] = bin(std::string("sp.s_req.") + kSreqPort[op]);
  for (int op = 0; op < 2; ++op) ssnp_[op] = bin(std::string("sp.s_snp.") + kSsnpPort[op]);
  for (int op = 0; op < 6; ++op) srsp_[op] = bin(std::string("sp.s_rsp.") + kSrspPort[op]);
  for (int op = 0; op < 3; ++op) mreq_[op] = bin(std::string("sp.m_req.") + kMreqPort[op]);
  for (int op = 0; op < 2; ++op) msnp_[op] = bin(std::string("sp.m_snp.") + kMsnpPort[op]);
  for (int op = 0; op < 8; ++op) mrsp_[op] = bin(std::string("sp.m_rsp.") + kMrspPort[op]);

  pushMeetsRead_ = bin("race.push_meets_own_read");
  pushMeetsOwn_ = bin("race.push_meets_own_ownership_request");
  reownDowngrade_ = bin("race.reown_while_downgrade_on_link");
  backInvArmed_ = bin("race.back_invalidation_of_armed_line");
  grantOwedSeveral_ = bin("race.credit_grant_with_several_owed");
  quiesceArmed_ = bin("race.quiesce_with_armed_push");
  pushAtIdle_ = bin("race.push_offered_at_instance_idle");
  replay_ = bin("link.replay_request");
  crcDataSecond_ = bin("link.crc_error_second_data_flit");
  commandLost_ = bin("link.crc_error_standby_or_wake_command");
  retrain_ = bin("link.retrain");
  standbyEntered_ = bin("link.standby_accepted");
  standbyRefused_ = bin("link.standby_refused");
  wake_ = bin("link.awake_answer");
  wakeCrossing_ = bin("link.wake_during_standby_handshake");
  for (int k = 0; k < kLinks; ++k) detour_[k] = bin("route.set1_dimension" + std::to_string(k));
  consultMeetsOwn_ = bin("dr1.remote_rdown_meets_open_consult");
  snoopInvPushed_ = bin("dr2.snoop_inv_of_pushed_line");
  ownershipWithPushed_ = bin("dr3.ownership_request_with_pushed_copy");
  ownMeetsDirty_ = bin("dr4.rdown_meets_dirty_owner");
  threeLinks_ = bin("dr9.own_messages_on_three_links_in_one_cycle");
  bothLanesIn_ = bin("dr11.s_dat_both_lanes_in_one_cycle");
  bothLanesOut_ = bin("dr11.m_dat_both_lanes_in_one_cycle");
  snoopMeetsWriteBack_ = bin("r1.snoop_meets_own_writeback");
  upgradeMeetsSnoopInv_ = bin("r2.upgrade_meets_snoop_inv");
}

int FunctionalCoverage::bin(const std::string& name) {
  int index = static_cast<int>(names_.size());
  names_.push_back(name);
  counts_.push_back(0);
  index_[name] = index;
  return index;
}

bool FunctionalCoverage::attach(VerilatedContext& context, int sockets, std::string* error) {
  strobes_.assign(sockets, Strobes());
  armed_.assign(sockets, {});
  up_.assign(sockets, std::vector<bool>(kLinks, false));
  ownLinks_.assign(sockets, 0);
  lastCommand_.assign(sockets, std::vector<int>(kLinks, kCmdNone));
  for (int i = 0; i < sockets; ++i) {
    auto find = [&](const char* name, SymbolSignal* signal) {
      return findSocketSignal(context, i, name, signal, error);
    };
    Strobes& s = strobes_[i];
    if (!find("dir_push_arm_valid", &s.armValid) || !find("dir_push_arm_addr", &s.armAddr) ||
        !find("push_ht_req_valid", &s.issueValid) || !find("push_ht_req_ready", &s.issueReady) ||
        !find("push_ht_req_addr", &s.issueAddr) || !find("ht_push_kill_valid", &s.killValid) ||
        !find("ht_push_kill_addr", &s.killAddr) || !find("pm_quiesce", &s.quiesce) ||
        !find("pm_inst_idle", &s.instIdle) || !find("victim_valid", &s.victimValid) ||
        !find("victim_addr", &s.victimAddr)) {
      return false;
    }
  }
  return true;
}

void FunctionalCoverage::reset() {
  open_.clear();
  snoopsOnLink_.clear();
  answersOnLink_.clear();
  owed_.clear();
  pushed_.clear();
  consults_.clear();
  writeBacks_.clear();
  for (auto& mask : ownLinks_) mask = 0;
  for (auto& lines : armed_) lines.clear();
  for (auto& lanes : up_) lanes.assign(kLinks, false);
  for (auto& lanes : lastCommand_) lanes.assign(kLinks, kCmdNone);
  for (auto& s : strobes_) s.quiesceBefore = false;
}

void FunctionalCoverage::track(int socket) {
  size_t count = static_cast<size_t>(socket) + 1;
  if (lastCommand_.size() >= count) return;
  up_.resize(count, std::vector<bool>(kLinks, false));
  ownLinks_.resize(count, 0);
  lastCommand_.resize(count, std::vector<int>(kLinks, kCmdNone));
}

void FunctionalCoverage::sample(int socket, const Vglc_top& t, uint64_t) {
  track(socket);
  // Socket port transfers
  if (t.s_req_valid && t.s_req_ready) {
    hit(sreq_[t.s_req_op & 3]);
    if (t.s_req_op == kSreqWriteBack) writeBacks_[{socket, t.s_req_tag}] = t.s_req_addr;
  }
  if (t.s_snp_valid && t.s_snp_ready) {
    hit(ssnp_[t.s_snp_op & 1]);
    consults_[{socket, t.s_snp_tag}] = t.s_snp_addr;
  }
  if (t.s_rsp_valid && t.s_rsp_ready && t.s_rsp_op < 6) hit(srsp_[t.s_rsp_op]);
  if (t.m_req_valid && t.m_req_ready && t.m_req_op < 3) hit(mreq_[t.m_req_op]);
  if (t.m_snp_valid && t.m_snp_ready) {
    hit(msnp_[t.m_snp_op & 1]);
    for (auto it = writeBacks_.lower_bound({socket, 0}); it != writeBacks_.end() && it->first.first == socket; ++it) {
      if (it->second == t.m_snp_addr) hit(snoopMeetsWriteBack_);
    }
  }
  if (t.m_rsp_valid && t.m_rsp_ready) {
    int op = t.m_rsp_op & 7;
    hit(mrsp_[op]);
    if (op == kWbDone) writeBacks_.erase({socket, t.m_rsp_tag});
    if (op == kConsultDone || op == kConsultData || op == kConsultError) consults_.erase({socket, t.m_rsp_tag});
  }
  if (t.s_dat0_valid && t.s_dat0_ready && t.s_dat1_valid && t.s_dat1_ready) hit(bothLanesIn_);
  if (t.m_dat0_valid && t.m_dat0_ready && t.m_dat1_valid && t.m_dat1_ready) hit(bothLanesOut_);
  if (ownLinks_.size() > static_cast<size_t>(socket)) {
    if (ownLinks_[socket] == (1u << kLinks) - 1) hit(threeLinks_);
    ownLinks_[socket] = 0;
  }

  // A lane that went to sleep has finished its handshake
  for (int k = 0; k < kLinks; ++k) {
    if ((t.phy_sleep >> k) & 1) lastCommand_[socket][k] = kCmdNone;
  }

  // Retrain, seen at the transmit pins, because a flit sent into a cut
  // cable never reaches the PHY model's hooks
  for (int k = 0; k < kLinks; ++k) {
    if (!((t.phy_tx_valid >> k) & 1)) continue;
    uint32_t control = t.phy_tx_flit[k * kFlitWords + kCtrlLsb / 32];
    int kind = static_cast<int>(control & 3), cmd = static_cast<int>((control >> 2) & 7);
    if (kind == kKindPayload) up_[socket][k] = true;
    if (kind == kKindIdle && cmd == kCmdInit && up_[socket][k]) {
      hit(retrain_);
      up_[socket][k] = false;
    }
  }

  // Armed lines of the push engine
  if (strobes_.empty()) return;
  Strobes& s = strobes_[socket];
  std::set<uint64_t>& armed = armed_[socket];
  if (value(s.victimValid) && armed.count(value(s.victimAddr))) hit(backInvArmed_);
  bool quiesce = value(s.quiesce) != 0;
  if (quiesce && !s.quiesceBefore && !armed.empty()) hit(quiesceArmed_);
  s.quiesceBefore = quiesce;
  if (quiesce) armed.clear();
  if (value(s.issueValid) && value(s.instIdle)) hit(pushAtIdle_);
  if (value(s.killValid)) armed.erase(value(s.killAddr));
  if (value(s.issueValid) && value(s.issueReady)) armed.erase(value(s.issueAddr));
  if (value(s.armValid)) armed.insert(value(s.armAddr));
}

void FunctionalCoverage::transmitted(int socket, int link, const Flit& flit, bool fresh) {
  track(socket);
  if (flit.kind() != kKindPayload) {
    int cmd = command(flit);
    int& last = lastCommand_[socket][link];
    switch (cmd) {
      case kCmdReplay:
        hit(replay_);
        break;
      case kCmdStbyAck:
        hit(standbyEntered_);
        break;
      case kCmdStbyNak:
        hit(standbyRefused_);
        break;
      case kCmdAwake:
        hit(wake_);
        if (last == kCmdStbyReq || last == kCmdStbyAck) hit(wakeCrossing_);
        break;
      default:
        break;
    }
    if (cmd == kCmdStbyReq || cmd == kCmdStbyAck || cmd == kCmdAwake) last = cmd;
    return;
  }
  if (!fresh || flit.pos() != 0) return;
  if (routeSet(flit)) hit(detour_[link]);
  if (flit.src() != socket) return;

  ownLinks_[socket] |= 1u << link;
  int cls = flit.msgClass(), op = flit.op();
  if (message_[0][cls][op] >= 0) hit(message_[0][cls][op]);
  uint64_t addr = flit.addr();
  if (cls == kClassRsp && op == kOpPushAck && !(flit.flags() & kFlagKept)) pushed_.erase({socket, addr});
  if (cls == kClassReq) {
    open_[{socket, flit.tag()}] = {addr, op};
    if (op != kOpRdShared && pushed_.erase({socket, addr})) hit(ownershipWithPushed_);
    if ((op == kOpRdOwn || op == kOpUpgrade) &&
        (snoopsOnLink_[{socket, addr}] > 0 || answersOnLink_[{socket, addr}] > 0)) {
      hit(reownDowngrade_);
    }
  } else if (cls == kClassSnp && op == kOpSnpShared) {
    snoopsOnLink_[{flit.dest(), addr}]++;
  } else if ((cls == kClassRsp && op == kOpSnpRsp) || (cls == kClassDat && op == kOpSnpRspData)) {
    answersOnLink_[{socket, addr}]++;
  }
}

void FunctionalCoverage::received(int socket, int, const Flit& flit, const Flit& sent, bool taken, bool crcGood) {
  if (!crcGood) {
    if (sent.kind() == kKindPayload && sent.msgClass() == kClassDat && sent.pos() == 1) hit(crcDataSecond_);
    int cmd = command(sent);
    if (sent.kind() == kKindIdle && cmd >= kCmdStbyReq && cmd <= kCmdAwake) hit(commandLost_);
    return;
  }
  if (!taken || flit.kind() != kKindPayload || flit.pos() != 0 || flit.dest() != socket) return;

  int cls = flit.msgClass(), op = flit.op();
  if (message_[1][cls][op] >= 0) hit(message_[1][cls][op]);
  uint64_t addr = flit.addr();
  auto down = [](std::map<std::pair<int, uint64_t>, int>& counts, std::pair<int, uint64_t> key) {
    auto found = counts.find(key);
    if (found != counts.end() && --found->second <= 0) counts.erase(found);
  };
  if (cls == kClassSnp && op == kOpSnpInv) {
    if (pushed_.erase({socket, addr})) hit(snoopInvPushed_);
    for (auto it = open_.lower_bound({socket, 0}); it != open_.end() && it->first.first == socket; ++it) {
      if (it->second.first == addr && it->second.second == kOpUpgrade) hit(upgradeMeetsSnoopInv_);
    }
  } else if (cls == kClassReq && op == kOpRdOwn) {
    for (auto it = consults_.lower_bound({socket, 0}); it != consults_.end() && it->first.first == socket; ++it) {
      if (it->second == addr) hit(consultMeetsOwn_);
    }
  }
  if (cls == kClassDat && op == kOpSnpRspData) {
    for (const auto& request : open_) {
      if (request.second.first == addr && request.second.second == kOpRdOwn && request.first.first != flit.src()) {
        hit(ownMeetsDirty_);
      }
    }
  }
  if (cls == kClassSnp && op == kOpSnpShared) {
    down(snoopsOnLink_, {socket, addr});
  } else if ((cls == kClassRsp && op == kOpSnpRsp) || (cls == kClassDat && op == kOpSnpRspData)) {
    down(answersOnLink_, {flit.src(), addr});
  } else if ((cls == kClassDat && (op == kOpDataS || op == kOpDataM)) ||
             (cls == kClassRsp && (op == 3 || op == 7))) {
    open_.erase({socket, flit.tag()});
  } else if (cls == kClassRsp && op == kOpRetry) {
    owed_[{socket, flit.src()}]++;
  } else if (cls == kClassRsp && op == kOpCreditGrant) {
    int& owed = owed_[{socket, flit.src()}];
    if (owed >= 2) hit(grantOwedSeveral_);
    if (owed > 0) owed--;
  } else if (cls == kClassDat && op == kOpPushData) {
    pushed_.insert({socket, addr});
    for (auto it = open_.lower_bound({socket, 0}); it != open_.end() && it->first.first == socket; ++it) {
      if (it->second.first != addr) continue;
      hit(it->second.second == kOpRdShared ? pushMeetsRead_ : pushMeetsOwn_);
    }
  }
}

void FunctionalCoverage::report() const {
  std::printf("\nFunctional cover points (this run)\n");
  for (size_t b = 0; b < names_.size(); ++b) {
    std::printf("  %-46s %10llu\n", names_[b].c_str(), (unsigned long long)counts_[b]);
  }
}

void FunctionalCoverage::write() const {
  const char* dir = std::getenv("GLC_COVERAGE_DIR");
  if (!dir || !*dir) return;
  static int dumps = 0;
  std::string name = std::string(dir) + "/func-" + std::to_string(getpid()) + "-" + std::to_string(dumps++) + ".txt";
  FILE* out = std::fopen(name.c_str(), "w");
  if (!out) {
    std::fprintf(stderr, "glc_harness: cannot write %s\n", name.c_str());
    return;
  }
  for (size_t b = 0; b < names_.size(); ++b) std::fprintf(out, "%s %llu\n", names_[b].c_str(), (unsigned long long)counts_[b]);
  std::fclose(out);
}

}  // namespace glc
