// Register block testbench, driven from the generated register header
#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vglc_regs.h"
#include "glc_regs.h"
#include "../../coverage/write_coverage.h"
#include "../first_error.h"

static int errors = 0;
static uint64_t now = 0;

#define CHECK(cond, ...)                                          \
  do {                                                            \
    if (!(cond)) {                                                \
      errors++;                                                   \
      if (errors <= 30) {                                         \
        std::printf("ERROR cycle %lu: ", (unsigned long)now);     \
        std::printf(__VA_ARGS__);                                 \
        std::printf("\n");                                        \
      }                                                           \
      stop_at_max_errors(errors);                                 \
    }                                                             \
  } while (0)

static Vglc_regs *top;
static std::mt19937_64 rng;
static bool chance(int percent) { return int(rng() % 100) < percent; }

static uint32_t field_mask(const glc_reg_field &f) {
  return (f.width == 32 ? 0xffffffffu : ((1u << f.width) - 1)) << f.lsb;
}

static uint32_t reset_of(const glc_reg_field &f) {
#ifdef GLC_PNR_SIZE
  return f.reset_pnr;
#else
  return f.reset;
#endif
}

// Register map from the header
static std::map<uint32_t, std::vector<const glc_reg_field *>> regmap;
static std::map<std::string, uint32_t> offset_of;

// Straps and inputs
static int strap_id, strap_dim, strap_half;
static int quiesced = 0, link_down = 0;

// Model state
static std::map<uint32_t, uint32_t> rw;  // writable bits per register
static int irq_status = 0;
static int err_valid = 0, err_overflow = 0, err_unit = 0, err_code = 0;
static uint64_t err_addr = 0;
static std::map<uint32_t, std::vector<uint64_t>> event_cycles;  // counter offset -> cycles
static uint64_t clear_cycle = 0;
static bool events_on = false;
static int errors_rate = 0;
static int irq_pipe[2] = {0, 0};
static int forced_errors = 0;
static std::map<uint64_t, uint32_t> pm_status_at;  // PM_STATUS inputs by cycle
static int pm_unit_idle = 0, pm_inst_idle = 0;

// Ascending e-cube entry of the route table model
static int ecube(int own, int dest) {
  int diff = own ^ dest;
  for (int k = 0; k < 3; k++)
    if ((diff >> k) & 1) return k;
  return 3;
}

static uint32_t counter_value(uint32_t offset, uint64_t setup) {
  uint32_t count = 0;
  for (uint64_t c : event_cycles[offset])
    if (c >= clear_cycle && c + 2 <= setup) count++;
  return count;
}

static bool is_counter(uint32_t offset) { return offset >= 0x100; }

static uint32_t expected_read(uint32_t offset, uint64_t setup) {
  if (is_counter(offset)) return counter_value(offset, setup);
  uint32_t value = 0;
  for (const glc_reg_field *f : regmap[offset]) {
    uint32_t m = field_mask(*f);
    uint32_t v = 0;
    std::string name = std::string(f->reg) + "." + f->field;
    if (f->access == GLC_ACCESS_RW || f->access == GLC_ACCESS_RWQ) {
      v = rw[offset] & m;
    } else if (f->access == GLC_ACCESS_WO) {
      v = 0;
    } else if (name == "STRAP.SOCKET_ID") {
      v = uint32_t(strap_id) << f->lsb;
    } else if (name == "STRAP.DIM") {
      v = uint32_t(strap_dim) << f->lsb;
    } else if (name == "STRAP.HALF") {
      v = uint32_t(strap_half) << f->lsb;
    } else if (name == "STATUS.QUIESCED") {
      v = uint32_t(quiesced) << f->lsb;
    } else if (name == "STATUS.LINK_DOWN") {
      v = uint32_t(link_down) << f->lsb;
    } else if (name == "ERR_INFO.VALID") {
      v = uint32_t(err_valid) << f->lsb;
    } else if (name == "ERR_INFO.OVERFLOW") {
      v = uint32_t(err_overflow) << f->lsb;
    } else if (name == "ERR_INFO.UNIT") {
      v = uint32_t(err_unit) << f->lsb;
    } else if (name == "ERR_INFO.CODE") {
      v = uint32_t(err_code) << f->lsb;
    } else if (name == "ERR_ADDR_LO.ADDR") {
      v = uint32_t(err_addr);
    } else if (name == "ERR_ADDR_HI.ADDR") {
      v = uint32_t(err_addr >> 32);
    } else if (f->reg == std::string("PM_STATUS")) {
      v = 0;
    } else if (f->reg == std::string("IRQ_STATUS")) {
      v = uint32_t(irq_status) & m;
    } else {
      CHECK(f->reset_kind == GLC_RESET_CONST, "no model for %s", name.c_str());
      v = reset_of(*f) << f->lsb;
    }
    value |= v & m;
  }
  return value;
}

