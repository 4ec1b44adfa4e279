// Two link layers joined by a PHY model, with a router model on each side

#include <zlib.h>

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vglc_link.h"
#include "verilated.h"
#include "../../coverage/write_coverage.h"

#ifndef TB_BUF_FLITS
#define TB_BUF_FLITS 128
#endif

namespace {

const int kBufFlits = TB_BUF_FLITS;
const int kNumVc = 8;
const int kVcReserve = 2;
const int kFlitWords = 12;
const int kRouterWords = 10;

const int kKindIdle = 0;
const int kKindPayload = 1;
const int kCmdReplay = 1;
const int kCmdStbyReq = 2;
const int kCmdStbyAck = 3;
const int kCmdStbyNak = 4;
const int kCmdAwake = 5;
const int kCmdInit = 6;
const int kCmdInitAck = 7;

using Flit = std::array<uint32_t, kFlitWords>;
using RouterFlit = std::array<uint32_t, kRouterWords>;

std::mt19937_64 rng;
uint64_t cycle = 0;
int failures = 0;
int max_failures = 0;

void stop_at_limit() {
  std::printf("FAIL: stopped after %d failures\n", failures);
  std::fflush(stdout);
  std::exit(1);
}

#define CHECK(cond, ...)                                                  \
  do {                                                                    \
    if (!(cond)) {                                                        \
      if (failures < 20) {                                                \
        std::printf("ERROR cycle %" PRIu64 ": ", cycle);                  \
        std::printf(__VA_ARGS__);                                         \
        std::printf("\n");                                                \
      }                                                                   \
      failures++;                                                         \
      if (max_failures && failures >= max_failures) stop_at_limit();      \
    }                                                                     \
  } while (0)

uint64_t rand_below(uint64_t n) { return n ? rng() % n : 0; }
bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

uint32_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return static_cast<uint32_t>(x);
}

// Control field
struct Ctrl {
  int kind, cmd, seq, ack, crd_vc, crd_cnt;
};

Ctrl decode(const Flit& f) {
  uint32_t c = f[10];
  return Ctrl{static_cast<int>(c & 3),          static_cast<int>((c >> 2) & 7),
              static_cast<int>((c >> 5) & 0xff), static_cast<int>((c >> 13) & 0xff),
              static_cast<int>((c >> 21) & 7),   static_cast<int>(c >> 24)};
}

// zlib CRC over bytes data[8i+7:8i] of the first 352 bits
bool crc_good(const Flit& f) {
  unsigned char bytes[44];
  for (int i = 0; i < 44; i++) bytes[i] = static_cast<unsigned char>(f[i / 4] >> (8 * (i % 4)));
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, bytes, 44);
  return static_cast<uint32_t>(crc) == f[11];
}

void set_crc(Flit& f) {
  unsigned char bytes[44];
  for (int i = 0; i < 44; i++) bytes[i] = static_cast<unsigned char>(f[i / 4] >> (8 * (i % 4)));
  f[11] = static_cast<uint32_t>(crc32(crc32(0L, Z_NULL, 0), bytes, 44));
}

// Router flit contents: payload words carry an identity and a checkable pattern
struct FlitId {
  uint32_t epoch;
  int side, vc;
  uint32_t count;
  int pos, two;
};

RouterFlit make_flit(const FlitId& id) {
  RouterFlit f;
  f[0] = id.count;
  f[1] = (id.epoch << 16) | (static_cast<uint32_t>(id.side) << 8) | static_cast<uint32_t>(id.vc);
  for (int i = 2; i < 8; i++) f[i] = mix((static_cast<uint64_t>(id.epoch) << 48) ^ (static_cast<uint64_t>(id.side) << 40) ^
                                         (static_cast<uint64_t>(id.vc) << 36) ^ (static_cast<uint64_t>(id.count) << 4) ^ i);
  uint32_t hdr = mix(id.count * 7919ULL + id.vc) & ~0x00003fc0u;
  hdr |= static_cast<uint32_t>(id.vc) << 6;
  hdr |= static_cast<uint32_t>(id.pos) << 12;
  hdr |= static_cast<uint32_t>(id.two) << 13;
  f[8] = hdr;
  f[9] = mix(id.count ^ 0xabcdef);
  return f;
}

uint64_t key_of(const RouterFlit& f) {
  return (static_cast<uint64_t>(f[1] >> 16) << 40) | (static_cast<uint64_t>((f[8] >> 6) & 7) << 32) | f[0];
}
uint64_t key_of(const Flit& f) {
  RouterFlit r;
  std::copy(f.begin(), f.begin() + kRouterWords, r.begin());
  return key_of(r);
}

// PHY, one direction: fixed latency, seeded bit errors, forced errors
struct Phy {
  int latency = 24;
  double ber = 0.0;
  std::function<bool(const Ctrl&, const Flit&)> force;
  // Replaces a flit with another one that carries a good CRC
  std::function<bool(const Ctrl&, Flit&)> rewrite;
  std::deque<std::pair<bool, Flit>> line;
  std::deque<bool> wake;
  uint64_t bits_to_error = UINT64_MAX;
  uint64_t corrupted = 0;

  void set_ber(double b) {
    ber = b;
    corrupted = 0;
    bits_to_error = b > 0 ? draw_gap() : UINT64_MAX;
  }
  uint64_t draw_gap() { return std::geometric_distribution<uint64_t>(ber)(rng); }

  void push(bool valid, Flit f) {
    if (valid) {
      bool hit = false;
      if (rewrite && rewrite(decode(f), f)) set_crc(f);
      if (force && force(decode(f), f)) {
        int bit = static_cast<int>(rand_below(384));
        f[bit / 32] ^= 1u << (bit % 32);
        hit = true;
      }
      uint64_t pos = 0;
      while (ber > 0 && bits_to_error < 384 - pos) {
        pos += bits_to_error;
        f[pos / 32] ^= 1u << (pos % 32);
        pos++;
        bits_to_error = draw_gap();
        hit = true;
      }
      if (ber > 0 && bits_to_error != UINT64_MAX) bits_to_error -= (384 - pos);
      if (hit) corrupted++;
    }
    line.emplace_back(valid, f);
  }
  void push_wake(bool level) { wake.push_back(level); }
  void set_latency(int l) {
    latency = l;
    line.assign(latency, std::make_pair(false, Flit{}));
    wake.assign(latency, false);
  }
  // The flit pushed in cycle c is at the front in cycle c + latency, and so
  // is the wake level
  std::pair<bool, Flit> out() const { return line.front(); }
  bool wake_out() const { return wake.front(); }
  void advance() {
    while (static_cast<int>(line.size()) > latency) line.pop_front();
    while (static_cast<int>(wake.size()) > latency) wake.pop_front();
  }
};

// Power state of one PHY end: asleep a few cycles after sleep is asked, and
// awake again the wake latency after the request drops. A link reset does
// not reset the PHY.
struct PhyEnd {
  int sleep_delay = 4;
  int wake_delay = 16;
  bool awake = true;
  bool fault = false;  // drops awake on its own, for the link-down case
  bool stay_awake = false;  // ignores a request to sleep, as the PHY rules allow
  int timer = 0;
  uint64_t asleep_cycles = 0;

  bool out() const { return awake && !fault; }
  void step(bool sleep) {
    if (!awake) asleep_cycles++;
    if (awake == !sleep || (awake && stay_awake)) {
      timer = 0;
      return;
    }
    if (++timer >= (awake ? sleep_delay : wake_delay)) {
      awake = !awake;
      timer = 0;
    }
  }
};

// Router toward a link: sends packets of 1 and 2 flits under the credit rule
struct Sender {
  int side = 0;
  uint32_t epoch = 0;
  int occ[kNumVc] = {};
  uint32_t count[kNumVc] = {};
  bool second_due[kNumVc] = {};
  double load = 0.8;
  bool stop_new = false;
  int inject = 0;  // one-flit packets to send even while stop_new is set
  bool valid[2] = {false, false};
  RouterFlit flit[2];
  FlitId id[2];
  uint64_t flits_sent = 0;
  uint64_t epoch_sent = 0;

  void reset(uint32_t new_epoch) {
    epoch = new_epoch;
    epoch_sent = 0;
    for (int v = 0; v < kNumVc; v++) {
      occ[v] = 0;
      count[v] = 0;
      second_due[v] = false;
    }
    valid[0] = valid[1] = false;
    inject = 0;
  }

  // The second flit of a started packet already holds its place
  int shared_use() const {
    int s = 0;
    for (int v = 0; v < kNumVc; v++) s += std::max(0, occ[v] + static_cast<int>(second_due[v]) - kVcReserve);
    return s;
  }
  bool may_start(int v, int n) const {
    if (occ[v] + n <= kVcReserve) return true;
    int after = shared_use() - std::max(0, occ[v] - kVcReserve) + std::max(0, occ[v] + n - kVcReserve);
    return after <= kBufFlits - kNumVc * kVcReserve;
  }
  bool busy() const {
    if (inject > 0) return true;
    for (int v = 0; v < kNumVc; v++)
      if (second_due[v]) return true;
    return valid[0] || valid[1];
  }

  // Called once a cycle with the stall that the router registered in the cycle
  // before; the grant reaches the link two cycles later
  void step(bool stall) {
    valid[1] = valid[0];
    flit[1] = flit[0];
    id[1] = id[0];
    valid[0] = false;
    if (stall) return;
    int pick = -1;
    int two = 0;
    int pos = 0;
    std::vector<int> due;
    for (int v = 0; v < kNumVc; v++)
      if (second_due[v]) due.push_back(v);
    if (!due.empty() && (stop_new || chance(0.7))) {
      pick = due[rand_below(due.size())];
      pos = 1;
      two = 1;
    } else if (inject > 0) {
      int v = static_cast<int>(rand_below(kNumVc));
      if (!second_due[v] && may_start(v, 1)) {
        pick = v;
        inject--;
      }
    } else if (!stop_new && chance(load)) {
      int v = static_cast<int>(rand_below(kNumVc));
      int n = chance(0.5) ? 2 : 1;
      if (!second_due[v] && may_start(v, n)) {
        pick = v;
        two = n == 2;
        pos = 0;
      }
    }
    if (pick < 0) return;
    FlitId fid{epoch, side, pick, count[pick]++, pos, two};
    second_due[pick] = two && pos == 0;
    occ[pick]++;
    flits_sent++;
    epoch_sent++;
    valid[0] = true;
    flit[0] = make_flit(fid);
    id[0] = fid;
  }

  void credit(int v, int num) {
    occ[v] -= num;
    CHECK(occ[v] >= 0, "side %d: credit return of %d on VC %d beyond the flits sent", side, num, v);
  }
};

// Router behind a link: takes every flit, frees buffer slots after random delays
struct Receiver {
  int side = 0;
  uint32_t epoch = 0;
  uint32_t expect[kNumVc] = {};
  bool expect_second[kNumVc] = {};
  int occ[kNumVc] = {};
  int total = 0;
  int max_delay = 8;
  std::multimap<uint64_t, int> frees;
  uint64_t flits_taken = 0;
  uint64_t epoch_taken = 0;

  void reset(uint32_t new_epoch) {
    epoch = new_epoch;
    epoch_taken = 0;
    for (int v = 0; v < kNumVc; v++) {
      expect[v] = 0;
      expect_second[v] = false;
      occ[v] = 0;
    }
    total = 0;
    frees.clear();
  }

