// Home tracker and directory testbench
#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_ht_top.h"
#include "../../coverage/write_coverage.h"

#ifdef GLC_PNR_SIZE
const int kHtEntries = 64;
const int kSetBits = 8;
const int kRtTags = 64;
const int kRsvSock = 4, kRsvPush = 4, kRsvEvict = 4, kShared = 24;
#else
const int kHtEntries = 256;
const int kSetBits = 11;
const int kRtTags = 256;
const int kRsvSock = 12, kRsvPush = 8, kRsvEvict = 8, kShared = 144;
#endif
const int kSockets = 8;
const int kWays = 16;

// Link opcodes
enum { REQ_RD_SHARED = 0, REQ_RD_OWN = 1, REQ_UPGRADE = 2, REQ_WRITE_BACK = 3 };
enum { SNP_SHARED = 0, SNP_INV = 1 };
enum { RSP_SNP_RSP = 0, RSP_COMP_ACK = 1, RSP_PUSH_ACK = 2, RSP_COMP_UPGRADE = 3 };
enum { RSP_WB_ACK = 4, RSP_RETRY = 5, RSP_CREDIT_GRANT = 6, RSP_ERR_RSP = 7 };
enum { DAT_DATA_S = 0, DAT_DATA_M = 1, DAT_SNP_RSP_DATA = 2, DAT_WRITE_BACK = 3, DAT_PUSH_DATA = 4 };
enum { FLAG_SHARED = 1, FLAG_PUSH_USED = 2, FLAG_PUSHED = 4, FLAG_KEPT = 1, FLAG_LATE = 2 };
enum { RPT_ISSUED = 0, RPT_USED = 1, RPT_UNUSED = 2, RPT_DROPPED = 3, RPT_LATE = 4, RPT_CANCELLED = 5,
       RPT_SERVED_LATE = 6, RPT_KINDS = 7 };
static const char *kRptName[RPT_KINDS] = {"ISSUED", "USED", "UNUSED", "DROPPED", "LATE", "CANCELLED", "SERVED_LATE"};
enum { DIR_UPD_CLEAR = 0, DIR_UPD_CONF_UP = 1, DIR_UPD_CONF_DOWN = 2 };
enum { KIND_RD_SHARED = 0, KIND_RD_OWN = 1, KIND_UPGRADE = 2, KIND_WRITE_BACK = 3, KIND_CONSULT_OWN = 5, KIND_PUSH = 6 };

// Socket encodings
enum { CON_SHARED = 0, CON_OWN = 1 };
enum { MREQ_RD_SHARED = 0, MREQ_RD_OWN = 1, MREQ_WR = 2 };
enum { SRSP_MEM_WR_DONE = 4, SRSP_MEM_RD_DONE = 5 };
enum { SDAT_MEM = 2 };
enum { MRSP_CONSULT_DONE = 5, MRSP_CONSULT_DATA = 6, MRSP_CONSULT_ERROR = 7 };
enum { MDAT_CONSULT = 1, MDAT_MEM_WR = 2 };

static const char *kReqName[4] = {"RdShared", "RdOwn", "Upgrade", "WriteBack"};

static Vtb_ht_top *top;
static std::mt19937_64 rng;
static uint64_t cycle = 0;
static int errors = 0;
static uint64_t run_seed = 1;
static int max_errors = 40;
static uint64_t trace_line = ~0ull;
static uint64_t taken_before_retry_message = 0;

// Message log, printed for one line as it happens and kept for every line
// in a ring that is dumped when a phase does not drain
static std::deque<std::string> recent;

#define TRACE(line, ...)                                                        \
  do {                                                                          \
    char text_[200];                                                            \
    int used_ = std::snprintf(text_, sizeof text_, "  %llu %09llx: ", (unsigned long long)cycle, \
                              (unsigned long long)(line));                      \
    std::snprintf(text_ + used_, sizeof text_ - used_, __VA_ARGS__);            \
    if ((line) == trace_line) std::printf("%s\n", text_);                       \
    recent.push_back(text_);                                                    \
    if (recent.size() > 60) recent.pop_front();                                 \
  } while (0)
static int home_id = 0;
static int half = 0;

#define CHECK(cond, ...)                                         \
  do {                                                           \
    if (!(cond)) {                                               \
      if (errors < 40) {                                         \
        std::printf("ERROR cycle %llu: ", (unsigned long long)cycle); \
        std::printf(__VA_ARGS__);                                \
        std::printf("\n");                                       \
      }                                                          \
      errors++;                                                  \
    }                                                            \
  } while (0)

static bool chance(int percent) { return int(rng() % 100) < percent; }
static int pick(int lo, int hi) { return lo + int(rng() % uint64_t(hi - lo + 1)); }

// Line data: the stamp in the first two words, the rest derived from it
using Line = std::array<uint32_t, 16>;

static uint32_t mix32(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return uint32_t(x);
}

static Line line_of(uint64_t stamp) {
  Line data;
  data[0] = uint32_t(stamp);
  data[1] = uint32_t(stamp >> 32);
  for (int i = 2; i < 16; i++) data[i] = mix32(stamp * 16 + i);
  return data;
}

static uint64_t stamp_of(const Line &data) { return data[0] | uint64_t(data[1]) << 32; }
static bool well_formed(const Line &data) { return line_of(stamp_of(data)) == data; }

static uint64_t next_stamp = 1ull << 40;
static uint64_t new_stamp() { return next_stamp++; }

// Addresses
static int parity(uint64_t addr) { return __builtin_popcountll(addr) & 1; }
static int home_of(uint64_t line) { return int(line >> 31) & 7; }
static uint64_t set_of(uint64_t line) { return (line >> 1) & ((1ull << kSetBits) - 1); }

static uint64_t make_addr(int home, uint64_t tag, uint64_t set) {
  uint64_t addr = (uint64_t(home) << 31) | (tag << (kSetBits + 1)) | (set << 1);
  addr &= (1ull << 34) - 1;
  if (parity(addr) != half) addr ^= 1;
  return addr;
}

static uint64_t random_line(int home) {
  uint64_t tag = rng() & ((1ull << (30 - kSetBits)) - 1);
  return make_addr(home, tag, rng() & ((1ull << kSetBits) - 1));
}

// Statistics
struct Stats {
  uint64_t requests[4] = {};
  uint64_t consults[2] = {};
  uint64_t grants_s = 0, grants_m = 0, comp_upgrades = 0, wb_acks = 0, stale_wbs = 0;
  uint64_t upgrade_lost = 0, upgrade_datam_with_copy = 0;
  uint64_t retries = 0, retries_sent = 0, credit_grants = 0, retry_events = 0, remote_read_events = 0;
  uint64_t grants_taken_by_other = 0;  // resends retried because a later request of the socket took the entry
  uint64_t snoops[2] = {}, snoop_data = 0;
  uint64_t mreq[3] = {};
  uint64_t consult_data = 0;
  uint64_t lookups = 0, victims = 0, victims_dirty = 0, victim_snoops = 0, dir_waits = 0;
  uint64_t demotes = 0, demote_held = 0, demote_held_free = 0, demote_loaded = 0, behind_alloc = 0,
           behind_alloc_full = 0;
  uint64_t errors_seen = 0;
  uint64_t max_latency = 0;
  uint64_t max_consult = 0;
  uint64_t pushes_taken = 0, push_data = 0, push_acks_kept = 0, push_acks_dropped = 0, push_acks_late = 0;
  uint64_t rpt[RPT_KINDS] = {};
  uint64_t served_late_met = 0;  // SERVED_LATE events registered beside another source's event
  uint64_t ev_push_issued = 0, arms = 0, kills = 0, push_served_read = 0;
};
static Stats stats;

// Messages between the home tracker and the network
struct Msg {
  int sock = 0;
  int op = 0;
  int tag = 0;
  uint64_t addr = 0;
  int flags = 0;
  Line data{};
  uint64_t due = 0;
  uint64_t sent = 0;
  bool resend = false;
};

enum { CLS_REQ = 0, CLS_RSP = 1, CLS_DAT = 2 };
enum { OUT_SNP = 0, OUT_RSP = 1, OUT_DAT = 2 };

// Knobs of the running phase
struct Knobs {
  bool traffic = false;
  std::vector<int> sources;
  std::vector<uint64_t> lines;
  int req_percent = 5;
  int consult_percent = 3;
  int max_out = 6;
  int drop_percent = 10;
  int write_percent = 40;
  int own_percent = 40;
  int wb_percent = 40;
  int local_write_percent = 5;
  int ready_percent = 70;
  int valid_percent = 80;
  int net_delay = 12;
  int answer_delay = 20;
  int ack_min = 1, ack_delay = 20;
  int mem_min = 4, mem_max = 60;
  int snoop_keep_percent = 50;
  int push_keep_percent = 80;
  int push_use_percent = 30;
  int push_ack_min = 1, push_ack_delay = 20;
  int arm_delay_min = 64, arm_delay_max = 400;
  int stray_push_percent = 0;
  bool arm_pushes = false;
};
static Knobs knobs;

// Cache model
enum State { I = 0, S = 1, M = 2 };
static const char *kStateName[3] = {"I", "S", "M"};

struct CacheLine {
  State state = I;
  uint64_t stamp = 0;
  bool pushed = false;
  bool used = false;
};

struct Request {
  int op = 0;
  uint64_t line = 0;
  uint64_t first = 0;
  bool retried = false;
  bool resend = false;
  uint64_t grant_sent = 0;
  uint64_t retry_taken = 0;
  uint64_t retry_sent = 0;
  uint64_t wb_stamp = 0;
  bool wb_snooped = false;
  bool wb_acked = false;
  bool expect_err = false;
};

struct Remote {
  std::map<uint64_t, CacheLine> cache;
  std::map<int, Request> out;
  std::map<uint64_t, int> line_tag;
  std::deque<int> retried;
  std::vector<int> free_tags;
  std::set<uint64_t> snooping;
  std::map<uint64_t, uint64_t> acking;  // line to the cycle its CompAck is sent
  std::vector<std::pair<uint64_t, int>> accepted;  // taken by the allocation stage: cycle, tag
};
static Remote remotes[kSockets];

// The on-die home of socket H
struct Consult {
  int op = 0;
  uint64_t line = 0;
  uint64_t issued = 0;
  bool rsp = false;
  int rsp_op = 0;
  int beats = 0;
  Line data{};
  bool finished = false;
};

struct MemReq {
  int op = 0;
  uint64_t line = 0;
  bool req_in = false;
  int beats = 0;
  Line data{};
  bool rsp_taken = false;
  int beats_taken = 0;
  uint64_t accepted = 0;
};

static std::map<uint64_t, uint64_t> memory;   // newest value the on-die home holds
static std::map<uint64_t, uint64_t> latest;   // newest value anywhere
static std::map<uint64_t, State> local_state;
static std::map<int, Consult> consults;
static std::set<uint64_t> consult_lines;
static std::vector<int> consult_free;
static std::map<int, MemReq> mreqs;
static std::map<uint64_t, int> mreq_lines;

static uint64_t mem_value(uint64_t line) {
  auto it = memory.find(line);
  if (it == memory.end()) {
    memory[line] = line;
    latest[line] = line;
    return line;
  }
  return it->second;
}

static uint64_t latest_value(uint64_t line) {
  mem_value(line);
  return latest[line];
}

// Holds: no other message about a line may appear while it is held
struct GrantHold {
  int sock;
  int entry;
  uint64_t since;
  bool shared;
};
static std::map<uint64_t, GrantHold> grant_hold;
static std::map<uint64_t, int> consult_hold;  // line to consult tag

// Back-invalidations
struct BackInv {
  uint64_t since;
  std::set<int> need_snoop;
};
static std::map<uint64_t, BackInv> backinv;

static int expected_errs = 0;
static uint64_t timeout_line = ~0ull;
static int timeouts_seen = 0;

// Inbound network channels, one FIFO per source
struct NetIn {
  std::deque<Msg> fifo[kSockets];
  bool holding = false;
  Msg cur;
};
static NetIn net_in[3];

// Outbound network deliveries, per class and destination
static std::deque<Msg> net_out[3][kSockets];

// Socket-side drivers
struct Beat {
  int kind, tag, beat;
  Line data;
  uint64_t due;
};
static std::deque<Msg> con_fifo;
static bool con_holding = false;
static Msg con_cur;
static std::vector<Msg> srsp_pending;
static bool srsp_holding = false;
static Msg srsp_cur;
static std::deque<Beat> lane_fifo[2];
static bool lane_holding[2] = {};
static Beat lane_cur[2];

// Done strobes for the next cycle
static bool done_req = false, done_rsp = false;
static int done_req_tag = 0, done_rsp_tag = 0;
static bool done_dat[2] = {};
static int done_dat_tag[2] = {};
static std::vector<std::function<void()>> after_done;

// Outbound beat order per lane
struct LaneTrack {
  bool mid = false;
  int kind = 0, tag = 0;
  uint64_t line = 0, since = 0;
};
static LaneTrack out_lane[2];

// Forced stalls for directed cases
static bool hold_sp_rsp = false;
static bool hold_net_rsp = false;

// The push engine's side: armed lines, pushes waiting for the tracker, and
// what the tracker must report
struct PushReq {
  uint64_t line = 0;
  int writer = 0, reader = 0;
  uint64_t due = 0;
};
static std::map<uint64_t, PushReq> armed;
static std::deque<PushReq> push_queue;
static bool push_holding = false;
static PushReq push_cur;
static std::deque<int> expect_issued;                 // reader of each PushData, in sending order
static std::multiset<std::pair<int, int>> expect_rpt;  // DROPPED, SERVED_LATE, USED and UNUSED as kind and reader
static std::multiset<uint64_t> expect_kill;
// A RdShared or a WriteBack that hits may kill its line, as its requester may
// be the line's last reader or writer, which the bench does not track. Only
// the RdShared kill is late.
static std::multiset<uint64_t> allow_read_kill, allow_write_back_kill;
static std::map<uint64_t, int> drop_clear;  // line to the consumer whose bit the next lookup must not show
static std::map<uint64_t, std::array<int, 3>> dir_updates;  // CLEAR, CONF_UP, CONF_DOWN per line
struct Report {
  uint64_t cycle;
  int kind, reader;
};
static std::vector<Report> reports;
static std::vector<uint64_t> victims_seen;
// Taken, and neither cancelled, late, acknowledged as kept in the buffer,
// nor reported dropped or served late
static int pushes_open = 0;

static bool in_reset = false;

// Timeout windows, known error lines and the port log of the test-mode
// phases; the definitions are with those phases
static bool expected_err_line(uint64_t line);
static bool timeout_report(uint64_t line);
static void watch_allocation(int sock, int tag);
static void log_ports();

// ---------------------------------------------------------------------------
// Bit helpers

static void put_line(VlWide<16> &wide, const Line &data) {
  for (int i = 0; i < 16; i++) wide[i] = data[i];
}

static Line get_line(const VlWide<16> &wide) {
  Line data;
  for (int i = 0; i < 16; i++) data[i] = wide[i];
  return data;
}

static Line get_beat_line(const VlWide<16> &wide, int lane) {
  Line data{};
  for (int i = 0; i < 8; i++) data[i] = wide[lane * 8 + i];
  return data;
}

