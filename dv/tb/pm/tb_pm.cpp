// Power manager testbench: random idle, arrival and standby inputs against a
// cycle model written from the power manager's description
#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>

#include "Vglc_pm.h"
#include "../../coverage/write_coverage.h"
#include "../first_error.h"

static int errors = 0;
static uint64_t now = 0;

#define CHECK(cond, ...)                                      \
  do {                                                        \
    if (!(cond)) {                                            \
      errors++;                                               \
      if (errors <= 30) {                                     \
        std::printf("ERROR cycle %lu: ", (unsigned long)now); \
        std::printf(__VA_ARGS__);                             \
        std::printf("\n");                                    \
      }                                                       \
      stop_at_max_errors(errors);                             \
    }                                                         \
  } while (0)

namespace {

constexpr int kLinks = 3;
constexpr int kGates = 9;
constexpr int kHt = 0, kRt = 1, kDir = 2, kMsg = 3, kRtr = 4, kLink0 = 5, kPush = 8;
constexpr int kHtBank0 = 9, kRtBank0 = 13;
constexpr unsigned kAllEnables = (1u << 17) - 1;
constexpr unsigned kHoldAfterReset = 511;

std::mt19937_64 rng;
bool chance(int percent) { return int(rng() % 100) < percent; }

// Inputs of one cycle
struct Inputs {
  bool reset = false;
  bool quiesce = false, gateEn = true, stbyEn = true, write = false;
  unsigned hold = 16, idleTime = 128, linkIdleTime = 512;
  unsigned linkEn = 7, linkFailed = 0;
  bool sp = true, rt = true, ht = true, dir = true, msg = true, rtr = true, push = true;
  // A push due or under issue, or a drop to count; push stays the engine's
  // idle output, low while any line is armed
  bool pushBusy = false;
  unsigned linkIdle = 7, standby = 0, stall = 7;
  unsigned htArrive = 0, rtArrive = 0, dirArrive = 0, msgArrive = 0, rtrArrive = 0, linkArrive = 0;
  unsigned pushArrive = 0;
  unsigned htBank = 0, rtBank = 0;
};

// State of the model
struct Model {
  bool quiesce = false, quiesceSeen = false, quiesced = false;
  unsigned unitIdle = 0;
  bool allIdle = false;
  unsigned idleCount = 0;
  bool instIdle = false;
  unsigned quiet[kLinks] = {};
  unsigned allow = 0;
  unsigned busy = 0;
  unsigned hold[kGates] = {};
  bool wakeAll = false;
  bool gateEn = true;
  unsigned stallPrev = 7;
  // Bank enables as counted, a cycle behind the gates
  unsigned banks = 0;
};

Model model;

unsigned present(const Inputs& in) { return in.linkEn & ~in.linkFailed & 7; }

bool allIdle(const Inputs& in) {
  unsigned links = (in.linkIdle | ~present(in)) & 7;
  // Armed lines are not work, a due push is
  return in.sp && in.rt && in.ht && in.dir && in.msg && in.rtr && links == 7 && !in.pushBusy;
}

unsigned busyOf(const Inputs& in) {
  unsigned b = 0;
  b |= (!in.ht) << kHt;
  b |= (!in.rt) << kRt;
  b |= (!in.dir) << kDir;
  b |= (!in.msg) << kMsg;
  b |= (!in.rtr) << kRtr;
  // An armed line alone leaves the push engine gated
  b |= unsigned(in.pushBusy) << kPush;
  for (int k = 0; k < kLinks; ++k) {
    // A sleeping link needs its clock while the router may hold a flit for it
    bool on = ((present(in) >> k) & 1) && (!((in.standby >> k) & 1) || !in.rtr);
    b |= unsigned(on) << (kLink0 + k);
  }
  return b;
}

unsigned arriveOf(const Inputs& in) {
  unsigned a = 0;
  a |= unsigned(in.htArrive != 0) << kHt;
  a |= unsigned(in.rtArrive != 0) << kRt;
  a |= unsigned(in.dirArrive != 0) << kDir;
  a |= unsigned(in.msgArrive != 0) << kMsg;
  a |= unsigned(in.rtrArrive != 0) << kRtr;
  // Quiesce drops the armed lines, which needs the engine's clock
  a |= unsigned(in.pushArrive != 0 || (model.quiesce && !in.push)) << kPush;
  for (int k = 0; k < kLinks; ++k) a |= unsigned(((in.linkArrive >> (4 * k)) & 15) != 0) << (kLink0 + k);
  return a;
}

// A tracker's bank enables count only while the tracker's own gate is open
unsigned bankEnables(const Inputs& in, unsigned units) {
  unsigned en = 0;
  if (units & (1u << kHt)) en |= (in.htBank & 15) << kHtBank0;
  if (units & (1u << kRt)) en |= (in.rtBank & 15) << kRtBank0;
  return en;
}

// Gate enables of this cycle, before the edge
unsigned expectedGates(const Inputs& in) {
  if (in.reset || !model.gateEn) return (1u << kGates) - 1;
  unsigned a = arriveOf(in), en = 0;
  for (int u = 0; u < kGates; ++u) {
    bool on = ((a >> u) & 1) || ((model.busy >> u) & 1) || model.wakeAll || model.hold[u] != 0;
    // A link gate closes only after two cycles of high stall
    if (u >= kLink0 && u < kLink0 + kLinks) {
      int k = u - kLink0;
      on = on || !(((in.stall >> k) & 1) && ((model.stallPrev >> k) & 1));
    }
    en |= unsigned(on) << u;
  }
  return en;
}

void modelEdge(const Inputs& in) {
  if (in.reset) {
    model = Model();
    model.busy = (1u << kGates) - 1;
    for (unsigned& h : model.hold) h = kHoldAfterReset;
    model.wakeAll = true;
    model.banks = 0;
    return;
  }
  Model next = model;
  next.quiesce = in.quiesce;
  next.quiesceSeen = model.quiesce;
  unsigned links = (in.linkIdle | ~present(in)) & 7;
  // Idle counts from the second cycle of quiesce, because the socket port
  // can take a request in the first. Once set, quiesced no longer waits for
  // the links.
  next.quiesced = model.quiesceSeen && model.quiesce && in.quiesce && in.sp && in.rt && in.ht && in.msg &&
                  in.rtr && (model.quiesced || links == 7) && in.push;
  next.unitIdle = unsigned(in.sp) | unsigned(in.rt) << 1 | unsigned(in.ht) << 2 | unsigned(in.dir) << 3 |
                  unsigned(in.msg) << 4 | unsigned(in.rtr) << 5 | (in.linkIdle & 7) << 6 | unsigned(in.push) << 9;
  next.allIdle = allIdle(in);
  next.idleCount = !model.allIdle ? 0 : std::min(model.idleCount + 1, 0xffffu);
  next.instIdle = model.allIdle && model.idleCount >= in.idleTime;
  next.allow = 0;
  for (int k = 0; k < kLinks; ++k) {
    next.quiet[k] = !((in.linkIdle >> k) & 1) ? 0 : std::min(model.quiet[k] + 1, 0xffffu);
    bool alone = in.linkIdleTime != 0 && model.quiet[k] >= in.linkIdleTime;
    next.allow |= unsigned(in.stbyEn && (model.instIdle || alone)) << k;
  }
  unsigned a = arriveOf(in);
  for (int u = 0; u < kGates; ++u) {
    // The push engine's hold is one cycle whatever the hold setting
    if (((model.busy >> u) & 1) || ((a >> u) & 1) || model.wakeAll) next.hold[u] = u == kPush ? 1 : in.hold + 1;
    else if (model.hold[u]) next.hold[u] = model.hold[u] - 1;
  }
  next.busy = busyOf(in);
  next.wakeAll = in.write;
  next.gateEn = in.gateEn;
  next.banks = bankEnables(in, expectedGates(in));
  next.stallPrev = in.stall & 7;
  model = next;
}

void drive(Vglc_pm& top, const Inputs& in) {
  top.rst_n = !in.reset;
  top.cfg_quiesce = in.quiesce;
  top.cfg_pm_gate_en = in.gateEn;
  top.cfg_pm_stby_en = in.stbyEn;
  top.cfg_pm_hold = in.hold;
  top.cfg_pm_idle = in.idleTime;
  top.cfg_pm_link_idle = in.linkIdleTime;
  top.cfg_write = in.write;
  top.cfg_link_en = in.linkEn;
  top.cfg_link_failed = in.linkFailed;
  top.sp_idle = in.sp;
  top.rt_idle = in.rt;
  top.ht_idle = in.ht;
  top.dir_idle = in.dir;
  top.msg_idle = in.msg;
  top.rtr_idle = in.rtr;
  top.link_idle = in.linkIdle;
  top.push_idle = in.push;
  top.push_busy = in.pushBusy;
  top.link_standby = in.standby;
  top.link_stall = in.stall;
  top.ht_arrive = in.htArrive;
  top.rt_arrive = in.rtArrive;
  top.dir_arrive = in.dirArrive;
  top.msg_arrive = in.msgArrive;
  top.rtr_arrive = in.rtrArrive;
  top.link_arrive = in.linkArrive;
  top.push_arrive = in.pushArrive;
  top.ht_bank_en = in.htBank;
  top.rt_bank_en = in.rtBank;
}

void check(const Vglc_pm& top, const Inputs& in) {
  // Bank bits are checked outside reset only
  unsigned en = expectedGates(in) | model.banks;
  unsigned mask = in.reset ? (1u << kGates) - 1 : kAllEnables;
  CHECK((top.pm_unit_en & mask) == (en & mask), "enables 0x%05x, expected 0x%05x", top.pm_unit_en & mask,
        en & mask);
  if (in.reset) return;
  CHECK(top.pm_quiesce == model.quiesce, "pm_quiesce %d, expected %d", top.pm_quiesce, model.quiesce);
  CHECK(top.pm_quiesced == model.quiesced, "pm_quiesced %d, expected %d", top.pm_quiesced, model.quiesced);
  CHECK(top.pm_inst_idle == model.instIdle, "pm_inst_idle %d, expected %d", top.pm_inst_idle, model.instIdle);
  CHECK(top.pm_unit_idle == model.unitIdle, "pm_unit_idle 0x%03x, expected 0x%03x", top.pm_unit_idle,
        model.unitIdle);
  CHECK(top.pm_link_stby_allow == model.allow, "pm_link_stby_allow %u, expected %u", top.pm_link_stby_allow,
        model.allow);
}

Vglc_pm* top;
Inputs in;
uint64_t gatedCycles = 0, allowed = 0, idleCycles = 0;
// The instance idle with a line armed, the push engine's gate closed then,
// a due push holding the instance awake, and quiesce alone opening the
// push engine's gate
uint64_t idleArmed = 0, idleArmedClosed = 0, dueSpells = 0, quiesceOpens = 0;
bool armedLast = false;
// Gate enables of the last cycle, before its edge
unsigned gatesSeen = 0;

// Tracker load of a spell: the banks that hold entries follow it, as the
// trackers fill bank 0 first
enum class Load { Idle, Light, Heavy };
Load load = Load::Idle;
uint64_t bankCycles[8] = {};
uint64_t upperInLight = 0, openInHeavy = 0, openInIdle = 0;

void bankInputs(bool reset, bool gateEn) {
  auto pick = [&]() -> unsigned {
    if (reset || !gateEn) return 15u;
    switch (load) {
      case Load::Idle: return 0u;
      case Load::Light: return chance(60) ? 1u : 0u;
      case Load::Heavy: return chance(70) ? 15u : unsigned(rng() & 15);
    }
    return 0u;
  };
  in.htBank = pick();
  in.rtBank = pick();
  // A tracker that holds entries is busy
  if (in.htBank && !reset && gateEn) in.ht = false;
  if (in.rtBank && !reset && gateEn) in.rt = false;
}

// Counted bank enables against the load of the spell. They show the banks
// of the cycle before, so they are judged by that cycle's load.
Load loadBefore = Load::Idle;
bool judgedBefore = false;

void bankCount(const Vglc_pm& top) {
  unsigned banks = (top.pm_unit_en >> kHtBank0) & 0xff;
  if (!in.reset) {
    for (int b = 0; b < 8; ++b) bankCycles[b] += (banks >> b) & 1;
  }
  if (!in.reset && judgedBefore) {
    if (loadBefore == Load::Light) upperInLight += (banks & 0xee) != 0;
    if (loadBefore == Load::Heavy) openInHeavy += banks == 0xff;
    if (loadBefore == Load::Idle) openInIdle += banks != 0;
  }
  loadBefore = load;
  judgedBefore = !in.reset && in.gateEn;
}

void cycle() {
  bankInputs(in.reset, in.gateEn);
  drive(*top, in);
  top->clk = 0;
  top->eval();
  check(*top, in);
  gatesSeen = top->pm_unit_en & 0x1ff;
  bankCount(*top);
  if (!in.reset) {
    gatedCycles += ((top->pm_unit_en & 0x1ff) != 0x1ff);
    // A line armed since the cycle before, as the gate sees it
    bool armed = !in.push && armedLast;
    idleArmed += top->pm_inst_idle && armed;
    idleArmedClosed += top->pm_inst_idle && armed && !((top->pm_unit_en >> kPush) & 1);
    bool pushHeld = ((model.busy >> kPush) & 1) || model.hold[kPush] || model.wakeAll || in.pushArrive;
    quiesceOpens += model.quiesce && !in.push && !pushHeld && ((top->pm_unit_en >> kPush) & 1);
    allowed += top->pm_link_stby_allow != 0;
    idleCycles += top->pm_inst_idle;
  }
  armedLast = !in.reset && !in.push;
  top->clk = 1;
  top->eval();
  modelEdge(in);
  ++now;
}

// A busy spell: each unit busy or idle with its own bias, arrivals now and
// then, links sometimes in standby
void randomInputs(int busyPercent, int arrivePercent) {
  in.sp = !chance(busyPercent);
  in.rt = !chance(busyPercent);
  in.ht = !chance(busyPercent);
  in.dir = !chance(busyPercent);
  in.msg = !chance(busyPercent);
  in.rtr = !chance(busyPercent);
  in.push = !chance(busyPercent / 2);
  in.pushBusy = !in.push && chance(busyPercent / 2);
  in.linkIdle = chance(busyPercent) ? unsigned(rng() & 7) : 7u;
  in.standby = chance(50) ? 7u : unsigned(rng() & 7);
  in.stall = chance(50) ? 7u : unsigned(rng() & 7);
  auto arrivals = [&](int width) -> unsigned {
    return chance(arrivePercent) ? unsigned(rng() & ((1u << width) - 1)) : 0u;
  };
  in.htArrive = arrivals(13);
  in.rtArrive = arrivals(11);
  in.dirArrive = arrivals(1);
  in.msgArrive = arrivals(12);
  in.rtrArrive = arrivals(12);
  in.linkArrive = arrivals(12);
  in.pushArrive = arrivals(4);
  in.write = chance(arrivePercent / 4);
  in.quiesce = chance(2) ? !in.quiesce : in.quiesce;
}

void quietInputs() {
  in.sp = in.rt = in.ht = in.dir = in.msg = in.rtr = in.push = true;
  in.pushBusy = false;
  in.linkIdle = 7;
  in.htArrive = in.rtArrive = in.dirArrive = in.msgArrive = in.rtrArrive = in.linkArrive = in.pushArrive = 0;
  in.write = false;
}

// Quiesce right after reset while the links train. Each link answers an
// INIT now and then, which makes it busy for a few cycles. Quiesced must be
// set once every unit is idle, hold through the link activity, fall when a
// tracker takes a message, wait for the links again, and fall at the release.
void quiesceAtInit() {
  in = Inputs();
  in.reset = true;
  for (int i = 0; i < 4; ++i) cycle();
  in.reset = false;
  quietInputs();
  in.quiesce = true;
  int waited = 0;
  while (!top->pm_quiesced && waited < 10) {
    cycle();
    ++waited;
  }
  CHECK(top->pm_quiesced, "quiesced not set %d cycles after quiesce with every unit idle", waited);

  int fell = 0;
  for (int i = 0; i < 200; ++i) {
    in.linkIdle = chance(30) ? unsigned(rng() & 3) : 7u;
    cycle();
    fell += !top->pm_quiesced;
  }
  CHECK(fell == 0, "quiesced fell in %d cycles of link init", fell);

  in.linkIdle = 7;
  in.rt = false;
  cycle();
  in.rt = true;
  in.linkIdle = 6;
  for (int i = 0; i < 3; ++i) cycle();
  CHECK(!top->pm_quiesced, "quiesced held after the requester tracker went busy");
  in.linkIdle = 7;
  for (int i = 0; i < 3; ++i) cycle();
  CHECK(top->pm_quiesced, "quiesced not set again once the links were idle");

  in.quiesce = false;
  for (int i = 0; i < 3; ++i) cycle();
  CHECK(!top->pm_quiesced, "quiesced held after the release");
  std::printf("quiesce at init: set %d cycles after the request, held through link init, cleared by a busy "
              "tracker and by the release\n",
              waited);
}

// Gating turned off and on again with the register block's timing: the
// write strobe in the access cycle and the new value from the next cycle.
// The gate enable is taken a cycle late, and every gate must still be open
// from the cycle after each write and for the hold time after the second
// (a cycle for the push engine).
void gateEnableWrite() {
  quietInputs();
  in.gateEn = true;
  in.standby = 7;
  in.stall = 7;
  for (unsigned i = 0; i < in.hold + 8; ++i) cycle();
  CHECK(gatesSeen == 0, "gates 0x%03x open before the gating writes", gatesSeen);

  int shut = 0;
  for (int value = 0; value < 2; ++value) {
    in.write = true;
    cycle();
    in.write = false;
    in.gateEn = value != 0;
    for (unsigned i = 0; i < in.hold + 2; ++i) {
      cycle();
      // The push engine's hold is one cycle whatever the setting
      unsigned open = i < 2 ? 0x1ffu : 0x0ffu;
      shut += (gatesSeen & open) != open;
    }
  }
  CHECK(shut == 0, "a gate closed in %d cycles within the hold after a gating write", shut);
  cycle();
  CHECK(gatesSeen == 0, "gates 0x%03x still open after the hold", gatesSeen);
  std::printf("gating writes: every gate open for the hold of %u cycles after each write\n", in.hold);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+maxerr=", 8)) max_errors = std::atoi(argv[i] + 8);
  }
  rng.seed(seed);
  top = new Vglc_pm;

