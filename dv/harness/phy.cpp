// PHY model
#include "phy.h"

#include <cmath>

namespace glc {

namespace {
constexpr int kSleepDelay = 4;
constexpr int kWakeDelay = 16;
}  // namespace

void PhyLane::configure(int latency, double ber, uint64_t seed, uint64_t stream) {
  ring_.assign(latency, Slot());
  flitErrorRate_ = ber > 0 ? 1.0 - std::pow(1.0 - ber, kFlitBits) : 0.0;
  rng_ = Rng(seed, stream);
}

void PhyLane::clear() {
  for (Slot& slot : ring_) slot.valid = false;
}

// A flit sent at cycle t is seen by the partner at cycle t + latency. The
// bit error, if any, is applied after the transmit-side CRC check.
void PhyLane::push(uint64_t cycle, bool valid, const Flit& flit) {
  Slot& slot = ring_[cycle % ring_.size()];
  slot.valid = valid;
  slot.flit = flit;
  if (valid && rewrite_ && rewrite_(slot.flit)) {
    slot.flit.w[kCrcLsb / 32] = slot.flit.computeCrc();
    monitor.substitute(slot.flit);
  }
  if (valid && burst_) {
    slot.flit.flip(0);
    counts.corrupted++;
  } else if (valid && flitErrorRate_ > 0 && rng_.chance(flitErrorRate_)) {
    slot.flit.flip(static_cast<int>(rng_.below(kFlitBits)));
    counts.corrupted++;
  }
}

bool PhyLane::pop(uint64_t cycle, Flit* flit) const {
  const Slot& slot = ring_[cycle % ring_.size()];
  if (slot.valid) *flit = slot.flit;
  return slot.valid;
}

// Plane reset: awake again
void PhyEnd::reset() {
  awake_ = true;
  timer_ = 0;
}

// The PHY falls asleep a few cycles after sleep is asked and needs longer
// to wake once the request drops. A request withdrawn before the PHY is
// down leaves it awake.
void PhyEnd::step(bool sleepRequest) {
  if (awake_ == !sleepRequest || (awake_ && stayAwake_)) {
    timer_ = 0;
    return;
  }
  if (++timer_ >= (awake_ ? kSleepDelay : kWakeDelay)) {
    awake_ = !awake_;
    timer_ = 0;
  }
}

bool PhyEnd::receive(bool* present, const Flit& flit, LinkCounts& counts) const {
  if (!*present || awake_) return true;
  *present = false;
  if (flit.kind() != kKindPayload || flit.computeCrc() != flit.crcField()) return true;
  counts.lostAsleep++;
  return false;
}

}  // namespace glc