static uint64_t get_wide(const uint32_t *words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

// ---------------------------------------------------------------------------
// Coherence checks

static std::string holders(uint64_t line) {
  std::string text;
  for (int s = 0; s < kSockets; s++) {
    auto it = remotes[s].cache.find(line);
    State st = it == remotes[s].cache.end() ? I : it->second.state;
    if (s == home_id) st = local_state.count(line) ? local_state[line] : I;
    text += kStateName[st];
  }
  return text;
}

static State remote_state(int sock, uint64_t line) {
  auto it = remotes[sock].cache.find(line);
  return it == remotes[sock].cache.end() ? I : it->second.state;
}

static void check_line(uint64_t line, const char *where) {
  int writers = 0, readers = 0;
  for (int s = 0; s < kSockets; s++) {
    State st = s == home_id ? (local_state.count(line) ? local_state[line] : I) : remote_state(s, line);
    if (st == M) writers++;
    if (st == S) readers++;
  }
  CHECK(writers <= 1 && !(writers == 1 && readers > 0),
        "line %09llx has %d writers and %d readers after %s (states %s, socket %d is home)",
        (unsigned long long)line, writers, readers, where, holders(line).c_str(), home_id);
}

// A message about a held line must wait for the hold to end
static void check_holds(uint64_t line, const char *what, bool allow_wr, int own_consult) {
  auto grant = grant_hold.find(line);
  if (grant != grant_hold.end() && !(allow_wr && grant->second.shared)) {
    CHECK(false, "%s for line %09llx while its grant to socket %d (entry %d, cycle %llu) waits for CompAck",
          what, (unsigned long long)line, grant->second.sock, grant->second.entry,
          (unsigned long long)grant->second.since);
  }
  auto con = consult_hold.find(line);
  if (con != consult_hold.end() && con->second != own_consult && !allow_wr) {
    CHECK(false, "%s for line %09llx while the result of consult %d is not yet accepted",
          what, (unsigned long long)line, con->second);
  }
}

// Before a line is served again, its back-invalidation must be complete
static void check_backinv_done(uint64_t line, const char *what) {
  auto it = backinv.find(line);
  if (it == backinv.end()) return;
  std::string left;
  for (int s : it->second.need_snoop) left += " " + std::to_string(s);
  CHECK(it->second.need_snoop.empty(),
        "%s for line %09llx evicted at cycle %llu before its holders%s were snooped", what,
        (unsigned long long)line, (unsigned long long)it->second.since, left.c_str());
  CHECK(memory[line] == latest[line],
        "%s for line %09llx evicted at cycle %llu before its dirty data %llx reached memory (memory %llx)",
        what, (unsigned long long)line, (unsigned long long)it->second.since,
        (unsigned long long)latest[line], (unsigned long long)memory[line]);
  backinv.erase(it);
}

// ---------------------------------------------------------------------------
// Remote requesters

static void send(int cls, int sock, Msg msg, int delay) {
  std::deque<Msg> &fifo = net_in[cls].fifo[sock];
  msg.sock = sock;
  msg.due = cycle + delay;
  if (!fifo.empty() && fifo.back().due > msg.due) msg.due = fifo.back().due;
  fifo.push_back(msg);
}

static int alloc_tag(int sock) {
  Remote &r = remotes[sock];
  if (r.free_tags.empty()) return -1;
  int index = int(rng() % r.free_tags.size());
  int tag = r.free_tags[index];
  r.free_tags.erase(r.free_tags.begin() + index);
  return tag;
}

static void free_request(int sock, int tag) {
  Remote &r = remotes[sock];
  auto it = r.out.find(tag);
  uint64_t latency = cycle - it->second.first;
  if (latency > stats.max_latency) stats.max_latency = latency;
  r.line_tag.erase(it->second.line);
  r.out.erase(it);
  r.free_tags.push_back(tag);
}

static void send_request(int sock, int tag, bool resend, int delay) {
  Request &req = remotes[sock].out[tag];
  Msg msg;
  msg.op = req.op;
  msg.tag = tag;
  msg.addr = req.line;
  msg.resend = resend;
  if (req.op == REQ_WRITE_BACK) {
    msg.op = DAT_WRITE_BACK;
    msg.data = line_of(req.wb_stamp);
    send(CLS_DAT, sock, msg, delay);
  } else {
    send(CLS_REQ, sock, msg, delay);
  }
}

// Start a request; returns the tag or -1
static int issue(int sock, int op, uint64_t line, int delay = -1) {
  Remote &r = remotes[sock];
  if (r.line_tag.count(line)) return -1;
  int tag = alloc_tag(sock);
  if (tag < 0) return -1;
  Request req;
  req.op = op;
  req.line = line;
  req.first = cycle;
  if (op == REQ_WRITE_BACK) {
    CacheLine &entry = r.cache[line];
    req.wb_stamp = entry.stamp;
    entry.state = I;
  }
  r.out[tag] = req;
  r.line_tag[line] = tag;
  TRACE(line, "socket %d sends %s tag %d", sock, kReqName[op], tag);
  stats.requests[op]++;
  send_request(sock, tag, false, delay < 0 ? pick(1, knobs.net_delay) : delay);
  return tag;
}

static void remote_write(int sock, uint64_t line) {
  CacheLine &entry = remotes[sock].cache[line];
  entry.stamp = new_stamp();
  latest[line] = entry.stamp;
}

static void remote_activity(int sock) {
  Remote &r = remotes[sock];
  if (!r.retried.empty() || int(r.out.size()) >= knobs.max_out || knobs.lines.empty()) return;
  uint64_t line = knobs.lines[rng() % knobs.lines.size()];
  if (r.line_tag.count(line)) return;
  auto ack = r.acking.find(line);
  if (ack != r.acking.end()) {
    if (cycle <= ack->second) return;
    r.acking.erase(ack);
  }
  mem_value(line);
  State st = remote_state(sock, line);
  if (st == I) {
    issue(sock, chance(knobs.own_percent) ? REQ_RD_OWN : REQ_RD_SHARED, line);
  } else if (st == S) {
    CacheLine &copy = r.cache[line];
    if (copy.pushed && chance(knobs.push_use_percent)) {
      copy.used = true;
      return;
    }
    int roll = pick(0, 99);
    if (roll < knobs.drop_percent) {
      copy.state = I;
      copy.pushed = false;
    } else if (roll < 60) {
      copy.pushed = false;
      issue(sock, REQ_UPGRADE, line);
    } else if (roll < 75) {
      copy.pushed = false;
      issue(sock, REQ_RD_OWN, line);
    }
  } else {
    if (chance(knobs.write_percent)) remote_write(sock, line);
    else if (chance(knobs.wb_percent)) issue(sock, REQ_WRITE_BACK, line);
  }
}

// A snoop reaches a remote cache
static void remote_snoop(int sock, const Msg &msg) {
  Remote &r = remotes[sock];
  uint64_t line = msg.addr;
  stats.snoops[msg.op & 1]++;
  TRACE(line, "socket %d gets snoop opcode %d tag %d in state %s", sock, msg.op, msg.tag,
        kStateName[remote_state(sock, line)]);
  CHECK(msg.op == SNP_SHARED || msg.op == SNP_INV, "unknown snoop opcode %d to socket %d", msg.op, sock);
  CHECK(!r.snooping.count(line), "second snoop for line %09llx outstanding at socket %d",
        (unsigned long long)line, sock);
  r.snooping.insert(line);

  auto bi = backinv.find(line);
  if (bi != backinv.end()) {
    CHECK(msg.op == SNP_INV, "back-invalidation of line %09llx snoops socket %d with SnpShared",
          (unsigned long long)line, sock);
    if (bi->second.need_snoop.erase(sock)) stats.victim_snoops++;
  }

  Msg answer;
  answer.tag = msg.tag;
  answer.addr = line;
  bool with_data = false;
  auto wb = r.line_tag.find(line);
  CacheLine &entry = r.cache[line];
  if (wb != r.line_tag.end() && r.out[wb->second].op == REQ_WRITE_BACK) {
    // The write-back copy answers, and the socket keeps nothing
    Request &req = r.out[wb->second];
    req.wb_snooped = true;
    with_data = true;
    answer.data = line_of(req.wb_stamp);
  } else if (entry.state == M) {
    bool clean = entry.stamp == mem_value(line);
    with_data = !clean || chance(50);
    answer.data = line_of(entry.stamp);
    if (msg.op == SNP_SHARED && chance(knobs.snoop_keep_percent)) {
      entry.state = S;
      answer.flags = FLAG_SHARED;
    } else {
      entry.state = I;
    }
  } else if (entry.state == S) {
    if (msg.op == SNP_INV && entry.pushed) answer.flags |= FLAG_PUSHED | (entry.used ? FLAG_PUSH_USED : 0);
    if (msg.op == SNP_SHARED && chance(70)) answer.flags = FLAG_SHARED;
    else entry.state = I;
  }
  if (entry.state == I) entry.pushed = false;
  check_line(line, "a snoop answer");
  if (with_data) {
    stats.snoop_data++;
    answer.op = DAT_SNP_RSP_DATA;
    send(CLS_DAT, sock, answer, pick(1, knobs.answer_delay));
  } else {
    answer.op = RSP_SNP_RSP;
    send(CLS_RSP, sock, answer, pick(1, knobs.answer_delay));
  }
}

// The requester keeps the line until its CompAck is sent, after the socket
// has taken the data
static void send_comp_ack(int sock, int entry, uint64_t line) {
  Msg ack;
  ack.op = RSP_COMP_ACK;
  ack.tag = entry;
  ack.addr = line;
  int delay = pick(knobs.ack_min, knobs.ack_delay);
  remotes[sock].acking[line] = cycle + delay;
  send(CLS_RSP, sock, ack, delay);
}

// PushData reaches a consumer. The consumer keeps the line unless its own
// RdOwn, Upgrade or WriteBack of the line is outstanding, and serves its own
// outstanding RdShared from the push. A served push is acknowledged with KEPT
// and LATE and is not in the push buffer, so a later SnpInv finds no pushed
// copy.
static void remote_push(int sock, const Msg &msg) {
  Remote &r = remotes[sock];
  uint64_t line = msg.addr;
  stats.push_data++;
  TRACE(line, "socket %d gets PushData from entry %d", sock, msg.tag);
  CHECK(msg.tag < kHtEntries, "PushData to socket %d carries tag %d, not a home entry", sock, msg.tag);
  CHECK(home_of(line) == home_id && parity(line) == half, "PushData names line %09llx not homed here",
        (unsigned long long)line);
  CHECK(well_formed(msg.data), "PushData for line %09llx to socket %d is corrupt", (unsigned long long)line, sock);
  CHECK(stamp_of(msg.data) == latest_value(line), "PushData for line %09llx to socket %d carries %llx, newest is %llx",
        (unsigned long long)line, sock, (unsigned long long)stamp_of(msg.data),
        (unsigned long long)latest_value(line));
  CacheLine &copy = r.cache[line];
  CHECK(copy.state == I, "PushData for line %09llx to socket %d, which holds it in %s", (unsigned long long)line, sock,
        kStateName[copy.state]);
  auto own = r.line_tag.find(line);
  int own_op = own == r.line_tag.end() ? -1 : r.out[own->second].op;
  bool serve = own_op == REQ_RD_SHARED;
  bool keep = serve || (own_op < 0 && chance(knobs.push_keep_percent));
  if (keep && copy.state == I) {
    copy.state = S;
    copy.stamp = stamp_of(msg.data);
    copy.pushed = !serve;
    copy.used = false;
    if (serve) stats.push_served_read++;
  }
  check_line(line, "PushData");
  Msg ack;
  ack.op = RSP_PUSH_ACK;
  ack.tag = msg.tag;
  ack.addr = line;
  ack.flags = serve ? FLAG_KEPT | FLAG_LATE : keep ? FLAG_KEPT : 0;
  int delay = pick(knobs.push_ack_min, knobs.push_ack_delay);
  uint64_t ack_at = cycle + delay;
  if (!r.acking.count(line) || r.acking[line] < ack_at) r.acking[line] = ack_at;
  send(CLS_RSP, sock, ack, delay);
}

// A grant, WbAck, Retry, CreditGrant or ErrRsp reaches a remote requester
static void remote_response(int sock, int cls, const Msg &msg) {
  Remote &r = remotes[sock];
  if (msg.op == DAT_PUSH_DATA && cls == OUT_DAT) {
    remote_push(sock, msg);
    return;
  }
  if (msg.op == RSP_CREDIT_GRANT && cls == OUT_RSP) {
    stats.credit_grants++;
    CHECK(msg.tag == 0 && msg.addr == 0, "CreditGrant to socket %d carries tag %d addr %llx", sock,
          msg.tag, (unsigned long long)msg.addr);
    CHECK(!r.retried.empty(), "CreditGrant to socket %d without an owed Retry", sock);
    if (r.retried.empty()) return;
    int tag = r.retried.front();
    r.retried.pop_front();
    Request &req = r.out[tag];
    req.retried = false;
    req.resend = true;
    req.grant_sent = msg.sent;
    send_request(sock, tag, true, pick(1, knobs.net_delay));
    return;
  }

  auto it = r.out.find(msg.tag);
  if (it == r.out.end()) {
    CHECK(false, "%s opcode %d to socket %d for tag %d with no request outstanding",
          cls == OUT_RSP ? "RSP" : "DAT", msg.op, sock, msg.tag);
    return;
  }
  Request &req = it->second;
  uint64_t line = req.line;
  TRACE(line, "socket %d gets %s opcode %d for tag %d", sock, cls == OUT_RSP ? "RSP" : "DAT", msg.op, msg.tag);
  CHECK(!req.retried, "answer opcode %d to socket %d tag %d while the request waits for CreditGrant",
        msg.op, sock, msg.tag);

  if (cls == OUT_RSP && msg.op == RSP_RETRY) {
    stats.retries++;
    CHECK(msg.addr == line, "Retry to socket %d tag %d names line %09llx, request was for %09llx", sock,
          msg.tag, (unsigned long long)msg.addr, (unsigned long long)line);
    // The entry held for a CreditGrant may go to another request of the same
    // socket that was already on its way, so only a resend with no such
    // request since its last Retry must allocate. The Retry is timed from
    // the cycle in which the allocation stage took the request, because the
    // message can leave a few cycles later, and a request taken in between
    // was sent before the socket could know of the Retry.
    if (req.resend) {
      bool excused = false;
      bool before_message = true;
      for (auto &acc : r.accepted) {
        if (acc.first < req.retry_taken || acc.second == msg.tag) continue;
        excused = true;
        if (acc.first >= req.retry_sent) before_message = false;
      }
      if (excused) stats.grants_taken_by_other++;
      if (excused && before_message) taken_before_retry_message++;
      CHECK(excused, "resend of %s tag %d from socket %d for line %09llx after its CreditGrant (sent cycle %llu) got Retry",
            kReqName[req.op], msg.tag, sock, (unsigned long long)line, (unsigned long long)req.grant_sent);
    }
    req.retried = true;
    req.resend = false;
    req.retry_sent = msg.sent;
    req.retry_taken = msg.sent;
    for (auto acc = r.accepted.rbegin(); acc != r.accepted.rend(); ++acc) {
      if (acc->second == msg.tag && acc->first <= msg.sent) {
        req.retry_taken = acc->first;
        break;
      }
    }
    r.retried.push_back(msg.tag);
    return;
  }
  if (cls == OUT_RSP && msg.op == RSP_ERR_RSP) {
    CHECK(req.expect_err, "ErrRsp to socket %d for %s of line %09llx", sock, kReqName[req.op],
          (unsigned long long)line);
    free_request(sock, msg.tag);
    return;
  }
  CHECK(!req.expect_err, "request for line %09llx homed elsewhere was not refused (opcode %d)",
        (unsigned long long)line, msg.op);
  if (cls == OUT_RSP && msg.op == RSP_WB_ACK) {
    stats.wb_acks++;
    CHECK(req.op == REQ_WRITE_BACK, "WbAck to socket %d for %s tag %d", sock, kReqName[req.op], msg.tag);
    CHECK(msg.addr == line, "WbAck to socket %d names line %09llx, WriteBack was for %09llx", sock,
          (unsigned long long)msg.addr, (unsigned long long)line);
    if (req.wb_snooped) stats.stale_wbs++;
    free_request(sock, msg.tag);
    return;
  }

  int entry = int(msg.addr & 0xff);
  CacheLine &cache = r.cache[line];
  State before = cache.state;
  if (cls == OUT_RSP && msg.op == RSP_COMP_UPGRADE) {
    stats.comp_upgrades++;
    CHECK(req.op == REQ_UPGRADE, "CompUpgrade to socket %d for %s of line %09llx", sock,
          kReqName[req.op], (unsigned long long)line);
    CHECK(before == S, "CompUpgrade to socket %d for line %09llx whose copy is gone (state %s)", sock,
          (unsigned long long)line, kStateName[before]);
    cache.state = M;
    CHECK(cache.stamp == latest_value(line), "upgraded copy of line %09llx at socket %d is stale",
          (unsigned long long)line, sock);
  } else if (cls == OUT_DAT && (msg.op == DAT_DATA_S || msg.op == DAT_DATA_M)) {
    bool shared = msg.op == DAT_DATA_S;
    if (shared) stats.grants_s++;
    else stats.grants_m++;
    CHECK(shared == (req.op == REQ_RD_SHARED) && req.op != REQ_WRITE_BACK,
          "%s to socket %d for %s of line %09llx", shared ? "DataS" : "DataM", sock, kReqName[req.op],
          (unsigned long long)line);
    if (req.op == REQ_UPGRADE) {
      if (before == I) stats.upgrade_lost++;
      else stats.upgrade_datam_with_copy++;
    }
    CHECK(well_formed(msg.data), "grant data for line %09llx to socket %d is corrupt",
          (unsigned long long)line, sock);
    CHECK(stamp_of(msg.data) == latest_value(line),
          "%s for line %09llx to socket %d carries %llx, newest is %llx (memory %llx)",
          shared ? "DataS" : "DataM", (unsigned long long)line, sock,
          (unsigned long long)stamp_of(msg.data), (unsigned long long)latest_value(line),
          (unsigned long long)memory[line]);
    cache.state = shared ? S : M;
    cache.stamp = stamp_of(msg.data);
  } else {
    CHECK(false, "unexpected opcode %d on %s to socket %d", msg.op, cls == OUT_RSP ? "RSP" : "DAT", sock);
    return;
  }
  check_line(line, "a grant");
  free_request(sock, msg.tag);
  send_comp_ack(sock, entry, line);
}

// ---------------------------------------------------------------------------
// The on-die home

static int issue_consult(int op, uint64_t line) {
  if (consult_lines.count(line) || mreq_lines.count(line) || consult_free.empty()) return -1;
  int index = int(rng() % consult_free.size());
  int tag = consult_free[index];
  consult_free.erase(consult_free.begin() + index);
  mem_value(line);
  Consult con;
  con.op = op;
  con.line = line;
  con.issued = cycle;
  consults[tag] = con;
  consult_lines.insert(line);
  stats.consults[op]++;
  TRACE(line, "consult %d opcode %d issued", tag, op);
  Msg msg;
  msg.op = op;
  msg.tag = tag;
  msg.addr = line;
  msg.due = cycle + 1;
  con_fifo.push_back(msg);
  return tag;
}

static void home_activity() {
  if (!knobs.lines.empty() && chance(knobs.consult_percent)) {
    uint64_t line = knobs.lines[rng() % knobs.lines.size()];
    State st = local_state.count(line) ? local_state[line] : I;
    if (st == I) issue_consult(chance(50) ? CON_SHARED : CON_OWN, line);
    else if (st == S && chance(50)) issue_consult(CON_OWN, line);
    else if (st == S) local_state[line] = I;
  }
  for (auto &entry : local_state) {
    if (entry.second == M && chance(knobs.local_write_percent)) {
      uint64_t stamp = new_stamp();
      memory[entry.first] = stamp;
      latest[entry.first] = stamp;
    }
  }
}

static void consult_finish(int tag) {
  Consult &con = consults[tag];
  uint64_t line = con.line;
  check_backinv_done(line, "consult result");
  for (int s = 0; s < kSockets; s++) {
    if (s == home_id) continue;
    State st = remote_state(s, line);
    if (con.op == CON_OWN)
      CHECK(st == I, "ConsultOwn %d of line %09llx answered while socket %d holds it in %s", tag,
            (unsigned long long)line, s, kStateName[st]);
    else
      CHECK(st != M, "ConsultShared %d of line %09llx answered while socket %d owns it", tag,
            (unsigned long long)line, s);
  }
  if (con.rsp_op == MRSP_CONSULT_DATA) {
    stats.consult_data++;
    CHECK(well_formed(con.data), "consult %d data for line %09llx is corrupt", tag, (unsigned long long)line);
    CHECK(stamp_of(con.data) == latest_value(line),
          "CONSULT_DATA %d for line %09llx carries %llx, newest is %llx", tag, (unsigned long long)line,
          (unsigned long long)stamp_of(con.data), (unsigned long long)latest_value(line));
    memory[line] = stamp_of(con.data);
  } else {
    CHECK(mem_value(line) == latest_value(line),
          "CONSULT_DONE %d for line %09llx while the newest data %llx is not in memory (%llx)", tag,
          (unsigned long long)line, (unsigned long long)latest[line], (unsigned long long)memory[line]);
  }
  State &local = local_state[line];
  if (con.op == CON_OWN) local = M;
  else if (local == I) local = S;
  check_line(line, "a consult result");
  con.finished = true;
}

static void consult_release(int tag) {
  Consult &con = consults[tag];
  if (cycle - con.issued > stats.max_consult) stats.max_consult = cycle - con.issued;
  consult_hold.erase(con.line);
  consult_lines.erase(con.line);
  consults.erase(tag);
  consult_free.push_back(tag);
}

static void consult_progress(int tag) {
  Consult &con = consults[tag];
  bool complete = con.rsp && (con.rsp_op != MRSP_CONSULT_DATA || con.beats == 2);
  if (complete && !con.finished) consult_finish(tag);
}

static void mem_read_answer(int tag, uint64_t stamp) {
  int delay = pick(knobs.mem_min, knobs.mem_max);
  Msg rsp;
  rsp.op = SRSP_MEM_RD_DONE;
  rsp.tag = tag;
  rsp.due = cycle + delay + pick(0, 3);
  srsp_pending.push_back(rsp);
  int lane = pick(0, 1);
  Line data = line_of(stamp);
  for (int b = 0; b < 2; b++) {
    Beat beat;
    beat.kind = SDAT_MEM;
    beat.tag = tag;
    beat.beat = b;
    for (int i = 0; i < 8; i++) beat.data[i] = data[b * 8 + i];
    beat.due = cycle + delay;
    lane_fifo[lane].push_back(beat);
  }
}

static void mem_write_progress(int tag) {
  MemReq &req = mreqs[tag];
  if (!req.req_in || req.beats != 2) return;
  uint64_t line = req.line;
  CHECK(well_formed(req.data), "MEM_WR data for line %09llx is corrupt", (unsigned long long)line);
  // Old data may land while a remote owner has newer, because that owner still has to write it back
  bool owned = false;
  for (int s = 0; s < kSockets; s++) if (s != home_id && remote_state(s, line) == M) owned = true;
  CHECK(owned || stamp_of(req.data) == latest_value(line),
        "MEM_WR of line %09llx writes %llx, newest is %llx (stale data written)", (unsigned long long)line,
        (unsigned long long)stamp_of(req.data), (unsigned long long)latest_value(line));
  memory[line] = stamp_of(req.data);
  req.beats = 3;
  Msg rsp;
  rsp.op = SRSP_MEM_WR_DONE;
  rsp.tag = tag;
  rsp.due = cycle + pick(knobs.mem_min, knobs.mem_max);
  srsp_pending.push_back(rsp);
}

static void mem_release_check(int tag) {
  MemReq &req = mreqs[tag];
  bool done = req.op == MREQ_WR ? req.rsp_taken : (req.rsp_taken && req.beats_taken == 2);
  if (!done) return;
  if (--mreq_lines[req.line] == 0) mreq_lines.erase(req.line);
  mreqs.erase(tag);
}

// ---------------------------------------------------------------------------
// Stable payload while valid waits for ready

struct Stability {
  bool pending = false;
  std::vector<uint64_t> payload;
};
static Stability stable_out[7];

static bool check_stable(int index, const char *name, bool valid, bool ready, const std::vector<uint64_t> &payload) {
  Stability &st = stable_out[index];
  bool fresh = !st.pending;
  if (st.pending) {
    CHECK(valid, "%s dropped valid before ready", name);
    if (valid) CHECK(payload == st.payload, "%s changed its payload while waiting for ready", name);
  }
  st.pending = valid && !ready;
  st.payload = payload;
  return fresh && valid;
}

// ---------------------------------------------------------------------------
// One clock cycle

// The socket port's side of socket rule 6: a message about a line waits
// while an earlier one about that line is not yet accepted. A completion and
// its own data beats count as one message.
struct SocketOut {
  bool pending = false;
  uint64_t line = 0, since = 0;
  int key = 0;
};
static uint64_t out_since[4];
static bool out_seen[4];

static void socket_order(bool blocked[4]) {
  SocketOut outs[4];
  bool valid[4] = {bool(top->ht_sp_req_valid), bool(top->ht_sp_rsp_valid), bool(top->ht_sp_dat_valid & 1),
                   bool(top->ht_sp_dat_valid & 2)};
  for (int i = 0; i < 4; i++) {
    if (valid[i] && !out_seen[i]) {
      out_seen[i] = true;
      out_since[i] = cycle;
    }
  }
  outs[0] = {valid[0], uint64_t(top->ht_sp_req_addr), out_since[0], 0x100 | top->ht_sp_req_tag};
  outs[1] = {valid[1], uint64_t(top->ht_sp_rsp_addr), out_since[1], 0x200 | top->ht_sp_rsp_tag};
  for (int lane = 0; lane < 2; lane++) {
    SocketOut &o = outs[2 + lane];
    int kind = (top->ht_sp_dat_kind >> (2 * lane)) & 3;
    int tag = (top->ht_sp_dat_tag >> (8 * lane)) & 0xff;
    if (out_lane[lane].mid) {
      o = {true, out_lane[lane].line, out_lane[lane].since,
           (out_lane[lane].kind == MDAT_MEM_WR ? 0x100 : 0x200) | out_lane[lane].tag};
    } else {
      o = {valid[2 + lane], get_wide(top->ht_sp_dat_addr.data(), 34 * lane, 34), out_since[2 + lane],
           (kind == MDAT_MEM_WR ? 0x100 : 0x200) | tag};
    }
  }
  for (int a = 0; a < 4; a++) {
    blocked[a] = false;
    if (!valid[a]) continue;
    for (int b = 0; b < 4; b++) {
      if (b == a || !outs[b].pending || outs[b].line != outs[a].line || outs[b].key == outs[a].key) continue;
      if (outs[b].since < outs[a].since || (outs[b].since == outs[a].since && b < a)) blocked[a] = true;
    }
  }
}

static void drive() {
  // Network to the home tracker
  CData *valid[3] = {&top->msg_ht_req_valid, &top->msg_ht_rsp_valid, &top->msg_ht_dat_valid};
  for (int c = 0; c < 3; c++) {
    NetIn &in = net_in[c];
    if (!in.holding && !in_reset && chance(knobs.valid_percent)) {
      std::vector<int> ready;
      for (int s = 0; s < kSockets; s++)
        if (!in.fifo[s].empty() && in.fifo[s].front().due <= cycle) ready.push_back(s);
      if (!ready.empty()) {
        int s = ready[rng() % ready.size()];
        in.cur = in.fifo[s].front();
        in.fifo[s].pop_front();
        in.holding = true;
      }
    }
    *valid[c] = in.holding && !in_reset;
  }
  top->msg_ht_req_src = net_in[0].cur.sock;
  top->msg_ht_req_op = net_in[0].cur.op;
  top->msg_ht_req_tag = net_in[0].cur.tag;
  top->msg_ht_req_addr = net_in[0].cur.addr;
  top->msg_ht_req_flags = net_in[0].cur.flags;
  top->msg_ht_rsp_src = net_in[1].cur.sock;
  top->msg_ht_rsp_op = net_in[1].cur.op;
  top->msg_ht_rsp_tag = net_in[1].cur.tag;
  top->msg_ht_rsp_addr = net_in[1].cur.addr;
  top->msg_ht_rsp_flags = net_in[1].cur.flags;
  top->msg_ht_dat_src = net_in[2].cur.sock;
  top->msg_ht_dat_op = net_in[2].cur.op;
  top->msg_ht_dat_tag = net_in[2].cur.tag;
  top->msg_ht_dat_addr = net_in[2].cur.addr;
  top->msg_ht_dat_flags = net_in[2].cur.flags;
  put_line(top->msg_ht_dat_data, net_in[2].cur.data);

  // Readiness of the network and the socket
  top->ht_msg_snp_ready = chance(knobs.ready_percent);
  top->ht_msg_rsp_ready = !hold_net_rsp && chance(knobs.ready_percent);
  top->ht_msg_dat_ready = chance(knobs.ready_percent);
  bool blocked[4];
  socket_order(blocked);
  top->ht_sp_req_ready = !blocked[0] && chance(knobs.ready_percent);
  top->ht_sp_rsp_ready = !blocked[1] && !hold_sp_rsp && chance(knobs.ready_percent);
  top->ht_sp_dat_ready = (!blocked[2] && chance(knobs.ready_percent) ? 1 : 0) |
                         (!blocked[3] && chance(knobs.ready_percent) ? 2 : 0);

  // Consults
  if (!con_holding && !in_reset && !con_fifo.empty() && con_fifo.front().due <= cycle &&
      chance(knobs.valid_percent)) {
    con_cur = con_fifo.front();
    con_fifo.pop_front();
    con_holding = true;
  }
  top->sp_ht_con_valid = con_holding && !in_reset;
  top->sp_ht_con_op = con_cur.op;
  top->sp_ht_con_addr = con_cur.addr;
  top->sp_ht_con_tag = con_cur.tag;

  // Memory answers
  if (!srsp_holding && !in_reset && chance(knobs.valid_percent)) {
    for (size_t i = 0; i < srsp_pending.size(); i++) {
      if (srsp_pending[i].due <= cycle) {
        srsp_cur = srsp_pending[i];
        srsp_pending.erase(srsp_pending.begin() + i);
        srsp_holding = true;
        break;
      }
    }
  }
  top->sp_ht_rsp_valid = srsp_holding && !in_reset;
  top->sp_ht_rsp_op = srsp_cur.op;
  top->sp_ht_rsp_tag = srsp_cur.tag;

  int dat_valid = 0, kinds = 0, tags = 0, beats = 0;
  for (int lane = 0; lane < 2; lane++) {
    if (!lane_holding[lane] && !in_reset && !lane_fifo[lane].empty() &&
        lane_fifo[lane].front().due <= cycle && chance(knobs.valid_percent)) {
      lane_cur[lane] = lane_fifo[lane].front();
      lane_fifo[lane].pop_front();
      lane_holding[lane] = true;
    }
    if (lane_holding[lane] && !in_reset) dat_valid |= 1 << lane;
    kinds |= lane_cur[lane].kind << (2 * lane);
    tags |= lane_cur[lane].tag << (8 * lane);
    beats |= lane_cur[lane].beat << lane;
    for (int i = 0; i < 8; i++) top->sp_ht_dat_data[lane * 8 + i] = lane_cur[lane].data[i];
  }
  top->sp_ht_dat_valid = dat_valid;
  top->sp_ht_dat_kind = kinds;
  top->sp_ht_dat_tag = tags;
  top->sp_ht_dat_beat = beats;

  // Push engine
  if (!push_holding && !in_reset && !push_queue.empty() && push_queue.front().due <= cycle) {
    push_cur = push_queue.front();
    push_queue.pop_front();
    push_holding = true;
  }
  top->push_ht_req_valid = push_holding && !in_reset;
  top->push_ht_req_addr = push_cur.line;
  top->push_ht_req_writer = push_cur.writer;
  top->push_ht_req_reader = push_cur.reader;

  // Done strobes of the previous cycle's acceptances
  top->sp_ht_req_done = done_req && !in_reset;
  top->sp_ht_req_done_tag = done_req_tag;
  top->sp_ht_rsp_done = done_rsp && !in_reset;
  top->sp_ht_rsp_done_tag = done_rsp_tag;
  top->sp_ht_dat_done = in_reset ? 0 : ((done_dat[0] ? 1 : 0) | (done_dat[1] ? 2 : 0));
  top->sp_ht_dat_done_tag = done_dat_tag[0] | (done_dat_tag[1] << 8);
}

struct Fired {
  bool in[3] = {};
  bool con = false, srsp = false, lane[2] = {};
  bool out[3] = {};
  Msg out_msg[3];
  bool req = false, rsp = false, dat[2] = {};
  int req_op = 0, req_tag = 0, rsp_op = 0, rsp_tag = 0;
  uint64_t req_addr = 0, rsp_addr = 0;
  int dat_kind[2] = {}, dat_tag[2] = {}, dat_beat[2] = {};
  uint64_t dat_addr[2] = {};
  Line dat_data[2];
  bool err = false, victim = false;
  int err_code = 0;
  uint64_t err_addr = 0, victim_addr = 0;
  int victim_vec = 0;
  bool retry_ev = false, read_ev = false, dir_wait = false;
  bool dir_req = false, dir_rsp = false, dir_req_wait = false;
  bool demote = false, demote_held = false, demote_held_free = false, demote_loaded = false;
  bool alloc[2] = {};
  int alloc_src[2] = {}, alloc_tag[2] = {};
  int dir_req_op = 0, dir_req_kind = 0, dir_req_sock = 0, dir_req_entry = 0;
  uint64_t dir_req_addr = 0;
  int dir_rsp_entry = 0, dir_rsp_vec = 0;
  bool dir_rsp_hit = false, dir_rsp_owned = false;
  bool push_taken = false, rpt = false, kill = false, kill_late = false, ev_issued = false, arm = false;
  int rpt_kind = 0, rpt_reader = 0, arm_writer = 0, arm_reader = 0;
  int rpt_events = 0, rpt_rsp_kind = 0;
  uint64_t kill_addr = 0, arm_addr = 0;
};

// Line named by a grant or CompUpgrade, from the requester's own record
static bool grant_line(int dest, int tag, uint64_t &line) {
  auto it = remotes[dest].out.find(tag);
  if (it == remotes[dest].out.end()) return false;
  line = it->second.line;
  return true;
}

static Fired sample() {
  Fired f;
  f.in[0] = top->msg_ht_req_valid && top->msg_ht_req_ready;
  f.in[1] = top->msg_ht_rsp_valid && top->msg_ht_rsp_ready;
  f.in[2] = top->msg_ht_dat_valid && top->msg_ht_dat_ready;
  f.con = top->sp_ht_con_valid && top->sp_ht_con_ready;
  f.srsp = top->sp_ht_rsp_valid && top->sp_ht_rsp_ready;
  for (int lane = 0; lane < 2; lane++)
    f.lane[lane] = ((top->sp_ht_dat_valid & top->sp_ht_dat_ready) >> lane) & 1;

  f.push_taken = top->push_ht_req_valid && top->push_ht_req_ready;
  if (in_reset) return f;

  // Network outputs
  struct OutView {
    bool valid, ready;
    int dest, op, tag, flags;
    uint64_t addr;
  } view[3] = {
      {bool(top->ht_msg_snp_valid), bool(top->ht_msg_snp_ready), top->ht_msg_snp_dest, top->ht_msg_snp_op,
       top->ht_msg_snp_tag, top->ht_msg_snp_flags, top->ht_msg_snp_addr},
      {bool(top->ht_msg_rsp_valid), bool(top->ht_msg_rsp_ready), top->ht_msg_rsp_dest, top->ht_msg_rsp_op,
       top->ht_msg_rsp_tag, top->ht_msg_rsp_flags, top->ht_msg_rsp_addr},
      {bool(top->ht_msg_dat_valid), bool(top->ht_msg_dat_ready), top->ht_msg_dat_dest, top->ht_msg_dat_op,
       top->ht_msg_dat_tag, top->ht_msg_dat_flags, top->ht_msg_dat_addr},
  };
  static const char *kOutName[3] = {"ht_msg_snp", "ht_msg_rsp", "ht_msg_dat"};
  Line dat_line = get_line(top->ht_msg_dat_data);
  for (int c = 0; c < 3; c++) {
    OutView &v = view[c];
    std::vector<uint64_t> payload = {uint64_t(v.dest), uint64_t(v.op), uint64_t(v.tag), uint64_t(v.flags), v.addr};
    if (c == OUT_DAT) payload.insert(payload.end(), dat_line.begin(), dat_line.end());
    bool fresh = check_stable(c, kOutName[c], v.valid, v.ready, payload);
    if (fresh) {
      CHECK(v.dest != home_id, "%s sends opcode %d to its own socket %d", kOutName[c], v.op, v.dest);
      uint64_t line = 0;
      if (c == OUT_SNP) {
        check_holds(v.addr, v.op ? "SnpInv" : "SnpShared", false, -1);
      } else if (c == OUT_RSP && v.op == RSP_COMP_UPGRADE && grant_line(v.dest, v.tag, line)) {
        check_holds(line, "CompUpgrade", false, -1);
        check_backinv_done(line, "CompUpgrade");
        grant_hold[line] = {v.dest, int(v.addr & 0xff), cycle, false};
      } else if (c == OUT_RSP && v.op == RSP_WB_ACK) {
        check_holds(v.addr, "WbAck", false, -1);
      } else if (c == OUT_DAT && v.op == DAT_PUSH_DATA) {
        check_holds(v.addr, "PushData", false, -1);
        check_backinv_done(v.addr, "PushData");
        grant_hold[v.addr] = {v.dest, v.tag, cycle, true};
      } else if (c == OUT_DAT && (v.op == DAT_DATA_S || v.op == DAT_DATA_M) && grant_line(v.dest, v.tag, line)) {
        check_holds(line, v.op == DAT_DATA_S ? "DataS" : "DataM", false, -1);
        check_backinv_done(line, v.op == DAT_DATA_S ? "DataS" : "DataM");
        grant_hold[line] = {v.dest, int(v.addr & 0xff), cycle, v.op == DAT_DATA_S};
      }
    }
    if (v.valid && v.ready) {
      f.out[c] = true;
      Msg &m = f.out_msg[c];
      m.sock = v.dest;
      m.op = v.op;
      m.tag = v.tag;
      m.addr = v.addr;
      m.flags = v.flags;
      m.sent = cycle;
      if (c == OUT_DAT) m.data = dat_line;
    }
  }

  // Socket outputs
  {
    std::vector<uint64_t> payload = {top->ht_sp_req_op, top->ht_sp_req_tag, top->ht_sp_req_addr};
    bool fresh = check_stable(3, "ht_sp_req", top->ht_sp_req_valid, top->ht_sp_req_ready, payload);
    if (fresh) {
      uint64_t line = top->ht_sp_req_addr;
      bool wr = top->ht_sp_req_op == MREQ_WR;
      check_holds(line, wr ? "m_req WR" : "m_req read", wr, -1);
      if (!wr) check_backinv_done(line, "m_req read");
    }
    if (top->ht_sp_req_valid && top->ht_sp_req_ready) {
      f.req = true;
      f.req_op = top->ht_sp_req_op;
      f.req_tag = top->ht_sp_req_tag;
      f.req_addr = top->ht_sp_req_addr;
    }
  }
  {
    std::vector<uint64_t> payload = {top->ht_sp_rsp_op, top->ht_sp_rsp_tag, top->ht_sp_rsp_addr};
    bool fresh = check_stable(4, "ht_sp_rsp", top->ht_sp_rsp_valid, top->ht_sp_rsp_ready, payload);
    if (fresh) {
      uint64_t line = top->ht_sp_rsp_addr;
      check_holds(line, "consult result", false, top->ht_sp_rsp_tag);
      consult_hold[line] = top->ht_sp_rsp_tag;
    }
    if (top->ht_sp_rsp_valid && top->ht_sp_rsp_ready) {
      f.rsp = true;
      f.rsp_op = top->ht_sp_rsp_op;
      f.rsp_tag = top->ht_sp_rsp_tag;
      f.rsp_addr = top->ht_sp_rsp_addr;
    }
  }
  for (int lane = 0; lane < 2; lane++) {
    bool valid = (top->ht_sp_dat_valid >> lane) & 1;
    bool ready = (top->ht_sp_dat_ready >> lane) & 1;
    int kind = (top->ht_sp_dat_kind >> (2 * lane)) & 3;
    int tag = (top->ht_sp_dat_tag >> (8 * lane)) & 0xff;
    int beat = (top->ht_sp_dat_beat >> lane) & 1;
    uint64_t addr = get_wide(top->ht_sp_dat_addr.data(), 34 * lane, 34);
    Line data = get_beat_line(top->ht_sp_dat_data, lane);
    std::vector<uint64_t> payload = {uint64_t(kind), uint64_t(tag), uint64_t(beat), addr};
    payload.insert(payload.end(), data.begin(), data.begin() + 8);
    check_stable(5 + lane, lane ? "ht_sp_dat1" : "ht_sp_dat0", valid, ready, payload);
    if (valid && ready) {
      f.dat[lane] = true;
      f.dat_kind[lane] = kind;
      f.dat_tag[lane] = tag;
      f.dat_beat[lane] = beat;
      f.dat_addr[lane] = addr;
      f.dat_data[lane] = data;
    }
  }

  f.err = top->ht_err_valid;
  f.err_code = top->ht_err_code;
  f.err_addr = top->ht_err_addr;
  f.victim = top->mon_dir_victim_valid;
  f.victim_addr = top->mon_dir_victim_addr;
  f.victim_vec = top->mon_dir_victim_vec;
  f.retry_ev = top->ev_ht_retry;
  f.read_ev = top->ev_ht_remote_read;
  f.dir_wait = top->mon_dir_rsp_valid && top->mon_dir_rsp_wait;
  f.dir_req = top->mon_dir_req_fire;
  f.dir_req_wait = top->mon_dir_req_wait;
  f.alloc[0] = top->mon_alloc_req;
  f.alloc_src[0] = top->mon_alloc_req_src;
  f.alloc_tag[0] = top->mon_alloc_req_tag;
  f.alloc[1] = top->mon_alloc_wb;
  f.alloc_src[1] = top->mon_alloc_wb_src;
  f.alloc_tag[1] = top->mon_alloc_wb_tag;
  f.demote = top->mon_demote;
  f.demote_held = top->mon_demote_held;
  f.demote_held_free = top->mon_demote_held_free;
  f.demote_loaded = top->mon_demote_loaded;
  f.dir_req_op = top->mon_dir_req_op;
  f.dir_req_kind = top->mon_dir_req_kind;
  f.dir_req_sock = top->mon_dir_req_sock;
  f.dir_req_entry = top->mon_dir_req_entry;
  f.dir_req_addr = top->mon_dir_req_addr;
  f.dir_rsp = top->mon_dir_rsp_valid && !top->mon_dir_rsp_wait;
  f.dir_rsp_entry = top->mon_dir_rsp_entry;
  f.dir_rsp_hit = top->mon_dir_rsp_hit;
  f.dir_rsp_owned = top->mon_dir_rsp_owned;
  f.dir_rsp_vec = top->mon_dir_rsp_vec;
  f.rpt = top->ht_push_rpt_valid;
  f.rpt_kind = top->ht_push_rpt_kind;
  f.rpt_reader = top->ht_push_rpt_reader;
  f.rpt_events = top->mon_rpt_events;
  f.rpt_rsp_kind = top->mon_rpt_rsp_kind;
  f.kill = top->ht_push_kill_valid;
  f.kill_addr = top->ht_push_kill_addr;
  f.kill_late = top->ht_push_kill_late;
  f.ev_issued = top->ev_push_issued;
  f.arm = top->dir_arm_valid;
  f.arm_addr = top->dir_arm_addr;
  f.arm_writer = top->dir_arm_writer;
  f.arm_reader = top->dir_arm_reader;
  return f;
}

// Acceptances by the home tracker of what we sent. Requests and WriteBacks
// wait in the tracker's input queues, and count as taken when the allocation
// stage takes them.
static void process_inbound(const Fired &f) {
  for (int k = 0; k < 2; k++) {
    if (!f.alloc[k]) continue;
    watch_allocation(f.alloc_src[k] % kSockets, f.alloc_tag[k]);
    Remote &r = remotes[f.alloc_src[k] % kSockets];
    r.accepted.push_back({cycle, f.alloc_tag[k]});
    if (r.accepted.size() > 256) r.accepted.erase(r.accepted.begin(), r.accepted.begin() + 128);
  }
  for (int c = 0; c < 3; c++) {
    if (!f.in[c]) continue;
    NetIn &in = net_in[c];
    in.holding = false;
    Msg &m = in.cur;
    TRACE(m.addr, "home tracker takes %s opcode %d from socket %d tag %d", c == CLS_REQ ? "REQ" : c == CLS_RSP ? "RSP" : "DAT",
          m.op, m.sock, m.tag);
    Remote &r = remotes[m.sock];
    if (c == CLS_RSP && m.op == RSP_COMP_ACK) {
      auto it = grant_hold.find(m.addr);
      if (it != grant_hold.end() && it->second.sock == m.sock && it->second.entry == m.tag) grant_hold.erase(it);
    }
    if (c == CLS_RSP && m.op == RSP_PUSH_ACK) {
      auto it = grant_hold.find(m.addr);
      if (it != grant_hold.end() && it->second.sock == m.sock && it->second.entry == m.tag) grant_hold.erase(it);
      if ((m.flags & FLAG_KEPT) && (m.flags & FLAG_LATE)) {
        stats.push_acks_late++;
        expect_rpt.insert({RPT_SERVED_LATE, m.sock});
      } else if (m.flags & FLAG_KEPT) {
        stats.push_acks_kept++;
        pushes_open--;
      } else {
        stats.push_acks_dropped++;
        expect_rpt.insert({RPT_DROPPED, m.sock});
        drop_clear[m.addr] = m.sock;
      }
    }
    if ((c == CLS_RSP && m.op == RSP_SNP_RSP) || (c == CLS_DAT && m.op == DAT_SNP_RSP_DATA)) {
      r.snooping.erase(m.addr);
      if (m.flags & FLAG_PUSHED) expect_rpt.insert({(m.flags & FLAG_PUSH_USED) ? RPT_USED : RPT_UNUSED, m.sock});
    }
  }
  if (f.push_taken) {
    push_holding = false;
    stats.pushes_taken++;
    pushes_open++;
    TRACE(push_cur.line, "home tracker takes a push from socket %d to socket %d", push_cur.writer, push_cur.reader);
  }
  if (f.con) {
    con_holding = false;
    TRACE(con_cur.addr, "home tracker takes consult %d", con_cur.tag);
  }
  if (f.srsp) {
    srsp_holding = false;
    auto it = mreqs.find(srsp_cur.tag);
    if (it != mreqs.end()) {
      TRACE(it->second.line, "home tracker takes memory answer %d for m_req %d", srsp_cur.op, srsp_cur.tag);
      it->second.rsp_taken = true;
      mem_release_check(srsp_cur.tag);
    }
  }
  for (int lane = 0; lane < 2; lane++) {
    if (!f.lane[lane]) continue;
    lane_holding[lane] = false;
    auto it = mreqs.find(lane_cur[lane].tag);
    if (it != mreqs.end()) {
      it->second.beats_taken++;
      mem_release_check(lane_cur[lane].tag);
    }
  }
}

static void process_outbound(const Fired &f) {
  for (int c = 0; c < 3; c++) {
    if (!f.out[c]) continue;
    Msg m = f.out_msg[c];
    uint64_t named = m.addr;
    if ((c == OUT_DAT && m.op <= DAT_DATA_M) || (c == OUT_RSP && m.op == RSP_COMP_UPGRADE)) grant_line(m.sock, m.tag, named);
    TRACE(named, "home tracker sends %s opcode %d to socket %d tag %d addr %llx", c == OUT_SNP ? "SNP" : c == OUT_RSP ? "RSP" : "DAT",
          m.op, m.sock, m.tag, (unsigned long long)m.addr);
    if (c == OUT_RSP && m.op == RSP_RETRY) stats.retries_sent++;
    if (c == OUT_DAT && m.op == DAT_PUSH_DATA) expect_issued.push_back(m.sock);
    if (c == OUT_RSP && m.op == RSP_WB_ACK && m.sock < kSockets) {
      auto it = remotes[m.sock].out.find(m.tag);
      if (it != remotes[m.sock].out.end()) it->second.wb_acked = true;
    }
    CHECK(m.sock != home_id && m.sock < kSockets, "message to socket %d", m.sock);
    if (m.sock == home_id) continue;
    std::deque<Msg> &fifo = net_out[c][m.sock];
    m.due = cycle + pick(1, knobs.net_delay);
    if (!fifo.empty() && fifo.back().due > m.due) m.due = fifo.back().due;
    fifo.push_back(m);
  }

  if (f.req) out_seen[0] = false;
  if (f.rsp) out_seen[1] = false;
  for (int lane = 0; lane < 2; lane++)
    if (f.dat[lane]) out_seen[2 + lane] = false;

  // m_req
  if (f.req) {
    done_req = true;
    done_req_tag = f.req_tag;
    uint64_t line = f.req_addr;
    TRACE(line, "m_req opcode %d tag %d accepted, memory %llx local %s", f.req_op, f.req_tag,
          (unsigned long long)mem_value(line), kStateName[local_state.count(line) ? local_state[line] : I]);
    CHECK(f.req_op <= MREQ_WR, "m_req opcode %d", f.req_op);
    CHECK(home_of(line) == home_id && parity(line) == half, "m_req for line %09llx not homed here",
          (unsigned long long)line);
    CHECK(!mreqs.count(f.req_tag) || !mreqs[f.req_tag].req_in, "m_req tag %d reused before its answer was taken",
          f.req_tag);
    stats.mreq[f.req_op & 3]++;
    MemReq &req = mreqs[f.req_tag];
    req.op = f.req_op;
    req.line = line;
    req.req_in = true;
    req.accepted = cycle;
    mreq_lines[line]++;
    if (f.req_op == MREQ_WR) {
      mem_write_progress(f.req_tag);
    } else {
      State &local = local_state[line];
      if (f.req_op == MREQ_RD_OWN) local = I;
      else if (local == M) local = S;
      mem_read_answer(f.req_tag, mem_value(line));
    }
  } else {
    done_req = false;
  }

  // Consult results
  if (f.rsp) {
    done_rsp = true;
    done_rsp_tag = f.rsp_tag;
    auto it = consults.find(f.rsp_tag);
    if (it == consults.end() || it->second.rsp) {
      CHECK(false, "consult result opcode %d for idle consult tag %d", f.rsp_op, f.rsp_tag);
    } else {
      Consult &con = it->second;
      TRACE(con.line, "consult %d result opcode %d accepted", f.rsp_tag, f.rsp_op);
      CHECK(f.rsp_op == MRSP_CONSULT_DONE || f.rsp_op == MRSP_CONSULT_DATA,
            "consult %d of line %09llx answered with opcode %d", f.rsp_tag, (unsigned long long)con.line, f.rsp_op);
      CHECK(f.rsp_addr == con.line, "consult %d result names line %09llx, consult was for %09llx", f.rsp_tag,
            (unsigned long long)f.rsp_addr, (unsigned long long)con.line);
      con.rsp = true;
      con.rsp_op = f.rsp_op;
      consult_progress(f.rsp_tag);
      int tag = f.rsp_tag;
      after_done.push_back([tag]() {
        auto c = consults.find(tag);
        if (c != consults.end() && c->second.finished) consult_release(tag);
      });
    }
  } else {
    done_rsp = false;
  }

  // Data toward the socket
  for (int lane = 0; lane < 2; lane++) {
    done_dat[lane] = false;
    if (!f.dat[lane]) continue;
    int kind = f.dat_kind[lane], tag = f.dat_tag[lane], beat = f.dat_beat[lane];
    LaneTrack &track = out_lane[lane];
    if (track.mid) {
      CHECK(beat == 1 && kind == track.kind && tag == track.tag,
            "ht_sp_dat%d beat %d kind %d tag %d interleaves a line of kind %d tag %d", lane, beat, kind, tag,
            track.kind, track.tag);
      track.mid = false;
      done_dat[lane] = true;
      done_dat_tag[lane] = tag;
    } else {
      CHECK(beat == 0, "ht_sp_dat%d starts a line with beat 1 (kind %d tag %d)", lane, kind, tag);
      track.mid = true;
      track.kind = kind;
      track.tag = tag;
      track.line = f.dat_addr[lane];
      track.since = out_since[2 + lane];
    }
    if (kind == MDAT_CONSULT) {
      auto it = consults.find(tag);
      if (it == consults.end()) {
        CHECK(false, "CONSULT beat for idle consult tag %d", tag);
        continue;
      }
      Consult &con = it->second;
      CHECK(f.dat_addr[lane] == con.line, "CONSULT beat of consult %d names line %09llx", tag,
            (unsigned long long)f.dat_addr[lane]);
      for (int i = 0; i < 8; i++) con.data[beat * 8 + i] = f.dat_data[lane][i];
      con.beats++;
      CHECK(con.beats <= 2, "consult %d got more than two beats", tag);
      consult_progress(tag);
      if (beat == 1)
        after_done.push_back([tag]() {
          auto c = consults.find(tag);
          if (c != consults.end() && c->second.finished) consult_release(tag);
        });
    } else if (kind == MDAT_MEM_WR) {
      MemReq &req = mreqs[tag];
      if (req.req_in) CHECK(f.dat_addr[lane] == req.line, "MEM_WR beat of m_req %d names line %09llx", tag,
                            (unsigned long long)f.dat_addr[lane]);
      for (int i = 0; i < 8; i++) req.data[beat * 8 + i] = f.dat_data[lane][i];
      req.beats++;
      if (!req.req_in) req.line = f.dat_addr[lane];
      mem_write_progress(tag);
    } else {
      CHECK(false, "ht_sp_dat%d carries kind %d", lane, kind);
    }
  }
}

// Directory lookups in flight, by home tracker entry
struct DirOp {
  int op = 0, kind = 0;
  uint64_t line = 0;
  bool behind_alloc = false;
};
static std::map<int, DirOp> dir_ops;

// Issue register entry and line that waited for an allocating lookup of its set
static int behind_entry = -1;
static uint64_t behind_line = 0;

// A request sent when the lookup of a given line issues
struct FireHook {
  bool armed = false;
  uint64_t line = 0;
  int sock = 0;
  uint64_t follow = 0;
  int delay = 0;
};
static FireHook fire_hook;

static bool allocating_lookup(const DirOp &op) {
  return op.op == 0 && (op.kind == KIND_RD_SHARED || op.kind == KIND_RD_OWN || op.kind == KIND_UPGRADE ||
                        op.kind == KIND_CONSULT_OWN);
}

// The vector may name more sockets than hold the line, never fewer, and a
// remote M copy must be the recorded owner
static void check_lookup(const DirOp &op, bool hit, bool owned, int vec) {
  stats.lookups++;
  for (int s = 0; s < kSockets; s++) {
    if (s == home_id) continue;
    State st = remote_state(s, op.line);
    CHECK(st == I || ((vec >> s) & 1),
          "lookup kind %d of line %09llx returns vector %02x (hit %d) without socket %d, which holds it in %s", op.kind,
          (unsigned long long)op.line, vec, hit, s, kStateName[st]);
    CHECK(st != M || (owned && vec == (1 << s)),
          "lookup kind %d of line %09llx returns owned %d vector %02x, but socket %d holds it in M", op.kind,
          (unsigned long long)op.line, owned, vec, s);
  }
}

static void process_events(const Fired &f) {
  if (f.dir_rsp) {
    auto it = dir_ops.find(f.dir_rsp_entry);
    CHECK(it != dir_ops.end(), "directory answers entry %d, which has no operation in flight", f.dir_rsp_entry);
    if (it != dir_ops.end()) {
      TRACE(it->second.line, "directory answers entry %d: hit %d owned %d vector %02x", f.dir_rsp_entry, f.dir_rsp_hit,
            f.dir_rsp_owned, f.dir_rsp_vec);
      const DirOp &op = it->second;
      if (op.op == 0) check_lookup(op, f.dir_rsp_hit, f.dir_rsp_owned, f.dir_rsp_vec);
      if (op.behind_alloc && !f.dir_rsp_hit && f.victim) stats.behind_alloc_full++;
      auto clear = drop_clear.find(op.line);
      if (op.op == 0 && clear != drop_clear.end()) {
        CHECK(!((f.dir_rsp_vec >> clear->second) & 1),
              "lookup of line %09llx after a dropped push still shows consumer %d (vector %02x)",
              (unsigned long long)op.line, clear->second, f.dir_rsp_vec);
        drop_clear.erase(clear);
      }
      // An ownership grant that does not arm the line disarms it
      bool grant = op.op == 0 && (op.kind == KIND_RD_OWN || op.kind == KIND_UPGRADE || op.kind == KIND_CONSULT_OWN);
      if (grant && !f.arm) expect_kill.insert(op.line);
      if (op.op == 0 && f.dir_rsp_hit && op.kind == KIND_RD_SHARED) allow_read_kill.insert(op.line);
      if (op.op == 0 && f.dir_rsp_hit && op.kind == KIND_WRITE_BACK) allow_write_back_kill.insert(op.line);
      if (grant && f.arm)
        CHECK(f.arm_addr == op.line, "arm of line %09llx with the grant of line %09llx",
              (unsigned long long)f.arm_addr, (unsigned long long)op.line);
      dir_ops.erase(it);
    }
  } else if (f.dir_wait) {
    if (dir_ops.count(f.dir_rsp_entry)) {
      TRACE(dir_ops[f.dir_rsp_entry].line, "directory answers entry %d: wait", f.dir_rsp_entry);
      if (dir_ops[f.dir_rsp_entry].behind_alloc) stats.behind_alloc_full++;
    }
    dir_ops.erase(f.dir_rsp_entry);
  }

  // An operation held in D0 while an allocating lookup of its set is in D1 to
  // D3 must see the way that lookup takes, from the lock of its own issue cycle
  if (f.dir_req_wait) {
    for (const auto &it : dir_ops) {
      if (allocating_lookup(it.second) && set_of(it.second.line) == set_of(f.dir_req_addr) &&
          it.second.line != f.dir_req_addr) {
        behind_entry = f.dir_req_entry;
        behind_line = f.dir_req_addr;
      }
    }
  }
  if (f.demote) stats.demotes++;
  if (f.demote_held) stats.demote_held++;
  if (f.demote_held_free) stats.demote_held_free++;
  if (f.demote_loaded) stats.demote_loaded++;
  if (f.dir_req && f.dir_req_op == 0 && fire_hook.armed && f.dir_req_addr == fire_hook.line) {
    fire_hook.armed = false;
    issue(fire_hook.sock, REQ_RD_SHARED, fire_hook.follow, fire_hook.delay);
  }
  if (f.dir_req) {
    bool behind = behind_entry == f.dir_req_entry && behind_line == f.dir_req_addr;
    if (behind) {
      stats.behind_alloc++;
      behind_entry = -1;
    }
    dir_ops[f.dir_req_entry] = {f.dir_req_op, f.dir_req_kind, f.dir_req_addr, behind};
    if (f.dir_req_op == 1 && f.dir_req_kind <= DIR_UPD_CONF_DOWN) dir_updates[f.dir_req_addr][f.dir_req_kind]++;
    CHECK(f.dir_req_op == 0 || f.dir_req_kind <= DIR_UPD_CONF_DOWN, "directory UPDATE of kind %d", f.dir_req_kind);
    TRACE(f.dir_req_addr, "directory op %d kind %d for socket %d entry %d issued", f.dir_req_op, f.dir_req_kind,
          f.dir_req_sock, f.dir_req_entry);
  }

  if (f.retry_ev) stats.retry_events++;
  if (f.read_ev) stats.remote_read_events++;
  if (f.dir_wait) stats.dir_waits++;
  if (f.err) {
    stats.errors_seen++;
    if (f.err_code == 4 && expected_err_line(f.err_addr)) {
    } else if (f.err_code == 4 && expected_errs > 0) {
      expected_errs--;
    } else if (f.err_code == 6 && timeout_report(f.err_addr)) {
    } else if (f.err_code == 6 && f.err_addr == timeout_line) {
      timeouts_seen++;
    } else {
      CHECK(false, "unexpected ht_err code %d for line %09llx", f.err_code, (unsigned long long)f.err_addr);
    }
  }
  if (f.victim) {
    stats.victims++;
    uint64_t line = f.victim_addr;
    CHECK(home_of(line) == home_id && parity(line) == half, "victim line %09llx is not a local line of this half",
          (unsigned long long)line);
    BackInv bi;
    bi.since = cycle;
    for (int s = 0; s < kSockets; s++) {
      if ((f.victim_vec >> s) & 1) bi.need_snoop.insert(s);
      if (s == home_id) continue;
      bool holds = remote_state(s, line) != I;
      auto wb = remotes[s].line_tag.find(line);
      if (wb != remotes[s].line_tag.end() && remotes[s].out[wb->second].op == REQ_WRITE_BACK &&
          !remotes[s].out[wb->second].wb_acked)
        holds = true;
      CHECK(!holds || ((f.victim_vec >> s) & 1),
            "victim line %09llx leaves the directory without socket %d, which holds it (vector %02x)",
            (unsigned long long)line, s, f.victim_vec);
    }
    CHECK(!((f.victim_vec >> home_id) & 1), "victim vector %02x names the home socket", f.victim_vec);
    if (latest_value(line) != mem_value(line)) stats.victims_dirty++;
    backinv[line] = bi;
    victims_seen.push_back(line);
    expect_kill.insert(line);
  }

  // Push reports and disarms
  if (f.rpt) {
    CHECK(f.rpt_kind < RPT_KINDS, "push report of kind %d", f.rpt_kind);
    int kind = f.rpt_kind < RPT_KINDS ? f.rpt_kind : 0;
    stats.rpt[kind]++;
    reports.push_back({cycle, kind, f.rpt_reader});
    if (kind == RPT_ISSUED) {
      CHECK(!expect_issued.empty(), "ISSUED report for socket %d without PushData", f.rpt_reader);
      if (!expect_issued.empty()) {
        CHECK(expect_issued.front() == f.rpt_reader, "ISSUED report names socket %d, PushData went to socket %d",
              f.rpt_reader, expect_issued.front());
        expect_issued.pop_front();
      }
    } else if (kind == RPT_DROPPED || kind == RPT_SERVED_LATE || kind == RPT_USED || kind == RPT_UNUSED) {
      auto it = expect_rpt.find({kind, f.rpt_reader});
      CHECK(it != expect_rpt.end(), "%s report for socket %d without a matching PushAck or snoop answer", kRptName[kind],
            f.rpt_reader);
      if (it != expect_rpt.end()) expect_rpt.erase(it);
      if (kind == RPT_DROPPED || kind == RPT_SERVED_LATE) pushes_open--;
    } else {
      pushes_open--;
    }
  }
  if ((f.rpt_events & 4) && f.rpt_rsp_kind == RPT_SERVED_LATE && (f.rpt_events & ~4)) stats.served_late_met++;
  if (f.ev_issued) stats.ev_push_issued++;
  if (f.kill) {
    stats.kills++;
    auto it = expect_kill.find(f.kill_addr);
    auto read = allow_read_kill.find(f.kill_addr);
    auto write_back = allow_write_back_kill.find(f.kill_addr);
    if (f.kill_late) {
      CHECK(read != allow_read_kill.end(), "late push kill of line %09llx without a RdShared that hit",
            (unsigned long long)f.kill_addr);
      if (read != allow_read_kill.end()) allow_read_kill.erase(read);
    } else if (it != expect_kill.end()) {
      expect_kill.erase(it);
    } else {
      CHECK(write_back != allow_write_back_kill.end(),
            "push kill of line %09llx without a back-invalidation, an unarmed grant or a WriteBack",
            (unsigned long long)f.kill_addr);
      if (write_back != allow_write_back_kill.end()) allow_write_back_kill.erase(write_back);
    }
    armed.erase(f.kill_addr);
  }
  if (f.arm) {
    stats.arms++;
    if (knobs.arm_pushes)
      armed[f.arm_addr] = {f.arm_addr, f.arm_writer, f.arm_reader,
                           cycle + pick(knobs.arm_delay_min, knobs.arm_delay_max)};
  }
}

static void deliver() {
  for (int c = 0; c < 3; c++) {
    for (int s = 0; s < kSockets; s++) {
      std::deque<Msg> &fifo = net_out[c][s];
      while (!fifo.empty() && fifo.front().due <= cycle) {
        Msg m = fifo.front();
        fifo.pop_front();
        if (c == OUT_SNP) remote_snoop(s, m);
        else remote_response(s, c, m);
      }
    }
  }
}

static void reset_models();

static int other(int k) { return (home_id + 1 + k) % kSockets; }

static void step() {
  top->clk = 0;
  drive();
  top->eval();
  Fired f = sample();
  log_ports();
  top->clk = 1;
  top->eval();

  // A message taken from the message layer waits a cycle in its queue
  if (!in_reset && (f.in[0] || f.in[1] || f.in[2]))
    CHECK(!top->ht_idle, "ht_idle high while a message from the message layer waits in its queue");

  // The strobes of the last cycle are now seen by the tracker
  std::vector<std::function<void()>> pending;
  pending.swap(after_done);
  if (!in_reset) {
    process_inbound(f);
    process_outbound(f);
    process_events(f);
    for (auto &fn : pending) fn();
  }
  cycle++;
  if (errors >= max_errors) {
    std::printf("FAIL: stopped after %d errors (seed %llu)\n", errors, (unsigned long long)run_seed);
    std::exit(1);
  }
  if (in_reset) return;
  deliver();
  for (auto it = armed.begin(); it != armed.end();) {
    if (it->second.due <= cycle) {
      PushReq req = it->second;
      req.due = cycle;
      push_queue.push_back(req);
      it = armed.erase(it);
    } else {
      ++it;
    }
  }
  if (knobs.traffic && !knobs.lines.empty() && chance(knobs.stray_push_percent)) {
    PushReq req;
    req.line = knobs.lines[rng() % knobs.lines.size()];
    req.writer = pick(0, kSockets - 1);
    req.reader = other(pick(0, kSockets - 2));
    req.due = cycle;
    if (req.reader != req.writer) push_queue.push_back(req);
  }
  if (knobs.traffic) {
    for (int s : knobs.sources) if (chance(knobs.req_percent)) remote_activity(s);
    home_activity();
  }
}

// ---------------------------------------------------------------------------
// Phase helpers

static bool quiet() {
  for (int s = 0; s < kSockets; s++) {
    if (!remotes[s].out.empty() || !remotes[s].snooping.empty()) return false;
    for (int c = 0; c < 3; c++)
      if (!net_in[c].fifo[s].empty() || !net_out[c][s].empty()) return false;
  }
  for (int c = 0; c < 3; c++) if (net_in[c].holding) return false;
  if (!armed.empty() || !push_queue.empty() || push_holding || pushes_open || !expect_rpt.empty() ||
      !expect_issued.empty())
    return false;
  return consults.empty() && mreqs.empty() && con_fifo.empty() && srsp_pending.empty() &&
         !srsp_holding && lane_fifo[0].empty() && lane_fifo[1].empty() && !lane_holding[0] &&
         !lane_holding[1] && grant_hold.empty() && consult_hold.empty();
}

static void dump_outstanding() {
  int shown = 0;
  std::printf("  outputs: snp %d rsp %d dat %d m_req %d m_rsp %d m_dat %d, readies: req %d rsp %d dat %d con %d, idle %d\n",
              top->ht_msg_snp_valid, top->ht_msg_rsp_valid, top->ht_msg_dat_valid, top->ht_sp_req_valid,
              top->ht_sp_rsp_valid, top->ht_sp_dat_valid, top->msg_ht_req_ready, top->msg_ht_rsp_ready,
              top->msg_ht_dat_ready, top->sp_ht_con_ready, top->ht_idle);
  for (int c = 0; c < 3; c++) {
    size_t queued = 0;
    for (int s = 0; s < kSockets; s++) queued += net_in[c].fifo[s].size();
    std::printf("  inbound class %d: %zu queued, holding %d", c, queued, net_in[c].holding);
    if (net_in[c].holding)
      std::printf(" (opcode %d from socket %d tag %d line %09llx%s)", net_in[c].cur.op, net_in[c].cur.sock,
                  net_in[c].cur.tag, (unsigned long long)net_in[c].cur.addr, net_in[c].cur.resend ? ", a resend" : "");
    std::printf("\n");
  }
  for (int s = 0; s < kSockets; s++)
    if (!remotes[s].retried.empty()) std::printf("  socket %d owed %zu CreditGrants\n", s, remotes[s].retried.size());
  std::printf("  last events:\n");
  for (auto &text : recent) std::printf("%s\n", text.c_str());
  for (int s = 0; s < kSockets; s++) {
    for (auto &entry : remotes[s].out) {
      if (shown++ < 12)
        std::printf("  socket %d tag %d %s line %09llx since cycle %llu%s\n", s, entry.first,
                    kReqName[entry.second.op], (unsigned long long)entry.second.line,
                    (unsigned long long)entry.second.first, entry.second.retried ? " (waiting for CreditGrant)" : "");
    }
  }
  for (auto &entry : consults)
    if (shown++ < 16)
      std::printf("  consult %d %s line %09llx since cycle %llu%s\n", entry.first,
                  entry.second.op ? "ConsultOwn" : "ConsultShared", (unsigned long long)entry.second.line,
                  (unsigned long long)entry.second.issued, entry.second.rsp ? " (answered)" : "");
  for (auto &entry : mreqs)
    if (shown++ < 20)
      std::printf("  m_req %d op %d line %09llx accepted cycle %llu\n", entry.first, entry.second.op,
                  (unsigned long long)entry.second.line, (unsigned long long)entry.second.accepted);
}

// Every transaction must finish within this many cycles
const uint64_t kWatchdog = 15000;

static void watchdog() {
  for (int s = 0; s < kSockets; s++)
    for (auto &entry : remotes[s].out)
      if (cycle - entry.second.first > kWatchdog) {
        CHECK(false, "%s tag %d from socket %d for line %09llx not finished after %llu cycles",
              kReqName[entry.second.op], entry.first, s, (unsigned long long)entry.second.line,
              (unsigned long long)kWatchdog);
        entry.second.first = cycle;
      }
  for (auto &entry : consults)
    if (cycle - entry.second.issued > kWatchdog) {
      CHECK(false, "consult %d for line %09llx not finished after %llu cycles", entry.first,
            (unsigned long long)entry.second.line, (unsigned long long)kWatchdog);
      entry.second.issued = cycle;
    }
}

static bool drain(const char *phase, uint64_t bound = 3 * kWatchdog) {
  bool traffic = knobs.traffic;
  knobs.traffic = false;
  uint64_t start = cycle;
  while (!quiet() && cycle - start < bound) {
    step();
    if ((cycle & 255) == 0) watchdog();
  }
  bool drained = quiet();
  if (drained) {
    for (int i = 0; i < 20; i++) step();
  } else {
    CHECK(false, "%s did not drain within %llu cycles", phase, (unsigned long long)bound);
    dump_outstanding();
  }
  knobs.traffic = traffic;
  return drained;
}

static void run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) {
    step();
    if ((cycle & 255) == 0) watchdog();
  }
}