// Reset state of the writable bits, from the description and the straps
static void model_reset() {
  rw.clear();
  for (auto &r : regmap) {
    uint32_t value = 0;
    for (const glc_reg_field *f : r.second) {
      if (f->access != GLC_ACCESS_RW && f->access != GLC_ACCESS_RWQ) continue;
      uint32_t v;
      if (f->reset_kind == GLC_RESET_CONST) {
        v = reset_of(*f);
      } else if (std::string(f->reg) == "LINK_EN") {
        v = (1u << strap_dim) - 1;
      } else {
        // ROUTE_<table>_S<set>.DEST<d>
        std::string reg = f->reg;
        int d = std::atoi(f->field + 4);
        int owner = strap_id;
        if (reg.compare(0, 9, "ROUTE_NBR") == 0) owner ^= 1 << (reg[9] - '0');
        v = uint32_t(ecube(owner, d));
        if (reg.find("_S1") != std::string::npos) v |= 4u;
      }
      value |= (v << f->lsb) & field_mask(*f);
    }
    rw[r.first] = value;
  }
  irq_status = 0;
  err_valid = err_overflow = err_unit = err_code = 0;
  err_addr = 0;
  event_cycles.clear();
  clear_cycle = 0;
}

// One cycle: random events and errors, then the edge
struct Pending {
  bool write = false;
  uint32_t offset = 0, data = 0, strb = 0;
};

