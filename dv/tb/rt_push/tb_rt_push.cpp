// Requester tracker push bench: directed push cases, then random push traffic
// against a home model and a caching socket model
#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vglc_rt.h"
#include "../../coverage/write_coverage.h"
#include "../first_error.h"

#ifdef GLC_PNR_SIZE
const int kEntries = 64;
#else
const int kEntries = 256;
#endif
const int kBeatWords = 8;
const int kLineWords = 16;
const int kSocket = 1;
const int kPushLines = 64;

enum { SREQ_RD_SHARED = 0, SREQ_RD_OWN = 1, SREQ_UPGRADE = 2, SREQ_WRITE_BACK = 3 };
enum { SRSP_SNP_I = 0, SRSP_SNP_S = 1, SRSP_SNP_I_DATA = 2, SRSP_SNP_S_DATA = 3 };
enum { SDAT_WB = 0, SDAT_SNP = 1 };
enum { MRSP_GRANT_S = 0, MRSP_GRANT_M = 1, MRSP_UPGRADE_DONE = 2, MRSP_WB_DONE = 3, MRSP_REQ_ERROR = 4 };
enum { MSNP_SHARED = 0, MSNP_INV = 1 };
enum { OP_RD_SHARED = 0, OP_RD_OWN = 1, OP_UPGRADE = 2 };
enum { OP_SNP_SHARED = 0, OP_SNP_INV = 1 };
enum { OP_SNP_RSP = 0, OP_COMP_ACK = 1, OP_PUSH_ACK = 2, OP_COMP_UPGRADE = 3, OP_WB_ACK = 4, OP_RETRY = 5,
       OP_CREDIT_GRANT = 6, OP_ERR_RSP = 7 };
enum { OP_DATA_S = 0, OP_DATA_M = 1, OP_SNP_RSP_DATA = 2, OP_WRITE_BACK = 3, OP_PUSH_DATA = 4 };
enum { FLAG_SHARED = 1, FLAG_PUSH_USED = 2, FLAG_PUSHED = 4, FLAG_KEPT = 1, FLAG_LATE = 2 };

static std::mt19937_64 rng;
static int errors = 0;

static const char *test_name = "";
static int case_first_error = 0;  // errors before the running case, for the random run's stop

#define CHECK(cond, ...)                                          \
  do {                                                            \
    if (!(cond)) {                                                \
      std::printf("%s, cycle %llu: ", test_name, (unsigned long long)b.cyc); \
      std::printf(__VA_ARGS__);                                   \
      std::printf("\n");                                          \
      errors++;                                                   \
      stop_at_max_errors(errors);                                 \
    }                                                             \
  } while (0)

static bool chance(int percent) { return int(rng() % 100) < percent; }

struct Line {
  uint32_t w[kLineWords];
  bool operator==(const Line &o) const {
    for (int i = 0; i < kLineWords; i++)
      if (w[i] != o.w[i]) return false;
    return true;
  }
  bool operator!=(const Line &o) const { return !(*this == o); }
};

static Line random_line() {
  Line l;
  for (int i = 0; i < kLineWords; i++) l.w[i] = uint32_t(rng());
  return l;
}

static int parity(uint64_t a) { return __builtin_popcountll(a) & 1; }
static int home_of(uint64_t addr) { return int(addr >> 31) & 7; }

static uint64_t make_line(int home) {
  uint64_t a = (rng() & ((1ull << 31) - 1)) & ~0x3full;
  a |= uint64_t(home) << 31;
  if (parity(a)) a ^= 1;
  return a;
}

struct Msg {
  int src, op, tag;
  uint64_t addr;
  Line data;
  uint64_t due;
};

struct Out {
  int op, tag, dest, flags;
  uint64_t addr;
  Line data;
  uint64_t cyc;
};

struct SockGrant {
  int op = -1;
  uint64_t addr = 0;
  int beats = 0;
  Line data;
  uint64_t rsp_cyc = 0, last_cyc = 0;
};

// The tracker with a socket port and a message port driven from queues
struct Bench {
  Vglc_rt *top;
  uint64_t cyc = 0;

  struct Req {
    int op, tag;
    uint64_t addr;
  };
  std::deque<Req> sreq;
  std::deque<std::pair<int, int>> srsp;  // op, slot
  struct Beat {
    int kind, tag, beat;
    uint32_t w[kBeatWords];
  };
  std::deque<Beat> sdat[2];
  std::deque<Msg> hrsp, hdat, hsnp;

  int stall = 0;          // percent of cycles with ready low on bridge outputs
  // Data messages offered by the homes, by cycle: the opcode offered, or -1,
  // and whether the tracker took it
  bool log_dat = false;
  std::vector<std::pair<int, bool>> dat_log;
  bool mdat_hold = false;  // m_dat ready low
  bool mreq_hold = false;  // ready low on requests toward the homes
  bool auto_snoop = true;  // the socket answers m_snp by itself
  bool snp_hold = false;   // ready low on snoops toward the socket
  int snp_take_delay = 0;  // cycles from the snoop's transfer to the socket's take
  std::deque<std::pair<uint64_t, int>> snp_done_due;  // cycle of the take strobe, slot
  std::function<int(int op, uint64_t addr)> snoop_answer;

  std::map<int, SockGrant> grants;  // by s_req tag, cleared when the socket lets the tag go
  std::vector<Out> msnp, mreq, mrsp_home, mdat_home;
  std::vector<std::pair<int, int>> done_tags;  // tags whose grant the socket took in full
  std::deque<std::pair<uint64_t, std::pair<int, int>>> snoop_due;
  int lane_beat[2] = {0, 0};
  int rsp_done_tag = -1, dat_done_tag[2] = {-1, -1};
  long ev_used = 0, ev_unread = 0;
  std::vector<std::pair<int, uint64_t>> err_seen;  // error reports a case expects
  bool err_expected = false;
  std::function<void(const Out &)> on_home_rsp, on_home_dat, on_home_req, on_snoop;
  std::function<void(int tag)> on_grant_done;
  // Transfers into the tracker, seen in the cycle in which they happen
  std::function<void(const Req &)> on_req_taken;
  std::function<void(int op, int slot)> on_answer_taken;
  std::function<void(const Msg &)> on_home_snoop_taken;
  bool check_conversion = false;

  // The conversion rule at the ports: an Upgrade taken while a SnpInv of
  // its line is open must leave as RdOwn. A SnpInv that goes to the socket
  // is open from the cycle after its transfer until the socket's answer is
  // taken. One that the tracker answers alone closes at its check, which
  // the ports do not show, so no later Upgrade is held to it.
  //
  // An Upgrade taken in the SnpInv's own cycle counts as taken before it
  // and needs RdOwn only if it is still unsent at the check. The ports show
  // that only while an earlier own request of the line still waits for its
  // home's answer when the SnpInv closes, because the Upgrade is parked
  // behind that request until then.
  struct InvWindow {
    uint64_t arrived = 0;
    int home_tag = 0;
    bool to_socket = false;
    std::vector<std::pair<int, uint64_t>> upgrades;  // tag, cycle taken
  };
  std::map<uint64_t, InvWindow> inv_open;           // by line
  std::map<int, uint64_t> slot_line;                // snoop slot to line
  std::map<int, int> tag_origin;                    // socket op of each tag taken
  std::map<int, int> tag_sent_op;                   // opcode that left for each tag
  // An own request holds its line at least until the socket has taken its
  // completion and, once sent, until the home's last answer
  struct OpenReq {
    uint64_t line, taken;
    bool sent, answered, accepted;
  };
  std::map<int, OpenReq> tag_open;
  struct MustConvert {
    uint64_t line, arrived, taken;
    int behind;  // own request that the Upgrade was parked behind, or -1
  };
  std::map<int, MustConvert> tag_must_convert;

  Bench() { top = new Vglc_rt; }
  ~Bench() {
    glc::writeCoverage(Verilated::threadContextp());
    top->final();
    delete top;
  }

  void reset() {
    sreq.clear();
    srsp.clear();
    sdat[0].clear();
    sdat[1].clear();
    hrsp.clear();
    hdat.clear();
    hsnp.clear();
    grants.clear();
    msnp.clear();
    mreq.clear();
    mrsp_home.clear();
    mdat_home.clear();
    done_tags.clear();
    snoop_due.clear();
    lane_beat[0] = lane_beat[1] = 0;
    rsp_done_tag = dat_done_tag[0] = dat_done_tag[1] = -1;
    ev_used = ev_unread = 0;
    stall = 0;
    mdat_hold = false;
    mreq_hold = false;
    auto_snoop = true;
    snp_hold = false;
    snp_take_delay = 0;
    snp_done_due.clear();
    inv_open.clear();
    slot_line.clear();
    tag_origin.clear();
    tag_sent_op.clear();
    tag_open.clear();
    tag_must_convert.clear();
    err_seen.clear();
    err_expected = false;
    top->strap_socket_id = kSocket;
    top->cfg_trk_timeout = 0;
    top->cfg_pm_gate_en = 1;
    top->test_mode = 0;
    top->rst_n = 0;
    for (int i = 0; i < 8; i++) {
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
    }
    top->rst_n = 1;
  }

  void request(int op, int tag, uint64_t addr) { sreq.push_back({op, tag, addr}); }
  void write_back(int tag, uint64_t addr, const Line &d) {
    sreq.push_back({SREQ_WRITE_BACK, tag, addr});
    int lane = int(rng() % 2);
    for (int k = 0; k < 2; k++) {
      Beat bt = {SDAT_WB, tag, k, {}};
      for (int i = 0; i < kBeatWords; i++) bt.w[i] = d.w[k * kBeatWords + i];
      sdat[lane].push_back(bt);
    }
  }
  void snoop_data(int slot, int op, const Line &d) {
    srsp.push_back({op, slot});
    int lane = int(rng() % 2);
    for (int k = 0; k < 2; k++) {
      Beat bt = {SDAT_SNP, slot, k, {}};
      for (int i = 0; i < kBeatWords; i++) bt.w[i] = d.w[k * kBeatWords + i];
      sdat[lane].push_back(bt);
    }
  }
  void home_snoop(int op, int tag, uint64_t addr) { hsnp.push_back({home_of(addr), op, tag, addr, Line(), cyc}); }
  void home_rsp(int op, int tag, uint64_t addr, uint64_t delay = 0) {
    hrsp.push_back({home_of(addr), op, tag, addr, Line(), cyc + delay});
  }
  // CompUpgrade carries the home's entry where the address would be
  void comp_upgrade(int tag, int aux, int home, uint64_t delay = 0) {
    hrsp.push_back({home, OP_COMP_UPGRADE, tag, uint64_t(aux), Line(), cyc + delay});
  }
  void home_dat(int op, int tag, uint64_t addr_or_aux, int home, const Line &d, uint64_t delay = 0) {
    hdat.push_back({home, op, tag, addr_or_aux, d, cyc + delay});
  }
  void push(int home_tag, uint64_t addr, const Line &d, uint64_t delay = 0) {
    hdat.push_back({home_of(addr), OP_PUSH_DATA, home_tag, addr, d, cyc + delay});
  }