static void end_checks(const char *phase) {
  for (int s = 0; s < kSockets; s++)
    CHECK(remotes[s].retried.empty(), "%s: socket %d still owed %zu CreditGrants", phase, s,
          remotes[s].retried.size());
  for (auto &entry : backinv) {
    std::string left;
    for (int s : entry.second.need_snoop) left += " " + std::to_string(s);
    CHECK(entry.second.need_snoop.empty(), "%s: victim line %09llx (cycle %llu) never snooped at%s", phase,
          (unsigned long long)entry.first, (unsigned long long)entry.second.since, left.c_str());
  }
  backinv.clear();
  for (auto &entry : memory) {
    uint64_t line = entry.first;
    bool owned = false;
    for (int s = 0; s < kSockets; s++) if (s != home_id && remote_state(s, line) == M) owned = true;
    if (!owned)
      CHECK(entry.second == latest[line], "%s: line %09llx has %llx in memory, newest is %llx", phase,
            (unsigned long long)line, (unsigned long long)entry.second, (unsigned long long)latest[line]);
  }
  CHECK(stats.retry_events == stats.retries_sent, "%s: %llu Retry events against %llu Retry messages", phase,
        (unsigned long long)stats.retry_events, (unsigned long long)stats.retries_sent);
  CHECK(expected_errs == 0, "%s: %d expected error reports missing", phase, expected_errs);
  CHECK(expect_issued.empty(), "%s: %zu PushData without an ISSUED report", phase, expect_issued.size());
  for (auto &e : expect_rpt)
    CHECK(false, "%s: %s report for socket %d missing", phase, kRptName[e.first], e.second);
  expect_rpt.clear();
  for (uint64_t line : expect_kill)
    CHECK(false, "%s: no push kill for line %09llx after its back-invalidation or unarmed grant", phase,
          (unsigned long long)line);
  expect_kill.clear();
  allow_read_kill.clear();
  allow_write_back_kill.clear();
  CHECK(stats.pushes_taken == stats.rpt[RPT_ISSUED] + stats.rpt[RPT_LATE] + stats.rpt[RPT_CANCELLED],
        "%s: %llu pushes taken, but %llu ISSUED, %llu LATE and %llu CANCELLED", phase,
        (unsigned long long)stats.pushes_taken, (unsigned long long)stats.rpt[RPT_ISSUED],
        (unsigned long long)stats.rpt[RPT_LATE], (unsigned long long)stats.rpt[RPT_CANCELLED]);
  CHECK(stats.push_data == stats.rpt[RPT_ISSUED] && stats.ev_push_issued == stats.push_data,
        "%s: %llu PushData, %llu ISSUED reports, %llu issue events", phase, (unsigned long long)stats.push_data,
        (unsigned long long)stats.rpt[RPT_ISSUED], (unsigned long long)stats.ev_push_issued);
  CHECK(stats.push_acks_dropped == stats.rpt[RPT_DROPPED], "%s: %llu dropping PushAcks, %llu DROPPED reports", phase,
        (unsigned long long)stats.push_acks_dropped, (unsigned long long)stats.rpt[RPT_DROPPED]);
  CHECK(stats.push_acks_late == stats.rpt[RPT_SERVED_LATE], "%s: %llu PushAcks with LATE, %llu SERVED_LATE reports",
        phase, (unsigned long long)stats.push_acks_late, (unsigned long long)stats.rpt[RPT_SERVED_LATE]);
  expected_errs = 0;
  CHECK(top->ht_idle && top->dir_idle, "%s: nothing in flight, but ht_idle %d dir_idle %d", phase, top->ht_idle,
        top->dir_idle);
}