static void cycle(bool reset, const Pending *effect) {
  top->rst_n = reset ? 0 : 1;
  top->pm_quiesced = quiesced;
  top->ev_link_down = link_down;
  if (chance(10)) pm_unit_idle = rng() & 0x3ff;
  if (chance(10)) pm_inst_idle = rng() & 1;
  top->pm_unit_idle = pm_unit_idle;
  top->pm_inst_idle = pm_inst_idle;

  int tx_payload = 0, tx_idle = 0, rx_payload = 0, crc = 0, replay = 0, standby = 0;
  int retry = 0, remote = 0, issued = 0, used = 0, unread = 0, dropped = 0, arm_lost = 0, unit_en = 0;
  if (events_on && !reset) {
    tx_payload = rng() & 7;
    tx_idle = rng() & 7;
    rx_payload = rng() & 7;
    crc = rng() & 7;
    replay = rng() & 7;
    standby = rng() & 7;
    retry = rng() & 1;
    remote = rng() & 1;
    issued = rng() & 1;
    used = rng() & 1;
    unread = rng() & 1;
    dropped = rng() & 1;
    arm_lost = rng() & 1;
    unit_en = rng() & 0x1ffff;
  }
  top->ev_link_tx_payload = tx_payload;
  top->ev_link_tx_idle = tx_idle;
  top->ev_link_rx_payload = rx_payload;
  top->ev_link_crc_err = crc;
  top->ev_link_replay = replay;
  top->ev_link_standby = standby;
  top->ev_ht_retry = retry;
  top->ev_ht_remote_read = remote;
  top->ev_push_issued = issued;
  top->ev_push_used = used;
  top->ev_push_unread = unread;
  top->ev_push_dropped = dropped;
  top->ev_push_arm_lost = arm_lost;
  top->ev_unit_en = unit_en;
  pm_status_at[now] = uint32_t(pm_unit_idle) | uint32_t(pm_inst_idle) << 10 |
                      uint32_t(standby) << 12 | ((uint32_t(~unit_en) << GLC_REG_PM_STATUS_GATED_SHIFT) & GLC_REG_PM_STATUS_GATED_MASK);

  // Error reports
  int err_vec = 0;
  int codes[6];
  uint64_t addrs[6];
  for (int u = 0; u < 6; u++) {
    codes[u] = 1 + rng() % 10;
    addrs[u] = rng() & ((1ull << 34) - 1);
    if (!reset && chance(errors_rate)) err_vec |= 1 << u;
  }
  if (!reset) err_vec |= forced_errors;
  forced_errors = 0;
  top->sp_err_valid = err_vec & 1;
  top->sp_err_code = codes[0];
  top->sp_err_addr = addrs[0];
  top->rt_err_valid = (err_vec >> 1) & 1;
  top->rt_err_code = codes[1];
  top->rt_err_addr = addrs[1];
  top->ht_err_valid = (err_vec >> 2) & 1;
  top->ht_err_code = codes[2];
  top->ht_err_addr = addrs[2];
  top->link_err_valid = err_vec >> 3;
  top->link_err_code = codes[3] | (codes[4] << 4) | (codes[5] << 8);
  uint32_t *la = top->link_err_addr.data();
  std::memset(la, 0, 16);
  for (int k = 0; k < 3; k++)
    for (int b = 0; b < 34; b++)
      if ((addrs[3 + k] >> b) & 1) la[(k * 34 + b) / 32] |= 1u << ((k * 34 + b) % 32);

  top->clk = 0;
  top->eval();

  // irq is registered from the status, which is registered from the reports
  if (!reset) CHECK(top->irq == irq_pipe[1], "irq %d, expected %d", top->irq, irq_pipe[1]);
  if (reset) CHECK(!top->s_apb_pready, "PREADY high in reset");
  if (reset) CHECK(!top->irq, "irq high in reset");

  top->clk = 1;
  top->eval();
  Verilated::timeInc(1);

  // Model update at this edge
  if (reset) {
    model_reset();
    irq_pipe[0] = irq_pipe[1] = 0;
  } else {
    irq_pipe[1] = irq_pipe[0];
    bool clear_valid = false, clear_over = false;
    int irq_clear = 0;
    if (effect && effect->write) {
      uint32_t bytes = 0;
      for (int b = 0; b < 4; b++)
        if ((effect->strb >> b) & 1) bytes |= 0xffu << (8 * b);
      for (const glc_reg_field *f : regmap[effect->offset]) {
        uint32_t m = field_mask(*f) & bytes;
        if (f->access == GLC_ACCESS_RW || f->access == GLC_ACCESS_RWQ)
          rw[effect->offset] = (rw[effect->offset] & ~m) | (effect->data & m);
        if (f->access == GLC_ACCESS_WO && (effect->data & m) &&
            std::string(f->field) == "CNT_CLEAR")
          clear_cycle = now;
        if (f->access == GLC_ACCESS_W1C) {
          std::string reg = f->reg;
          if (reg == "IRQ_STATUS") irq_clear |= int((effect->data & m) >> 0);
          if (reg == "ERR_INFO" && std::string(f->field) == "VALID") clear_valid = effect->data & m;
          if (reg == "ERR_INFO" && std::string(f->field) == "OVERFLOW")
            clear_over = effect->data & m;
        }
      }
    }
    bool keep = err_valid && !clear_valid;
    bool many = (err_vec & (err_vec - 1)) != 0;
    if (err_vec && !keep) {
      int u = __builtin_ctz(err_vec);
      err_unit = u;
      err_code = codes[u];
      err_addr = addrs[u];
    }
    err_valid = keep || err_vec;
    if ((err_vec && keep) || many) err_overflow = 1;
    else if (clear_over) err_overflow = 0;
    irq_status = (irq_status & ~irq_clear) | err_vec;
    irq_pipe[0] = (irq_status & rw[GLC_REG_IRQ_ENABLE]) != 0;

    // Events of this cycle
    for (int k = 0; k < 3; k++) {
      uint32_t base = 0x100 + 0x20 * k;
      int ev[6] = {tx_payload, tx_idle, rx_payload, crc, replay, standby};
      for (int m = 0; m < 6; m++)
        if ((ev[m] >> k) & 1) event_cycles[base + 4 * m].push_back(now);
    }
    int single[8] = {retry, remote, issued, used, unread, dropped, 1, arm_lost};
    for (int i = 0; i < 8; i++)
      if (single[i]) event_cycles[GLC_REG_HT_RETRY + 4 * i].push_back(now);
    for (int u = 0; u < 17; u++)
      if ((unit_en >> u) & 1) event_cycles[GLC_REG_UNIT0_EN + 4 * u].push_back(now);
  }
  now++;
}

