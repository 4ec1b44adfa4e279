// Push engine against a cycle model of the specification (architecture,
// section "Push engine"), directed cases first, then random traffic, with
// and without the power manager's gate around the engine

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vglc_push.h"
#include "verilated.h"
#include "../../coverage/write_coverage.h"

namespace {

const int kSlots = 32;
const int kSockets = 8;
const int kBucketMax = 511;
const int kFlightMax = 31;

// Report kinds of the specification
enum Report { kIssued = 0, kUsed = 1, kUnused = 2, kDropped = 3, kLate = 4, kCancelled = 5, kServedLate = 6 };

// Cycles from an arm on the inputs to the offer of its push, beyond the delay
const int kArmToOffer = 4;

struct Inputs {
  bool arm = false;
  uint64_t arm_addr = 0;
  int arm_writer = 0, arm_reader = 0;
  bool kill = false;
  uint64_t kill_addr = 0;
  bool kill_late = false;
  bool ready = false;
  bool rpt = false;
  int rpt_kind = 0, rpt_reader = 0;
  bool remote_read = false;
  bool quiesce = false;
};

struct Config {
  bool en = true;
  int delay_min = 64, delay_max = 4096, delay_step = 64;
  int cap = 32, leak = 128;
};

struct Outputs {
  bool valid = false;
  uint64_t addr = 0;
  int writer = 0, reader = 0;
  bool dropped = false;
  bool idle = true;
  bool busy = false;
  bool lost = false;
  // Terms that open the engine's gate: arm, kill, report or remote read,
  // and a deadline met in the cycle before
  int wake = 0;
};

// Model of the engine as the specification states it. Arms, kills, reports
// and remote reads act in the cycle after they reach the engine, from its
// input registers. The count runs in every cycle, gated or not.
struct Model {
  struct Slot {
    bool valid = false, due = false;
    uint64_t addr = 0;
    int writer = 0, reader = 0;
    uint64_t deadline = 0, due_cycle = 0;
  };
  Slot slot[kSlots];
  // Deadline compares of the cycle before
  bool match[kSlots] = {};
  bool issue_valid = false;
  int issue_slot = 0;
  uint64_t issue_addr = 0;
  int issue_writer = 0, issue_reader = 0;
  int delay[kSockets] = {};
  // The engine's copy of the delay bounds, step and cap, one cycle behind
  Config bounds;
  int bucket = 0, leak_count = 0, pending = 0;
  // Pushes taken by the tracker and not yet reported ISSUED, LATE or CANCELLED
  int flight = 0;
  // A late kill of the cycle before, and its slot's consumer
  bool late_kill = false;
  int late_reader = 0;
  uint64_t late_kills = 0;
  uint64_t cycle = 0;
  // Each consumer's record of its earliest push taken since its last report
  static const int kCountMask = 8191;
  int now = 0;
  bool open[kSockets] = {};
  int armed_at[kSockets] = {};
  uint64_t learned = 0;
  // The inputs of the cycle before, as the input registers hold them, the
  // registered lost-arm event and quiesce of the cycle before
  Inputs held;
  bool lost = false;
  bool quiesce_seen = false;

  // Coverage of the interesting events
  uint64_t arms = 0, rearms = 0, kills = 0, full = 0, issued = 0, mass = 0, late_pick = 0;
  uint64_t throttled = 0, served_late = 0;
  // Slots that fell due in this cycle
  int fell_due = 0;

  // Reset loads the bounds that were driven during it
  void reset(const Config& cfg) {
    *this = Model();
    bounds = cfg;
  }

  // Maximum first, so the minimum wins when the bounds cross
  static int clamp(int v, int lo, int hi) { return std::max(std::min(v, hi), lo); }
  int read_delay(int c) const { return clamp(delay[c], bounds.delay_min, bounds.delay_max); }

  // The oldest due slot is loaded while the bucket, the pushes in the
  // tracker and the issue register stay below the cap plus the slot count,
  // and dropped otherwise
  bool throttle_open() const { return bucket + flight + (issue_valid ? 1 : 0) < bounds.cap + kSlots; }

  bool any_due() const {
    for (const Slot& s : slot)
      if (s.due) return true;
    return false;
  }

  Outputs outputs(const Inputs& in) const {
    Outputs o;
    o.valid = issue_valid && !in.quiesce && !quiesce_seen;
    o.addr = issue_addr;
    o.writer = issue_writer;
    o.reader = issue_reader;
    o.dropped = pending > 0;
    bool any = false;
    for (const Slot& s : slot) any |= s.valid;
    o.idle = !any && pending == 0;
    o.busy = any_due() || issue_valid || pending > 0;
    o.lost = lost;
    bool due_soon = false;
    for (bool m : match) due_soon |= m;
    bool drop_soon = quiesce_seen && !o.idle;
    o.wake = (held.arm ? 8 : 0) | (held.kill ? 4 : 0) | (held.rpt || held.remote_read ? 2 : 0) |
             (due_soon || drop_soon ? 1 : 0);
    return o;
  }

  bool issuing(int i) const { return issue_valid && issue_slot == i; }

  int holder(uint64_t addr) const {
    for (int i = 0; i < kSlots; i++)
      if (slot[i].valid && slot[i].addr == addr) return i;
    return -1;
  }

