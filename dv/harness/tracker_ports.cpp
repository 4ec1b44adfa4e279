// Request allocation and snoop intake at each requester tracker's ports
#include "tracker_ports.h"

#include <cstring>

#ifndef GLC_NETLIST
#include "verilated_syms.h"
#endif

namespace glc {

uint64_t TrackerPorts::value(const Signal& signal) {
  if (signal.bits <= 8) return *static_cast<const uint8_t*>(signal.data);
  if (signal.bits <= 16) return *static_cast<const uint16_t*>(signal.data);
  if (signal.bits <= 32) return *static_cast<const uint32_t*>(signal.data);
  return *static_cast<const uint64_t*>(signal.data);
}

bool TrackerPorts::attach(VerilatedContext& context, int sockets, std::string* error) {
#ifdef GLC_NETLIST
  (void)context;
  (void)sockets;
  *error = "a netlist build has no symbol table";
  return false;
#else
  std::vector<Ports> found(sockets);
  for (int i = 0; i < sockets; ++i) {
    std::string prefix = "socket" + std::to_string(i) + ".";
    auto find = [&](const char* name, Signal* signal) {
      size_t depth = std::string::npos;
      for (const auto& scope : *context.scopeNameMap()) {
        size_t length = std::strlen(scope.first);
        if (std::strncmp(scope.first, prefix.c_str(), prefix.size()) != 0 || length >= depth) continue;
        const VerilatedVar* var = scope.second->varFind(name);
        if (!var) continue;
        depth = length;
        signal->data = var->datap();
        signal->bits = static_cast<int>(var->entBits());
      }
      if (!signal->data) *error = std::string(name) + " is not in the symbol table of socket " + std::to_string(i);
      return signal->data != nullptr;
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
#endif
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
