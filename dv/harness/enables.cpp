// Clock enables of one instance, read from the symbol table
#include "enables.h"

#include <cstring>

#ifndef GLC_NETLIST
#include "verilated_syms.h"
#endif

namespace glc {

// The shallowest scope of the instance that holds the signal wins, so a
// signal that is also a port further down is read where it is driven
bool EnableProbe::find(const Scopes& scopes, const std::string& instance, const char* signal, Source* source,
                       std::string* error) {
#ifdef GLC_NETLIST
  (void)scopes;
  (void)instance;
  (void)source;
  *error = std::string(signal) + ": a netlist build has no symbol table";
  return false;
#else
  size_t depth = 0;
  const VerilatedVar* best = nullptr;
  for (const auto& scope : scopes) {
    const VerilatedVar* var = scope.second->varFind(signal);
    if (!var) continue;
    if (best && scope.first >= depth) continue;
    best = var;
    depth = scope.first;
  }
  if (!best || best->udims() != 0) {
    *error = std::string(signal) + " is not in the symbol table of " + instance + " as a packed signal";
    return false;
  }
  source->data = best->datap();
  source->bits = static_cast<int>(best->entBits());
  return true;
#endif
}

bool EnableProbe::attach(VerilatedContext& context, const std::string& instance, std::string* error) {
  // The scopes of the instance, gathered once for every signal
  Scopes scopes;
#ifndef GLC_NETLIST
  std::string prefix = instance + ".";
  for (const auto& scope : *context.scopeNameMap()) {
    if (std::strncmp(scope.first, prefix.c_str(), prefix.size()) == 0) {
      scopes.push_back({std::strlen(scope.first), scope.second});
    }
  }
#else
  (void)context;
#endif
  sources_.assign(kEnableCount, Source());
  busy_.assign(kEnableCount, Source());
  for (int row = 0; row < kEnableCount; ++row) {
    if (!enableAssigned(row)) continue;
    const EnableRow& entry = kEnableRows[row];
    if (!find(scopes, instance, entry.signal, &sources_[row], error)) return false;
    if (entry.bit >= sources_[row].bits) {
      *error = std::string(entry.signal) + " of " + instance + " has no bit " + std::to_string(entry.bit);
      return false;
    }
    sources_[row].bit = entry.bit;
    if (entry.busy[0] == 0) continue;
    if (!find(scopes, instance, entry.busy, &busy_[row], error)) return false;
    if (busy_[row].bits % kBanksPerTracker) {
      *error = std::string(entry.busy) + " of " + instance + " does not split into " +
               std::to_string(kBanksPerTracker) + " banks";
      return false;
    }
    busy_[row].bit = entry.bit;
  }
  return true;
}

bool EnableProbe::bitOf(const Source& source, int bit) {
  if (source.bits <= 8) return (*static_cast<const uint8_t*>(source.data) >> bit) & 1;
  if (source.bits <= 16) return (*static_cast<const uint16_t*>(source.data) >> bit) & 1;
  if (source.bits <= 32) return (*static_cast<const uint32_t*>(source.data) >> bit) & 1;
  if (source.bits <= 64) return (*static_cast<const uint64_t*>(source.data) >> bit) & 1;
  return (static_cast<const uint32_t*>(source.data)[bit / 32] >> (bit % 32)) & 1;
}

uint64_t EnableProbe::sample(uint64_t* raw) const {
  uint64_t bits = 0;
  for (int row = 0; row < static_cast<int>(sources_.size()); ++row) {
    if (sources_[row].data && bitOf(sources_[row], sources_[row].bit)) bits |= uint64_t(1) << row;
  }
  if (raw) *raw = bits;
  uint64_t counted = 0;
  for (int row = 0; row < static_cast<int>(sources_.size()); ++row) {
    int under = kEnableRows[row].under;
    bool on = (bits >> row) & 1;
    if (under >= 0) on = on && ((bits >> under) & 1);
    if (on) counted |= uint64_t(1) << row;
  }
  return counted;
}

uint64_t EnableProbe::busyBanks() const {
  uint64_t banks = 0;
  for (int row = 0; row < static_cast<int>(busy_.size()); ++row) {
    const Source& source = busy_[row];
    if (!source.data) continue;
    int entries = source.bits / kBanksPerTracker;
    if (source.bits > 64 && entries % 32 == 0) {
      const uint32_t* words = static_cast<const uint32_t*>(source.data) + source.bit * entries / 32;
      for (int w = 0; w < entries / 32; ++w) {
        if (words[w]) {
          banks |= uint64_t(1) << row;
          break;
        }
      }
      continue;
    }
    for (int entry = source.bit * entries; entry < (source.bit + 1) * entries; ++entry) {
      if (bitOf(source, entry)) {
        banks |= uint64_t(1) << row;
        break;
      }
    }
  }
  return banks;
}

}  // namespace glc