  void step(const Inputs& in, const Config& cfg) {
    const Inputs a = held;
    held = in;
    held.arm = in.arm && cfg.en && !in.quiesce;
    // Quiesce holds the offer off in its own cycle and drops every slot at
    // the end of the next one
    bool drop_all = quiesce_seen;
    quiesce_seen = in.quiesce;
    bool taken = issue_valid && !in.quiesce && !drop_all && in.ready;

    // Arm and kill from the input registers. An arm counts only if push was
    // enabled and quiesce low when it arrived. A kill of the line that an
    // arm request re-arms in the same cycle is ignored.
    bool arm_take = a.arm && !drop_all;
    int rearm = -1, arm_new = -1, kill = -1, rearm_request = -1;
    bool lost_next = false;
    if (a.arm) {
      int h = holder(a.arm_addr);
      if (h >= 0 && !issuing(h)) rearm_request = h;
    }
    if (arm_take) {
      int h = holder(a.arm_addr);
      if (h >= 0) {
        rearm = rearm_request;
      } else {
        for (int i = 0; i < kSlots && arm_new < 0; i++)
          if (!slot[i].valid) arm_new = i;
        if (arm_new < 0) {
          full++;
          lost_next = true;
        }
      }
    }
    if (a.kill && !drop_all) {
      int h = holder(a.kill_addr);
      if (h >= 0 && !issuing(h) && h != rearm_request) kill = h;
    }
    // A slot that fell due met its deadline before the read, so its late
    // kill leaves the delay alone
    bool late_kill_next = kill >= 0 && a.kill_late && !slot[kill].due;
    int d = std::max(read_delay(a.arm_reader), 1);

    // Oldest due slot, loaded while the throttle lets it through and
    // dropped otherwise
    int pick = -1;
    for (int i = 0; i < kSlots; i++) {
      if (!slot[i].due) continue;
      if (pick < 0 || slot[i].due_cycle < slot[pick].due_cycle) pick = i;
    }
    // The issue register counts as free on ready alone, so under quiesce a
    // load can replace the held-off offer
    bool free = !issue_valid || in.ready;
    bool pick_free = pick >= 0 && !drop_all && pick != rearm && pick != kill;
    if (pick >= 0 && (pick == rearm || pick == kill) && free && !drop_all) late_pick++;
    bool load = pick_free && free && throttle_open();
    // A drop waits until the issue register is empty
    bool throttle_drop = pick_free && !issue_valid && !throttle_open();
    if (throttle_drop) throttled++;

    // Drops
    int dropped_now = 0;
    if (drop_all) {
      for (int i = 0; i < kSlots; i++)
        if (slot[i].valid && !(issuing(i) && taken)) dropped_now++;
      if (dropped_now) mass++;
    } else {
      if (kill >= 0) {
        dropped_now++;
        kills++;
      }
      if (throttle_drop) dropped_now++;
    }
    if (taken) issued++;

    // Deadline compares of this cycle, on the slots as they stand
    bool match_next[kSlots];
    for (int i = 0; i < kSlots; i++) {
      const Slot& s = slot[i];
      bool changed = drop_all || i == arm_new || i == rearm || i == kill;
      match_next[i] = s.valid && !s.due && !issuing(i) && (s.deadline & kCountMask) == unsigned(now) && !changed;
    }

    // Next slot state
    fell_due = 0;
    Slot next[kSlots];
    for (int i = 0; i < kSlots; i++) {
      Slot s = slot[i];
      if (drop_all) {
        s.valid = s.due = false;
      } else if (i == arm_new || i == rearm) {
        s.valid = true;
        s.due = false;
        if (i == arm_new) s.addr = a.arm_addr;
        s.writer = a.arm_writer;
        s.reader = a.arm_reader;
        s.deadline = (now + d) & kCountMask;
      } else if (i == kill || (issuing(i) && taken) || (throttle_drop && i == pick)) {
        s.valid = s.due = false;
      } else if (load && i == pick) {
        s.due = false;
      } else if (match[i]) {
        s.due = true;
        s.due_cycle = cycle;
        fell_due++;
      }
      next[i] = s;
    }
    if (arm_new >= 0) arms++;
    if (rearm >= 0) rearms++;

    // Issue register
    int issue_reader_before = issue_reader;
    if (drop_all) {
      issue_valid = false;
    } else if (load) {
      issue_valid = true;
      issue_slot = pick;
      issue_addr = slot[pick].addr;
      issue_writer = slot[pick].writer;
      issue_reader = slot[pick].reader;
    } else if (taken) {
      issue_valid = false;
    }
    for (int i = 0; i < kSlots; i++) {
      slot[i] = next[i];
      match[i] = match_next[i];
    }

    // Delay adaptation. A late kill takes effect a cycle after the kill,
    // unless a report changes the same consumer's delay.
    const Inputs& r = a;
    bool shorter = r.rpt && (r.rpt_kind == kLate || r.rpt_kind == kServedLate);
    bool changed = r.rpt && (r.rpt_kind == kUnused || r.rpt_kind == kDropped || shorter);
    int read[kSockets];
    for (int c = 0; c < kSockets; c++) read[c] = read_delay(c);
    if (late_kill && !(changed && r.rpt_reader == late_reader)) {
      delay[late_reader] = clamp(std::max(read[late_reader] - bounds.delay_step, 0), bounds.delay_min,
                                 bounds.delay_max);
    }
    if (changed) {
      int v = shorter ? std::max(read[r.rpt_reader] - bounds.delay_step, 0) : read[r.rpt_reader] + bounds.delay_step;
      int next = clamp(v, bounds.delay_min, bounds.delay_max);

      // An UNUSED report with an open record takes the age if it is longer
      int age = (now - armed_at[r.rpt_reader]) & kCountMask;
      bool crossed = bounds.delay_min > bounds.delay_max;
      if (r.rpt_kind == kUnused && open[r.rpt_reader] && !crossed && age > next) {
        next = std::min(age, bounds.delay_max);
        learned++;
      }
      delay[r.rpt_reader] = next;
    }
    if (r.rpt && r.rpt_kind == kServedLate) served_late++;

    // Records open on a take and close on any other report than ISSUED or
    // UNUSED, on a late kill, and a cycle before the count wraps onto them
    for (int c = 0; c < kSockets; c++) {
      bool opens = taken && issue_reader_before == c && !open[c];
      bool reported = r.rpt && r.rpt_reader == c && r.rpt_kind != kIssued && r.rpt_kind != kUnused;
      bool late = late_kill && late_reader == c;
      bool wraps = open[c] && armed_at[c] == ((now + 1) & kCountMask);
      if (opens) armed_at[c] = (now - read[c]) & kCountMask;
      if (reported || late || wraps) {
        open[c] = false;
      } else if (opens) {
        open[c] = true;
      }
    }
    now = (now + 1) & kCountMask;
    bounds = cfg;
    late_kill = late_kill_next;
    if (late_kill) {
      late_reader = slot[kill].reader;
      late_kills++;
    }

    // Throttle bucket
    bool drain = false;
    if (r.remote_read) {
      if (cfg.leak != 0 && leak_count + 1 >= cfg.leak) {
        drain = true;
        leak_count = 0;
      } else {
        leak_count = (leak_count + 1) & 0xff;
      }
    }
    bool charge = r.rpt && r.rpt_kind == kIssued;
    bool refund = r.rpt && (r.rpt_kind == kUsed || r.rpt_kind == kServedLate);
    if (charge) {
      if (!drain) bucket = std::min(bucket + 1, kBucketMax);
    } else {
      bucket = std::max(bucket - (refund ? 1 : 0) - (drain ? 1 : 0), 0);
    }

    bool settled = r.rpt && (r.rpt_kind == kIssued || r.rpt_kind == kLate || r.rpt_kind == kCancelled);
    if (taken && !settled) flight = std::min(flight + 1, kFlightMax);
    if (settled && !taken) flight = std::max(flight - 1, 0);

    pending = pending - (pending > 0 ? 1 : 0) + dropped_now;
    lost = lost_next;
    cycle++;
  }
};

struct Bench {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vglc_push> dut;
  Model model;
  Config cfg;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  int errors = 0;
  int max_errors = 0;
  uint64_t offers_seen = 0, drops_seen = 0, lost_seen = 0;
  std::string phase;

  // The power manager's enable of the engine's gate: open for a wake term of
  // the engine, for quiesce while the engine is not idle, in the cycle after
  // push_busy was high, for one cycle after all of these (the engine's hold
  // is one cycle whatever the hold setting), and in the cycle after a
  // configuration write. With gated off the gate is always open.
  static const int kHoldAfterReset = 511;
  bool gated = false;
  int hold = kHoldAfterReset;
  bool busy_last = true, wake_all = true;
  bool enabled = true;
  Config cfg_last;
  // Gated cycles, gated cycles with a line armed, and slots falling due with
  // no arrival for longer than the hold time
  uint64_t gated_cycles = 0, armed_gated = 0, quiet_dues = 0, since_arrival = 0;
  // Arrivals in cycles after which only the arrival itself opens the gate
  uint64_t quiet_arrivals = 0;

  Bench(int argc, char** argv, uint64_t seed) : ctx(new VerilatedContext), rng(seed) {
    ctx->commandArgs(argc, argv);
    dut.reset(new Vglc_push(ctx.get()));
  }

  void apply_config() {
    dut->cfg_push_en = cfg.en;
    dut->cfg_push_delay_min = cfg.delay_min;
    dut->cfg_push_delay_max = cfg.delay_max;
    dut->cfg_push_delay_step = cfg.delay_step;
    dut->cfg_throttle_cap = cfg.cap;
    dut->cfg_throttle_leak = cfg.leak;
  }

  void drive(const Inputs& in) {
    dut->dir_push_arm_valid = in.arm;
    dut->dir_push_arm_addr = in.arm_addr;
    dut->dir_push_arm_writer = in.arm_writer;
    dut->dir_push_arm_reader = in.arm_reader;
    dut->ht_push_kill_valid = in.kill;
    dut->ht_push_kill_addr = in.kill_addr;
    dut->ht_push_kill_late = in.kill_late;
    dut->push_ht_req_ready = in.ready;
    dut->ht_push_rpt_valid = in.rpt;
    dut->ht_push_rpt_kind = in.rpt_kind;
    dut->ht_push_rpt_reader = in.rpt_reader;
    dut->ev_ht_remote_read = in.remote_read;
    dut->pm_quiesce = in.quiesce;
    dut->test_mode = 0;
    apply_config();
  }

  void error(const char* what, uint64_t want, uint64_t got) {
    if (errors < 20)
      std::printf("ERROR cycle %" PRIu64 " (%s): %s expected %" PRIx64 " got %" PRIx64 "\n", cycle, phase.c_str(), what,
                  want, got);
    count_error();
  }

  void count_error() {
    errors++;
    if (max_errors && errors >= max_errors) {
      std::printf("FAIL: stopped after %d errors\n", errors);
      std::fflush(stdout);
      std::exit(1);
    }
  }

  static bool same(const Config& a, const Config& b) {
    return a.en == b.en && a.delay_min == b.delay_min && a.delay_max == b.delay_max &&
           a.delay_step == b.delay_step && a.cap == b.cap && a.leak == b.leak;
  }

