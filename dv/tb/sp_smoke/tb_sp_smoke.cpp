// Socket port bring-up bench: random traffic on every channel with random stalls
#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vglc_sp.h"
#include "../../coverage/write_coverage.h"
#include "../first_error.h"

#ifdef GLC_PNR_SIZE
const int kRtEntries = 64;
#else
const int kRtEntries = 256;
#endif
const int kBeatWords = 8;
const int kAddrBits = 34;
const int kSocket = 1;
const int kDim = 2;
const int kHalf = 0;

// Socket and bridge encodings
enum { SREQ_RD_SHARED = 0, SREQ_RD_OWN = 1, SREQ_UPGRADE = 2, SREQ_WRITE_BACK = 3 };
enum { SRSP_SNP_I = 0, SRSP_SNP_S_DATA = 3, SRSP_MEM_WR_DONE = 4, SRSP_MEM_RD_DONE = 5 };
enum { SDAT_WB = 0, SDAT_SNP = 1, SDAT_MEM = 2 };
enum { MRSP_GRANT_S = 0, MRSP_GRANT_M = 1, MRSP_UPGRADE_DONE = 2, MRSP_WB_DONE = 3 };
enum { MRSP_REQ_ERROR = 4, MRSP_CONSULT_DONE = 5, MRSP_CONSULT_DATA = 6, MRSP_CONSULT_ERROR = 7 };
enum { MDAT_RD = 0, MDAT_CONSULT = 1, MDAT_MEM_WR = 2 };

static std::mt19937_64 rng;
static int errors = 0;
static uint64_t cycle = 0;

#define CHECK(cond, ...)                                   \
  do {                                                     \
    if (!(cond)) {                                         \
      if (errors < 20) {                                   \
        std::printf("cycle %llu: ", (unsigned long long)cycle); \
        std::printf(__VA_ARGS__);                          \
        std::printf("\n");                                 \
      }                                                    \
      errors++;                                            \
      stop_at_max_errors(errors);                          \
    }                                                      \
  } while (0)

// The readies and valids that the port gives the trackers, and the readies
// that it gives the socket's request side
static std::vector<uint32_t> tracker_side(Vglc_sp *top) {
  return {top->ht_sp_req_ready, top->rt_sp_rsp_ready, top->rt_sp_snp_ready, top->rt_sp_dat_ready,
          top->ht_sp_rsp_ready, top->ht_sp_dat_ready, top->sp_rt_req_valid, top->sp_rt_rsp_valid,
          top->sp_rt_dat_valid, top->sp_ht_con_valid, top->sp_ht_rsp_valid, top->sp_ht_dat_valid};
}

// Every ready and valid toward a tracker comes from a register: flipping the
// socket's readies and every tracker-side ready and valid within the cycle
// must leave them as they are
static long registered_probes = 0;
static void check_registered(Vglc_sp *top) {
  std::vector<uint32_t> before = tracker_side(top);
  auto flip = [top]() {
    top->m_req_ready ^= 1;
    top->m_snp_ready ^= 1;
    top->m_rsp_ready ^= 1;
    top->m_dat0_ready ^= 1;
    top->m_dat1_ready ^= 1;
    top->sp_rt_req_ready ^= 1;
    top->sp_rt_rsp_ready ^= 1;
    top->sp_rt_dat_ready ^= 3;
    top->sp_ht_con_ready ^= 1;
    top->sp_ht_rsp_ready ^= 1;
    top->sp_ht_dat_ready ^= 3;
    top->rt_sp_rsp_valid ^= 1;
    top->rt_sp_snp_valid ^= 1;
    top->rt_sp_dat_valid ^= 3;
    top->ht_sp_req_valid ^= 1;
    top->ht_sp_rsp_valid ^= 1;
    top->ht_sp_dat_valid ^= 3;
  };
  flip();
  top->eval();
  std::vector<uint32_t> after = tracker_side(top);
  flip();
  top->eval();
  CHECK(before == after, "a ready or valid toward a tracker follows a port in the same cycle");
  registered_probes++;
}

static bool chance(int percent) { return int(rng() % 100) < percent; }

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

static int parity(uint64_t addr) { return __builtin_popcountll(addr) & 1; }

// A line address with the given home and half
static uint64_t make_line(int home, int half) {
  uint64_t addr = rng() & ((1ull << 31) - 1);
  addr |= uint64_t(home) << 31;
  if (parity(addr) != half) addr ^= 1;
  return addr;
}

static int pick_remote_home() {
  int home;
  do {
    home = int(rng() % (1 << kDim));
  } while (home == kSocket);
  return home;
}

struct Msg {
  int op;
  int tag;
  uint64_t addr;
  bool operator==(const Msg &other) const {
    return op == other.op && tag == other.tag && addr == other.addr;
  }
};

struct Beat {
  int kind;
  int tag;
  int beat;
  uint32_t data[kBeatWords];
  uint64_t addr;
  bool optional;
  bool same(const Beat &other) const {
    if (kind != other.kind || tag != other.tag || beat != other.beat) return false;
    for (int i = 0; i < kBeatWords; i++)
      if (data[i] != other.data[i]) return false;
    return true;
  }
};

static void make_line_beats(std::deque<Beat> &queue, int kind, int tag, uint64_t addr,
                            bool optional, std::deque<Beat> *copy) {
  for (int b = 0; b < 2; b++) {
    Beat beat;
    beat.kind = kind;
    beat.tag = tag;
    beat.beat = b;
    beat.addr = addr;
    beat.optional = optional;
    for (int i = 0; i < kBeatWords; i++) beat.data[i] = uint32_t(rng());
    queue.push_back(beat);
    if (copy) copy->push_back(beat);
  }
}

struct ErrLog {
  int code;
  uint64_t addr;
};

// Transaction key for the line order check at the socket
struct Presented {
  std::string key;
  uint64_t addr;
};

// Line order across both entries of a skid. With the socket stalled on one
// channel, a message for a line that waits in the second entry of that
// channel's skid must hold back a message of another transaction for the same
// line on every other channel until the socket has taken it.
struct SkidOffer {
  int channel;  // 0 m_rsp, 1 m_snp, 2 lane 0 data
  int op;
  int tag;
  int beat;
  uint64_t addr;
};

static void skid_order_case(Vglc_sp *top) {
  uint64_t lines[4];
  for (uint64_t &line : lines) line = make_line(pick_remote_home(), kHalf);
  struct Step {
    int stall;  // channel the socket holds
    std::vector<SkidOffer> first;
    SkidOffer late;
  };
  std::vector<Step> steps = {
      // Response in the second entry of m_rsp, snoop for its line
      {0, {{0, MRSP_UPGRADE_DONE, 1, 0, lines[0]}, {0, MRSP_WB_DONE, 2, 0, lines[1]}}, {1, 0, 3, 0, lines[1]}},
      // Snoop in the second entry of m_snp, response for its line
      {1, {{1, 0, 4, 0, lines[2]}, {1, 1, 5, 0, lines[3]}}, {0, MRSP_WB_DONE, 6, 0, lines[3]}},
      // Both beats of a line on lane 0, response of another transaction
      {2, {{2, MDAT_RD, 7, 0, lines[0]}, {2, MDAT_RD, 7, 1, lines[0]}}, {0, MRSP_WB_DONE, 8, 0, lines[0]}},
      // Both beats of a line on lane 0, snoop for it
      {2, {{2, MDAT_RD, 9, 0, lines[2]}, {2, MDAT_RD, 9, 1, lines[2]}}, {1, 1, 10, 0, lines[2]}},
  };
  top->sp_rt_req_ready = top->sp_rt_rsp_ready = top->sp_ht_con_ready = top->sp_ht_rsp_ready = 1;
  top->sp_rt_dat_ready = top->sp_ht_dat_ready = 3;
  top->ht_sp_req_valid = top->ht_sp_rsp_valid = 0;
  top->ht_sp_dat_valid = 0;
  for (const Step &step : steps) {
    std::deque<SkidOffer> queue(step.first.begin(), step.first.end());
    bool late_offered = false;
    bool late_seen = false;
    int first_taken = 0;
    for (int n = 0; n < 80; n++) {
      bool release = n >= 40;
      bool offer_late = queue.empty() && n >= 10 && !late_offered;
      const SkidOffer *offer = !queue.empty() ? &queue.front() : offer_late ? &step.late : nullptr;
      top->rt_sp_rsp_valid = offer && offer->channel == 0;
      top->rt_sp_snp_valid = offer && offer->channel == 1;
      top->rt_sp_dat_valid = offer && offer->channel == 2;
      if (offer) {
        top->rt_sp_rsp_op = offer->op;
        top->rt_sp_rsp_tag = offer->tag;
        top->rt_sp_rsp_addr = offer->addr;
        top->rt_sp_snp_op = offer->op;
        top->rt_sp_snp_tag = offer->tag;
        top->rt_sp_snp_addr = offer->addr;
        top->rt_sp_dat_kind = offer->op;
        top->rt_sp_dat_tag = offer->tag;
        top->rt_sp_dat_beat = offer->beat;
        set_bits(top->rt_sp_dat_addr.data(), 0, kAddrBits, offer->addr);
      }
      top->m_rsp_ready = step.stall != 0 || release;
      top->m_snp_ready = step.stall != 1 || release;
      top->m_dat0_ready = step.stall != 2 || release;
      top->m_dat1_ready = 1;
      top->m_req_ready = 1;
      top->clk = 0;
      top->eval();
      check_registered(top);

      // The late message may be presented only after every earlier one is taken
      bool late_valid = step.late.channel == 0 ? top->m_rsp_valid && top->m_rsp_tag == step.late.tag
                                               : top->m_snp_valid && top->m_snp_tag == step.late.tag;
      if (late_valid) {
        late_seen = true;
        CHECK(first_taken == int(step.first.size()),
              "skid case: tag %d presented with %d of %zu earlier messages of its line taken",
              step.late.tag, first_taken, step.first.size());
      }
      bool taken = false;
      if (step.stall == 0) taken = top->m_rsp_valid && top->m_rsp_ready && top->m_rsp_tag != step.late.tag;
      if (step.stall == 1) taken = top->m_snp_valid && top->m_snp_ready && top->m_snp_tag != step.late.tag;
      if (step.stall == 2) taken = top->m_dat0_valid && top->m_dat0_ready;
      if (taken) first_taken++;

      bool fired = (top->rt_sp_rsp_valid && top->rt_sp_rsp_ready) ||
                   (top->rt_sp_snp_valid && top->rt_sp_snp_ready) || ((top->rt_sp_dat_valid & top->rt_sp_dat_ready) & 1);
      if (fired) {
        if (!queue.empty()) queue.pop_front();
        else late_offered = true;
      }
      top->clk = 1;
      top->eval();
    }
    CHECK(late_offered && late_seen && first_taken == int(step.first.size()),
          "skid case: tag %d offered %d presented %d, %d earlier messages taken", step.late.tag,
          late_offered, late_seen, first_taken);
  }
  top->rt_sp_rsp_valid = top->rt_sp_snp_valid = top->rt_sp_dat_valid = 0;
  for (int n = 0; n < 8; n++) {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
  }
  CHECK(top->sp_idle, "sp_idle low after the skid case");
}