  void take(const RouterFlit& f) {
    int vc = static_cast<int>((f[8] >> 6) & 7);
    int pos = static_cast<int>((f[8] >> 12) & 1);
    int two = static_cast<int>((f[8] >> 13) & 1);
    uint32_t id_epoch = f[1] >> 16;
    int id_side = static_cast<int>((f[1] >> 8) & 0xff);
    int id_vc = static_cast<int>(f[1] & 0xff);
    CHECK(id_epoch == epoch, "side %d: flit from epoch %u after reset to epoch %u", side, id_epoch, epoch);
    CHECK(id_side == 1 - side && id_vc == vc, "side %d: flit identity side %d VC %d in header VC %d", side, id_side,
          id_vc, vc);
    CHECK(f[0] == expect[vc], "side %d VC %d: got flit %u, expected %u (loss, duplicate or reorder)", side, vc, f[0],
          expect[vc]);
    FlitId fid{epoch, 1 - side, vc, f[0], pos, two};
    RouterFlit ref = make_flit(fid);
    CHECK(ref == f, "side %d VC %d flit %u: contents differ", side, vc, f[0]);
    CHECK(pos == (expect_second[vc] ? 1 : 0), "side %d VC %d flit %u: packet position %d out of order", side, vc, f[0],
          pos);
    expect_second[vc] = two && pos == 0;
    expect[vc] = f[0] + 1;
    occ[vc]++;
    total++;
    CHECK(total <= kBufFlits, "side %d: input buffer holds %d flits, more than %d", side, total, kBufFlits);
    frees.emplace(cycle + 1 + rand_below(max_delay + 1), vc);
    flits_taken++;
    epoch_taken++;
  }

  // At most one free a cycle
  int free_due() {
    if (frees.empty() || frees.begin()->first > cycle) return -1;
    int vc = frees.begin()->second;
    frees.erase(frees.begin());
    occ[vc]--;
    total--;
    return vc;
  }
};

struct Stats {
  uint64_t rx_lat_sum = 0, rx_lat_n = 0, rx_lat_min = UINT64_MAX, rx_lat_max = 0;
  uint64_t tx_lat_min = UINT64_MAX, tx_lat_max = 0, tx_lat_sum = 0, tx_lat_n = 0;
  uint64_t rtt_sum = 0, rtt_n = 0, rtt_max = 0;
  uint64_t payload_tx = 0, idle_tx = 0, crc_errs = 0, replays = 0, bad_delivered = 0;
  uint64_t full_cycles = 0;
};

struct Bench {
  VerilatedContext* ctx;
  std::unique_ptr<Vglc_link> dut[2];
  Phy phy[2];  // phy[s] carries side s to side 1-s
  Sender snd[2];
  Receiver rcv[2];
  Stats st;
  bool rst[2] = {true, true};
  bool en[2] = {true, true};
  int timeout = 200;
  int limit[2] = {4, 4};
  uint32_t epoch = 1;
  bool measure = true;
  bool trace = false;
  bool errors_expected = false;
  // Counts idle flits that a side sends without a command while a flit from
  // the router is due and its replay buffer has a free place
  bool check_held = false;
  uint64_t held_idle = 0;
  uint64_t held_checked = 0;
  // Counts the idle flits that side 0 sends while a payload flit waits, and
  // can hold its wake pin high
  bool count_waiting = false;
  bool wake_in_forced = false;
  uint64_t idle_waiting = 0;
  uint64_t last_replay[2] = {0, 0};
  std::deque<uint64_t> acked_past[2];
  int err_code_seen[2] = {0, 0};
  uint64_t err_count[2] = {0, 0};
  uint64_t crc_ev[2] = {0, 0};
  uint64_t bad_in[2] = {0, 0};

  // Observation state per side
  std::map<uint64_t, uint64_t> delivered[2];  // flit key -> cycle a good copy reached the PHY pins
  std::map<uint64_t, uint64_t> offered[2];    // flit key -> cycle the router offered it
  uint64_t new_seq[2] = {0, 0};               // new payload flits sent since reset
  uint64_t acked[2] = {0, 0};
  std::vector<uint64_t> tx_time[2];
  bool new_seen[2] = {false, false};
  int last_new_seq[2] = {0, 0};
  int init_tx_after_up[2] = {0, 0};
  bool seen_up[2] = {false, false};
  bool rx_synced[2] = {false, false};
  uint64_t reset_cycles = 0;
  // Side a's clock gate as the power manager runs it, and a copy of side a
  // with test_mode high and the same inputs, whose outputs must match in
  // every cycle
  bool gate_a = false;
  int gate_hold = 2;
  bool gate_en = true;
  bool gate_busy_reg = true;
  int gate_timer = 0;
  bool gate_stall_prev = true;
  std::unique_ptr<Vglc_link> twin;
  bool twin_synced = false;
  uint64_t gated_cycles = 0;
  uint64_t twin_cycles = 0;
  uint64_t twin_diffs = 0;
  // Idle flits from a side's first INIT of a retrain to its next payload
  // flit, which must carry that flit's SEQ
  bool seq_watch = false;
  bool retrain_open[2] = {false, false};
  std::vector<int> retrain_idle_seq[2];
  uint64_t retrain_idle_checked = 0;
  uint64_t bad_rx_cycle[2] = {0, 0};
  uint64_t replay_cmd_cycle[2] = {0, 0};
  uint64_t replayed_tx_cycle[2] = {0, 0};

  // PHY power state and standby model, per side
  PhyEnd end[2];
  int stby_idle[2] = {256, 256};
  bool allow[2] = {true, true};
  std::pair<bool, Flit> rx_in[2];
  bool drove_awake[2] = {true, true};
  bool drove_awake_prev[2] = {true, true};
  bool drove_awake_prev2[2] = {true, true};
  bool sleep_prev[2] = {false, false};
  bool wake_prev[2] = {false, false};
  bool awake_proof[2] = {false, false};
  uint64_t wake_rise[2] = {0, 0};
  uint64_t sleeps[2] = {0, 0};
  uint64_t wakes[2] = {0, 0};
  uint64_t standby_cycles[2] = {0, 0};
  uint64_t cmd_sent[2][8] = {};
  uint64_t lost_asleep = 0;
  uint64_t first_req_cycle[2] = {0, 0};
  // Stall as the router model registered it, and the standby probes: from
  // a side's first STBY_REQ or STBY_ACK to its next payload flit, a single
  // low stall cycle lets the router pass one flit, and only while the link
  // holds none and none is on its way
  bool stall_seen[2] = {true, true};
  bool stall_seen_prev[2] = {true, true};
  bool quiet[2] = {false, false};
  uint64_t probes = 0;
  uint64_t probe_flits = 0;
  int xnum_sent[2] = {0, 0};
  // Counts that side s owes its partner: frees given by the router model and
  // flits passed to it, against the last values sent on the wire and in how
  // many flits in a row
  uint32_t frees_given[2][kNumVc] = {};
  uint32_t frees_before[2][kNumVc] = {};
  uint32_t crd_last[2][kNumVc] = {};
  int crd_streak[2][kNumVc] = {};
  uint64_t taken_count[2] = {0, 0};
  uint64_t taken_before[2] = {0, 0};
  int ack_last[2] = {0, 0};
  int ack_streak[2] = {0, 0};

  explicit Bench(VerilatedContext* c) : ctx(c) {
    for (int s = 0; s < 2; s++) {
      dut[s] = std::make_unique<Vglc_link>(ctx, s ? "b" : "a");
      snd[s].side = s;
      rcv[s].side = s;
      tx_time[s].resize(256);
      phy[s].set_latency(24);
    }
    twin = std::make_unique<Vglc_link>(ctx, "a_test_mode");
    for (int s = 0; s < 2; s++) reset_models(s);
  }

  void reset_models(int s) {
    snd[s].reset(epoch);
    rcv[1 - s].reset(epoch);
    delivered[1 - s].clear();
    offered[s].clear();
    new_seq[s] = 0;
    acked[s] = 0;
    new_seen[s] = false;
    seen_up[s] = false;
    rx_synced[1 - s] = false;
    for (int v = 0; v < kNumVc; v++) {
      frees_given[s][v] = frees_before[s][v] = crd_last[s][v] = 0;
      crd_streak[s][v] = 0;
    }
    taken_count[s] = taken_before[s] = 0;
    quiet[s] = false;
    stall_seen[s] = stall_seen_prev[s] = true;
    ack_last[s] = 255;
    ack_streak[s] = 0;
    awake_proof[s] = false;
    sleep_prev[s] = wake_prev[s] = false;
    retrain_open[s] = false;
    retrain_idle_seq[s].clear();
  }

  void drive(int s) {
    Vglc_link& d = *dut[s];
    d.rst_n = !rst[s];
    d.test_mode = 0;
    d.pm_link_en = 1;
    d.cfg_link_en = en[s];
    d.cfg_link_failed = 0;
    d.cfg_replay_timeout = timeout;
    d.cfg_replay_limit = limit[s];
    d.cfg_stby_idle = stby_idle[s];
    d.pm_link_stby_allow = allow[s];
    d.phy_awake = end[s].out();
    drove_awake[s] = end[s].out();
    d.phy_wake_in = phy[1 - s].wake_out() || (s == 0 && wake_in_forced);
    // A sleeping PHY drops what arrives
    auto in = phy[1 - s].out();
    if (in.first && !end[s].out()) {
      in.first = false;
      // A flit hit by a bit error may read as payload, so only good ones count
      if (decode(in.second).kind == kKindPayload && crc_good(in.second) && !end[s].fault) {
        lost_asleep++;
        CHECK(false, "a payload flit from side %d reached side %d's sleeping PHY", 1 - s, s);
      }
    }
    rx_in[s] = in;
    d.phy_rx_valid = in.first;
    for (int i = 0; i < kFlitWords; i++) d.phy_rx_flit[i] = in.second[i];
    d.rtr_link_valid = snd[s].valid[1];
    for (int i = 0; i < kRouterWords; i++) d.rtr_link_flit[i] = snd[s].flit[1][i];
    int fv = rst[s] ? -1 : rcv[s].free_due();
    for (int v = 0; v < kNumVc; v++) frees_before[s][v] = frees_given[s][v];
    taken_before[s] = taken_count[s];
    if (fv >= 0) frees_given[s][fv] = (frees_given[s][fv] + 1) & 0xff;
    d.rtr_link_free_valid = fv >= 0;
    d.rtr_link_free_vc = fv >= 0 ? fv : 0;
    if (s == 0 && gate_a) {
      bool arrive = d.rtr_link_valid || d.rtr_link_free_valid || d.phy_rx_valid || d.phy_wake_in;
      bool unsettled = !(d.link_rtr_stall && gate_stall_prev);
      gate_en = rst[0] || gate_busy_reg || arrive || gate_timer > 0 || unsettled;
      d.pm_link_en = gate_en;
      gated_cycles += !gate_en;
    }
  }

  // The twin takes side a's inputs with test_mode high
  void drive_twin() {
    Vglc_link& d = *dut[0];
    Vglc_link& t = *twin;
    t.clk = 0;
    t.rst_n = d.rst_n;
    t.test_mode = 1;
    t.pm_link_en = d.pm_link_en;
    t.cfg_link_en = d.cfg_link_en;
    t.cfg_link_failed = d.cfg_link_failed;
    t.cfg_replay_timeout = d.cfg_replay_timeout;
    t.cfg_replay_limit = d.cfg_replay_limit;
    t.cfg_stby_idle = d.cfg_stby_idle;
    t.pm_link_stby_allow = d.pm_link_stby_allow;
    t.phy_awake = d.phy_awake;
    t.phy_wake_in = d.phy_wake_in;
    t.phy_rx_valid = d.phy_rx_valid;
    for (int i = 0; i < kFlitWords; i++) t.phy_rx_flit[i] = d.phy_rx_flit[i];
    t.rtr_link_valid = d.rtr_link_valid;
    for (int i = 0; i < kRouterWords; i++) t.rtr_link_flit[i] = d.rtr_link_flit[i];
    t.rtr_link_free_valid = d.rtr_link_free_valid;
    t.rtr_link_free_vc = d.rtr_link_free_vc;
    t.eval();
  }