  // One cycle: drive, compare the outputs with the model, clock both. The
  // model sees every cycle, the engine's gated registers only those with
  // its gate open.
  Outputs tick(const Inputs& in) {
    bool arrive = in.arm || in.kill || in.rpt || in.remote_read;
    wake_all = wake_all || !same(cfg, cfg_last);
    cfg_last = cfg;
    drive(in);
    dut->clk = 0;
    dut->eval();
    Outputs want = model.outputs(in);
    Outputs got;
    got.valid = dut->push_ht_req_valid;
    got.addr = dut->push_ht_req_addr;
    got.writer = dut->push_ht_req_writer;
    got.reader = dut->push_ht_req_reader;
    got.dropped = dut->ev_push_dropped;
    got.idle = dut->push_idle;
    got.busy = dut->push_busy;
    got.lost = dut->ev_push_arm_lost;
    got.wake = dut->push_wake;
    if (got.valid != want.valid) error("push_ht_req_valid", want.valid, got.valid);
    if (want.valid && got.valid) {
      if (got.addr != want.addr) error("push_ht_req_addr", want.addr, got.addr);
      if (got.writer != want.writer) error("push_ht_req_writer", want.writer, got.writer);
      if (got.reader != want.reader) error("push_ht_req_reader", want.reader, got.reader);
    }
    if (got.dropped != want.dropped) error("ev_push_dropped", want.dropped, got.dropped);
    if (got.idle != want.idle) error("push_idle", want.idle, got.idle);
    if (got.busy != want.busy) error("push_busy", want.busy, got.busy);
    if (got.lost != want.lost) error("ev_push_arm_lost", want.lost, got.lost);
    if (got.wake != want.wake) error("push_wake", want.wake, got.wake);
    if (got.lost) lost_seen++;
    if (got.valid && in.ready) offers_seen++;
    if (got.dropped) drops_seen++;

    // The power manager's enable, from the engine's own outputs
    bool wake = got.wake != 0 || (in.quiesce && !got.idle);
    bool held_open = busy_last || wake_all || hold > 0;
    enabled = !gated || wake || held_open;
    if (gated && wake && !held_open) quiet_arrivals++;
    dut->pm_push_en = enabled;
    dut->eval();

    bool armed = false;
    for (const Model::Slot& s : model.slot) armed |= s.valid;
    model.step(in, cfg);
    since_arrival = arrive ? 0 : since_arrival + 1;
    if (model.fell_due && since_arrival > 3) quiet_dues++;
    if (!enabled) {
      gated_cycles++;
      if (armed) armed_gated++;
    }
    dut->clk = 1;
    dut->eval();

    // Hold counter and busy flag of the power manager
    if (busy_last || wake || wake_all) {
      hold = 1;
    } else if (hold > 0) {
      hold--;
    }
    busy_last = got.busy;
    wake_all = false;
    cycle++;
    return got;
  }

  // Coverage summed over resets
  Model totals;

  void reset(int cycles = 3) {
    totals.arms += model.arms;
    totals.rearms += model.rearms;
    totals.kills += model.kills;
    totals.full += model.full;
    totals.throttled += model.throttled;
    totals.served_late += model.served_late;
    totals.issued += model.issued;
    totals.mass += model.mass;
    totals.late_pick += model.late_pick;
    totals.late_kills += model.late_kills;
    totals.learned += model.learned;
    dut->rst_n = 0;
    dut->pm_push_en = 1;
    Inputs idle;
    for (int i = 0; i < cycles; i++) {
      drive(idle);
      dut->clk = 0;
      dut->eval();
      dut->clk = 1;
      dut->eval();
      cycle++;
    }
    dut->rst_n = 1;
    model.reset(cfg);

    // Reset opens every gate for the longest hold
    hold = kHoldAfterReset;
    busy_last = true;
    wake_all = true;
    cfg_last = cfg;
  }

  void idle(int n, bool ready = true) {
    Inputs in;
    in.ready = ready;
    for (int i = 0; i < n; i++) tick(in);
  }

  Inputs arm(uint64_t addr, int writer, int reader) {
    Inputs in;
    in.arm = true;
    in.arm_addr = addr;
    in.arm_writer = writer;
    in.arm_reader = reader;
    in.ready = true;
    return in;
  }

  Inputs report(int kind, int reader) {
    Inputs in;
    in.rpt = true;
    in.rpt_kind = kind;
    in.rpt_reader = reader;
    in.ready = true;
    return in;
  }

  // A kill from the home tracker, with ready low as in a plain Inputs
  Inputs kill(uint64_t addr, bool late = false) {
    Inputs in;
    in.kill = true;
    in.kill_late = late;
    in.kill_addr = addr;
    return in;
  }

  // Cycles from an arm to the offer of its push, with ready high, or -1 if
  // none comes within the limit. The optional step runs after the arm's
  // cycle, and its cycles count.
  template <typename Step>
  int time_to_offer(uint64_t addr, int reader, Step after, int limit = 9000) {
    uint64_t start = cycle;
    tick(arm(addr, 0, reader));
    after();
    while (cycle < start + static_cast<uint64_t>(limit)) {
      Inputs in;
      in.ready = true;
      uint64_t at = cycle;
      if (tick(in).valid) return static_cast<int>(at - start);
    }
    return -1;
  }

  int time_to_offer(uint64_t addr, int reader, int limit = 9000) {
    return time_to_offer(addr, reader, [] {}, limit);
  }

