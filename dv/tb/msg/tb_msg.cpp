// Message layer testbench: injection looped back to ejection through a router model
#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "Vglc_msg.h"
#include "../../coverage/write_coverage.h"
#include "../first_error.h"

// Message format and router numbers, from the interface description
namespace fmt {
const int kHdrLsb = 256;
const int kDest = 0, kSrc = 3, kClass = 6, kSet = 8, kLaPort = 9, kLaSet = 11, kPos = 12;
const int kOp = 13, kTag = 16, kAddr = 24, kFlags = 58;
const int kFlitWords = 10;
const int kReq = 0, kSnp = 1, kRsp = 2, kDat = 3;
#ifdef GLC_PNR_SIZE
const int kBufFlits = 32;
#else
const int kBufFlits = 128;
#endif
const int kNvc = 8;
const int kReserve = 2;
const int kPool = kBufFlits - kNvc * kReserve;
const int kEjDepth = 4;
const int kEjDatDepth = 8;
inline int ejDepth(int vc) { return vc % 4 == kDat ? kEjDatDepth : kEjDepth; }
const int kLanes = 3;
const int kStageDepth = 2;
}  // namespace fmt

using Flit = std::array<uint32_t, fmt::kFlitWords>;

static uint64_t get_bits(const uint32_t *words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

static void set_bits(uint32_t *words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    words[bit / 32] &= ~(1u << (bit % 32));
    words[bit / 32] |= uint32_t((value >> i) & 1u) << (bit % 32);
  }
}

struct Message {
  int channel;
  int dest;
  int op;
  int tag;
  uint64_t addr;
  int flags;
  std::array<uint32_t, 16> data;
  uint64_t accepted;
};

// Outbound channel order: RT REQ, RT RSP, RT DAT, HT SNP, HT RSP, HT DAT
static const int kOutClass[6] = {fmt::kReq, fmt::kRsp, fmt::kDat, fmt::kSnp, fmt::kRsp, fmt::kDat};
static const char *kOutName[6] = {"rt_msg_req", "rt_msg_rsp", "rt_msg_dat",
                                  "ht_msg_snp", "ht_msg_rsp", "ht_msg_dat"};
// Inbound channel order: RT SNP, RT RSP, RT DAT, HT REQ, HT RSP, HT DAT
static const char *kInName[6] = {"msg_rt_snp", "msg_rt_rsp", "msg_rt_dat",
                                 "msg_ht_req", "msg_ht_rsp", "msg_ht_dat"};

// Inbound channel of a message, by class and opcode
static int inbound_channel(int msg_class, int op) {
  switch (msg_class) {
    case fmt::kReq: return 3;
    case fmt::kSnp: return 0;
    case fmt::kRsp: return (op == 0 || op == 1 || op == 2) ? 4 : 1;
    default: return (op == 2 || op == 3) ? 5 : 2;
  }
}

static int legal_op(std::mt19937_64 &rng, int msg_class) {
  switch (msg_class) {
    case fmt::kReq: return rng() % 3;
    case fmt::kSnp: return rng() % 2;
    case fmt::kRsp: return rng() % 8;
    default: return rng() % 5;
  }
}

struct OutPort {
  CData *valid, *ready, *dest, *op, *tag, *flags;
  QData *addr;
  uint32_t *data;
};

struct InPort {
  CData *valid, *ready, *src, *op, *tag, *flags;
  QData *addr;
  uint32_t *data;
};

