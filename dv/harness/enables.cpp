// Clock enables of one instance, read from the symbol table
#include "enables.h"

#include "verilated_syms.h"

namespace glc {

// The shallowest scope of the instance that holds the signal wins, so a
// signal that is also a port further down is read where it is driven
bool EnableProbe::attach(VerilatedContext& context, const std::string& instance, std::string* error) {
  const VerilatedScopeNameMap* scopes = context.scopeNameMap();
  std::string prefix = instance + ".";
  sources_.assign(kEnableCount, Source());
  for (int row = 0; row < kEnableCount; ++row) {
    if (!enableAssigned(row)) continue;
    const EnableRow& entry = kEnableRows[row];
    std::string found;
    const VerilatedVar* best = nullptr;
    for (const auto& scope : *scopes) {
      const std::string& name = scope.first;
      if (name.compare(0, prefix.size(), prefix) != 0) continue;
      const VerilatedVar* var = scope.second->varFind(entry.signal);
      if (!var) continue;
      if (best && name.size() >= found.size()) continue;
      best = var;
      found = name;
    }
    if (!best) {
      *error = std::string("enable ") + entry.signal + " of UNIT" + std::to_string(entry.counter) + "_EN is not in the " +
               "symbol table of " + instance;
      return false;
    }
    int bits = static_cast<int>(best->entBits());
    if (best->udims() != 0 || entry.bit >= bits) {
      *error = std::string("enable ") + found + "." + entry.signal + " has no bit " + std::to_string(entry.bit);
      return false;
    }
    sources_[row].data = best->datap();
    sources_[row].bits = bits;
    sources_[row].bit = entry.bit;
  }
  return true;
}

uint64_t EnableProbe::sample() const {
  uint64_t enables = 0;
  for (int row = 0; row < static_cast<int>(sources_.size()); ++row) {
    const Source& source = sources_[row];
    if (!source.data) continue;
    bool on;
    if (source.bits <= 8) {
      on = (*static_cast<const uint8_t*>(source.data) >> source.bit) & 1;
    } else if (source.bits <= 16) {
      on = (*static_cast<const uint16_t*>(source.data) >> source.bit) & 1;
    } else if (source.bits <= 32) {
      on = (*static_cast<const uint32_t*>(source.data) >> source.bit) & 1;
    } else if (source.bits <= 64) {
      on = (*static_cast<const uint64_t*>(source.data) >> source.bit) & 1;
    } else {
      on = (static_cast<const uint32_t*>(source.data)[source.bit / 32] >> (source.bit % 32)) & 1;
    }
    if (on) enables |= uint64_t(1) << row;
  }
  return enables;
}

}  // namespace glc
