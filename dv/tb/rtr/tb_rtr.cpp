// Router testbench: random and directed traffic against a credit and routing model

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vglc_rtr.h"
#include "verilated.h"
#include "../../coverage/write_coverage.h"

#ifndef RTR_BUF_FLITS
#define RTR_BUF_FLITS 128
#endif

namespace {

const int kLinks = 3;
const int kInputs = 6;   // link inputs 0 to 2, injection lanes 3 to 5
const int kOutputs = 6;  // links 0 to 2, ejection lanes 3 to 5
const int kVcs = 8;
const int kReserve = 2;
const int kBuf = RTR_BUF_FLITS;
const int kPool = kBuf - kVcs * kReserve;
const int kEjDepth = 4;
const int kEjDatDepth = 8;
inline int ejDepth(int vc) { return vc % 4 == 3 ? kEjDatDepth : kEjDepth; }
const int kWords = 10;  // 320-bit router flit
const int kClassDat = 3;
const int kHistory = 8;

// Head wait bound in the fairness phase, where every queued flit is eligible
// (single-flit packets, no stall, credits back at once). An input loses a
// cycle only to an input that is older at that output, and the winner then
// becomes younger, so with three rivals at each of three links an input
// departs at least every 10 cycles. Once a flit heads its VC queue, each of
// the other seven VCs sends at most once before it, plus once more when its
// own arrival marking loses to a same-cycle arrival, so 14 departures come
// first and the wait is under 15 * 10 cycles.
const int kFairBound = 150;

struct Flit {
  uint32_t w[kWords];
  uint64_t hdr() const { return (uint64_t)w[8] | ((uint64_t)w[9] << 32); }
  void set_hdr(uint64_t h) {
    w[8] = (uint32_t)h;
    w[9] = (uint32_t)(h >> 32);
  }
  uint64_t id() const { return (uint64_t)w[0] | ((uint64_t)w[1] << 32); }
  bool operator==(const Flit& o) const { return std::memcmp(w, o.w, sizeof(w)) == 0; }
};

// Header fields
uint64_t field(uint64_t h, int lsb, int width) { return (h >> lsb) & ((1ull << width) - 1); }
uint64_t put(uint64_t h, int lsb, int width, uint64_t v) {
  uint64_t mask = ((1ull << width) - 1) << lsb;
  return (h & ~mask) | ((v << lsb) & mask);
}
int h_dest(uint64_t h) { return (int)field(h, 0, 3); }
int h_class(uint64_t h) { return (int)field(h, 6, 2); }
int h_set(uint64_t h) { return (int)field(h, 8, 1); }
int h_vc(uint64_t h) { return (int)field(h, 6, 3); }
int h_la_port(uint64_t h) { return (int)field(h, 9, 2); }
int h_la_set(uint64_t h) { return (int)field(h, 11, 1); }
int h_pos(uint64_t h) { return (int)field(h, 12, 1); }

// Route table: entry {next_set, port} for (set, dest)
struct Table {
  int port[2][8];
  int next_set[2][8];
};

Table ecube_table(int own) {
  Table t;
  for (int s = 0; s < 2; s++) {
    for (int d = 0; d < 8; d++) {
      int diff = own ^ d;
      int p = 3;
      for (int b = 2; b >= 0; b--) {
        if (diff & (1 << b)) p = b;
      }
      t.port[s][d] = p;
      t.next_set[s][d] = 0;
    }
  }
  return t;
}

// Legal random table: local only for the own socket, and set 1 never goes back to set 0
Table random_table(int own, std::mt19937_64& rng) {
  Table t;
  for (int s = 0; s < 2; s++) {
    for (int d = 0; d < 8; d++) {
      t.port[s][d] = (d == own) ? 3 : (int)(rng() % 3);
      t.next_set[s][d] = (s == 1) ? 1 : (int)(rng() % 2);
    }
  }
  return t;
}

// Detour tables of the 8-socket cube for a failed link in dimension d at
// fail_socket: set 0 is e-cube except at the two ends, where a hop that
// would cross d goes on dimension (d+1) mod 3 into set 1. Set 1 crosses d
// first and the rest ascending, and never leaves set 1.
Table detour_table(int own, int fail_socket, int d) {
  Table t;
  bool end = own == fail_socket || own == (fail_socket ^ (1 << d));
  for (int s = 0; s < 2; s++) {
    for (int dest = 0; dest < 8; dest++) {
      int diff = own ^ dest;
      int lowest = 3;
      for (int b = 2; b >= 0; b--) {
        if (diff & (1 << b)) lowest = b;
      }
      if (!diff) {
        t.port[s][dest] = 3;
        t.next_set[s][dest] = s;
      } else if (s == 0) {
        bool detour = end && lowest == d;
        t.port[s][dest] = detour ? (d + 1) % 3 : lowest;
        t.next_set[s][dest] = detour ? 1 : 0;
      } else {
        t.port[s][dest] = (diff >> d) & 1 ? d : lowest;
        t.next_set[s][dest] = 1;
      }
    }
  }
  return t;
}

struct Record {
  int input;
  int in_vc;
  uint64_t seq;
  int out;
  Flit expect;
  bool head;
  bool tail;
  int length;
  uint64_t t_in;
};

struct Packet {
  Flit flit[2];
  int length;
  int sent;
};

struct PendingFree {
  uint64_t due;
  int vc;
};

// Upstream sender for one router input, keeping the credit rule
struct Sender {
  int occ[kVcs];
  uint64_t sent[kVcs];
  uint64_t freed[kVcs];
  std::deque<Packet> queue[kVcs];
  bool active[kVcs];
  std::deque<PendingFree> frees;

