// Functional cover points of the plane
#pragma once

#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "common.h"
#include "symbols.h"
#include "verilated.h"

class Vglc_top;

namespace glc {

class FunctionalCoverage {
 public:
  FunctionalCoverage();

  // Internal strobes of the push engine and the power manager, found in the
  // symbol table of every instance
  bool attach(VerilatedContext& context, int sockets, std::string* error);

  // Socket port transfers and internal strobes, before the clock edge
  void sample(int socket, const Vglc_top& top, uint64_t cycle);
  // Requests, snoops and armed lines in flight are forgotten at a plane reset
  void reset();
  // Every flit on the wire. A sent flit is fresh when it is new payload, a
  // received one is taken when it arrived good and in order. sent is the
  // flit as it left its sender, before any bit error.
  void transmitted(int socket, int link, const Flit& flit, bool fresh);
  void received(int socket, int link, const Flit& flit, const Flit& sent, bool taken, bool crcGood);

  void report() const;
  // One line per bin, name and count, into GLC_COVERAGE_DIR when it is set
  void write() const;

 private:
  struct Strobes {
    SymbolSignal armValid, armAddr, issueValid, issueReady, issueAddr, killValid, killAddr, quiesce, instIdle;
    SymbolSignal victimValid, victimAddr;
    bool quiesceBefore = false;
  };

  int bin(const std::string& name);
  void hit(int index) { counts_[index]++; }

  std::vector<std::string> names_;
  std::vector<uint64_t> counts_;
  std::map<std::string, int> index_;

  // Message bins by class and opcode, [sends 0 or takes 1][class][op]
  int message_[2][4][8];
  int sreq_[4], ssnp_[2], srsp_[6], mreq_[3], msnp_[2], mrsp_[8];
  int pushMeetsRead_, pushMeetsOwn_, reownDowngrade_, backInvArmed_;
  int grantOwedSeveral_, quiesceArmed_, pushAtIdle_;
  int replay_, crcDataSecond_, retrain_, standbyEntered_, standbyRefused_, wake_, wakeCrossing_, commandLost_;
  int detour_[kLinks];
  int consultMeetsOwn_, snoopInvPushed_, ownershipWithPushed_, ownMeetsDirty_, threeLinks_, bothLanesIn_,
      bothLanesOut_, snoopMeetsWriteBack_, upgradeMeetsSnoopInv_;

  std::vector<Strobes> strobes_;
  // Open requests by requester and tag, with their line and opcode
  std::map<std::pair<int, int>, std::pair<uint64_t, int>> open_;
  // Snoops to a socket and its answers, on the link, by socket and line
  std::map<std::pair<int, uint64_t>, int> snoopsOnLink_;
  std::map<std::pair<int, uint64_t>, int> answersOnLink_;
  // Retry not yet answered by CreditGrant, by requester and home
  std::map<std::pair<int, int>, int> owed_;
  // Armed push lines by instance
  std::vector<std::set<uint64_t>> armed_;
  // Lines with a pushed copy at a consumer, by consumer and line
  std::set<std::pair<int, uint64_t>> pushed_;
  // Consults and WriteBacks open at each socket port, by socket and tag
  std::map<std::pair<int, int>, uint64_t> consults_, writeBacks_;
  // Links that carried a message of the socket's own since the last sample
  std::vector<unsigned> ownLinks_;
  // Per lane: up once a payload flit went out, and the last command sent
  std::vector<std::vector<bool>> up_;
  std::vector<std::vector<int>> lastCommand_;
  // A netlist build never attaches, so the port-level rows of a socket are
  // made on its first event
  void track(int socket);
};

}  // namespace glc
