// Requester tracker bring-up bench: a socket and a set of homes around the tracker
#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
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
const int kSlots = 32;

// Socket port and message encodings
enum { SREQ_RD_SHARED = 0, SREQ_RD_OWN = 1, SREQ_UPGRADE = 2, SREQ_WRITE_BACK = 3 };
enum { SRSP_SNP_I = 0, SRSP_SNP_S = 1, SRSP_SNP_I_DATA = 2, SRSP_SNP_S_DATA = 3 };
enum { SDAT_WB = 0, SDAT_SNP = 1 };
enum { MRSP_GRANT_S = 0, MRSP_GRANT_M = 1, MRSP_UPGRADE_DONE = 2, MRSP_WB_DONE = 3, MRSP_REQ_ERROR = 4 };
enum { OP_RD_SHARED = 0, OP_RD_OWN = 1, OP_UPGRADE = 2 };
enum { OP_SNP_SHARED = 0, OP_SNP_INV = 1 };
enum { OP_SNP_RSP = 0, OP_COMP_ACK = 1, OP_COMP_UPGRADE = 3, OP_WB_ACK = 4, OP_RETRY = 5,
       OP_CREDIT_GRANT = 6, OP_ERR_RSP = 7 };
enum { OP_DATA_S = 0, OP_DATA_M = 1, OP_SNP_RSP_DATA = 2, OP_WRITE_BACK = 3 };

static std::mt19937_64 rng;
static int errors = 0;
static uint64_t cycle = 0;