  void clear() {
    for (int v = 0; v < kVcs; v++) {
      occ[v] = 0;
      sent[v] = 0;
      freed[v] = 0;
      queue[v].clear();
      active[v] = false;
    }
    frees.clear();
  }
  int shared() const {
    int s = 0;
    for (int v = 0; v < kVcs; v++) s += occ[v] > kReserve ? occ[v] - kReserve : 0;
    return s;
  }
  bool fits(int vc, int n) const {
    if (occ[vc] + n <= kReserve) return true;
    int before = occ[vc] > kReserve ? occ[vc] - kReserve : 0;
    int after = occ[vc] + n > kReserve ? occ[vc] + n - kReserve : 0;
    return shared() - before + after <= kPool;
  }
  int total_occ() const {
    int s = 0;
    for (int v = 0; v < kVcs; v++) s += occ[v];
    return s;
  }
  bool idle() const {
    for (int v = 0; v < kVcs; v++) {
      if (occ[v] || active[v] || !queue[v].empty()) return false;
    }
    return frees.empty();
  }
};

// Downstream buffer behind one output, seen through the credit rule
struct Downstream {
  bool link;
  int phys[kVcs];
  int pending[kVcs];
  uint64_t charged[kVcs];
  uint64_t returned[kVcs];
  uint64_t history[kHistory][kVcs];
  int held[kVcs];
  int peak_total;

  void clear() {
    for (int v = 0; v < kVcs; v++) {
      phys[v] = 0;
      pending[v] = 0;
      charged[v] = 0;
      returned[v] = 0;
      held[v] = -1;
      for (int c = 0; c < kHistory; c++) history[c][v] = 0;
    }
  }
  int total() const {
    int s = 0;
    for (int v = 0; v < kVcs; v++) s += phys[v];
    return s;
  }
  bool idle() const {
    for (int v = 0; v < kVcs; v++) {
      if (phys[v] || pending[v] || held[v] >= 0 || charged[v] != returned[v]) return false;
    }
    return true;
  }
};

struct Mode {
  bool traffic = false;      // new random packets
  int load_pct = 60;         // chance an input sends in a cycle
  bool single_flit = false;  // classes REQ, SNP and RSP only
  bool stalls = false;
  bool quick_credit = false;
  int free_delay_max = 6;    // credit loop back to the sender
  int drain_pct = 50;        // chance a downstream buffer frees a flit
  int return_pct = 40;       // chance a link returns credits
  int eject_bias_pct = 25;   // link flits addressed to this socket
};

class Bench {
 public:
  Bench(uint64_t seed, int socket) : rng_(seed), socket_(socket) {
    dut_.reset(new Vglc_rtr);
    for (int i = 0; i < kInputs; i++) senders_[i].clear();
    for (int o = 0; o < kOutputs; o++) {
      down_[o].clear();
      down_[o].link = o < kLinks;
      down_[o].peak_total = 0;
    }
    own_ = ecube_table(socket_);
    for (int k = 0; k < kLinks; k++) nbr_[k] = ecube_table(socket_ ^ (1 << k));
  }

  int errors() const { return errors_; }

  void fail(const char* what, const std::string& detail) {
    errors_++;
    if (errors_ <= 20) std::printf("ERROR cycle %llu: %s %s\n", (unsigned long long)cycle_, what, detail.c_str());
    if (max_errors_ && errors_ >= max_errors_) {
      std::printf("FAIL: stopped after %d errors\n", errors_);
      std::fflush(stdout);
      std::exit(1);
    }
  }

  void stop_after(int errors) { max_errors_ = errors; }

  void use_tables(bool random) {
    if (random) {
      own_ = random_table(socket_, rng_);
      for (int k = 0; k < kLinks; k++) nbr_[k] = random_table(socket_ ^ (1 << k), rng_);
    } else {
      own_ = ecube_table(socket_);
      for (int k = 0; k < kLinks; k++) nbr_[k] = ecube_table(socket_ ^ (1 << k));
    }
    load_tables();
  }

  void use_detour(int fail_socket, int d) {
    own_ = detour_table(socket_, fail_socket, d);
    for (int k = 0; k < kLinks; k++) nbr_[k] = detour_table(socket_ ^ (1 << k), fail_socket, d);
    load_tables();
  }

  void load_tables() {
    for (int word = 0; word < 5; word++) dut_->cfg_route_nbr[word] = 0;
    for (int k = 0; k < kLinks; k++) {
      for (int s = 0; s < 2; s++) {
        for (int d = 0; d < 8; d++) {
          int entry = (nbr_[k].next_set[s][d] << 2) | nbr_[k].port[s][d];
          for (int b = 0; b < 3; b++) {
            int bit = k * 48 + (s * 8 + d) * 3 + b;
            if (entry & (1 << b)) dut_->cfg_route_nbr[bit / 32] |= 1u << (bit % 32);
          }
        }
      }
    }
  }

  // Reset for a number of cycles, discarding everything in flight
  void reset(int cycles) {
    in_reset_ = true;
    for (int c = 0; c < cycles; c++) step();
    in_reset_ = false;
    for (int i = 0; i < kInputs; i++) senders_[i].clear();
    for (int o = 0; o < kOutputs; o++) down_[o].clear();
    inflight_.clear();
    for (int i = 0; i < kInputs; i++) {
      for (int v = 0; v < kVcs; v++) {
        next_seq_[i][v] = 0;
        expect_seq_[i][v] = 0;
        last_departure_[i][v] = 0;
      }
    }
    in_router_ = 0;
  }

