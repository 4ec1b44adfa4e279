// Request allocation and snoop intake at each requester tracker's ports
#include "tracker_ports.h"

namespace glc {

bool TrackerPorts::attach(VerilatedContext& context, int sockets, std::string* error) {
  std::vector<Ports> found(sockets);
  for (int i = 0; i < sockets; ++i) {
    auto find = [&](const char* name, SymbolSignal* signal) {
      return findSocketSignal(context, i, name, signal, error);
    };
    Ports& p = found[i];
    if (!find("sp_rt_req_valid", &p.reqValid) || !find("sp_rt_req_ready", &p.reqReady) ||
        !find("sp_rt_req_op", &p.reqOp) || !find("sp_rt_req_addr", &p.reqAddr) ||
        !find("msg_rt_snp_valid", &p.snpValid) || !find("msg_rt_snp_ready", &p.snpReady) ||
        !find("msg_rt_snp_op", &p.snpOp) || !find("msg_rt_snp_addr", &p.snpAddr)) {
      return false;
    }
  }
  ports_ = found;
  ref_.seeTrackers(true);
  return true;
}

void TrackerPorts::sample(uint64_t cycle) {
  for (int i = 0; i < static_cast<int>(ports_.size()); ++i) {
    const Ports& p = ports_[i];
    if (value(p.reqValid) && value(p.reqReady)) {
      uint64_t line = value(p.reqAddr);
      allocated_[{i, line}] = cycle;
      ref_.requestAllocated(cycle, i, static_cast<int>(value(p.reqOp)), line);
    }
    if (value(p.snpValid) && value(p.snpReady) && value(p.snpOp) == kOpSnpInv) {
      uint64_t line = value(p.snpAddr);
      snoopTaken_[{i, line}] = cycle;
      ref_.snoopReachedTracker(cycle, i, line);
    }
  }
}

}  // namespace glc