  // Reset, then every gate open for the hold after reset
  in.reset = true;
  for (int i = 0; i < 4; ++i) cycle();
  in.reset = false;
  quietInputs();
  for (unsigned i = 0; i < kHoldAfterReset + 2; ++i) cycle();
  CHECK(gatedCycles > 0, "no gate closed after the hold that follows reset");

  // Bursts of random work, each followed by a quiet spell long enough for
  // the instance to go idle, under random settings
  for (int round = 0; round < 60; ++round) {
    in.hold = chance(20) ? 0u : unsigned(rng() % 40);
    in.idleTime = chance(20) ? 0u : unsigned(rng() % 300);
    in.linkIdleTime = chance(30) ? 0u : unsigned(rng() % 600);
    in.gateEn = !chance(10);
    in.stbyEn = !chance(10);
    in.linkEn = chance(80) ? 7u : unsigned(rng() & 7);
    in.linkFailed = chance(80) ? 0u : unsigned(rng() & 7);
    int busy = int(rng() % 60), arrive = int(rng() % 40);
    int spell = 20 + int(rng() % 200);
    load = chance(50) ? Load::Light : Load::Heavy;
    for (int i = 0; i < spell; ++i) {
      randomInputs(busy, arrive);
      cycle();
    }
    load = Load::Idle;
    quietInputs();
    in.quiesce = false;
    int rest = int(in.idleTime) + int(in.hold) + 20 + int(rng() % 800);

    // Lines stay armed through half of the quiet spells, and in half of
    // those one falls due somewhere in the spell
    bool armedRest = chance(50);
    int dueAt = armedRest && chance(50) ? int(rng() % rest) : -1;
    in.push = !armedRest;
    for (int i = 0; i < rest; ++i) {
      if (chance(1)) in.linkArrive = 1u << (rng() % 12);
      // Mostly high, with the probe's low cycles now and then
      in.stall = chance(10) ? unsigned(rng() & 7) : 7u;
      in.pushBusy = dueAt >= 0 && i >= dueAt && i < dueAt + 4;
      dueSpells += in.pushBusy && i == dueAt && model.instIdle;
      cycle();
      in.linkArrive = 0;
    }
    in.pushBusy = false;
    in.push = true;
    if (chance(15)) {
      // Reset in the middle of work, with arrivals in the first cycle after it
      in.reset = true;
      for (int i = 0; i < 3; ++i) cycle();
      in.reset = false;
      randomInputs(80, 90);
      cycle();
    }
  }