  // Build a packet for input i on VC vc
  Packet make_packet(int input, int vc, int dest) {
    Packet p;
    int cls = vc & 3;
    int set = vc >> 2;
    p.length = cls == kClassDat ? 2 : 1;
    p.sent = 0;
    uint64_t h = rng_();
    h = put(h, 0, 3, dest);
    h = put(h, 6, 2, cls);
    h = put(h, 8, 1, set);
    if (input < kLinks) {
      h = put(h, 9, 2, own_.port[set][dest]);
      h = put(h, 11, 1, own_.next_set[set][dest]);
    } else {
      h = put(h, 9, 2, input - kLinks);
      h = put(h, 11, 1, own_.next_set[0][dest]);
    }
    for (int f = 0; f < p.length; f++) {
      Flit& fl = p.flit[f];
      for (int word = 0; word < kWords; word++) fl.w[word] = (uint32_t)rng_();
      fl.set_hdr(put(h, 12, 1, f));
    }
    return p;
  }

  // Destination for a packet on input i and VC set
  int pick_dest(int input, int set, int eject_bias_pct) {
    if (input < kLinks) {
      if ((int)(rng_() % 100) < eject_bias_pct) return socket_;
      for (;;) {
        int d = (int)(rng_() % 8);
        if (d != socket_) return d;
      }
    }
    int lane = input - kLinks;
    std::vector<int> fit;
    for (int d = 0; d < 8; d++) {
      if (d != socket_ && own_.port[set][d] == lane) fit.push_back(d);
    }
    if (fit.empty()) {
      for (;;) {
        int d = (int)(rng_() % 8);
        if (d != socket_) return d;
      }
    }
    return fit[rng_() % fit.size()];
  }

  // A packet that the detour tables can bring to this router: nothing
  // arrives on the failed link, set 1 mostly, and no set-1 packet that would
  // need the failed link here, since set 1 crosses it on its first hop
  bool queue_detour_packet(int input) {
    if (input % kLinks == failed_port_) return false;
    int vc = input < kLinks ? ((int)(rng_() % 100) < 80 ? 4 : 0) + (int)(rng_() % 4) : (int)(rng_() % 4);
    int set = vc >> 2;
    for (int tries = 0; tries < 16; tries++) {
      int dest = pick_dest(input, set, mode_.eject_bias_pct);
      int port = input < kLinks ? own_.port[set][dest] : own_.port[0][dest];
      if (input < kLinks && set == 1 && port == failed_port_) continue;
      if (port == failed_port_) continue;
      senders_[input].queue[vc].push_back(make_packet(input, vc, dest));
      return true;
    }
    return false;
  }

  void queue_random_packet(int input) {
    if (failed_port_ >= 0) {
      queue_detour_packet(input);
      return;
    }
    int vc;
    if (input < kLinks) {
      vc = (int)(rng_() % kVcs);
    } else {
      vc = (int)(rng_() % 4);
    }
    if (mode_.single_flit) {
      vc = (vc & 4) | (int)(rng_() % 3);
      if (input >= kLinks) vc &= 3;
    }
    int dest = pick_dest(input, vc >> 2, mode_.eject_bias_pct);
    senders_[input].queue[vc].push_back(make_packet(input, vc, dest));
  }

  // Expected output index and flit after the router
  void expect_of(int input, const Flit& in, int& out, Flit& exp) {
    uint64_t h = in.hdr();
    exp = in;
    if (input >= kLinks) {
      out = input - kLinks;
    } else if (h_la_port(h) == 3) {
      out = kLinks + input;
      return;
    } else {
      out = h_la_port(h);
    }
    const Table& t = nbr_[out];
    int la_set = h_la_set(h);
    int dest = h_dest(h);
    uint64_t n = put(h, 8, 1, la_set);
    n = put(n, 9, 2, t.port[la_set][dest]);
    n = put(n, 11, 1, t.next_set[la_set][dest]);
    exp.set_hdr(n);
  }

  // Drive one flit on input i this cycle
  void drive(int input, const Flit& f) {
    uint32_t* bus = input < kLinks ? dut_->link_rtr_flit.data() : dut_->msg_rtr_inj_flit.data();
    int lane = input % kLinks;
    for (int word = 0; word < kWords; word++) bus[lane * kWords + word] = f.w[word];
    if (input < kLinks) {
      dut_->link_rtr_valid |= 1u << lane;
    } else {
      dut_->msg_rtr_inj_valid |= 1u << lane;
    }
  }

  void send_flit(int input, int vc, Packet& p) {
    Flit& f = p.flit[p.sent];
    uint64_t id = next_id_++;
    f.w[0] = (uint32_t)id;
    f.w[1] = (uint32_t)(id >> 32);
    Record r;
    r.input = input;
    r.in_vc = vc;
    r.seq = next_seq_[input][vc]++;
    expect_of(input, f, r.out, r.expect);
    r.head = p.sent == 0;
    r.tail = p.sent == p.length - 1;
    r.length = p.length;
    r.t_in = cycle_;
    inflight_[id] = r;
    drive(input, f);
    senders_[input].sent[vc]++;
    in_router_++;
    flits_in_++;
    p.sent++;
  }