static void idle_cycles(int n) {
  top->s_apb_psel = 0;
  top->s_apb_penable = 0;
  for (int i = 0; i < n; i++) cycle(false, nullptr);
}

// One APB transfer with the checks of its outcome
static int transfers = 0;
static uint32_t apb(bool write, uint32_t addr, uint32_t data, uint32_t strb, bool expect_error,
                    bool check_read = true) {
  top->s_apb_psel = 1;
  top->s_apb_penable = 0;
  top->s_apb_pwrite = write;
  top->s_apb_paddr = addr;
  top->s_apb_pwdata = data;
  top->s_apb_pstrb = write ? strb : 0;
  top->s_apb_pprot = rng() & 7;
  uint32_t expect = regmap.count(addr) ? expected_read(addr, now) : 0;
  uint64_t setup = now;
  cycle(false, nullptr);
  // The power status is read from the inputs of the setup cycle
  if (addr == GLC_REG_PM_STATUS) expect = pm_status_at[setup];

  top->s_apb_penable = 1;
  top->clk = 0;
  top->eval();
  CHECK(top->s_apb_pready, "PREADY low in the access phase at 0x%03x", addr);
  CHECK(top->s_apb_pslverr == expect_error, "PSLVERR %d at 0x%03x (%s), expected %d",
        top->s_apb_pslverr, addr, write ? "write" : "read", expect_error);
  uint32_t rdata = top->s_apb_prdata;
  if (!write && !expect_error && check_read)
    CHECK(rdata == expect, "read 0x%03x = 0x%08x, expected 0x%08x", addr, rdata, expect);
  Pending p;
  p.write = write && !expect_error;
  p.offset = addr;
  p.data = data;
  p.strb = strb;
  cycle(false, &p);
  transfers++;

  top->s_apb_psel = 0;
  top->s_apb_penable = 0;
  if (chance(50)) idle_cycles(rng() % 3);
  return rdata;
}

static bool route_reg(uint32_t offset) { return offset >= 0x080 && offset < 0x0A0; }

static void read_all() {
  for (auto &r : regmap) apb(false, r.first, 0, 0, false);
}