#define OUT_PORT(name, d) \
  OutPort{&top->name##_valid, &top->name##_ready, &top->name##_dest, &top->name##_op, \
          &top->name##_tag,   &top->name##_flags, &top->name##_addr, d}
#define IN_PORT(name, d) \
  InPort{&top->name##_valid, &top->name##_ready, &top->name##_src, &top->name##_op, \
         &top->name##_tag,   &top->name##_flags, &top->name##_addr, d}

struct RouterFlit {
  Flit flit;
  uint64_t ready_at;
};

static int errors = 0;

#define CHECK(cond, ...)                            \
  do {                                              \
    if (!(cond)) {                                  \
      errors++;                                     \
      if (errors <= 20) {                           \
        std::printf("ERROR cycle %lu: ", (unsigned long)cycle); \
        std::printf(__VA_ARGS__);                   \
        std::printf("\n");                          \
      }                                             \
      stop_at_max_errors(errors);                   \
    }                                               \
  } while (0)

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int per_channel = 1500;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+maxerr=", 8)) max_errors = std::atoi(argv[i] + 8);
    if (!std::strncmp(argv[i], "+messages=", 10)) per_channel = std::atoi(argv[i] + 10);
  }
  std::mt19937_64 rng(seed);
  auto chance = [&](int percent) { return int(rng() % 100) < percent; };

  Vglc_msg *top = new Vglc_msg;
  uint64_t cycle = 0;

  // Own socket and a random first-hop table
  const int own = rng() % 8;
  int table_port[8], table_set[8], eject_set[8];
  uint64_t table = 0;
  for (int d = 0; d < 8; d++) {
    table_port[d] = d == own ? 3 : int(rng() % 3);
    table_set[d] = d == own ? 0 : int(rng() % 2);
    eject_set[d] = int(rng() % 2);
    table |= uint64_t((table_set[d] << 2) | table_port[d]) << (3 * d);
    table |= uint64_t(rng() % 8) << (24 + 3 * d);
  }
  top->strap_socket_id = own;
  top->cfg_route_own = table;

  OutPort out[6] = {OUT_PORT(rt_msg_req, nullptr),
                    OUT_PORT(rt_msg_rsp, nullptr),
                    OUT_PORT(rt_msg_dat, top->rt_msg_dat_data.data()),
                    OUT_PORT(ht_msg_snp, nullptr),
                    OUT_PORT(ht_msg_rsp, nullptr),
                    OUT_PORT(ht_msg_dat, top->ht_msg_dat_data.data())};
  InPort in[6] = {IN_PORT(msg_rt_snp, nullptr),
                  IN_PORT(msg_rt_rsp, nullptr),
                  IN_PORT(msg_rt_dat, top->msg_rt_dat_data.data()),
                  IN_PORT(msg_ht_req, nullptr),
                  IN_PORT(msg_ht_rsp, nullptr),
                  IN_PORT(msg_ht_dat, top->msg_ht_dat_data.data())};

  // Sender state
  std::deque<Message> pending[6];
  int sent_count[6] = {0};
  int seq[6][8] = {{0}};
  std::map<std::tuple<int, int, int>, std::deque<Message>> expect;
  int received[6] = {0};

  // Router model state per lane
  std::deque<RouterFlit> inj_queue[fmt::kLanes][4];
  int inj_occ[fmt::kLanes][4] = {{0}};
  int inj_open[fmt::kLanes][4] = {{0}};
  std::deque<Flit> ej_queue[fmt::kLanes][8];
  int ej_space[fmt::kLanes][8];
  bool ej_open[fmt::kLanes][8] = {{false}};
  for (int k = 0; k < fmt::kLanes; k++)
    for (int v = 0; v < 8; v++) ej_space[k][v] = fmt::ejDepth(v);

  // Staging: messages accepted for each lane and channel and not yet on the lane
  int staged[fmt::kLanes][6] = {{0}};
  uint64_t ready_checks = 0, fast_checks = 0;

  // Latency check: a message accepted while its lane is idle is on it one cycle later
  std::vector<std::pair<int, uint64_t>> due;

  // Phases: random traffic, then a saturated burst, then drain
  int backpressure = 30;
  int stall = 20;
  int peak_occ = 0;
  uint64_t burst_start = 0, burst_flits = 0, burst_cycles = 0;
  const uint64_t limit = 200000;

  auto tick = [&](bool reset) {
    top->rst_n = reset ? 0 : 1;
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    Verilated::timeInc(1);
    cycle++;
  };
  for (int i = 0; i < 8; i++) tick(true);

  bool done = false;
  while (!done && cycle < limit) {
    bool all_sent = true;
    for (int c = 0; c < 6; c++) all_sent = all_sent && sent_count[c] >= per_channel;
    if (sent_count[0] >= per_channel / 2 && burst_start == 0) {
      burst_start = cycle;
      backpressure = 0;
      stall = 0;
    }
    if (burst_start && cycle == burst_start + 2000) {
      backpressure = 30;
      stall = 20;
    }

    // Outbound: new messages and held ones
    for (int c = 0; c < 6; c++) {
      if (pending[c].empty() && sent_count[c] < per_channel && (stall == 0 || chance(60))) {
        Message m;
        m.channel = c;
        do m.dest = rng() % 8; while (m.dest == own);
        m.op = legal_op(rng, kOutClass[c]);
        m.tag = rng() % 256;
        m.flags = rng() % 8;
        int s = seq[c][m.dest]++;
        m.addr = (uint64_t(rng() % 4096) << 22) | (uint64_t(c) << 19) |
                 (uint64_t(m.dest) << 16) | uint64_t(s & 0xffff);
        for (auto &w : m.data) w = uint32_t(rng());
        pending[c].push_back(m);
        sent_count[c]++;
      }
      OutPort &p = out[c];
      *p.valid = !pending[c].empty();
      if (!pending[c].empty()) {
        const Message &m = pending[c].front();
        *p.dest = m.dest;
        *p.op = m.op;
        *p.tag = m.tag;
        *p.addr = m.addr;
        *p.flags = m.flags;
        if (p.data) std::memcpy(p.data, m.data.data(), 64);
      }
    }

    // Inbound backpressure
    for (int c = 0; c < 6; c++) *in[c].ready = !chance(backpressure);

    // Router: free one injection flit a lane, send one ejection flit a lane
    int free_valid = 0, free_vc = 0;
    int ej_valid = 0;
    for (int k = 0; k < fmt::kLanes; k++) {
      std::vector<int> ready_vcs;
      for (int v = 0; v < 4; v++)
        if (!inj_queue[k][v].empty() && inj_queue[k][v].front().ready_at <= cycle)
          ready_vcs.push_back(v);
      // Every 3000 cycles the router holds its frees for 400 cycles to use up the credits
      bool hold = cycle % 3000 >= 2600;
      if (!ready_vcs.empty() && !hold && !chance(stall)) {
        int v = ready_vcs[rng() % ready_vcs.size()];
        Flit f = inj_queue[k][v].front().flit;
        inj_queue[k][v].pop_front();
        inj_occ[k][v]--;
        free_valid |= 1 << k;
        free_vc |= v << (3 * k);
        int dest = int(get_bits(f.data(), fmt::kHdrLsb + fmt::kDest, 3));
        int ej_vc = eject_set[dest] * 4 + v;
        set_bits(f.data(), fmt::kHdrLsb + fmt::kSet, 1, eject_set[dest]);
        set_bits(f.data(), fmt::kHdrLsb + fmt::kLaPort, 2, 3);
        ej_queue[k][ej_vc].push_back(f);
      }

      std::vector<int> send_vcs;
      for (int v = 0; v < 8; v++) {
        if (ej_queue[k][v].empty()) continue;
        const Flit &f = ej_queue[k][v].front();
        int n = get_bits(f.data(), fmt::kHdrLsb + fmt::kClass, 2) == fmt::kDat ? 2 : 1;
        if (ej_open[k][v] || ej_space[k][v] >= n) send_vcs.push_back(v);
      }
      if (!send_vcs.empty() && !chance(stall)) {
        int v = send_vcs[rng() % send_vcs.size()];
        Flit f = ej_queue[k][v].front();
        ej_queue[k][v].pop_front();
        int is_dat = get_bits(f.data(), fmt::kHdrLsb + fmt::kClass, 2) == fmt::kDat;
        int pos = int(get_bits(f.data(), fmt::kHdrLsb + fmt::kPos, 1));
        ej_open[k][v] = is_dat && !pos;
        ej_space[k][v]--;
        ej_valid |= 1 << k;
        std::memcpy(top->rtr_msg_ej_flit.data() + k * fmt::kFlitWords, f.data(), 40);
      }
    }
    top->rtr_msg_inj_free_valid = free_valid;
    top->rtr_msg_inj_free_vc = free_vc;
    top->rtr_msg_ej_valid = ej_valid;

    top->rst_n = 1;
    top->clk = 0;
    top->eval();

    // Sample handshakes before the edge
    bool out_fire[6], in_fire[6], out_ready[6];
    for (int c = 0; c < 6; c++) {
      out_ready[c] = *out[c].ready;
      out_fire[c] = *out[c].valid && *out[c].ready;
      in_fire[c] = *in[c].valid && *in[c].ready;
    }
    int inj_valid = top->msg_rtr_inj_valid;
    Flit inj_flit[fmt::kLanes];
    for (int k = 0; k < fmt::kLanes; k++)
      std::memcpy(inj_flit[k].data(), top->msg_rtr_inj_flit.data() + k * fmt::kFlitWords, 40);
    int ej_free_valid = top->msg_rtr_ej_free_valid;
    int ej_free_vc = top->msg_rtr_ej_free_vc;

    // Injection lanes: header, lane, credit rule and latency
    for (auto &d : due) {
      int k = d.first;
      CHECK((inj_valid >> k) & 1, "lane %d empty one cycle after an accept", k);
      if ((inj_valid >> k) & 1)
        CHECK(get_bits(inj_flit[k].data(), fmt::kHdrLsb + fmt::kAddr, 34) == d.second,
              "lane %d carries another message one cycle after an accept", k);
    }
    due.clear();
    for (int k = 0; k < fmt::kLanes; k++) {
      if (!((inj_valid >> k) & 1)) continue;
      const uint32_t *h = inj_flit[k].data();
      int dest = int(get_bits(h, fmt::kHdrLsb + fmt::kDest, 3));
      int src = int(get_bits(h, fmt::kHdrLsb + fmt::kSrc, 3));
      int cls = int(get_bits(h, fmt::kHdrLsb + fmt::kClass, 2));
      int set = int(get_bits(h, fmt::kHdrLsb + fmt::kSet, 1));
      int la_port = int(get_bits(h, fmt::kHdrLsb + fmt::kLaPort, 2));
      int la_set = int(get_bits(h, fmt::kHdrLsb + fmt::kLaSet, 1));
      int pos = int(get_bits(h, fmt::kHdrLsb + fmt::kPos, 1));
      uint64_t addr = get_bits(h, fmt::kHdrLsb + fmt::kAddr, 34);
      int origin = int((addr >> 19) & 7);
      CHECK(origin < 6 && cls == kOutClass[origin], "lane %d class %d from channel %d", k, cls, origin);
      CHECK(src == own, "lane %d src %d, own id %d", k, src, own);
      CHECK(dest != own && la_port == table_port[dest] && la_set == table_set[dest] && la_port == k,
            "lane %d dest %d lookahead %d/%d", k, dest, la_port, la_set);
      CHECK(set == 0, "lane %d injects on route set 1", k);
      CHECK(get_bits(h, fmt::kHdrLsb + 61, 3) == 0, "lane %d reserved header bits set", k);
      CHECK(cls == fmt::kDat || pos == 0, "lane %d control flit with pos 1", k);
      if (cls == fmt::kDat) {
        CHECK(pos == inj_open[k][cls], "lane %d data flit out of order", k);
        inj_open[k][cls] = !pos;
      }
      if (pos == 0) {
        if (origin < 6) staged[k][origin]--;
        int n = cls == fmt::kDat ? 2 : 1;
        int shared = 0;
        for (int v = 0; v < 4; v++) shared += std::max(0, inj_occ[k][v] - fmt::kReserve);
        int after = shared - std::max(0, inj_occ[k][cls] - fmt::kReserve) +
                    std::max(0, inj_occ[k][cls] + n - fmt::kReserve);
        CHECK(inj_occ[k][cls] + n <= fmt::kReserve || after <= fmt::kPool,
              "lane %d packet on VC %d breaks the credit rule (occ %d, shared %d)", k, cls,
              inj_occ[k][cls], shared);
      }
      inj_occ[k][cls]++;
      int total_occ = 0;
      for (int v = 0; v < 4; v++) total_occ += inj_occ[k][v];
      peak_occ = std::max(peak_occ, total_occ);
      CHECK(total_occ <= fmt::kBufFlits, "lane %d overflows the router buffer", k);
      inj_queue[k][cls].push_back(RouterFlit{inj_flit[k], cycle + 1 + rng() % 12});
      if (burst_start && cycle >= burst_start && cycle < burst_start + 2000) burst_flits++;
    }
    if (burst_start && cycle >= burst_start && cycle < burst_start + 2000) burst_cycles++;

    // Ejection frees
    for (int k = 0; k < fmt::kLanes; k++) {
      if (!((ej_free_valid >> k) & 1)) continue;
      int v = (ej_free_vc >> (3 * k)) & 7;
      ej_space[k][v]++;
      CHECK(ej_space[k][v] <= fmt::ejDepth(v), "lane %d VC %d freed more than it got", k, v);
    }

    // Outbound ready: a channel waits only while its own lane's queue is full,
    // whatever the other lanes hold
    for (int c = 0; c < 6; c++) {
      if (pending[c].empty()) continue;
      int k = table_port[pending[c].front().dest];
      CHECK(staged[k][c] >= 0 && staged[k][c] <= fmt::kStageDepth,
            "%s holds %d messages on lane %d", kOutName[c], staged[k][c], k);
      CHECK(out_ready[c] == (staged[k][c] < fmt::kStageDepth),
            "%s ready %d with %d messages staged on lane %d", kOutName[c], out_ready[c],
            staged[k][c], k);
      ready_checks++;
    }

    // Lanes that may inject an accepted message on the next cycle: nothing
    // staged, no data packet open and room in the router buffer as the layer
    // counts it, which does not yet include this cycle's free
    int accepts[fmt::kLanes] = {0};
    for (int c = 0; c < 6; c++)
      if (out_fire[c]) accepts[table_port[pending[c].front().dest]]++;
    auto fits = [&](int k, int cls) {
      int occ[4];
      for (int v = 0; v < 4; v++)
        occ[v] = inj_occ[k][v] + (((free_valid >> k) & 1) && ((free_vc >> (3 * k)) & 7) == v);
      int n = cls == fmt::kDat ? 2 : 1;
      int shared = 0;
      for (int v = 0; v < 4; v++) shared += std::max(0, occ[v] - fmt::kReserve);
      int after = shared - std::max(0, occ[cls] - fmt::kReserve) +
                  std::max(0, occ[cls] + n - fmt::kReserve);
      return occ[cls] + n <= fmt::kReserve || after <= fmt::kPool;
    };

    // Outbound accepts
    for (int c = 0; c < 6; c++) {
      if (!out_fire[c]) continue;
      Message m = pending[c].front();
      pending[c].pop_front();
      m.accepted = cycle;
      expect[std::make_tuple(c, m.dest, inbound_channel(kOutClass[c], m.op))].push_back(m);
      int k = table_port[m.dest];
      int waiting = 0;
      for (int q = 0; q < 6; q++) waiting += staged[k][q];
      if (waiting == 0 && accepts[k] == 1 && !inj_open[k][fmt::kDat] && fits(k, kOutClass[c])) {
        due.push_back({k, m.addr});
        fast_checks++;
      }
      staged[k][c]++;
    }

    // Inbound deliveries against the expected streams
    for (int c = 0; c < 6; c++) {
      if (!in_fire[c]) continue;
      received[c]++;
      InPort &p = in[c];
      uint64_t addr = *p.addr;
      int origin = int((addr >> 19) & 7);
      int dest = int((addr >> 16) & 7);
      auto it = expect.find(std::make_tuple(origin, dest, c));
      if (origin >= 6 || it == expect.end() || it->second.empty()) {
        CHECK(false, "%s delivered an unexpected message, addr %llx", kInName[c],
              (unsigned long long)addr);
        continue;
      }
      Message m = it->second.front();
      it->second.pop_front();
      CHECK(inbound_channel(kOutClass[origin], m.op) == c,
            "%s op %d from %s arrived on %s", kInName[c], m.op, kOutName[origin], kInName[c]);
      CHECK(*p.src == own, "%s src %d, expected %d", kInName[c], *p.src, own);
      CHECK(addr == m.addr, "%s out of order: addr %llx, expected %llx", kInName[c],
            (unsigned long long)addr, (unsigned long long)m.addr);
      CHECK(*p.op == m.op && *p.tag == m.tag && *p.flags == m.flags,
            "%s fields op %d tag %d flags %d, expected %d %d %d", kInName[c], *p.op, *p.tag,
            *p.flags, m.op, m.tag, m.flags);
      if (p.data) CHECK(!std::memcmp(p.data, m.data.data(), 64), "%s data mismatch", kInName[c]);
    }

    top->clk = 1;
    top->eval();
    Verilated::timeInc(1);
    cycle++;

    if (all_sent) {
      bool empty = true;
      for (int c = 0; c < 6; c++) empty = empty && pending[c].empty();
      for (auto &e : expect) empty = empty && e.second.empty();
      if (empty) done = true;
    }
  }

  // Drain: credits home and the layer idle
  for (int i = 0; i < 64; i++) {
    for (int c = 0; c < 6; c++) *out[c].valid = 0;
    int free_valid = 0, free_vc = 0;
    for (int k = 0; k < fmt::kLanes; k++)
      for (int v = 0; v < 4; v++)
        if (!inj_queue[k][v].empty() && !(free_valid >> k & 1)) {
          inj_queue[k][v].pop_front();
          inj_occ[k][v]--;
          free_valid |= 1 << k;
          free_vc |= v << (3 * k);
        }
    top->rtr_msg_inj_free_valid = free_valid;
    top->rtr_msg_inj_free_vc = free_vc;
    top->rtr_msg_ej_valid = 0;
    top->clk = 0;
    top->eval();
    for (int k = 0; k < fmt::kLanes; k++)
      if ((top->msg_rtr_ej_free_valid >> k) & 1) ej_space[k][(top->msg_rtr_ej_free_vc >> (3 * k)) & 7]++;
    top->clk = 1;
    top->eval();
    cycle++;
  }
  top->clk = 0;
  top->eval();
  CHECK(done, "messages still outstanding at the cycle limit");
  CHECK(top->msg_idle, "msg_idle low after the drain");
  for (int k = 0; k < fmt::kLanes; k++)
    for (int v = 0; v < 8; v++)
      CHECK(ej_space[k][v] == fmt::ejDepth(v), "lane %d VC %d ejection credits not returned", k, v);

  int total = 0;
  for (int c = 0; c < 6; c++) total += received[c];
  std::printf("seed %llu, own socket %d, buffer %d flits\n", (unsigned long long)seed, own,
              fmt::kBufFlits);
  for (int c = 0; c < 6; c++) std::printf("  %s: %d messages\n", kInName[c], received[c]);
  std::printf("checked %d messages: channel, src, fields, data, order per stream, header,\n"
              "lookahead, credit rule, one-cycle injection latency, ejection credits\n",
              total);
  std::printf("ready checked %llu times, one-cycle injection checked %llu times\n",
              (unsigned long long)ready_checks, (unsigned long long)fast_checks);
  CHECK(fast_checks > 100, "the one-cycle injection case was hardly reached");
  std::printf("peak injection buffer use: %d of %d flits\n", peak_occ, fmt::kBufFlits);
  std::printf("saturated injection: %.2f flits a cycle over %llu cycles\n",
              burst_cycles ? double(burst_flits) / burst_cycles : 0.0,
              (unsigned long long)burst_cycles);
  std::printf("%s after %llu cycles, %d errors\n", errors ? "FAIL" : "PASS",
              (unsigned long long)cycle, errors);
  glc::writeCoverage(Verilated::threadContextp());
  top->final();
  delete top;
  return errors ? 1 : 0;
}