  // Sender side of one cycle
  void senders_cycle() {
    for (int i = 0; i < kInputs; i++) {
      Sender& s = senders_[i];
      while (!s.frees.empty() && s.frees.front().due <= cycle_) {
        s.occ[s.frees.front().vc]--;
        s.frees.pop_front();
      }
      if (mode_.traffic && (int)(rng_() % 100) < mode_.load_pct) {
        int vc_total = 0;
        for (int v = 0; v < kVcs; v++) vc_total += (int)s.queue[v].size();
        if (vc_total < 24) queue_random_packet(i);
      }
      if (!directed_ && (int)(rng_() % 100) >= mode_.load_pct + 20) continue;
      std::vector<int> ready;
      for (int v = 0; v < kVcs; v++) {
        if (s.queue[v].empty()) continue;
        Packet& p = s.queue[v].front();
        if (s.active[v] || s.fits(v, p.length)) ready.push_back(v);
      }
      if (ready.empty()) continue;
      int vc = ready[rng_() % ready.size()];
      Packet& p = s.queue[vc].front();
      if (!s.active[vc]) {
        s.occ[vc] += p.length;
        s.active[vc] = true;
      }
      send_flit(i, vc, p);
      if (p.sent == p.length) {
        s.active[vc] = false;
        s.queue[vc].pop_front();
      }
    }
  }

  // Downstream frees and credit returns of one cycle
  void downstream_cycle() {
    for (int o = 0; o < kOutputs; o++) {
      Downstream& d = down_[o];
      if (o < kLinks) {
        int frees = mode_.quick_credit ? kVcs : 1;
        for (int n = 0; n < frees; n++) {
          if (!mode_.quick_credit && (int)(rng_() % 100) >= mode_.drain_pct) break;
          std::vector<int> have;
          for (int v = 0; v < kVcs; v++) {
            if (d.phys[v]) have.push_back(v);
          }
          if (have.empty()) break;
          int v = have[rng_() % have.size()];
          int count = mode_.quick_credit ? d.phys[v] : 1;
          d.phys[v] -= count;
          d.pending[v] += count;
        }
        bool ret = mode_.quick_credit || (int)(rng_() % 100) < mode_.return_pct;
        std::vector<int> owed;
        for (int v = 0; v < kVcs; v++) {
          if (d.pending[v]) owed.push_back(v);
        }
        if (ret && !owed.empty()) {
          int v = owed[rng_() % owed.size()];
          int num = mode_.quick_credit ? d.pending[v] : 1 + (int)(rng_() % d.pending[v]);
          if (num > 255) num = 255;
          d.pending[v] -= num;
          d.returned[v] += num;
          dut_->link_rtr_crd_valid |= 1u << o;
          dut_->link_rtr_crd_vc |= (uint32_t)v << (3 * o);
          dut_->link_rtr_crd_num |= (uint32_t)num << (8 * o);
          credits_returned_ += num;
        }
      } else {
        int lane = o - kLinks;
        bool drain = mode_.quick_credit || (int)(rng_() % 100) < mode_.drain_pct;
        std::vector<int> have;
        for (int v = 0; v < kVcs; v++) {
          if (d.phys[v]) have.push_back(v);
        }
        if (drain && !have.empty()) {
          int v = have[rng_() % have.size()];
          if (mode_.quick_credit) v = ej_order_[lane].front();
          d.phys[v]--;
          d.returned[v]++;
          dut_->msg_rtr_ej_free_valid |= 1u << lane;
          dut_->msg_rtr_ej_free_vc |= (uint32_t)v << (3 * lane);
          credits_returned_++;
          for (auto it = ej_order_[lane].begin(); it != ej_order_[lane].end(); ++it) {
            if (*it == v) {
              ej_order_[lane].erase(it);
              break;
            }
          }
        }
      }
      for (int v = 0; v < kVcs; v++) d.history[cycle_ % kHistory][v] = d.returned[v];
    }
  }

  // Credit rule at the time the router granted the head (two cycles ago)
  bool head_fits(const Downstream& d, int vc, int n) {
    uint64_t back = cycle_ >= 3 ? cycle_ - 3 : 0;
    int view[kVcs];
    for (int v = 0; v < kVcs; v++) {
      uint64_t returned = cycle_ >= 3 ? d.history[back % kHistory][v] : 0;
      view[v] = (int)(d.charged[v] - returned);
    }
    if (!d.link) return view[vc] + n <= ejDepth(vc);
    if (view[vc] + n <= kReserve) return true;
    int shared = 0;
    for (int v = 0; v < kVcs; v++) shared += view[v] > kReserve ? view[v] - kReserve : 0;
    int before = view[vc] > kReserve ? view[vc] - kReserve : 0;
    int after = view[vc] + n > kReserve ? view[vc] + n - kReserve : 0;
    return shared - before + after <= kPool;
  }