static void step(Vglc_sp *top) {
  top->clk = 0;
  top->eval();
  top->clk = 1;
  top->eval();
  cycle++;
}

// The head of a beat queue on s_dat0, held while the lane is not ready
static void drive_lane0(Vglc_sp *top, const std::deque<Beat> &queue, bool enable) {
  top->s_dat0_valid = enable && !queue.empty();
  if (queue.empty()) return;
  const Beat &b = queue.front();
  top->s_dat0_kind = b.kind;
  top->s_dat0_tag = b.tag;
  top->s_dat0_beat = b.beat;
  for (int i = 0; i < kBeatWords; i++) top->s_dat0_data[i] = b.data[i];
}

static void idle_inputs(Vglc_sp *top) {
  top->s_req_valid = top->s_snp_valid = top->s_rsp_valid = 0;
  top->s_dat0_valid = top->s_dat1_valid = 0;
  top->rt_sp_rsp_valid = top->rt_sp_snp_valid = top->rt_sp_dat_valid = 0;
  top->ht_sp_req_valid = top->ht_sp_rsp_valid = top->ht_sp_dat_valid = 0;
  top->sp_rt_req_ready = top->sp_rt_rsp_ready = top->sp_ht_con_ready = top->sp_ht_rsp_ready = 1;
  top->sp_rt_dat_ready = top->sp_ht_dat_ready = 3;
  top->m_req_ready = top->m_snp_ready = top->m_rsp_ready = top->m_dat0_ready = top->m_dat1_ready = 1;
  top->pm_quiesce = 0;
  for (int i = 0; i < kRtEntries; i++) set_bits(top->rt_tag_busy.data(), i, 1, 0);
}

// A snoop answer without data that must wait for an earlier request holds
// back neither the socket's later answers nor their beats. A WriteBack's beats
// are withheld for a while, as the socket may send them late, and any other
// request waits on the RT's ready.
static void held_answer_case(Vglc_sp *top, int req_op) {
  idle_inputs(top);
  const bool is_wb = req_op == SREQ_WRITE_BACK;
  const char *name = is_wb ? "WriteBack" : "Upgrade";
  uint64_t req_line = make_line(pick_remote_home(), kHalf);
  const int req_tag = 6;
  struct Answer {
    int op, tag;
  };
  std::deque<Answer> answers = {{SRSP_SNP_I, 1}, {SRSP_SNP_S_DATA, 2}, {SRSP_SNP_I, 3}};
  bool req_taken = false, req_forwarded = false;
  int answers_seen = 0;
  uint64_t data_seen_cycle = 0, start = cycle;
  bool order_ok = true;
  int snp_beats_in = 0, wb_beats_in = 0;
  std::deque<Beat> lane0;
  std::deque<Beat> wb_beats;
  make_line_beats(lane0, SDAT_SNP, 2, 0, false, nullptr);
  if (is_wb) make_line_beats(wb_beats, SDAT_WB, req_tag, req_line, false, nullptr);
  std::set<int> seen;
  for (int n = 0; n < 120; n++) {
    bool late = n >= 60;
    if (late && !wb_beats.empty()) {
      while (!wb_beats.empty()) {
        lane0.push_back(wb_beats.front());
        wb_beats.pop_front();
      }
    }
    top->sp_rt_req_ready = is_wb || late;
    top->s_req_valid = !req_taken;
    top->s_req_op = req_op;
    top->s_req_tag = req_tag;
    top->s_req_addr = req_line;
    top->s_rsp_valid = req_taken && !answers.empty();
    if (!answers.empty()) {
      top->s_rsp_op = answers.front().op;
      top->s_rsp_tag = answers.front().tag;
    }
    drive_lane0(top, lane0, req_taken);
    top->clk = 0;
    top->eval();
    bool req_fire = top->s_req_valid && top->s_req_ready;
    bool rsp_fire = top->s_rsp_valid && top->s_rsp_ready;
    bool dat_fire = top->s_dat0_valid && top->s_dat0_ready;
    bool forwarded_before = req_forwarded;
    if (top->sp_rt_req_valid && top->sp_rt_req_ready && top->sp_rt_req_tag == req_tag) req_forwarded = true;
    if (top->sp_rt_rsp_valid && top->sp_rt_rsp_ready) {
      int tag = top->sp_rt_rsp_tag;
      answers_seen++;
      seen.insert(tag);
      if (tag == 2) data_seen_cycle = cycle;
      // An answer without data reaches the RT only after the request has
      if (top->sp_rt_rsp_op == SRSP_SNP_I && !forwarded_before) order_ok = false;
    }
    if ((top->sp_rt_dat_valid & top->sp_rt_dat_ready) & 1) {
      int kind = top->sp_rt_dat_kind & 3;
      if (kind == SDAT_SNP) snp_beats_in++;
      if (kind == SDAT_WB) wb_beats_in++;
    }
    top->clk = 1;
    top->eval();
    cycle++;
    if (req_fire) req_taken = true;
    if (rsp_fire) answers.pop_front();
    if (dat_fire) lane0.pop_front();
  }
  CHECK(seen.count(2) && data_seen_cycle < start + 20,
        "held answer case (%s): the data answer of tag 2 reached the RT %s", name,
        seen.count(2) ? "late" : "never");
  CHECK(snp_beats_in == 2, "held answer case (%s): %d snoop beats passed before the request", name, snp_beats_in);
  CHECK(req_forwarded && wb_beats_in == (is_wb ? 2 : 0), "held answer case (%s): request forwarded %d with %d beats",
        name, req_forwarded, wb_beats_in);
  CHECK(answers_seen == 3 && seen.count(1) && seen.count(3), "held answer case (%s): %d answers reached the RT", name,
        answers_seen);
  CHECK(order_ok, "held answer case (%s): an answer without data overtook the request", name);
  idle_inputs(top);
  for (int n = 0; n < 8; n++) step(top);
  CHECK(top->sp_idle, "sp_idle low after the held answer case (%s)", name);
}

// A request whose tag's RT entry is still in use waits on s_req_ready
static void busy_tag_case(Vglc_sp *top) {
  idle_inputs(top);
  const int busy = 31, free_tag = 30;
  uint64_t line = make_line(pick_remote_home(), kHalf);
  set_bits(top->rt_tag_busy.data(), busy, 1, 1);
  int taken_free = 0, taken_busy = 0;
  for (int n = 0; n < 30; n++) {
    top->s_req_valid = 1;
    top->s_req_op = n < 10 ? SREQ_RD_SHARED : SREQ_WRITE_BACK;
    top->s_req_tag = (n % 2) ? free_tag : busy;
    top->s_req_addr = line;
    if (n == 20) set_bits(top->rt_tag_busy.data(), busy, 1, 0);
    top->clk = 0;
    top->eval();
    bool ready = top->s_req_ready;
    if (n >= 4 && n < 20) {
      if (n % 2) CHECK(ready, "busy tag case: s_req_ready low for free tag %d", free_tag);
      else CHECK(!ready, "busy tag case: s_req_ready high for busy tag %d", busy);
    }
    if (n >= 24 && !(n % 2)) CHECK(ready, "busy tag case: s_req_ready low after tag %d freed", busy);
    if (n >= 4) {
      if (ready && (n % 2)) taken_free++;
      if (ready && !(n % 2)) taken_busy++;
    }
    // Take nothing into the skid, so the readies above are the tag's alone
    top->s_req_valid = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    cycle++;
  }
  CHECK(taken_free > 0 && taken_busy > 0, "busy tag case: readies free %d busy %d", taken_free, taken_busy);
  idle_inputs(top);
  for (int n = 0; n < 4; n++) step(top);
}

