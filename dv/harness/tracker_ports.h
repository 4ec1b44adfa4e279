// Request allocation and snoop intake at each requester tracker's ports
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "../ref/ref_model.h"
#include "symbols.h"
#include "verilated.h"

namespace glc {

class TrackerPorts {
 public:
  explicit TrackerPorts(RefModel& ref) : ref_(ref) {}
  bool attach(VerilatedContext& context, int sockets, std::string* error);
  bool attached() const { return !ports_.empty(); }

  // Transfers on sp_rt_req and msg_rt_snp, before the clock edge
  void sample(uint64_t cycle);
  void reset() {
    allocated_.clear();
    snoopTaken_.clear();
  }

  // Last cycle in which the tracker of the socket allocated a request or
  // took a SnpInv for the line, 0 if never
  uint64_t allocatedAt(int socket, uint64_t line) const { return last(allocated_, socket, line); }
  uint64_t snoopTakenAt(int socket, uint64_t line) const { return last(snoopTaken_, socket, line); }

 private:
  struct Ports {
    SymbolSignal reqValid, reqReady, reqOp, reqAddr, snpValid, snpReady, snpOp, snpAddr;
  };
  using Seen = std::map<std::pair<int, uint64_t>, uint64_t>;

  static uint64_t last(const Seen& seen, int socket, uint64_t line) {
    auto it = seen.find({socket, line});
    return it == seen.end() ? 0 : it->second;
  }

  RefModel& ref_;
  std::vector<Ports> ports_;
  Seen allocated_, snoopTaken_;
};

}  // namespace glc
