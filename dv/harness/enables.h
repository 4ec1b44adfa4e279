// Clock enables of the power manager and the UNITn_EN counter of each
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "verilated.h"

// The simulator's netlist build ships a verilated.h without this declaration
class VerilatedScope;

namespace glc {

// One row per UNITn_EN counter, in counter order. The signal is the name
// the specification gives the enable, read through the symbol table; a row
// without a signal has no enable assigned and its counter must read 0. A
// tracker entry bank counts the cycles in which both its own enable and the
// enable of its tracker (under) are high, and its entries are busy in the
// bank's quarter of the busy signal.
struct EnableRow {
  int counter;
  uint32_t offset;
  const char* unit;
  const char* signal;
  int bit;
  int link;   // link of a link enable, else -1
  bool duty;  // one of the enables of the idle duty
  char side;  // H for a unit that only a home uses, R only a requester, F one that forwards, A any
  int under;  // row of the tracker enable of a bank, else -1
  const char* busy;
};

constexpr EnableRow kEnableRows[] = {
    {0, 0x180, "HT", "pm_unit_en", 0, -1, true, 'H', -1, ""},
    {1, 0x184, "RT", "pm_unit_en", 1, -1, true, 'R', -1, ""},
    {2, 0x188, "DIR", "pm_unit_en", 2, -1, true, 'H', -1, ""},
    {3, 0x18c, "MSG", "pm_unit_en", 3, -1, true, 'A', -1, ""},
    {4, 0x190, "RTR", "pm_unit_en", 4, -1, true, 'F', -1, ""},
    {5, 0x194, "LINK0", "pm_unit_en", 5, 0, true, 'F', -1, ""},
    {6, 0x198, "LINK1", "pm_unit_en", 6, 1, true, 'F', -1, ""},
    {7, 0x19c, "LINK2", "pm_unit_en", 7, 2, true, 'F', -1, ""},
    {8, 0x1a0, "PUSH", "pm_unit_en", 8, -1, true, 'H', -1, ""},
    {9, 0x1a4, "HTB0", "ht_bank_en", 0, -1, false, 'H', 0, "e_valid"},
    {10, 0x1a8, "HTB1", "ht_bank_en", 1, -1, false, 'H', 0, "e_valid"},
    {11, 0x1ac, "HTB2", "ht_bank_en", 2, -1, false, 'H', 0, "e_valid"},
    {12, 0x1b0, "HTB3", "ht_bank_en", 3, -1, false, 'H', 0, "e_valid"},
    {13, 0x1b4, "RTB0", "rt_bank_en", 0, -1, false, 'R', 1, "active"},
    {14, 0x1b8, "RTB1", "rt_bank_en", 1, -1, false, 'R', 1, "active"},
    {15, 0x1bc, "RTB2", "rt_bank_en", 2, -1, false, 'R', 1, "active"},
    {16, 0x1c0, "RTB3", "rt_bank_en", 3, -1, false, 'R', 1, "active"},
};
constexpr int kEnableCount = sizeof(kEnableRows) / sizeof(kEnableRows[0]);
static_assert(kEnableCount <= 64, "the enables of one cycle are kept in 64 bits");

inline bool enableAssigned(int row) { return kEnableRows[row].signal[0] != 0; }

// Rows of the tracker entry banks
constexpr uint64_t bankRows() {
  uint64_t rows = 0;
  for (int row = 0; row < kEnableCount; ++row) {
    if (kEnableRows[row].under >= 0) rows |= uint64_t{1} << row;
  }
  return rows;
}
constexpr uint64_t kBankRows = bankRows();
constexpr int kBanksPerTracker = 4;

// The enable signals of one instance, found by name in the symbol table
class EnableProbe {
 public:
  bool attach(VerilatedContext& context, const std::string& instance, std::string* error);
  // Counted enables, one bit per row; raw holds each signal bit alone
  uint64_t sample(uint64_t* raw = nullptr) const;
  // Rows whose bank holds a busy entry
  uint64_t busyBanks() const;

 private:
  struct Source {
    const void* data = nullptr;
    int bits = 0;
    int bit = 0;
  };
  // Scopes of one instance with the length of each name
  using Scopes = std::vector<std::pair<size_t, const VerilatedScope*>>;
  bool find(const Scopes& scopes, const std::string& instance, const char* signal, Source* source,
            std::string* error);
  static bool bitOf(const Source& source, int bit);
  std::vector<Source> sources_, busy_;
};

}  // namespace glc