  void observe_output(int o, const Flit& f) {
    uint64_t id = f.id();
    auto it = inflight_.find(id);
    char buf[160];
    if (it == inflight_.end()) {
      std::snprintf(buf, sizeof(buf), "output %d id %llu", o, (unsigned long long)id);
      fail("unknown or duplicated flit", buf);
      return;
    }
    Record r = it->second;
    inflight_.erase(it);
    in_router_--;
    flits_out_++;
    std::snprintf(buf, sizeof(buf), "output %d input %d vc %d seq %llu", o, r.input, r.in_vc,
                  (unsigned long long)r.seq);
    if (r.out != o) fail("wrong output port", buf);
    if (failed_port_ >= 0 && o == failed_port_) fail("flit sent toward the failed link", buf);
    if (detour_ && o < kLinks && (r.in_vc >> 2) == 1 && r.input < kLinks && h_set(f.hdr()) == 0) {
      fail("set-1 packet back in set 0", buf);
    }
    if (!(f == r.expect)) fail("flit or lookahead mismatch", buf);
    if (r.seq != expect_seq_[r.input][r.in_vc]) {
      fail("lost or reordered flit", buf);
    }
    expect_seq_[r.input][r.in_vc] = r.seq + 1;

    // Latency and head wait
    uint64_t latency = cycle_ - r.t_in;
    if (latency < min_latency_) min_latency_ = latency;
    if (latency > max_latency_) max_latency_ = latency;
    uint64_t departure = cycle_ - 2;
    uint64_t became_head = r.t_in;
    if (last_departure_[r.input][r.in_vc] + 1 > became_head && r.seq > 0) {
      became_head = last_departure_[r.input][r.in_vc] + 1;
    }
    uint64_t wait = departure - became_head;
    last_departure_[r.input][r.in_vc] = departure;
    if (fairness_phase_) {
      if (wait > max_fair_wait_) max_fair_wait_ = wait;
      if ((int)wait > kFairBound) fail("head wait over the fairness bound", buf);
    }
    if (wait > max_wait_) max_wait_ = wait;
    if (probe_) probe_latency_ = (int)latency;

    // Stall, VC hold and whole-packet space. The router registers the stall,
    // so a grant follows the stall of the cycle before it.
    if (o < kLinks && stall_history_[(departure - 1) % kHistory][o]) fail("grant toward a stalled link", buf);
    Downstream& d = down_[o];
    int vc = h_vc(f.hdr());
    int source = r.input * kVcs + r.in_vc;
    if (r.head) {
      if (d.held[vc] >= 0) fail("head on a held output VC", buf);
      if (!head_fits(d, vc, r.length)) fail("head sent without room for the whole packet", buf);
      d.charged[vc] += r.length;
      if (r.length > 1) d.held[vc] = source;
      packets_out_++;
    } else {
      if (d.held[vc] != source) fail("body on an output VC held by another packet", buf);
      d.held[vc] = -1;
    }
    d.phys[vc]++;
    if (o >= kLinks) ej_order_[o - kLinks].push_back(vc);
    if (d.link && d.total() > kBuf) fail("downstream link buffer overflow", buf);
    if (!d.link && d.phys[vc] > ejDepth(vc)) fail("ejection buffer overflow", buf);
    if (d.total() > d.peak_total) d.peak_total = d.total();
  }

  void observe_free(int input, int vc) {
    Sender& s = senders_[input];
    char buf[80];
    std::snprintf(buf, sizeof(buf), "input %d vc %d", input, vc);
    if (s.freed[vc] >= s.sent[vc]) fail("free without a flit", buf);
    s.freed[vc]++;
    int delay = mode_.quick_credit ? 0 : (int)(rng_() % (mode_.free_delay_max + 1));
    if (input >= kLinks && delay > 2) delay = 2;
    s.frees.push_back(PendingFree{cycle_ + (uint64_t)delay, vc});
  }

  // One clock cycle
  void step() {
    Vglc_rtr& t = *dut_;

    // Outputs of this cycle
    if (!in_reset_ && cycle_ > 0) {
      if (in_router_ > 0 && t.rtr_idle) fail("idle with flits inside", "");
      for (int o = 0; o < kOutputs; o++) {
        bool valid = o < kLinks ? (t.rtr_link_valid >> o) & 1 : (t.rtr_msg_ej_valid >> (o - kLinks)) & 1;
        if (!valid) continue;
        const uint32_t* bus = o < kLinks ? t.rtr_link_flit.data() : t.rtr_msg_ej_flit.data();
        Flit f;
        for (int word = 0; word < kWords; word++) f.w[word] = bus[(o % kLinks) * kWords + word];
        observe_output(o, f);
      }
      for (int k = 0; k < kLinks; k++) {
        if ((t.rtr_link_free_valid >> k) & 1) observe_free(k, (t.rtr_link_free_vc >> (3 * k)) & 7);
        if ((t.rtr_msg_inj_free_valid >> k) & 1) observe_free(kLinks + k, (t.rtr_msg_inj_free_vc >> (3 * k)) & 7);
      }
    } else if (in_reset_ && reset_cycles_seen_ > 0) {
      if (t.rtr_link_valid || t.rtr_msg_ej_valid || t.rtr_link_free_valid || t.rtr_msg_inj_free_valid) {
        fail("output active in reset", "");
      }
    }

    // Inputs of this cycle
    t.rst_n = in_reset_ ? 0 : 1;
    t.test_mode = 0;
    t.link_rtr_valid = 0;
    t.msg_rtr_inj_valid = 0;
    t.link_rtr_crd_valid = 0;
    t.link_rtr_crd_vc = 0;
    t.link_rtr_crd_num = 0;
    t.msg_rtr_ej_free_valid = 0;
    t.msg_rtr_ej_free_vc = 0;
    uint32_t stall = 0;
    if (!in_reset_) {
      for (int k = 0; k < kLinks; k++) {
        if (mode_.stalls) {
          if (stall_left_[k] > 0) {
            stall_left_[k]--;
            stall |= 1u << k;
          } else if (rng_() % 100 < 4) {
            stall_left_[k] = 1 + (int)(rng_() % 24);
          }
        }
        if (forced_stall_[k]) stall |= 1u << k;
      }
      senders_cycle();
      downstream_cycle();
    }
    // The top registers the links' stalls on the free-running clock before
    // the router sees them, and so does the bench
    t.link_rtr_stall = stall_copy_;
    for (int k = 0; k < kLinks; k++) stall_history_[cycle_ % kHistory][k] = (stall >> k) & 1;

    t.clk = 0;
    t.eval();
    t.clk = 1;
    t.eval();
    stall_copy_ = in_reset_ ? (1u << kLinks) - 1 : stall;
    if (in_reset_) reset_cycles_seen_++;
    else reset_cycles_seen_ = 0;
    cycle_++;
  }