  void tick() {
    // Socket answers that are due
    while (!snoop_due.empty() && snoop_due.front().first <= cyc) {
      srsp.push_back({snoop_due.front().second.second, snoop_due.front().second.first});
      snoop_due.pop_front();
    }

    top->sp_rt_req_valid = !sreq.empty();
    if (!sreq.empty()) {
      top->sp_rt_req_op = sreq.front().op;
      top->sp_rt_req_tag = sreq.front().tag;
      top->sp_rt_req_addr = sreq.front().addr;
    }
    top->sp_rt_rsp_valid = !srsp.empty();
    if (!srsp.empty()) {
      top->sp_rt_rsp_op = srsp.front().first;
      top->sp_rt_rsp_tag = srsp.front().second;
    }
    // The lane readies must not move with the beats offered in this cycle
    const uint32_t dat_ready_before = top->sp_rt_dat_ready;
    uint32_t valid = 0, kind = 0, tag = 0, beat = 0;
    for (int k = 0; k < 2; k++) {
      if (sdat[k].empty()) continue;
      const Beat &bt = sdat[k].front();
      valid |= 1u << k;
      kind |= uint32_t(bt.kind) << (2 * k);
      tag |= uint32_t(bt.tag) << (8 * k);
      beat |= uint32_t(bt.beat) << k;
      for (int i = 0; i < kBeatWords; i++) top->sp_rt_dat_data[k * kBeatWords + i] = bt.w[i];
    }
    top->sp_rt_dat_valid = valid;
    top->sp_rt_dat_kind = kind;
    top->sp_rt_dat_tag = tag;
    top->sp_rt_dat_beat = beat;

    top->rt_sp_rsp_ready = !chance(stall);
    top->rt_sp_dat_ready = mdat_hold ? 0 : ((chance(stall) ? 0 : 1) | (chance(stall) ? 0 : 2));
    const bool snp_ready = !chance(stall);
    top->rt_sp_snp_ready = snp_hold ? 0 : snp_ready;
    top->sp_rt_rsp_done = rsp_done_tag >= 0;
    top->sp_rt_rsp_done_tag = rsp_done_tag < 0 ? 0 : rsp_done_tag;
    top->sp_rt_dat_done = (dat_done_tag[0] >= 0) | ((dat_done_tag[1] >= 0) << 1);
    top->sp_rt_dat_done_tag =
        (dat_done_tag[0] < 0 ? 0 : dat_done_tag[0]) | ((dat_done_tag[1] < 0 ? 0 : dat_done_tag[1]) << 8);
    const bool snp_done = !snp_done_due.empty() && snp_done_due.front().first <= cyc;
    top->sp_rt_snp_done = snp_done;
    top->sp_rt_snp_done_tag = snp_done ? snp_done_due.front().second : 0;
    if (snp_done) snp_done_due.pop_front();

    top->rt_msg_req_ready = mreq_hold ? 0 : !chance(stall);
    top->rt_msg_rsp_ready = !chance(stall);
    top->rt_msg_dat_ready = !chance(stall);

    Msg *sn = !hsnp.empty() && hsnp.front().due <= cyc ? &hsnp.front() : nullptr;
    top->msg_rt_snp_valid = sn != nullptr;
    if (sn) {
      top->msg_rt_snp_src = sn->src;
      top->msg_rt_snp_op = sn->op;
      top->msg_rt_snp_tag = sn->tag;
      top->msg_rt_snp_addr = sn->addr;
      top->msg_rt_snp_flags = 0;
    }
    Msg *hr = !hrsp.empty() && hrsp.front().due <= cyc ? &hrsp.front() : nullptr;
    top->msg_rt_rsp_valid = hr != nullptr;
    if (hr) {
      top->msg_rt_rsp_src = hr->src;
      top->msg_rt_rsp_op = hr->op;
      top->msg_rt_rsp_tag = hr->tag;
      top->msg_rt_rsp_addr = hr->addr;
      top->msg_rt_rsp_flags = 0;
    }
    Msg *hd = !hdat.empty() && hdat.front().due <= cyc ? &hdat.front() : nullptr;
    top->msg_rt_dat_valid = hd != nullptr;
    if (hd) {
      top->msg_rt_dat_src = hd->src;
      top->msg_rt_dat_op = hd->op;
      top->msg_rt_dat_tag = hd->tag;
      top->msg_rt_dat_addr = hd->addr;
      top->msg_rt_dat_flags = 0;
      for (int i = 0; i < kLineWords; i++) top->msg_rt_dat_data[i] = hd->data.w[i];
    }

    top->clk = 0;
    top->eval();
    if (top->sp_rt_dat_ready != dat_ready_before) {
      std::printf("%s, cycle %llu: s_dat lane readies %x moved to %x with the offered beats\n", test_name,
                  (unsigned long long)cyc, dat_ready_before, unsigned(top->sp_rt_dat_ready));
      errors++;
      stop_at_max_errors(errors);
    }

    rsp_done_tag = -1;
    dat_done_tag[0] = dat_done_tag[1] = -1;
    bool req_fire = top->sp_rt_req_valid && top->sp_rt_req_ready;
    bool srsp_fire = top->sp_rt_rsp_valid && top->sp_rt_rsp_ready;
    bool sdat_fire[2];
    for (int k = 0; k < 2; k++) sdat_fire[k] = (top->sp_rt_dat_valid & top->sp_rt_dat_ready) >> k & 1;
    bool snp_fire = sn && top->msg_rt_snp_ready;
    bool hr_fire = hr && top->msg_rt_rsp_ready;
    bool hd_fire = hd && top->msg_rt_dat_ready;
    if (log_dat) dat_log.push_back({hd ? hd->op : -1, hd_fire});
    if (snp_fire) {
      if (sn->op == OP_SNP_INV) {
        InvWindow w;
        w.arrived = cyc;
        w.home_tag = sn->tag;
        inv_open[sn->addr] = w;
      }
      if (on_home_snoop_taken) on_home_snoop_taken(*sn);
    }
    if (req_fire) {
      const Req &r = sreq.front();
      tag_origin[r.tag] = r.op;
      tag_sent_op.erase(r.tag);
      tag_must_convert.erase(r.tag);
      tag_open[r.tag] = {r.addr, cyc, false, false, false};
      if (r.op == SREQ_UPGRADE && inv_open.count(r.addr)) inv_open[r.addr].upgrades.push_back({r.tag, cyc});
      if (on_req_taken) on_req_taken(r);
    }
    if (srsp_fire) {
      int slot = srsp.front().second;
      if (slot_line.count(slot)) {
        uint64_t l = slot_line[slot];
        slot_line.erase(slot);
        if (inv_open.count(l) && inv_open[l].to_socket) {
          for (auto &u : inv_open[l].upgrades) close_upgrade(l, inv_open[l], u);
          inv_open.erase(l);
        }
      }
      if (on_answer_taken) on_answer_taken(srsp.front().first, slot);
    }

    std::vector<int> finished;
    if (top->rt_sp_rsp_valid && top->rt_sp_rsp_ready) {
      int t = top->rt_sp_rsp_tag;
      SockGrant &g = grants[t];
      g.op = top->rt_sp_rsp_op;
      g.addr = top->rt_sp_rsp_addr;
      g.rsp_cyc = cyc;
      rsp_done_tag = t;
      bool data = g.op == MRSP_GRANT_S || g.op == MRSP_GRANT_M;
      if (!data || g.beats == 2) finished.push_back(t);
    }
    for (int k = 0; k < 2; k++) {
      if (!((top->rt_sp_dat_valid & top->rt_sp_dat_ready) >> k & 1)) continue;
      int t = (top->rt_sp_dat_tag >> (8 * k)) & 0xff;
      int bt = (top->rt_sp_dat_beat >> k) & 1;
      SockGrant &g = grants[t];
      if (bt != lane_beat[k]) {
        std::printf("%s, cycle %llu: lane %d beat order\n", test_name, (unsigned long long)cyc, k);
        errors++;
        stop_at_max_errors(errors);
      }
      lane_beat[k] = !bt;
      for (int i = 0; i < kBeatWords; i++) g.data.w[bt * kBeatWords + i] = top->rt_sp_dat_data[k * kBeatWords + i];
      g.beats++;
      g.last_cyc = cyc;
      if (bt) dat_done_tag[k] = t;
      if (g.beats == 2 && g.op >= 0) finished.push_back(t);
    }
    if (top->rt_sp_snp_valid && top->rt_sp_snp_ready) {
      Out o = {int(top->rt_sp_snp_op), int(top->rt_sp_snp_tag), 0, 0, top->rt_sp_snp_addr, Line(), cyc};
      msnp.push_back(o);
      snp_done_due.push_back({cyc + 1 + snp_take_delay, o.tag});
      slot_line[o.tag] = o.addr;
      if (o.op == MSNP_INV && inv_open.count(o.addr)) inv_open[o.addr].to_socket = true;
      if (on_snoop) on_snoop(o);
      if (auto_snoop) {
        int ans = snoop_answer ? snoop_answer(o.op, o.addr) : (o.op == MSNP_INV ? SRSP_SNP_I : SRSP_SNP_S);
        snoop_due.push_back({cyc + 2 + rng() % 6, {o.tag, ans}});
      }
    }
    if (top->rt_msg_req_valid && top->rt_msg_req_ready) {
      Out o = {int(top->rt_msg_req_op), int(top->rt_msg_req_tag), int(top->rt_msg_req_dest), 0,
               top->rt_msg_req_addr, Line(), cyc};
      mreq.push_back(o);
      if (tag_open.count(o.tag)) tag_open[o.tag].sent = true;
      if (tag_origin.count(o.tag) && tag_origin[o.tag] == SREQ_UPGRADE && !tag_sent_op.count(o.tag)) {
        tag_sent_op[o.tag] = o.op;
        if (tag_must_convert.count(o.tag)) check_converted(o.tag);
      }
      if (on_home_req) on_home_req(o);
    }
    if (top->rt_msg_rsp_valid && top->rt_msg_rsp_ready) {
      Out o = {int(top->rt_msg_rsp_op), int(top->rt_msg_rsp_tag), int(top->rt_msg_rsp_dest),
               int(top->rt_msg_rsp_flags), top->rt_msg_rsp_addr, Line(), cyc};
      mrsp_home.push_back(o);
      if (o.op == OP_SNP_RSP) answered_alone(o);
      if (on_home_rsp) on_home_rsp(o);
    }
    if (top->rt_msg_dat_valid && top->rt_msg_dat_ready) {
      Out o = {int(top->rt_msg_dat_op), int(top->rt_msg_dat_tag), int(top->rt_msg_dat_dest),
               int(top->rt_msg_dat_flags), top->rt_msg_dat_addr, Line(), cyc};
      for (int i = 0; i < kLineWords; i++) o.data.w[i] = top->rt_msg_dat_data[i];
      mdat_home.push_back(o);
      if (o.op == OP_SNP_RSP_DATA) answered_alone(o);
      if (on_home_dat) on_home_dat(o);
    }
    // The home's last answer to a request, after the SnpInvs that close in this cycle
    if (hr_fire && (hr->op == OP_COMP_UPGRADE || hr->op == OP_WB_ACK || hr->op == OP_ERR_RSP))
      request_ended(hr->tag, false);
    if (hd_fire && (hd->op == OP_DATA_S || hd->op == OP_DATA_M)) request_ended(hd->tag, false);
    if (top->rt_err_valid && err_expected) {
      err_seen.push_back({int(top->rt_err_code), uint64_t(top->rt_err_addr)});
    } else if (top->rt_err_valid) {
      std::printf("%s, cycle %llu: error report code %d\n", test_name, (unsigned long long)cyc,
                  int(top->rt_err_code));
      errors++;
      stop_at_max_errors(errors);
    }

    top->clk = 1;
    top->eval();
    ev_used += top->ev_push_used;
    ev_unread += top->ev_push_unread;

    if (req_fire) sreq.pop_front();
    if (srsp_fire) srsp.pop_front();
    for (int k = 0; k < 2; k++)
      if (sdat_fire[k]) sdat[k].pop_front();
    if (snp_fire) hsnp.pop_front();
    if (hr_fire) hrsp.pop_front();
    if (hd_fire) hdat.pop_front();
    for (int t : finished) {
      request_ended(t, true);
      done_tags.push_back({t, grants[t].op});
      if (on_grant_done) on_grant_done(t);
    }
    cyc++;
  }