// Every socket ready and every m_* valid is low from the first cycle of reset,
// whatever is offered on both sides
static void reset_case(Vglc_sp *top) {
  idle_inputs(top);
  uint64_t line = make_line(pick_remote_home(), kHalf);
  int low_checked = 0;
  for (int round = 0; round < 4; round++) {
    int reset_len = 1 + round * 2;
    // Fill the outbound skids with the socket stalled, so the valids are high
    top->m_req_ready = top->m_snp_ready = top->m_rsp_ready = top->m_dat0_ready = top->m_dat1_ready = 0;
    for (int n = 0; n < 12; n++) {
      top->rt_sp_rsp_valid = 1;
      top->rt_sp_rsp_op = MRSP_WB_DONE;
      top->rt_sp_rsp_tag = 40 + round;
      top->rt_sp_rsp_addr = line;
      top->rt_sp_snp_valid = 1;
      top->rt_sp_snp_op = 0;
      top->rt_sp_snp_tag = 3;
      top->rt_sp_snp_addr = make_line(pick_remote_home(), kHalf);
      top->ht_sp_req_valid = 1;
      top->ht_sp_req_op = 0;
      top->ht_sp_req_tag = 130;
      top->ht_sp_req_addr = make_line(kSocket, kHalf);
      top->rt_sp_dat_valid = 3;
      top->rt_sp_dat_kind = MDAT_RD | (MDAT_RD << 2);
      top->rt_sp_dat_tag = 50 | (51 << 8);
      top->rt_sp_dat_beat = 0;
      // Lines of their own, so that neither lane waits on the other's line
      set_bits(top->rt_sp_dat_addr.data(), 0, kAddrBits, line ^ (1ull << 20));
      set_bits(top->rt_sp_dat_addr.data(), kAddrBits, kAddrBits, line ^ (1ull << 21));
      step(top);
    }
    top->rt_sp_rsp_valid = top->rt_sp_snp_valid = top->ht_sp_req_valid = top->rt_sp_dat_valid = 0;
    top->s_req_valid = top->s_snp_valid = top->s_rsp_valid = top->s_dat0_valid = top->s_dat1_valid = 1;
    top->s_req_op = SREQ_RD_SHARED;
    top->s_req_tag = 5;
    top->s_req_addr = line;
    top->s_snp_op = 0;
    top->s_snp_tag = 9;
    top->s_snp_addr = make_line(kSocket, kHalf);
    top->s_rsp_op = SRSP_MEM_WR_DONE;
    top->s_rsp_tag = 130;
    top->s_dat0_kind = top->s_dat1_kind = SDAT_MEM;
    top->m_req_ready = top->m_snp_ready = top->m_rsp_ready = top->m_dat0_ready = top->m_dat1_ready = 1;
    top->clk = 0;
    top->eval();
    CHECK(top->s_req_ready && top->s_snp_ready && top->s_rsp_ready && top->s_dat0_ready &&
              top->s_dat1_ready && top->m_req_valid && top->m_snp_valid && top->m_rsp_valid &&
              top->m_dat0_valid && top->m_dat1_valid,
          "reset case %d: the port is not offering and taking on every channel before reset "
          "(readies %d%d%d%d%d, valids %d%d%d%d%d)",
          round, top->s_req_ready, top->s_snp_ready, top->s_rsp_ready, top->s_dat0_ready,
          top->s_dat1_ready, top->m_req_valid, top->m_snp_valid, top->m_rsp_valid, top->m_dat0_valid,
          top->m_dat1_valid);
    top->rst_n = 0;
    for (int n = 0; n < reset_len; n++) {
      top->clk = 0;
      top->eval();
      bool readies = top->s_req_ready || top->s_snp_ready || top->s_rsp_ready || top->s_dat0_ready ||
                     top->s_dat1_ready;
      bool valids = top->m_req_valid || top->m_snp_valid || top->m_rsp_valid || top->m_dat0_valid ||
                    top->m_dat1_valid;
      CHECK(!readies, "reset case %d: a socket ready high in reset cycle %d", round, n);
      CHECK(!valids, "reset case %d: an m_* valid high in reset cycle %d", round, n);
      low_checked++;
      top->clk = 1;
      top->eval();
      cycle++;
    }
    top->rst_n = 1;
    idle_inputs(top);
    for (int n = 0; n < 8; n++) step(top);
    CHECK(top->sp_idle, "reset case %d: sp_idle low after reset", round);
  }
  CHECK(low_checked == 16, "reset case: %d reset cycles checked", low_checked);
}

// Snoop answers behind requests still in the request skid. The requester
// tracker holds sp_rt_req_ready low while the socket's requests are accepted
// and its snoop answers follow, and then lets them pass.
enum { SRSP_SNP_S = 1, SRSP_SNP_I_DATA = 2 };
const char *const kRequestNames[4] = {"RD_SHARED", "RD_OWN", "UPGRADE", "WRITE_BACK"};
const char *const kAnswerNames[4] = {"SNP_I", "SNP_S", "SNP_I_DATA", "SNP_S_DATA"};

struct AheadRequest {
  int op;
  int at;  // cycle of its acceptance on s_req
};

struct AheadAnswer {
  int op;
  int slot;
  int at;       // cycle of its acceptance on s_rsp
  int precede;  // request that it must reach the RT ahead of, or -1
};

struct AheadRun {
  std::string name;
  std::vector<AheadRequest> requests;
  std::vector<AheadAnswer> answers;
  int hold;  // cycles after the last answer with sp_rt_req_ready low
  int pass;  // requests let through before a second hold of 20 cycles, or -1
  bool rsp_stall;  // sp_rt_rsp_ready low in every other cycle from the release
};

const int kAheadBase = 12;
static int ahead_runs = 0, ahead_failed = 0;

static bool run_ahead(Vglc_sp *top, const AheadRun &run) {
  int errors_before = errors;
  const char *name = run.name.c_str();
  idle_inputs(top);
  size_t req_count = run.requests.size(), ans_count = run.answers.size();
  std::vector<uint64_t> req_line(req_count), snp_line(ans_count);
  for (uint64_t &line : snp_line) line = make_line(pick_remote_home(), kHalf);
  for (size_t j = 0; j < req_count; j++)
    req_line[j] = j == 0 ? snp_line[0] : make_line(pick_remote_home(), kHalf);

  std::vector<int> req_taken(req_count, -1), req_passed(req_count, -1);
  std::vector<int> ans_taken(ans_count, -1), ans_passed(ans_count, -1);
  std::vector<bool> beats_queued(ans_count, false);
  std::vector<int> beats_passed(ans_count, 0);
  std::vector<int> snp_taken(ans_count, -1);
  std::vector<bool> order_reported(ans_count, false);
  size_t snp_offered = 0, snp_next = 0, req_next = 0, ans_next = 0, req_pass_next = 0;
  std::deque<Beat> lane_drive, lane_expect;
  int last_at = 0;
  for (const AheadAnswer &answer : run.answers) last_at = std::max(last_at, answer.at);
  int release = last_at + run.hold;
  int end = release + 60 + (run.pass >= 0 ? 20 : 0);

  for (int n = 0; n < end; n++) {
    // Snoops from the RT, taken by the socket a cycle before their answers
    top->rt_sp_snp_valid = snp_offered < ans_count;
    if (snp_offered < ans_count) {
      top->rt_sp_snp_op = run.answers[snp_offered].op == SRSP_SNP_S ? 0 : 1;
      top->rt_sp_snp_tag = run.answers[snp_offered].slot;
      top->rt_sp_snp_addr = snp_line[snp_offered];
    }
    top->m_snp_ready = snp_next < ans_count && n >= run.answers[snp_next].at - 1;

    // Socket requests and answers
    top->s_req_valid = req_next < req_count && n >= run.requests[req_next].at;
    if (req_next < req_count) {
      top->s_req_op = run.requests[req_next].op;
      top->s_req_tag = 20 + int(req_next);
      top->s_req_addr = req_line[req_next];
    }
    bool answer_due = ans_next < ans_count && n >= run.answers[ans_next].at &&
                      snp_taken[ans_next] >= 0 && snp_taken[ans_next] < n;
    top->s_rsp_valid = answer_due;
    if (ans_next < ans_count) {
      top->s_rsp_op = run.answers[ans_next].op;
      top->s_rsp_tag = run.answers[ans_next].slot;
    }
    if (answer_due && !beats_queued[ans_next] && run.answers[ans_next].op == SRSP_SNP_I_DATA) {
      make_line_beats(lane_drive, SDAT_SNP, run.answers[ans_next].slot, 0, false, &lane_expect);
      beats_queued[ans_next] = true;
    }
    drive_lane0(top, lane_drive, true);

    // The RT's request ready, with an optional second hold after some have passed
    bool second_hold = run.pass >= 0 && int(req_pass_next) >= run.pass && n < release + 20;
    top->sp_rt_req_ready = n >= release && !second_hold;
    top->sp_rt_rsp_ready = !run.rsp_stall || n < release || (n % 2) == 0;
    top->clk = 0;
    top->eval();

    // Socket side
    if (top->rt_sp_snp_valid && top->rt_sp_snp_ready) snp_offered++;
    if (top->m_snp_valid && top->m_snp_ready) {
      CHECK(snp_next < ans_count && top->m_snp_tag == run.answers[snp_next].slot &&
                top->m_snp_addr == snp_line[snp_next],
            "%s: m_snp tag %d not the snoop due", name, top->m_snp_tag);
      if (snp_next < ans_count) snp_taken[snp_next++] = n;
    }
    if (top->s_req_valid && top->s_req_ready) {
      CHECK(n == run.requests[req_next].at, "%s: request tag %d accepted in cycle %d, planned for %d", name,
            20 + int(req_next), n, run.requests[req_next].at);
      req_taken[req_next++] = n;
    }
    if (top->s_rsp_valid && top->s_rsp_ready) {
      CHECK(n == run.answers[ans_next].at, "%s: answer tag %d accepted in cycle %d, planned for %d", name,
            run.answers[ans_next].slot, n, run.answers[ans_next].at);
      ans_taken[ans_next++] = n;
    }
    if (top->s_dat0_valid && top->s_dat0_ready) lane_drive.pop_front();

    // Requests toward the RT, in order and once
    if (top->sp_rt_req_valid && top->sp_rt_req_ready) {
      int tag = top->sp_rt_req_tag;
      bool due = req_pass_next < req_count && req_taken[req_pass_next] >= 0;
      CHECK(due && tag == 20 + int(req_pass_next) && top->sp_rt_req_op == run.requests[req_pass_next].op &&
                top->sp_rt_req_addr == req_line[req_pass_next],
            "%s: sp_rt_req op %d tag %d not the request due", name, top->sp_rt_req_op, tag);
      if (due) req_passed[req_pass_next++] = n;
    }

    // Answers toward the RT, each after every request accepted up to its own cycle
    if (top->sp_rt_rsp_valid) {
      int slot = top->sp_rt_rsp_tag;
      int i = -1;
      for (size_t k = 0; k < ans_count; k++)
        if (run.answers[k].slot == slot && ans_taken[k] >= 0) i = int(k);
      CHECK(i >= 0 && top->sp_rt_rsp_op == run.answers[i].op, "%s: sp_rt_rsp op %d tag %d not an accepted answer",
            name, top->sp_rt_rsp_op, slot);
      if (i >= 0 && run.answers[i].op <= SRSP_SNP_S && !order_reported[i]) {
        for (size_t j = 0; j < req_count; j++) {
          if (req_taken[j] < 0 || req_taken[j] > ans_taken[i]) continue;
          if (req_passed[j] >= 0 && req_passed[j] < n) continue;
          CHECK(false, "%s: %s tag %d on sp_rt_rsp before %s tag %d, accepted %d cycles before it, passed",
                name, kAnswerNames[run.answers[i].op], slot, kRequestNames[run.requests[j].op], 20 + int(j),
                ans_taken[i] - req_taken[j]);
          order_reported[i] = true;
          break;
        }
      }
      if (i >= 0 && top->sp_rt_rsp_ready) {
        CHECK(ans_passed[i] < 0, "%s: answer tag %d reached the RT twice", name, slot);
        ans_passed[i] = n;
      }
    }

    // Snoop beats toward the RT
    if ((top->sp_rt_dat_valid & top->sp_rt_dat_ready) & 1) {
      Beat got;
      got.kind = top->sp_rt_dat_kind & 3;
      got.tag = top->sp_rt_dat_tag & 0xff;
      got.beat = top->sp_rt_dat_beat & 1;
      for (int i = 0; i < kBeatWords; i++) got.data[i] = top->sp_rt_dat_data[i];
      CHECK(!lane_expect.empty() && lane_expect.front().same(got), "%s: sp_rt_dat0 kind %d tag %d beat %d",
            name, got.kind, got.tag, got.beat);
      if (!lane_expect.empty()) lane_expect.pop_front();
      for (size_t i = 0; i < ans_count; i++)
        if (run.answers[i].slot == got.tag) beats_passed[i]++;
    }
    CHECK(!(top->sp_rt_dat_valid & 2) && !top->sp_ht_con_valid && !top->sp_ht_rsp_valid &&
              !top->sp_ht_dat_valid && !top->sp_err_valid,
          "%s: message on a channel that the case does not use", name);

    // An answer not held by a request must be through before that request passes
    for (size_t i = 0; i < ans_count; i++) {
      int j = run.answers[i].precede;
      if (j < 0 || req_passed[j] != n) continue;
      bool beats_due = run.answers[i].op == SRSP_SNP_I_DATA;
      CHECK(ans_passed[i] >= 0 && (!beats_due || beats_passed[i] == 2), "%s: %s tag %d held back behind %s tag %d",
            name, kAnswerNames[run.answers[i].op], run.answers[i].slot, kRequestNames[run.requests[j].op], 20 + j);
    }

    top->clk = 1;
    top->eval();
    cycle++;
    bool all_passed = req_pass_next == req_count && lane_expect.empty() &&
                      std::all_of(ans_passed.begin(), ans_passed.end(), [](int c) { return c >= 0; });
    if (all_passed && n >= release + 4) break;
  }

  // Everything through exactly once
  CHECK(req_pass_next == req_count, "%s: %zu of %zu requests reached the RT", name, req_pass_next, req_count);
  for (size_t i = 0; i < ans_count; i++)
    CHECK(ans_passed[i] >= 0, "%s: %s tag %d never reached the RT", name, kAnswerNames[run.answers[i].op],
          run.answers[i].slot);
  CHECK(lane_expect.empty(), "%s: %zu snoop beats missing", name, lane_expect.size());
  idle_inputs(top);
  for (int n = 0; n < 8; n++) {
    step(top);
    CHECK(!top->sp_rt_req_valid && !top->sp_rt_rsp_valid && !top->sp_rt_dat_valid,
          "%s: a message reached the RT after the case", name);
  }
  CHECK(top->sp_idle, "%s: sp_idle low after the case", name);
  return errors == errors_before;
}