  bool all_idle() const {
    if (in_router_ || !inflight_.empty()) return false;
    for (int i = 0; i < kInputs; i++) {
      if (!senders_[i].idle()) return false;
    }
    for (int o = 0; o < kOutputs; o++) {
      if (!down_[o].idle()) return false;
    }
    return true;
  }

  // Stop new traffic and wait until every flit and credit is back
  bool drain(const char* phase, int limit) {
    mode_.traffic = false;
    mode_.stalls = false;
    for (int k = 0; k < kLinks; k++) {
      stall_left_[k] = 0;
      forced_stall_[k] = false;
    }
    mode_.drain_pct = 90;
    mode_.return_pct = 90;
    int c = 0;
    while (!all_idle()) {
      step();
      if (++c > limit) {
        char buf[120];
        std::snprintf(buf, sizeof(buf), "%s: %d flits still inside after %d cycles", phase, in_router_, limit);
        fail("watchdog", buf);
        return false;
      }
    }
    for (int n = 0; n < 4; n++) step();
    if (!dut_->rtr_idle) fail("not idle after drain", phase);
    std::printf("  %s: drained in %d cycles, idle %d, credits all back\n", phase, c, dut_->rtr_idle);
    return true;
  }

  void run_random(const char* phase, int cycles, bool stalls) {
    mode_ = Mode();
    mode_.traffic = true;
    mode_.stalls = stalls;
    mode_.load_pct = 35 + (int)(rng_() % 50);
    uint64_t in0 = flits_in_;
    for (int c = 0; c < cycles; c++) step();
    std::printf("  %s: load %d%%, %llu flits sent\n", phase, mode_.load_pct,
                (unsigned long long)(flits_in_ - in0));
    drain(phase, 20000);
  }

  // Uncontended hop: one flit through an empty router, every input and output kind
  void run_latency() {
    mode_ = Mode();
    directed_ = true;
    int worst = 0;
    for (int i = 0; i < kInputs; i++) {
      for (int trial = 0; trial < 4; trial++) {
        int vc = i < kLinks ? (int)(rng_() % kVcs) : (int)(rng_() % 4);
        int dest = pick_dest(i, vc >> 2, trial == 0 ? 100 : 0);
        Packet p = make_packet(i, vc, dest);
        senders_[i].queue[vc].push_back(p);
        probe_ = true;
        probe_latency_ = -1;
        int c = 0;
        while (probe_latency_ < 0 && c < 20) {
          step();
          c++;
        }
        probe_ = false;
        if (probe_latency_ < 0) {
          fail("watchdog", "uncontended flit never left");
          return;
        }
        if (probe_latency_ > worst) worst = probe_latency_;
        if (probe_latency_ > 2) fail("uncontended router latency over 2 cycles", std::to_string(probe_latency_));
        drain("latency probe", 200);
      }
    }
    directed_ = false;
    std::printf("  uncontended: router part %d cycles (t to t+%d), hop with link registers %d cycles\n", worst,
                worst, worst + 2);
  }

  // Fill the shared pool of one input with a VC held at a stalled link, then
  // show that every other VC still moves through its reserved slots
  void run_reserve() {
    mode_ = Mode();
    mode_.drain_pct = 90;
    mode_.return_pct = 90;
    int input = (int)(rng_() % kLinks);
    int blocked_out = (input + 1) % kLinks;
    int free_out = (input + 2) % kLinks;
    int first_fill = -1;
    for (int round = 0; round < 2; round++) {
      int fill_vc;
      do {
        fill_vc = (int)(rng_() % kVcs);
      } while (fill_vc == first_fill || (fill_vc & 3) == kClassDat);
      if (first_fill < 0) first_fill = fill_vc;
      forced_stall_[blocked_out] = true;
      directed_ = true;
      // The router sees the stall a cycle later
      step();

      // Find destinations that leave on the blocked and on a free link
      int set = fill_vc >> 2;
      int to_blocked = -1;
      for (int d = 0; d < 8; d++) {
        if (d != socket_ && own_.port[set][d] == blocked_out) to_blocked = d;
      }
      if (to_blocked < 0) {
        std::printf("  reserve: no destination on link %d in set %d, skipped round\n", blocked_out, set);
        continue;
      }
      Sender& s = senders_[input];
      int fill = kReserve + kPool;
      for (int n = 0; n < fill; n++) s.queue[fill_vc].push_back(make_packet(input, fill_vc, to_blocked));
      int c = 0;
      while (!s.queue[fill_vc].empty() && c < 4 * fill) {
        step();
        c++;
      }
      for (int n = 0; n < 4; n++) step();
      if (s.shared() != kPool) fail("shared pool not full", std::to_string(s.shared()));

      // One packet on every other VC, toward a free link or the ejection lane
      uint64_t out_before = flits_out_;
      int expected = 0;
      for (int v = 0; v < kVcs; v++) {
        if (v == fill_vc) continue;
        int dest = socket_;
        if (v & 1) {
          for (int d = 0; d < 8; d++) {
            if (d != socket_ && own_.port[v >> 2][d] == free_out) dest = d;
          }
        }
        Packet p = make_packet(input, v, dest);
        expected += p.length;
        if (!s.fits(v, p.length)) fail("sender model refuses a reserved slot", std::to_string(v));
        s.queue[v].push_back(p);
      }
      c = 0;
      while (flits_out_ - out_before < (uint64_t)expected && c < 200) {
        step();
        c++;
      }
      if (flits_out_ - out_before < (uint64_t)expected) {
        fail("reserved slots blocked behind a full shared pool", std::to_string(expected));
      }
      std::printf("  reserve: input %d VC %d filled %d flits at stalled link %d, %d reserved flits out in %d cycles\n",
                  input, fill_vc, fill, blocked_out, expected, c);
      forced_stall_[blocked_out] = false;
      directed_ = false;
      drain("reserve", 5000);
    }
  }