static void print_stats(const char *phase, uint64_t start) {
  std::printf("%s: %llu cycles\n", phase, (unsigned long long)(cycle - start));
  std::printf("  requests RdShared %llu RdOwn %llu Upgrade %llu WriteBack %llu\n",
              (unsigned long long)stats.requests[0], (unsigned long long)stats.requests[1],
              (unsigned long long)stats.requests[2], (unsigned long long)stats.requests[3]);
  std::printf("  consults shared %llu own %llu, with data %llu\n", (unsigned long long)stats.consults[0],
              (unsigned long long)stats.consults[1], (unsigned long long)stats.consult_data);
  std::printf("  grants DataS %llu DataM %llu CompUpgrade %llu WbAck %llu (stale %llu), Upgrade to DataM %llu"
              " (copy lost) %llu (copy kept)\n",
              (unsigned long long)stats.grants_s, (unsigned long long)stats.grants_m,
              (unsigned long long)stats.comp_upgrades, (unsigned long long)stats.wb_acks,
              (unsigned long long)stats.stale_wbs, (unsigned long long)stats.upgrade_lost,
              (unsigned long long)stats.upgrade_datam_with_copy);
  std::printf("  snoops shared %llu inv %llu, with data %llu\n", (unsigned long long)stats.snoops[0],
              (unsigned long long)stats.snoops[1], (unsigned long long)stats.snoop_data);
  std::printf("  m_req RD_SHARED %llu RD_OWN %llu WR %llu\n", (unsigned long long)stats.mreq[0],
              (unsigned long long)stats.mreq[1], (unsigned long long)stats.mreq[2]);
  std::printf("  Retry %llu CreditGrant %llu retry events %llu remote read events %llu, resends retried behind"
              " another request of their socket %llu\n",
              (unsigned long long)stats.retries, (unsigned long long)stats.credit_grants,
              (unsigned long long)stats.retry_events, (unsigned long long)stats.remote_read_events,
              (unsigned long long)stats.grants_taken_by_other);
  std::printf("  lookups %llu, back-invalidations %llu (dirty %llu, victim snoops %llu), directory waits %llu, longest request %llu, longest consult %llu cycles\n",
              (unsigned long long)stats.lookups, (unsigned long long)stats.victims, (unsigned long long)stats.victims_dirty, (unsigned long long)stats.victim_snoops,
              (unsigned long long)stats.dir_waits, (unsigned long long)stats.max_latency,
              (unsigned long long)stats.max_consult);
  std::printf("  demoted heads %llu (held by a picker %llu, with the issue register free %llu, loaded into it %llu),"
              " operations held behind an allocation of their set %llu (then missing a full set %llu)\n",
              (unsigned long long)stats.demotes, (unsigned long long)stats.demote_held,
              (unsigned long long)stats.demote_held_free, (unsigned long long)stats.demote_loaded,
              (unsigned long long)stats.behind_alloc, (unsigned long long)stats.behind_alloc_full);
  if (stats.pushes_taken || stats.arms || stats.kills)
    std::printf("  pushes taken %llu, PushData %llu (serving a read %llu), PushAck kept %llu late %llu dropped %llu,"
                " reports ISSUED %llu USED %llu UNUSED %llu DROPPED %llu LATE %llu CANCELLED %llu SERVED_LATE %llu"
                " (%llu beside another report), arms %llu kills %llu\n",
                (unsigned long long)stats.pushes_taken, (unsigned long long)stats.push_data,
                (unsigned long long)stats.push_served_read, (unsigned long long)stats.push_acks_kept,
                (unsigned long long)stats.push_acks_late, (unsigned long long)stats.push_acks_dropped,
                (unsigned long long)stats.rpt[0], (unsigned long long)stats.rpt[1], (unsigned long long)stats.rpt[2],
                (unsigned long long)stats.rpt[3], (unsigned long long)stats.rpt[4], (unsigned long long)stats.rpt[5],
                (unsigned long long)stats.rpt[6], (unsigned long long)stats.served_late_met,
                (unsigned long long)stats.arms, (unsigned long long)stats.kills);
}

