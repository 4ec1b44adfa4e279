// Directory contents of one instance, read from its RAM models
#include "directory.h"

#include <cctype>
#include <cstring>

#ifndef GLC_NETLIST
#include "verilated_syms.h"
#endif

namespace glc {

bool DirectoryView::attach(VerilatedContext& context, const std::string& instance, std::string* error) {
#ifdef GLC_NETLIST
  (void)context;
  *error = "directory of " + instance + ": a netlist build has no symbol table";
  return false;
#else
  const VerilatedScopeNameMap* scopes = context.scopeNameMap();
  std::string prefix = instance + ".";
  int found = 0;
  for (const auto& entry : *scopes) {
    std::string name = entry.first;
    if (name.compare(0, prefix.size(), prefix) != 0 || name.find(".u_dir.") == std::string::npos) continue;
    VerilatedVar* var = entry.second->varFind("mem_reg");
    if (!var) continue;
    size_t at = name.find("g_bank");
    if (at == std::string::npos) continue;
    while (at < name.size() && !isdigit(static_cast<unsigned char>(name[at]))) ++at;
    int bank = at < name.size() ? name[at] - '0' : -1;
    if (bank < 0 || bank >= kBanks || banks_[bank]) continue;
    int words = (static_cast<int>(var->entBits()) + 31) / 32;
    if (var->entBits() != kWays * kEntryBits || var->udims() != 1 ||
        var->unpackedRanges()[0].elements() != kRows) {
      *error = "directory RAM " + name + " is not 512 rows of 16 ways of 39 bits";
      return false;
    }
    rowWords_ = words;
    banks_[bank] = static_cast<const uint32_t*>(var->datap());
    ++found;
  }
  if (found != kBanks) {
    *error = "found " + std::to_string(found) + " of the 4 directory RAM banks of " + instance +
             " in the symbol table";
    return false;
  }
  return true;
#endif
}

int DirectoryView::lookup(uint64_t line, DirEntry* result) const {
  unsigned set = static_cast<unsigned>(line >> 1) & ((1u << kSetBits) - 1);
  uint64_t tag = line >> (kSetBits + 1);
  const uint32_t* row = banks_[set & (kBanks - 1)] + static_cast<size_t>(set >> 2) * rowWords_;
  int matches = 0;
  for (int way = 0; way < kWays; ++way) {
    int lsb = way * kEntryBits;
    int word = lsb / 32;
    unsigned __int128 window = 0;
    for (int k = 0; k < 3 && word + k < rowWords_; ++k) {
      window |= static_cast<unsigned __int128>(row[word + k]) << (32 * k);
    }
    uint64_t bits = static_cast<uint64_t>(window >> (lsb % 32)) & ((uint64_t{1} << kEntryBits) - 1);
    DirEntry entry;
    entry.conf = static_cast<int>(bits & 3);
    entry.reader = static_cast<int>((bits >> 2) & 7);
    entry.writer = static_cast<int>((bits >> 5) & 7);
    entry.vector = static_cast<unsigned>((bits >> 8) & 0xff);
    entry.owned = (bits >> 16) & 1;
    uint64_t entryTag = bits >> 17;
    // Owned with an empty vector is the pattern of an unused way
    if (entry.owned && !entry.vector) continue;
    if (entryTag != tag) continue;
    if (!matches) *result = entry;
    ++matches;
  }
  return matches;
}

}  // namespace glc
