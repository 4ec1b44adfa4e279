// Clock enables of the power manager and the UNITn_EN counter of each
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "verilated.h"

namespace glc {

// One row per UNITn_EN counter, in counter order. The signal is the name
// the specification gives the enable, read through the symbol table; a row
// without a signal has no enable assigned and its counter must read 0.
struct EnableRow {
  int counter;
  uint32_t offset;
  const char* unit;
  const char* signal;
  int bit;
  int link;   // link of a link enable, else -1
  bool duty;  // one of the enables of the idle duty
  char side;  // H for a unit that only a home uses, R only a requester, A either
};

constexpr EnableRow kEnableRows[] = {
    {0, 0x180, "HT", "ev_unit_en", 0, -1, true, 'H'},
    {1, 0x184, "RT", "ev_unit_en", 1, -1, true, 'R'},
    {2, 0x188, "DIR", "ev_unit_en", 2, -1, true, 'H'},
    {3, 0x18c, "MSG", "ev_unit_en", 3, -1, true, 'A'},
    {4, 0x190, "RTR", "ev_unit_en", 4, -1, true, 'A'},
    {5, 0x194, "LINK0", "ev_unit_en", 5, 0, true, 'A'},
    {6, 0x198, "LINK1", "ev_unit_en", 6, 1, true, 'A'},
    {7, 0x19c, "LINK2", "ev_unit_en", 7, 2, true, 'A'},
    {8, 0x1a0, "PUSH", "ev_unit_en", 8, -1, false, 'A'},
    {9, 0x1a4, "none", "", 0, -1, false, 'A'},
    {10, 0x1a8, "none", "", 0, -1, false, 'A'},
    {11, 0x1ac, "none", "", 0, -1, false, 'A'},
    {12, 0x1b0, "none", "", 0, -1, false, 'A'},
    {13, 0x1b4, "none", "", 0, -1, false, 'A'},
    {14, 0x1b8, "none", "", 0, -1, false, 'A'},
    {15, 0x1bc, "none", "", 0, -1, false, 'A'},
};
constexpr int kEnableCount = sizeof(kEnableRows) / sizeof(kEnableRows[0]);
static_assert(kEnableCount <= 64, "the enables of one cycle are kept in 64 bits");

inline bool enableAssigned(int row) { return kEnableRows[row].signal[0] != 0; }

// The enable signals of one instance, found by name in the symbol table
class EnableProbe {
 public:
  bool attach(VerilatedContext& context, const std::string& instance, std::string* error);
  uint64_t sample() const;

 private:
  struct Source {
    const void* data = nullptr;
    int bits = 0;
    int bit = 0;
  };
  std::vector<Source> sources_;
};

}  // namespace glc