static void set_config(int rsv_sock, int rsv_push, int rsv_evict, int shared) {
  top->cfg_ht_rsv_sock = rsv_sock;
  top->cfg_ht_rsv_push = rsv_push;
  top->cfg_ht_rsv_evict = rsv_evict;
  top->cfg_ht_shared = shared;
}

static void reset_models() {
  for (int s = 0; s < kSockets; s++) {
    Remote &r = remotes[s];
    r = Remote();
    for (int t = 0; t < kRtTags; t++) r.free_tags.push_back(t);
    for (int c = 0; c < 3; c++) {
      net_in[c].fifo[s].clear();
      net_out[c][s].clear();
    }
  }
  for (int c = 0; c < 3; c++) net_in[c].holding = false;
  consults.clear();
  consult_lines.clear();
  consult_free.clear();
  for (int t = 0; t < 256; t++) consult_free.push_back(t);
  mreqs.clear();
  mreq_lines.clear();
  con_fifo.clear();
  con_holding = false;
  srsp_pending.clear();
  srsp_holding = false;
  for (int lane = 0; lane < 2; lane++) {
    lane_fifo[lane].clear();
    lane_holding[lane] = false;
    out_lane[lane] = LaneTrack();
  }
  done_req = done_rsp = false;
  done_dat[0] = done_dat[1] = false;
  after_done.clear();
  grant_hold.clear();
  consult_hold.clear();
  backinv.clear();
  dir_ops.clear();
  armed.clear();
  push_queue.clear();
  push_holding = false;
  expect_issued.clear();
  expect_rpt.clear();
  expect_kill.clear();
  allow_read_kill.clear();
  allow_write_back_kill.clear();
  drop_clear.clear();
  pushes_open = 0;
  for (auto &st : stable_out) st = Stability();
  for (int i = 0; i < 4; i++) out_seen[i] = false;
  for (auto &entry : local_state) entry.second = I;
  // A plane reset loses every cached copy, dirty ones included
  for (auto &entry : latest) entry.second = memory[entry.first];
}