static void request_ahead_case(Vglc_sp *top) {
  std::vector<AheadRun> runs;
  const int base = kAheadBase;
  const int ops[3] = {SREQ_UPGRADE, SREQ_RD_SHARED, SREQ_RD_OWN};
  auto label = [](const char *what, int ahead, int hold) {
    return std::string(what) + " " + std::to_string(ahead) + " cycles ahead, hold " + std::to_string(hold);
  };

  // One request 0 to 3 cycles ahead of SNP_I
  for (int op : ops)
    for (int ahead = 0; ahead <= 3; ahead++)
      for (int hold = 0; hold <= 6; hold++)
        runs.push_back({label(kRequestNames[op], ahead, hold), {{op, base - ahead}},
                        {{SRSP_SNP_I, 3, base, -1}}, hold, -1, false});

  // Two requests in the skid
  const int pairs[4][2] = {{1, 0}, {2, 1}, {3, 0}, {3, 2}};
  for (int p = 0; p < 4; p++)
    for (int hold = 0; hold <= 6; hold++) {
      int first = ops[(p + hold) % 3], second = ops[(p + hold + 1) % 3];
      std::string name = std::string(kRequestNames[first]) + " and " + kRequestNames[second] + " " +
                         std::to_string(pairs[p][0]) + " and " + std::to_string(pairs[p][1]) +
                         " cycles ahead, hold " + std::to_string(hold);
      runs.push_back({name, {{first, base - pairs[p][0]}, {second, base - pairs[p][1]}},
                      {{SRSP_SNP_I, 4, base, -1}}, hold, -1, false});
    }

  // SNP_I_DATA is not held, and with a long hold it passes first
  for (int ahead = 0; ahead <= 3; ahead++)
    for (int hold : {0, 1, 2, 3, 4, 5, 6, 20})
      runs.push_back({label("SNP_I_DATA behind a request", ahead, hold), {{ops[ahead % 3], base - ahead}},
                      {{SRSP_SNP_I_DATA, 9, base, hold == 20 ? 0 : -1}}, hold, -1, false});

  // A request accepted after the answer does not hold it
  for (int hold : {0, 3})
    runs.push_back({label("SNP_I between two requests", 2, hold),
                    {{SREQ_UPGRADE, base - 2}, {SREQ_RD_OWN, base + 1}},
                    {{SRSP_SNP_I, 10, base, 1}}, hold, 1, false});

  // Several answers between two requests
  for (int pass : {-1, 1})
    for (int stall = 0; stall <= 1; stall++)
      for (int hold : {0, 1, 2, 3, 4, 5, 6, 20}) {
        std::string name = "four answers, " + std::string(pass < 0 ? "both requests" : "one request") +
                           " released, hold " + std::to_string(hold) + (stall ? ", RT answer stalls" : "");
        runs.push_back({name,
                        {{SREQ_UPGRADE, base - 1}, {SREQ_RD_OWN, base + 2}},
                        {{SRSP_SNP_I, 5, base, pass < 0 ? -1 : 1},
                         {SRSP_SNP_I_DATA, 6, base + 1, hold == 20 ? 0 : pass < 0 ? -1 : 1},
                         {SRSP_SNP_S, 7, base + 3, -1},
                         {SRSP_SNP_I, 8, base + 4, -1}},
                        hold, pass, stall != 0});
      }

  for (const AheadRun &run : runs) {
    ahead_runs++;
    if (!run_ahead(top, run)) ahead_failed++;
  }
}

// An Upgrade still offered on s_req when the socket takes a SnpInv of its
// line enters the skid as RdOwn. The take is planned for a fixed cycle, and
// the Upgrade is held off by a busy tag or by quiesce until after the answer.
enum { HOLD_BUSY_AFTER_ANSWER, HOLD_QUIESCE_AFTER_ANSWER, HOLD_BUSY_UNTIL_TAKE };
const char *const kHoldNames[3] = {"busy tag", "quiesce", "busy tag until the take"};

struct MarkRun {
  std::string name;
  int req_op;
  int snp_op;  // 0 SnpShared, 1 SnpInv
  bool other_line;
  int hold;
  int raise;  // cycle of the request's first offer, relative to the take
  int after;  // cycles of the hold after the answer
  int expect_op;
};

const int kMarkTake = 16;
const int kMarkAnswer = kMarkTake + 1;
const int kMarkTag = 45;
const int kMarkSlot = 12;
static int mark_runs = 0, mark_failed = 0;

static bool run_mark(Vglc_sp *top, const MarkRun &run) {
  int errors_before = errors;
  const char *name = run.name.c_str();
  idle_inputs(top);
  uint64_t line = make_line(pick_remote_home(), kHalf);
  uint64_t snp_line = line;
  while (snp_line == line) snp_line = make_line(pick_remote_home(), kHalf);
  if (!run.other_line) snp_line = line;
  int raise = kMarkTake + run.raise;
  int free_at = run.hold == HOLD_BUSY_UNTIL_TAKE ? kMarkTake : kMarkAnswer + run.after;
  int expect_taken = std::max(raise, run.hold == HOLD_QUIESCE_AFTER_ANSWER ? free_at + 1 : free_at);
  bool is_wb = run.req_op == SREQ_WRITE_BACK;
  int answer_op = run.snp_op ? SRSP_SNP_I : SRSP_SNP_S;

  std::deque<Beat> lane_drive;
  if (is_wb) make_line_beats(lane_drive, SDAT_WB, kMarkTag, line, false, nullptr);
  bool snp_offered = false;
  int snp_taken = -1, req_taken = -1, ans_taken = -1;
  int req_passed = 0, ans_passed = 0, wb_beats_passed = 0;
  bool offered_at_take = false;

  for (int n = 0; n < 80; n++) {
    bool held = n < free_at;
    set_bits(top->rt_tag_busy.data(), kMarkTag, 1, run.hold != HOLD_QUIESCE_AFTER_ANSWER && held);
    top->pm_quiesce = run.hold == HOLD_QUIESCE_AFTER_ANSWER && held;

    // The snoop waits on m_snp until the planned take
    top->rt_sp_snp_valid = n >= 2 && !snp_offered;
    top->rt_sp_snp_op = run.snp_op;
    top->rt_sp_snp_tag = kMarkSlot;
    top->rt_sp_snp_addr = snp_line;
    top->m_snp_ready = n >= kMarkTake && snp_taken < 0;

    top->s_req_valid = n >= raise && req_taken < 0;
    top->s_req_op = run.req_op;
    top->s_req_tag = kMarkTag;
    top->s_req_addr = line;
    top->s_rsp_valid = n >= kMarkAnswer && snp_taken >= 0 && ans_taken < 0;
    top->s_rsp_op = answer_op;
    top->s_rsp_tag = kMarkSlot;
    drive_lane0(top, lane_drive, n >= raise);
    top->clk = 0;
    top->eval();

    // Socket side
    if (top->rt_sp_snp_valid && top->rt_sp_snp_ready) snp_offered = true;
    if (top->m_snp_valid && top->m_snp_ready) {
      CHECK(top->m_snp_op == unsigned(run.snp_op) && top->m_snp_tag == kMarkSlot && top->m_snp_addr == snp_line,
            "%s: m_snp op %d tag %d not the snoop offered", name, top->m_snp_op, top->m_snp_tag);
      snp_taken = n;
      offered_at_take = top->s_req_valid && !top->s_req_ready;
    }
    if (n == kMarkTake)
      CHECK(snp_taken == n, "%s: the snoop is not on m_snp in cycle %d of the case", name, n);
    bool req_fire = top->s_req_valid && top->s_req_ready;
    if (req_fire) {
      CHECK(n == expect_taken, "%s: %s taken in cycle %d, due in %d", name, kRequestNames[run.req_op], n,
            expect_taken);
      req_taken = n;
    }
    if (top->s_rsp_valid && top->s_rsp_ready) ans_taken = n;
    if (top->s_dat0_valid && top->s_dat0_ready) lane_drive.pop_front();

    // Toward the RT
    if (top->sp_rt_req_valid && top->sp_rt_req_ready) {
      CHECK(top->sp_rt_req_op == unsigned(run.expect_op) && top->sp_rt_req_tag == kMarkTag &&
                top->sp_rt_req_addr == line,
            "%s: sp_rt_req op %s tag %d line %llx, expected %s tag %d line %llx", name,
            kRequestNames[top->sp_rt_req_op & 3], top->sp_rt_req_tag, (unsigned long long)top->sp_rt_req_addr,
            kRequestNames[run.expect_op], kMarkTag, (unsigned long long)line);
      if (is_wb) CHECK(wb_beats_passed == 2, "%s: WriteBack before its beats", name);
      req_passed++;
    }
    if (top->sp_rt_rsp_valid && top->sp_rt_rsp_ready) {
      CHECK(top->sp_rt_rsp_op == unsigned(answer_op) && top->sp_rt_rsp_tag == kMarkSlot,
            "%s: sp_rt_rsp op %d tag %d not the answer", name, top->sp_rt_rsp_op, top->sp_rt_rsp_tag);
      ans_passed++;
    }
    if ((top->sp_rt_dat_valid & top->sp_rt_dat_ready) & 1) wb_beats_passed++;
    CHECK(!(top->sp_rt_dat_valid & 2) && !top->sp_ht_con_valid && !top->sp_ht_rsp_valid &&
              !top->sp_ht_dat_valid && !top->sp_err_valid,
          "%s: message on a channel that the case does not use", name);

    top->clk = 1;
    top->eval();
    cycle++;
  }

  // The case ran as planned, and everything passed once
  CHECK(ans_taken == kMarkAnswer, "%s: answer taken in cycle %d, planned for %d", name, ans_taken, kMarkAnswer);
  bool want_offered = run.raise <= 0 && run.hold != HOLD_BUSY_UNTIL_TAKE;
  CHECK(offered_at_take == want_offered, "%s: request %s at the take", name,
        offered_at_take ? "offered and waiting" : "not waiting");
  CHECK(req_passed == 1 && ans_passed == 1 && wb_beats_passed == (is_wb ? 2 : 0),
        "%s: %d requests, %d answers and %d beats reached the RT", name, req_passed, ans_passed, wb_beats_passed);
  idle_inputs(top);
  for (int n = 0; n < 8; n++) step(top);
  CHECK(top->sp_idle, "%s: sp_idle low after the case", name);
  return errors == errors_before;
}