  void run_fairness(int cycles) {
    mode_ = Mode();
    mode_.traffic = true;
    mode_.single_flit = true;
    mode_.quick_credit = true;
    mode_.load_pct = 100;
    mode_.eject_bias_pct = 10;
    fairness_phase_ = true;
    uint64_t in0 = flits_in_;
    for (int c = 0; c < cycles; c++) step();
    fairness_phase_ = false;
    std::printf("  fairness: %llu single-flit packets at full load, longest head wait %llu cycles (bound %d)\n",
                (unsigned long long)(flits_in_ - in0), (unsigned long long)max_fair_wait_, kFairBound);
    drain("fairness", 20000);
  }

  // Reset in mid-traffic, then a transfer in the first cycle after reset
  void run_reset_under_traffic() {
    mode_ = Mode();
    mode_.traffic = true;
    mode_.stalls = true;
    mode_.load_pct = 70;
    int cycles = 200 + (int)(rng_() % 300);
    for (int c = 0; c < cycles; c++) step();
    int lost = in_router_;
    reset(1 + (int)(rng_() % 4));
    mode_ = Mode();
    directed_ = true;
    int link = (int)(rng_() % kLinks);
    int lane = (int)(rng_() % kLinks);
    int vc = (int)(rng_() % kVcs);
    std::vector<int> apart;
    for (int d = 0; d < 8; d++) {
      if (own_.port[vc >> 2][d] != lane) apart.push_back(d);
    }
    Packet a = make_packet(link, vc, apart[rng_() % apart.size()]);
    Packet b = make_packet(kLinks + lane, (int)(rng_() % 4), pick_dest(kLinks + lane, 0, 0));
    senders_[link].queue[h_vc(a.flit[0].hdr())].push_back(a);
    senders_[kLinks + lane].queue[h_vc(b.flit[0].hdr())].push_back(b);
    uint64_t first = cycle_;
    uint64_t out_before = flits_out_;
    probe_ = true;
    probe_latency_ = -1;
    for (int n = 0; n < 5; n++) step();
    probe_ = false;
    uint64_t got = flits_out_ - out_before;
    // The two flits take different outputs, so both leave two cycles later,
    // or three toward a link, whose registered stall comes out of reset high
    if (got < 2 || probe_latency_ > 3)
      fail("transfer after reset did not leave in three cycles", std::to_string(probe_latency_));
    directed_ = false;
    drain("reset", 2000);
    std::printf("  reset: %d flits discarded by reset, first-cycle transfers at cycle %llu out after %d cycles\n",
                lost, (unsigned long long)first, probe_latency_);
  }

  // First free slot after reset handed back out of order: the first flit
  // waits at a stalled link while a stream on another VC passes it, so the
  // free list wraps around the buffer with that flit still inside
  void run_first_after_reset() {
    reset(2);
    mode_ = Mode();
    mode_.quick_credit = true;
    directed_ = true;
    int input = (int)(rng_() % kLinks);
    int blocked_out = (input + 1) % kLinks;
    int held_vc;
    int pass_vc;
    do {
      held_vc = (int)(rng_() % 4);
    } while (held_vc == kClassDat);
    do {
      pass_vc = (int)(rng_() % 4);
    } while (pass_vc == kClassDat || pass_vc == held_vc);
    int to_blocked = socket_ ^ (1 << blocked_out);
    forced_stall_[blocked_out] = true;
    senders_[input].queue[held_vc].push_back(make_packet(input, held_vc, to_blocked));
    for (int n = 0; n < 4; n++) step();

    int stream = 2 * kBuf + 4;
    for (int n = 0; n < stream; n++) senders_[input].queue[pass_vc].push_back(make_packet(input, pass_vc, socket_));
    uint64_t out_before = flits_out_;
    int c = 0;
    while (flits_out_ - out_before < (uint64_t)stream && c < 8 * stream) {
      step();
      c++;
    }
    if (flits_out_ - out_before < (uint64_t)stream) fail("watchdog", "stream past a held flit stopped");
    if (in_router_ != 1) fail("held flit not the only one inside", std::to_string(in_router_));

    forced_stall_[blocked_out] = false;
    directed_ = false;
    drain("first after reset", 2000);
    std::printf("  first after reset: input %d VC %d held at link %d while %d flits passed on VC %d\n", input,
                held_vc, blocked_out, stream, pass_vc);
  }