  void must_convert(int tag, const MustConvert &m) {
    if (!check_conversion) return;
    tag_must_convert[tag] = m;
    if (tag_sent_op.count(tag)) check_converted(tag);
  }
  void check_converted(int tag) {
    auto m = tag_must_convert[tag];
    tag_must_convert.erase(tag);
    if (tag_sent_op[tag] == OP_RD_OWN) return;
    const char *sent = tag_sent_op[tag] == OP_UPGRADE ? "Upgrade" : "another request";
    if (m.behind >= 0)
      std::printf("%s, cycle %llu: Upgrade tag %d of line %llx, taken with the SnpInv at cycle %llu behind the "
                  "open request tag %d, left as %s instead of RdOwn\n",
                  test_name, (unsigned long long)cyc, tag, (unsigned long long)m.line, (unsigned long long)m.taken,
                  m.behind, sent);
    else
      std::printf("%s, cycle %llu: Upgrade tag %d of line %llx, taken at cycle %llu while the SnpInv that arrived "
                  "at cycle %llu was open, left as %s instead of RdOwn\n",
                  test_name, (unsigned long long)cyc, tag, (unsigned long long)m.line, (unsigned long long)m.taken,
                  (unsigned long long)m.arrived, sent);
    errors++;
    stop_at_max_errors(errors);
  }
  // A snoop answer that the tracker gives without the socket
  void answered_alone(const Out &o) {
    auto it = inv_open.find(o.addr);
    if (it == inv_open.end() || it->second.to_socket || it->second.home_tag != o.tag) return;
    for (auto &u : it->second.upgrades)
      if (u.second == it->second.arrived) close_upgrade(o.addr, it->second, u);
    inv_open.erase(it);
  }
  void request_ended(int tag, bool at_socket) {
    auto it = tag_open.find(tag);
    if (it == tag_open.end()) return;
    if (at_socket)
      it->second.accepted = true;
    else
      it->second.answered = true;
    if (it->second.accepted && (!it->second.sent || it->second.answered)) tag_open.erase(it);
  }
  void close_upgrade(uint64_t line, const InvWindow &w, const std::pair<int, uint64_t> &upgrade) {
    int behind = -1;
    if (upgrade.second == w.arrived) {
      for (auto &t : tag_open)
        if (t.first != upgrade.first && t.second.line == line && t.second.taken < upgrade.second) behind = t.first;
      if (behind < 0) return;
    }
    must_convert(upgrade.first, {line, w.arrived, upgrade.second, behind});
  }

  void run(int n) {
    for (int i = 0; i < n; i++) tick();
  }
  bool run_until(std::function<bool()> cond, int limit = 2000) {
    for (int i = 0; i < limit; i++) {
      if (cond()) return true;
      tick();
    }
    return cond();
  }
  bool drain(int limit = 3000) {
    return run_until([&] {
      return sreq.empty() && srsp.empty() && sdat[0].empty() && sdat[1].empty() && hrsp.empty() &&
             hdat.empty() && hsnp.empty() && snoop_due.empty() && top->rt_idle;
    }, limit);
  }

  const Out *find_rsp(int op, uint64_t addr) const {
    for (const Out &o : mrsp_home)
      if (o.op == op && o.addr == addr) return &o;
    return nullptr;
  }
  int count_rsp(int op, uint64_t addr) const {
    int n = 0;
    for (const Out &o : mrsp_home) n += o.op == op && o.addr == addr;
    return n;
  }
  const Out *find_req(uint64_t addr) const {
    for (const Out &o : mreq)
      if (o.addr == addr) return &o;
    return nullptr;
  }
  int count_snoops(uint64_t addr) const {
    int n = 0;
    for (const Out &o : msnp) n += o.addr == addr;
    return n;
  }
};

static uint64_t remote_line() {
  int home;
  do home = int(rng() % 4); while (home == kSocket);
  return make_line(home);
}

static uint64_t remote_line_besides(uint64_t taken) {
  uint64_t line;
  do line = remote_line(); while (line == taken);
  return line;
}

// Push a line and check that it is kept
static void push_kept(Bench &b, int htag, uint64_t addr, const Line &d) {
  b.push(htag, addr, d);
  bool ok = b.run_until([&] { return b.find_rsp(OP_PUSH_ACK, addr) != nullptr; });
  CHECK(ok, "no PushAck for line %llx", (unsigned long long)addr);
  if (!ok) return;
  const Out *a = b.find_rsp(OP_PUSH_ACK, addr);
  CHECK(a->tag == htag && a->dest == home_of(addr), "PushAck tag %d dest %d, expected %d and %d", a->tag,
        a->dest, htag, home_of(addr));
  CHECK(a->flags == FLAG_KEPT, "PushAck flags %d, expected KEPT", a->flags);
}

// A socket read of a buffered line, served without link traffic
static void read_hit(Bench &b, int tag, uint64_t addr, const Line &d) {
  size_t reqs = b.mreq.size();
  b.request(SREQ_RD_SHARED, tag, addr);
  bool ok = b.run_until([&] { return b.grants.count(tag) && b.grants[tag].op >= 0 && b.grants[tag].beats == 2; });
  CHECK(ok, "read of pushed line %llx not completed", (unsigned long long)addr);
  if (ok) {
    CHECK(b.grants[tag].op == MRSP_GRANT_S, "read hit completion %d", b.grants[tag].op);
    CHECK(b.grants[tag].data == d, "read hit data");
  }
  b.run(20);
  CHECK(b.mreq.size() == reqs, "read hit sent a request to the home");
  b.grants.erase(tag);
}

// Snoop a line and return the answer flags, -1 if none or with data
static int snoop_flags(Bench &b, int op, int htag, uint64_t addr) {
  size_t before = b.mrsp_home.size();
  b.home_snoop(op, htag, addr);
  int flags = -1;
  b.run_until([&] {
    for (size_t i = before; i < b.mrsp_home.size(); i++)
      if (b.mrsp_home[i].op == OP_SNP_RSP && b.mrsp_home[i].tag == htag) {
        flags = b.mrsp_home[i].flags;
        return true;
      }
    return false;
  });
  return flags;
}

static void finish(Bench &b) {
  bool ok = b.drain();
  CHECK(ok, "not idle at the end");
}

// Grant data back to back (finding T4): with a data message offered in every
// cycle the tracker takes DataS one a cycle, and a PushData costs exactly one
// more cycle for its line compare
static void test_data_rate(Bench &b) {
  test_name = "data intake rate";
  b.reset();
  const int reads = 24;
  const int pushes = 3;
  std::vector<uint64_t> lines;
  std::vector<Line> datas;
  for (int t = 0; t < reads; t++) {
    uint64_t l;
    bool fresh;
    do {
      l = remote_line();
      fresh = true;
      for (uint64_t o : lines) fresh = fresh && o != l;
    } while (!fresh);
    lines.push_back(l);
    datas.push_back(random_line());
    b.request(SREQ_RD_SHARED, t, l);
  }
  bool sent = b.run_until([&] {
    int n = 0;
    for (uint64_t l : lines) n += b.find_req(l) != nullptr;
    return n == reads;
  });
  CHECK(sent, "not every read reached its home");
  b.run(4);
  b.dat_log.clear();
  b.log_dat = true;
  std::vector<uint64_t> push_lines;
  for (int t = 0; t < reads; t++) {
    b.home_dat(OP_DATA_S, t, 0x40 + t, home_of(lines[t]), datas[t]);
    if (t % 8 == 3 && int(push_lines.size()) < pushes) {
      uint64_t l = remote_line();
      push_lines.push_back(l);
      b.push(0x60 + t, l, random_line());
    }
  }
  bool done = b.run_until([&] {
    int n = 0;
    for (int t = 0; t < reads; t++) n += b.grants.count(t) && b.grants[t].beats == 2;
    return n == reads;
  });
  b.log_dat = false;
  CHECK(done, "not every grant was delivered");
  int first = -1, last = -1, taken = 0, refused_after_push = 0, refused = 0;
  for (size_t c = 0; c < b.dat_log.size(); c++) {
    int op = b.dat_log[c].first;
    if (op < 0) continue;
    if (first < 0) first = int(c);
    if (b.dat_log[c].second) {
      taken++;
      last = int(c);
    } else if (c > 0 && b.dat_log[c - 1].first == OP_PUSH_DATA && b.dat_log[c - 1].second) {
      refused_after_push++;
    } else {
      refused++;
    }
  }
  CHECK(taken == reads + pushes, "took %d data messages of %d", taken, reads + pushes);
  CHECK(refused == 0, "refused %d data messages outside a push's compare cycle", refused);
  CHECK(refused_after_push == pushes, "%d compare cycles for %d pushes", refused_after_push, pushes);
  CHECK(last - first + 1 == reads + 2 * pushes, "%d messages took %d cycles", reads + pushes, last - first + 1);
  for (int t = 0; t < reads; t++)
    CHECK(b.grants.count(t) && b.grants[t].data == datas[t], "grant data of tag %d", t);
  std::printf("  %d DataS and %d PushData taken in %d cycles\n", reads, pushes, last - first + 1);
  for (uint64_t l : push_lines) CHECK(b.find_rsp(OP_PUSH_ACK, l) != nullptr, "no PushAck for a pushed line");
  finish(b);
}

static void test_keep_hit(Bench &b) {
  test_name = "keep and hit";
  b.reset();
  uint64_t l = remote_line();
  Line d = random_line();
  push_kept(b, 0x21, l, d);
  CHECK(b.ev_used == 0 && b.ev_unread == 0, "events after keep");
  read_hit(b, 5, l, d);
  CHECK(b.ev_used == 1, "push used count %ld after the first read", b.ev_used);
  read_hit(b, 6, l, d);
  CHECK(b.ev_used == 1, "push used count %ld after the second read", b.ev_used);
  int f = snoop_flags(b, OP_SNP_INV, 0x30, l);
  CHECK(f == (FLAG_PUSHED | FLAG_PUSH_USED), "SnpInv of a read push answered with flags %d", f);
  CHECK(b.count_snoops(l) == 1, "read pushed line snooped %d times at the socket", b.count_snoops(l));
  CHECK(b.ev_unread == 0, "unread count %ld", b.ev_unread);
  // The line is gone, so the next read goes to the home
  b.request(SREQ_RD_SHARED, 7, l);
  b.run_until([&] { return b.find_req(l) != nullptr; });
  CHECK(b.find_req(l) && b.find_req(l)->op == OP_RD_SHARED, "read after SnpInv not sent to the home");
  Line d2 = random_line();
  b.home_dat(OP_DATA_S, 7, 0x44, home_of(l), d2, 5);
  b.run_until([&] { return b.find_rsp(OP_COMP_ACK, l) != nullptr; });
  CHECK(b.grants.count(7) && b.grants[7].data == d2, "read after SnpInv data");
  CHECK(b.find_rsp(OP_COMP_ACK, l) && b.find_rsp(OP_COMP_ACK, l)->tag == 0x44, "CompAck tag");
  finish(b);
}

static void test_unread_snoops(Bench &b) {
  test_name = "snoops of unread pushes";
  b.reset();
  uint64_t l = remote_line();
  Line d = random_line();
  push_kept(b, 0x10, l, d);
  int f = snoop_flags(b, OP_SNP_SHARED, 0x11, l);
  CHECK(f == FLAG_SHARED, "SnpShared of an unread push answered with flags %d", f);
  CHECK(b.count_snoops(l) == 0, "unread push snooped at the socket");
  read_hit(b, 3, l, d);
  uint64_t l2 = remote_line();
  push_kept(b, 0x12, l2, d);
  f = snoop_flags(b, OP_SNP_INV, 0x13, l2);
  CHECK(f == FLAG_PUSHED, "SnpInv of an unread push answered with flags %d", f);
  CHECK(b.count_snoops(l2) == 0, "unread push snooped at the socket");
  CHECK(b.ev_unread == 1 && b.ev_used == 1, "events used %ld unread %ld", b.ev_used, b.ev_unread);
  finish(b);
}

