// The test_mode input: every clock gate open, the ports unchanged
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "Vglc_top.h"

namespace glc {

class Plane;

// Clock gates of one instance: 9 unit gates, 4 entry bank gates in each
// tracker, 4 directory bank gates, 8 RAM gates in each tracker's line buffer,
// the push buffer's RAM gate, 3 replay buffer gates and 6 router input
// buffer gates
constexpr int kClockGates = 47;

// The ports of glc_top in groups, one word of each per cycle
constexpr int kOutputGroups = 8;
using OutputWords = std::array<uint32_t, kOutputGroups>;
extern const char* const kOutputGroupNames[kOutputGroups];
OutputWords digestOutputs(const Vglc_top& top);

// What a run showed at the ports in every cycle outside reset. The run with
// test_mode low fills it and the run with test_mode high is compared with it.
struct OutputTrace {
  bool filled = false;
  std::vector<uint64_t> cycles;
  std::vector<std::vector<OutputWords>> words;  // by instance, then cycle
};

// Enable and latch of every clock gate of one instance, found by name in
// the symbol table
class GateProbe {
 public:
  bool attach(VerilatedContext& context, const std::string& instance, std::string* error);
  int count() const { return static_cast<int>(gates_.size()); }
  const std::string& name(int gate) const { return gates_[gate].name; }
  bool enable(int gate) const { return *gates_[gate].enable & 1; }
  bool open(int gate) const { return *gates_[gate].latch & 1; }

 private:
  struct Gate {
    std::string name;
    const uint8_t* enable = nullptr;
    const uint8_t* latch = nullptr;
  };
  std::vector<Gate> gates_;
};

// Checks one run before every clock edge. With test_mode high every gate
// must be open, and each must have had its enable low for an idle stretch
// so that the check means something. With it low every gate follows its
// enable. The ports are recorded into the trace, or compared with it.
class TestModeCheck {
 public:
  static constexpr uint64_t kIdleStretch = 200;  // fewest enable-low cycles per gate

  TestModeCheck(Plane& plane, OutputTrace& trace);
  void finish();

 private:
  void sample();

  Plane& plane_;
  OutputTrace& trace_;
  bool high_;
  std::vector<GateProbe> probes_;
  std::vector<std::vector<uint64_t>> closed_;  // enable-low cycles by instance and gate
  uint64_t samples_ = 0;
  int gateFaults_ = 0;
  bool misaligned_ = false;
  bool finished_ = false;  // the run's own reads after its checks are not compared
  std::vector<std::array<uint64_t, kOutputGroups>> firstDiffer_;  // first cycle by instance and group, 0 if none
  std::vector<uint64_t> differCycles_;                            // cycles with any difference, by instance
};

}  // namespace glc
