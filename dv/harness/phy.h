// PHY model of one cable: a delay line each way, bit errors, sleep and wake
#pragma once

#include <cstdint>
#include <functional>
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

  // Error burst: every flit put on the cable from now on, idle or payload,
  // arrives with a bad CRC until the burst is turned off
  void burst(bool on) { burst_ = on; }
  bool bursting() const { return burst_; }

  // A rewrite changes a flit on the cable and gives it a good CRC again, so
  // the receiver takes the changed flit. It returns true when it changed
  // the flit, and the monitor then expects the changed flit at the receiver.
  using Rewrite = std::function<bool(Flit& flit)>;
  void rewrite(Rewrite rule) { rewrite_ = std::move(rule); }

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
  bool burst_ = false;
  Rewrite rewrite_;
};

// One end of a cable: the PHY's power state as the design sees it. It goes
// down a few cycles after sleep is asked and comes up the wake latency after
// the request drops. While down it neither sends nor delivers flits. A PHY
// told to stay awake ignores sleep requests, which the PHY rules allow.
class PhyEnd {
 public:
  void step(bool sleepRequest);
  bool awake() const { return awake_; }
  void reset();
  void stayAwake(bool on) { stayAwake_ = on; }

  // A flit from the cable reaches the design only while the PHY is awake.
  // Returns false if a good payload flit was lost to a sleeping PHY, which
  // the link's standby rules must never allow.
  bool receive(bool* present, const Flit& flit, LinkCounts& counts) const;

 private:
  bool awake_ = true;
  bool stayAwake_ = false;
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