// PushData while the tracker's own RdOwn, Upgrade or WriteBack is out
static void test_drop(Bench &b) {
  test_name = "drop with own request";
  b.reset();
  for (int kind = 0; kind < 3; kind++) {
    uint64_t l = remote_line();
    int tag = 10 + kind;
    Line wb = random_line();
    if (kind == 0) b.request(SREQ_RD_OWN, tag, l);
    if (kind == 1) b.request(SREQ_UPGRADE, tag, l);
    if (kind == 2) b.write_back(tag, l, wb);
    b.run_until([&] { return b.find_req(l) != nullptr || !b.mdat_home.empty(); });
    b.run(3);
    long unread = b.ev_unread;
    b.push(0x50 + kind, l, random_line());
    b.run_until([&] { return b.find_rsp(OP_PUSH_ACK, l) != nullptr; });
    const Out *a = b.find_rsp(OP_PUSH_ACK, l);
    CHECK(a && a->flags == 0 && a->tag == 0x50 + kind, "PushAck for kind %d flags %d", kind, a ? a->flags : -1);
    b.run(5);
    CHECK(b.ev_unread == unread + 1, "dropped push not counted unread");
    Line d = random_line();
    if (kind == 0) b.home_dat(OP_DATA_M, tag, 0x60, home_of(l), d, 3);
    if (kind == 1) b.comp_upgrade(tag, 0x61, home_of(l), 3);
    if (kind == 2) b.home_rsp(OP_WB_ACK, tag, l, 3);
    b.run_until([&] { return b.grants.count(tag) && b.grants[tag].op >= 0 &&
                             (b.grants[tag].op != MRSP_GRANT_M || b.grants[tag].beats == 2); });
    if (kind == 0) CHECK(b.grants[tag].op == MRSP_GRANT_M && b.grants[tag].data == d, "RdOwn after drop");
    if (kind == 1) CHECK(b.grants[tag].op == MRSP_UPGRADE_DONE, "Upgrade after drop: %d", b.grants[tag].op);
    if (kind == 2) CHECK(b.grants[tag].op == MRSP_WB_DONE, "WriteBack after drop: %d", b.grants[tag].op);
    b.run(30);
    // Nothing of the dropped push is left
    int f = snoop_flags(b, OP_SNP_INV, 0x70 + kind, l);
    CHECK(f >= 0 && !(f & FLAG_PUSHED), "SnpInv after a dropped push flags %d", f);
    b.grants.erase(tag);
  }
  finish(b);
}

// PushData while the tracker's own RdShared is out: the socket is served from
// the push, PushAck follows the last beat, and the DataS is acknowledged only
static void test_push_during_read(Bench &b) {
  test_name = "push during own read";
  b.reset();
  uint64_t l = remote_line();
  b.request(SREQ_RD_SHARED, 20, l);
  b.run_until([&] { return b.find_req(l) != nullptr; });
  b.mdat_hold = true;
  Line d = random_line();
  b.push(0x33, l, d);
  b.run(60);
  CHECK(b.find_rsp(OP_PUSH_ACK, l) == nullptr, "PushAck before the socket took the data");
  CHECK(b.grants.count(20) && b.grants[20].op == MRSP_GRANT_S, "socket not granted from the push");
  b.mdat_hold = false;
  b.run_until([&] { return b.find_rsp(OP_PUSH_ACK, l) != nullptr; });
  const Out *a = b.find_rsp(OP_PUSH_ACK, l);
  CHECK(a && a->flags == (FLAG_KEPT | FLAG_LATE) && a->tag == 0x33, "PushAck after the read, flags %d",
        a ? a->flags : -1);
  CHECK(b.grants[20].beats == 2 && b.grants[20].data == d, "read served from the push data");
  if (a) CHECK(a->cyc > b.grants[20].last_cyc, "PushAck before the last beat");
  CHECK(b.ev_used == 1, "served push not counted used");
  // The home then serves the read itself
  b.home_dat(OP_DATA_S, 20, 0x34, home_of(l), d, 4);
  b.run_until([&] { return b.find_rsp(OP_COMP_ACK, l) != nullptr; });
  const Out *c = b.find_rsp(OP_COMP_ACK, l);
  CHECK(c && c->tag == 0x34, "CompAck for the DataS after the push");
  b.run(30);
  CHECK(b.grants[20].beats == 2, "line delivered twice (%d beats)", b.grants[20].beats);
  int n = 0;
  for (auto &t : b.done_tags) n += t.first == 20;
  CHECK(n == 1, "socket saw %d completions for one read", n);
  finish(b);
}

// An ErrRsp to a read that a push has already served cannot reach the
// socket, so it is logged with code 5 and the tag ends without a CompAck.
// The ErrRsp comes once after the socket took the data and once while m_dat
// is held, when the socket's GRANT_S must still go out whole.
static void test_push_read_error(Bench &b) {
  test_name = "push during own read, then ErrRsp";
  for (int early = 0; early < 2; early++) {
    b.reset();
    b.err_expected = true;
    uint64_t l = remote_line();
    b.request(SREQ_RD_SHARED, 21, l);
    b.run_until([&] { return b.find_req(l) != nullptr; });
    Line d = random_line();
    b.mdat_hold = early;
    b.push(0x35, l, d);
    if (early) {
      b.run(20);
      b.home_rsp(OP_ERR_RSP, 21, l, 1);
      b.run(40);
      CHECK(b.find_rsp(OP_PUSH_ACK, l) == nullptr, "PushAck before the socket took the data");
      b.mdat_hold = false;
    }
    b.run_until([&] { return b.find_rsp(OP_PUSH_ACK, l) != nullptr; });
    const Out *a = b.find_rsp(OP_PUSH_ACK, l);
    CHECK(a && a->flags == (FLAG_KEPT | FLAG_LATE) && a->tag == 0x35, "PushAck after the read, flags %d",
          a ? a->flags : -1);
    CHECK(b.grants.count(21) && b.grants[21].op == MRSP_GRANT_S && b.grants[21].beats == 2 &&
              b.grants[21].data == d,
          "socket not granted from the push");
    if (!early) {
      CHECK(b.err_seen.empty(), "error report before the ErrRsp");
      b.home_rsp(OP_ERR_RSP, 21, l, 3);
    }
    b.run(40);
    CHECK(b.err_seen.size() == 1, "%zu error reports for one ErrRsp", b.err_seen.size());
    if (!b.err_seen.empty())
      CHECK(b.err_seen[0].first == 5 && b.err_seen[0].second == l, "error code %d line 0x%llx",
            b.err_seen[0].first, (unsigned long long)b.err_seen[0].second);
    CHECK(b.find_rsp(OP_COMP_ACK, l) == nullptr, "CompAck after an ErrRsp");
    int n = 0;
    for (auto &t : b.done_tags) n += t.first == 21;
    CHECK(n == 1, "socket saw %d completions for one read", n);
    CHECK(b.grants[21].beats == 2, "%d beats for one read", b.grants[21].beats);
    CHECK(b.ev_used == 1 && b.ev_unread == 0, "counts used %ld unread %ld", b.ev_used, b.ev_unread);
    // The tag is free again
    b.request(SREQ_RD_SHARED, 21, l);
    b.run_until([&] { return b.mreq.size() >= 2; });
    CHECK(b.mreq.size() == 2 && b.mreq.back().tag == 21, "tag not reused after the ErrRsp");
    b.home_dat(OP_DATA_S, 21, 0x36, home_of(l), d, 2);
    b.run_until([&] { return b.find_rsp(OP_COMP_ACK, l) != nullptr; });
    finish(b);
  }
}

// A WriteBack on the tag of a read that a push has served. The socket has the
// read's GRANT_S and both beats, so it may reuse the tag, and sends the
// WriteBack's beats first. The tag stays in use until the home's DataS, so
// the request waits, and the WriteBack must leave with its own data and not
// with the DataS that arrives meanwhile.
static void test_push_read_writeback(Bench &b) {
  test_name = "WriteBack on the tag of a served read";
  b.reset();
  const int tag = 31;
  uint64_t read_line = remote_line();
  uint64_t wb_line = remote_line_besides(read_line);
  Line pushed = random_line();
  Line own = random_line();
  b.request(SREQ_RD_SHARED, tag, read_line);
  b.run_until([&] { return b.find_req(read_line) != nullptr; });
  b.push(0x33, read_line, pushed);
  bool served = b.run_until([&] { return b.find_rsp(OP_PUSH_ACK, read_line) != nullptr; });
  CHECK(served && b.grants.count(tag) && b.grants[tag].beats == 2 && b.grants[tag].data == pushed,
        "read not served from the push");
  b.grants.erase(tag);

  // Beats first, the request once the tracker has taken both, as the socket
  // port passes them on
  for (int k = 0; k < 2; k++) {
    Bench::Beat bt = {SDAT_WB, tag, k, {}};
    for (int i = 0; i < kBeatWords; i++) bt.w[i] = own.w[k * kBeatWords + i];
    b.sdat[0].push_back(bt);
  }
  b.run_until([&] { return b.sdat[0].empty(); }, 200);
  CHECK(b.sdat[0].empty(), "WriteBack beats not taken while the tag waits for the home");
  b.request(SREQ_WRITE_BACK, tag, wb_line);
  b.run(20);
  CHECK(!b.sreq.empty(), "WriteBack taken before the home answered the read");
  b.home_dat(OP_DATA_S, tag, 0x34, home_of(read_line), pushed, 2);
  b.run_until([&] { return b.find_rsp(OP_COMP_ACK, read_line) != nullptr; });
  const Out *ack = b.find_rsp(OP_COMP_ACK, read_line);
  CHECK(ack && ack->tag == 0x34, "no CompAck for the DataS");
  bool sent = b.run_until([&] {
    for (const Out &o : b.mdat_home)
      if (o.op == OP_WRITE_BACK && o.addr == wb_line) return true;
    return false;
  });
  CHECK(sent, "WriteBack never left");
  for (const Out &o : b.mdat_home) {
    if (o.op != OP_WRITE_BACK || o.addr != wb_line) continue;
    CHECK(o.data == own, "WriteBack left with %s data", o.data == pushed ? "the read's" : "other");
    if (ack) CHECK(o.cyc > ack->cyc, "WriteBack left before the read's CompAck");
  }
  b.home_rsp(OP_WB_ACK, tag, wb_line, 3);
  b.run_until([&] { return b.grants.count(tag) && b.grants[tag].op == MRSP_WB_DONE; });
  CHECK(b.grants.count(tag) && b.grants[tag].op == MRSP_WB_DONE, "no WB_DONE");
  finish(b);
}

// The home's DataS for a read that a push has served is taken but not
// written, so its slot's bank stays free for a read. A second read whose slot
// shares that bank gets its DataS first, and the served read's DataS follows
// 1 to 8 cycles later, so that in one step it is taken in the cycle in which
// the line buffer is read for the second read's grant data. Each read must
// end once, with the push's data and its own data respectively, and get its
// CompAck, and nothing else may be sent.
static void test_served_grant_bank(Bench &b) {
  test_name = "served DataS beside a read of its bank";
  const int served_tag = 24, other_tag = 8;
  for (int offset = 1; offset <= 8; offset++) {
    b.reset();
    uint64_t served_line = remote_line();
    uint64_t other_line = remote_line_besides(served_line);
    Line pushed = random_line();
    Line own = random_line();
    b.request(SREQ_RD_SHARED, served_tag, served_line);
    b.request(SREQ_RD_SHARED, other_tag, other_line);
    b.run_until([&] { return b.find_req(served_line) && b.find_req(other_line); });
    b.push(0x33, served_line, pushed);
    b.run_until([&] { return b.find_rsp(OP_PUSH_ACK, served_line) != nullptr; });
    const Out *a = b.find_rsp(OP_PUSH_ACK, served_line);
    CHECK(a && a->tag == 0x33 && a->flags == (FLAG_KEPT | FLAG_LATE), "PushAck flags %d at offset %d",
          a ? a->flags : -1, offset);

    b.home_dat(OP_DATA_S, other_tag, 0x40, home_of(other_line), own);
    b.home_dat(OP_DATA_S, served_tag, 0x41, home_of(served_line), pushed, offset);
    bool acked = b.run_until(
        [&] { return b.find_rsp(OP_COMP_ACK, served_line) && b.find_rsp(OP_COMP_ACK, other_line); }, 200);
    CHECK(acked, "CompAcks missing at offset %d", offset);
    b.run(20);

    // Socket side
    CHECK(b.grants.count(served_tag) && b.grants[served_tag].op == MRSP_GRANT_S &&
              b.grants[served_tag].beats == 2 && b.grants[served_tag].data == pushed,
          "served read not completed once with the push data at offset %d", offset);
    CHECK(b.grants.count(other_tag) && b.grants[other_tag].op == MRSP_GRANT_S &&
              b.grants[other_tag].beats == 2 && b.grants[other_tag].data == own,
          "second read not completed once with its own data at offset %d", offset);
    CHECK(b.done_tags.size() == 2, "%zu completions for two reads at offset %d", b.done_tags.size(), offset);

    // Home side
    const Out *served_ack = b.find_rsp(OP_COMP_ACK, served_line);
    const Out *other_ack = b.find_rsp(OP_COMP_ACK, other_line);
    CHECK(served_ack && served_ack->tag == 0x41 && other_ack && other_ack->tag == 0x40,
          "CompAck tags at offset %d", offset);
    CHECK(b.mrsp_home.size() == 3 && b.mreq.size() == 2 && b.mdat_home.empty() && b.msnp.empty(),
          "%zu responses, %zu requests, %zu data messages and %zu snoops at offset %d", b.mrsp_home.size(),
          b.mreq.size(), b.mdat_home.size(), b.msnp.size(), offset);
    finish(b);
  }
}