  // Data outputs count only beside their valid
  void compare_twin() {
    const Vglc_link& d = *dut[0];
    const Vglc_link& t = *twin;
    std::string diff;
    auto bit = [&](const char* name, uint64_t a, uint64_t b) {
      if (a != b) diff += std::string(" ") + name;
    };
    bit("phy_tx_valid", d.phy_tx_valid, t.phy_tx_valid);
    for (int i = 0; i < kFlitWords; i++) bit(i ? "" : "phy_tx_flit", d.phy_tx_flit[i], t.phy_tx_flit[i]);
    bit("phy_sleep", d.phy_sleep, t.phy_sleep);
    bit("phy_wake_out", d.phy_wake_out, t.phy_wake_out);
    bit("link_rtr_stall", d.link_rtr_stall, t.link_rtr_stall);
    bit("link_rtr_valid", d.link_rtr_valid, t.link_rtr_valid);
    if (d.link_rtr_valid)
      for (int i = 0; i < kRouterWords; i++) bit(i ? "" : "link_rtr_flit", d.link_rtr_flit[i], t.link_rtr_flit[i]);
    bit("link_rtr_crd_valid", d.link_rtr_crd_valid, t.link_rtr_crd_valid);
    if (d.link_rtr_crd_valid) {
      bit("link_rtr_crd_vc", d.link_rtr_crd_vc, t.link_rtr_crd_vc);
      bit("link_rtr_crd_num", d.link_rtr_crd_num, t.link_rtr_crd_num);
    }
    bit("ev_link_tx_payload", d.ev_link_tx_payload, t.ev_link_tx_payload);
    bit("ev_link_tx_idle", d.ev_link_tx_idle, t.ev_link_tx_idle);
    bit("ev_link_rx_payload", d.ev_link_rx_payload, t.ev_link_rx_payload);
    bit("ev_link_crc_err", d.ev_link_crc_err, t.ev_link_crc_err);
    bit("ev_link_replay", d.ev_link_replay, t.ev_link_replay);
    bit("ev_link_standby", d.ev_link_standby, t.ev_link_standby);
    bit("ev_link_down", d.ev_link_down, t.ev_link_down);
    bit("link_err_valid", d.link_err_valid, t.link_err_valid);
    if (d.link_err_valid) bit("link_err_code", d.link_err_code, t.link_err_code);
    bit("link_idle", d.link_idle, t.link_idle);
    twin_cycles++;
    if (!diff.empty()) {
      twin_diffs++;
      CHECK(false, "side a with test_mode high differs in%s (gate %s)", diff.c_str(), gate_en ? "open" : "shut");
    }
  }

  // What reached side s's PHY pins this cycle
  void observe_rx(int s) {
    auto in = rx_in[s];
    if (!in.first || rst[s] || !en[s]) return;
    const Flit& f = in.second;
    if (!crc_good(f)) {
      bad_in[s]++;
      bad_rx_cycle[s] = cycle;
      return;
    }
    Ctrl c = decode(f);
    if (trace && c.kind == kKindIdle && c.cmd >= kCmdStbyReq && c.cmd <= kCmdAwake)
      std::printf("trace %" PRIu64 " side %d receives command %d\n", cycle, s, c.cmd);
    // An AWAKE counts as proof only if it arrives while wake is out and
    // echoes the exchange number that this side sends
    if (c.kind == kKindIdle && c.cmd == kCmdAwake && dut[s]->phy_wake_out &&
        static_cast<int>((f[8] >> 4) & 0xf) == xnum_sent[s])
      awake_proof[s] = true;
    if (c.kind == kKindPayload) {
      delivered[s][key_of(f)] = cycle;
    }
    if (c.kind == kKindIdle && (c.cmd == kCmdInit || c.cmd == kCmdInitAck)) rx_synced[s] = true;
    // Ack round trip of side s's own flits
    if (new_seen[s] && rx_synced[s]) {
      uint64_t outstanding = new_seq[s] - acked[s];
      uint64_t adv = static_cast<uint64_t>((c.ack + 1 - static_cast<int>(acked[s] & 0xff)) & 0xff);
      if (adv != 0 && adv <= outstanding) {
        for (uint64_t k = 0; k < adv; k++) {
          uint64_t rtt = cycle - tx_time[s][(acked[s] + k) & 0xff];
          if (measure) {
            st.rtt_sum += rtt;
            st.rtt_n++;
            st.rtt_max = std::max(st.rtt_max, rtt);
          }
        }
        acked[s] += adv;
      }
    }
  }

  void observe_tx(int s) {
    Vglc_link& d = *dut[s];
    bool valid = d.phy_tx_valid;
    Flit f;
    for (int i = 0; i < kFlitWords; i++) f[i] = d.phy_tx_flit[i];
    // From the first cycle of reset the link sends nothing and asks its PHY
    // neither to sleep nor to wake the partner
    if (rst[s]) {
      reset_cycles++;
      CHECK(!valid, "side %d sends while in reset", s);
      CHECK(!d.phy_sleep, "side %d asks its PHY to sleep while in reset", s);
      CHECK(!d.phy_wake_out, "side %d raises wake while in reset", s);
      valid = false;
    }
    // The link registers phy_awake and its transmit register adds a cycle
    if (valid) CHECK(drove_awake_prev2[s], "side %d sent a flit although its PHY was asleep", s);
    if (valid && !end[s].out()) {
      CHECK(decode(f).kind != kKindPayload || end[s].fault, "side %d sent a payload flit into its sleeping PHY", s);
      valid = false;
    }
    if (!rst[s]) observe_standby(s);
    if (valid) {
      CHECK(crc_good(f), "side %d sent a flit with a bad CRC", s);
      Ctrl c = decode(f);
      if (c.kind == kKindPayload) CHECK(c.cmd == 0, "side %d sent command %d in a payload flit", s, c.cmd);
      if (c.kind == kKindPayload) quiet[s] = false;
      if (c.kind == kKindIdle) {
        bool zero = (f[8] & ~0xffu) == 0 && f[9] == 0;
        for (int i = 0; i < 8; i++) zero = zero && f[i] == 0;
        CHECK(zero, "side %d sent an idle flit with more than the exchange numbers in its payload and header", s);
        xnum_sent[s] = static_cast<int>(f[8] & 0xf);
        cmd_sent[s][c.cmd]++;
        if (c.cmd == kCmdStbyReq && first_req_cycle[s] == 0) first_req_cycle[s] = cycle;
        if (c.cmd == kCmdStbyReq || c.cmd == kCmdStbyAck) quiet[s] = true;
      }
      // Counts carried to the partner
      if (c.crd_cnt == static_cast<int>(crd_last[s][c.crd_vc])) {
        crd_streak[s][c.crd_vc]++;
      } else {
        crd_last[s][c.crd_vc] = c.crd_cnt;
        crd_streak[s][c.crd_vc] = 1;
      }
      if (c.ack == ack_last[s]) {
        ack_streak[s]++;
      } else {
        ack_last[s] = c.ack;
        ack_streak[s] = 1;
      }
      if (trace && c.kind == kKindIdle && c.cmd != 0)
        std::printf("trace %" PRIu64 " side %d sends command %d\n", cycle, s, c.cmd);
      if (c.kind == kKindPayload) {
        if (trace) std::printf("trace %" PRIu64 " side %d sends payload %d\n", cycle, s, c.seq);
        if (retrain_open[s]) {
          int oldest = static_cast<int>(acked[s] & 0xff);
          CHECK(c.seq == oldest, "side %d: first payload flit after a retrain has SEQ %d, oldest unacknowledged %d", s,
                c.seq, oldest);
          int wrong = 0;
          for (int q : retrain_idle_seq[s]) wrong += q != c.seq;
          CHECK(wrong == 0, "side %d: %d of %zu idle flits of a retrain carry another SEQ than the next payload flit %d",
                s, wrong, retrain_idle_seq[s].size(), c.seq);
          retrain_idle_checked += retrain_idle_seq[s].size();
          retrain_idle_seq[s].clear();
          retrain_open[s] = false;
        }
        st.payload_tx++;
        if (!new_seen[s] || c.seq == ((last_new_seq[s] + 1) & 0xff)) {
          if (new_seen[s] || c.seq == 0) {
            tx_time[s][c.seq] = cycle;
            new_seq[s]++;
            last_new_seq[s] = c.seq;
            new_seen[s] = true;
          }
        } else {
          replayed_tx_cycle[s] = cycle;
        }
        auto it = offered[s].find(key_of(f));
        if (it != offered[s].end()) {
          uint64_t lat = cycle - it->second;
          if (measure) {
            st.tx_lat_min = std::min(st.tx_lat_min, lat);
            st.tx_lat_max = std::max(st.tx_lat_max, lat);
            st.tx_lat_sum += lat;
            st.tx_lat_n++;
          }
          offered[s].erase(it);
        }
      } else {
        st.idle_tx++;
        if (check_held && c.cmd == 0) {
          held_checked++;
          if (held_flit_waits(s)) held_idle++;
        }
        if (count_waiting && s == 0 && payload_waits(s) && (c.cmd == kCmdAwake) == wake_in_forced)
          idle_waiting++;
        if (c.cmd == kCmdInit && seen_up[s]) {
          init_tx_after_up[s]++;
          if (seq_watch) retrain_open[s] = true;
        }
        if (retrain_open[s]) retrain_idle_seq[s].push_back(c.seq);
        if (c.cmd == kCmdReplay) replay_cmd_cycle[s] = cycle;
      }
      if (c.kind == kKindPayload || c.cmd == 0) seen_up[s] = true;
      if (new_seen[s] && new_seq[s] - acked[s] >= static_cast<uint64_t>(kBufFlits)) st.full_cycles++;
    }
    phy[s].push(valid, f);
  }

  // The transmit register is the link's only stage for a new flit, so a flit
  // handed over in an earlier cycle is due. An ack frees its places for the
  // send decision two cycles after it reaches the pins, through the receive
  // register and the ack update of the ack round trip, and the decision is
  // the cycle before the pins.
  bool held_flit_waits(int s) const {
    if (acked_past[s].size() < 6 || cycle < last_replay[s] + 400) return false;
    uint64_t acked_then = acked_past[s][acked_past[s].size() - 3];
    if (new_seq[s] - acked_then >= static_cast<uint64_t>(kBufFlits)) return false;
    for (const auto& entry : offered[s])
      if (entry.second < cycle) return true;
    return false;
  }

  // The router's offer is refreshed every cycle, so a flit offered in the
  // cycle before and not yet sent is waiting
  bool payload_waits(int s) const {
    if (acked_past[s].size() < 6 || cycle < last_replay[s] + 400) return false;
    if (new_seq[s] - acked_past[s].front() >= static_cast<uint64_t>(kBufFlits)) return false;
    for (const auto& entry : offered[s])
      if (entry.second + 1 >= cycle) return true;
    return false;
  }

  // Standby entry and wake rules, from the specification
  void observe_standby(int s) {
    Vglc_link& d = *dut[s];
    bool sleep = d.phy_sleep;
    bool wake = d.phy_wake_out;
    CHECK(static_cast<bool>(d.ev_link_standby) == sleep, "side %d: standby event %d with phy_sleep %d", s,
          d.ev_link_standby, sleep);
    if (sleep) standby_cycles[s]++;
    if (sleep && !sleep_prev[s]) {
      sleeps[s]++;
      if (trace) std::printf("trace %" PRIu64 " side %d sleeps\n", cycle, s);
      CHECK(new_seq[s] == acked[s], "side %d entered standby with %" PRIu64 " flits unacknowledged", s,
            new_seq[s] - acked[s]);
      int ack_now = static_cast<int>((taken_before[s] + 255) & 0xff);
      CHECK(ack_last[s] == ack_now && ack_streak[s] >= 2,
            "side %d entered standby owing its ack %d (last sent %d in %d flits)", s, ack_now, ack_last[s],
            ack_streak[s]);
      for (int v = 0; v < kNumVc; v++)
        CHECK(crd_last[s][v] == frees_before[s][v] && crd_streak[s][v] >= 2,
              "side %d entered standby owing VC %d credits: count %u, last sent %u in %d flits", s, v,
              frees_before[s][v], crd_last[s][v], crd_streak[s][v]);
      CHECK(allow[s], "side %d entered standby while not allowed", s);
    }
    if (wake && !wake_prev[s]) {
      wakes[s]++;
      wake_rise[s] = cycle;
      awake_proof[s] = false;
      if (trace) std::printf("trace %" PRIu64 " side %d raises wake\n", cycle, s);
    }
    if (!wake && wake_prev[s] && !d.ev_link_down)
      CHECK(awake_proof[s], "side %d dropped wake raised at %" PRIu64 " without a good AWAKE", s, wake_rise[s]);
    CHECK(!(wake && sleep), "side %d raised wake while asking its PHY to sleep", s);
    sleep_prev[s] = sleep;
    wake_prev[s] = wake;
  }