static void reset_phase(int cycles) {
  top->s_apb_psel = 0;
  top->s_apb_penable = 0;
  for (int i = 0; i < cycles; i++) cycle(true, nullptr);
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+maxerr=", 8)) max_errors = std::atoi(argv[i] + 8);
  }
  rng.seed(seed);
  top = new Vglc_regs;

  for (size_t i = 0; i < GLC_REG_FIELD_COUNT; i++) {
    regmap[glc_reg_fields[i].offset].push_back(&glc_reg_fields[i]);
    offset_of[glc_reg_fields[i].reg] = glc_reg_fields[i].offset;
  }

  strap_id = rng() % 8;
  strap_dim = 1 + rng() % 3;
  strap_half = rng() % 2;
  top->strap_socket_id = strap_id;
  top->strap_dim = strap_dim;
  top->strap_half = strap_half;
  link_down = rng() % 8;

  // Reset values, with an access in the first cycle after reset
  reset_phase(5);
  read_all();
  int reset_checked = errors;

  // Every writable field, whole words and then random strobes
  for (int pass = 0; pass < 3; pass++) {
    quiesced = pass != 1;
    for (auto &r : regmap) {
      uint32_t data = uint32_t(rng());
      uint32_t strb = pass == 2 ? uint32_t(rng() & 15) : 15u;
      bool refuse = route_reg(r.first) && !quiesced;
      apb(true, r.first, data, strb, refuse);
      apb(false, r.first, 0, 0, false);
    }
  }

  // Configuration outputs follow the registers
  quiesced = 1;
  for (auto &r : regmap)
    if (route_reg(r.first)) apb(true, r.first, uint32_t(rng()), 15, false);
  uint64_t own = 0;
  for (int s = 0; s < 2; s++) own |= uint64_t(rw[GLC_REG_ROUTE_OWN_S0 + 4 * s] & 0xffffff) << (24 * s);
  CHECK(top->cfg_route_own == own, "cfg_route_own differs from the route registers");
  for (int k = 0; k < 3; k++)
    for (int s = 0; s < 2; s++) {
      uint32_t v = rw[GLC_REG_ROUTE_NBR0_S0 + 8 * k + 4 * s] & 0xffffff;
      uint32_t got = 0;
      for (int b = 0; b < 24; b++) {
        int bit = k * 48 + s * 24 + b;
        got |= ((top->cfg_route_nbr.data()[bit / 32] >> (bit % 32)) & 1u) << b;
      }
      CHECK(got == v, "cfg_route_nbr table %d set %d differs", k, s);
    }
  auto fieldv = [&](uint32_t offset, int lsb, int width) {
    return (rw[offset] >> lsb) & ((1u << width) - 1);
  };
  CHECK(top->cfg_quiesce == fieldv(GLC_REG_CTRL, 0, 1), "cfg_quiesce");
  CHECK(top->cfg_push_en == fieldv(GLC_REG_CTRL, 1, 1), "cfg_push_en");
  CHECK(top->cfg_link_en == fieldv(GLC_REG_LINK_EN, 0, 3), "cfg_link_en");
  CHECK(top->cfg_link_failed == fieldv(GLC_REG_LINK_FAILED, 0, 3), "cfg_link_failed");
  CHECK(top->cfg_ht_rsv_sock == fieldv(GLC_REG_HT_RSV, 0, 4), "cfg_ht_rsv_sock");
  CHECK(top->cfg_ht_rsv_push == fieldv(GLC_REG_HT_RSV, 8, 4), "cfg_ht_rsv_push");
  CHECK(top->cfg_ht_rsv_evict == fieldv(GLC_REG_HT_RSV, 16, 4), "cfg_ht_rsv_evict");
  CHECK(top->cfg_ht_shared == fieldv(GLC_REG_HT_SHARED, 0, 9), "cfg_ht_shared");
  CHECK(top->cfg_trk_timeout == fieldv(GLC_REG_TRK_TIMEOUT, 0, 24), "cfg_trk_timeout");
  CHECK(top->cfg_replay_timeout == fieldv(GLC_REG_REPLAY_TIMEOUT, 0, 16), "cfg_replay_timeout");
  CHECK(top->cfg_replay_limit == fieldv(GLC_REG_REPLAY_LIMIT, 0, 8), "cfg_replay_limit");
  CHECK(top->cfg_stby_idle == fieldv(GLC_REG_STBY_IDLE, 0, 16), "cfg_stby_idle");
  CHECK(top->cfg_push_thresh == fieldv(GLC_REG_PUSH_CFG, 0, 2), "cfg_push_thresh");
  CHECK(top->cfg_throttle_cap == fieldv(GLC_REG_PUSH_CFG, 8, 8), "cfg_throttle_cap");
  CHECK(top->cfg_throttle_leak == fieldv(GLC_REG_PUSH_CFG, 16, 8), "cfg_throttle_leak");
  CHECK(top->cfg_push_delay_min == fieldv(GLC_REG_PUSH_DELAY_MIN, 0, 13), "cfg_push_delay_min");
  CHECK(top->cfg_push_delay_max == fieldv(GLC_REG_PUSH_DELAY_MAX, 0, 13), "cfg_push_delay_max");
  CHECK(top->cfg_push_delay_step == fieldv(GLC_REG_PUSH_DELAY_STEP, 0, 13), "cfg_push_delay_step");
  CHECK(top->cfg_pm_gate_en == fieldv(GLC_REG_PM_CFG, 0, 1), "cfg_pm_gate_en");
  CHECK(top->cfg_pm_stby_en == fieldv(GLC_REG_PM_CFG, 1, 1), "cfg_pm_stby_en");
  CHECK(top->cfg_pm_hold == fieldv(GLC_REG_PM_CFG, 8, 8), "cfg_pm_hold");
  CHECK(top->cfg_pm_idle == fieldv(GLC_REG_PM_IDLE, 0, 16), "cfg_pm_idle");
  CHECK(top->cfg_pm_link_idle == fieldv(GLC_REG_PM_LINK_IDLE, 0, 16), "cfg_pm_link_idle");

  // The write strobe toward the power manager marks exactly the accepted writes
  int strobes = 0;
  for (int i = 0; i < 40; i++) {
    bool write = chance(50);
    uint32_t addr = chance(80) ? GLC_REG_PM_IDLE : 0xffc;
    top->s_apb_psel = 1;
    top->s_apb_penable = 0;
    top->s_apb_pwrite = write;
    top->s_apb_paddr = addr;
    top->s_apb_pwdata = uint32_t(rng());
    top->s_apb_pstrb = 15;
    top->clk = 0;
    top->eval();
    CHECK(!top->cfg_write, "cfg_write high in a setup cycle");
    cycle(false, nullptr);
    top->s_apb_penable = 1;
    top->clk = 0;
    top->eval();
    bool accepted = write && addr == GLC_REG_PM_IDLE;
    CHECK(top->cfg_write == accepted, "cfg_write %d in the access phase of a %s of 0x%03x",
          top->cfg_write, write ? "write" : "read", addr);
    strobes += top->cfg_write;
    Pending p;
    p.write = accepted;
    p.offset = addr;
    p.data = top->s_apb_pwdata;
    p.strb = 15;
    cycle(false, &p);
    top->s_apb_psel = 0;
    top->s_apb_penable = 0;
    top->clk = 0;
    top->eval();
    CHECK(!top->cfg_write, "cfg_write high in the cycle after an access");
    cycle(false, nullptr);
  }
  CHECK(strobes > 0, "no accepted write in the cfg_write check");
  CHECK(top->cfg_pm_idle == fieldv(GLC_REG_PM_IDLE, 0, 16), "cfg_pm_idle after the strobe check");

  // Unmapped and unaligned offsets
  int unmapped = 0;
  for (int i = 0; i < 200; i++) {
    uint32_t addr = rng() & 0xfff;
    if (regmap.count(addr)) continue;
    bool write = chance(50);
    apb(write, addr, uint32_t(rng()), 15, true);
    unmapped++;
  }
  read_all();

  // Counters under random events, a clear, error reports and interrupts
  events_on = true;
  errors_rate = 3;
  for (int i = 0; i < 400; i++) {
    uint32_t offset = std::next(regmap.begin(), rng() % regmap.size())->first;
    if (chance(10)) {
      apb(true, GLC_REG_CTRL, uint32_t(rng()) | (chance(50) ? 0x100u : 0u), 15, false);
    } else if (chance(15)) {
      apb(true, chance(50) ? GLC_REG_IRQ_STATUS : GLC_REG_ERR_INFO, uint32_t(rng()), 15, false);
    } else if (chance(5)) {
      apb(true, GLC_REG_IRQ_ENABLE, uint32_t(rng()), 15, false);
    } else {
      apb(false, offset, 0, 0, false);
    }
  }
  events_on = false;
  errors_rate = 0;
  idle_cycles(4);
  read_all();

  // Error log: one report, a second one, then two at once
  const int log_cases[4][2] = {{0x01, 0}, {0x20, 0x04}, {0x12, 0}, {0x28, 0x01}};
  for (auto &pair : log_cases) {
    apb(true, GLC_REG_ERR_INFO, 3, 15, false);
    apb(true, GLC_REG_IRQ_STATUS, 0x3f, 15, false);
    forced_errors = pair[0];
    idle_cycles(1);
    uint32_t info = apb(false, GLC_REG_ERR_INFO, 0, 0, false);
    CHECK((info & 1) && int((info >> 4) & 7) == __builtin_ctz(pair[0]),
          "error log unit %d after reports 0x%x", int((info >> 4) & 7), pair[0]);
    CHECK(((info >> 1) & 1) == ((pair[0] & (pair[0] - 1)) != 0), "overflow after reports 0x%x",
          pair[0]);
    if (pair[1]) {
      forced_errors = pair[1];
      idle_cycles(1);
      info = apb(false, GLC_REG_ERR_INFO, 0, 0, false);
      CHECK((info >> 1) & 1, "no overflow after a report on a valid log");
    }
    apb(false, GLC_REG_IRQ_STATUS, 0, 0, false);
    apb(false, GLC_REG_ERR_ADDR_LO, 0, 0, false);
    apb(false, GLC_REG_ERR_ADDR_HI, 0, 0, false);
  }

  // Reset in the middle of traffic, then the reset values again. The reset
  // starts with irq high, which must fall in the first cycle of reset.
  apb(true, GLC_REG_IRQ_ENABLE, 0x3f, 15, false);
  events_on = true;
  errors_rate = 5;
  idle_cycles(20);
  forced_errors = 0x01;
  idle_cycles(3);
  CHECK(top->irq, "irq low before the reset in traffic");
  reset_phase(1);
  idle_cycles(2);
  forced_errors = 0x01;
  idle_cycles(3);
  CHECK(top->irq, "irq low before the reset in traffic");
  reset_phase(3);
  events_on = false;
  errors_rate = 0;
  quiesced = 0;
  read_all();

  std::printf("seed %llu, socket %d, dimension %d, half %d\n", (unsigned long long)seed, strap_id,
              strap_dim, strap_half);
  std::printf("checked %zu fields in %zu registers: reset values (%s), read and write of every\n"
              "field with byte strobes, route writes refused unless quiesced, %d unmapped\n"
              "accesses, counters under random events, error log, W1C interrupt status, irq,\n"
              "configuration outputs, the write strobe, power status, reset in traffic; %d transfers\n",
              (size_t)GLC_REG_FIELD_COUNT, regmap.size(), reset_checked ? "FAILED" : "ok",
              unmapped, transfers);
  std::printf("%s after %llu cycles, %d errors\n", errors ? "FAIL" : "PASS",
              (unsigned long long)now, errors);
  glc::writeCoverage(Verilated::threadContextp());
  top->final();
  delete top;
  return errors ? 1 : 0;
}