// Snoop data before the snoop answer, on one lane with a WriteBack's beats
// behind it. Both snoop beats and the WriteBack's beats are taken while the
// answer is still held back by the socket, and SnpRspData follows the answer.
static void test_snoop_beats_first(Bench &b) {
  test_name = "snoop beats before the answer";
  b.reset();
  b.auto_snoop = false;
  uint64_t l = remote_line();
  uint64_t wb_line = remote_line_besides(l);
  Line dirty = random_line();
  Line own = random_line();
  b.home_snoop(OP_SNP_SHARED, 0x21, l);
  b.run_until([&] { return !b.msnp.empty(); });
  CHECK(!b.msnp.empty(), "no m_snp");
  if (b.msnp.empty()) return;
  int slot = b.msnp[0].tag;
  for (int k = 0; k < 2; k++) {
    Bench::Beat bt = {SDAT_SNP, slot, k, {}};
    for (int i = 0; i < kBeatWords; i++) bt.w[i] = dirty.w[k * kBeatWords + i];
    b.sdat[0].push_back(bt);
  }
  for (int k = 0; k < 2; k++) {
    Bench::Beat bt = {SDAT_WB, 12, k, {}};
    for (int i = 0; i < kBeatWords; i++) bt.w[i] = own.w[k * kBeatWords + i];
    b.sdat[0].push_back(bt);
  }
  b.run(40);
  CHECK(b.sdat[0].empty(), "%zu beats left on lane 0 without the snoop answer", b.sdat[0].size());
  CHECK(b.mdat_home.empty(), "snoop data left before its answer");
  b.request(SREQ_WRITE_BACK, 12, wb_line);
  b.srsp.push_back({SRSP_SNP_S_DATA, slot});
  bool answered = b.run_until([&] {
    for (const Out &o : b.mdat_home)
      if (o.op == OP_SNP_RSP_DATA && o.addr == l) return true;
    return false;
  });
  CHECK(answered, "no SnpRspData");
  for (const Out &o : b.mdat_home) {
    if (o.op == OP_SNP_RSP_DATA && o.addr == l)
      CHECK(o.data == dirty && o.tag == 0x21 && (o.flags & FLAG_SHARED), "SnpRspData tag %d flags %d", o.tag,
            o.flags);
  }
  b.run_until([&] {
    for (const Out &o : b.mdat_home)
      if (o.op == OP_WRITE_BACK && o.addr == wb_line) return true;
    return false;
  });
  bool wb_sent = false;
  for (const Out &o : b.mdat_home) {
    if (o.op != OP_WRITE_BACK || o.addr != wb_line) continue;
    wb_sent = true;
    CHECK(o.data == own, "WriteBack data");
  }
  CHECK(wb_sent, "WriteBack never left");
  b.home_rsp(OP_WB_ACK, 12, wb_line, 3);
  b.run_until([&] { return b.grants.count(12) && b.grants[12].op == MRSP_WB_DONE; });
  finish(b);
}

// LATE goes with KEPT only on the PushAck of a push that served the socket's
// own RdShared. Each step sets up the line, pushes it, and compares the
// PushAck flags with the outcome the consumer table gives for that step.
static void test_late_flag(Bench &b) {
  test_name = "LATE flag of PushAck";
  b.reset();
  const int kept = FLAG_KEPT, served = FLAG_KEPT | FLAG_LATE, dropped = 0;
  auto ack_flags = [&](uint64_t l) {
    bool ok = b.run_until([&] { return b.find_rsp(OP_PUSH_ACK, l) != nullptr; });
    CHECK(ok, "no PushAck for line %llx", (unsigned long long)l);
    CHECK(b.count_rsp(OP_PUSH_ACK, l) <= 1, "%d PushAcks for one push", b.count_rsp(OP_PUSH_ACK, l));
    return ok ? b.find_rsp(OP_PUSH_ACK, l)->flags : -1;
  };
  // The home answers every RdShared of the line that reaches it with DataS
  std::set<int> answered;
  auto answer_reads = [&](uint64_t l, const Line &d, int aux) {
    answered.clear();
    b.on_home_req = [&, l, aux](const Out &o) {
      if (o.addr != l || o.op != OP_RD_SHARED || answered.count(o.tag)) return;
      answered.insert(o.tag);
      b.home_dat(OP_DATA_S, o.tag, aux + int(answered.size()), home_of(l), d, 4);
    };
    for (const Out &o : b.mreq) b.on_home_req(o);
  };

  // Nothing of the socket's own on the line: kept in the buffer
  uint64_t l = remote_line();
  Line d = random_line();
  b.push(0x80, l, d);
  int f = ack_flags(l);
  CHECK(f == kept, "push to an idle line: flags %d, %d expected", f, kept);
  finish(b);

  // The socket's RdShared has not left the tracker yet: served, LATE
  l = remote_line();
  d = random_line();
  b.mreq_hold = true;
  b.request(SREQ_RD_SHARED, 22, l);
  b.run(10);
  CHECK(b.find_req(l) == nullptr, "RdShared left with requests held");
  b.push(0x81, l, d);
  f = ack_flags(l);
  CHECK(f == served, "push against an unsent RdShared: flags %d, %d expected", f, served);
  CHECK(b.grants.count(22) && b.grants[22].beats == 2 && b.grants[22].data == d,
        "unsent RdShared not served from the push");
  b.mreq_hold = false;
  answer_reads(l, d, 0x90);
  finish(b);
  b.on_home_req = nullptr;
  b.grants.clear();

  // Two RdShared of the line, the second queued behind the first: one PushAck, LATE
  l = remote_line();
  d = random_line();
  b.request(SREQ_RD_SHARED, 23, l);
  b.request(SREQ_RD_SHARED, 24, l);
  b.run_until([&] { return b.find_req(l) != nullptr; });
  b.run(4);
  b.push(0x82, l, d);
  f = ack_flags(l);
  CHECK(f == served, "push against a RdShared with one queued: flags %d, %d expected", f, served);
  answer_reads(l, d, 0x98);
  finish(b);
  b.on_home_req = nullptr;
  CHECK(b.count_rsp(OP_PUSH_ACK, l) == 1, "%d PushAcks for one push", b.count_rsp(OP_PUSH_ACK, l));
  for (int tag = 23; tag <= 24; tag++)
    CHECK(b.grants.count(tag) && b.grants[tag].beats == 2 && b.grants[tag].data == d, "read of tag %d", tag);
  b.grants.clear();

  // The home has answered the RdShared but the socket has not taken the
  // data: the read still counts on the line, so the push is dropped
  l = remote_line();
  d = random_line();
  b.request(SREQ_RD_SHARED, 25, l);
  b.run_until([&] { return b.find_req(l) != nullptr; });
  b.mdat_hold = true;
  b.home_dat(OP_DATA_S, 25, 0xa0, home_of(l), d, 2);
  b.run(20);
  b.push(0x83, l, random_line());
  f = ack_flags(l);
  CHECK(f == dropped, "push against an answered RdShared: flags %d, %d expected", f, dropped);
  b.mdat_hold = false;
  finish(b);
  CHECK(b.grants.count(25) && b.grants[25].data == d, "answered RdShared data");
  b.grants.clear();

  // The socket's RdShared has ended: kept in the buffer
  l = remote_line();
  d = random_line();
  b.request(SREQ_RD_SHARED, 26, l);
  b.run_until([&] { return b.find_req(l) != nullptr; });
  b.home_dat(OP_DATA_S, 26, 0xa8, home_of(l), d, 2);
  b.run_until([&] { return b.find_rsp(OP_COMP_ACK, l) != nullptr; });
  b.run(10);
  b.push(0x84, l, d);
  f = ack_flags(l);
  CHECK(f == kept, "push after the socket's read ended: flags %d, %d expected", f, kept);
  finish(b);

  // An own RdOwn on the line: dropped
  l = remote_line();
  b.request(SREQ_RD_OWN, 27, l);
  b.run_until([&] { return b.find_req(l) != nullptr; });
  b.push(0x85, l, random_line());
  f = ack_flags(l);
  CHECK(f == dropped, "push against an own RdOwn: flags %d, %d expected", f, dropped);
  b.home_dat(OP_DATA_M, 27, 0xb0, home_of(l), random_line(), 2);
  finish(b);
}

// DR2: a hit whose data is stalled holds off a SnpInv of its line
static void test_hit_snoop(Bench &b) {
  test_name = "hit against SnpInv";
  b.reset();
  uint64_t l = remote_line();
  Line d = random_line();
  push_kept(b, 0x40, l, d);
  b.mdat_hold = true;
  b.request(SREQ_RD_SHARED, 30, l);
  b.run(10);
  b.home_snoop(OP_SNP_INV, 0x41, l);
  b.run(80);
  CHECK(b.count_snoops(l) == 0, "m_snp for a line whose hit data is not accepted");
  CHECK(!b.find_rsp(OP_SNP_RSP, l), "SnpRsp before the hit data was accepted");
  b.mdat_hold = false;
  b.run_until([&] { return b.find_rsp(OP_SNP_RSP, l) != nullptr; });
  CHECK(b.grants.count(30) && b.grants[30].beats == 2 && b.grants[30].data == d, "hit data");
  CHECK(b.count_snoops(l) == 1, "read line not snooped at the socket");
  if (!b.msnp.empty() && b.grants.count(30))
    CHECK(b.msnp.back().cyc > b.grants[30].last_cyc, "m_snp before the last beat");
  const Out *r = b.find_rsp(OP_SNP_RSP, l);
  CHECK(r && r->flags == (FLAG_PUSHED | FLAG_PUSH_USED), "SnpRsp flags %d", r ? r->flags : -1);
  finish(b);
}

// A read and a SnpInv of an unread pushed line, presented a few cycles apart
// in both orders. A read served from the buffer must end before the SnpRsp
// and be followed by m_snp, so the socket never keeps the line.
static void test_hit_snoop_race(Bench &b) {
  test_name = "hit against SnpInv, swept";
  for (int offset = -4; offset <= 8; offset++) {
    b.reset();
    uint64_t l = remote_line();
    Line d = random_line();
    push_kept(b, 0x60, l, d);
    b.run(5);
    if (offset < 0) {
      b.request(SREQ_RD_SHARED, 31, l);
      b.run(-offset);
      b.home_snoop(OP_SNP_INV, 0x61, l);
    } else {
      b.home_snoop(OP_SNP_INV, 0x61, l);
      b.run(offset);
      b.request(SREQ_RD_SHARED, 31, l);
    }
    b.run_until([&] { return b.find_rsp(OP_SNP_RSP, l) != nullptr && (b.find_req(l) || b.grants.count(31)); });
    if (b.find_req(l)) b.home_dat(OP_DATA_S, 31, 0x62, home_of(l), random_line(), 5);
    bool done = b.run_until([&] { return b.grants.count(31) && b.grants[31].beats == 2 && b.grants[31].op >= 0; });
    CHECK(done, "read not completed at offset %d", offset);
    const Out *r = b.find_rsp(OP_SNP_RSP, l);
    CHECK(r != nullptr, "no SnpRsp at offset %d", offset);
    if (done && r && !b.find_req(l)) {
      CHECK(b.grants[31].data == d, "hit data at offset %d", offset);
      CHECK(b.grants[31].last_cyc < r->cyc, "buffer read ended after the SnpRsp at offset %d", offset);
      bool snooped = false;
      for (const Out &o : b.msnp) snooped = snooped || (o.addr == l && o.cyc > b.grants[31].last_cyc);
      CHECK(snooped, "socket kept a buffer read across the SnpInv at offset %d", offset);
      CHECK(r->flags == (FLAG_PUSHED | FLAG_PUSH_USED), "SnpRsp flags %d at offset %d", r->flags, offset);
    }
    finish(b);
  }
}