static void marked_upgrade_case(Vglc_sp *top) {
  std::vector<MarkRun> runs;
  auto label = [](const char *what, int hold, int raise, int after) {
    std::string when = raise <= 0 ? std::to_string(-raise) + " cycles before" : std::to_string(raise) + " cycles after";
    std::string name = std::string(what) + ", " + kHoldNames[hold] + ", raised " + when + " the take";
    if (hold != HOLD_BUSY_UNTIL_TAKE) name += ", held " + std::to_string(after) + " after the answer";
    return name;
  };

  for (int pre = 0; pre <= 4; pre++)
    for (int after = 0; after <= 6; after++) {
      // Waiting Upgrade of the snooped line
      for (int hold : {HOLD_BUSY_AFTER_ANSWER, HOLD_QUIESCE_AFTER_ANSWER})
        runs.push_back({label("UPGRADE under SnpInv", hold, -pre, after), SREQ_UPGRADE, 1, false, hold, -pre, after,
                        SREQ_RD_OWN});

      // Another line, a SnpShared, or another request
      runs.push_back({label("UPGRADE under SnpInv of another line", HOLD_BUSY_AFTER_ANSWER, -pre, after), SREQ_UPGRADE,
                      1, true, HOLD_BUSY_AFTER_ANSWER, -pre, after, SREQ_UPGRADE});
      runs.push_back({label("UPGRADE under SnpShared", HOLD_BUSY_AFTER_ANSWER, -pre, after), SREQ_UPGRADE, 0, false,
                      HOLD_BUSY_AFTER_ANSWER, -pre, after, SREQ_UPGRADE});
      for (int op : {SREQ_RD_SHARED, SREQ_WRITE_BACK})
        runs.push_back({label((std::string(kRequestNames[op]) + " under SnpInv").c_str(), HOLD_BUSY_AFTER_ANSWER,
                              -pre, after),
                        op, 1, false, HOLD_BUSY_AFTER_ANSWER, -pre, after, op});

      // Raised only after the take
      runs.push_back({label("UPGRADE under SnpInv", HOLD_BUSY_AFTER_ANSWER, pre + 1, after), SREQ_UPGRADE, 1, false,
                      HOLD_BUSY_AFTER_ANSWER, pre + 1, after, SREQ_UPGRADE});
    }

  // Taken in the cycle of the take, so it passes as it came and the RT converts it
  for (int pre = 0; pre <= 4; pre++)
    runs.push_back({label("UPGRADE under SnpInv", HOLD_BUSY_UNTIL_TAKE, -pre, 0), SREQ_UPGRADE, 1, false,
                    HOLD_BUSY_UNTIL_TAKE, -pre, 0, SREQ_UPGRADE});

  // Name a few failed runs, as their mismatches may come after the printed ones
  for (const MarkRun &run : runs) {
    mark_runs++;
    if (run_mark(top, run)) continue;
    if (mark_failed < 4) std::printf("failed: %s\n", run.name.c_str());
    mark_failed++;
  }
}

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
  Vglc_sp *top = new Vglc_sp;

  // Socket side drive queues
  std::deque<Msg> s_req_q, s_snp_q, s_rsp_q;
  std::deque<Beat> s_dat_q[2];

  // Inbound expectations
  std::deque<Msg> exp_rt_req, exp_ht_con, exp_rt_rsp, exp_ht_rsp;
  std::deque<Beat> exp_rt_dat[2], exp_ht_dat[2];
  std::deque<Msg> exp_err_req, exp_err_snp;
  std::vector<ErrLog> exp_err_log;
  std::vector<int> wb_beats_seen(kRtEntries, 0);
  long req_ok_accepted = 0, req_forwarded = 0;
  std::deque<std::pair<Msg, long>> rsp_req_mark;

  // Tags of the socket
  std::vector<int> req_tag_busy(kRtEntries, 0);
  std::vector<bool> req_tag_retired(kRtEntries, false);
  std::set<int> con_tag_busy;

  // Bridge side drive queues, with the copies expected at the socket
  std::deque<Msg> rt_rsp_q, rt_snp_q, ht_req_q, ht_rsp_q;
  std::deque<Beat> rt_dat_q[2], ht_dat_q[2];
  std::deque<Msg> exp_m_rsp_rt, exp_m_rsp_ht, exp_m_snp, exp_m_req;
  std::deque<Beat> exp_m_dat_rt[2], exp_m_dat_ht[2];
  std::vector<uint64_t> rt_lines, ht_lines;
  for (int i = 0; i < 4; i++) rt_lines.push_back(make_line(pick_remote_home(), kHalf));
  for (int i = 0; i < 4; i++) ht_lines.push_back(make_line(kSocket, kHalf));
  std::set<int> rt_tag_busy, ht_tag_busy, con_out_busy, snp_slot_busy;
  std::vector<int> rt_wait(256, 0), con_wait(256, 0), ht_wait(256, 0);

  // Socket-side lane state for the line order check
  bool lane_mid[2] = {false, false};
  Presented lane_open[2];

  int expect_rt_rsp_done = -1, expect_ht_rsp_done = -1, expect_snp_done = -1,
      expect_req_done = -1;
  int expect_rt_dat_done[2] = {-1, -1}, expect_ht_dat_done[2] = {-1, -1};

  long counts[16] = {0};
  const int total_cycles = traffic_cycles + 3000;
  bool drained = false;
  bool quiesce_before = false;
  long quiesce_first_taken = 0;

  top->strap_socket_id = kSocket;
  top->strap_dim = kDim;
  top->strap_half = kHalf;
  for (int i = 0; i < kRtEntries; i++) set_bits(top->rt_tag_busy.data(), i, 1, 0);
  top->rst_n = 0;
  top->clk = 0;
  for (int i = 0; i < 8; i++) {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
  }
  top->rst_n = 1;

  for (cycle = 0; cycle < uint64_t(total_cycles); cycle++) {
    bool traffic = cycle < uint64_t(traffic_cycles);

    // New socket requests, some of them failing a check
    if (traffic && chance(15) && s_req_q.size() < 4) {
      int tag = int(rng() % kRtEntries);
      if (!req_tag_busy[tag] && !req_tag_retired[tag]) {
        Msg msg;
        msg.op = int(rng() % 4);
        msg.tag = tag;
        int kind = int(rng() % 20);
        int code = 0;
        if (kind == 0) {
          msg.addr = make_line(pick_remote_home(), 1 - kHalf);
          code = 1;
        } else if (kind == 1) {
          msg.addr = make_line(4 + int(rng() % 4), kHalf);
          code = 2;
        } else if (kind == 2) {
          msg.addr = make_line(kSocket, kHalf);
          code = 11;
        } else {
          msg.addr = make_line(pick_remote_home(), kHalf);
        }
        req_tag_busy[tag] = msg.op == SREQ_WRITE_BACK ? 3 : 1;
        s_req_q.push_back(msg);
        if (code) {
          exp_err_req.push_back({MRSP_REQ_ERROR, tag, msg.addr});
          exp_err_log.push_back({code, msg.addr});
        } else {
          exp_rt_req.push_back(msg);
        }
        if (msg.op == SREQ_WRITE_BACK) {
          int lane = int(rng() % 2);
          make_line_beats(s_dat_q[lane], SDAT_WB, tag, msg.addr, code != 0, nullptr);
          for (int b = 0; b < 2; b++) {
            Beat copy = s_dat_q[lane][s_dat_q[lane].size() - 2 + b];
            exp_rt_dat[lane].push_back(copy);
          }
          // A tag of a failed WriteBack is not reused in this run
          if (code) req_tag_retired[tag] = true;
        }
      }
    }

    // New consults
    if (traffic && chance(8) && s_snp_q.size() < 4) {
      int tag = int(rng() % 256);
      if (!con_tag_busy.count(tag)) {
        Msg msg;
        msg.op = int(rng() % 2);
        msg.tag = tag;
        int kind = int(rng() % 16);
        int code = 0;
        if (kind == 0) {
          msg.addr = make_line(kSocket, 1 - kHalf);
          code = 3;
        } else if (kind == 1) {
          msg.addr = make_line(4 + int(rng() % 4), kHalf);
          code = 2;
        } else if (kind == 2) {
          msg.addr = make_line(pick_remote_home(), kHalf);
          code = 12;
        } else {
          msg.addr = make_line(kSocket, kHalf);
        }
        con_tag_busy.insert(tag);
        s_snp_q.push_back(msg);
        if (code) {
          exp_err_snp.push_back({MRSP_CONSULT_ERROR, tag, msg.addr});
          exp_err_log.push_back({code, msg.addr});
        } else {
          exp_ht_con.push_back(msg);
        }
      }
    }

    // Socket responses and their data
    if (traffic && chance(10) && s_rsp_q.size() < 4) {
      Msg msg;
      msg.op = int(rng() % 6);
      msg.tag = int(rng() % 256);
      msg.addr = 0;
      s_rsp_q.push_back(msg);
      if (msg.op <= SRSP_SNP_S_DATA)
        exp_rt_rsp.push_back(msg);
      else
        exp_ht_rsp.push_back(msg);
      if (msg.op == 2 || msg.op == 3 || msg.op == SRSP_MEM_RD_DONE) {
        int lane = int(rng() % 2);
        bool to_rt = msg.op != SRSP_MEM_RD_DONE;
        make_line_beats(s_dat_q[lane], to_rt ? SDAT_SNP : SDAT_MEM, msg.tag, 0, false,
                        to_rt ? &exp_rt_dat[lane] : &exp_ht_dat[lane]);
      }
    }

    // RT traffic toward the socket, on a few lines to make them meet
    if (traffic && chance(12)) {
      int tag = int(rng() % 256);
      if (!rt_tag_busy.count(tag)) {
        Msg msg;
        msg.tag = tag;
        msg.addr = rt_lines[rng() % rt_lines.size()];
        msg.op = int(rng() % 4);
        rt_tag_busy.insert(tag);
        rt_rsp_q.push_back(msg);
        exp_m_rsp_rt.push_back(msg);
        rt_wait[tag] = 1;
        if (msg.op == MRSP_GRANT_S || msg.op == MRSP_GRANT_M) {
          int lane = int(rng() % 2);
          make_line_beats(rt_dat_q[lane], MDAT_RD, tag, msg.addr, false, &exp_m_dat_rt[lane]);
          rt_wait[tag] = 2;
        }
      }
    }
    if (traffic && chance(5)) {
      int slot = int(rng() % 32);
      if (!snp_slot_busy.count(slot)) {
        Msg msg;
        msg.op = int(rng() % 2);
        msg.tag = slot;
        msg.addr = rt_lines[rng() % rt_lines.size()];
        snp_slot_busy.insert(slot);
        rt_snp_q.push_back(msg);
        exp_m_snp.push_back(msg);
      }
    }

    // HT traffic toward the socket
    if (traffic && chance(6)) {
      int tag = int(rng() % 128);
      if (!con_out_busy.count(tag)) {
        Msg msg;
        msg.tag = tag;
        msg.addr = ht_lines[rng() % ht_lines.size()];
        msg.op = MRSP_CONSULT_DONE + int(rng() % 2);
        con_out_busy.insert(tag);
        ht_rsp_q.push_back(msg);
        exp_m_rsp_ht.push_back(msg);
        con_wait[tag] = 1;
        if (msg.op == MRSP_CONSULT_DATA) {
          int lane = int(rng() % 2);
          make_line_beats(ht_dat_q[lane], MDAT_CONSULT, tag, msg.addr, false,
                          &exp_m_dat_ht[lane]);
          con_wait[tag] = 2;
        }
      }
    }
    if (traffic && chance(8)) {
      int tag = 128 + int(rng() % 128);
      if (!ht_tag_busy.count(tag)) {
        Msg msg;
        msg.tag = tag;
        msg.addr = ht_lines[rng() % ht_lines.size()];
        msg.op = int(rng() % 3);
        ht_tag_busy.insert(tag);
        ht_req_q.push_back(msg);
        exp_m_req.push_back(msg);
        ht_wait[tag] = 1;
        if (msg.op == 2) {
          int lane = int(rng() % 2);
          make_line_beats(ht_dat_q[lane], MDAT_MEM_WR, tag, msg.addr, false,
                          &exp_m_dat_ht[lane]);
          ht_wait[tag] = 2;
        }
      }
    }

    // Drive the socket side
    top->s_req_valid = !s_req_q.empty();
    if (!s_req_q.empty()) {
      top->s_req_op = s_req_q.front().op;
      top->s_req_tag = s_req_q.front().tag;
      top->s_req_addr = s_req_q.front().addr;
    }
    top->s_snp_valid = !s_snp_q.empty();
    if (!s_snp_q.empty()) {
      top->s_snp_op = s_snp_q.front().op;
      top->s_snp_tag = s_snp_q.front().tag;
      top->s_snp_addr = s_snp_q.front().addr;
    }
    top->s_rsp_valid = !s_rsp_q.empty();
    if (!s_rsp_q.empty()) {
      top->s_rsp_op = s_rsp_q.front().op;
      top->s_rsp_tag = s_rsp_q.front().tag;
    }
    drive_lane0(top, s_dat_q[0], true);
    top->s_dat1_valid = !s_dat_q[1].empty();
    if (!s_dat_q[1].empty()) {
      const Beat &b = s_dat_q[1].front();
      top->s_dat1_kind = b.kind;
      top->s_dat1_tag = b.tag;
      top->s_dat1_beat = b.beat;
      for (int i = 0; i < kBeatWords; i++) top->s_dat1_data[i] = b.data[i];
    }
    top->pm_quiesce = traffic && (cycle % 2000) >= 1900;

    // Drive the bridge side
    int stall = drained ? 0 : 30;
    top->sp_rt_req_ready = !chance(stall);
    top->sp_rt_rsp_ready = !chance(stall);
    top->sp_rt_dat_ready = (chance(stall) ? 0 : 1) | (chance(stall) ? 0 : 2);
    top->sp_ht_con_ready = !chance(stall);
    top->sp_ht_rsp_ready = !chance(stall);
    top->sp_ht_dat_ready = (chance(stall) ? 0 : 1) | (chance(stall) ? 0 : 2);

    top->rt_sp_rsp_valid = !rt_rsp_q.empty();
    if (!rt_rsp_q.empty()) {
      top->rt_sp_rsp_op = rt_rsp_q.front().op;
      top->rt_sp_rsp_tag = rt_rsp_q.front().tag;
      top->rt_sp_rsp_addr = rt_rsp_q.front().addr;
    }
    top->rt_sp_snp_valid = !rt_snp_q.empty();
    if (!rt_snp_q.empty()) {
      top->rt_sp_snp_op = rt_snp_q.front().op;
      top->rt_sp_snp_tag = rt_snp_q.front().tag;
      top->rt_sp_snp_addr = rt_snp_q.front().addr;
    }
    top->ht_sp_req_valid = !ht_req_q.empty();
    if (!ht_req_q.empty()) {
      top->ht_sp_req_op = ht_req_q.front().op;
      top->ht_sp_req_tag = ht_req_q.front().tag;
      top->ht_sp_req_addr = ht_req_q.front().addr;
    }
    top->ht_sp_rsp_valid = !ht_rsp_q.empty();
    if (!ht_rsp_q.empty()) {
      top->ht_sp_rsp_op = ht_rsp_q.front().op;
      top->ht_sp_rsp_tag = ht_rsp_q.front().tag;
      top->ht_sp_rsp_addr = ht_rsp_q.front().addr;
    }
    {
      uint32_t kind_rt = 0, kind_ht = 0, tag_rt = 0, tag_ht = 0, beat_rt = 0, beat_ht = 0;
      uint32_t valid_rt = 0, valid_ht = 0;
      for (int k = 0; k < 2; k++) {
        if (!rt_dat_q[k].empty()) {
          const Beat &b = rt_dat_q[k].front();
          valid_rt |= 1u << k;
          kind_rt |= uint32_t(b.kind) << (2 * k);
          tag_rt |= uint32_t(b.tag) << (8 * k);
          beat_rt |= uint32_t(b.beat) << k;
          for (int i = 0; i < kBeatWords; i++) top->rt_sp_dat_data[k * kBeatWords + i] = b.data[i];
          set_bits(top->rt_sp_dat_addr.data(), k * kAddrBits, kAddrBits, b.addr);
        }
        if (!ht_dat_q[k].empty()) {
          const Beat &b = ht_dat_q[k].front();
          valid_ht |= 1u << k;
          kind_ht |= uint32_t(b.kind) << (2 * k);
          tag_ht |= uint32_t(b.tag) << (8 * k);
          beat_ht |= uint32_t(b.beat) << k;
          for (int i = 0; i < kBeatWords; i++) top->ht_sp_dat_data[k * kBeatWords + i] = b.data[i];
          set_bits(top->ht_sp_dat_addr.data(), k * kAddrBits, kAddrBits, b.addr);
        }
      }
      top->rt_sp_dat_valid = valid_rt;
      top->rt_sp_dat_kind = kind_rt;
      top->rt_sp_dat_tag = tag_rt;
      top->rt_sp_dat_beat = beat_rt;
      top->ht_sp_dat_valid = valid_ht;
      top->ht_sp_dat_kind = kind_ht;
      top->ht_sp_dat_tag = tag_ht;
      top->ht_sp_dat_beat = beat_ht;
    }
    int socket_stall = drained ? 0 : 25;
    top->m_req_ready = !chance(socket_stall);
    top->m_snp_ready = !chance(socket_stall);
    top->m_rsp_ready = !chance(socket_stall);
    top->m_dat0_ready = !chance(socket_stall);
    top->m_dat1_ready = !chance(socket_stall);

    top->clk = 0;
    top->eval();
    check_registered(top);

    // Done strobes expected from the previous cycle
    CHECK(top->sp_rt_rsp_done == (expect_rt_rsp_done >= 0), "sp_rt_rsp_done %d", top->sp_rt_rsp_done);
    if (expect_rt_rsp_done >= 0)
      CHECK(top->sp_rt_rsp_done_tag == expect_rt_rsp_done, "sp_rt_rsp_done_tag");
    CHECK(top->sp_ht_rsp_done == (expect_ht_rsp_done >= 0), "sp_ht_rsp_done");
    if (expect_ht_rsp_done >= 0)
      CHECK(top->sp_ht_rsp_done_tag == expect_ht_rsp_done, "sp_ht_rsp_done_tag");
    CHECK(top->sp_rt_snp_done == (expect_snp_done >= 0), "sp_rt_snp_done");
    if (expect_snp_done >= 0) CHECK(top->sp_rt_snp_done_tag == expect_snp_done, "sp_rt_snp_done_tag");
    CHECK(top->sp_ht_req_done == (expect_req_done >= 0), "sp_ht_req_done");
    if (expect_req_done >= 0) CHECK(top->sp_ht_req_done_tag == expect_req_done, "sp_ht_req_done_tag");
    for (int k = 0; k < 2; k++) {
      CHECK(((top->sp_rt_dat_done >> k) & 1) == (expect_rt_dat_done[k] >= 0), "sp_rt_dat_done[%d]", k);
      if (expect_rt_dat_done[k] >= 0)
        CHECK(((top->sp_rt_dat_done_tag >> (8 * k)) & 0xff) == unsigned(expect_rt_dat_done[k]),
              "sp_rt_dat_done_tag[%d]", k);
      CHECK(((top->sp_ht_dat_done >> k) & 1) == (expect_ht_dat_done[k] >= 0), "sp_ht_dat_done[%d]", k);
      if (expect_ht_dat_done[k] >= 0)
        CHECK(((top->sp_ht_dat_done_tag >> (8 * k)) & 0xff) == unsigned(expect_ht_dat_done[k]),
              "sp_ht_dat_done_tag[%d]", k);
    }
    for (int tag : {expect_rt_rsp_done})
      if (tag >= 0 && --rt_wait[tag] == 0) rt_tag_busy.erase(tag);
    for (int k = 0; k < 2; k++)
      if (expect_rt_dat_done[k] >= 0 && --rt_wait[expect_rt_dat_done[k]] == 0)
        rt_tag_busy.erase(expect_rt_dat_done[k]);
    if (expect_ht_rsp_done >= 0 && --con_wait[expect_ht_rsp_done] == 0)
      con_out_busy.erase(expect_ht_rsp_done);
    if (expect_req_done >= 0 && --ht_wait[expect_req_done] == 0) ht_tag_busy.erase(expect_req_done);
    for (int k = 0; k < 2; k++) {
      if (expect_ht_dat_done[k] < 0) continue;
      int tag = expect_ht_dat_done[k];
      // Consult tags are below 128 and memory request tags above
      if (tag < 128) {
        if (--con_wait[tag] == 0) con_out_busy.erase(tag);
      } else if (--ht_wait[tag] == 0) {
        ht_tag_busy.erase(tag);
      }
    }
    if (expect_snp_done >= 0) snp_slot_busy.erase(expect_snp_done);
    expect_rt_rsp_done = expect_ht_rsp_done = expect_snp_done = expect_req_done = -1;
    expect_rt_dat_done[0] = expect_rt_dat_done[1] = expect_ht_dat_done[0] = expect_ht_dat_done[1] = -1;

    // Not idle while a message or strobe is out
    bool busy = top->m_rsp_valid || top->m_snp_valid || top->m_req_valid || top->m_dat0_valid ||
                top->m_dat1_valid || top->sp_rt_req_valid || top->sp_ht_con_valid ||
                top->sp_rt_rsp_valid || top->sp_ht_rsp_valid || top->sp_rt_dat_valid ||
                top->sp_ht_dat_valid || top->sp_err_valid || top->sp_rt_rsp_done ||
                top->sp_ht_rsp_done || top->sp_rt_snp_done || top->sp_ht_req_done ||
                top->sp_rt_dat_done || top->sp_ht_dat_done;
    if (busy) CHECK(!top->sp_idle, "sp_idle high with a message or done strobe out");

    // What the socket sees now, matched against what each unit sent
    std::vector<Presented> presented;
    int rsp_source = -1;
    if (top->m_rsp_valid) {
      Msg got = {top->m_rsp_op, top->m_rsp_tag, 0};
      std::deque<Msg> *sources[4] = {&exp_m_rsp_rt, &exp_m_rsp_ht, &exp_err_req, &exp_err_snp};
      for (int s = 0; s < 4 && rsp_source < 0; s++)
        if (!sources[s]->empty() && sources[s]->front().op == got.op &&
            sources[s]->front().tag == got.tag)
          rsp_source = s;
      CHECK(rsp_source >= 0, "m_rsp op %d tag %d matches no unit", got.op, got.tag);
      if (rsp_source == 0) presented.push_back({"R" + std::to_string(got.tag), exp_m_rsp_rt.front().addr});
      if (rsp_source == 1) presented.push_back({"C" + std::to_string(got.tag), exp_m_rsp_ht.front().addr});
    }
    if (top->m_snp_valid) {
      CHECK(!exp_m_snp.empty(), "unexpected m_snp");
      if (!exp_m_snp.empty()) {
        Msg want = exp_m_snp.front();
        Msg got = {top->m_snp_op, top->m_snp_tag, top->m_snp_addr};
        CHECK(got == want, "m_snp op %d tag %d", got.op, got.tag);
        presented.push_back({"S" + std::to_string(got.tag), got.addr});
      }
    }
    if (top->m_req_valid) {
      CHECK(!exp_m_req.empty(), "unexpected m_req");
      if (!exp_m_req.empty()) {
        Msg got = {top->m_req_op, top->m_req_tag, top->m_req_addr};
        CHECK(got == exp_m_req.front(), "m_req op %d tag %d", got.op, got.tag);
      }
    }
    int lane_source[2] = {-1, -1};
    for (int k = 0; k < 2; k++) {
      bool valid = k ? top->m_dat1_valid : top->m_dat0_valid;
      if (!valid) {
        if (lane_mid[k]) presented.push_back(lane_open[k]);
        continue;
      }
      Beat got;
      got.kind = k ? top->m_dat1_kind : top->m_dat0_kind;
      got.tag = k ? top->m_dat1_tag : top->m_dat0_tag;
      got.beat = k ? top->m_dat1_beat : top->m_dat0_beat;
      for (int i = 0; i < kBeatWords; i++) got.data[i] = k ? top->m_dat1_data[i] : top->m_dat0_data[i];
      if (!exp_m_dat_rt[k].empty() && exp_m_dat_rt[k].front().same(got)) lane_source[k] = 0;
      else if (!exp_m_dat_ht[k].empty() && exp_m_dat_ht[k].front().same(got)) lane_source[k] = 1;
      CHECK(lane_source[k] >= 0, "m_dat%d kind %d tag %d beat %d matches no unit", k, got.kind, got.tag, got.beat);
      if (lane_source[k] >= 0) {
        const Beat &want = lane_source[k] ? exp_m_dat_ht[k].front() : exp_m_dat_rt[k].front();
        const char *prefix = want.kind == MDAT_RD ? "R" : want.kind == MDAT_CONSULT ? "C" : "W";
        presented.push_back({prefix + std::to_string(want.tag), want.addr});
      }
    }

    // Nothing further about a line while an older message of another transaction waits
    for (size_t a = 0; a < presented.size(); a++)
      for (size_t b = a + 1; b < presented.size(); b++)
        CHECK(presented[a].addr != presented[b].addr || presented[a].key == presented[b].key,
              "line %llx presented for %s and %s together", (unsigned long long)presented[a].addr,
              presented[a].key.c_str(), presented[b].key.c_str());

    // Inbound channels toward the trackers
    long req_forwarded_before = req_forwarded;
    if (top->sp_rt_req_valid && top->sp_rt_req_ready) {
      Msg got = {top->sp_rt_req_op, top->sp_rt_req_tag, top->sp_rt_req_addr};
      CHECK(!exp_rt_req.empty() && got == exp_rt_req.front(), "sp_rt_req op %d tag %d", got.op, got.tag);
      if (!exp_rt_req.empty()) exp_rt_req.pop_front();
      if (got.op == SREQ_WRITE_BACK) {
        CHECK(wb_beats_seen[got.tag] == 2, "WriteBack tag %d before its beats", got.tag);
        wb_beats_seen[got.tag] = 0;
      }
      req_forwarded++;
      req_tag_busy[got.tag]--;
      counts[0]++;
    }
    if (top->sp_ht_con_valid && top->sp_ht_con_ready) {
      Msg got = {top->sp_ht_con_op, top->sp_ht_con_tag, top->sp_ht_con_addr};
      CHECK(!exp_ht_con.empty() && got == exp_ht_con.front(), "sp_ht_con tag %d", got.tag);
      if (!exp_ht_con.empty()) exp_ht_con.pop_front();
      con_tag_busy.erase(got.tag);
      counts[1]++;
    }
    if (top->sp_rt_rsp_valid && top->sp_rt_rsp_ready) {
      Msg got = {top->sp_rt_rsp_op, top->sp_rt_rsp_tag, 0};
      // An answer without data may wait for the requests sent before it,
      // so answers of different snoops can reach the RT in another order
      auto want = std::find(exp_rt_rsp.begin(), exp_rt_rsp.end(), got);
      CHECK(want != exp_rt_rsp.end(), "sp_rt_rsp op %d tag %d", got.op, got.tag);
      if (want != exp_rt_rsp.end()) exp_rt_rsp.erase(want);
      // An answer without data to a snoop slot comes after every request
      // sent before it
      auto mark = std::find_if(rsp_req_mark.begin(), rsp_req_mark.end(),
                               [&](const std::pair<Msg, long> &m) { return m.first == got; });
      if (mark != rsp_req_mark.end()) {
        if (got.op <= 1 && got.tag < 32)
        {
          CHECK(req_forwarded >= mark->second, "snoop answer overtook a request");
          CHECK(req_forwarded_before >= mark->second,
                "snoop answer op %d tag %d reached the RT with %ld earlier requests not yet passed", got.op,
                got.tag, mark->second - req_forwarded_before);
        }
        rsp_req_mark.erase(mark);
      }
      counts[2]++;
    }
    if (top->sp_ht_rsp_valid && top->sp_ht_rsp_ready) {
      Msg got = {top->sp_ht_rsp_op, top->sp_ht_rsp_tag, 0};
      CHECK(!exp_ht_rsp.empty() && got == exp_ht_rsp.front(), "sp_ht_rsp op %d tag %d", got.op, got.tag);
      if (!exp_ht_rsp.empty()) exp_ht_rsp.pop_front();
      counts[3]++;
    }
    for (int k = 0; k < 2; k++) {
      for (int unit = 0; unit < 2; unit++) {
        unsigned valid = unit ? top->sp_ht_dat_valid : top->sp_rt_dat_valid;
        unsigned ready = unit ? top->sp_ht_dat_ready : top->sp_rt_dat_ready;
        if (!((valid & ready) >> k & 1)) continue;
        Beat got;
        got.kind = ((unit ? top->sp_ht_dat_kind : top->sp_rt_dat_kind) >> (2 * k)) & 3;
        got.tag = ((unit ? top->sp_ht_dat_tag : top->sp_rt_dat_tag) >> (8 * k)) & 0xff;
        got.beat = ((unit ? top->sp_ht_dat_beat : top->sp_rt_dat_beat) >> k) & 1;
        for (int i = 0; i < kBeatWords; i++)
          got.data[i] = unit ? top->sp_ht_dat_data[k * kBeatWords + i] : top->sp_rt_dat_data[k * kBeatWords + i];
        std::deque<Beat> &want = unit ? exp_ht_dat[k] : exp_rt_dat[k];
        while (!want.empty() && want.front().optional && !want.front().same(got)) want.pop_front();
        CHECK(!want.empty() && want.front().same(got), "sp_%s_dat%d kind %d tag %d beat %d",
              unit ? "ht" : "rt", k, got.kind, got.tag, got.beat);
        if (!want.empty()) want.pop_front();
        if (!unit && got.kind == SDAT_WB) wb_beats_seen[got.tag]++;
        counts[4 + unit]++;
      }
    }

    // Error completions and reports
    if (top->sp_err_valid) {
      bool found = false;
      for (size_t i = 0; i < exp_err_log.size(); i++) {
        if (exp_err_log[i].code == top->sp_err_code && exp_err_log[i].addr == top->sp_err_addr) {
          exp_err_log.erase(exp_err_log.begin() + i);
          found = true;
          break;
        }
      }
      CHECK(found, "sp_err code %d addr %llx", top->sp_err_code, (unsigned long long)top->sp_err_addr);
      counts[6]++;
    }

    // Socket side handshakes
    bool s_req_fire = top->s_req_valid && top->s_req_ready;
    bool s_snp_fire = top->s_snp_valid && top->s_snp_ready;
    bool s_rsp_fire = top->s_rsp_valid && top->s_rsp_ready;
    bool s_dat_fire[2] = {top->s_dat0_valid && top->s_dat0_ready, top->s_dat1_valid && top->s_dat1_ready};
    // Quiesce may let one request or consult in, in its first cycle only
    if (quiesce_before) CHECK(!top->s_req_ready && !top->s_snp_ready, "ready under quiesce");
    if (top->pm_quiesce && !quiesce_before) quiesce_first_taken += s_req_fire + s_snp_fire;
    quiesce_before = top->pm_quiesce;
    bool m_rsp_fire = top->m_rsp_valid && top->m_rsp_ready;
    bool m_snp_fire = top->m_snp_valid && top->m_snp_ready;
    bool m_req_fire = top->m_req_valid && top->m_req_ready;
    bool m_dat_fire[2] = {top->m_dat0_valid && top->m_dat0_ready, top->m_dat1_valid && top->m_dat1_ready};
    bool rt_rsp_fire = top->rt_sp_rsp_valid && top->rt_sp_rsp_ready;
    bool rt_snp_fire = top->rt_sp_snp_valid && top->rt_sp_snp_ready;
    bool ht_req_fire = top->ht_sp_req_valid && top->ht_sp_req_ready;
    bool ht_rsp_fire = top->ht_sp_rsp_valid && top->ht_sp_rsp_ready;
    unsigned rt_dat_fire = top->rt_sp_dat_valid & top->rt_sp_dat_ready;
    unsigned ht_dat_fire = top->ht_sp_dat_valid & top->ht_sp_dat_ready;

    if (m_rsp_fire && rsp_source >= 0) {
      std::deque<Msg> *sources[4] = {&exp_m_rsp_rt, &exp_m_rsp_ht, &exp_err_req, &exp_err_snp};
      if (rsp_source == 0) expect_rt_rsp_done = sources[0]->front().tag;
      if (rsp_source == 1) expect_ht_rsp_done = sources[1]->front().tag;
      if (rsp_source == 2) req_tag_busy[sources[2]->front().tag]--;
      if (rsp_source == 3) con_tag_busy.erase(sources[3]->front().tag);
      sources[rsp_source]->pop_front();
      counts[7]++;
    }
    if (m_snp_fire && !exp_m_snp.empty()) {
      expect_snp_done = exp_m_snp.front().tag;
      exp_m_snp.pop_front();
      counts[8]++;
    }
    if (m_req_fire && !exp_m_req.empty()) {
      expect_req_done = exp_m_req.front().tag;
      exp_m_req.pop_front();
      counts[9]++;
    }
    for (int k = 0; k < 2; k++) {
      if (!m_dat_fire[k] || lane_source[k] < 0) continue;
      std::deque<Beat> &q = lane_source[k] ? exp_m_dat_ht[k] : exp_m_dat_rt[k];
      const Beat &b = q.front();
      const char *prefix = b.kind == MDAT_RD ? "R" : b.kind == MDAT_CONSULT ? "C" : "W";
      lane_mid[k] = b.beat == 0;
      lane_open[k] = {prefix + std::to_string(b.tag), b.addr};
      if (b.beat == 1) {
        if (lane_source[k]) expect_ht_dat_done[k] = b.tag;
        else expect_rt_dat_done[k] = b.tag;
      }
      q.pop_front();
      counts[10]++;
    }

    top->clk = 1;
    top->eval();

    if (s_req_fire) {
      uint64_t addr = s_req_q.front().addr;
      int home = int(addr >> 31) & 7;
      if (parity(addr) == kHalf && home < (1 << kDim) && home != kSocket) req_ok_accepted++;
    }
    if (s_rsp_fire && s_rsp_q.front().op <= SRSP_SNP_S_DATA) {
      Msg taken = s_rsp_q.front();
      taken.addr = 0;
      rsp_req_mark.push_back({taken, req_ok_accepted});
    }
    if (s_req_fire) s_req_q.pop_front();
    for (int k = 0; k < 2; k++)
      if (s_dat_fire[k] && s_dat_q[k].front().kind == SDAT_WB) req_tag_busy[s_dat_q[k].front().tag]--;
    if (s_snp_fire) s_snp_q.pop_front();
    if (s_rsp_fire) s_rsp_q.pop_front();
    for (int k = 0; k < 2; k++)
      if (s_dat_fire[k]) s_dat_q[k].pop_front();
    if (rt_rsp_fire) rt_rsp_q.pop_front();
    if (rt_snp_fire) rt_snp_q.pop_front();
    if (ht_req_fire) ht_req_q.pop_front();
    if (ht_rsp_fire) ht_rsp_q.pop_front();
    for (int k = 0; k < 2; k++) {
      if (rt_dat_fire >> k & 1) rt_dat_q[k].pop_front();
      if (ht_dat_fire >> k & 1) ht_dat_q[k].pop_front();
    }

    if (!traffic && !drained) drained = true;
    if (errors >= 20) break;
  }

  // Everything delivered and the port idle
  auto pending_required = [](const std::deque<Beat> &q) {
    for (const Beat &b : q)
      if (!b.optional) return true;
    return false;
  };
  CHECK(exp_rt_req.empty() && exp_ht_con.empty() && exp_rt_rsp.empty() && exp_ht_rsp.empty(),
        "inbound messages left: req %zu con %zu rsp %zu/%zu", exp_rt_req.size(), exp_ht_con.size(),
        exp_rt_rsp.size(), exp_ht_rsp.size());
  for (int k = 0; k < 2; k++)
    CHECK(!pending_required(exp_rt_dat[k]) && exp_ht_dat[k].empty(), "inbound beats left on lane %d", k);
  CHECK(exp_m_rsp_rt.empty() && exp_m_rsp_ht.empty() && exp_err_req.empty() && exp_err_snp.empty(),
        "m_rsp left: rt %zu ht %zu err %zu/%zu", exp_m_rsp_rt.size(), exp_m_rsp_ht.size(),
        exp_err_req.size(), exp_err_snp.size());
  CHECK(exp_m_snp.empty() && exp_m_req.empty(), "m_snp or m_req left");
  for (int k = 0; k < 2; k++)
    CHECK(exp_m_dat_rt[k].empty() && exp_m_dat_ht[k].empty(), "m_dat%d beats left", k);
  CHECK(exp_err_log.empty(), "%zu error reports missing", exp_err_log.size());
  CHECK(top->sp_idle, "sp_idle low after drain");
  if (!errors) skid_order_case(top);
  held_answer_case(top, SREQ_WRITE_BACK);
  held_answer_case(top, SREQ_UPGRADE);
  busy_tag_case(top);
  reset_case(top);
  request_ahead_case(top);
  marked_upgrade_case(top);

  std::printf("sp_smoke seed %llu: %d cycles\n", (unsigned long long)seed, int(cycle));
  std::printf("  inbound: %ld requests, %ld consults, %ld rt rsp, %ld ht rsp, %ld rt beats, %ld ht beats\n",
              counts[0], counts[1], counts[2], counts[3], counts[4], counts[5]);
  std::printf("  outbound: %ld m_rsp, %ld m_snp, %ld m_req, %ld m_dat beats, %ld error reports\n",
              counts[7], counts[8], counts[9], counts[10], counts[6]);
  std::printf("  %ld cycles with the tracker-side readies and valids probed\n", registered_probes);
  std::printf("  %ld requests and consults taken in the first cycle of quiesce\n", quiesce_first_taken);
  std::printf("  %d snoop answer runs behind held requests, %d of them failed\n", ahead_runs, ahead_failed);
  std::printf("  %d requests waiting across a snoop take, %d of them failed\n", mark_runs, mark_failed);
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