#define CHECK(cond, ...)                                          \
  do {                                                            \
    if (!(cond)) {                                                \
      if (errors < 20) {                                          \
        std::printf("cycle %llu: ", (unsigned long long)cycle);   \
        std::printf(__VA_ARGS__);                                 \
        std::printf("\n");                                        \
      }                                                           \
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
};

static Line random_line() {
  Line l;
  for (int i = 0; i < kLineWords; i++) l.w[i] = uint32_t(rng());
  return l;
}

static int parity(uint64_t a) { return __builtin_popcountll(a) & 1; }

static uint64_t make_line(int home) {
  uint64_t a = rng() & ((1ull << 31) - 1);
  a |= uint64_t(home) << 31;
  if (parity(a)) a ^= 1;
  return a;
}

static int home_of(uint64_t addr) { return int(addr >> 31) & 7; }

struct Msg {
  int src;
  int op;
  int tag;
  uint64_t addr;
  int flags;
  Line data;
  uint64_t due;
};

// One socket request as the socket and the homes see it
struct Request {
  bool live = false;
  int op = 0;
  uint64_t addr = 0;
  Line wb_data;
  int answer = -1;  // m_rsp opcode expected
  Line grant_data;
  int aux = 0;
  bool rsp_taken = false;
  int beats_taken = 0;
  uint64_t presented = 0;
  long serial = 0;
  bool burst = false;  // grant held for a directed burst
};

struct AuxInfo {
  int tag;
  long serial;
  uint64_t addr;
};

// A home snoop as the homes see it
struct Snoop {
  bool live = false;
  uint64_t addr = 0;
  bool from_copy = false;  // answered from a WriteBack copy
  Line copy;
  std::vector<Line> late_copies;  // WriteBacks of the line taken while the snoop was out
  int answer = -1;  // socket answer
  Line data;
};

// An entry as the bank enable check sees it
struct EntryView {
  bool open = false;
  long serial = 0;
  bool answered = false;
  uint64_t answered_at = 0;
  bool closed = false;
  uint64_t closed_at = 0;
};

struct Beat {
  int kind, tag, beat;
  uint32_t w[kBeatWords];
  uint64_t due = 0;
};

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int traffic_cycles = 20000;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 7, nullptr, 0);
    if (arg.rfind("--cycles=", 0) == 0) traffic_cycles = std::atoi(arg.c_str() + 9);
    if (arg.rfind("--maxerr=", 0) == 0) max_errors = std::atoi(arg.c_str() + 9);
  }
  rng.seed(seed);
  Vglc_rt *top = new Vglc_rt;

  std::vector<uint64_t> lines;
  for (int i = 0; i < 6; i++) {
    int home;
    do home = int(rng() % 4); while (home == kSocket);
    lines.push_back(make_line(home));
  }

  std::vector<Request> req(kEntries);
  std::deque<int> req_queue;         // tags ready for sp_rt_req
  std::deque<Beat> wb_lane[2];       // WriteBack and snoop beats toward the tracker
  std::map<int, int> wb_beats_left;  // WriteBack tag to beats not yet taken
  std::deque<std::pair<uint64_t, std::pair<int, int>>> snp_answers;  // due, slot, answer
  std::map<int, Snoop> snoops;        // home tag to snoop
  std::map<int, int> slot_snoop;      // m_snp slot to home tag
  std::map<uint64_t, int> line_home_busy;  // line to tag of our transaction at its home
  std::map<uint64_t, bool> line_snooped;
  std::set<uint64_t> line_wb_live;
  std::deque<Msg> to_rsp, to_dat, to_snp;
  std::map<int, AuxInfo> aux_to_tag;
  long next_serial = 1;
  int next_home_tag = 0;
  int rsp_done_tag = -1;
  int dat_done_tag[2] = {-1, -1};
  int lane_expect_beat[2] = {0, 0};
  long stat_late = 0;
  long stat_req = 0, stat_grant = 0, stat_retry = 0, stat_snoop = 0, stat_copy = 0, stat_convert = 0;
  long stat_error = 0;
  uint64_t min_latency = 1000;
  const int total_cycles = traffic_cycles + 5000;
  const int kBankEntries = kEntries / 4;
  std::vector<EntryView> view(kEntries);
  std::vector<int> acks_owed(kEntries, 0);
  long stat_bank_low = 0;

  // Directed rounds after the random traffic: a burst of grants into line
  // buffer bank 0 holds the last beat of WriteBack A in the line buffer's
  // stage, while both beats of WriteBack B, for bank 1, wait behind it on
  // the same lane. The socket port sends B on as soon as its last beat is
  // taken. The last beat of A comes a cycle later in every round.
  const int kRounds = 12;
  const int kBurst = 12;
  int round = 0;
  uint64_t burst_release = 0;
  long stat_round_wb = 0;
  auto start_round = [&]() {
    burst_release = cycle + 60;
    auto fresh_line = [&]() {
      int home;
      do home = int(rng() % 4); while (home == kSocket);
      return make_line(home);
    };
    for (int i = 0; i < kBurst; i++) {
      int tag = 4 * (i + 1);
      Request &r = req[tag];
      r = Request();
      r.live = true;
      r.serial = next_serial++;
      r.op = SREQ_RD_SHARED;
      r.addr = fresh_line();
      r.burst = true;
      req_queue.push_back(tag);
      stat_req++;
    }
    const int wb_tag[2] = {4 * (kBurst + 1), 1};
    for (int w = 0; w < 2; w++) {
      int tag = wb_tag[w];
      Request &r = req[tag];
      r = Request();
      r.live = true;
      r.serial = next_serial++;
      r.op = SREQ_WRITE_BACK;
      r.addr = fresh_line();
      r.wb_data = random_line();
      line_wb_live.insert(r.addr);
      for (int b = 0; b < 2; b++) {
        Beat beat = {SDAT_WB, tag, b, {}};
        for (int i = 0; i < kBeatWords; i++) beat.w[i] = r.wb_data.w[b * kBeatWords + i];
        beat.due = w == 0 && b == 0 ? burst_release - 10 : burst_release + uint64_t(round) - 4;
        wb_lane[0].push_back(beat);
      }
      wb_beats_left[tag] = 2;
      stat_req++;
      stat_round_wb++;
    }
    round++;
  };

  top->strap_socket_id = kSocket;
  top->cfg_trk_timeout = 0;
  top->cfg_pm_gate_en = 1;
  top->test_mode = 0;
  top->rst_n = 0;
  for (int i = 0; i < 8; i++) {
    top->clk = 0;
    top->eval();
    CHECK(top->rt_bank_en == 0xf, "bank enables %x in reset", top->rt_bank_en);
    top->clk = 1;
    top->eval();
  }
  top->rst_n = 1;

  for (cycle = 0; cycle < uint64_t(total_cycles); cycle++) {
    bool traffic = cycle < uint64_t(traffic_cycles);
    bool drain = !traffic;

    // New socket request
    if (traffic && chance(20)) {
      int tag = int(rng() % kEntries);
      Request &r = req[tag];
      if (!r.live) {
        r = Request();
        r.live = true;
        r.serial = next_serial++;
        r.op = int(rng() % 4);
        r.addr = lines[rng() % lines.size()];
        if (r.op == SREQ_WRITE_BACK) {
          if (line_wb_live.count(r.addr)) {
            r.op = SREQ_RD_SHARED;
          } else {
            line_wb_live.insert(r.addr);
            r.wb_data = random_line();
            int lane = int(rng() % 2);
            for (int b = 0; b < 2; b++) {
              Beat beat = {SDAT_WB, tag, b, {}};
              for (int i = 0; i < kBeatWords; i++) beat.w[i] = r.wb_data.w[b * kBeatWords + i];
              wb_lane[lane].push_back(beat);
            }
            wb_beats_left[tag] = 2;
          }
        }
        if (r.op != SREQ_WRITE_BACK) req_queue.push_back(tag);
        stat_req++;
      }
    }

    // Home snoops on lines where nothing of ours is at the home
    if (traffic && chance(4)) {
      uint64_t addr = lines[rng() % lines.size()];
      if (!line_home_busy.count(addr) && !line_snooped[addr] && !line_wb_live.count(addr)) {
        int htag = next_home_tag++ & 0xff;
        if (!snoops[htag].live) {
          Snoop &s = snoops[htag];
          s = Snoop();
          s.live = true;
          s.addr = addr;
          line_snooped[addr] = true;
          to_snp.push_back({home_of(addr), int(rng() % 2), htag, addr, 0, Line(), cycle});
          stat_snoop++;
        }
      }
    }

    // Socket answers to snoops
    while (!snp_answers.empty() && snp_answers.front().first <= cycle) {
      int slot = snp_answers.front().second.first;
      int answer = snp_answers.front().second.second;
      snp_answers.pop_front();
      Snoop &s = snoops[slot_snoop[slot]];
      s.answer = answer;
      if (answer >= SRSP_SNP_I_DATA) {
        s.data = random_line();
        int lane = int(rng() % 2);
        for (int b = 0; b < 2; b++) {
          Beat beat = {SDAT_SNP, slot, b, {}};
          for (int i = 0; i < kBeatWords; i++) beat.w[i] = s.data.w[b * kBeatWords + i];
          wb_lane[lane].push_back(beat);
        }
      }
      to_rsp.push_back({0, answer, slot, 0, 0, Line(), 0});
    }

    // Drive the socket side. The lane readies must not move with the beats
    // offered in this cycle.
    const uint32_t dat_ready_before = top->sp_rt_dat_ready;
    int stall = drain ? 0 : 25;
    top->sp_rt_req_valid = !req_queue.empty();
    if (!req_queue.empty()) {
      Request &r = req[req_queue.front()];
      top->sp_rt_req_op = r.op;
      top->sp_rt_req_addr = r.addr;
      top->sp_rt_req_tag = req_queue.front();
      if (!r.presented) r.presented = cycle;
    }
    bool srsp_valid = !to_rsp.empty() && to_rsp.front().addr == 0;
    top->sp_rt_rsp_valid = srsp_valid;
    if (srsp_valid) {
      top->sp_rt_rsp_op = to_rsp.front().op;
      top->sp_rt_rsp_tag = to_rsp.front().tag;
    }
    {
      uint32_t valid = 0, kind = 0, tag = 0, beat = 0;
      for (int k = 0; k < 2; k++) {
        // An idle lane carries any payload
        if (wb_lane[k].empty() || wb_lane[k].front().due > cycle) {
          kind |= uint32_t(rng() % 4) << (2 * k);
          tag |= uint32_t(rng() % 256) << (8 * k);
          beat |= uint32_t(rng() % 2) << k;
          continue;
        }
        const Beat &b = wb_lane[k].front();
        valid |= 1u << k;
        kind |= uint32_t(b.kind) << (2 * k);
        tag |= uint32_t(b.tag) << (8 * k);
        beat |= uint32_t(b.beat) << k;
        for (int i = 0; i < kBeatWords; i++) top->sp_rt_dat_data[k * kBeatWords + i] = b.w[i];
      }
      top->sp_rt_dat_valid = valid;
      top->sp_rt_dat_kind = kind;
      top->sp_rt_dat_tag = tag;
      top->sp_rt_dat_beat = beat;
    }
    top->rt_sp_rsp_ready = !chance(stall);
    top->rt_sp_dat_ready = (chance(stall) ? 0 : 1) | (chance(stall) ? 0 : 2);
    top->rt_sp_snp_ready = !chance(stall);
    top->sp_rt_rsp_done = rsp_done_tag >= 0;
    top->sp_rt_rsp_done_tag = rsp_done_tag < 0 ? 0 : rsp_done_tag;
    top->sp_rt_dat_done = (dat_done_tag[0] >= 0) | ((dat_done_tag[1] >= 0) << 1);
    top->sp_rt_dat_done_tag = (dat_done_tag[0] < 0 ? 0 : dat_done_tag[0]) |
                              ((dat_done_tag[1] < 0 ? 0 : dat_done_tag[1]) << 8);
    top->sp_rt_snp_done = 0;
    top->sp_rt_snp_done_tag = 0;

    // Drive the message side
    top->rt_msg_req_ready = !chance(stall);
    top->rt_msg_rsp_ready = !chance(stall);
    top->rt_msg_dat_ready = !chance(stall);
    auto drive = [&](std::deque<Msg> &q) -> Msg * {
      for (Msg &m : q)
        if (m.due <= cycle && m.addr != 0xffffffffffffull) return &m;
      return nullptr;
    };
    Msg *snp_msg = !to_snp.empty() && to_snp.front().due <= cycle ? &to_snp.front() : nullptr;
    top->msg_rt_snp_valid = snp_msg != nullptr;
    if (snp_msg) {
      top->msg_rt_snp_src = snp_msg->src;
      top->msg_rt_snp_op = snp_msg->op;
      top->msg_rt_snp_tag = snp_msg->tag;
      top->msg_rt_snp_addr = snp_msg->addr;
      top->msg_rt_snp_flags = 0;
    }
    std::deque<Msg> *home_rsp = &to_rsp;
    (void)drive;
    (void)home_rsp;

    // Home answers wait in their own queues
    static std::deque<Msg> home_rsp_q, home_dat_q;
    Msg *hr = !home_rsp_q.empty() && home_rsp_q.front().due <= cycle ? &home_rsp_q.front() : nullptr;
    top->msg_rt_rsp_valid = hr != nullptr;
    if (hr) {
      top->msg_rt_rsp_src = hr->src;
      top->msg_rt_rsp_op = hr->op;
      top->msg_rt_rsp_tag = hr->tag;
      top->msg_rt_rsp_addr = hr->addr;
      top->msg_rt_rsp_flags = 0;
    }
    Msg *hd = !home_dat_q.empty() && home_dat_q.front().due <= cycle ? &home_dat_q.front() : nullptr;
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
    CHECK(top->sp_rt_dat_ready == dat_ready_before, "s_dat lane readies %x moved to %x with the offered beats",
          dat_ready_before, top->sp_rt_dat_ready);

    // Entry bank enables
    // An entry may still be active for two cycles after the socket and the
    // homes last see it, because the tracker frees it from a registered done.
    for (int bank = 0; bank < 4; bank++) {
      bool arrive = top->sp_rt_req_valid && int(top->sp_rt_req_tag) / kBankEntries == bank;
      bool must = arrive, may = arrive;
      for (int tag = bank * kBankEntries; tag < (bank + 1) * kBankEntries; tag++) {
        const EntryView &v = view[tag];
        if (v.open && (!v.answered || v.answered_at + 1 >= cycle)) must = true;
        if (v.open || (v.closed && v.closed_at + 3 >= cycle)) may = true;
      }
      bool enabled = (top->rt_bank_en >> bank) & 1;
      CHECK(enabled || !must, "bank %d enable low with a busy entry or an arrival", bank);
      CHECK(!enabled || may, "bank %d enable high with no busy entry and no arrival", bank);
      if (!enabled) stat_bank_low++;
    }

    rsp_done_tag = -1;
    dat_done_tag[0] = dat_done_tag[1] = -1;

    // Socket side handshakes
    if (top->sp_rt_req_valid && top->sp_rt_req_ready) {
      int tag = req_queue.front();
      req_queue.pop_front();
      Request &r = req[tag];
      EntryView &v = view[tag];
      v.open = true;
      v.serial = r.serial;
      v.answered = false;
      if (r.op == SREQ_WRITE_BACK)
        for (auto &it : snoops)
          if (it.second.live && !it.second.from_copy && it.second.addr == r.addr)
            it.second.late_copies.push_back(r.wb_data);
    }
    if (srsp_valid && top->sp_rt_rsp_ready) to_rsp.pop_front();
    for (int k = 0; k < 2; k++) {
      if (!((top->sp_rt_dat_valid & top->sp_rt_dat_ready) >> k & 1)) continue;
      Beat b = wb_lane[k].front();
      wb_lane[k].pop_front();
      if (b.kind == SDAT_WB && --wb_beats_left[b.tag] == 0) {
        wb_beats_left.erase(b.tag);
        req_queue.push_back(b.tag);
      }
    }
    if (top->rt_sp_rsp_valid && top->rt_sp_rsp_ready) {
      int tag = top->rt_sp_rsp_tag;
      Request &r = req[tag];
      CHECK(r.live && r.answer >= 0 && !r.rsp_taken, "m_rsp for tag %d not expected", tag);
      CHECK(top->rt_sp_rsp_op == unsigned(r.answer), "m_rsp op %d for tag %d, expected %d",
            top->rt_sp_rsp_op, tag, r.answer);
      CHECK(top->rt_sp_rsp_addr == r.addr, "m_rsp addr for tag %d", tag);
      r.rsp_taken = true;
      rsp_done_tag = tag;
      view[tag].answered = true;
      view[tag].answered_at = cycle;
    }
    for (int k = 0; k < 2; k++) {
      if (!((top->rt_sp_dat_valid & top->rt_sp_dat_ready) >> k & 1)) continue;
      int tag = (top->rt_sp_dat_tag >> (8 * k)) & 0xff;
      int beat = (top->rt_sp_dat_beat >> k) & 1;
      Request &r = req[tag];
      CHECK(r.live && (r.answer == MRSP_GRANT_S || r.answer == MRSP_GRANT_M), "m_dat for tag %d", tag);
      CHECK(beat == lane_expect_beat[k], "lane %d beat order", k);
      for (int i = 0; i < kBeatWords; i++)
        CHECK(top->rt_sp_dat_data[k * kBeatWords + i] == r.grant_data.w[beat * kBeatWords + i],
              "grant data tag %d beat %d word %d", tag, beat, i);
      lane_expect_beat[k] = !beat;
      r.beats_taken++;
      if (beat) dat_done_tag[k] = tag;
    }
    if (top->rt_sp_snp_valid && top->rt_sp_snp_ready) {
      int slot = top->rt_sp_snp_tag;
      bool found = false;
      for (auto &it : snoops) {
        Snoop &s = it.second;
        if (s.live && s.addr == top->rt_sp_snp_addr && s.answer < 0 && !slot_snoop.count(slot)) {
          slot_snoop[slot] = it.first;
          found = true;
          CHECK(!s.from_copy, "snoop of line %llx reached the socket", (unsigned long long)s.addr);
          break;
        }
      }
      CHECK(found && slot < kSlots, "m_snp slot %d addr %llx matches no snoop", slot,
            (unsigned long long)top->rt_sp_snp_addr);
      snp_answers.push_back({cycle + 2 + rng() % 20, {slot, int(rng() % 4)}});
    }

    // A CompAck for the line waiting toward its home
    auto ack_shown = [&](uint64_t addr) {
      return top->rt_msg_rsp_valid && top->rt_msg_rsp_op == OP_COMP_ACK && top->rt_msg_rsp_addr == addr;
    };

    // Requests reaching the homes
    if (top->rt_msg_req_valid && top->rt_msg_req_ready) {
      int tag = top->rt_msg_req_tag;
      Request &r = req[tag];
      uint64_t addr = top->rt_msg_req_addr;
      CHECK(r.live && addr == r.addr, "request tag %d addr %llx", tag, (unsigned long long)addr);
      CHECK(top->rt_msg_req_dest == unsigned(home_of(addr)), "request dest");
      int op = top->rt_msg_req_op;
      CHECK(op == r.op || (r.op == SREQ_UPGRADE && op == OP_RD_OWN), "request op %d for socket op %d",
            op, r.op);
      if (r.op == SREQ_UPGRADE && op == OP_RD_OWN) stat_convert++;
      CHECK(!line_home_busy.count(addr) || line_home_busy[addr] == tag || ack_shown(addr),
            "second transaction for line %llx at the home", (unsigned long long)addr);
      line_home_busy[addr] = tag;
      uint64_t latency = cycle - r.presented;
      if (latency < min_latency) min_latency = latency;
      uint64_t due = r.burst ? burst_release : cycle + 5 + rng() % 30;
      int home = home_of(addr);
      if (r.burst) {
        r.answer = MRSP_GRANT_S;
        r.grant_data = random_line();
        r.aux = next_home_tag++ & 0xff;
        aux_to_tag[r.aux] = {tag, r.serial, addr};
        acks_owed[tag]++;
        home_dat_q.push_back({home, OP_DATA_S, tag, uint64_t(r.aux), 0, r.grant_data, due});
        stat_grant++;
      } else if (chance(10)) {
        home_rsp_q.push_back({home, OP_RETRY, tag, addr, 0, Line(), due});
        home_rsp_q.push_back({home, OP_CREDIT_GRANT, 0, 0, 0, Line(), due + 10 + rng() % 20});
        line_home_busy.erase(addr);
        stat_retry++;
      } else if (chance(3)) {
        // A wrong route table took the request to another instance, which
        // answers ErrRsp from its own id
        int wrong = (home + 1 + int(rng() % 7)) & 7;
        r.answer = MRSP_REQ_ERROR;
        home_rsp_q.push_back({wrong, OP_ERR_RSP, tag, addr, 0, Line(), due});
        stat_error++;
      } else if (op == OP_UPGRADE && chance(50)) {
        r.answer = MRSP_UPGRADE_DONE;
        r.aux = next_home_tag++ & 0xff;
        aux_to_tag[r.aux] = {tag, r.serial, addr};
        acks_owed[tag]++;
        home_rsp_q.push_back({home, OP_COMP_UPGRADE, tag, uint64_t(r.aux), 0, Line(), due});
      } else {
        r.answer = op == OP_RD_SHARED ? MRSP_GRANT_S : MRSP_GRANT_M;
        r.grant_data = random_line();
        r.aux = next_home_tag++ & 0xff;
        aux_to_tag[r.aux] = {tag, r.serial, addr};
        acks_owed[tag]++;
        home_dat_q.push_back({home, op == OP_RD_SHARED ? OP_DATA_S : OP_DATA_M, tag, uint64_t(r.aux), 0,
                              r.grant_data, due});
        stat_grant++;
      }
    }
    if (top->rt_msg_dat_valid && top->rt_msg_dat_ready) {
      int op = top->rt_msg_dat_op;
      Line data;
      for (int i = 0; i < kLineWords; i++) data.w[i] = top->rt_msg_dat_data[i];
      uint64_t addr = top->rt_msg_dat_addr;
      if (op == OP_WRITE_BACK) {
        int tag = top->rt_msg_dat_tag;
        Request &r = req[tag];
        CHECK(r.live && r.op == SREQ_WRITE_BACK && addr == r.addr, "WriteBack tag %d", tag);
        CHECK(data == r.wb_data, "WriteBack data tag %d", tag);
        CHECK(!line_home_busy.count(addr) || line_home_busy[addr] == tag || ack_shown(addr),
              "second transaction for line %llx at the home", (unsigned long long)addr);
        uint64_t due = cycle + 5 + rng() % 30;
        int home = home_of(addr);
        if (chance(10)) {
          home_rsp_q.push_back({home, OP_RETRY, tag, addr, 0, Line(), due});
          home_rsp_q.push_back({home, OP_CREDIT_GRANT, 0, 0, 0, Line(), due + 10 + rng() % 20});
          stat_retry++;
        } else {
          line_home_busy[addr] = tag;
          // Another requester's transaction ordered first snoops the line
          if (chance(30) && !line_snooped[addr]) {
            int htag = next_home_tag++ & 0xff;
            Snoop &s = snoops[htag];
            if (!s.live) {
              s = Snoop();
              s.live = true;
              s.addr = addr;
              s.from_copy = true;
              s.copy = r.wb_data;
              line_snooped[addr] = true;
              to_snp.push_back({home, int(rng() % 2), htag, addr, 0, Line(), cycle + 1});
              stat_copy++;
            }
          }
          r.answer = MRSP_WB_DONE;
          home_rsp_q.push_back({home, OP_WB_ACK, tag, addr, 0, Line(), due + 40});
        }
      } else {
        CHECK(op == OP_SNP_RSP_DATA, "data message op %d", op);
        int htag = top->rt_msg_dat_tag;
        Snoop &s = snoops[htag];
        CHECK(s.live && s.addr == addr, "SnpRspData for home tag %d", htag);
        if (s.from_copy) {
          CHECK(data == s.copy, "SnpRspData from the WriteBack copy, home tag %d", htag);
        } else if (s.answer < SRSP_SNP_I_DATA) {
          // The socket answered without data after a WriteBack of the line was taken
          bool found = false;
          for (const Line &l : s.late_copies) found = found || data == l;
          CHECK(found, "SnpRspData after a socket answer %d, home tag %d", s.answer, htag);
          stat_late++;
        } else {
          CHECK(data == s.data, "SnpRspData data, home tag %d", htag);
          CHECK((top->rt_msg_dat_flags & 1) == unsigned(s.answer == SRSP_SNP_S_DATA), "SnpRspData flags");
        }
        for (auto it = slot_snoop.begin(); it != slot_snoop.end(); ++it)
          if (it->second == htag) {
            slot_snoop.erase(it);
            break;
          }
        s.live = false;
        line_snooped[addr] = false;
      }
    }
    if (top->rt_msg_rsp_valid && top->rt_msg_rsp_ready) {
      int op = top->rt_msg_rsp_op;
      uint64_t addr = top->rt_msg_rsp_addr;
      if (op == OP_COMP_ACK) {
        int aux = top->rt_msg_rsp_tag;
        CHECK(aux_to_tag.count(aux), "CompAck with home tag %d", aux);
        if (aux_to_tag.count(aux)) {
          AuxInfo info = aux_to_tag[aux];
          Request &r = req[info.tag];
          aux_to_tag.erase(aux);
          acks_owed[info.tag]--;
          // A request that the socket has already let go was taken in full
          if (r.live && r.serial == info.serial) {
            bool data = r.answer == MRSP_GRANT_S || r.answer == MRSP_GRANT_M;
            CHECK(r.rsp_taken && (!data || r.beats_taken == 2), "CompAck for tag %d before the socket took it",
                  info.tag);
          }
          CHECK(addr == info.addr, "CompAck addr");
          if (line_home_busy.count(addr) && line_home_busy[addr] == info.tag) line_home_busy.erase(addr);
        }
      } else {
        CHECK(op == OP_SNP_RSP, "response message op %d", op);
        int htag = top->rt_msg_rsp_tag;
        Snoop &s = snoops[htag];
        CHECK(s.live && s.addr == addr && !s.from_copy, "SnpRsp for home tag %d", htag);
        CHECK(s.answer == SRSP_SNP_I || s.answer == SRSP_SNP_S, "SnpRsp after socket answer %d", s.answer);
        CHECK((top->rt_msg_rsp_flags & 1) == unsigned(s.answer == SRSP_SNP_S), "SnpRsp flags");
        for (auto it = slot_snoop.begin(); it != slot_snoop.end(); ++it)
          if (it->second == htag) {
            slot_snoop.erase(it);
            break;
          }
        s.live = false;
        line_snooped[addr] = false;
      }
    }
    bool snp_fire = snp_msg && top->msg_rt_snp_ready;
    bool hr_fire = hr && top->msg_rt_rsp_ready;
    bool hd_fire = hd && top->msg_rt_dat_ready;

    top->clk = 1;
    top->eval();

    if (snp_fire) to_snp.pop_front();
    if (hr_fire) home_rsp_q.pop_front();
    if (hd_fire) home_dat_q.pop_front();

    // Socket frees a tag once its completion and data are in
    for (int tag = 0; tag < kEntries; tag++) {
      Request &r = req[tag];
      if (!r.live || !r.rsp_taken) continue;
      bool data = r.answer == MRSP_GRANT_S || r.answer == MRSP_GRANT_M;
      if (data && r.beats_taken < 2) continue;
      if (r.op == SREQ_WRITE_BACK) line_wb_live.erase(r.addr);
      if (r.answer == MRSP_WB_DONE || r.answer == MRSP_REQ_ERROR) line_home_busy.erase(r.addr);
      r.live = false;
    }
    for (int tag = 0; tag < kEntries; tag++) {
      EntryView &v = view[tag];
      const Request &r = req[tag];
      if (!v.open || acks_owed[tag] > 0 || (r.live && r.serial == v.serial)) continue;
      v.open = false;
      v.closed = true;
      v.closed_at = cycle;
    }

    if (top->rt_err_valid) CHECK(false, "error report code %d", top->rt_err_code);
    if (errors >= 20) break;
    if (drain && cycle > uint64_t(traffic_cycles) + 200 && top->rt_idle && req_queue.empty() &&
        wb_lane[0].empty() && wb_lane[1].empty() && home_dat_q.empty() && home_rsp_q.empty()) {
      if (round == kRounds) break;
      start_round();
    }
  }

  int live = 0;
  for (const Request &r : req) live += r.live;
  int snoops_live = 0;
  for (auto &it : snoops) snoops_live += it.second.live;
  CHECK(live == 0, "%d requests never completed", live);
  CHECK(round == kRounds, "%d of %d directed rounds run", round, kRounds);
  CHECK(snoops_live == 0, "%d snoops never answered", snoops_live);
  CHECK(top->rt_idle, "rt_idle low after drain");
  CHECK(stat_error > 0, "no request was answered with ErrRsp");
  CHECK(min_latency == 1, "shortest request latency %llu cycles, expected 1",
        (unsigned long long)min_latency);

  std::printf("rt_smoke seed %llu: %llu cycles\n", (unsigned long long)seed, (unsigned long long)cycle);
  std::printf("  %ld requests, %ld grants, %ld retries, %ld ErrRsp from another instance, %ld Upgrades sent as RdOwn\n",
              stat_req, stat_grant, stat_retry, stat_error, stat_convert);
  std::printf("  %ld snoops sent to the socket, %ld answered from a WriteBack copy, %ld from a later WriteBack\n", stat_snoop,
              stat_copy, stat_late);
  std::printf("  %d directed rounds with %ld WriteBacks behind a grant burst\n", round, stat_round_wb);
  std::printf("  bank enables low in %ld bank cycles\n", stat_bank_low);
  std::printf("  shortest request path: %llu cycle from the socket port to the request register\n",
              (unsigned long long)min_latency);
  glc::writeCoverage(Verilated::threadContextp());
  top->final();
  delete top;
  if (errors) {
    std::printf("FAIL: %d mismatches\n", errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