  void observe_router(int s) {
    Vglc_link& d = *dut[s];
    if (rst[s]) return;
    if (d.link_rtr_valid) {
      RouterFlit f;
      for (int i = 0; i < kRouterWords; i++) f[i] = d.link_rtr_flit[i];
      auto it = delivered[s].find(key_of(f));
      CHECK(it != delivered[s].end(), "side %d gave the router a flit that never arrived intact", s);
      if (it != delivered[s].end()) {
        uint64_t lat = cycle - it->second;
        if (measure) {
          st.rx_lat_sum += lat;
          st.rx_lat_n++;
          st.rx_lat_min = std::min(st.rx_lat_min, lat);
          st.rx_lat_max = std::max(st.rx_lat_max, lat);
        }
        delivered[s].erase(it);
      }
      rcv[s].take(f);
      taken_count[s]++;
    }
    if (d.link_rtr_crd_valid) snd[s].credit(d.link_rtr_crd_vc, d.link_rtr_crd_num);
    if (d.ev_link_crc_err) crc_ev[s]++;
    if (d.ev_link_replay) {
      st.replays++;
      last_replay[s] = cycle;
    }
    if (trace && d.ev_link_replay) std::printf("trace %" PRIu64 " side %d replays\n", cycle, s);
    if (d.link_err_valid) {
      err_count[s]++;
      err_code_seen[s] = d.link_err_code;
      CHECK(errors_expected, "side %d logged link error %d", s, d.link_err_code);
    }
    if (snd[s].valid[1]) offered[s][key_of(snd[s].flit[1])] = cycle;
  }

  void tick() {
    for (int s = 0; s < 2; s++) {
      dut[s]->clk = 0;
      drive(s);
      dut[s]->eval();
    }
    if (gate_a) {
      drive_twin();
      if (twin_synced) compare_twin();
    }
    for (int s = 0; s < 2; s++) {
      observe_router(s);
      observe_rx(s);
      observe_tx(s);
    }
    for (int s = 0; s < 2; s++) {
      bool stall_now = rst[s] || dut[s]->link_rtr_stall;
      if (quiet[s] && !stall_seen[s] && stall_seen_prev[s] && stall_now) {
        probes++;
        CHECK(!snd[s].valid[0] && !snd[s].valid[1] && offered[s].empty(),
              "side %d probed with %zu flits held and %d on their way", s, offered[s].size(),
              int(snd[s].valid[0]) + int(snd[s].valid[1]));
      }
      uint64_t sent_before = snd[s].flits_sent;
      snd[s].step(stall_seen[s]);
      if (quiet[s] && !stall_seen[s] && stall_seen_prev[s] && stall_now)
        probe_flits += snd[s].flits_sent - sent_before;
      stall_seen_prev[s] = stall_seen[s];
      stall_seen[s] = stall_now;
    }
    if (gate_a) {
      // The power manager's busy, hold and stall registers
      bool arrive = dut[0]->rtr_link_valid || dut[0]->rtr_link_free_valid || dut[0]->phy_rx_valid ||
                    dut[0]->phy_wake_in;
      bool busy = !dut[0]->ev_link_standby || snd[0].busy() || !rcv[0].frees.empty();
      gate_timer = (gate_busy_reg || arrive) ? gate_hold + 1 : std::max(0, gate_timer - 1);
      gate_busy_reg = busy;
      gate_stall_prev = dut[0]->link_rtr_stall;
      twin->clk = 1;
      twin->eval();
    }
    bool sleep_req[2], wake_pin[2];
    for (int s = 0; s < 2; s++) {
      sleep_req[s] = dut[s]->phy_sleep;
      wake_pin[s] = dut[s]->phy_wake_out;
      dut[s]->clk = s != 0 || gate_en;
      dut[s]->eval();
    }
    for (int s = 0; s < 2; s++) {
      acked_past[s].push_back(acked[s]);
      if (acked_past[s].size() > 6) acked_past[s].pop_front();
      end[s].step(sleep_req[s]);
      phy[s].push_wake(wake_pin[s]);
      drove_awake_prev2[s] = drove_awake_prev[s];
      drove_awake_prev[s] = drove_awake[s];
      phy[s].advance();
    }
    cycle++;
    ctx->timeInc(1);
  }

  bool drained() const {
    for (int s = 0; s < 2; s++) {
      if (snd[s].busy()) return false;
      if (!rcv[s].frees.empty()) return false;
      for (int v = 0; v < kNumVc; v++)
        if (snd[s].occ[v] != 0) return false;
      if (new_seq[s] != acked[s]) return false;
      if (snd[s].epoch_sent != rcv[1 - s].epoch_taken) return false;
    }
    return true;
  }

  // Stop new packets, finish the open ones and wait for every credit and ack
  bool drain(const char* phase, uint64_t limit_cycles) {
    snd[0].stop_new = snd[1].stop_new = true;
    uint64_t start = cycle;
    while (!drained()) {
      if (cycle - start > limit_cycles) {
        CHECK(false, "%s: watchdog, not drained after %" PRIu64 " cycles", phase, limit_cycles);
        for (int s = 0; s < 2; s++)
          std::printf("  side %d: sent %" PRIu64 " taken by partner %" PRIu64 " occ0 %d unacked %" PRIu64
                      " stall %d down %d\n",
                      s, snd[s].epoch_sent, rcv[1 - s].epoch_taken, snd[s].occ[0], new_seq[s] - acked[s],
                      dut[s]->link_rtr_stall, dut[s]->ev_link_down);
        snd[0].stop_new = snd[1].stop_new = false;
        return false;
      }
      tick();
    }
    for (int i = 0; i < 40; i++) tick();
    snd[0].stop_new = snd[1].stop_new = false;
    return true;
  }

  // Drain and stay idle, or start traffic again
  void quiesce(const char* phase, uint64_t limit_cycles) {
    drain(phase, limit_cycles);
    snd[0].stop_new = snd[1].stop_new = true;
  }
  void traffic(double load) {
    for (int s = 0; s < 2; s++) {
      snd[s].load = load;
      snd[s].stop_new = false;
    }
  }

  void run(uint64_t n) {
    for (uint64_t i = 0; i < n; i++) tick();
  }

  void reset_both(int cycles) {
    epoch++;
    rst[0] = rst[1] = true;
    for (int s = 0; s < 2; s++) reset_models(s);
    run(cycles);
    rst[0] = rst[1] = false;
    for (int s = 0; s < 2; s++) crc_ev[s] = bad_in[s] = 0;
    twin_synced = gate_a;
  }

  void set_latency(int ab, int ba) {
    phy[0].set_latency(ab);
    phy[1].set_latency(ba);
    timeout = ab + ba + 64;
  }

  bool wait_up(uint64_t limit_cycles) {
    uint64_t start = cycle;
    while (dut[0]->link_rtr_stall || dut[1]->link_rtr_stall) {
      if (cycle - start > limit_cycles) return false;
      tick();
    }
    return true;
  }

  // Standby helpers
  bool both_asleep() const {
    return dut[0]->phy_sleep && dut[1]->phy_sleep && !end[0].awake && !end[1].awake;
  }

  // From the last activity: the settle flits and the idle timer, the request
  // and its answer across the cable, and the requester's PHY going to sleep
  // before its partner sees the flits stop. A crossing request or a refusal
  // can cost one more round.
  uint64_t standby_bound() const {
    int idle = std::max(stby_idle[0], stby_idle[1]);
    int rt = phy[0].latency + phy[1].latency;
    return idle + 16 + 2 * rt + end[0].sleep_delay + end[1].sleep_delay + 40;
  }

  bool reach_standby(const char* phase, uint64_t limit) {
    uint64_t start = cycle;
    while (!both_asleep()) {
      if (cycle - start > limit) {
        CHECK(false, "%s: not in standby %" PRIu64 " cycles after the link went idle (sleep %d %d, wake %d %d)", phase,
              limit, dut[0]->phy_sleep, dut[1]->phy_sleep, dut[0]->phy_wake_out, dut[1]->phy_wake_out);
        return false;
      }
      tick();
    }
    return true;
  }

  // Idle window: both sides stay in standby for every cycle of it
  void stay_asleep(const char* phase, uint64_t n) {
    uint64_t before[2] = {standby_cycles[0], standby_cycles[1]};
    run(n);
    for (int s = 0; s < 2; s++)
      CHECK(standby_cycles[s] - before[s] == n, "%s: side %d in standby %" PRIu64 " of %" PRIu64 " idle cycles", phase,
            s, standby_cycles[s] - before[s], n);
  }

  // Wait for side s to send its first STBY_REQ from now on
  bool wait_request(int s, uint64_t limit) {
    first_req_cycle[s] = 0;
    uint64_t start = cycle;
    while (first_req_cycle[s] == 0) {
      if (cycle - start > limit) return false;
      tick();
    }
    return true;
  }

  void check_crc_events(const char* phase) {
    for (int s = 0; s < 2; s++)
      CHECK(crc_ev[s] == bad_in[s], "%s: side %d counted %" PRIu64 " CRC errors for %" PRIu64 " bad flits", phase, s,
            crc_ev[s], bad_in[s]);
  }
};

