// Directory contents of one instance, read from its RAM models
#pragma once

#include <cstdint>
#include <string>

#include "Vglc_top.h"
#include "verilated.h"

namespace glc {

struct DirEntry {
  int conf = 0;
  int reader = 0;
  int writer = 0;
  unsigned vector = 0;
  bool owned = false;
};

// Entry layout from the microarchitecture's Directory section: 39 bits per
// way (conf, reader, writer, vector, owned, tag from bit 0 up), way w in
// bits 39w+38 to 39w of a row, four banks picked by set index bits [1:0]
class DirectoryView {
 public:
  static constexpr int kWays = 16;
  static constexpr int kEntryBits = 39;
  static constexpr int kSetBits = 11;
  static constexpr int kBanks = 4;
  static constexpr int kRows = 512;
  static constexpr int kRowBytes = (kWays * kEntryBits + 31) / 32 * 4;

  bool attach(VerilatedContext& context, const std::string& instance, std::string* error);
  bool attached() const { return banks_[0] != nullptr; }

  // Returns the number of valid ways whose tag matches the line
  int lookup(uint64_t line, DirEntry* entry) const;

 private:
  const uint32_t* banks_[kBanks] = {};
  int rowWords_ = 0;
};

}  // namespace glc