static void apply_reset(int cycles) {
  in_reset = true;
  top->rst_n = 0;
  for (int i = 0; i < cycles; i++) step();
  reset_models();
  // Retry decisions cut short by the reset have no message
  stats.retry_events = 0;
  stats.retries_sent = 0;
  top->rst_n = 1;
  in_reset = false;
}

static std::vector<int> remote_ids() {
  std::vector<int> ids;
  for (int s = 0; s < kSockets; s++) if (s != home_id) ids.push_back(s);
  return ids;
}


static void wait_quiet(const char *what) {
  if (!drain(what, 20000)) std::printf("  (%s)\n", what);
}

// ---------------------------------------------------------------------------
// Phase 1: directed flows on an empty directory

static void phase_directed() {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  knobs.traffic = false;
  int a = other(0), b = other(1), c = other(2);
  std::vector<uint64_t> lines;
  for (int i = 0; i < 12; i++) lines.push_back(make_addr(home_id, 0x100 + i, (3 * i + 5) % (1 << kSetBits)));

  // Each flow once
  issue(a, REQ_RD_SHARED, lines[0]);
  wait_quiet("RdShared");
  issue(b, REQ_RD_OWN, lines[1]);
  wait_quiet("RdOwn");
  issue(a, REQ_RD_SHARED, lines[2]);
  wait_quiet("RdShared before Upgrade");
  issue(a, REQ_UPGRADE, lines[2]);
  wait_quiet("Upgrade");
  CHECK(remote_state(a, lines[2]) == M, "Upgrade of line %09llx left socket %d in %s",
        (unsigned long long)lines[2], a, kStateName[remote_state(a, lines[2])]);
  remote_write(b, lines[1]);
  issue(b, REQ_WRITE_BACK, lines[1]);
  wait_quiet("WriteBack");
  CHECK(memory[lines[1]] == latest[lines[1]], "WriteBack of line %09llx did not reach memory",
        (unsigned long long)lines[1]);
  issue_consult(CON_SHARED, lines[3]);
  wait_quiet("ConsultShared on a miss");
  issue_consult(CON_OWN, lines[0]);
  wait_quiet("ConsultOwn against a sharer");
  remote_write(a, lines[2]);
  issue_consult(CON_SHARED, lines[2]);
  wait_quiet("ConsultShared against a dirty owner");
  local_state[lines[0]] = I;

  // RdShared against a dirty remote owner
  issue(b, REQ_RD_OWN, lines[4]);
  wait_quiet("RdOwn before RdShared");
  remote_write(b, lines[4]);
  uint64_t writes = stats.mreq[MREQ_WR];
  issue(a, REQ_RD_SHARED, lines[4]);
  wait_quiet("RdShared against a dirty owner");
  CHECK(stats.mreq[MREQ_WR] == writes + 1, "RdShared against a dirty owner wrote memory %llu times",
        (unsigned long long)(stats.mreq[MREQ_WR] - writes));

  // An Upgrade travels while its copy is invalidated
  issue(a, REQ_RD_SHARED, lines[5]);
  issue(c, REQ_RD_SHARED, lines[5]);
  wait_quiet("sharers before the lost Upgrade");
  uint64_t lost = stats.upgrade_lost;
  issue(c, REQ_RD_OWN, lines[5]);
  issue(a, REQ_UPGRADE, lines[5], 400);
  wait_quiet("lost Upgrade");
  CHECK(stats.upgrade_lost == lost + 1, "the Upgrade whose copy was invalidated did not get DataM");
  CHECK(remote_state(a, lines[5]) == M && remote_state(c, lines[5]) == I, "lost Upgrade: final states %s",
        holders(lines[5]).c_str());

  // RdOwn against a remote dirty owner
  issue(b, REQ_RD_OWN, lines[6]);
  wait_quiet("owner before RdOwn");
  remote_write(b, lines[6]);
  uint64_t reads = stats.mreq[MREQ_RD_SHARED] + stats.mreq[MREQ_RD_OWN];
  issue(c, REQ_RD_OWN, lines[6]);
  wait_quiet("RdOwn against a dirty owner");
  CHECK(stats.mreq[MREQ_RD_SHARED] + stats.mreq[MREQ_RD_OWN] == reads,
        "RdOwn against a dirty owner read memory");
  CHECK(remote_state(c, lines[6]) == M, "RdOwn against a dirty owner: requester holds %s", kStateName[remote_state(c, lines[6])]);

  // A WriteBack overtaken by a snoop is stale, so only the RdShared writes memory
  uint64_t wb_line = lines[9];
  issue(b, REQ_RD_OWN, wb_line);
  wait_quiet("owner before the stale WriteBack");
  remote_write(b, wb_line);
  writes = stats.mreq[MREQ_WR];
  uint64_t stale = stats.stale_wbs;
  issue(b, REQ_WRITE_BACK, wb_line, 300);
  issue(c, REQ_RD_SHARED, wb_line, 1);
  wait_quiet("stale WriteBack");
  CHECK(stats.stale_wbs == stale + 1, "stale WriteBack: the snoop did not reach the write-back copy");
  CHECK(stats.mreq[MREQ_WR] == writes + 1, "stale WriteBack: memory written %llu times, once expected",
        (unsigned long long)(stats.mreq[MREQ_WR] - writes));

  // A consult result held while a remote RdOwn of the line arrives
  uint64_t held_line = lines[7];
  hold_sp_rsp = true;
  int con = issue_consult(CON_OWN, held_line);
  uint64_t limit = cycle + 2000;
  while (!top->ht_sp_rsp_valid && cycle < limit) step();
  CHECK(top->ht_sp_rsp_valid, "held consult: ConsultOwn %d on an empty line was not answered", con);
  issue(b, REQ_RD_OWN, held_line, 1);
  uint64_t held = cycle;
  while (cycle < held + 300) {
    step();
    CHECK(!(top->ht_sp_req_valid && top->ht_sp_req_addr == held_line),
          "held consult: m_req for line %09llx presented while ConsultOwn %d is not accepted", (unsigned long long)held_line, con);
  }
  hold_sp_rsp = false;
  wait_quiet("held consult");
  CHECK(remote_state(b, held_line) == M && local_state[held_line] == I, "held consult: final states %s", holders(held_line).c_str());

  // Unexpected messages
  Msg stray;
  stray.op = RSP_COMP_ACK;
  stray.tag = kHtEntries - 1;
  stray.addr = lines[8];
  expected_errs++;
  send(CLS_RSP, a, stray, 1);
  run(200);
  CHECK(expected_errs == 0, "CompAck for idle entry %d was not logged as error 4", kHtEntries - 1);
  expected_errs = 0;
  int tag = issue(c, REQ_RD_SHARED, make_addr(other(3), 0x55, 7));
  if (tag >= 0) remotes[c].out[tag].expect_err = true;
  expected_errs++;
  wait_quiet("request homed elsewhere");
  run(50);

  // An entry past the tracker timeout is logged and still completes
  uint64_t slow = lines[10];
  top->cfg_trk_timeout = 300;
  knobs.ack_min = knobs.ack_delay = 700;
  timeout_line = slow;
  issue(a, REQ_RD_SHARED, slow);
  wait_quiet("tracker timeout");
  CHECK(timeouts_seen >= 1, "RdShared of line %09llx waited 700 cycles for CompAck, but no timeout was logged",
        (unsigned long long)slow);
  CHECK(remote_state(a, slow) == S, "timed-out RdShared left socket %d in %s", a, kStateName[remote_state(a, slow)]);
  knobs.ack_min = Knobs().ack_min;
  knobs.ack_delay = Knobs().ack_delay;
  top->cfg_trk_timeout = 0x100000;
  run(20);
  timeout_line = ~0ull;
  std::printf("tracker timeout reported %d times\n", timeouts_seen);

  end_checks("directed");
  print_stats("directed flows", start);
}

// One source runs out of its reserve and the shared pool
static int exhaust_pool[4] = {2, 1, 2, 2};
static int exhaust_requests = 10;
static int exhaust_sources = 1;
static int exhaust_consults = 0;

static void phase_exhaust() {
  uint64_t start = cycle;
  stats = Stats();
  Stats before = stats;
  knobs = Knobs();
  knobs.mem_min = 200;
  knobs.mem_max = 300;
  set_config(exhaust_pool[0], exhaust_pool[1], exhaust_pool[2], exhaust_pool[3]);
  run(10);
  for (int k = 0; k < exhaust_sources; k++)
    for (int i = 0; i < exhaust_requests; i++)
      issue(other(k), i % 3 == 2 ? REQ_RD_OWN : REQ_RD_SHARED, make_addr(home_id, 0x200 + 16 * k + i, 40 + i), 1);
  for (int i = 0; i < exhaust_consults; i++) issue_consult(i & 1, make_addr(home_id, 0x300 + i, 80 + i));
  drain("exhausted pool");
  uint64_t retries = stats.retries - before.retries;
  uint64_t grants = stats.credit_grants - before.credit_grants;
  int room = exhaust_sources * exhaust_pool[0] + exhaust_pool[3];
  CHECK(int(retries) >= exhaust_sources * exhaust_requests - room, "exhausted pool: %d requests against %d entries got only %llu Retries",
        exhaust_sources * exhaust_requests, room, (unsigned long long)retries);
  CHECK(grants == retries, "exhausted pool: %llu Retries against %llu CreditGrants", (unsigned long long)retries,
        (unsigned long long)grants);
  end_checks("exhausted pool");
  print_stats("exhausted pool", start);
}

// A WriteBack that finds no entry must get Retry. Here its writer answers a
// consult's snoop from the write-back copy, and that answer travels behind
// the WriteBack on the same DAT channel, so holding the WriteBack deadlocks.
static void phase_full_pool_writeback() {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  set_config(1, 1, 2, 0);
  run(10);
  int a = other(0);
  uint64_t owned = make_addr(home_id, 0x500, 90);
  uint64_t busy = make_addr(home_id, 0x501, 91);
  issue(a, REQ_RD_OWN, owned);
  wait_quiet("owner before the full pool");
  remote_write(a, owned);
  knobs.mem_min = knobs.mem_max = 600;
  issue(a, REQ_RD_SHARED, busy, 1);
  run(60);
  issue(a, REQ_WRITE_BACK, owned, 1);
  run(30);
  issue_consult(CON_OWN, owned);
  drain("WriteBack against a full pool", 8000);
  CHECK(stats.retries >= 1, "WriteBack against a full pool was not retried");
  end_checks("WriteBack against a full pool");
  print_stats("WriteBack against a full pool", start);
  set_config(kRsvSock, kRsvPush, kRsvEvict, kShared);
}

// A Retry that cannot leave because the RSP channel is held. Meanwhile the
// socket's only reserved entry frees and is held for it, and its next
// request, queued behind the retried one, takes that entry. The resend after
// the CreditGrant then finds no entry and must get Retry once more.
static bool accepted_tag(int sock, int tag) {
  for (auto &acc : remotes[sock].accepted)
    if (acc.second == tag) return true;
  return false;
}

static void phase_grant_before_retry() {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  knobs.mem_min = knobs.mem_max = 150;
  set_config(1, 1, 2, 0);
  run(10);
  int a = other(0);
  uint64_t met = taken_before_retry_message;
  remotes[a].accepted.clear();
  int first = issue(a, REQ_RD_SHARED, make_addr(home_id, 0x520, 92), 1);
  for (int i = 0; i < 100 && !accepted_tag(a, first); i++) step();
  hold_net_rsp = true;
  issue(a, REQ_RD_SHARED, make_addr(home_id, 0x521, 93), 1);
  int third = issue(a, REQ_RD_SHARED, make_addr(home_id, 0x522, 94), 2);
  for (int i = 0; i < 1000 && !accepted_tag(a, third); i++) step();
  CHECK(accepted_tag(a, third), "request queued behind a Retry was not taken while the Retry was held");
  hold_net_rsp = false;
  drain("CreditGrant before its Retry left", 8000);
  CHECK(taken_before_retry_message > met, "the resend after CreditGrant did not meet the entry taken behind its Retry");
  end_checks("CreditGrant before its Retry left");
  print_stats("CreditGrant before its Retry left", start);
  set_config(kRsvSock, kRsvPush, kRsvEvict, kShared);
}

// HT_RSV and HT_SHARED can be written at any time. One socket's requests
// fill its reserve and the pool, and the split is then lowered under them, so
// its next request gets Retry. Once the old entries have freed, the lowered
// split binds exactly. Random traffic with consults and pushes follows, with
// the split rewritten every few hundred cycles.
static void phase_split_change(uint64_t cycles) {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  knobs.mem_min = knobs.mem_max = 400;
  set_config(2, 1, 2, 2);
  run(10);
  int a = other(0);
  for (int i = 0; i < 4; i++) issue(a, REQ_RD_SHARED, make_addr(home_id, 0x540 + i, 100 + i), 1);
  run(60);
  CHECK(stats.retries == 0, "split change: %llu Retries for 4 requests against a reserve of 2 and a pool of 2",
        (unsigned long long)stats.retries);
  CHECK(!top->ht_idle, "split change: home tracker idle with 4 requests open");
  set_config(1, 1, 2, 0);
  run(5);
  issue(a, REQ_RD_SHARED, make_addr(home_id, 0x544, 104), 1);
  run(60);
  CHECK(stats.retries == 1, "split change: %llu Retries for a request over a reserve lowered to 1 and no pool",
        (unsigned long long)stats.retries);
  drain("split lowered under open requests", 8000);
  uint64_t before = stats.retries;
  for (int i = 0; i < 3; i++) issue(a, REQ_RD_SHARED, make_addr(home_id, 0x548 + i, 108 + i), 1);
  drain("requests after the split was lowered", 8000);
  CHECK(stats.retries - before == 2, "split change: %llu Retries for 3 requests against a reserve of 1 and no pool",
        (unsigned long long)(stats.retries - before));
  end_checks("split lowered under open requests");

  knobs = Knobs();
  knobs.traffic = true;
  knobs.sources = remote_ids();
  knobs.arm_pushes = true;
  knobs.arm_delay_min = 20;
  knobs.arm_delay_max = 300;
  knobs.stray_push_percent = 2;
  knobs.req_percent = 8;
  knobs.consult_percent = 4;
  knobs.max_out = 4;
  int count = pick(4, 12);
  for (int i = 0; i < count; i++) knobs.lines.push_back(random_line(home_id));
  int writes = 0, busy_writes = 0;
  for (uint64_t done = 0; done < cycles;) {
    uint64_t span = pick(50, 400);
    run(span);
    done += span;
    // Every reserve stays at one or more, so consults and back-invalidations always find an entry in the end
    set_config(pick(1, 4), pick(1, 3), pick(1, 3), pick(0, 6));
    writes++;
    if (!top->ht_idle) busy_writes++;
  }
  knobs.traffic = false;
  knobs.arm_pushes = false;
  drain("split changes under random traffic");
  CHECK(busy_writes > 0, "split change: none of %d split writes met an open entry", writes);
  end_checks("split changes under random traffic");
  std::printf("split changes: %d writes, %d with the home tracker busy\n", writes, busy_writes);
  print_stats("split changes", start);
  set_config(kRsvSock, kRsvPush, kRsvEvict, kShared);
}

// Phase 2: random traffic on a few lines with a tiny shared pool
static int random_lines = 0, random_sources = 0, random_consults = 4;

static void phase_random(uint64_t cycles) {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  set_config(1, 1, 2, 2);
  knobs.traffic = true;
  knobs.sources = remote_ids();
  int count = pick(4, 16);
  if (random_lines) count = random_lines;
  if (random_sources) knobs.sources.resize(random_sources);
  for (int i = 0; i < count; i++) knobs.lines.push_back(random_line(home_id));
  knobs.req_percent = 8;
  knobs.consult_percent = random_consults;
  knobs.max_out = 4;
  run(cycles);
  knobs.traffic = false;
  drain("random traffic");
  end_checks("random traffic");
  std::printf("random traffic on %d lines\n", count);
  print_stats("random traffic", start);
}

// Phase 3: one directory set overfilled, so victims with holders are back-invalidated
static void phase_backinv(uint64_t cycles) {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  set_config(kRsvSock, kRsvPush, kRsvEvict, kShared);
  knobs.traffic = true;
  knobs.sources = remote_ids();
  uint64_t set = rng() & ((1ull << kSetBits) - 1);
  for (int i = 0; i < 3 * kWays; i++) knobs.lines.push_back(make_addr(home_id, 0x400 + 7 * i, set));
  knobs.req_percent = 10;
  knobs.consult_percent = 3;
  knobs.drop_percent = 2;
  knobs.wb_percent = 10;
  knobs.own_percent = 50;
  knobs.write_percent = 80;
  knobs.max_out = 6;
  uint64_t victims = stats.victims;
  run(cycles);
  knobs.traffic = false;
  drain("back-invalidation");
  CHECK(stats.victims > victims, "back-invalidation: %d lines in set %llx held remotely, but no victim had holders",
        3 * kWays, (unsigned long long)set);
  // The two races of the picker's registered winners and the lock compare
  // must both have happened
  CHECK(stats.demote_held > 0, "back-invalidation: no head was demoted while a picker held it as its winner");
  CHECK(stats.behind_alloc_full > 0,
        "back-invalidation: no operation that waited in D0 behind an allocating lookup of its set then missed in the"
        " full set");
  end_checks("back-invalidation");
  print_stats("back-invalidation", start);
}