int random_latency() { return 8 + static_cast<int>(rand_below(41)); }

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  uint64_t seed = 1;
  bool long_run = false;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[i + 1], nullptr, 0);
    if (!std::strcmp(argv[i], "--long")) long_run = true;
    if (!std::strcmp(argv[i], "--maxerr") && i + 1 < argc) max_failures = std::atoi(argv[i + 1]);
  }
  rng.seed(seed);
  std::printf("link pair test, seed %" PRIu64 ", replay buffer %d flits\n", seed, kBufFlits);

  Bench b(ctx.get());
  b.trace = std::getenv("TB_TRACE") != nullptr;
  uint64_t total_sent = 0;
  auto phase_done = [&](const char* name) {
    uint64_t sent = b.snd[0].flits_sent + b.snd[1].flits_sent;
    std::printf("%-24s cycle %8" PRIu64 "  flits %8" PRIu64 "  replays %5" PRIu64 "  failures %d\n", name, cycle,
                sent - total_sent, b.st.replays, failures);
    total_sent = sent;
  };

  // Start from the random state, reset, and train
  b.set_latency(random_latency(), random_latency());
  b.reset_both(4);
  CHECK(b.wait_up(4000), "initial training did not finish");
  b.check_held = true;
  b.run(20000);
  b.check_held = false;
  b.drain("basic", 20000);
  b.check_crc_events("basic");
  int clean_ab = b.phy[0].latency;
  int clean_ba = b.phy[1].latency;
  std::printf("  idle flits sent past a due flit: %" PRIu64 " of %" PRIu64 "\n", b.held_idle, b.held_checked);
  CHECK(b.held_idle == 0, "%" PRIu64 " idle flits were sent while a flit was due and had a free place", b.held_idle);
  phase_done("basic traffic");
  Stats clean = b.st;
  b.measure = false;

  // Error on the second flit of two-flit packets
  int second_hits = 0;
  b.phy[0].force = [&](const Ctrl& c, const Flit& f) {
    bool hit = c.kind == kKindPayload && ((f[8] >> 12) & 1) && second_hits < 40 && chance(0.2);
    if (hit) second_hits++;
    return hit;
  };
  // Side b owes nothing but its replay requests, and sends its flits
  // without delay after each
  uint64_t held_before = b.held_idle;
  uint64_t checked_before = b.held_checked;
  b.check_held = true;
  b.run(15000);
  b.check_held = false;
  b.drain("second flit", 20000);
  b.phy[0].force = nullptr;
  CHECK(second_hits > 0, "no second flit was hit");
  std::printf("  idle flits sent past a due flit: %" PRIu64 " of %" PRIu64 "\n", b.held_idle - held_before,
              b.held_checked - checked_before);
  CHECK(b.held_idle == held_before, "%" PRIu64 " idle flits were sent while a flit was due and had a free place",
        b.held_idle - held_before);
  phase_done("second flit errors");

  // Errors on idle flits, which carry acks and credits
  b.snd[0].load = 0.15;
  b.snd[1].load = 0.15;
  for (int s = 0; s < 2; s++)
    b.phy[s].force = [](const Ctrl& c, const Flit&) { return c.kind == kKindIdle && chance(0.4); };
  b.run(15000);
  b.drain("idle errors", 30000);
  for (int s = 0; s < 2; s++) b.phy[s].force = nullptr;
  b.snd[0].load = b.snd[1].load = 0.8;
  phase_done("idle flit errors");

  // Lost replay requests: every request is dropped, so each replay comes from the timer
  uint64_t replays_before = b.st.replays;
  for (int s = 0; s < 2; s++)
    b.phy[s].force = [](const Ctrl& c, const Flit&) {
      return (c.kind == kKindIdle && c.cmd == kCmdReplay) || (c.kind == kKindPayload && chance(0.002));
    };
  b.run(20000);
  b.drain("replay timeouts", 30000);
  for (int s = 0; s < 2; s++) b.phy[s].force = nullptr;
  CHECK(b.st.replays > replays_before, "no replay from the timer");
  phase_done("replay timeouts");

  // Errors on some replay requests only
  for (int s = 0; s < 2; s++)
    b.phy[s].force = [](const Ctrl& c, const Flit&) {
      return (c.kind == kKindIdle && c.cmd == kCmdReplay && chance(0.5)) || (c.kind == kKindPayload && chance(0.003));
    };
  b.run(20000);
  b.drain("replay request errors", 30000);
  for (int s = 0; s < 2; s++) b.phy[s].force = nullptr;
  b.check_crc_events("errors");
  phase_done("replay request errors");

  // Replay request owed in the middle of a replay: side b asks side a to
  // replay, and the first payload flit that side b sends after its request
  // is hit, so side a owes a request while its own replay runs
  {
    b.snd[0].load = b.snd[1].load = 1.0;
    b.run(2000);
    int a_hits = 0;
    int b_hits = 0;
    bool b_asked = false;
    b.phy[0].force = [&](const Ctrl& c, const Flit&) {
      bool hit = c.kind == kKindPayload && a_hits == 0;
      if (hit) a_hits++;
      return hit;
    };
    b.phy[1].force = [&](const Ctrl& c, const Flit&) {
      if (c.kind == kKindIdle && c.cmd == kCmdReplay) b_asked = true;
      bool hit = b_asked && c.kind == kKindPayload && b_hits == 0;
      if (hit) b_hits++;
      return hit;
    };
    uint64_t begin = cycle;
    b.bad_rx_cycle[0] = b.replay_cmd_cycle[0] = 0;
    while (b_hits == 0 && cycle - begin < 2000) b.tick();
    uint64_t hit_at = cycle;
    while (b.bad_rx_cycle[0] < hit_at && cycle - hit_at < 200) b.tick();
    uint64_t bad_at = b.bad_rx_cycle[0];
    while (b.replay_cmd_cycle[0] < bad_at && cycle - bad_at < 400) b.tick();
    b.run(4);
    b.phy[0].force = nullptr;
    b.phy[1].force = nullptr;
    CHECK(b_hits == 1 && bad_at >= hit_at, "no flit from side b was hit after its replay request");
    // The request must not wait for the replay to end, which takes at least
    // one flit per cycle of the round trip
    uint64_t delay = b.replay_cmd_cycle[0] - bad_at;
    CHECK(b.replay_cmd_cycle[0] > bad_at && delay <= 8,
          "side a sent its replay request %" PRIu64 " cycles after the bad flit arrived", delay);
    CHECK(b.replayed_tx_cycle[0] > b.replay_cmd_cycle[0], "side a's replay request did not interrupt its replay");
    std::printf("  replay request %" PRIu64 " cycles after the bad flit, in the middle of a replay\n", delay);
    b.snd[0].load = b.snd[1].load = 0.8;
    b.drain("request during replay", 30000);
    phase_done("request during replay");
  }

  // Lost last flit of a burst: side a stops after a burst, and its last
  // payload flit is hit, so only the SEQ of side a's idle flits shows the gap
  {
    int saved_timeout = b.timeout;
    int lat_ab = b.phy[0].latency;
    int lat_ba = b.phy[1].latency;
    b.timeout = 2000;
    b.snd[0].load = 1.0;
    b.run(300);
    // Stop new packets while a flit is still on its way to the link, else
    // the burst may already have ended
    uint64_t wait_from = cycle;
    while (!b.snd[0].valid[0] && cycle - wait_from < 2000) b.tick();
    b.snd[0].stop_new = true;
    int tail_hits = 0;
    uint64_t hit_at = 0;
    b.phy[0].force = [&](const Ctrl& c, const Flit&) {
      const Sender& a = b.snd[0];
      bool last = c.kind == kKindPayload && c.seq == b.last_new_seq[0] && b.offered[0].empty() && !a.busy();
      bool hit = last && tail_hits == 0;
      if (hit) {
        tail_hits++;
        hit_at = cycle;
      }
      return hit;
    };
    b.replay_cmd_cycle[1] = 0;
    uint64_t begin = cycle;
    while (tail_hits == 0 && cycle - begin < 2000) b.tick();
    while (b.rcv[1].epoch_taken != b.snd[0].epoch_sent && cycle - begin < 4000) b.tick();
    uint64_t redelivered_at = cycle;
    b.phy[0].force = nullptr;
    CHECK(tail_hits == 1, "the last flit of the burst was not hit");
    CHECK(b.rcv[1].epoch_taken == b.snd[0].epoch_sent, "the lost last flit never reached side b's router");
    // Counted from the cycle the lost flit leaves side a. The idle flit one
    // cycle behind it reaches side b at lat_ab + 1, and the receive register,
    // the request register and the transmit register put REPLAY on side b's
    // pins at lat_ab + 4, so it reaches side a at lat_ab + lat_ba + 4. The
    // replayed flit then needs the replay start and buffer read at side a,
    // lat_ab on the wire and one receive register, which gives about
    // 2 * lat_ab + lat_ba + 10. Both bounds keep a few cycles of slack and
    // stay far below the 2000-cycle replay timer.
    uint64_t ask_bound = lat_ab + 8;
    uint64_t redeliver_bound = 2 * lat_ab + lat_ba + 16;
    bool asked = b.replay_cmd_cycle[1] > hit_at;
    uint64_t ask = asked ? b.replay_cmd_cycle[1] - hit_at : 0;
    uint64_t redeliver = redelivered_at - hit_at;
    CHECK(asked, "side b never asked for replay of the lost last flit");
    CHECK(!asked || ask <= ask_bound,
          "side b asked for replay %" PRIu64 " cycles after the lost flit was sent, bound %" PRIu64, ask, ask_bound);
    CHECK(redeliver <= redeliver_bound,
          "lost last flit reached side b's router %" PRIu64 " cycles after it was sent, bound %" PRIu64, redeliver,
          redeliver_bound);
    std::printf("  lost last flit at latency %d + %d: request after %" PRIu64 ", redelivered after %" PRIu64
                " cycles\n",
                lat_ab, lat_ba, ask, redeliver);
    b.snd[0].stop_new = false;
    b.snd[0].load = 0.8;
    b.drain("lost last flit", 30000);
    b.timeout = saved_timeout;
    phase_done("lost last flit");
  }

  // Full replay buffer: acks toward side a are lost for a while
  b.reset_both(3);
  b.set_latency(48, 48);
  b.timeout = 1500;
  CHECK(b.wait_up(4000), "training after reset did not finish");
  uint64_t full_before = b.st.full_cycles;
  b.snd[0].load = 1.0;
  b.rcv[1].max_delay = 2;
  b.check_held = true;
  b.held_idle = 0;
  b.run(2000);
  uint64_t lose_until = cycle + 600;
  b.phy[1].force = [&](const Ctrl&, const Flit&) { return cycle < lose_until; };
  b.run(3000);
  b.phy[1].force = nullptr;
  b.drain("full replay buffer", 30000);
  b.check_held = false;
  CHECK(b.st.full_cycles > full_before, "the replay buffer never filled");
  std::printf("  cycles with a full replay buffer: %" PRIu64 ", idle flits sent past a due flit: %" PRIu64 "\n",
              b.st.full_cycles - full_before, b.held_idle);
  CHECK(b.held_idle == 0, "%" PRIu64 " idle flits were sent while a flit was due and had a free place",
        b.held_idle);
  b.snd[0].load = 0.8;
  b.rcv[1].max_delay = 8;
  phase_done("full replay buffer");

  // Partner's wake held high under full load
  {
    const uint64_t window = 1600;
    b.snd[0].load = 1.0;
    b.rcv[1].max_delay = 2;
    b.run(400);
    b.count_waiting = true;
    b.idle_waiting = 0;
    b.run(window);
    uint64_t quiet = b.idle_waiting;
    b.wake_in_forced = true;
    b.idle_waiting = 0;
    b.run(window);
    uint64_t awake = b.idle_waiting;
    b.wake_in_forced = false;
    b.count_waiting = false;
    b.snd[0].load = 0.8;
    b.rcv[1].max_delay = 8;
    b.drain("wake held high", 30000);
    std::printf("  idle flits sent while a flit waits in %" PRIu64 " cycles: %" PRIu64 " with wake in low, %" PRIu64
                " AWAKE with wake in high\n",
                window, quiet, awake);

    // Idle flits for want of credit also carry AWAKE while wake in is high,
    // so we allow up to twice the count seen with it low on top of the
    // held-back ones
    CHECK(awake + 2 >= window / 8 && awake <= window / 8 + 2 * quiet + 2,
          "side a sent %" PRIu64 " AWAKE flits while a flit waited in %" PRIu64
          " cycles of wake in, expected one in 8 and %" PRIu64 " others at most",
          awake, window, 2 * quiet + 2);
    phase_done("wake held high");
  }

  // Long run at a bit error rate of 1e-6
  b.set_latency(random_latency(), random_latency());
  b.reset_both(3);
  CHECK(b.wait_up(4000), "training after reset did not finish");
  b.phy[0].set_ber(1e-6);
  b.phy[1].set_ber(1e-6);
  b.snd[0].load = b.snd[1].load = 0.9;
  b.run(long_run ? 1200000 : 400000);
  uint64_t ber_hits[2] = {b.phy[0].corrupted, b.phy[1].corrupted};
  b.phy[0].set_ber(0);
  b.phy[1].set_ber(0);
  b.drain("ber", 30000);
  for (int s = 0; s < 2; s++) CHECK(!b.dut[s]->ev_link_down, "side %d went down at a bit error rate of 1e-6", s);
  std::printf("  corrupted flits a->b %" PRIu64 ", b->a %" PRIu64 "\n", ber_hits[0], ber_hits[1]);
  CHECK(ber_hits[0] > 0 && ber_hits[1] > 0, "no bit error was injected");
  phase_done("bit errors 1e-6");

  // Retrain with flits in the replay buffer: a->b fails until side a retrains
  b.snd[0].load = 1.0;
  b.run(500);
  bool forcing = true;
  // Acks toward side b ride on the broken direction too, so side b gets a
  // higher limit to let side a reach its own first
  b.limit[1] = 16;
  int init_before[2] = {b.init_tx_after_up[0], b.init_tx_after_up[1]};
  b.phy[0].force = [&](const Ctrl&, const Flit&) { return forcing; };
  uint64_t start = cycle;
  auto retrained = [&](int s) { return b.init_tx_after_up[s] > init_before[s]; };
  while (!retrained(0) && !retrained(1) && cycle - start < 20000) b.tick();
  CHECK(retrained(0) || retrained(1), "neither side retrained");
  for (int s = 0; s < 2; s++)
    if (retrained(s)) CHECK(b.new_seq[s] != b.acked[s], "side %d retrained with an empty replay buffer", s);
  std::printf("  retrain after %" PRIu64 " cycles of errors, side a %s, side b %s\n", cycle - start,
              retrained(0) ? "retrained" : "did not", retrained(1) ? "retrained" : "did not");
  CHECK(retrained(0), "side a did not retrain first");
  forcing = false;
  b.phy[0].force = nullptr;
  b.limit[1] = 4;
  b.snd[0].load = 0.8;
  b.run(3000);
  b.drain("retrain", 30000);
  for (int s = 0; s < 2; s++) CHECK(!b.dut[s]->ev_link_down, "side %d went down after a retrain", s);
  phase_done("retrain");

  // Retrain that fails: the link is logged down and stays down
  b.errors_expected = true;
  b.err_code_seen[0] = 0;
  b.phy[0].force = [](const Ctrl&, const Flit&) { return true; };
  start = cycle;
  while (!b.dut[0]->ev_link_down && cycle - start < 40000) b.tick();
  b.run(4);
  CHECK(b.dut[0]->ev_link_down, "side a never went down");
  CHECK(b.err_code_seen[0] == 8, "side a logged code %d instead of 8", b.err_code_seen[0]);
  b.run(2000);
  CHECK(b.dut[0]->ev_link_down && !b.dut[0]->phy_tx_valid && b.dut[0]->link_rtr_stall,
        "side a did not stay down");
  b.phy[0].force = nullptr;
  b.errors_expected = false;
  phase_done("retrain failure");

  // Init failure: the partner is disabled
  b.reset_both(3);
  b.en[1] = false;
  b.errors_expected = true;
  b.err_code_seen[0] = 0;
  start = cycle;
  while (!b.dut[0]->ev_link_down && cycle - start < 40000) {
    b.tick();
    CHECK(!b.dut[1]->phy_tx_valid && b.dut[1]->link_rtr_stall, "disabled side sent or took traffic");
  }
  b.run(4);
  CHECK(b.err_code_seen[0] == 9, "side a logged code %d instead of 9", b.err_code_seen[0]);
  b.errors_expected = false;
  b.en[1] = true;
  phase_done("init failure");

  // Reset in mid-traffic with stale flits on the wires; side b leaves reset
  // exactly when side a's first init flit reaches it
  b.set_latency(random_latency(), random_latency());
  b.reset_both(3);
  CHECK(b.wait_up(4000), "training after reset did not finish");
  b.run(5000);
  b.epoch++;
  b.rst[0] = b.rst[1] = true;
  b.reset_models(0);
  b.reset_models(1);
  b.run(3);
  b.rst[0] = false;
  // Side a's first flit leaves its transmit register two cycles after reset
  b.run(2 + b.phy[0].latency);
  b.rst[1] = false;
  {
    auto in = b.phy[0].out();
    CHECK(in.first && decode(in.second).cmd == kCmdInit, "no init flit at side b in its first cycle after reset");
  }
  CHECK(b.wait_up(4000), "training after a mid-traffic reset did not finish");
  b.run(20000);
  b.drain("reset in traffic", 20000);
  b.check_crc_events("all");
  phase_done("reset in traffic");

  // Standby: bursts and idle windows, both sides reach standby within the
  // bound, stay there while idle, and wake for the next burst
  b.stby_idle[0] = b.stby_idle[1] = 64;
  uint64_t wake_max = 0;
  for (int round = 0; round < 6; round++) {
    b.set_latency(random_latency(), random_latency());
    for (int s = 0; s < 2; s++) b.end[s].wake_delay = 4 + static_cast<int>(rand_below(29));
    b.reset_both(3);
    CHECK(b.wait_up(4000), "training before standby did not finish");
    for (int burst = 0; burst < 4; burst++) {
      b.traffic(0.3 + 0.6 * chance(0.5));
      b.run(200 + rand_below(1500));
      b.quiesce("standby burst", 30000);
      if (!b.reach_standby("standby", b.standby_bound())) break;
      b.stay_asleep("standby", 100 + rand_below(900));
      // One side wakes the link for a single packet
      int s = static_cast<int>(rand_below(2));
      uint64_t taken = b.rcv[1 - s].epoch_taken;
      uint64_t begin = cycle;
      b.snd[s].inject = 1;
      while (b.rcv[1 - s].epoch_taken == taken && cycle - begin < 2000) b.tick();
      uint64_t wake = cycle - begin;
      uint64_t bound = b.end[s].wake_delay + b.end[1 - s].wake_delay + 2 * b.phy[s].latency +
                       b.phy[1 - s].latency + 24;
      CHECK(wake <= bound, "a flit offered to a sleeping link reached the partner after %" PRIu64 " cycles, bound %" PRIu64,
            wake, bound);
      wake_max = std::max(wake_max, wake);
    }
    b.quiesce("standby", 30000);
  }
  std::printf("  sleeps %" PRIu64 " + %" PRIu64 ", wakes %" PRIu64 " + %" PRIu64 ", slowest wake %" PRIu64 " cycles\n",
              b.sleeps[0], b.sleeps[1], b.wakes[0], b.wakes[1], wake_max);
  CHECK(b.sleeps[0] > 0 && b.sleeps[1] > 0 && b.wakes[0] + b.wakes[1] > 0, "standby was never entered and left");
  phase_done("standby and wake");

  // Standby commands lost (DR6): first every standby and wake command flit
  // with even odds, then the first three of each kind in every exchange
  {
    uint64_t hits[8] = {};
    for (int s = 0; s < 2; s++)
      b.phy[s].force = [&](const Ctrl& c, const Flit&) {
        bool hit = c.kind == kKindIdle && c.cmd >= kCmdStbyReq && c.cmd <= kCmdAwake && chance(0.5);
        if (hit) hits[c.cmd]++;
        return hit;
      };
    for (int round = 0; round < 30; round++) {
      if (round % 10 == 0) {
        b.set_latency(random_latency(), random_latency());
        b.reset_both(3);
        CHECK(b.wait_up(4000), "training did not finish");
      }
      b.traffic(0.5);
      b.run(100 + rand_below(600));
      b.quiesce("lost commands", 30000);
      b.reach_standby("lost commands", 4 * b.standby_bound());
      b.run(rand_below(300));
      b.snd[rand_below(2)].inject = 1 + static_cast<int>(rand_below(3));
      // Sometimes wake in the middle of the next handshake
      if (chance(0.5)) {
        b.quiesce("lost commands", 30000);
        b.wait_request(0, 4 * b.standby_bound());
        b.run(rand_below(2 * (b.phy[0].latency + b.phy[1].latency)));
        b.snd[rand_below(2)].inject = 1;
      }
    }
    b.quiesce("lost commands", 30000);
    std::printf("  lost with even odds: STBY_REQ %" PRIu64 ", STBY_ACK %" PRIu64 ", STBY_NAK %" PRIu64
                ", AWAKE %" PRIu64 "\n",
                hits[kCmdStbyReq], hits[kCmdStbyAck], hits[kCmdStbyNak], hits[kCmdAwake]);
    CHECK(hits[kCmdStbyReq] > 0 && hits[kCmdStbyAck] > 0 && hits[kCmdAwake] > 0,
          "a standby or wake command was never hit");

    // The first three flits of one command kind in each exchange are lost.
    // STBY_NAK needs a side that refuses, so side b is not allowed standby.
    const int kinds[4] = {kCmdStbyReq, kCmdStbyAck, kCmdAwake, kCmdStbyNak};
    for (int kind : kinds) {
      int lost = 0;
      uint64_t kind_hits = 0;
      b.allow[1] = kind != kCmdStbyNak;
      for (int s = 0; s < 2; s++)
        b.phy[s].force = [&, kind](const Ctrl& c, const Flit&) {
          bool hit = c.kind == kKindIdle && c.cmd == kind && lost < 3;
          if (hit) {
            lost++;
            kind_hits++;
          }
          return hit;
        };
      for (int round = 0; round < 6; round++) {
        lost = 0;
        b.traffic(0.5);
        b.run(300);
        b.quiesce("first commands lost", 30000);
        lost = 0;
        if (kind == kCmdStbyNak) {
          uint64_t naks = b.cmd_sent[1][kCmdStbyNak];
          uint64_t sleeps = b.sleeps[0] + b.sleeps[1];
          b.run(3 * b.standby_bound());
          CHECK(b.cmd_sent[1][kCmdStbyNak] > naks, "side b, not allowed standby, did not refuse");
          CHECK(b.sleeps[0] + b.sleeps[1] == sleeps, "standby entered while side b was not allowed it");
        } else {
          b.reach_standby("first commands lost", 2 * b.standby_bound());
          b.run(rand_below(200));
          lost = 0;
          b.snd[rand_below(2)].inject = 2;
        }
      }
      b.quiesce("first commands lost", 30000);
      CHECK(kind_hits >= 3, "command %d was hit only %" PRIu64 " times", kind, kind_hits);
    }
    for (int s = 0; s < 2; s++) b.phy[s].force = nullptr;
    b.allow[1] = true;
    b.check_crc_events("lost commands");
    phase_done("standby commands lost");
  }

  // Wake racing the standby handshake (R5): side a asks for standby, and at
  // a range of offsets after its first STBY_REQ a packet arrives at side a,
  // side b or both
  {
    const int pairs[5][2] = {{8, 8}, {8, 48}, {48, 8}, {24, 33}, {48, 48}};
    int races = 0;
    b.stby_idle[0] = 32;
    b.stby_idle[1] = 400;
    for (const auto& pr : pairs) {
      b.set_latency(pr[0], pr[1]);
      for (int s = 0; s < 2; s++) b.end[s].wake_delay = 4 + static_cast<int>(rand_below(29));
      b.reset_both(3);
      CHECK(b.wait_up(4000), "training before the wake races did not finish");
      int span = 2 * (pr[0] + pr[1]) + b.end[0].sleep_delay + b.end[1].sleep_delay + 24;
      int step = std::max(1, span / 30);
      for (int offset = 0; offset <= span; offset += step) {
        int who = races % 3;
        b.traffic(0.5);
        b.run(50);
        // The request may already go out in the last cycles of the drain
        b.first_req_cycle[0] = 0;
        b.quiesce("wake race", 30000);
        uint64_t begin = cycle;
        while (b.first_req_cycle[0] == 0 && cycle - begin < 2 * b.standby_bound()) b.tick();
        if (b.first_req_cycle[0] == 0) {
          CHECK(false, "side a never asked for standby");
          break;
        }
        while (cycle < b.first_req_cycle[0] + offset) b.tick();
        if (who != 1) b.snd[0].inject = 1;
        if (who != 0) b.snd[1].inject = 1;
        b.quiesce("wake race", 30000);
        races++;
      }
    }
    b.stby_idle[0] = b.stby_idle[1] = 64;
    std::printf("  %d races, payload flits lost to a sleeping PHY %" PRIu64 "\n", races, b.lost_asleep);
    phase_done("wake races");
  }

  // The router registers the stall, so up to three granted flits are on
  // their way when the link raises it. With a grant in every cycle, a
  // REPLAY from the partner and the first STBY_REQ must still find room for
  // all three, and every flit leaves once and in order.
  {
    b.set_latency(random_latency(), random_latency());
    b.reset_both(3);
    CHECK(b.wait_up(4000), "training before the full-load replays did not finish");
    uint64_t replays_before = b.st.replays;
    for (int s = 0; s < 2; s++)
      b.phy[s].force = [](const Ctrl& c, const Flit&) { return c.kind == kKindPayload && chance(0.004); };
    b.traffic(1.0);
    b.run(20000);
    b.drain("full-load replays", 30000);
    for (int s = 0; s < 2; s++) b.phy[s].force = nullptr;
    b.check_crc_events("full-load replays");
    CHECK(b.st.replays > replays_before + 10, "only %" PRIu64 " replays under full load",
          b.st.replays - replays_before);
    phase_done("full-load replays");

    b.stby_idle[0] = 32;
    b.stby_idle[1] = 400;
    for (int offset = 0; offset < 8; offset++) {
      b.traffic(0.5);
      b.run(100);
      b.quiesce("full load at STBY_REQ", 30000);
      if (!b.wait_request(0, 4 * b.standby_bound())) {
        CHECK(false, "side a never asked for standby");
        break;
      }
      b.run(offset);
      b.traffic(1.0);
      b.run(300);
      b.quiesce("full load at STBY_REQ", 30000);
    }
    b.stby_idle[0] = b.stby_idle[1] = 64;
    std::printf("  %" PRIu64 " standby probes so far, %" PRIu64 " of them passed a flit\n", b.probes,
                b.probe_flits);
    phase_done("full load at STBY_REQ");
  }

  // Standby asked for while acks and credits are owed: side b's router frees
  // its buffer slowly, so side a asks while side b still returns credits
  {
    uint64_t naks = b.cmd_sent[1][kCmdStbyNak];
    uint64_t sleeps = b.sleeps[0] + b.sleeps[1];
    b.stby_idle[0] = b.stby_idle[1] = 1;
    b.rcv[1].max_delay = 600;
    b.rcv[0].max_delay = 4;
    for (int round = 0; round < 6; round++) {
      b.traffic(0.2);
      b.snd[0].load = 1.0;
      b.run(600);
      b.quiesce("owed credits", 60000);
    }
    b.reach_standby("owed credits", 4 * b.standby_bound());
    std::printf("  refusals %" PRIu64 ", sleeps %" PRIu64 "\n", b.cmd_sent[1][kCmdStbyNak] - naks,
                b.sleeps[0] + b.sleeps[1] - sleeps);
    CHECK(b.cmd_sent[1][kCmdStbyNak] > naks, "side b never refused standby while owing credits");
    CHECK(b.sleeps[0] + b.sleeps[1] > sleeps, "no standby after the owed credits were returned");
    b.rcv[0].max_delay = b.rcv[1].max_delay = 8;
    b.stby_idle[0] = b.stby_idle[1] = 64;
    phase_done("owed acks and credits");
  }

  // Both sides wake at once, at small offsets, and with flits queued at
  // both ends during the wake
  {
    for (int round = 0; round < 12; round++) {
      b.reach_standby("both wake", 2 * b.standby_bound());
      int apart = round < 4 ? 0 : static_cast<int>(rand_below(b.phy[0].latency + 4));
      int first = static_cast<int>(rand_below(2));
      int queued = round >= 8 ? 20 : 1;
      b.snd[first].inject = queued;
      b.run(apart);
      b.snd[1 - first].inject = queued;
      b.quiesce("both wake", 30000);
    }
    CHECK(b.wakes[0] > 0 && b.wakes[1] > 0, "the sides never both raised wake");
    phase_done("both sides wake");
  }

  // A CRC error on the first flit after wake: the first flit that the woken
  // side sends, then the first payload flit of the waking side
  {
    for (int round = 0; round < 8; round++) {
      b.reach_standby("first flit", 2 * b.standby_bound());
      int s = static_cast<int>(rand_below(2));
      bool payload_only = round % 2;
      bool armed = true;
      b.phy[payload_only ? s : 1 - s].force = [&, payload_only](const Ctrl& c, const Flit&) {
        bool hit = armed && (!payload_only || c.kind == kKindPayload);
        if (hit) armed = false;
        return hit;
      };
      b.snd[s].inject = 3;
      b.quiesce("first flit", 30000);
      CHECK(!armed, "no flit was hit after the wake");
      b.phy[0].force = b.phy[1].force = nullptr;
    }
    b.check_crc_events("first flit");
    phase_done("error after wake");
  }

  // Reset in standby and in the middle of a wake, with a packet offered in
  // the first cycle after reset
  {
    for (int round = 0; round < 8; round++) {
      b.reach_standby("reset", 2 * b.standby_bound());
      if (round % 2) {
        b.snd[rand_below(2)].inject = 1;
        b.run(rand_below(b.end[0].wake_delay + b.phy[0].latency + b.phy[1].latency + 8));
      }
      b.reset_both(2 + static_cast<int>(rand_below(3)));
      b.snd[0].inject = 1;
      b.snd[1].inject = 1;
      CHECK(b.wait_up(4000), "training after a reset in standby did not finish");
      b.quiesce("reset in standby", 30000);
    }
    phase_done("reset in standby");
  }

  // Not allowed standby: side b neither asks nor agrees
  {
    b.allow[1] = false;
    b.reset_both(3);
    CHECK(b.wait_up(4000), "training did not finish");
    uint64_t sleeps = b.sleeps[0] + b.sleeps[1];
    uint64_t reqs = b.cmd_sent[1][kCmdStbyReq];
    uint64_t naks = b.cmd_sent[1][kCmdStbyNak];
    b.run(4000);
    CHECK(b.sleeps[0] + b.sleeps[1] == sleeps, "standby entered while side b was not allowed it");
    CHECK(b.cmd_sent[1][kCmdStbyReq] == reqs, "side b asked for standby while not allowed");
    CHECK(b.cmd_sent[1][kCmdStbyNak] > naks, "side b did not refuse side a's requests");
    b.allow[1] = true;
    b.reach_standby("allowed again", b.standby_bound());
    phase_done("standby not allowed");
  }

  // The PHY drops awake while the link is up and not asked to sleep
  {
    b.stby_idle[0] = b.stby_idle[1] = 0;
    b.traffic(0.5);
    b.run(500);
    b.errors_expected = true;
    b.err_code_seen[0] = 0;
    b.end[0].fault = true;
    b.run(8);
    CHECK(b.err_code_seen[0] == 10, "side a logged code %d instead of 10", b.err_code_seen[0]);
    CHECK(b.dut[0]->ev_link_down, "side a is not down after its PHY dropped awake");
    b.end[0].fault = false;
    b.traffic(0.8);
    b.reset_both(3);
    b.errors_expected = false;
    CHECK(b.wait_up(4000), "training after the PHY fault did not finish");
    b.stby_idle[0] = b.stby_idle[1] = 64;
    phase_done("awake lost");
  }

  // Bursts and standby at a bit error rate, so errors meet the standby
  // commands and the first flits after wake
  {
    b.phy[0].set_ber(2e-5);
    b.phy[1].set_ber(2e-5);
    uint64_t until = cycle + (long_run ? 500000 : 120000);
    while (cycle < until) {
      b.traffic(chance(0.5) ? 0.9 : 0.2);
      b.run(200 + rand_below(3000));
      b.snd[0].stop_new = b.snd[1].stop_new = true;
      b.run(rand_below(3 * b.standby_bound()));
    }
    b.phy[0].set_ber(0);
    b.phy[1].set_ber(0);
    b.quiesce("standby with bit errors", 30000);
    for (int s = 0; s < 2; s++) CHECK(!b.dut[s]->ev_link_down, "side %d went down", s);
    phase_done("standby with bit errors");
  }

  // A PHY that stays awake when asked to sleep. Side a asks for standby, and
  // either side's PHY stays awake: the link must still leave standby on a
  // wake of its own and on its partner's, within the wake bound of the
  // standby phase.
  {
    b.stby_idle[0] = 32;
    b.stby_idle[1] = 400;
    uint64_t wake_max = 0;
    int waited = 0;
    for (int round = 0; round < 8; round++) {
      int stays = round & 1;
      int waker = (round >> 1) & 1;
      b.set_latency(random_latency(), random_latency());
      for (int s = 0; s < 2; s++) b.end[s].wake_delay = 4 + static_cast<int>(rand_below(29));
      b.reset_both(3);
      CHECK(b.wait_up(4000), "training before the awake PHY case did not finish");
      b.end[stays].stay_awake = true;
      b.traffic(0.5);
      b.run(300);
      b.quiesce("PHY stays awake", 30000);
      uint64_t begin = cycle;
      while (!b.dut[stays]->phy_sleep && cycle - begin < 2 * b.standby_bound()) b.tick();
      if (!b.dut[stays]->phy_sleep) {
        CHECK(false, "side %d never asked its PHY to sleep", stays);
        b.end[stays].stay_awake = false;
        continue;
      }
      b.run(100 + rand_below(400));
      CHECK(b.dut[stays]->phy_sleep && b.end[stays].awake, "side %d left standby with no wake", stays);
      uint64_t taken = b.rcv[1 - waker].epoch_taken;
      begin = cycle;
      b.snd[waker].inject = 1;
      while (b.rcv[1 - waker].epoch_taken == taken && cycle - begin < 4000) b.tick();
      uint64_t wake = cycle - begin;
      uint64_t bound = b.end[waker].wake_delay + b.end[1 - waker].wake_delay + 2 * b.phy[waker].latency +
                       b.phy[1 - waker].latency + 24;
      CHECK(b.rcv[1 - waker].epoch_taken != taken && wake <= bound,
            "PHY of side %d awake in standby: a flit offered at side %d reached side %d after %" PRIu64
            " cycles, bound %" PRIu64,
            stays, waker, 1 - waker, wake, bound);
      wake_max = std::max(wake_max, wake);
      waited++;
      b.quiesce("PHY stays awake", 30000);
      b.end[stays].stay_awake = false;
    }
    for (int s = 0; s < 2; s++) CHECK(!b.dut[s]->ev_link_down, "side %d went down with its PHY awake in standby", s);
    std::printf("  %d wakes with one PHY awake in standby, slowest %" PRIu64 " cycles\n", waited, wake_max);
    phase_done("PHY awake in standby");
  }

  // A PHY that takes 40 cycles to sleep, and a wake of either side at every
  // offset around its fall. A fall while phy_sleep is high is no PHY fault,
  // even on the edge at which the link lowers it.
  {
    b.set_latency(random_latency(), random_latency());
    b.stby_idle[0] = 32;
    b.stby_idle[1] = 400;
    b.end[0].sleep_delay = 40;
    b.reset_both(3);
    CHECK(b.wait_up(4000), "training before the slow sleep case did not finish");
    int went_down = 0;
    int cancelled = 0;
    for (int offset = 0; offset < 60; offset++) {
      int waker = offset & 1;
      b.traffic(0.5);
      b.run(100);
      b.quiesce("slow sleep", 30000);
      uint64_t begin = cycle;
      while (!b.dut[0]->phy_sleep && cycle - begin < 2 * b.standby_bound()) b.tick();
      CHECK(b.dut[0]->phy_sleep, "side a never asked its PHY to sleep");
      // Side b's wake reaches side a a cable latency and a few cycles after
      // the flit is offered
      int lead = waker ? b.phy[1].latency + 6 : 0;
      b.run(std::max(0, 10 + offset - lead));
      uint64_t asleep_before = b.end[0].asleep_cycles;
      b.snd[waker].inject = 1;
      b.quiesce("slow sleep", 30000);
      if (b.end[0].asleep_cycles > asleep_before) went_down++;
      else cancelled++;
    }
    b.end[0].sleep_delay = 4;
    std::printf("  wakes with side a's PHY down %d, before it went down %d\n", went_down, cancelled);
    CHECK(went_down > 0 && cancelled > 0, "the wakes did not fall on both sides of the PHY's sleep");
    for (int s = 0; s < 2; s++) CHECK(!b.dut[s]->ev_link_down, "side %d went down around a slow sleep", s);
    b.stby_idle[0] = b.stby_idle[1] = 64;
    phase_done("slow PHY sleep");
  }

  // Retrain across a REPLAY, with a replay limit of 1 and one flit in
  // flight. A: every flit from side a is lost until side a trains again.
  // B: the loss lasts until both sides train, with a flit in flight each
  // way. C: as A, and side b's first idle flit after side a's replay has
  // begun asks for replay from where that replay started. The link must
  // come back up with nothing lost.
  {
    const char* names[3] = {"A", "B", "C"};
    b.stby_idle[0] = b.stby_idle[1] = 0;
    b.seq_watch = true;
    uint64_t checked = b.retrain_idle_checked;
    for (int variant = 0; variant < 3; variant++) {
      b.set_latency(random_latency(), random_latency());
      b.reset_both(3);
      CHECK(b.wait_up(4000), "training before retrain case %s did not finish", names[variant]);
      b.limit[0] = b.limit[1] = 1;
      b.traffic(0.5);
      b.run(400 + rand_below(400));
      b.quiesce("retrain replay", 30000);
      int init_before[2] = {b.init_tx_after_up[0], b.init_tx_after_up[1]};
      auto trained = [&](int s) { return b.init_tx_after_up[s] > init_before[s]; };
      bool both = variant == 1;
      b.phy[0].force = [&, both](const Ctrl&, const Flit&) { return both ? !(trained(0) && trained(1)) : !trained(0); };
      bool rewritten = false;
      if (variant == 2) {
        b.phy[1].rewrite = [&](const Ctrl& c, Flit& f) {
          bool from_oldest = ((c.ack + 1) & 0xff) == static_cast<int>(b.acked[0] & 0xff);
          if (rewritten || !trained(0) || b.retrain_open[0] || c.kind != kKindIdle || c.cmd != 0 || !from_oldest)
            return false;
          f[10] = (f[10] & ~(7u << 2)) | (static_cast<uint32_t>(kCmdReplay) << 2);
          rewritten = true;
          return true;
        };
      }
      b.snd[0].inject = 1;
      if (both) b.snd[1].inject = 1;
      uint64_t begin = cycle;
      while (!(trained(0) && (!both || trained(1))) && cycle - begin < 20000) b.tick();
      CHECK(trained(0) && (!both || trained(1)), "retrain case %s: side a%s did not retrain", names[variant],
            both ? " or side b" : "");
      b.drain("retrain replay", 30000);
      b.phy[0].force = nullptr;
      b.phy[1].rewrite = nullptr;
      if (variant == 2) CHECK(rewritten, "retrain case C: no idle flit of side b was turned into REPLAY");
      for (int s = 0; s < 2; s++)
        CHECK(!b.dut[s]->ev_link_down, "retrain case %s: side %d went down", names[variant], s);
      b.limit[0] = b.limit[1] = 4;
    }
    b.seq_watch = false;
    CHECK(b.retrain_idle_checked > checked, "no idle flit of a retrain was checked");
    std::printf("  idle flits of retrains checked against the next payload flit: %" PRIu64 "\n",
                b.retrain_idle_checked - checked);
    b.stby_idle[0] = b.stby_idle[1] = 64;
    phase_done("retrain across REPLAY");
  }

  // Reset of one to eight cycles from full traffic, from standby and from
  // the middle of a wake. The reset checks of observe_tx run in every reset
  // cycle, from the first.
  {
    uint64_t cycles_before = b.reset_cycles;
    int met[3] = {0, 0, 0};
    for (int round = 0; round < 12; round++) {
      int kind = round % 3;
      b.set_latency(random_latency(), random_latency());
      b.reset_both(3);
      CHECK(b.wait_up(4000), "training before a reset case did not finish");
      int s = static_cast<int>(rand_below(2));
      if (kind == 0) {
        b.traffic(1.0);
        b.run(200 + rand_below(400));
        uint64_t begin = cycle;
        while (!b.dut[s]->ev_link_tx_payload && cycle - begin < 1000) b.tick();
        met[kind] += b.dut[0]->phy_tx_valid && b.dut[1]->phy_tx_valid && b.dut[s]->ev_link_tx_payload;
      } else {
        b.traffic(0.5);
        b.run(200);
        b.quiesce("reset outputs", 30000);
        b.reach_standby("reset outputs", 2 * b.standby_bound());
        b.run(rand_below(50));
        if (kind == 1) {
          met[kind] += b.dut[0]->phy_sleep && b.dut[1]->phy_sleep;
        } else {
          b.snd[s].inject = 1;
          uint64_t begin = cycle;
          while (!b.dut[s]->phy_wake_out && cycle - begin < 2000) b.tick();
          b.run(rand_below(8));
          met[kind] += b.dut[s]->phy_wake_out;
        }
      }
      b.reset_both(1 + static_cast<int>(rand_below(8)));
    }
    CHECK(met[0] > 0 && met[1] > 0 && met[2] > 0,
          "reset met traffic %d, standby %d and a wake %d times, expected every kind", met[0], met[1], met[2]);
    std::printf("  resets from traffic %d, standby %d and wake %d, %" PRIu64 " reset cycles checked\n", met[0], met[1],
                met[2], b.reset_cycles - cycles_before);
    CHECK(b.wait_up(4000), "training after the reset cases did not finish");
    b.traffic(0.8);
    phase_done("reset outputs");
  }

  // Side a behind a clock gate run as the power manager runs it, beside a
  // copy with test_mode high: bursts, standby with a PHY that sleeps at once,
  // late or never, and wakes from either side
  {
    b.gate_a = true;
    b.stby_idle[0] = 32;
    b.stby_idle[1] = 400;
    uint64_t gated_before = b.gated_cycles;
    uint64_t slowest_entry = 0;
    for (int round = 0; round < 24; round++) {
      const int delays[3] = {4, 12, 40};
      b.end[0].sleep_delay = delays[round % 3];
      b.end[0].stay_awake = round % 4 == 3;
      // Side a's router frees late, so that frees reach it in standby
      b.rcv[0].max_delay = round % 6 >= 4 ? 2000 : 8;
      b.set_latency(random_latency(), random_latency());
      b.reset_both(3);
      CHECK(b.wait_up(4000), "training before a gated round did not finish");
      b.traffic(0.5);
      b.run(200 + rand_below(400));
      b.snd[0].stop_new = b.snd[1].stop_new = true;

      // The standby bound counts from the last activity, and side a's router
      // can free its last place up to 2,000 cycles after the traffic stops
      uint64_t begin = cycle;
      uint64_t last_busy = cycle;
      while (!(b.dut[0]->phy_sleep && b.dut[1]->phy_sleep) && cycle - last_busy <= 2 * b.standby_bound() &&
             cycle - begin < 30000) {
        if (!b.drained()) last_busy = cycle;
        b.tick();
      }
      CHECK(b.dut[0]->phy_sleep && b.dut[1]->phy_sleep,
            "gated round %d: the link did not reach standby %" PRIu64 " cycles after its last activity", round,
            cycle - last_busy);
      slowest_entry = std::max(slowest_entry, cycle - last_busy);
      b.run(100 + rand_below(1500));
      b.snd[rand_below(2)].inject = 1 + static_cast<int>(rand_below(2));
      b.quiesce("gated standby", 30000);
      b.end[0].stay_awake = false;
    }
    b.rcv[0].max_delay = 8;

    // A credit free that reaches side a in a gated standby after its PHY
    // went down, so that the free opens the gate
    int late_frees = 0;
    for (int round = 0; round < 4; round++) {
      b.set_latency(8, 8);
      b.end[0].sleep_delay = 60;
      b.reset_both(3);
      CHECK(b.wait_up(4000), "training before the late free did not finish");
      b.traffic(0.5);
      b.run(300);
      b.quiesce("late free", 30000);
      uint64_t taken = b.rcv[0].epoch_taken;
      b.snd[1].inject = 1;
      uint64_t begin = cycle;
      while (b.rcv[0].epoch_taken == taken && cycle - begin < 2000) b.tick();
      std::multimap<uint64_t, int> held;
      held.swap(b.rcv[0].frees);
      begin = cycle;
      while (!(b.dut[0]->phy_sleep && b.dut[1]->phy_sleep && !b.gate_en && !b.end[0].awake) &&
             cycle - begin < 4 * b.standby_bound())
        b.tick();
      b.run(20 + rand_below(100));
      if (!b.gate_en && !b.end[0].awake && !held.empty()) late_frees++;
      for (const auto& entry : held) b.rcv[0].frees.emplace(cycle, entry.second);
      b.quiesce("late free", 30000);
    }
    CHECK(late_frees > 0, "no free reached side a with its gate shut and its PHY down");
    b.end[0].sleep_delay = 4;
    b.stby_idle[0] = b.stby_idle[1] = 64;
    b.gate_a = false;
    b.twin_synced = false;
    b.gate_en = true;
    std::printf("  %" PRIu64 " cycles compared, %" PRIu64 " with the gate shut, %" PRIu64
                " differed, %d frees with the gate shut\n",
                b.twin_cycles, b.gated_cycles - gated_before, b.twin_diffs, late_frees);
    std::printf("  slowest standby entry %" PRIu64 " cycles after the last activity\n", slowest_entry);
    CHECK(b.gated_cycles > gated_before, "the gate of side a never shut");
    phase_done("gated clock, test mode");
  }

  std::printf("receive pins to router: min %" PRIu64 " max %" PRIu64 " mean %.2f cycles\n", clean.rx_lat_min,
              clean.rx_lat_max, clean.rx_lat_n ? double(clean.rx_lat_sum) / clean.rx_lat_n : 0.0);
  std::printf("router to transmit pins: min %" PRIu64 " max %" PRIu64 " mean %.2f cycles\n", clean.tx_lat_min,
              clean.tx_lat_max, clean.tx_lat_n ? double(clean.tx_lat_sum) / clean.tx_lat_n : 0.0);
  std::printf("ack round trip: mean %.1f max %" PRIu64 " cycles at latency %d + %d\n",
              clean.rtt_n ? double(clean.rtt_sum) / clean.rtt_n : 0.0, clean.rtt_max, clean_ab, clean_ba);
  CHECK(clean.rx_lat_n > 0 && clean.rx_lat_min == 1 && clean.rx_lat_max == 1,
        "receive path is not one register stage");
  CHECK(clean.tx_lat_n > 0 && clean.tx_lat_min == 1, "transmit path has no one-cycle pass");
  // Every flit carries the ack, so without errors the loop is the two PHY
  // latencies plus the receive register, the ack update and the transmit register
  CHECK(clean.rtt_n > 0 && clean.rtt_max <= static_cast<uint64_t>(clean_ab + clean_ba + 3),
        "ack round trip %" PRIu64 " above %d", clean.rtt_max, clean_ab + clean_ba + 3);
  std::printf("flits sent %" PRIu64 ", payload flits on the wire %" PRIu64 ", idle %" PRIu64 ", replays %" PRIu64
              "\n",
              total_sent, b.st.payload_tx, b.st.idle_tx, b.st.replays);
  std::printf("standby probes %" PRIu64 ", flits passed by them %" PRIu64 "\n", b.probes, b.probe_flits);
  CHECK(b.probes > 0 && b.probe_flits > 0, "no standby probe was seen to pass a flit");
  std::printf("%s: %d failures\n", failures ? "FAIL" : "PASS", failures);
  glc::writeCoverage(ctx.get());
  for (int s = 0; s < 2; s++) b.dut[s]->final();
  b.twin->final();
  return failures ? 1 : 0;
}