// DR3: an Upgrade that hits completes with GRANT_M and the pushed data
static void test_upgrade_hit(Bench &b) {
  test_name = "Upgrade hit";
  b.reset();
  uint64_t l = remote_line();
  Line d = random_line();
  push_kept(b, 0x48, l, d);
  b.request(SREQ_UPGRADE, 40, l);
  b.run_until([&] { return b.find_req(l) != nullptr; });
  CHECK(b.find_req(l) && b.find_req(l)->op == OP_UPGRADE, "Upgrade hit not sent as Upgrade");
  b.comp_upgrade(40, 0x49, home_of(l), 5);
  b.run_until([&] { return b.find_rsp(OP_COMP_ACK, l) != nullptr; });
  CHECK(b.grants.count(40) && b.grants[40].op == MRSP_GRANT_M, "Upgrade hit completion %d",
        b.grants.count(40) ? b.grants[40].op : -1);
  CHECK(b.grants[40].beats == 2 && b.grants[40].data == d, "Upgrade hit data");
  CHECK(b.find_rsp(OP_COMP_ACK, l) && b.find_rsp(OP_COMP_ACK, l)->tag == 0x49, "CompAck tag");
  CHECK(b.ev_used == 1, "Upgrade hit not counted used");
  b.run(20);
  int f = snoop_flags(b, OP_SNP_INV, 0x4a, l);
  CHECK(f >= 0 && !(f & FLAG_PUSHED), "line still in the push buffer after the Upgrade, flags %d", f);

  // An Upgrade that hits but gets DataM completes with the DataM data
  uint64_t l2 = remote_line();
  push_kept(b, 0x4b, l2, d);
  b.request(SREQ_UPGRADE, 41, l2);
  b.run_until([&] { return b.find_req(l2) != nullptr; });
  Line d2 = random_line();
  b.home_dat(OP_DATA_M, 41, 0x4c, home_of(l2), d2, 5);
  b.run_until([&] { return b.find_rsp(OP_COMP_ACK, l2) != nullptr; });
  CHECK(b.grants.count(41) && b.grants[41].op == MRSP_GRANT_M && b.grants[41].data == d2, "Upgrade with DataM");
  finish(b);
}

static void test_rdown(Bench &b) {
  test_name = "RdOwn on a pushed line";
  b.reset();
  uint64_t l = remote_line();
  push_kept(b, 0x58, l, random_line());
  b.request(SREQ_RD_OWN, 50, l);
  b.run_until([&] { return b.find_req(l) != nullptr; });
  CHECK(b.find_req(l) && b.find_req(l)->op == OP_RD_OWN, "RdOwn not sent to the home");
  b.run(3);
  CHECK(b.ev_unread == 1, "unread push dropped by RdOwn not counted");
  Line d = random_line();
  b.home_dat(OP_DATA_M, 50, 0x59, home_of(l), d, 5);
  b.run_until([&] { return b.find_rsp(OP_COMP_ACK, l) != nullptr; });
  CHECK(b.grants.count(50) && b.grants[50].op == MRSP_GRANT_M && b.grants[50].data == d, "RdOwn data");
  b.run(20);
  int f = snoop_flags(b, OP_SNP_INV, 0x5a, l);
  CHECK(f >= 0 && !(f & FLAG_PUSHED), "pushed line kept after RdOwn, flags %d", f);
  finish(b);
}

// Replacement: a free slot, then a line already read, then any line
static void test_full(Bench &b) {
  test_name = "full push buffer";
  b.reset();
  std::vector<uint64_t> lines;
  std::set<uint64_t> seen;
  while (lines.size() < size_t(kPushLines + 12)) {
    uint64_t l = remote_line();
    if (seen.insert(l).second) lines.push_back(l);
  }
  std::vector<Line> data;
  for (size_t i = 0; i < lines.size(); i++) data.push_back(random_line());
  for (int i = 0; i < kPushLines; i++) push_kept(b, i, lines[i], data[i]);
  CHECK(b.ev_unread == 0, "unread count %ld with a free slot", b.ev_unread);
  for (int i = 0; i < 10; i++) read_hit(b, 1 + i, lines[i], data[i]);
  // Ten new pushes replace the ten read lines
  for (int i = 0; i < 10; i++) push_kept(b, 100 + i, lines[kPushLines + i], data[kPushLines + i]);
  b.run(5);
  CHECK(b.ev_unread == 0, "a replacement dropped an unread line while read ones were left (%ld)", b.ev_unread);
  // The next one replaces an unread line
  push_kept(b, 120, lines[kPushLines + 10], data[kPushLines + 10]);
  b.run(5);
  CHECK(b.ev_unread == 1, "unread count %ld after replacing an unread line", b.ev_unread);
  // Every read line is gone, and exactly 64 pushed lines answer PUSHED
  int pushed = 0, used = 0;
  for (int i = 0; i < kPushLines + 11; i++) {
    int f = snoop_flags(b, OP_SNP_INV, 200 + (i % 50), lines[i]);
    CHECK(f >= 0, "no SnpRsp for line %d", i);
    if (f >= 0 && (f & FLAG_PUSHED)) pushed++;
    if (f >= 0 && (f & FLAG_PUSH_USED)) used++;
    if (i < 10) CHECK(f >= 0 && !(f & FLAG_PUSHED), "read line %d not replaced", i);
  }
  CHECK(pushed == kPushLines, "%d pushed lines answered, expected %d", pushed, kPushLines);
  CHECK(used == 0, "%d used lines answered", used);
  // Pushes issued = used + unread once the buffer is empty
  b.run(10);
  CHECK(b.ev_used + b.ev_unread == kPushLines + 11, "used %ld + unread %ld != %d pushes", b.ev_used,
        b.ev_unread, kPushLines + 11);
  finish(b);
}

// An Upgrade that the socket sends while a SnpInv of its line is open must
// leave as RdOwn and complete with GRANT_M and the data of DataM. The line is
// held in S after a read that a push served, after a plain read, or is an
// unread pushed line in the buffer. The SnpInv of the line waits behind 0 to
// 4 SnpInvs of other shared lines, the socket port holds the snoops back for
// a few cycles, and the socket takes each one 2 cycles after its transfer
// and answers SNP_I 4 cycles later. The Upgrade is offered in every cycle
// from the SnpInv's transfer to the close of the SnpInv (the transfer of the
// socket's answer, or for an unread push the SnpRsp).
//
// An Upgrade taken in the SnpInv's own cycle counts as taken before it, so
// it needs RdOwn only if it is still unsent at the check. After a served
// read it is, because it waits behind the read until the home's DataS, which
// comes after the SnpInv has closed. After a plain read either opcode may
// leave. On an unread push it either takes the line as an ordinary Upgrade
// hit, and CompUpgrade completes it with the pushed data, or leaves as RdOwn
// and drops the line.
enum UpgradeLine { kServedRead, kSharedLine, kUnreadPush };

struct WindowRun {
  int64_t offset = -1;  // Upgrade taken this many cycles after the SnpInv
  int64_t window = -1;  // SnpInv open this many cycles after its transfer
  bool converted = false;
};

