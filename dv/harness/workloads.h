// Workloads and directed scenarios that drive a plane
#pragma once

#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "plane.h"

namespace glc {

struct RunOptions {
  int sockets = 2;
  std::string workload = "random-share";
  std::string scenario;
  uint64_t steps = 200;
  int phyLatency = 24;
  uint64_t seed = 1;
  bool push = true;
  int failSocket = -1;
  int failLink = -1;
  double ber = 0;
  bool reportPower = false;
  uint64_t maxCycles = 0;
  uint64_t txnBound = 0;  // 0 takes the derived bound
  double readyLow = 0.2;
  bool standIn = false;
  std::string regTable = "dv/tests/cases/reg_reset.txt";
  int haloLines = 16;       // halo lines per neighbor per step, both halves
  uint64_t barrier = 1200;  // cycles from the last halo write to the first read
  bool againstNoPush = false;
  uint32_t pushDelay = 0;   // PUSH_DELAY_MIN and PUSH_DELAY_MAX at set-up when nonzero
  uint32_t pmIdle = 0;      // PM_IDLE at set-up when nonzero
  bool pushTrace = false;   // halo workloads: push engine figures per home and step
  bool probe = false;  // idle-slot causes of DR11, probe build only
  uint64_t warmup = 3000;  // DR11: cycles before the measured window
  uint64_t window = 5000;  // DR11: cycles measured
};

// Seeds a line's memory at its home and in the reference model
void seedLine(Plane& plane, uint64_t line, Rng& rng);

// Random reads, writes and flushes by every core on a few new lines of
// every home, the line indices drawn from firstIndex on
void randomShare(Plane& plane, Rng& rng, int opsPerCore, int linesPerHome, int maxDelay,
                 uint64_t firstIndex = 0x6000);

// The error log registers of one instance, read over APB, and its irq pin
struct ErrorLog {
  uint32_t info = 0, irqStatus = 0;
  uint64_t addr = 0;
  bool irq = false;
  bool valid() const { return info & 1; }
  int code() const { return (info >> 8) & 0xf; }
  int unit() const { return (info >> 4) & 7; }
};

ErrorLog readLog(Plane& plane, int i);

// No core of any socket has work left
bool coresIdle(Plane& plane);

// What a workload measured, for the comparison against a run without push
struct RunFigures {
  uint64_t steps = 0;
  uint64_t haloReads = 0, haloHits = 0;
  double haloLatency = 0;  // mean, cycles

  // Wrong-guess workloads: the bound on pushes never read and what each costs on the links
  bool wrongGuess = false;
  uint64_t neverReadBound = 0;
  uint64_t flitsPerWrongPush = 0;
};

// The throttle's bound on pushes never read, summed over the homes of the
// plane, from PUSH_CFG and HT_RSV as each instance holds them
uint64_t throttleBound(Plane& plane, bool print);

class Scenario {
 public:
  virtual ~Scenario() = default;
  virtual void tune(PlaneConfig&) {}
  virtual void begin(Plane&) {}
  virtual void tick(Plane&) = 0;
  virtual bool done(Plane&) = 0;
  virtual void finish(Plane&) {}
  virtual void figures(RunFigures&) const {}
};

// Steps that run one after another, each once the plane is quiet
class Script : public Scenario {
 public:
  void tick(Plane& plane) override {
    react(plane);
    bool settled = settled_ ? settled_(plane) : plane.quiet();
    if (next_ < steps_.size() && plane.cycle() >= waitUntil_ && settled) steps_[next_++](plane);
  }
  bool done(Plane& plane) override { return next_ >= steps_.size() && plane.cycle() >= waitUntil_; }

 protected:
  using Step = std::function<void(Plane&)>;
  virtual void react(Plane&) {}
  void add(Step step) { steps_.push_back(std::move(step)); }
  void pause(uint64_t cycles) {
    add([this, cycles](Plane& plane) { waitUntil_ = plane.cycle() + cycles; });
  }
  std::vector<Step> steps_;
  size_t next_ = 0;
  uint64_t waitUntil_ = 0;
  std::function<bool(Plane&)> settled_;  // when to start the next step, quiet if empty
};

std::unique_ptr<Scenario> makeScenario(const RunOptions& options, std::string* error);

}  // namespace glc