  void expect(bool ok, const char* what) {
    if (!ok) {
      if (errors < 20) std::printf("ERROR cycle %" PRIu64 " (%s): %s\n", cycle, phase.c_str(), what);
      count_error();
    }
  }
};

// Offers taken with ready high over n cycles, as line and model cycle
std::vector<std::pair<uint64_t, uint64_t>> take_offers(Bench& b, int n) {
  std::vector<std::pair<uint64_t, uint64_t>> offers;
  for (int i = 0; i < n; i++) {
    Inputs in;
    in.ready = true;
    uint64_t at = b.model.cycle;
    Outputs o = b.tick(in);
    if (o.valid) offers.push_back({o.addr, at});
  }
  return offers;
}

// Directed cases from the specification. Beyond the model, each checks the
// rule it is about directly.
void directed(Bench& b) {
  // Arming, and a push offered d + 4 cycles after its arm reached the engine
  b.phase = "arm";
  b.cfg = Config();
  b.reset();
  b.expect(b.time_to_offer(0x100, 5) == 64 + kArmToOffer, "push offered 68 cycles after arming at the minimum delay");
  b.idle(4);
  b.expect(b.dut->push_idle, "engine idle after its push was taken");

  // An access in the first cycle after reset
  b.phase = "first cycle";
  b.reset();
  b.tick(b.arm(0x2aa, 1, 2));
  b.idle(70);
  b.expect(b.model.issued == 1, "arm in the first cycle after reset issues");

  // Re-arm restarts the timer and takes the new producer and consumer
  b.phase = "re-arm";
  b.reset();
  b.tick(b.arm(0x300, 1, 2));
  b.idle(40);
  b.tick(b.arm(0x300, 3, 4));
  bool early = false;
  for (int n = 1; n < 64 + kArmToOffer; n++) {
    Inputs in;
    in.ready = true;
    Outputs o = b.tick(in);
    if (o.valid) early = true;
  }
  b.expect(!early, "re-armed line not offered before its new deadline");
  Outputs o = b.tick(Inputs{});
  b.expect(o.valid && o.writer == 3 && o.reader == 4, "re-armed line offered with its new producer and consumer");
  b.idle(3);
  b.expect(b.model.rearms == 1 && b.model.arms == 1, "one slot for a re-armed line");

  // Kill frees the slot and counts a drop
  b.phase = "kill";
  b.reset();
  b.tick(b.arm(0x400, 1, 2));
  b.tick(b.arm(0x401, 1, 2));
  b.idle(10);
  {
    Inputs k = b.kill(0x400);
    k.ready = true;
    b.tick(k);
  }
  uint64_t drops = b.drops_seen;
  b.idle(80);
  b.expect(b.model.issued == 1, "killed line not pushed");
  b.expect(b.drops_seen == drops + 1, "kill counted as one drop");

  // A late kill shortens its consumer's delay as a LATE report does, and a
  // late kill that frees no slot changes nothing
  b.phase = "late kill";
  b.reset();
  b.cfg.delay_min = 100;
  b.cfg.delay_step = 40;
  b.idle(2);
  b.tick(b.report(kUnused, 3));
  b.tick(b.report(kUnused, 3));
  b.idle(2);
  b.tick(b.arm(0x410, 1, 3));
  b.idle(5);
  {
    Inputs k = b.kill(0x410, true);
    b.tick(k);
    k.kill_addr = 0x411;
    b.tick(k);
  }
  b.idle(3);
  b.expect(b.model.late_kills == 1, "one late kill freed a slot");
  b.expect(b.time_to_offer(0x412, 3) == 140 + kArmToOffer, "a late kill shortened the delay from 180 to 140");
  b.cfg = Config();
  b.idle(5);

  // An UNUSED report takes the age of the consumer's earliest push taken
  // since its last report, counted from the take less the delay
  b.phase = "learned delay";
  b.reset();
  b.tick(b.arm(0x700, 1, 4));
  int take_now = -1;
  for (int n = 0; n < 100 && take_now < 0; n++) {
    int now = b.model.now;
    Inputs in;
    in.ready = true;
    if (b.tick(in).valid) take_now = now;
  }
  b.expect(take_now >= 0, "push of the learned-delay case taken");
  b.idle(400);
  int report_now = b.model.now;
  b.tick(b.report(kUnused, 4));
  b.idle(2);
  // The report acts a cycle after it reaches the engine
  int age = report_now + 1 - take_now + 64;
  b.expect(b.time_to_offer(0x701, 4) == age + kArmToOffer, "an unused report sets the delay to the age of the earliest push");
  b.idle(100);
  report_now = b.model.now;
  b.tick(b.report(kUnused, 4));
  b.idle(2);
  age = report_now + 1 - take_now + 64;
  b.expect(b.time_to_offer(0x702, 4) == age + kArmToOffer, "a later unused report measures from the same push");
  b.tick(b.report(kUsed, 4));
  b.tick(b.report(kUnused, 4));
  b.idle(2);
  b.expect(b.time_to_offer(0x703, 4) == age + 64 + kArmToOffer, "after a used report an unused report adds the step");
  b.expect(b.time_to_offer(0x704, 3) == 64 + kArmToOffer, "another consumer keeps its own delay and record");

  // The learned delay stops at the maximum
  b.phase = "learned delay maximum";
  b.cfg.delay_max = 500;
  b.reset();
  b.expect(b.time_to_offer(0x710, 4) == 64 + kArmToOffer, "first push at the minimum");
  b.idle(800);
  b.tick(b.report(kUnused, 4));
  b.idle(2);
  b.expect(b.time_to_offer(0x711, 4) == 500 + kArmToOffer, "a learned delay over the maximum is held at it");
  b.cfg = Config();

  // A record closes before the count wraps onto it, and on a late kill
  b.phase = "learned delay closes";
  b.reset();
  b.expect(b.time_to_offer(0x720, 5) == 64 + kArmToOffer, "push before the wrap");
  b.idle(8200);
  b.tick(b.report(kUnused, 5));
  b.idle(2);
  b.expect(b.time_to_offer(0x721, 5) == 128 + kArmToOffer, "an unused report after the wrap adds the step");
  b.reset();
  b.expect(b.time_to_offer(0x722, 6) == 64 + kArmToOffer, "push before the late kill");
  b.tick(b.arm(0x723, 1, 6));
  b.idle(10);
  {
    Inputs k = b.kill(0x723, true);
    b.tick(k);
  }
  b.idle(300);
  b.tick(b.report(kUnused, 6));
  b.idle(2);
  b.expect(b.time_to_offer(0x724, 6) == 128 + kArmToOffer, "an unused report after a late kill adds the step");
  b.idle(5);

  // SERVED_LATE shortens its consumer's delay by the step and closes the
  // consumer's record, so a later UNUSED report adds the step only
  b.phase = "served late";
  b.cfg = Config();
  b.cfg.delay_step = 100;
  b.reset();
  b.tick(b.report(kUnused, 3));
  b.tick(b.report(kUnused, 3));
  b.idle(2);
  b.expect(b.time_to_offer(0x7b0, 3) == 264 + kArmToOffer, "two unused reports: 64 + 200");
  b.idle(100);
  b.tick(b.report(kServedLate, 3));
  b.idle(400);
  b.tick(b.report(kUnused, 3));
  b.idle(2);
  b.expect(b.time_to_offer(0x7b1, 3) == 264 + kArmToOffer, "served late takes a step off, and the next unused report adds it back");
  b.tick(b.report(kServedLate, 3));
  b.tick(b.report(kServedLate, 3));
  b.tick(b.report(kServedLate, 3));
  b.idle(2);
  b.expect(b.time_to_offer(0x7b2, 3) == 64 + kArmToOffer, "served late stops at the minimum");
  b.expect(b.model.served_late == 4, "four served-late reports seen");
  b.cfg = Config();
  b.idle(5);

  // A report acts in the cycle after it reaches the engine. An arm that
  // reaches the engine with it still reads the old delay, and an arm one
  // cycle later reads the new one.
  b.phase = "registered report";
  b.reset();
  {
    Inputs in = b.report(kUnused, 2);
    in.arm = true;
    in.arm_addr = 0x7c0;
    in.arm_reader = 2;
    b.tick(in);
    int n = 1;
    Inputs next;
    next.ready = true;
    while (n < 200 && !b.tick(next).valid) n++;
    b.expect(n == 64 + kArmToOffer, "an arm with the report reads the delay before it");
  }
  b.tick(b.report(kUnused, 2));
  b.expect(b.time_to_offer(0x7c1, 2) == 192 + kArmToOffer, "an arm a cycle after the report reads the delay after it");
  b.idle(5);

  // LATE and SERVED_LATE share one path: with the step above the delay
  // both store the minimum, which stays when the minimum is lowered
  b.phase = "late floor";
  b.cfg = Config();
  b.cfg.delay_min = 300;
  b.cfg.delay_step = 400;
  b.reset();
  b.tick(b.report(kLate, 4));
  b.tick(b.report(kServedLate, 5));
  b.cfg.delay_min = 64;
  b.idle(2);
  b.expect(b.time_to_offer(0x7d0, 4) == 300 + kArmToOffer, "LATE with the step above the delay stores the minimum");
  b.expect(b.time_to_offer(0x7d1, 5) == 300 + kArmToOffer, "SERVED_LATE stores the same");
  b.cfg = Config();
  b.idle(5);

  // A late kill of a slot that already fell due leaves the delay alone,
  // while one of a slot still timing takes a step off
  b.phase = "late kill of a due slot";
  b.cfg = Config();
  b.cfg.delay_step = 100;
  b.reset();
  b.tick(b.report(kUnused, 3));
  b.idle(2);
  {
    Inputs a = b.arm(0x7e0, 1, 3);
    a.ready = false;
    b.tick(a);
    a.arm_addr = 0x7e1;
    b.tick(a);
    a.arm_addr = 0x7e2;
    b.tick(a);
    b.idle(180, false);
    b.expect(b.model.issue_valid && b.model.issue_addr == 0x7e0 && b.model.slot[1].due,
             "the first push waits in the issue register and the second is due");
    Inputs k = b.kill(0x7e1, true);
    b.tick(k);
    b.idle(3, false);
    b.expect(b.model.late_kills == 0, "the late kill of the due slot is not counted as late");
    b.idle(3);
  }
  b.expect(b.time_to_offer(0x7e3, 3) == 164 + kArmToOffer, "a late kill of a due slot leaves the delay");
  b.tick(b.arm(0x7e4, 1, 3));
  b.idle(10);
  {
    Inputs k = b.kill(0x7e4, true);
    b.tick(k);
  }
  b.idle(3);
  b.expect(b.time_to_offer(0x7e5, 3) == 64 + kArmToOffer, "a late kill of a slot still timing takes a step off");
  b.idle(5);

  // Expiry order: a full table with ready low, then the pushes in order
  b.phase = "order";
  b.reset();
  for (int i = 0; i < kSlots; i++) b.tick(b.arm(0x1000 + 7 * i, i % 8, (i + 3) % 8));
  uint64_t lost_before = b.lost_seen;
  {
    // The lost event leaves a register two cycles after the arm's input cycle
    Inputs a = b.arm(0x9999, 1, 2);
    a.ready = false;
    std::vector<bool> lost;
    lost.push_back(b.tick(a).lost);
    for (int i = 0; i < 3; i++) lost.push_back(b.tick(Inputs{}).lost);
    b.expect(lost == std::vector<bool>({false, false, true, false}), "the lost event two cycles after the arm");
  }
  b.expect(b.model.full == 1, "arm lost on a full table");
  b.expect(b.lost_seen == lost_before + 1, "lost arm reported on ev_push_arm_lost");
  b.idle(117, false);
  std::vector<uint64_t> order;
  for (int n = 0; n < 80; n++) {
    Inputs in;
    in.ready = true;
    Outputs out = b.tick(in);
    if (out.valid) order.push_back(out.addr);
  }
  bool in_order = order.size() == kSlots;
  for (size_t i = 0; in_order && i < order.size(); i++) in_order = order[i] == 0x1000 + 7 * i;
  b.expect(in_order, "pushes offered oldest expiry first, one a cycle");

  // Same-cycle expiries go by slot number
  b.phase = "same-cycle order";
  b.cfg.delay_min = 100;
  b.cfg.delay_max = 100;
  b.reset();
  b.tick(b.arm(0x50, 0, 1));
  b.cfg.delay_min = 99;
  b.cfg.delay_max = 99;
  b.tick(b.arm(0x51, 0, 1));
  b.cfg = Config();
  b.idle(130);
  b.expect(b.model.issued == 2, "both same-cycle expiries issued");

  // Delay adaptation at its bounds
  b.phase = "delay bounds";
  b.cfg.delay_min = 64;
  b.cfg.delay_max = 400;
  b.cfg.delay_step = 100;
  b.reset();
  for (int i = 0; i < 3; i++) b.tick(b.report(kUnused, 6));
  b.idle(2);
  b.expect(b.time_to_offer(0x600, 6) == 364 + kArmToOffer, "three unused reports: 64 + 300");
  b.tick(b.report(kDropped, 6));
  b.idle(2);
  b.expect(b.time_to_offer(0x601, 6) == 400 + kArmToOffer, "delay held at the maximum");
  b.expect(b.time_to_offer(0x602, 5) == 64 + kArmToOffer, "another consumer keeps its own delay");
  for (int i = 0; i < 6; i++) b.tick(b.report(kLate, 6));
  b.idle(2);
  b.expect(b.time_to_offer(0x603, 6) == 64 + kArmToOffer, "late reports stop at the minimum");
  b.tick(b.report(kCancelled, 6));
  b.tick(b.report(kUsed, 6));
  b.idle(2);
  b.expect(b.time_to_offer(0x604, 6) == 64 + kArmToOffer, "cancelled and used leave the delay");
  // A new maximum applies to arms that reach the engine in the cycle of
  // the write or later, and the stored delay comes back when the maximum
  // rises again
  b.cfg.delay_step = 64;
  b.idle(1);
  for (int i = 0; i < 5; i++) b.tick(b.report(kUnused, 2));
  b.idle(2);
  b.expect(b.time_to_offer(0x605, 2, [&b] { b.cfg.delay_max = 150; }) == 384 + kArmToOffer,
           "an arm a cycle before the write keeps the old maximum");
  b.expect(b.time_to_offer(0x606, 2) == 150 + kArmToOffer, "the lower maximum clamps an arm in the cycle of the write");
  b.cfg.delay_max = 4096;
  b.idle(2);
  b.expect(b.time_to_offer(0x607, 2) == 384 + kArmToOffer, "the stored delay reads again under the higher maximum");

  // The same holds for the step
  b.tick(b.report(kLate, 2));
  b.cfg.delay_step = 10;
  b.tick(b.report(kLate, 2));
  b.idle(2);
  b.expect(b.time_to_offer(0x608, 2) == 384 - 64 - 10 + kArmToOffer, "a report uses the step of the cycle in which it reached the engine");

  // Saturation at the top of the range and steps past the bounds
  b.cfg.delay_min = 8000;
  b.cfg.delay_max = 8191;
  b.cfg.delay_step = 8191;
  b.idle(2);
  b.tick(b.report(kUnused, 3));
  b.idle(2);
  b.expect(b.time_to_offer(0x609, 3) == 8191 + kArmToOffer, "a step past the maximum stops at the maximum");
  b.tick(b.report(kLate, 3));
  b.idle(2);
  b.expect(b.time_to_offer(0x60a, 3) == 8000 + kArmToOffer, "a step past zero stops at the minimum");
  b.cfg.delay_min = 0;
  b.idle(2);
  b.tick(b.report(kLate, 3));
  b.idle(2);
  b.expect(b.time_to_offer(0x60b, 3) == 1 + kArmToOffer, "a delay of zero acts as one cycle");
  b.cfg.delay_min = 300;
  b.cfg.delay_max = 200;
  b.cfg.delay_step = 50;
  b.idle(2);
  b.tick(b.report(kUnused, 3));
  b.idle(2);
  b.expect(b.time_to_offer(0x60c, 3) == 300 + kArmToOffer, "crossed bounds read as the minimum");
  b.cfg = Config();

  // Throttle at issue: arms are taken whatever the bucket holds, and the
  // oldest due push is loaded while the bucket, the pushes in the tracker
  // and the issue register stay below the cap plus the slot count, else
  // dropped. USED, SERVED_LATE, LATE, CANCELLED and drains make room.
  b.phase = "throttle";
  b.cfg = Config();
  b.cfg.cap = 3;
  b.cfg.leak = 4;
  b.reset();
  // Whether the push armed now is dropped at its deadline, counted once,
  // and otherwise when it is offered; the step runs after the arm
  auto fate = [&b](uint64_t addr, auto step) {
    uint64_t drops = b.drops_seen;
    int offered = b.time_to_offer(addr, 1, step, 64 + 20);
    return std::make_pair(offered, b.drops_seen - drops);
  };
  auto nothing = [] {};
  const std::pair<int, uint64_t> dropped = {-1, 1};
  const std::pair<int, uint64_t> on_time = {64 + kArmToOffer, 0};
  for (int i = 0; i < 3 + kSlots; i++) b.tick(b.report(kIssued, 1));
  b.idle(2);
  b.expect(fate(0x700, nothing) == dropped, "with the bucket at the limit the push is dropped at its deadline");
  b.expect(b.model.arms == 1 && b.model.throttled == 1, "the arm was taken and its push dropped by the throttle");
  b.expect(fate(0x701, [&b] { b.tick(b.report(kUsed, 1)); }) == on_time, "a USED report before the deadline makes room");
  b.expect(fate(0x702, nothing) == dropped, "the taken push counts until its report");
  b.expect(fate(0x703, [&b] { b.tick(b.report(kCancelled, 1)); }) == on_time,
           "a CANCELLED report ends the taken push and makes room");
  b.tick(b.report(kIssued, 1));
  b.idle(2);
  auto reads = [&b](int n) {
    for (int i = 0; i < n; i++) {
      Inputs in;
      in.remote_read = true;
      b.tick(in);
    }
  };
  b.expect(fate(0x704, [&] { reads(3); }) == dropped, "three reads do not drain with a leak of four");
  b.expect(fate(0x705, [&] { reads(1); }) == on_time, "the fourth read drains");
  b.tick(b.report(kIssued, 1));
  b.idle(2);
  b.expect(fate(0x706, [&b] { b.tick(b.report(kServedLate, 1)); }) == on_time, "a SERVED_LATE report returns the charge");
  b.tick(b.report(kIssued, 1));
  for (int i = 0; i < 600; i++) b.tick(b.report(kIssued, 1));
  b.idle(2);
  b.expect(b.model.bucket == kBucketMax, "bucket saturates");
  b.cfg.en = false;
  b.cfg.cap = 255;
  b.cfg.leak = 1;
  reads(600);
  uint64_t arms_before = b.model.arms;
  b.tick(b.arm(0x707, 0, 1));
  b.idle(2);
  b.expect(b.model.bucket == 0 && b.model.arms == arms_before, "bucket empties, and push disable blocks arming");
  b.cfg = Config();
  b.idle(80);

  // The first arms of a step with the bucket full of the last step's
  // charges: every arm takes a slot, and the USED reports that come before
  // the deadlines let every push go
  b.phase = "throttle at the start of a step";
  b.cfg = Config();
  b.cfg.cap = 3;
  b.reset();
  for (int i = 0; i < 3 + kSlots; i++) b.tick(b.report(kIssued, 2));
  b.idle(2);
  for (int i = 0; i < 5; i++) b.tick(b.arm(0x740 + i, 1, 2));
  b.idle(2);
  b.expect(b.model.arms == 5, "five arms taken with the bucket full");
  for (int i = 0; i < 5; i++) b.tick(b.report(kUsed, 2));
  std::vector<uint64_t> released;
  for (const auto& offer : take_offers(b, 100)) released.push_back(offer.first);
  b.expect(released == std::vector<uint64_t>({0x740, 0x741, 0x742, 0x743, 0x744}),
           "every push of the step leaves once the USED reports are in");
  uint64_t drops_step = b.drops_seen;
  b.expect(b.time_to_offer(0x745, 2, 100) == -1 && b.drops_seen == drops_step + 1,
           "a sixth push without a report is dropped at its deadline");
  b.idle(20);

  // Quiesce
  b.phase = "quiesce";
  b.reset();
  uint64_t drops_before = b.drops_seen;
  for (int i = 0; i < 10; i++) b.tick(b.arm(0x800 + i, 1, 2));
  b.idle(50);
  {
    Inputs q;
    q.quiesce = true;
    for (int i = 0; i < 30; i++) {
      q.arm = i == 5;
      q.arm_addr = 0x8ff;
      Outputs out = b.tick(q);
      b.expect(!out.valid, "nothing offered under quiesce");
    }
  }
  b.expect(b.model.arms == 10, "nothing armed under quiesce");
  b.idle(100);
  b.expect(b.model.issued == 0 && b.drops_seen - drops_before == 10, "quiesce drops every armed push");
  b.expect(b.dut->push_idle, "idle after the drops are counted");

  // The engine's gate under the power manager's rule, whose hold is one cycle.
  // Every input opens it in the cycle after it reaches the engine, when it
  // leaves the input register, and never in its own cycle.
  b.phase = "gate";
  b.gated = true;
  b.cfg = Config();
  b.cfg.delay_min = 3000;
  b.cfg.delay_max = 3000;
  b.reset();
  uint64_t gated_before = b.gated_cycles;
  b.idle(600);
  b.expect(b.gated_cycles > gated_before && !b.enabled,
           "an engine with nothing armed is gated once the reset hold has run out");
  auto enables = [&b](const Inputs& in, int after) {
    std::vector<bool> seen;
    b.tick(in);
    seen.push_back(b.enabled);
    for (int i = 0; i < after; i++) {
      b.idle(1);
      seen.push_back(b.enabled);
    }
    return seen;
  };
  const std::vector<bool> opened = {false, true, true, false};
  uint64_t arm_at = b.model.cycle;
  b.expect(enables(b.arm(0x900, 1, 2), 3) == opened, "an arm opens the gate for one cycle and the hold");
  b.idle(10);
  b.expect(enables(b.report(kUnused, 3), 3) == opened, "a report opens the gate");
  b.idle(10);
  {
    Inputs in;
    in.remote_read = true;
    b.expect(enables(in, 3) == opened, "a remote read opens the gate");
  }
  b.idle(10);
  b.tick(b.arm(0x901, 1, 2));
  b.idle(10);
  {
    // The drop is reported in the next cycle, which keeps the gate open
    // one cycle longer
    Inputs in = b.kill(0x901);
    uint64_t drops = b.drops_seen;
    const std::vector<bool> kill_opened = {false, true, true, true, true, false};
    b.expect(enables(in, 5) == kill_opened, "a kill opens the gate until its drop is counted");
    b.expect(b.drops_seen == drops + 1, "the kill counted one drop");
  }

  // The armed line falls due with the gate closed: the deadline compare
  // opens it a cycle later, and the push leaves exactly at its deadline
  b.phase = "gate at a deadline";
  std::vector<bool> window;
  int offered = -1;
  while (b.model.cycle < arm_at + 3000 + 10) {
    Inputs in;
    in.ready = true;
    bool valid = b.tick(in).valid;
    if (b.model.cycle > arm_at + 3000 - 10) {
      window.push_back(b.enabled);
      if (valid && offered < 0) offered = static_cast<int>(b.model.cycle - 1 - arm_at);
    }
  }
  b.expect(offered == 3000 + kArmToOffer, "the push armed before the quiet spell is offered at its deadline");
  // The window starts at the arm plus 2,990. The compare matches at the arm
  // plus 3,001, and the gate first opens in the next cycle.
  const size_t first = 11;
  b.expect(window.size() > first + 1 && !window[first] && window[first + 1],
           "the gate opens in the cycle after the deadline compare, not before");

  // A kill, a re-arm or quiesce in the cycle after the deadline compare,
  // with the gate closed before it: each wins over the due mark
  b.phase = "events after the compare";
  auto armed_at_cycle = [&b](uint64_t addr) {
    uint64_t at = b.model.cycle;
    b.tick(b.arm(addr, 1, 2));
    return at;
  };
  auto idle_until = [&b](uint64_t until) {
    while (b.model.cycle < until) b.idle(1);
  };
  {
    // The compare matches in the arm's cycle plus 3,001, so an input in
    // that cycle acts in the next one, with the match bit
    uint64_t at = armed_at_cycle(0x910);
    idle_until(at + 3001);
    b.expect(!b.enabled, "the gate is closed in the cycle of the compare");
    Inputs k = b.kill(0x910);
    k.ready = true;
    uint64_t drops = b.drops_seen, issued = b.model.issued;
    b.tick(k);
    b.idle(10);
    b.expect(b.drops_seen == drops + 1 && b.model.issued == issued, "a kill after the compare frees the slot");

    at = armed_at_cycle(0x911);
    idle_until(at + 3001);
    uint64_t rearmed_at = b.model.cycle;
    Inputs a = b.arm(0x911, 4, 5);
    b.tick(a);
    std::vector<std::pair<uint64_t, uint64_t>> got = take_offers(b, 3010);
    std::vector<std::pair<uint64_t, uint64_t>> want = {{0x911, rearmed_at + 3000 + kArmToOffer}};
    b.expect(got == want, "a re-arm after the compare restarts the timing");

    at = armed_at_cycle(0x912);
    idle_until(at + 3002);
    drops = b.drops_seen;
    issued = b.model.issued;
    Inputs q;
    q.quiesce = true;
    b.tick(q);
    b.idle(10);
    b.expect(b.drops_seen == drops + 1 && b.model.issued == issued, "quiesce in the cycle of the match drops the slot");
  }

  // Quiesce with armed lines opens the gate in its own cycle and drops them
  b.phase = "gate at quiesce";
  b.tick(b.arm(0x902, 1, 2));
  b.tick(b.arm(0x903, 1, 2));
  b.idle(10);
  {
    uint64_t drops = b.drops_seen;
    Inputs q;
    q.quiesce = true;
    std::vector<bool> seen = enables(q, 0);
    b.expect(seen[0], "quiesce with lines armed opens the gate in its own cycle");
    b.idle(10);
    b.expect(b.drops_seen == drops + 2 && b.dut->push_idle, "quiesce dropped both armed lines");
  }

  // Armed lines through a quiet spell: the gate stays closed while they
  // wait, every push leaves at its deadline and nothing is dropped
  b.phase = "quiet";
  b.reset();
  b.idle(600);
  uint64_t before = b.drops_seen;
  uint64_t quiet_before = b.quiet_dues;
  uint64_t armed_gated_before = b.armed_gated;
  std::vector<std::pair<uint64_t, uint64_t>> expected_offers;
  for (int i = 0; i < kSlots; i++) {
    expected_offers.push_back({0x900 + i, b.model.cycle + 3000 + kArmToOffer});
    b.tick(b.arm(0x900 + i, 1, 2));
    b.idle(7);
  }
  gated_before = b.gated_cycles;
  std::vector<std::pair<uint64_t, uint64_t>> quiet_offers = take_offers(b, 3300);
  b.expect(b.model.issued == kSlots, "every push armed before a quiet spell is issued");
  b.expect(quiet_offers == expected_offers, "every push armed before a quiet spell leaves at its deadline");
  b.expect(b.drops_seen == before, "nothing dropped in a quiet spell");
  b.expect(b.quiet_dues - quiet_before == kSlots, "every deadline fell due with no arrival for longer than the hold");
  b.expect(b.armed_gated - armed_gated_before > 2500, "the gate stays closed while lines are only armed");
  b.expect(b.gated_cycles > gated_before, "the engine is gated again once its last push has left");

  // The home tracker takes no push for a while after the first deadline,
  // a second deadline passes meanwhile, and a report and a kill come in
  // otherwise quiet cycles
  b.phase = "tracker full";
  b.cfg = Config();
  b.reset();
  b.idle(600);
  auto held = [](Inputs in) {
    in.ready = false;
    return in;
  };
  b.tick(held(b.arm(0xa00, 1, 2)));
  b.idle(50, false);
  b.tick(held(b.arm(0xa01, 1, 2)));
  b.tick(held(b.arm(0xa02, 1, 2)));
  b.idle(200, false);
  b.tick(held(b.report(kUnused, 3)));
  b.idle(100, false);
  {
    Inputs k = b.kill(0xa02);
    b.tick(k);
  }
  b.idle(100, false);
  b.expect(b.model.issued == 0, "nothing issued while the tracker takes no push");
  b.idle(20);
  b.expect(b.model.issued == 2 && b.model.kills == 1, "both due pushes issued once the tracker takes them");
  b.expect(b.time_to_offer(0xa03, 3) == 128 + kArmToOffer, "a report in a quiet cycle moved its consumer's delay");
  b.idle(20);
  b.gated = false;

  // Deadlines across the wrap of the 13-bit count, the earliest freed first
  b.phase = "wrap";
  b.cfg = Config();
  b.cfg.delay_step = 136;
  b.reset();
  b.tick(b.report(kUnused, 1));
  b.idle(8100 - 1 - static_cast<int>(b.model.cycle));
  b.tick(b.arm(0xc00, 0, 1));
  b.tick(b.arm(0xc01, 0, 2));
  {
    Inputs k = b.kill(0xc01);
    b.tick(k);
  }
  int offered_at = -1;
  for (int n = 3; n < 400 && offered_at < 0; n++) {
    Inputs in;
    in.ready = true;
    if (b.tick(in).valid) offered_at = n;
  }
  b.expect(offered_at == 200 + kArmToOffer, "a deadline past the wrap is offered on time after the earlier slot was freed");
  b.idle(5);

  // Kill and re-arm of the line in the issue register are ignored
  b.phase = "issuing";
  b.reset();
  b.tick(b.arm(0xb00, 1, 2));
  b.idle(70, false);
  {
    Inputs k = b.kill(0xb00);
    b.tick(k);
    Inputs a = b.arm(0xb00, 4, 5);
    a.ready = false;
    b.tick(a);
  }
  o = b.tick(Inputs{});
  b.expect(o.valid && o.writer == 1, "push in the issue register untouched by kill and re-arm");
  b.idle(5);
  b.expect(b.model.issued == 1, "push issued once");
}

// The cases of the review rows on the engine's gate and its cycle count,
// with the times that the specification gives: a slot armed in cycle t with
// delay d is offered from t + d + 4, due slots load oldest first, one a
// cycle, and the throttle takes every report and remote read whenever it
// comes
void directed_gate_and_wrap(Bench& b) {
  auto held = [](Inputs in) {
    in.ready = false;
    return in;
  };

  // The home tracker takes no push at the first deadline, and two more
  // slots fall due while that push waits in the issue register
  b.phase = "reserve full at a deadline";
  b.gated = true;
  b.cfg = Config();
  b.cfg.delay_min = 100;
  b.cfg.delay_max = 100;
  b.reset();
  b.idle(600, false);
  uint64_t armed_x = b.model.cycle;
  b.tick(held(b.arm(0xd00, 1, 2)));
  b.idle(9, false);
  b.tick(held(b.arm(0xd01, 1, 3)));
  b.idle(9, false);
  b.tick(held(b.arm(0xd02, 1, 4)));
  uint64_t first_valid = 0;
  bool steady = true;
  while (b.model.cycle < armed_x + 150) {
    uint64_t at = b.model.cycle;
    Outputs o = b.tick(Inputs{});
    if (o.valid && !first_valid) first_valid = at;
    if (first_valid && (!o.valid || o.addr != 0xd00)) steady = false;
  }
  b.expect(first_valid == armed_x + 100 + kArmToOffer, "the first push is offered d + 4 cycles after its arm with ready low");
  b.expect(steady, "the waiting push stays offered, unchanged, while ready is low");
  b.expect(b.dut->push_busy, "push_busy high while due pushes wait");
  uint64_t ready_at = b.model.cycle;
  auto offers = take_offers(b, 10);
  bool in_order = offers.size() == 3 && offers[0] == std::make_pair(uint64_t{0xd00}, ready_at) &&
                  offers[1] == std::make_pair(uint64_t{0xd01}, ready_at + 1) &&
                  offers[2] == std::make_pair(uint64_t{0xd02}, ready_at + 2);
  b.expect(in_order, "the pushes that fell due while the first waited follow it in deadline order, one a cycle");
  b.idle(5);
  b.expect(b.dut->push_idle, "the engine is idle once the three pushes are taken");

  // ISSUED and USED reports in quiet cycles, seen through the throttle.
  // With a cap of 0 the limit is the slot count, and 31 charges leave room
  // for one more. A quiet ISSUED report then has the next push dropped at
  // its deadline, and a quiet USED report before a deadline lets the push
  // go. A report missed while the gate was closed would show as the wrong
  // fate of a push.
  b.phase = "reports in quiet cycles";
  b.cfg = Config();
  b.cfg.cap = 0;
  b.cfg.leak = 0;
  b.reset();
  b.idle(600);
  // An input that reaches the engine in a quiet cycle, and whether only its
  // own wake term opened the gate in the next one
  auto quiet_input = [&b](const Inputs& in) {
    b.tick(in);
    uint64_t before = b.quiet_arrivals;
    Inputs next;
    next.ready = true;
    b.tick(next);
    return b.quiet_arrivals == before + 1;
  };
  for (int i = 0; i < kSlots - 1; i++) b.tick(b.report(kIssued, 5));
  b.idle(50);
  b.expect(quiet_input(b.report(kIssued, 5)), "the ISSUED report came in a quiet cycle");
  b.idle(40);
  uint64_t drops_quiet = b.drops_seen;
  b.expect(b.time_to_offer(0xe00, 5, 64 + 20) == -1 && b.drops_seen == drops_quiet + 1,
           "after the quiet ISSUED report the push is dropped at its deadline");
  bool quiet_used = false;
  int offered_quiet = b.time_to_offer(0xe01, 5, [&] {
    b.idle(20);
    quiet_used = quiet_input(b.report(kUsed, 5));
  });
  b.expect(quiet_used, "the USED report came in a quiet cycle");
  b.expect(offered_quiet == 64 + kArmToOffer, "after the quiet USED report the push leaves at its deadline");
  b.idle(40);

  // A remote read that drains the bucket in a quiet cycle
  b.phase = "remote reads in quiet cycles";
  b.cfg = Config();
  b.cfg.cap = 0;
  b.cfg.leak = 2;
  b.reset();
  b.idle(600);
  for (int i = 0; i < kSlots; i++) b.tick(b.report(kIssued, 5));
  b.idle(40);
  bool quiet_reads = false;
  offered_quiet = b.time_to_offer(0xe80, 5, [&] {
    Inputs in;
    in.remote_read = true;
    b.idle(10);
    quiet_reads = quiet_input(in);
    b.idle(10);
    quiet_reads = quiet_reads && quiet_input(in);
  });
  b.expect(quiet_reads, "both reads came in quiet cycles");
  b.expect(offered_quiet == 64 + kArmToOffer, "the second quiet read drains and the push leaves at its deadline");
  b.idle(40);

  // Delay reports in quiet cycles: two UNUSED and one LATE move consumer
  // 6's delay from 64 to 128
  b.phase = "delay reports in quiet cycles";
  b.cfg = Config();
  b.reset();
  b.idle(600);
  uint64_t quiet_before = b.quiet_arrivals;
  b.tick(b.report(kUnused, 6));
  b.idle(30);
  b.tick(b.report(kDropped, 6));
  b.idle(30);
  b.tick(b.report(kUnused, 6));
  b.idle(30);
  b.tick(b.report(kLate, 6));
  b.idle(30);
  b.expect(b.quiet_arrivals == quiet_before + 4, "the four reports came in quiet cycles");
  b.expect(b.time_to_offer(0xf00, 6) == 64 + 128 + kArmToOffer, "three rises and one fall of 64 from the minimum of 64");
  b.idle(20);
  b.gated = false;

  // Slots armed around the wrap of the 13-bit count, with deadlines on both
  // sides of it and on its last and first values. Consumer delays: 1 at 64,
  // 2 at 80, 3 at 100, 4 at 200 and 7 at 4,000.
  b.phase = "armed across the wrap";
  b.cfg = Config();
  b.cfg.delay_step = 4;
  b.reset();
  for (int i = 0; i < 4; i++) b.tick(b.report(kUnused, 2));
  for (int i = 0; i < 9; i++) b.tick(b.report(kUnused, 3));
  for (int i = 0; i < 34; i++) b.tick(b.report(kUnused, 4));
  b.cfg.delay_step = 3936;
  b.idle(2);
  b.tick(b.report(kUnused, 7));
  b.cfg.delay_step = 64;
  struct Armed {
    uint64_t line;
    int reader, delay;
    uint64_t at;
  };
  // Count at the arm, line, consumer and delay
  std::vector<Armed> armed = {
      {0xa100, 4, 200, 8100},  // deadline 8300, 108 after the wrap
      {0xa101, 1, 64, 8101},   // 8165, the earliest, killed first
      {0xa102, 3, 100, 8102},  // 8202
      {0xa103, 7, 4000, 8103}, // 12103
      {0xa104, 2, 80, 8104},   // 8184
      {0xa105, 1, 64, 8127},   // 8191, the last value of the count
      {0xa106, 1, 64, 8128},   // 8192, its first value again
  };
  for (const Armed& a : armed) {
    b.idle(static_cast<int>(a.at - b.model.cycle));
    b.tick(b.arm(a.line, 0, a.reader));
  }
  b.idle(static_cast<int>(8150 - b.model.cycle));
  {
    Inputs k = b.kill(0xa101);
    k.ready = true;
    b.tick(k);
  }
  std::vector<std::pair<uint64_t, uint64_t>> want;
  for (const Armed& a : armed) {
    if (a.line != 0xa101) want.push_back({a.line, a.at + a.delay + kArmToOffer});
  }
  std::sort(want.begin(), want.end(), [](const auto& x, const auto& y) { return x.second < y.second; });
  offers = take_offers(b, static_cast<int>(12200 - b.model.cycle));
  bool on_time = offers == want;
  for (size_t i = 0; i < offers.size(); i++) {
    auto expected = i < want.size() ? want[i] : std::make_pair(uint64_t{0}, uint64_t{0});
    if (offers[i] != expected && b.errors < 20) {
      std::printf("  wrap: offer %zu line %" PRIx64 " at %" PRIu64 ", expected line %" PRIx64 " at %" PRIu64 "\n", i,
                  offers[i].first, offers[i].second, expected.first, expected.second);
    }
  }
  b.expect(on_time, "every slot armed around the wrap is offered d + 4 cycles after its arm, the killed one never");

  // The same slots with the earliest taken instead of killed
  b.phase = "armed across the wrap, earliest taken";
  b.cfg = Config();
  b.cfg.delay_step = 16;
  b.reset();
  b.tick(b.report(kUnused, 2));
  b.idle(static_cast<int>(8180 - b.model.cycle));
  uint64_t a_at = b.model.cycle;
  b.tick(b.arm(0xa200, 0, 1));  // deadline 8244, past the wrap
  b.tick(b.arm(0xa201, 0, 2));  // 80 cycles, deadline 8261
  offers = take_offers(b, 200);
  want = {{0xa200, a_at + 64 + kArmToOffer}, {0xa201, a_at + 1 + 80 + kArmToOffer}};
  b.expect(offers == want, "both pushes past the wrap offered on time, the earlier one first");
  b.idle(5);
}

// Random traffic with random ready, configuration changes and resets. In
// the gated run the engine sits behind the power manager's gate, and busy
// spells alternate with quiet ones in which arrivals are rare and deadlines
// long.
void random_traffic(Bench& b, uint64_t cycles, bool gated) {
  b.phase = gated ? "random gated" : "random";
  b.gated = gated;
  b.cfg = Config();
  b.reset();
  std::uniform_int_distribution<int> pct(0, 99);
  int ready_bias = 70;
  int quiesce_left = 0;
  bool quiet = false;
  std::vector<uint64_t> pool;
  for (int i = 0; i < 48; i++) pool.push_back((b.rng() & 0x3ffffffffull) | 1);
  for (uint64_t n = 0; n < cycles; n++) {
    if (n % 2000 == 0) {
      quiet = gated && pct(b.rng) < 50;
      b.cfg.en = pct(b.rng) < 90;
      b.cfg.delay_min = 1 + b.rng() % 60;
      b.cfg.delay_max = b.cfg.delay_min + b.rng() % 200;
      if (pct(b.rng) < 10) b.cfg.delay_max = b.cfg.delay_min / 2;
      if (pct(b.rng) < 5) b.cfg.delay_min = 0;
      b.cfg.delay_step = b.rng() % 40;
      if (pct(b.rng) < 10) {
        // Anywhere in the field, for the saturation at its ends
        b.cfg.delay_min = b.rng() % 8192;
        b.cfg.delay_max = b.rng() % 8192;
        b.cfg.delay_step = b.rng() % 8192;
      }
      if (quiet) {
        b.cfg.delay_min = 100 + b.rng() % 1500;
        b.cfg.delay_max = b.cfg.delay_min + b.rng() % 2500;
      }
      b.cfg.cap = b.rng() % 24;
      b.cfg.leak = b.rng() % 6;
      ready_bias = 10 + b.rng() % 91;
    }
    if (n % 9973 == 9000) {
      // Reset in traffic, with an arm in the first cycle after it
      b.reset(1 + b.rng() % 3);
      b.tick(b.arm(pool[b.rng() % pool.size()], b.rng() % 8, b.rng() % 8));
      continue;
    }
    // Rates in percent, per thousand in a quiet spell
    int scale = quiet ? 1000 : 100;
    std::uniform_int_distribution<int> roll(0, scale - 1);
    Inputs in;
    in.arm = roll(b.rng) < 30;
    in.arm_addr = pool[b.rng() % pool.size()];
    in.arm_writer = b.rng() % 8;
    in.arm_reader = b.rng() % 8;
    in.kill = roll(b.rng) < 8;
    in.kill_addr = pct(b.rng) < 70 ? pool[b.rng() % pool.size()] : b.rng() & 0x3ffffffffull;
    in.kill_late = pct(b.rng) < 50;
    in.ready = pct(b.rng) < ready_bias;
    in.rpt = roll(b.rng) < 25;
    in.rpt_kind = b.rng() % 8;
    in.rpt_reader = b.rng() % 8;
    in.remote_read = roll(b.rng) < 40;
    if (quiesce_left == 0 && pct(b.rng) < 1 && pct(b.rng) < 20) quiesce_left = 1 + b.rng() % 40;
    if (quiesce_left) {
      in.quiesce = true;
      quiesce_left--;
    }
    b.tick(in);
  }
  b.idle(300);
  b.gated = false;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1, cycles = 200000;
  int max_errors = 0;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[i + 1], nullptr, 0);
    if (!std::strcmp(argv[i], "--cycles") && i + 1 < argc) cycles = std::strtoull(argv[i + 1], nullptr, 0);
    if (!std::strcmp(argv[i], "--maxerr") && i + 1 < argc) max_errors = std::atoi(argv[i + 1]);
  }
  Bench b(argc, argv, seed);
  b.max_errors = max_errors;
  std::printf("Push engine, seed %" PRIu64 "\n", seed);

  directed(b);
  directed_gate_and_wrap(b);
  uint64_t directed_errors = b.errors;
  b.totals = Model();
  random_traffic(b, cycles - cycles / 2, false);
  uint64_t gated_before = b.gated_cycles, quiet_before = b.quiet_dues, armed_before = b.armed_gated;
  random_traffic(b, cycles / 2, true);
  b.reset();
  const Model& m = b.totals;

  // Random traffic must have reached the cases it is meant to mix
  std::printf("random: %" PRIu64 " offers taken, %" PRIu64 " drops, arms %" PRIu64 " re-arms %" PRIu64
              " kills %" PRIu64 " full %" PRIu64 " dropped by the throttle %" PRIu64 " quiesce drops %" PRIu64
              " waited picks %" PRIu64 " late kills %" PRIu64 " learned delays %" PRIu64 " served late %" PRIu64 "\n",
              b.offers_seen, b.drops_seen, m.arms, m.rearms, m.kills, m.full, m.throttled, m.mass, m.late_pick,
              m.late_kills, m.learned, m.served_late);
  b.expect(m.arms > 0 && m.rearms > 0 && m.kills > 0 && m.mass > 0 && m.throttled > 0 && m.issued > 0 &&
               m.late_kills > 0 && m.learned > 0 && m.served_late > 0,
           "random traffic covers arm, re-arm, kill, late kill, throttle, quiesce drop, served late and issue");
  std::printf("random gated: %" PRIu64 " cycles with the engine gated, %" PRIu64 " of them with a line armed, %" PRIu64
              " deadlines with no arrival for longer than the hold\n",
              b.gated_cycles - gated_before, b.armed_gated - armed_before, b.quiet_dues - quiet_before);
  b.expect(b.gated_cycles > gated_before && b.armed_gated > armed_before && b.quiet_dues > quiet_before,
           "the gated run gates the engine with lines armed and has deadlines fall due in quiet cycles");

  glc::writeCoverage(b.ctx.get());
  if (b.errors) {
    std::printf("FAIL: %d errors (%" PRIu64 " in directed cases)\n", b.errors, directed_errors);
    return 1;
  }
  std::printf("PASS: %" PRIu64 " cycles\n", b.cycle);
  return 0;
}
