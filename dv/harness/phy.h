// PHY model of one cable: a delay line each way, bit errors, sleep and wake
#pragma once

#include <cstdint>
#include <vector>

#include "common.h"
#include "monitors.h"

namespace glc {

struct LinkCounts {
  uint64_t payload = 0;
  uint64_t idle = 0;
  uint64_t cycles = 0;       // cycles inside the measurement window
  uint64_t corrupted = 0;    // flits given a bit error
  uint64_t lostAsleep = 0;   // payload flits sent into a sleeping PHY
  uint64_t asleepCycles = 0;
};

// One direction of a cable, from the transmitter of one end to the
// receiver of the other
class PhyLane {
 public:
  void configure(int latency, double ber, uint64_t seed, uint64_t stream);
  void push(uint64_t cycle, bool valid, const Flit& flit);
  bool pop(uint64_t cycle, Flit* flit) const;
  void clear();

  LinkMonitor monitor;
  LinkCounts counts;

 private:
  struct Slot {
    bool valid = false;
    Flit flit;
  };
  std::vector<Slot> ring_;
  double flitErrorRate_ = 0;
  Rng rng_;
};

// One end of a cable: the PHY's power state as the design sees it. It goes
// down a few cycles after sleep is asked and comes up the wake latency after
// the request drops. While down it neither sends nor delivers flits.
class PhyEnd {
 public:
  void step(bool sleepRequest);
  bool awake() const { return awake_; }
  void reset();

  // A flit from the cable reaches the design only while the PHY is awake.
  // Returns false if a good payload flit was lost to a sleeping PHY, which
  // the link's standby rules must never allow.
  bool receive(bool* present, const Flit& flit, LinkCounts& counts) const;

 private:
  bool awake_ = true;
  int timer_ = 0;
};

// Wake pin between two ends, delayed like the cable
class WakeWire {
 public:
  void configure(int latency) { ring_.assign(latency, false); }
  bool output(uint64_t cycle) const { return ring_[cycle % ring_.size()]; }
  void input(uint64_t cycle, bool level) { ring_[cycle % ring_.size()] = level; }
  void clear() { std::fill(ring_.begin(), ring_.end(), false); }

 private:
  std::vector<bool> ring_;
};

}  // namespace glc