  // Idle and link quiet counts at their top value: a quiet spell longer than
  // 65,535 cycles with both idle times at their largest setting, so the
  // instance goes idle only once the counts have stopped at 0xFFFF
  in.hold = 16;
  in.idleTime = 0xffff;
  in.linkIdleTime = 0xffff;
  in.gateEn = true;
  in.stbyEn = true;
  in.linkEn = 7;
  in.linkFailed = 0;
  in.quiesce = false;
  load = Load::Idle;
  quietInputs();
  for (int i = 0; i < 70000; ++i) cycle();
  CHECK(model.idleCount == 0xffff && model.quiet[0] == 0xffff && model.instIdle,
        "the long quiet spell did not hold the idle counts at 0xFFFF with the instance idle");

  gateEnableWrite();
  quiesceAtInit();

  std::printf("seed %llu: %llu cycles, %llu with a gate closed, %llu with the instance idle, %llu with a link "
              "allowed into standby\n",
              (unsigned long long)seed, (unsigned long long)now, (unsigned long long)gatedCycles,
              (unsigned long long)idleCycles, (unsigned long long)allowed);
  CHECK(idleCycles > 0 && allowed > 0, "the instance never went idle or allowed standby");
  // Armed lines let the instance go idle with the push engine gated, a push
  // that falls due ends the idle, and quiesce opens the engine's gate while
  // lines are armed
  std::printf("%llu cycles idle with a line armed, %llu of them with the push engine's gate closed, %llu pushes "
              "due in an idle instance, %llu cycles in which quiesce alone opened the push engine's gate\n",
              (unsigned long long)idleArmed, (unsigned long long)idleArmedClosed, (unsigned long long)dueSpells,
              (unsigned long long)quiesceOpens);
  CHECK(idleArmed > 0, "the instance never went idle with a line armed");
  CHECK(idleArmedClosed > 0, "the push engine's gate never closed with a line armed");
  CHECK(dueSpells > 0, "no push fell due in an idle instance");
  CHECK(quiesceOpens > 0, "quiesce never opened the push engine's gate alone");
  std::printf("tracker banks: %llu cycles with every bank counted under heavy load, %llu with an upper bank under "
              "light load, %llu with a bank open while idle\n",
              (unsigned long long)openInHeavy, (unsigned long long)upperInLight, (unsigned long long)openInIdle);
  CHECK(openInHeavy > 0, "heavy load never counted every bank");
  CHECK(upperInLight == 0, "an upper bank counted under light load");
  CHECK(openInIdle == 0, "a bank counted while the trackers were idle");
  for (int b = 0; b < 8; ++b) CHECK(bankCycles[b] > 0, "bank enable %d never counted", b);
  std::printf("%s after %llu cycles, %d errors\n", errors ? "FAIL" : "PASS", (unsigned long long)now, errors);
  glc::writeCoverage(Verilated::threadContextp());
  top->final();
  delete top;
  return errors ? 1 : 0;
}