// Phase 9: a full set whose ways are all locked but one, and a request for
// that way's line timed to reach the allocation stage as a new line's lookup
// chooses it as victim. The back-invalidation then demotes the new head while
// its directory picker holds it and the issue register is free, and the head
// must look up only after the back-invalidation and miss.
static void phase_demote_race() {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  set_config(kRsvSock, kRsvPush, kRsvEvict, kShared);
  std::vector<int> ids = remote_ids();
  int a = ids[0], b = ids[1], c = ids[2], d = ids[3];
  for (int trial = 0; trial < 8; trial++) {
    uint64_t set = rng() & ((1ull << kSetBits) - 1);
    std::vector<uint64_t> lines;
    for (int i = 0; i <= kWays; i++) lines.push_back(make_addr(home_id, 0x600 + 97 * trial + 11 * i, set));
    for (int i = 0; i < kWays; i++) issue(a, REQ_RD_SHARED, lines[i]);
    wait_quiet("demotion race: set filled");
    knobs.ack_min = knobs.ack_delay = 1500;
    for (int i = 0; i < kWays - 1; i++) issue(b, REQ_RD_SHARED, lines[i]);
    run(400);
    fire_hook = {true, lines[kWays], d, lines[kWays - 1], trial % 4};
    issue(c, REQ_RD_SHARED, lines[kWays]);
    run(50);
    CHECK(!fire_hook.armed, "demotion race: the lookup of line %09llx did not issue", (unsigned long long)lines[kWays]);
    fire_hook.armed = false;
    knobs.ack_min = Knobs().ack_min;
    knobs.ack_delay = Knobs().ack_delay;
    wait_quiet("demotion race");
  }
  CHECK(stats.demote_held_free > 0,
        "demotion race: no head was demoted while its picker held it and the issue register was free");
  CHECK(stats.demote_loaded > 0, "demotion race: no demoted head was loaded into the issue register in its demotion cycle");
  end_checks("demotion race");
  print_stats("demotion race", start);
}

// Phase 4: reset in mid-traffic, then a request in the first cycle after it
static void phase_reset(uint64_t cycles) {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  set_config(kRsvSock, kRsvPush, kRsvEvict, kShared);
  knobs.traffic = true;
  knobs.sources = remote_ids();
  for (int i = 0; i < 8; i++) knobs.lines.push_back(random_line(home_id));
  knobs.req_percent = 10;
  run(cycles / 2);
  apply_reset(6);

  // First cycle after reset
  int a = other(0);
  uint64_t first = knobs.lines[0];
  int tag = issue(a, REQ_RD_OWN, first, 0);
  net_in[CLS_REQ].cur = net_in[CLS_REQ].fifo[a].front();
  net_in[CLS_REQ].fifo[a].pop_front();
  net_in[CLS_REQ].holding = true;
  int con = issue_consult(CON_SHARED, knobs.lines[1]);
  con_cur = con_fifo.front();
  con_fifo.pop_front();
  con_holding = true;
  issue(other(1), REQ_RD_SHARED, knobs.lines[2], 0);
  issue(other(2), REQ_RD_SHARED, knobs.lines[2], 0);
  issue(other(3), REQ_RD_OWN, knobs.lines[3], 0);
  uint64_t after = cycle;
  knobs.traffic = false;
  drain("requests after reset", 20000);
  std::printf("reset: RdOwn tag %d and consult %d presented in cycle %llu after reset\n", tag, con,
              (unsigned long long)after);
  knobs.traffic = true;
  run(cycles / 2);
  knobs.traffic = false;
  drain("traffic after reset");
  end_checks("reset");
  print_stats("reset", start);
}

// ---------------------------------------------------------------------------
// Phase 5: push flows

// One directory entry, read from the bank models
struct DirEntry {
  bool found = false, owned = false;
  int vec = 0, writer = 0, reader = 0, conf = 0;
};

static DirEntry dir_entry(uint64_t line) {
  const int tag_bits = 34 - kSetBits - 1;
  const int entry_bits = tag_bits + 1 + kSockets + 6 + 2;
  top->peek_set = set_of(line);
  top->eval();
  DirEntry result;
  for (int way = 0; way < kWays; way++) {
    int lsb = way * entry_bits;
    uint64_t tag = get_wide(top->peek_row.data(), lsb + 17, tag_bits);
    int vec = int(get_wide(top->peek_row.data(), lsb + 8, kSockets));
    bool owned = get_wide(top->peek_row.data(), lsb + 16, 1);
    if (owned && vec == 0) continue;
    if (tag != line >> (kSetBits + 1)) continue;
    result.found = true;
    result.owned = owned;
    result.vec = vec;
    result.conf = int(get_wide(top->peek_row.data(), lsb, 2));
    result.reader = int(get_wide(top->peek_row.data(), lsb + 2, 3));
    result.writer = int(get_wide(top->peek_row.data(), lsb + 5, 3));
  }
  return result;
}

static void push_now(uint64_t line, int writer, int reader) {
  PushReq req;
  req.line = line;
  req.writer = writer;
  req.reader = reader;
  req.due = cycle;
  push_queue.push_back(req);
}

// The reports since the mark, as text, for the messages
static std::string reports_since(size_t mark) {
  std::string text;
  for (size_t i = mark; i < reports.size(); i++)
    text += std::string(" ") + kRptName[reports[i].kind] + "(" + std::to_string(reports[i].reader) + ")";
  return text.empty() ? " none" : text;
}

static bool reported(size_t mark, int kind, int reader) {
  for (size_t i = mark; i < reports.size(); i++)
    if (reports[i].kind == kind && reports[i].reader == reader) return true;
  return false;
}

static int updates(uint64_t line, int kind) {
  auto it = dir_updates.find(line);
  return it == dir_updates.end() ? 0 : it->second[kind];
}

static void phase_push_directed() {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  set_config(kRsvSock, kRsvPush, kRsvEvict, kShared);
  top->cfg_push_thresh = 3;
  knobs.push_keep_percent = 100;
  int w = other(0), r = other(1), x = other(2);
  std::vector<uint64_t> lines;
  for (int i = 0; i < 12; i++) lines.push_back(make_addr(home_id, 0x700 + i, (7 * i + 11) % (1 << kSetBits)));
  size_t mark;

  // Remote producer with a clean line
  issue(w, REQ_RD_OWN, lines[0]);
  wait_quiet("owner before a clean push");
  mark = reports.size();
  push_now(lines[0], w, r);
  wait_quiet("push from a clean remote producer");
  CHECK(reports.size() == mark + 1 && reported(mark, RPT_ISSUED, r), "clean push: reports%s, ISSUED(%d) expected",
        reports_since(mark).c_str(), r);
  CHECK(remote_state(r, lines[0]) == S && remote_state(w, lines[0]) != M, "clean push: final states %s",
        holders(lines[0]).c_str());
  DirEntry e = dir_entry(lines[0]);
  CHECK(e.found && !e.owned && e.vec == ((1 << w) | (1 << r)),
        "clean push: directory entry found %d owned %d vector %02x, producer %d and consumer %d as sharers expected",
        e.found, e.owned, e.vec, w, r);

  // Remote producer with a dirty line: the data also goes to memory
  issue(w, REQ_RD_OWN, lines[1]);
  wait_quiet("owner before a dirty push");
  remote_write(w, lines[1]);
  uint64_t writes = stats.mreq[MREQ_WR];
  mark = reports.size();
  push_now(lines[1], w, r);
  wait_quiet("push from a dirty remote producer");
  CHECK(reported(mark, RPT_ISSUED, r), "dirty push: reports%s", reports_since(mark).c_str());
  CHECK(stats.mreq[MREQ_WR] == writes + 1 && memory[lines[1]] == latest[lines[1]],
        "dirty push: %llu memory writes, memory %llx, newest %llx", (unsigned long long)(stats.mreq[MREQ_WR] - writes),
        (unsigned long long)memory[lines[1]], (unsigned long long)latest[lines[1]]);
  CHECK(remote_state(r, lines[1]) == S, "dirty push: consumer holds %s", kStateName[remote_state(r, lines[1])]);

  // The home socket as producer: a memory read downgrades the local owner
  issue_consult(CON_OWN, lines[2]);
  wait_quiet("local owner before a push");
  uint64_t stamp = new_stamp();
  memory[lines[2]] = stamp;
  latest[lines[2]] = stamp;
  uint64_t reads = stats.mreq[MREQ_RD_SHARED];
  mark = reports.size();
  push_now(lines[2], home_id, r);
  wait_quiet("push from the home socket");
  CHECK(reported(mark, RPT_ISSUED, r), "push from the home socket: reports%s", reports_since(mark).c_str());
  CHECK(stats.mreq[MREQ_RD_SHARED] == reads + 1 && local_state[lines[2]] == S && remote_state(r, lines[2]) == S,
        "push from the home socket: %llu memory reads, final states %s",
        (unsigned long long)(stats.mreq[MREQ_RD_SHARED] - reads), holders(lines[2]).c_str());
  e = dir_entry(lines[2]);
  CHECK(e.found && !e.owned && e.vec == (1 << r), "push from the home socket: directory vector %02x owned %d", e.vec,
        e.owned);

  // The producer lost the line: cancelled at the re-read
  issue(w, REQ_RD_OWN, lines[3]);
  wait_quiet("owner before a cancelled push");
  issue(x, REQ_RD_OWN, lines[3]);
  wait_quiet("new owner before a cancelled push");
  uint64_t pushed = stats.push_data;
  mark = reports.size();
  push_now(lines[3], w, r);
  wait_quiet("cancelled push");
  CHECK(reports.size() == mark + 1 && reported(mark, RPT_CANCELLED, r) && stats.push_data == pushed,
        "cancelled push: reports%s", reports_since(mark).c_str());

  // The consumer already holds the line
  issue(w, REQ_RD_OWN, lines[4]);
  wait_quiet("owner before a late push");
  issue(r, REQ_RD_SHARED, lines[4]);
  wait_quiet("consumer read before a late push");
  mark = reports.size();
  push_now(lines[4], w, r);
  wait_quiet("late push");
  CHECK(reports.size() == mark + 1 && reported(mark, RPT_LATE, r), "push to a holder: reports%s",
        reports_since(mark).c_str());

  // The consumer's read joins the line behind the push before it looks up.
  // A first push to x holds the line until its slow PushAck.
  issue_consult(CON_OWN, lines[5]);
  wait_quiet("local owner before a queued read");
  knobs.push_ack_min = knobs.push_ack_delay = 600;
  mark = reports.size();
  push_now(lines[5], home_id, x);
  run(200);
  push_now(lines[5], home_id, r);
  run(40);
  issue(r, REQ_RD_SHARED, lines[5], 1);
  wait_quiet("read queued behind a push");
  knobs.push_ack_min = Knobs().push_ack_min;
  knobs.push_ack_delay = Knobs().push_ack_delay;
  CHECK(reports.size() == mark + 2 && reported(mark, RPT_ISSUED, x) && reported(mark, RPT_LATE, r),
        "push with the consumer queued: reports%s, ISSUED(%d) LATE(%d) expected", reports_since(mark).c_str(), x, r);
  CHECK(remote_state(r, lines[5]) == S, "queued read after a late push left the consumer in %s",
        kStateName[remote_state(r, lines[5])]);

  // A dropped push: the consumer's bit is cleared before the line is released
  issue(w, REQ_RD_OWN, lines[6]);
  wait_quiet("owner before a dropped push");
  knobs.push_keep_percent = 0;
  mark = reports.size();
  push_now(lines[6], w, r);
  issue(x, REQ_RD_SHARED, lines[6], 60);
  wait_quiet("dropped push");
  knobs.push_keep_percent = 100;
  CHECK(reported(mark, RPT_ISSUED, r) && reported(mark, RPT_DROPPED, r), "dropped push: reports%s",
        reports_since(mark).c_str());
  CHECK(updates(lines[6], DIR_UPD_CLEAR) == 1 && updates(lines[6], DIR_UPD_CONF_DOWN) == 1,
        "dropped push: %d CLEAR and %d CONF_DOWN updates, one each expected", updates(lines[6], DIR_UPD_CLEAR),
        updates(lines[6], DIR_UPD_CONF_DOWN));
  e = dir_entry(lines[6]);
  CHECK(e.found && !((e.vec >> r) & 1) && ((e.vec >> x) & 1), "dropped push: directory vector %02x", e.vec);

  // A used and an unused pushed copy, reported by the SnpInv answers
  remotes[r].cache[lines[0]].used = true;
  int conf = dir_entry(lines[0]).conf;
  mark = reports.size();
  issue(x, REQ_RD_OWN, lines[0]);
  wait_quiet("used pushed copy");
  CHECK(reported(mark, RPT_USED, r) && updates(lines[0], DIR_UPD_CONF_UP) == 1, "used push: reports%s, %d CONF_UP",
        reports_since(mark).c_str(), updates(lines[0], DIR_UPD_CONF_UP));
  int expected_conf = std::min(3, std::max(0, conf - 1) + 1);
  CHECK(dir_entry(lines[0]).conf == expected_conf, "used push: confidence %d, %d expected", dir_entry(lines[0]).conf,
        expected_conf);
  remotes[r].cache[lines[1]].used = false;
  mark = reports.size();
  issue(x, REQ_RD_OWN, lines[1]);
  wait_quiet("unused pushed copy");
  CHECK(reported(mark, RPT_UNUSED, r) && updates(lines[1], DIR_UPD_CONF_DOWN) == 1,
        "unused push: reports%s, %d CONF_DOWN", reports_since(mark).c_str(), updates(lines[1], DIR_UPD_CONF_DOWN));

  // PushData reaches the consumer while its own RdShared travels. Its
  // PushAck carries KEPT and LATE and gives exactly one SERVED_LATE report
  // and no directory update, so the confidence moves only by the RdShared,
  // which the home serves after the PushAck. The second round finds the
  // consumer already the last reader, where that read raises it.
  for (int round = 0; round < 2; round++) {
    size_t owner_mark = reports.size();
    issue(w, REQ_RD_OWN, lines[7]);
    wait_quiet("owner before a push against a read");
    CHECK(reports.size() == owner_mark, "SnpInv of a copy that a push served: reports%s",
          reports_since(owner_mark).c_str());
    DirEntry before = dir_entry(lines[7]);
    std::array<int, 3> updates_before = dir_updates[lines[7]];
    uint64_t served = stats.push_served_read, grants = stats.grants_s;
    mark = reports.size();
    issue(r, REQ_RD_SHARED, lines[7], 300);
    push_now(lines[7], w, r);
    wait_quiet("push against a read");
    int served_late = 0;
    for (size_t i = mark; i < reports.size(); i++) served_late += reports[i].kind == RPT_SERVED_LATE;
    CHECK(reports.size() == mark + 2 && reported(mark, RPT_ISSUED, r) && reported(mark, RPT_SERVED_LATE, r) &&
              served_late == 1 && stats.push_served_read == served + 1 && stats.grants_s == grants + 1,
          "push against a read, round %d: reports%s, ISSUED(%d) SERVED_LATE(%d) expected, %llu reads served from the"
          " push, %llu DataS",
          round, reports_since(mark).c_str(), r, r, (unsigned long long)(stats.push_served_read - served),
          (unsigned long long)(stats.grants_s - grants));
    CHECK(dir_updates[lines[7]] == updates_before, "push against a read, round %d: %d CLEAR, %d CONF_UP, %d CONF_DOWN",
          round, dir_updates[lines[7]][0] - updates_before[0], dir_updates[lines[7]][1] - updates_before[1],
          dir_updates[lines[7]][2] - updates_before[2]);
    int expected_conf = before.reader == r ? std::min(3, before.conf + 1) : std::max(0, before.conf - 1);
    e = dir_entry(lines[7]);
    CHECK(before.found && before.writer == w && e.found && e.reader == r && ((e.vec >> r) & 1) &&
              e.conf == expected_conf,
          "push against a read, round %d: reader %d vector %02x confidence %d, reader %d and confidence %d expected",
          round, e.reader, e.vec, e.conf, r, expected_conf);
    if (round == 1) CHECK(before.reader == r, "second push against a read: last reader %d, %d expected", before.reader, r);
  }

  // The producer asks for the line again while its downgrade travels
  issue(w, REQ_RD_OWN, lines[8]);
  wait_quiet("owner before a producer's new request");
  knobs.snoop_keep_percent = 100;
  uint64_t upgrades = stats.comp_upgrades;
  push_now(lines[8], w, r);
  uint64_t limit = cycle + 2000;
  while (remote_state(w, lines[8]) == M && cycle < limit) step();
  issue(w, remote_state(w, lines[8]) == S ? REQ_UPGRADE : REQ_RD_OWN, lines[8], 1);
  wait_quiet("producer's request behind its push");
  knobs.snoop_keep_percent = Knobs().snoop_keep_percent;
  CHECK(stats.comp_upgrades == upgrades + 1 && remote_state(w, lines[8]) == M && remote_state(r, lines[8]) == I,
        "producer's Upgrade behind its push: %llu CompUpgrade, final states %s",
        (unsigned long long)(stats.comp_upgrades - upgrades), holders(lines[8]).c_str());

  end_checks("push flows");
  print_stats("push flows", start);
}

// A SERVED_LATE report registered in the same cycle as a CANCELLED one. The
// consumer's PushAck comes a fixed time after its PushData, so a second push,
// cancelled at its re-read, is started one cycle later in each try until the
// two reports meet. Every try must give exactly its three reports.
static void phase_push_reports_meet() {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  set_config(kRsvSock, kRsvPush, kRsvEvict, kShared);
  top->cfg_push_thresh = 3;
  knobs.valid_percent = 100;
  knobs.ready_percent = 100;
  knobs.net_delay = 1;
  knobs.answer_delay = 1;
  knobs.push_keep_percent = 100;
  knobs.push_ack_min = knobs.push_ack_delay = 20;
  int w = other(0), r = other(1), x = other(2);
  uint64_t served_line = make_addr(home_id, 0xb00, 0x15 % (1 << kSetBits));
  uint64_t cancelled_line = make_addr(home_id, 0xb01, 0x2a % (1 << kSetBits));
  issue(x, REQ_RD_OWN, cancelled_line);
  wait_quiet("owner of the line whose push is cancelled");

  bool met = false;
  int tries = 0;
  for (int offset = 0; offset < 60 && !met; offset++) {
    tries++;
    issue(w, REQ_RD_OWN, served_line);
    wait_quiet("producer before a served push");
    size_t mark = reports.size();
    uint64_t met_before = stats.served_late_met;
    issue(r, REQ_RD_SHARED, served_line, 300);
    push_now(served_line, w, r);
    uint64_t pushed = stats.push_data;
    uint64_t limit = cycle + 2000;
    while (stats.push_data == pushed && cycle < limit) step();
    CHECK(stats.push_data == pushed + 1, "reports meeting, offset %d: no PushData to the consumer", offset);
    run(offset);
    push_now(cancelled_line, w, r);
    wait_quiet("served push beside a cancelled one");
    int counts[RPT_KINDS] = {};
    for (size_t i = mark; i < reports.size(); i++) counts[reports[i].kind] += reports[i].reader == r;
    CHECK(reports.size() == mark + 3 && counts[RPT_ISSUED] == 1 && counts[RPT_SERVED_LATE] == 1 &&
              counts[RPT_CANCELLED] == 1,
          "reports meeting, offset %d: reports%s, ISSUED(%d) SERVED_LATE(%d) CANCELLED(%d) expected", offset,
          reports_since(mark).c_str(), r, r, r);
    met = stats.served_late_met > met_before;
  }
  CHECK(met, "SERVED_LATE never registered beside another report in %d tries", tries);
  if (met) std::printf("  SERVED_LATE met another report at try %d\n", tries);
  end_checks("push reports meeting");
  print_stats("push reports meeting", start);
}