static WindowRun upgrade_window_run(Bench &b, UpgradeLine kind, int ahead, int offset) {
  WindowRun run;
  b.reset();
  b.auto_snoop = false;
  b.snp_take_delay = 2;
  const int read_tag = 60, upgrade_tag = 61, push_tag = 0x70, read_aux = 0x71, upgrade_aux = 0x72;
  const int snoop_tag = 0x90, hold = 4, answer_lag = 4;
  uint64_t x = remote_line();
  std::vector<uint64_t> others;
  while (int(others.size()) < ahead) {
    uint64_t l = remote_line_besides(x);
    bool fresh = true;
    for (uint64_t o : others) fresh = fresh && o != l;
    if (fresh) others.push_back(l);
  }
  Line pushed = random_line(), stale = random_line(), written = random_line();

  // The socket holds X in S, or the buffer holds an unread push of X
  if (kind == kServedRead) {
    b.request(SREQ_RD_SHARED, read_tag, x);
    b.run_until([&] { return b.find_req(x) != nullptr; });
    b.push(push_tag, x, pushed);
    b.run_until([&] { return b.find_rsp(OP_PUSH_ACK, x) != nullptr; });
    const Out *a = b.find_rsp(OP_PUSH_ACK, x);
    CHECK(a && a->flags == (FLAG_KEPT | FLAG_LATE), "PushAck flags %d, push did not serve the read",
          a ? a->flags : -1);
    CHECK(b.grants.count(read_tag) && b.grants[read_tag].op == MRSP_GRANT_S && b.grants[read_tag].beats == 2 &&
              b.grants[read_tag].data == pushed,
          "read not served from the push");
  } else if (kind == kSharedLine) {
    b.request(SREQ_RD_SHARED, read_tag, x);
    b.run_until([&] { return b.find_req(x) != nullptr; });
    b.home_dat(OP_DATA_S, read_tag, read_aux, home_of(x), stale, 2);
    b.run_until([&] { return b.find_rsp(OP_COMP_ACK, x) != nullptr; });
    CHECK(b.grants.count(read_tag) && b.grants[read_tag].op == MRSP_GRANT_S && b.grants[read_tag].data == stale,
          "read of X not completed");
  } else {
    push_kept(b, push_tag, x, pushed);
  }
  b.run(10);

  // Snoops, then the Upgrade at its offset
  uint64_t presented = 0, snoop_in = 0, upgrade_in = 0, answer_in = 0, closed = 0;
  int x_slot = -1;
  b.on_home_snoop_taken = [&](const Msg &m) {
    if (m.addr == x) snoop_in = b.cyc;
  };
  b.on_req_taken = [&](const Bench::Req &r) {
    if (r.tag == upgrade_tag) upgrade_in = b.cyc;
  };
  b.on_snoop = [&](const Out &o) {
    if (o.addr == x) x_slot = o.tag;
    b.snoop_due.push_back({b.cyc + b.snp_take_delay + answer_lag, {o.tag, SRSP_SNP_I}});
  };
  b.on_answer_taken = [&](int, int slot) {
    if (slot == x_slot) answer_in = b.cyc;
  };
  b.snp_hold = true;
  for (int i = 0; i < ahead; i++) b.home_snoop(OP_SNP_INV, 0x80 + i, others[i]);
  b.home_snoop(OP_SNP_INV, snoop_tag, x);
  auto x_answered = [&]() -> const Out * {
    for (const Out &o : b.mrsp_home)
      if (o.op == OP_SNP_RSP && o.tag == snoop_tag) return &o;
    return nullptr;
  };
  bool offered = false;
  for (int c = 0; c < 600; c++) {
    if (!presented && !b.hsnp.empty() && b.hsnp.front().addr == x) presented = b.cyc;
    if (presented && !offered && b.cyc == presented + offset) {
      b.request(SREQ_UPGRADE, upgrade_tag, x);
      offered = true;
    }
    if (presented && b.cyc >= presented + hold) b.snp_hold = false;
    if (upgrade_in && x_answered()) break;
    b.tick();
  }
  const Out *x_rsp = x_answered();
  CHECK(snoop_in && upgrade_in && x_rsp, "SnpInv of X taken %d, Upgrade taken %d, SnpRsp %d at offset %d",
        snoop_in > 0, upgrade_in > 0, x_rsp != nullptr, offset);
  if (!snoop_in || !upgrade_in || !x_rsp) return run;
  if (kind != kUnreadPush) CHECK(x_slot >= 0, "SnpInv of X never reached the socket at offset %d", offset);
  closed = x_slot >= 0 ? answer_in : x_rsp->cyc;
  CHECK(closed >= snoop_in, "SnpInv of X closed before its transfer");
  run.offset = int64_t(upgrade_in) - int64_t(snoop_in);
  run.window = int64_t(closed) - int64_t(snoop_in);
  CHECK(run.offset >= 0 && run.offset <= run.window,
        "Upgrade taken %lld cycles after the SnpInv of X, outside its open window of %lld cycles",
        (long long)run.offset, (long long)run.window);

  // The home's DataS for the served read, ordered after the SnpInv
  if (kind == kServedRead) {
    b.home_dat(OP_DATA_S, read_tag, read_aux, home_of(x), stale, 3);
    bool acked = b.run_until([&] { return b.find_rsp(OP_COMP_ACK, x) != nullptr; }, 300);
    CHECK(acked, "no CompAck for the DataS of the served read");
  }

  // The Upgrade toward the home
  const Out *sent = nullptr;
  b.run_until([&] {
    for (const Out &o : b.mreq)
      if (o.tag == upgrade_tag) sent = &o;
    return sent != nullptr;
  }, 300);
  CHECK(sent, "Upgrade never left the tracker");
  if (!sent) return run;
  int sent_op = sent->op;
  run.converted = sent_op == OP_RD_OWN;
  // A SnpInv of an unread push that the tracker answers alone closes at its
  // check, which the ports do not show, so no later Upgrade is held to it
  const bool with_snoop = run.offset == 0;
  const bool must_convert = with_snoop ? kind == kServedRead : (kind != kUnreadPush || x_slot >= 0);
  CHECK(!must_convert || sent_op == OP_RD_OWN,
        "Upgrade taken %lld cycles after the SnpInv of X (open for %lld) left as %s, RdOwn expected",
        (long long)run.offset, (long long)run.window, sent_op == OP_UPGRADE ? "Upgrade" : "other");
  CHECK(sent_op == OP_RD_OWN || sent_op == OP_UPGRADE, "Upgrade left as op %d", sent_op);
  const bool take = kind == kUnreadPush && with_snoop && sent_op == OP_UPGRADE;

  // A home that lists the socket again after the served read's DataS
  // answers an Upgrade with CompUpgrade, and otherwise with DataM. An
  // Upgrade hit gets CompUpgrade too.
  if (sent_op == OP_UPGRADE && (kind == kServedRead || take))
    b.comp_upgrade(upgrade_tag, upgrade_aux, home_of(x), 4);
  else
    b.home_dat(OP_DATA_M, upgrade_tag, upgrade_aux, home_of(x), written, 4);
  bool completed = b.run_until([&] {
    if (!b.grants.count(upgrade_tag) || b.grants[upgrade_tag].op < 0) return false;
    return b.grants[upgrade_tag].op != MRSP_GRANT_M || b.grants[upgrade_tag].beats == 2;
  }, 300);
  CHECK(completed, "Upgrade not completed at the socket");
  b.run(30);

  // Socket side
  if (completed) {
    const SockGrant &g = b.grants[upgrade_tag];
    const Line &expected = take ? pushed : written;
    CHECK(g.op == MRSP_GRANT_M && g.beats == 2 && g.data == expected,
          "socket got %s with %d beats%s for the Upgrade taken %lld cycles after the SnpInv, GRANT_M with "
          "the data of %s expected",
          g.op == MRSP_UPGRADE_DONE ? "UPGRADE_DONE" : g.op == MRSP_GRANT_M ? "GRANT_M" : "another completion",
          g.beats, g.beats == 2 && g.data == pushed ? " of the pushed line" : "", (long long)run.offset,
          take ? "the pushed line" : "DataM");
  }
  int reads_done = 0, upgrades_done = 0;
  for (auto &t : b.done_tags) {
    reads_done += t.first == read_tag;
    upgrades_done += t.first == upgrade_tag;
  }
  const int reads_expected = kind == kUnreadPush ? 0 : 1;
  CHECK(reads_done == reads_expected && upgrades_done == 1 && int(b.done_tags.size()) == reads_expected + 1,
        "%zu completions at the socket (%d of the read, %d of the Upgrade)", b.done_tags.size(), reads_done,
        upgrades_done);
  if (reads_expected) CHECK(b.grants[read_tag].beats == 2, "read delivered with %d beats", b.grants[read_tag].beats);

  // Home side
  const Out *upgrade_ack = nullptr;
  for (const Out &o : b.mrsp_home)
    if (o.op == OP_COMP_ACK && o.tag == upgrade_aux) upgrade_ack = &o;
  CHECK(upgrade_ack != nullptr, "no CompAck for the Upgrade's answer");
  for (int i = 0; i < ahead; i++) {
    const Out *r = b.find_rsp(OP_SNP_RSP, others[i]);
    CHECK(r && r->flags == 0 && b.count_snoops(others[i]) == 1, "SnpInv of a line ahead: flags %d, %d snoops",
          r ? r->flags : -1, b.count_snoops(others[i]));
  }
  if (kind == kUnreadPush) {
    CHECK(!(x_rsp->flags & (FLAG_SHARED | FLAG_PUSH_USED)), "SnpRsp of X flags %d", x_rsp->flags);
    // An Upgrade hit takes the line out of the buffer before the check. Any
    // later Upgrade sent as such was allocated after the check, which found
    // the unread line still there.
    if (take)
      CHECK(x_rsp->flags == 0, "SnpRsp of X flags %d after the Upgrade took the line", x_rsp->flags);
    else if (sent_op == OP_UPGRADE)
      CHECK(x_rsp->flags == FLAG_PUSHED, "SnpRsp of X flags %d", x_rsp->flags);
    CHECK(b.count_snoops(x) <= 1, "X snooped %d times", b.count_snoops(x));
  } else {
    CHECK(x_rsp->flags == 0, "SnpRsp of X flags %d, 0 expected", x_rsp->flags);
    CHECK(b.count_snoops(x) == 1, "X snooped %d times at the socket", b.count_snoops(x));
  }
  const size_t reqs = kind == kUnreadPush ? 1 : 2;
  const size_t rsps = size_t(ahead) + (kind == kServedRead ? 4 : 3);
  CHECK(b.mreq.size() == reqs && b.mrsp_home.size() == rsps && b.mdat_home.empty(),
        "%zu requests, %zu responses and %zu data messages toward the homes, %zu, %zu and 0 expected",
        b.mreq.size(), b.mrsp_home.size(), b.mdat_home.size(), reqs, rsps);
  const long used = kind == kServedRead || take ? 1 : 0, unread = kind == kUnreadPush && !take ? 1 : 0;
  CHECK(b.ev_used == used && b.ev_unread == unread, "push counts used %ld unread %ld, %ld and %ld expected",
        b.ev_used, b.ev_unread, used, unread);
  finish(b);
  b.on_home_snoop_taken = nullptr;
  b.on_req_taken = nullptr;
  b.on_answer_taken = nullptr;
  b.on_snoop = nullptr;
  return run;
}

static void test_upgrade_open_snpinv(Bench &b, UpgradeLine kind) {
  static const char *names[] = {"Upgrade beside an open SnpInv after a served read",
                                "Upgrade beside an open SnpInv of a shared line",
                                "Upgrade of an unread push beside an open SnpInv"};
  test_name = names[kind];
  for (int ahead = 0; ahead <= 4; ahead++) {
    std::set<int64_t> covered;
    int runs = 0, converted = 0;
    int64_t window = -1;
    for (int offset = 0; offset <= 80; offset++) {
      WindowRun run = upgrade_window_run(b, kind, ahead, offset);
      if (run.window < 0) break;
      runs++;
      converted += run.converted;
      covered.insert(run.offset);
      window = run.window;
      if (offset >= run.window) break;
    }
    int64_t missing = 0;
    for (int64_t k = 0; k <= window; k++) missing += !covered.count(k);
    CHECK(window >= 0 && missing == 0, "%lld offsets of the %lld-cycle window with %d SnpInvs ahead not covered",
          (long long)missing, (long long)window, ahead);
    std::printf("  %d SnpInvs ahead: window of %lld cycles, %d Upgrades, %d left as RdOwn\n", ahead,
                (long long)window, runs, converted);
  }
}

// Random push traffic: a home model that serialises each line, a socket that
// caches lines, and the rule that a socket's shared copy always matches the
// home's value
struct HomeLine {
  Line value;
  bool busy = false;
  bool present = false;  // in our presence bit
  bool owner = false;
  bool pushed_live = false;
  std::deque<std::function<void()>> queue;
};