  // Detour tables at full load with the downstream buffers slow to drain:
  // this router as an end of the failed link, then as the router that the
  // detour hop reaches. Every flit must leave and every credit come back.
  void run_detour(int cycles) {
    detour_ = true;
    for (int d = 0; d < kLinks; d++) {
      for (int role = 0; role < 2; role++) {
        int fail_socket = role == 0 ? socket_ : socket_ ^ (1 << ((d + 1) % kLinks));
        use_detour(fail_socket, d);
        failed_port_ = role == 0 ? d : -1;
        mode_ = Mode();
        mode_.traffic = true;
        mode_.stalls = true;
        mode_.load_pct = 100;
        mode_.drain_pct = 35;
        mode_.return_pct = 35;
        mode_.eject_bias_pct = 15;
        uint64_t in0 = flits_in_;
        int peak0 = 0, saved[kLinks];
        for (int o = 0; o < kLinks; o++) {
          saved[o] = down_[o].peak_total;
          down_[o].peak_total = 0;
        }
        for (int c = 0; c < cycles; c++) step();
        for (int o = 0; o < kLinks; o++) {
          peak0 = std::max(peak0, down_[o].peak_total);
          down_[o].peak_total = std::max(saved[o], down_[o].peak_total);
        }
        char phase[80];
        std::snprintf(phase, sizeof(phase), "detour, link %d:%d failed, %s", fail_socket, d,
                      role == 0 ? "this router at its end" : "this router after the detour hop");
        std::printf("  %s: %llu flits sent, peak downstream use %d flits\n", phase,
                    (unsigned long long)(flits_in_ - in0), peak0);
        if (peak0 < kBuf - kVcs) fail("detour load never filled a downstream buffer", phase);
        drain(phase, 20000);
      }
    }
    failed_port_ = -1;
    detour_ = false;
    use_tables(false);
  }

  void summary() {
    std::printf("flits in %llu, flits out %llu, packets out %llu, credits returned %llu\n",
                (unsigned long long)flits_in_, (unsigned long long)flits_out_, (unsigned long long)packets_out_,
                (unsigned long long)credits_returned_);
    std::printf("latency in to out: min %llu, max %llu cycles; longest head wait %llu cycles\n",
                (unsigned long long)min_latency_, (unsigned long long)max_latency_, (unsigned long long)max_wait_);
    std::printf("peak downstream use: link %d %d %d, ejection %d %d %d flits\n", down_[0].peak_total,
                down_[1].peak_total, down_[2].peak_total, down_[3].peak_total, down_[4].peak_total,
                down_[5].peak_total);
  }

  Vglc_rtr& dut() { return *dut_; }
  int socket() const { return socket_; }

 private:
  std::unique_ptr<Vglc_rtr> dut_;
  std::mt19937_64 rng_;
  int socket_;
  Table own_;
  Table nbr_[kLinks];
  Sender senders_[kInputs];
  Downstream down_[kOutputs];
  std::deque<int> ej_order_[kLinks];
  std::unordered_map<uint64_t, Record> inflight_;
  uint64_t next_seq_[kInputs][kVcs] = {};
  uint64_t expect_seq_[kInputs][kVcs] = {};
  uint64_t last_departure_[kInputs][kVcs] = {};
  uint8_t stall_history_[kHistory][kLinks] = {};
  uint32_t stall_copy_ = (1u << kLinks) - 1;
  int stall_left_[kLinks] = {};
  bool forced_stall_[kLinks] = {};
  Mode mode_;
  bool directed_ = false;
  int failed_port_ = -1;
  bool detour_ = false;
  bool in_reset_ = false;
  int reset_cycles_seen_ = 0;
  bool fairness_phase_ = false;
  bool probe_ = false;
  int probe_latency_ = -1;
  int in_router_ = 0;
  int errors_ = 0;
  int max_errors_ = 0;
  uint64_t cycle_ = 0;
  uint64_t next_id_ = 1;
  uint64_t flits_in_ = 0;
  uint64_t flits_out_ = 0;
  uint64_t packets_out_ = 0;
  uint64_t credits_returned_ = 0;
  uint64_t min_latency_ = ~0ull;
  uint64_t max_latency_ = 0;
  uint64_t max_wait_ = 0;
  uint64_t max_fair_wait_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int cycles = 60000;
  int max_errors = 0;
  for (int a = 1; a < argc; a++) {
    if (!std::strcmp(argv[a], "--seed") && a + 1 < argc) seed = std::strtoull(argv[++a], nullptr, 0);
    if (!std::strcmp(argv[a], "--cycles") && a + 1 < argc) cycles = std::atoi(argv[++a]);
    if (!std::strcmp(argv[a], "--maxerr") && a + 1 < argc) max_errors = std::atoi(argv[++a]);
  }
  int socket = (int)(seed % 8);
  std::printf("router test: seed %llu, socket %d, input buffer %d flits, %d random cycles a phase\n",
              (unsigned long long)seed, socket, kBuf, cycles);

  Bench bench(seed, socket);
  bench.stop_after(max_errors);
  bench.use_tables(false);
  bench.reset(4);

  std::printf("e-cube tables of socket %d and its neighbors\n", socket);
  bench.run_latency();
  bench.run_random("random e-cube", cycles, true);
  bench.run_reserve();
  bench.run_fairness(cycles / 2);
  bench.run_reset_under_traffic();
  bench.run_first_after_reset();

  std::printf("detour tables of a failed link, full load\n");
  bench.run_detour(cycles / 6);

  std::printf("random legal tables\n");
  bench.use_tables(true);
  bench.run_random("random tables", cycles, true);
  bench.run_random("random tables, no stall", cycles / 2, false);
  bench.run_reserve();
  bench.run_reset_under_traffic();

  glc::writeCoverage(Verilated::threadContextp());
  bench.summary();
  if (bench.errors()) {
    std::printf("FAIL: %d errors\n", bench.errors());
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