// An armed line is back-invalidated, and a push for it that enters anyway is
// cancelled at its re-read
static void phase_push_backinv() {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  set_config(kRsvSock, kRsvPush, kRsvEvict, kShared);
  top->cfg_push_thresh = 0;
  int w = other(0), r = other(1), x = other(2);
  uint64_t set = rng() & ((1ull << kSetBits) - 1);
  uint64_t armed_line = make_addr(home_id, 0x900, set);
  issue(w, REQ_RD_OWN, armed_line);
  wait_quiet("owner of the armed line");
  issue(r, REQ_RD_SHARED, armed_line);
  wait_quiet("reader of the armed line");
  uint64_t arms = stats.arms;
  issue(w, REQ_RD_OWN, armed_line);
  wait_quiet("grant that arms the line");
  CHECK(stats.arms == arms + 1, "ownership grant after a read by another socket did not arm the line");

  bool evicted = false;
  size_t mark = reports.size();
  for (int i = 0; i < 400 && !evicted; i++) {
    size_t seen = victims_seen.size();
    issue(x, REQ_RD_OWN, make_addr(home_id, 0x901 + i, set));
    uint64_t limit = cycle + 3000;
    while (!quiet() && cycle < limit) {
      step();
      bool hit = false;
      for (size_t v = seen; v < victims_seen.size(); v++) hit = hit || victims_seen[v] == armed_line;
      if (hit && !evicted) {
        evicted = true;
        push_now(armed_line, w, r);
      }
    }
    wait_quiet("allocation in the armed line's set");
  }
  CHECK(evicted, "the armed line %09llx was never chosen as a victim", (unsigned long long)armed_line);
  if (evicted)
    CHECK(reports.size() == mark + 1 && reported(mark, RPT_CANCELLED, r),
          "push entering during the back-invalidation: reports%s, CANCELLED(%d) expected", reports_since(mark).c_str(),
          r);
  top->cfg_push_thresh = 3;
  end_checks("push against a back-invalidation");
  print_stats("push against a back-invalidation", start);
}

// Random traffic with pushes from arms and stray pushes on the same lines
static void phase_push_random(uint64_t cycles, bool one_set) {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  set_config(one_set ? kRsvSock : 2, 2, 2, one_set ? kShared : 4);
  top->cfg_push_thresh = 0;
  knobs.traffic = true;
  knobs.sources = remote_ids();
  knobs.arm_pushes = true;
  knobs.arm_delay_min = 20;
  knobs.arm_delay_max = 300;
  knobs.stray_push_percent = 2;
  knobs.push_keep_percent = 75;
  knobs.push_use_percent = 40;
  knobs.push_ack_delay = 40;
  if (one_set) {
    uint64_t set = rng() & ((1ull << kSetBits) - 1);
    for (int i = 0; i < 3 * kWays; i++) knobs.lines.push_back(make_addr(home_id, 0xa00 + 5 * i, set));
    knobs.drop_percent = 2;
    knobs.own_percent = 50;
    knobs.write_percent = 80;
  } else {
    int count = pick(4, 12);
    for (int i = 0; i < count; i++) knobs.lines.push_back(random_line(home_id));
  }
  knobs.req_percent = 8;
  knobs.consult_percent = 4;
  knobs.max_out = 4;
  run(cycles);
  knobs.traffic = false;
  knobs.arm_pushes = false;
  drain(one_set ? "push with back-invalidations" : "push under random traffic");
  top->cfg_push_thresh = 3;
  const char *name = one_set ? "push with back-invalidations" : "push under random traffic";
  CHECK(stats.rpt[RPT_ISSUED] > 0 && stats.rpt[RPT_CANCELLED] + stats.rpt[RPT_LATE] > 0,
        "%s: %llu pushes issued, %llu cancelled or late, both expected", name,
        (unsigned long long)stats.rpt[RPT_ISSUED],
        (unsigned long long)(stats.rpt[RPT_CANCELLED] + stats.rpt[RPT_LATE]));
  end_checks(name);
  print_stats(name, start);
}

// ---------------------------------------------------------------------------
// Phase 10: tracker timeout bounds

// Code 4 reports expected at a known line
static std::multiset<uint64_t> err_lines_expected;

static bool expected_err_line(uint64_t line) {
  auto it = err_lines_expected.find(line);
  if (it == err_lines_expected.end()) return false;
  err_lines_expected.erase(it);
  return true;
}

// A watched line's entry, from the first cycle in which it holds the request
struct TimeoutWatch {
  bool allocated = false;
  uint64_t written = 0;
  std::vector<uint64_t> reports;
};
static std::map<uint64_t, TimeoutWatch> timeout_watch;
static bool timeouts_anywhere = false;
static uint64_t timeouts_counted = 0;

// Cycles past 1.25 times TRK_TIMEOUT that the specification allows a report
const uint64_t kTimeoutSlack = 16;

static bool timeout_report(uint64_t line) {
  auto it = timeout_watch.find(line);
  if (it != timeout_watch.end()) {
    it->second.reports.push_back(cycle);
    return true;
  }
  if (timeouts_anywhere) {
    timeouts_counted++;
    return true;
  }
  return false;
}

// The allocation stage writes the entry in the cycle after it takes the
// request, so the entry holds it from the second cycle on
static void watch_allocation(int sock, int tag) {
  auto req = remotes[sock].out.find(tag);
  if (req == remotes[sock].out.end()) return;
  auto it = timeout_watch.find(req->second.line);
  if (it == timeout_watch.end() || it->second.allocated) return;
  it->second.allocated = true;
  it->second.written = cycle + 2;
}

static void check_timeout_reports(const char *what, uint64_t line, bool expected, uint64_t timeout) {
  const TimeoutWatch &w = timeout_watch[line];
  uint64_t latest = timeout + timeout / 4 + kTimeoutSlack;
  CHECK(w.allocated, "%s: RdShared of line %09llx never left the input queue", what, (unsigned long long)line);
  if (!expected) {
    CHECK(w.reports.empty(), "%s: RdShared of line %09llx finished inside TRK_TIMEOUT %llu, but was reported %zu times",
          what, (unsigned long long)line, (unsigned long long)timeout, w.reports.size());
    return;
  }
  CHECK(w.reports.size() == 1,
        "%s: RdShared of line %09llx held its entry past %llu cycles with TRK_TIMEOUT %llu, but was reported %zu times",
        what, (unsigned long long)line, (unsigned long long)latest, (unsigned long long)timeout, w.reports.size());
  for (uint64_t report : w.reports) {
    uint64_t age = report - w.written;
    CHECK(age >= timeout && age <= latest, "%s: line %09llx reported %llu cycles after its entry was written, not within %llu to %llu",
          what, (unsigned long long)line, (unsigned long long)age, (unsigned long long)timeout, (unsigned long long)latest);
  }
}

static void phase_tracker_timeout() {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  knobs.traffic = false;
  const uint64_t timeout = 480;
  top->cfg_trk_timeout = timeout;
  timeout_watch.clear();

  // Reads whose memory answers after 695 cycles, so that every entry lives
  // longer than the latest report time, started at phases spread over the
  // timeout
  knobs.mem_min = knobs.mem_max = 695;
  std::vector<uint64_t> slow;
  for (int i = 0; i < 8; i++) {
    uint64_t line = make_addr(home_id, 0x300 + i, (7 * i + 2) % (1 << kSetBits));
    slow.push_back(line);
    timeout_watch[line] = TimeoutWatch();
    issue(other(i % 3), REQ_RD_SHARED, line, 1);
    run(61);
  }
  wait_quiet("slow reads");

  // Reads that finish well inside the timeout
  knobs.mem_min = knobs.mem_max = 150;
  std::vector<uint64_t> quick;
  for (int i = 0; i < 4; i++) {
    uint64_t line = make_addr(home_id, 0x380 + i, (7 * i + 3) % (1 << kSetBits));
    quick.push_back(line);
    timeout_watch[line] = TimeoutWatch();
    issue(other(i % 3), REQ_RD_SHARED, line, 1);
    run(97);
  }
  wait_quiet("quick reads");

  for (uint64_t line : slow) check_timeout_reports("slow reads", line, true, timeout);
  for (uint64_t line : quick) check_timeout_reports("quick reads", line, false, timeout);
  uint64_t reported = 0, youngest = ~0ull, oldest = 0;
  for (auto &entry : timeout_watch) {
    for (uint64_t report : entry.second.reports) {
      reported++;
      youngest = std::min(youngest, report - entry.second.written);
      oldest = std::max(oldest, report - entry.second.written);
    }
  }
  std::printf("tracker timeout bounds: %llu reports for %zu slow and %zu quick reads, %llu to %llu cycles after the write\n",
              (unsigned long long)reported, slow.size(), quick.size(), (unsigned long long)youngest,
              (unsigned long long)oldest);
  timeout_watch.clear();
  top->cfg_trk_timeout = 0x100000;
  end_checks("tracker timeout bounds");
  print_stats("tracker timeout bounds", start);
}

// ---------------------------------------------------------------------------
// Phase 11: REQ messages with an opcode that is no request

static void phase_unknown_request() {
  uint64_t start = cycle;
  stats = Stats();
  knobs = Knobs();
  knobs.traffic = false;
  int a = other(0);
  uint64_t line = make_addr(home_id, 0x3c0, 9);

  // RdShared, RdOwn and Upgrade are 0 to 2, so every other value of the
  // 3-bit field is unknown on the REQ channel
  for (int op = 3; op < 8; op++) {
    Msg msg;
    msg.op = op;
    msg.tag = 5 + op;
    msg.addr = line;
    err_lines_expected.insert(line);
    send(CLS_REQ, a, msg, 1);
    run(60);
    CHECK(err_lines_expected.empty(), "REQ with opcode %d for line %09llx was dropped without code 4 at its line", op,
          (unsigned long long)line);
    err_lines_expected.clear();
    CHECK(top->ht_idle, "REQ with opcode %d for line %09llx left the tracker busy", op, (unsigned long long)line);
  }

  // The line still serves a request afterwards
  issue(a, REQ_RD_SHARED, line);
  wait_quiet("RdShared after unknown opcodes");
  CHECK(remote_state(a, line) == S, "RdShared after unknown opcodes left socket %d in %s", a,
        kStateName[remote_state(a, line)]);
  end_checks("unknown request opcodes");
  print_stats("unknown request opcodes", start);
}

// ---------------------------------------------------------------------------
// Phase 12: bursts with idle gaps under the unit gate, run with test_mode
// low, again low, then high, and every output compared cycle by cycle with
// the first run

const int kPortWords = 64;
typedef std::array<uint32_t, kPortWords> PortSample;
static std::vector<PortSample> port_log;
static size_t port_index = 0;
static int port_mode = 0;  // 0 off, 1 record, 2 compare
static int port_run = 0;
static bool port_mismatch = false;
static uint64_t gated_cycles = 0;

static void log_ports() {
  if (in_reset || port_mode == 0) return;
  if (!top->ht_gate_en) gated_cycles++;
  PortSample now;
  for (int i = 0; i < kPortWords; i++) now[i] = top->mon_ports[i];
  if (port_mode == 1) {
    port_log.push_back(now);
    return;
  }
  if (port_mismatch) return;
  if (port_index >= port_log.size()) {
    CHECK(false, "test-mode run %d is longer than the first run (%zu cycles)", port_run, port_log.size());
    port_mismatch = true;
    return;
  }
  const PortSample &then = port_log[port_index];
  if (now != then) {
    int bit = 0;
    for (int i = 0; i < kPortWords; i++) {
      uint32_t diff = now[i] ^ then[i];
      if (diff) {
        bit = i * 32 + __builtin_ctz(diff);
        break;
      }
    }
    CHECK(false, "test-mode run %d (test_mode %d) differs from the first run in its cycle %zu, output bit %d of mon_ports",
          port_run, int(top->test_mode), port_index, bit);
    port_mismatch = true;
  }
  port_index++;
}

static void phase_test_mode(int bursts) {
  uint64_t start = cycle;
  std::map<uint64_t, uint64_t> memory_start = memory;
  std::map<uint64_t, uint64_t> latest_start = latest;
  std::map<uint64_t, State> local_start = local_state;
  uint64_t stamp_start = next_stamp;
  port_log.clear();

  for (port_run = 0; port_run < 3; port_run++) {
    memory = memory_start;
    latest = latest_start;
    local_state = local_start;
    next_stamp = stamp_start;
    top->test_mode = port_run == 2;
    top->unit_gate_on = 1;
    top->unit_hold = 0;
    top->cfg_trk_timeout = 200;
    apply_reset(10);

    // Random lines and an overfilled set, with pushes, so that back-invalidations,
    // push reports and kills meet the idle gaps too
    rng.seed(run_seed * 1000 + 14);
    stats = Stats();
    knobs = Knobs();
    set_config(2, 2, 2, 4);
    top->cfg_push_thresh = 0;
    knobs.sources = remote_ids();
    for (int i = 0; i < 6; i++) knobs.lines.push_back(random_line(home_id));
    uint64_t set = rng() & ((1ull << kSetBits) - 1);
    for (int i = 0; i < 3 * kWays; i++) knobs.lines.push_back(make_addr(home_id, 0xb00 + 5 * i, set));
    knobs.arm_pushes = true;
    knobs.arm_delay_min = 20;
    knobs.arm_delay_max = 300;
    knobs.push_keep_percent = 75;
    knobs.push_use_percent = 40;
    knobs.push_ack_delay = 40;
    knobs.req_percent = 10;
    knobs.consult_percent = 4;
    knobs.max_out = 4;
    timeouts_anywhere = true;
    timeouts_counted = 0;
    port_mode = port_run == 0 ? 1 : 2;
    port_index = 0;
    port_mismatch = false;
    gated_cycles = 0;
    uint64_t run_start = cycle;

    // A CompAck that waits 400 cycles keeps its entry past the timeout
    for (int b = 0; b < bursts; b++) {
      knobs.ack_min = 1;
      knobs.ack_delay = chance(30) ? 400 : 20;
      knobs.traffic = true;
      knobs.arm_pushes = true;
      run(pick(20, 150));
      knobs.traffic = false;
      knobs.arm_pushes = false;
      drain("test-mode burst");
      run(pick(1, 80));
    }
    port_mode = 0;
    timeouts_anywhere = false;
    end_checks("test mode");
    std::printf("test mode run %d (test_mode %d): %llu cycles, %llu with the unit gate closed, %llu timeout reports\n",
                port_run, int(top->test_mode), (unsigned long long)(cycle - run_start),
                (unsigned long long)gated_cycles, (unsigned long long)timeouts_counted);
    CHECK(gated_cycles > 0 && timeouts_counted > 0,
          "test mode run %d closed the unit gate in %llu cycles and reported %llu timeouts, so it compares nothing",
          port_run, (unsigned long long)gated_cycles, (unsigned long long)timeouts_counted);
    if (port_run > 0 && !port_mismatch)
      CHECK(port_index == port_log.size(), "test-mode run %d ended after %zu cycles, the first run after %zu", port_run,
            port_index, port_log.size());
  }

  port_log.clear();
  top->test_mode = 0;
  top->unit_gate_on = 0;
  top->cfg_trk_timeout = 0x100000;
  top->cfg_push_thresh = 3;
  apply_reset(10);
  print_stats("test mode", start);
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  uint64_t length = 20000;
  int phases = 4095;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = run_seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+exhaust=", 9))
      std::sscanf(argv[i] + 9, "%d,%d,%d,%d,%d,%d,%d", &exhaust_requests, &exhaust_pool[0], &exhaust_pool[1], &exhaust_pool[2],
                  &exhaust_pool[3], &exhaust_sources, &exhaust_consults);
    if (!std::strncmp(argv[i], "+random=", 8))
      std::sscanf(argv[i] + 8, "%d,%d,%d", &random_sources, &random_lines, &random_consults);
    if (!std::strncmp(argv[i], "+maxerr=", 8)) max_errors = std::atoi(argv[i] + 8);
    if (!std::strncmp(argv[i], "+phases=", 8)) phases = std::atoi(argv[i] + 8);
    if (!std::strncmp(argv[i], "+trace=", 7)) trace_line = std::strtoull(argv[i] + 7, nullptr, 16);
    if (!std::strncmp(argv[i], "+cycles=", 8)) length = std::strtoull(argv[i] + 8, nullptr, 0);
  }
  top = new Vtb_ht_top;

  rng.seed(seed * 0x9E3779B97F4A7C15ull + 1);
  home_id = int(rng() % kSockets);
  half = int(rng() & 1);
  std::printf("seed %llu: home socket %d, half %d, %d entries\n", (unsigned long long)seed, home_id, half, kHtEntries);
  top->strap_socket_id = home_id;
  top->cfg_trk_timeout = 0x100000;
  top->cfg_push_thresh = 3;
  set_config(kRsvSock, kRsvPush, kRsvEvict, kShared);
  reset_models();
  apply_reset(10);

  // Each phase draws from its own stream
  if (phases & 1) {
    rng.seed(seed * 1000 + 1);
    phase_directed();
    rng.seed(seed * 1000 + 5);
    phase_exhaust();
  }
  if (phases & 2) {
    rng.seed(seed * 1000 + 2);
    phase_random(length);
  }
  if (phases & 4) {
    rng.seed(seed * 1000 + 3);
    phase_backinv(length);
  }
  if (phases & 8) {
    rng.seed(seed * 1000 + 4);
    phase_reset(length);
  }
  if (phases & 16) {
    rng.seed(seed * 1000 + 6);
    phase_full_pool_writeback();
    rng.seed(seed * 1000 + 13);
    phase_grant_before_retry();
    rng.seed(seed * 1000 + 14);
    phase_split_change(length / 2);
  }
  if (phases & 32) {
    rng.seed(seed * 1000 + 7);
    phase_push_directed();
    rng.seed(seed * 1000 + 8);
    phase_push_backinv();
    rng.seed(seed * 1000 + 12);
    phase_push_reports_meet();
  }
  if (phases & 64) {
    rng.seed(seed * 1000 + 9);
    phase_push_random(length, false);
  }
  if (phases & 128) {
    rng.seed(seed * 1000 + 10);
    phase_push_random(length, true);
  }
  if (phases & 256) {
    rng.seed(seed * 1000 + 11);
    phase_demote_race();
  }
  if (phases & 512) {
    rng.seed(seed * 1000 + 15);
    phase_tracker_timeout();
  }
  if (phases & 1024) {
    rng.seed(seed * 1000 + 16);
    phase_unknown_request();
  }
  if (phases & 2048) phase_test_mode(48);

  glc::writeCoverage(Verilated::threadContextp());
  top->final();
  delete top;
  if (errors) {
    std::printf("FAIL: %d errors (seed %llu)\n", errors, (unsigned long long)seed);
    return 1;
  }
  std::printf("PASS (seed %llu, %llu cycles)\n", (unsigned long long)seed, (unsigned long long)cycle);
  return 0;
}