static void test_random(Bench &b, int cycles, int line_count, int push_percent) {
  test_name = line_count > kPushLines ? "random push traffic, many lines" : "random push traffic";
  b.reset();
  b.stall = 15;
  b.check_conversion = true;
  std::vector<uint64_t> lines;
  std::map<uint64_t, HomeLine> home;
  while (lines.size() < size_t(line_count)) {
    uint64_t l = remote_line();
    if (!home.count(l)) {
      home[l];
      lines.push_back(l);
    }
  }
  for (uint64_t l : lines) home[l].value = random_line();
  enum { I, S, M };
  std::map<uint64_t, int> cache;
  std::map<uint64_t, Line> cache_data;
  std::map<uint64_t, int> sock_busy;  // line to tag of the socket's request
  std::map<int, uint64_t> tag_line;
  std::map<int, int> tag_op;
  std::map<int, std::function<void(const Out &)>> wait_rsp;  // home tag to handler
  int next_htag = 0;
  long pushes = 0, kept = 0, dropped = 0, served = 0, hits = 0, upgrade_hits = 0, snoops = 0, pushed_flags = 0;
  long most_live = 0;            // most lines kept since their last SnpInv at once
  std::set<int> tag_sent;        // socket tags whose request reached the home
  std::set<int> tag_upgraded;    // socket tags answered with CompUpgrade
  std::set<uint64_t> push_open;  // lines with a PushData not yet acknowledged
  std::set<uint64_t> served_lines;  // lines whose open push served a read
  long late_acks = 0;

  auto new_htag = [&] {
    for (;;) {
      int t = next_htag++ & 0xff;
      if (!wait_rsp.count(t)) return t;
    }
  };
  std::function<void(uint64_t)> next_on_line = [&](uint64_t l) {
    HomeLine &h = home[l];
    h.busy = false;
    if (!h.queue.empty()) {
      auto f = h.queue.front();
      h.queue.pop_front();
      h.busy = true;
      f();
    }
  };
  auto start = [&](uint64_t l, std::function<void()> f) {
    HomeLine &h = home[l];
    if (h.busy) {
      h.queue.push_back(f);
    } else {
      h.busy = true;
      f();
    }
  };

  // Home side: requests
  b.on_home_req = [&](const Out &o) {
    tag_sent.insert(o.tag);
    uint64_t l = o.addr;
    int tag = o.tag, op = o.op;
    start(l, [&, l, tag, op] {
      HomeLine &h = home[l];
      int aux = new_htag();
      uint64_t delay = 3 + rng() % 20;
      if (op == OP_UPGRADE && h.present) {
        b.comp_upgrade(tag, aux, home_of(l), delay);
        tag_upgraded.insert(tag);
      } else {
        b.home_dat(op == OP_RD_SHARED ? OP_DATA_S : OP_DATA_M, tag, aux, home_of(l), h.value, delay);
      }
      wait_rsp[aux] = [&, l, op](const Out &a) {
        CHECK(a.op == OP_COMP_ACK, "home expected CompAck, got op %d", a.op);
        HomeLine &hh = home[l];
        hh.present = true;
        hh.owner = op != OP_RD_SHARED;
        next_on_line(l);
      };
    });
  };
  // Home side: WriteBack and snoop data
  std::map<int, std::function<void(const Out &)>> wait_dat;
  b.on_home_dat = [&](const Out &o) {
    if (o.op == OP_WRITE_BACK) {
      uint64_t l = o.addr;
      int tag = o.tag;
      Line d = o.data;
      start(l, [&, l, tag, d] {
        HomeLine &h = home[l];
        if (h.owner) {
          h.value = d;
          h.owner = false;
          h.present = false;
        }
        b.home_rsp(OP_WB_ACK, tag, l, 3 + rng() % 10);
        next_on_line(l);
      });
    } else {
      CHECK(o.op == OP_SNP_RSP_DATA && wait_dat.count(o.tag), "unexpected data message op %d", o.op);
      if (wait_dat.count(o.tag)) {
        auto f = wait_dat[o.tag];
        wait_dat.erase(o.tag);
        wait_rsp.erase(o.tag);
        f(o);
      }
    }
  };
  b.on_home_rsp = [&](const Out &o) {
    CHECK(wait_rsp.count(o.tag), "home got op %d for tag %d with nothing waiting", o.op, o.tag);
    if (!wait_rsp.count(o.tag)) return;
    auto f = wait_rsp[o.tag];
    wait_rsp.erase(o.tag);
    wait_dat.erase(o.tag);
    f(o);
  };

  // Another socket writes the line: invalidate our copies, then change it
  auto remote_write = [&](uint64_t l) {
    start(l, [&, l] {
      HomeLine &h = home[l];
      if (!h.present && !h.owner) {
        h.value = random_line();
        next_on_line(l);
        return;
      }
      int t = new_htag();
      snoops++;
      auto done = [&, l](const Out &a) {
        HomeLine &hh = home[l];
        if (a.op == OP_SNP_RSP_DATA) hh.value = a.data;
        if (a.flags & FLAG_PUSHED) {
          pushed_flags++;
          CHECK(hh.pushed_live, "PUSHED for line %llx that holds no kept push", (unsigned long long)l);
        }
        CHECK(cache[l] == I, "socket still holds line %llx after SnpInv was answered", (unsigned long long)l);
        hh.present = hh.owner = hh.pushed_live = false;
        hh.value = random_line();
        next_on_line(l);
      };
      wait_rsp[t] = done;
      wait_dat[t] = done;
      b.home_snoop(OP_SNP_INV, t, l);
    });
  };
  // The home pushes the line to us
  auto push_line = [&](uint64_t l) {
    start(l, [&, l] {
      HomeLine &h = home[l];
      if (h.present || h.owner) {
        next_on_line(l);
        return;
      }
      int t = new_htag();
      pushes++;
      b.push(t, l, h.value, 2);
      push_open.insert(l);
      wait_rsp[t] = [&, l](const Out &a) {
        push_open.erase(l);
        CHECK(a.op == OP_PUSH_ACK, "home expected PushAck, got op %d", a.op);
        HomeLine &hh = home[l];
        bool late = a.flags & FLAG_LATE;
        bool was_served = served_lines.erase(l) > 0;
        CHECK(late == was_served, "PushAck for line %llx with LATE %d, but the push served a read: %d",
              (unsigned long long)l, late, was_served);
        CHECK(!late || (a.flags & FLAG_KEPT), "PushAck for line %llx with LATE and without KEPT",
              (unsigned long long)l);
        if (a.flags & FLAG_KEPT) {
          kept++;
          late_acks += late;
          hh.present = true;
          // A push that served a read never enters the push buffer
          hh.pushed_live = !late;
        } else {
          dropped++;
        }
        next_on_line(l);
      };
    });
  };

  // Socket side: dirty data goes with the answer
  b.auto_snoop = false;
  b.on_snoop = [&](const Out &o) {
    int st = cache[o.addr];
    bool inv = o.op == MSNP_INV;
    if (st == M) {
      cache[o.addr] = inv ? I : S;
      b.snoop_data(o.tag, inv ? SRSP_SNP_I_DATA : SRSP_SNP_S_DATA, cache_data[o.addr]);
      return;
    }
    if (inv) cache[o.addr] = I;
    int ans = (!inv && st == S) ? SRSP_SNP_S : SRSP_SNP_I;
    b.snoop_due.push_back({b.cyc + 2 + rng() % 6, {o.tag, ans}});
  };

  b.on_grant_done = [&](int tag) {
    SockGrant &g = b.grants[tag];
    uint64_t l = tag_line[tag];
    int op = tag_op[tag];
    CHECK(g.addr == l, "completion address for tag %d", tag);
    if (op == SREQ_RD_SHARED) {
      CHECK(g.op == MRSP_GRANT_S, "RdShared completed with %d", g.op);
      // While a push of the line is open the home holds the line, so a
      // read that completes then was served by the push, sent or not
      if (push_open.count(l)) {
        served++;
        served_lines.insert(l);
      } else if (!tag_sent.count(tag)) {
        hits++;
      }
      CHECK(g.data == home[l].value, "read data of line %llx is not the current value", (unsigned long long)l);
      cache[l] = S;
      cache_data[l] = g.data;
    } else if (op == SREQ_RD_OWN) {
      CHECK(g.op == MRSP_GRANT_M, "RdOwn completed with %d", g.op);
      CHECK(g.data == home[l].value, "RdOwn data of line %llx is not the current value", (unsigned long long)l);
      cache[l] = M;
      cache_data[l] = random_line();
    } else if (op == SREQ_UPGRADE) {
      if (g.op == MRSP_UPGRADE_DONE) {
        CHECK(cache[l] == S, "UPGRADE_DONE for line %llx that the socket no longer holds", (unsigned long long)l);
      } else {
        CHECK(g.op == MRSP_GRANT_M, "Upgrade completed with %d", g.op);
        if (tag_upgraded.count(tag)) upgrade_hits++;
        CHECK(g.data == home[l].value, "Upgrade data of line %llx", (unsigned long long)l);
      }
      cache[l] = M;
      cache_data[l] = random_line();
    } else {
      CHECK(g.op == MRSP_WB_DONE, "WriteBack completed with %d", g.op);
    }
    sock_busy.erase(l);
    tag_sent.erase(tag);
    tag_upgraded.erase(tag);
    tag_line.erase(tag);
    b.grants.erase(tag);
  };

  for (int c = 0; c < cycles; c++) {
    if (chance(12)) {
      uint64_t l = lines[rng() % lines.size()];
      int tag = int(rng() % kEntries);
      if (!sock_busy.count(l) && !tag_line.count(tag) && !b.grants.count(tag)) {
        int st = cache[l];
        int op;
        if (st == M) {
          op = SREQ_WRITE_BACK;
        } else if (st == S) {
          op = chance(60) ? SREQ_UPGRADE : SREQ_RD_SHARED;
        } else {
          op = chance(80) ? SREQ_RD_SHARED : SREQ_RD_OWN;
        }
        if (op == SREQ_RD_SHARED && st == S) op = -1;
        if (op >= 0) {
          sock_busy[l] = tag;
          tag_line[tag] = l;
          tag_op[tag] = op;
          if (op == SREQ_WRITE_BACK) {
            b.write_back(tag, l, cache_data[l]);
            cache[l] = I;
          } else {
            b.request(op, tag, l);
          }
        }
      }
    }
    // The socket drops a shared copy silently now and then
    if (chance(1)) {
      uint64_t l = lines[rng() % lines.size()];
      if (cache[l] == S && !sock_busy.count(l)) cache[l] = I;
    }
    if (chance(push_percent)) push_line(lines[rng() % lines.size()]);
    if (chance(2)) remote_write(lines[rng() % lines.size()]);
    b.tick();
    long live = 0;
    for (uint64_t l : lines) live += home[l].pushed_live;
    if (live > most_live) most_live = live;
    // A shared copy at the socket always holds the home's value
    for (uint64_t l : lines)
      if (cache[l] == S && !home[l].owner) {
        CHECK(cache_data[l] == home[l].value, "socket holds a stale copy of line %llx", (unsigned long long)l);
        if (cache_data[l] != home[l].value) cache[l] = I;
      }
    if (errors - case_first_error >= 30) break;
  }
  // Drain, then invalidate every line so that no push is left in the buffer
  b.stall = 0;
  b.run(500);
  for (uint64_t l : lines) remote_write(l);
  b.run(2000);
  bool idle = b.drain(5000);
  CHECK(idle, "not idle after the random run");
  for (uint64_t l : lines) CHECK(!home[l].busy, "home line %llx still busy", (unsigned long long)l);
  CHECK(tag_line.empty(), "%zu socket requests never completed", tag_line.size());
  CHECK(b.ev_used + b.ev_unread == pushes, "pushes issued %ld, used %ld + unread %ld", pushes, b.ev_used,
        b.ev_unread);
  CHECK(kept > 0 && dropped > 0 && hits > 0 && served > 0 && pushed_flags > 0, "random run exercised too little");
  CHECK(late_acks == served, "%ld PushAcks with LATE for %ld reads served by a push", late_acks, served);
  std::printf("  random: %ld pushes, %ld kept, %ld dropped, %ld used, %ld unread, %ld SnpInv, %ld PUSHED answers\n",
              pushes, kept, dropped, b.ev_used, b.ev_unread, snoops, pushed_flags);
  std::printf("  random: %ld reads from the push buffer, %ld reads served by a push (%ld PushAcks with LATE), %ld "
              "Upgrades with pushed data\n",
              hits, served, late_acks, upgrade_hits);
  std::printf("  random: at most %ld lines kept since their last SnpInv at once\n", most_live);
  b.on_home_req = nullptr;
  b.on_home_dat = nullptr;
  b.on_home_rsp = nullptr;
  b.on_snoop = nullptr;
  b.on_grant_done = nullptr;
  b.snoop_answer = nullptr;
  b.check_conversion = false;
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int cycles = 40000;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 7, nullptr, 0);
    if (arg.rfind("--cycles=", 0) == 0) cycles = std::atoi(arg.c_str() + 9);
    if (arg.rfind("--maxerr=", 0) == 0) max_errors = std::atoi(arg.c_str() + 9);
  }
  rng.seed(seed);
  Bench b;
  struct Case {
    const char *name;
    std::function<void()> run;
  };
  std::vector<Case> cases = {
      {"keep and hit", [&] { test_keep_hit(b); }},
      {"snoops of unread pushes", [&] { test_unread_snoops(b); }},
      {"drop with own RdOwn, Upgrade, WriteBack", [&] { test_drop(b); }},
      {"push during own RdShared", [&] { test_push_during_read(b); }},
      {"ErrRsp to a read served by a push", [&] { test_push_read_error(b); }},
      {"WriteBack on the tag of a served read", [&] { test_push_read_writeback(b); }},
      {"served DataS beside a read of its bank", [&] { test_served_grant_bank(b); }},
      {"snoop beats before the answer", [&] { test_snoop_beats_first(b); }},
      {"LATE only on a push that served a read", [&] { test_late_flag(b); }},
      {"hit against SnpInv (DR2)", [&] { test_hit_snoop(b); }},
      {"hit against SnpInv, swept", [&] { test_hit_snoop_race(b); }},
      {"Upgrade hit (DR3)", [&] { test_upgrade_hit(b); }},
      {"RdOwn on a pushed line", [&] { test_rdown(b); }},
      {"full push buffer", [&] { test_full(b); }},
      {"data intake rate", [&] { test_data_rate(b); }},
      {"random push traffic", [&] { test_random(b, cycles, 12, 3); }},
      {"random push traffic, many lines", [&] { test_random(b, cycles, 96, 30); }},
      {"Upgrade beside a SnpInv, served read", [&] { test_upgrade_open_snpinv(b, kServedRead); }},
      {"Upgrade beside a SnpInv, shared line", [&] { test_upgrade_open_snpinv(b, kSharedLine); }},
      {"Upgrade beside a SnpInv, unread push", [&] { test_upgrade_open_snpinv(b, kUnreadPush); }},
  };
  for (Case &c : cases) {
    int before = errors;
    case_first_error = errors;
    c.run();
    std::printf("%-42s %s\n", c.name, errors == before ? "pass" : "FAIL");
  }
  std::printf("rt_push seed %llu\n", (unsigned long long)seed);
  if (errors) {
    std::printf("FAIL: %d mismatches\n", errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
