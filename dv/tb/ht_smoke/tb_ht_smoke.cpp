// Directed bring-up of the home tracker with its directory
#include "Vglc_ht_smoke_top.h"
#include "verilated.h"
#include "../../coverage/write_coverage.h"

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace {

// Encodings from the interface specification
enum { REQ_RD_SHARED = 0, REQ_RD_OWN = 1, REQ_UPGRADE = 2 };
enum { SNP_SHARED = 0, SNP_INV = 1 };
enum { RSP_SNP = 0, RSP_COMP_ACK = 1, RSP_PUSH_ACK = 2, RSP_COMP_UPGRADE = 3, RSP_WB_ACK = 4,
       RSP_RETRY = 5, RSP_CREDIT_GRANT = 6 };
enum { DAT_DATA_S = 0, DAT_DATA_M = 1, DAT_SNP_RSP_DATA = 2, DAT_WRITE_BACK = 3 };
enum { SRSP_MEM_WR_DONE = 4, SRSP_MEM_RD_DONE = 5 };
enum { SDAT_MEM = 2 };
enum { MREQ_RD_SHARED = 0, MREQ_RD_OWN = 1, MREQ_WR = 2 };
enum { MRSP_CONSULT_DONE = 5, MRSP_CONSULT_DATA = 6 };
enum { MDAT_CONSULT = 1, MDAT_MEM_WR = 2 };
enum { CON_SHARED = 0, CON_OWN = 1 };
const int FLAG_SHARED = 1;

const int HOME = 2;
const int WORDS = 16;  // 32-bit words in a line

struct Line {
  uint32_t w[WORDS];
  bool operator==(const Line& o) const { return memcmp(w, o.w, sizeof w) == 0; }
};

struct Msg {
  int peer = 0, op = 0, tag = 0, flags = 0;
  uint64_t addr = 0;
  Line data{};
};

struct Beat {
  int kind = 0, tag = 0, beat = 0;
  uint64_t addr = 0;
  uint32_t w[8]{};
};

Line make_line(uint64_t seed) {
  Line l;
  for (int i = 0; i < WORDS; i++) l.w[i] = (uint32_t)(seed * 2654435761u + i * 40503u + (seed >> 7));
  return l;
}

// Line address of the own half (parity 0) with its home at this socket
uint64_t line_addr(int n) {
  uint64_t a = ((uint64_t)HOME << 31) | ((uint64_t)n << 3);
  if (__builtin_parityll(a)) a ^= 1;
  return a;
}

class Bench {
 public:
  Vglc_ht_smoke_top* top;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  int errors = 0;
  int checks = 0;
  int backpressure = 0;  // percent of cycles an output is held not ready
  int max_errors = 0;    // --maxerr, for the mutant runs

  std::deque<Msg> in_req, in_rsp, in_dat, in_con, in_sp_rsp;
  std::deque<Beat> in_sp_dat;
  std::deque<Msg> out_snp, out_rsp, out_dat, out_sp_req, out_sp_rsp;
  std::deque<Beat> out_sp_dat;
  std::vector<std::pair<int, int>> errors_seen;
  int retries = 0, remote_reads = 0;

  bool req_done_next = false, rsp_done_next = false, dat_done_next = false;
  int req_done_tag = 0, rsp_done_tag = 0, dat_done_tag = 0;

  explicit Bench(uint64_t seed) : top(new Vglc_ht_smoke_top), rng(seed) {}
  ~Bench() {
    glc::writeCoverage(Verilated::threadContextp());
    top->final();
    delete top;
  }

  void fail(const std::string& what) {
    errors++;
    if (errors < 30) printf("MISMATCH at cycle %lu: %s\n", (unsigned long)cycle, what.c_str());
    if (max_errors && errors >= max_errors) {
      printf("FAIL: stopped at %d mismatches\n", errors);
      exit(1);
    }
  }
  void check(bool ok, const std::string& what) {
    checks++;
    if (!ok) fail(what);
  }

  void reset() {
    top->strap_socket_id = HOME;
    top->cfg_ht_rsv_sock = 4;
    top->cfg_ht_rsv_push = 4;
    top->cfg_ht_rsv_evict = 4;
    top->cfg_ht_shared = 24;
    top->cfg_trk_timeout = 0;
    top->cfg_push_thresh = 1;
    top->rst_n = 0;
    for (int i = 0; i < 4; i++) tick();
    top->rst_n = 1;
  }

  static void put_line(uint32_t* dst, const Line& l) {
    for (int i = 0; i < WORDS; i++) dst[i] = l.w[i];
  }
  static Line get_line(const uint32_t* src) {
    Line l;
    for (int i = 0; i < WORDS; i++) l.w[i] = src[i];
    return l;
  }

  void drive() {
    auto& t = *top;
    t.msg_ht_req_valid = !in_req.empty();
    if (!in_req.empty()) {
      t.msg_ht_req_src = in_req.front().peer;
      t.msg_ht_req_op = in_req.front().op;
      t.msg_ht_req_tag = in_req.front().tag;
      t.msg_ht_req_addr = in_req.front().addr;
      t.msg_ht_req_flags = 0;
    }
    t.msg_ht_rsp_valid = !in_rsp.empty();
    if (!in_rsp.empty()) {
      t.msg_ht_rsp_src = in_rsp.front().peer;
      t.msg_ht_rsp_op = in_rsp.front().op;
      t.msg_ht_rsp_tag = in_rsp.front().tag;
      t.msg_ht_rsp_addr = in_rsp.front().addr;
      t.msg_ht_rsp_flags = in_rsp.front().flags;
    }
    t.msg_ht_dat_valid = !in_dat.empty();
    if (!in_dat.empty()) {
      t.msg_ht_dat_src = in_dat.front().peer;
      t.msg_ht_dat_op = in_dat.front().op;
      t.msg_ht_dat_tag = in_dat.front().tag;
      t.msg_ht_dat_addr = in_dat.front().addr;
      t.msg_ht_dat_flags = in_dat.front().flags;
      put_line(t.msg_ht_dat_data.data(), in_dat.front().data);
    }
    t.sp_ht_con_valid = !in_con.empty();
    if (!in_con.empty()) {
      t.sp_ht_con_op = in_con.front().op;
      t.sp_ht_con_addr = in_con.front().addr;
      t.sp_ht_con_tag = in_con.front().tag;
    }
    t.sp_ht_rsp_valid = !in_sp_rsp.empty();
    if (!in_sp_rsp.empty()) {
      t.sp_ht_rsp_op = in_sp_rsp.front().op;
      t.sp_ht_rsp_tag = in_sp_rsp.front().tag;
    }
    // Memory beats on lane 1 only, which also covers the second lane
    t.sp_ht_dat_valid = in_sp_dat.empty() ? 0 : 2;
    if (!in_sp_dat.empty()) {
      const Beat& b = in_sp_dat.front();
      t.sp_ht_dat_kind = b.kind << 2;
      t.sp_ht_dat_tag = b.tag << 8;
      t.sp_ht_dat_beat = b.beat << 1;
      for (int i = 0; i < 8; i++) {
        t.sp_ht_dat_data[i] = 0;
        t.sp_ht_dat_data[8 + i] = b.w[i];
      }
    }
    t.sp_ht_req_done = req_done_next;
    t.sp_ht_req_done_tag = req_done_tag;
    t.sp_ht_rsp_done = rsp_done_next;
    t.sp_ht_rsp_done_tag = rsp_done_tag;
    t.sp_ht_dat_done = dat_done_next ? 1 : 0;
    t.sp_ht_dat_done_tag = dat_done_tag;
    auto ready = [&]() { return (int)(rng() % 100) >= backpressure; };
    t.ht_msg_snp_ready = ready();
    t.ht_msg_rsp_ready = ready();
    t.ht_msg_dat_ready = ready();
    t.ht_sp_req_ready = ready();
    t.ht_sp_rsp_ready = ready();
    t.ht_sp_dat_ready = ready() ? 3 : 0;
  }

  void tick() {
    drive();
    top->clk = 0;
    top->eval();
    auto& t = *top;
    req_done_next = rsp_done_next = dat_done_next = false;
    if (t.rst_n) {
      if (t.msg_ht_req_valid && t.msg_ht_req_ready) in_req.pop_front();
      if (t.msg_ht_rsp_valid && t.msg_ht_rsp_ready) in_rsp.pop_front();
      if (t.msg_ht_dat_valid && t.msg_ht_dat_ready) in_dat.pop_front();
      if (t.sp_ht_con_valid && t.sp_ht_con_ready) in_con.pop_front();
      if (t.sp_ht_rsp_valid && t.sp_ht_rsp_ready) in_sp_rsp.pop_front();
      if ((t.sp_ht_dat_valid & 2) && (t.sp_ht_dat_ready & 2)) in_sp_dat.pop_front();
      if (t.ht_msg_snp_valid && t.ht_msg_snp_ready) {
        Msg m;
        m.peer = t.ht_msg_snp_dest;
        m.op = t.ht_msg_snp_op;
        m.tag = t.ht_msg_snp_tag;
        m.addr = t.ht_msg_snp_addr;
        out_snp.push_back(m);
      }
      if (t.ht_msg_rsp_valid && t.ht_msg_rsp_ready) {
        Msg m;
        m.peer = t.ht_msg_rsp_dest;
        m.op = t.ht_msg_rsp_op;
        m.tag = t.ht_msg_rsp_tag;
        m.addr = t.ht_msg_rsp_addr;
        out_rsp.push_back(m);
      }
      if (t.ht_msg_dat_valid && t.ht_msg_dat_ready) {
        Msg m;
        m.peer = t.ht_msg_dat_dest;
        m.op = t.ht_msg_dat_op;
        m.tag = t.ht_msg_dat_tag;
        m.addr = t.ht_msg_dat_addr;
        m.data = get_line(t.ht_msg_dat_data.data());
        out_dat.push_back(m);
      }
      if (t.ht_sp_req_valid && t.ht_sp_req_ready) {
        Msg m;
        m.op = t.ht_sp_req_op;
        m.tag = t.ht_sp_req_tag;
        m.addr = t.ht_sp_req_addr;
        out_sp_req.push_back(m);
        req_done_next = true;
        req_done_tag = m.tag;
      }
      if (t.ht_sp_rsp_valid && t.ht_sp_rsp_ready) {
        Msg m;
        m.op = t.ht_sp_rsp_op;
        m.tag = t.ht_sp_rsp_tag;
        m.addr = t.ht_sp_rsp_addr;
        out_sp_rsp.push_back(m);
        rsp_done_next = true;
        rsp_done_tag = m.tag;
      }
      check(!(t.ht_sp_dat_valid & 2), "the HT drives the second m_dat lane");
      if ((t.ht_sp_dat_valid & 1) && (t.ht_sp_dat_ready & 1)) {
        Beat b;
        b.kind = t.ht_sp_dat_kind & 3;
        b.tag = t.ht_sp_dat_tag & 0xFF;
        b.beat = t.ht_sp_dat_beat & 1;
        b.addr = (((uint64_t)t.ht_sp_dat_addr[1] << 32) | t.ht_sp_dat_addr[0]) & ((1ull << 34) - 1);
        for (int i = 0; i < 8; i++) b.w[i] = t.ht_sp_dat_data[i];
        out_sp_dat.push_back(b);
        if (b.beat == 1) {
          dat_done_next = true;
          dat_done_tag = b.tag;
        }
      }
      if (t.ht_err_valid) errors_seen.push_back({(int)t.ht_err_code, (int)cycle});
      retries += t.ev_ht_retry;
      remote_reads += t.ev_ht_remote_read;
    }
    top->clk = 1;
    top->eval();
    cycle++;
  }

  template <class Q>
  bool wait_for(Q& q, const char* what, int limit = 2000) {
    for (int i = 0; i < limit && q.empty(); i++) tick();
    if (q.empty()) {
      fail(std::string("timeout waiting for ") + what);
      return false;
    }
    return true;
  }

  void quiet(int n) {
    for (int i = 0; i < n; i++) tick();
  }

  // Sends
  void send_req(int src, int op, int tag, uint64_t addr) {
    Msg m;
    m.peer = src;
    m.op = op;
    m.tag = tag;
    m.addr = addr;
    in_req.push_back(m);
  }
  void send_rsp(int src, int op, int tag, uint64_t addr, int flags = 0) {
    Msg m;
    m.peer = src;
    m.op = op;
    m.tag = tag;
    m.addr = addr;
    m.flags = flags;
    in_rsp.push_back(m);
  }
  void send_dat(int src, int op, int tag, uint64_t addr, const Line& l, int flags = 0) {
    Msg m;
    m.peer = src;
    m.op = op;
    m.tag = tag;
    m.addr = addr;
    m.flags = flags;
    m.data = l;
    in_dat.push_back(m);
  }
  void send_con(int op, int tag, uint64_t addr) {
    Msg m;
    m.op = op;
    m.tag = tag;
    m.addr = addr;
    in_con.push_back(m);
  }
  void memory_read_done(int tag, const Line& l) {
    Msg m;
    m.op = SRSP_MEM_RD_DONE;
    m.tag = tag;
    in_sp_rsp.push_back(m);
    for (int beat = 0; beat < 2; beat++) {
      Beat b;
      b.kind = SDAT_MEM;
      b.tag = tag;
      b.beat = beat;
      for (int i = 0; i < 8; i++) b.w[i] = l.w[beat * 8 + i];
      in_sp_dat.push_back(b);
    }
  }
  void memory_write_done(int tag) {
    Msg m;
    m.op = SRSP_MEM_WR_DONE;
    m.tag = tag;
    in_sp_rsp.push_back(m);
  }

  // Expectations
  Msg take(std::deque<Msg>& q, const char* what) {
    Msg m;
    if (wait_for(q, what)) {
      m = q.front();
      q.pop_front();
    }
    return m;
  }
  void expect_nothing(int n, const char* what) {
    quiet(n);
    check(out_snp.empty() && out_rsp.empty() && out_dat.empty() && out_sp_req.empty() &&
              out_sp_rsp.empty() && out_sp_dat.empty(),
          std::string("unexpected output ") + what);
  }
  Msg expect_mreq(int op, uint64_t addr, const char* what) {
    Msg m = take(out_sp_req, what);
    check(m.op == op && m.addr == addr, std::string(what) + ": m_req op or address");
    return m;
  }
  void expect_mem_write(uint64_t addr, const Line& l, const char* what) {
    Msg m = expect_mreq(MREQ_WR, addr, what);
    for (int beat = 0; beat < 2; beat++) {
      if (!wait_for(out_sp_dat, what)) return;
      Beat b = out_sp_dat.front();
      out_sp_dat.pop_front();
      check(b.kind == MDAT_MEM_WR && b.tag == m.tag && b.beat == beat && b.addr == addr,
            std::string(what) + ": MEM_WR beat header");
      check(memcmp(b.w, &l.w[beat * 8], 32) == 0, std::string(what) + ": MEM_WR beat data");
    }
    memory_write_done(m.tag);
  }
  Msg expect_grant(int op, int dest, int tag, uint64_t addr, const Line* l, const char* what) {
    Msg m = take(out_dat, what);
    check(m.op == op && m.peer == dest && m.tag == tag, std::string(what) + ": grant header");
    check((m.addr >> 8) == (addr >> 8), std::string(what) + ": grant address");
    if (l) check(m.data == *l, std::string(what) + ": grant data");
    return m;
  }
  void comp_ack(int src, const Msg& grant) { send_rsp(src, RSP_COMP_ACK, grant.addr & 0xFF, grant.addr); }
};

// Scenarios, each with the outcome the protocol requires

void read_shared_from_memory(Bench& b) {
  uint64_t a = line_addr(1);
  Line mem = make_line(11);
  b.send_req(1, REQ_RD_SHARED, 7, a);
  Msg r = b.expect_mreq(MREQ_RD_SHARED, a, "RdShared, no copies");
  b.memory_read_done(r.tag, mem);
  Msg g = b.expect_grant(DAT_DATA_S, 1, 7, a, &mem, "RdShared DataS");
  b.comp_ack(1, g);
  b.expect_nothing(60, "after RdShared");
}

void read_own_invalidates_sharer(Bench& b) {
  uint64_t a = line_addr(1);
  Line mem = make_line(12);
  b.send_req(3, REQ_RD_OWN, 9, a);
  Msg s = b.take(b.out_snp, "SnpInv to the sharer");
  b.check(s.peer == 1 && s.op == SNP_INV && s.addr == a, "RdOwn snoops the sharer");
  Msg r = b.expect_mreq(MREQ_RD_OWN, a, "RdOwn takes the line from local caches");
  b.quiet(20);
  b.check(b.out_dat.empty(), "DataM waits for the snoop response");
  b.send_rsp(1, RSP_SNP, s.tag, a);
  b.memory_read_done(r.tag, mem);
  Msg g = b.expect_grant(DAT_DATA_M, 3, 9, a, &mem, "RdOwn DataM");
  b.comp_ack(3, g);
  b.expect_nothing(60, "after RdOwn");
}

void read_shared_from_dirty_owner(Bench& b) {
  uint64_t a = line_addr(1);
  Line dirty = make_line(13);
  b.send_req(4, REQ_RD_SHARED, 3, a);
  Msg s = b.take(b.out_snp, "SnpShared to the owner");
  b.check(s.peer == 3 && s.op == SNP_SHARED && s.addr == a, "RdShared snoops the owner");
  b.quiet(10);
  b.check(b.out_sp_req.empty(), "no memory read while the owner may hold dirty data");
  b.send_dat(3, DAT_SNP_RSP_DATA, s.tag, a, dirty, FLAG_SHARED);
  b.expect_mem_write(a, dirty, "dirty data written to memory");
  Msg g = b.expect_grant(DAT_DATA_S, 4, 3, a, &dirty, "DataS carries the dirty data");
  b.comp_ack(4, g);
  b.expect_nothing(60, "after RdShared from the owner");
}

void upgrade_by_sharer(Bench& b) {
  // Sharers are now 3 and 4 (the old owner kept S)
  uint64_t a = line_addr(1);
  b.send_req(4, REQ_UPGRADE, 5, a);
  Msg s = b.take(b.out_snp, "SnpInv to the other sharer");
  b.check(s.peer == 3 && s.op == SNP_INV, "Upgrade snoops the other sharer");
  Msg r = b.expect_mreq(MREQ_RD_OWN, a, "Upgrade takes the line from local caches");
  b.send_rsp(3, RSP_SNP, s.tag, a);
  b.memory_read_done(r.tag, make_line(99));
  Msg c = b.take(b.out_rsp, "CompUpgrade");
  b.check(c.op == RSP_COMP_UPGRADE && c.peer == 4 && c.tag == 5, "Upgrade in the vector gets CompUpgrade");
  b.quiet(10);
  b.check(b.out_dat.empty(), "no DataM for an Upgrade in the vector");
  b.comp_ack(4, c);
  b.expect_nothing(60, "after Upgrade");
}

void write_backs(Bench& b) {
  uint64_t a = line_addr(1);
  Line stale = make_line(14), fresh = make_line(15);
  // Socket 3 is no longer the owner: stale, no memory write
  b.send_dat(3, DAT_WRITE_BACK, 21, a, stale);
  Msg w = b.take(b.out_rsp, "WbAck to the stale writer");
  b.check(w.op == RSP_WB_ACK && w.peer == 3 && w.tag == 21 && w.addr == a, "stale WriteBack gets WbAck");
  b.expect_nothing(60, "stale WriteBack writes nothing");
  // Socket 4 owns the line after its Upgrade
  b.send_dat(4, DAT_WRITE_BACK, 22, a, fresh);
  b.expect_mem_write(a, fresh, "owner WriteBack");
  Msg w2 = b.take(b.out_rsp, "WbAck to the owner");
  b.check(w2.op == RSP_WB_ACK && w2.peer == 4 && w2.tag == 22, "owner WriteBack gets WbAck");
  b.expect_nothing(60, "after the owner WriteBack");
}

void consults(Bench& b) {
  uint64_t a = line_addr(1);
  // No remote copy after the write-back
  b.send_con(CON_SHARED, 40, a);
  Msg c = b.take(b.out_sp_rsp, "consult without remote copies");
  b.check(c.op == MRSP_CONSULT_DONE && c.tag == 40 && c.addr == a, "ConsultShared answers done");
  b.expect_nothing(40, "after ConsultShared");

  // Remote owner with dirty data, then a local ownership consult
  uint64_t a2 = line_addr(2);
  Line mem = make_line(16), dirty = make_line(17);
  b.send_req(5, REQ_RD_OWN, 1, a2);
  Msg r = b.expect_mreq(MREQ_RD_OWN, a2, "RdOwn of a second line");
  b.memory_read_done(r.tag, mem);
  Msg g = b.expect_grant(DAT_DATA_M, 5, 1, a2, &mem, "DataM of a second line");
  b.comp_ack(5, g);
  b.quiet(30);
  b.send_con(CON_OWN, 41, a2);
  Msg s = b.take(b.out_snp, "SnpInv for ConsultOwn");
  b.check(s.peer == 5 && s.op == SNP_INV && s.addr == a2, "ConsultOwn invalidates the owner");
  b.quiet(20);
  b.check(b.out_sp_rsp.empty(), "no consult result before the snoop response");
  b.send_dat(5, DAT_SNP_RSP_DATA, s.tag, a2, dirty);
  Msg c2 = b.take(b.out_sp_rsp, "consult result with data");
  b.check(c2.op == MRSP_CONSULT_DATA && c2.tag == 41, "ConsultOwn returns the dirty data");
  for (int beat = 0; beat < 2; beat++) {
    if (!b.wait_for(b.out_sp_dat, "consult data")) return;
    Beat d = b.out_sp_dat.front();
    b.out_sp_dat.pop_front();
    b.check(d.kind == MDAT_CONSULT && d.tag == 41 && d.beat == beat, "consult beat header");
    b.check(memcmp(d.w, &dirty.w[beat * 8], 32) == 0, "consult beat data");
  }
  b.expect_nothing(40, "after ConsultOwn");
}

void line_queue(Bench& b) {
  uint64_t a = line_addr(3);
  Line mem = make_line(18);
  b.send_req(1, REQ_RD_SHARED, 11, a);
  b.send_req(6, REQ_RD_SHARED, 12, a);
  Msg r1 = b.expect_mreq(MREQ_RD_SHARED, a, "first reader");
  b.quiet(30);
  b.check(b.out_sp_req.empty(), "the second reader waits behind the first");
  b.memory_read_done(r1.tag, mem);
  Msg g1 = b.expect_grant(DAT_DATA_S, 1, 11, a, &mem, "first DataS");
  b.quiet(30);
  b.check(b.out_sp_req.empty() && b.out_dat.empty(), "the line is held until CompAck");
  b.comp_ack(1, g1);
  Msg r2 = b.expect_mreq(MREQ_RD_SHARED, a, "second reader after CompAck");
  b.memory_read_done(r2.tag, mem);
  Msg g2 = b.expect_grant(DAT_DATA_S, 6, 12, a, &mem, "second DataS");
  b.comp_ack(6, g2);
  b.expect_nothing(60, "after the line queue");
}

void retry_and_credit(Bench& b) {
  // Socket 7 may hold its 4 reserved entries and the 24 shared ones
  const int limit = 4 + 24;
  std::vector<Msg> reads;
  for (int i = 0; i < limit + 2; i++) b.send_req(7, REQ_RD_SHARED, i, line_addr(100 + i));
  for (int i = 0; i < limit; i++) reads.push_back(b.take(b.out_sp_req, "reads filling the tracker"));
  b.quiet(50);
  int retries = 0;
  while (!b.out_rsp.empty()) {
    Msg m = b.out_rsp.front();
    b.out_rsp.pop_front();
    b.check(m.op == RSP_RETRY && m.peer == 7, "only Retry while the tracker is full");
    b.check(m.tag == limit || m.tag == limit + 1, "Retry goes to the requests past the limit");
    retries++;
  }
  b.check(retries == 2, "two requests retried");
  b.check(b.retries == 2, "two Retry events counted");
  b.check(b.out_sp_req.empty(), "no memory read for a retried request");
  // One completion frees an entry and grants it to socket 7
  Line mem = make_line(19);
  b.memory_read_done(reads[0].tag, mem);
  Msg g = b.expect_grant(DAT_DATA_S, 7, 0, reads[0].addr, &mem, "first full-tracker read");
  b.comp_ack(7, g);
  Msg cg = b.take(b.out_rsp, "CreditGrant");
  b.check(cg.op == RSP_CREDIT_GRANT && cg.peer == 7 && cg.tag == 0, "CreditGrant to the owed socket");
  // The resent request allocates
  b.send_req(7, REQ_RD_SHARED, limit, line_addr(100 + limit));
  Msg r = b.expect_mreq(MREQ_RD_SHARED, line_addr(100 + limit), "resent request allocates");
  reads.push_back(r);
  b.quiet(30);
  b.check(b.out_rsp.empty(), "no further Retry or grant");
  // Drain everything, the second grant comes with the next free
  for (size_t i = 1; i < reads.size(); i++) {
    b.memory_read_done(reads[i].tag, mem);
    Msg d = b.take(b.out_dat, "draining read");
    b.comp_ack(7, d);
  }
  Msg cg2 = b.take(b.out_rsp, "second CreditGrant");
  b.check(cg2.op == RSP_CREDIT_GRANT && cg2.peer == 7, "second CreditGrant");
  b.send_req(7, REQ_RD_SHARED, limit + 1, line_addr(100 + limit + 1));
  Msg r2 = b.expect_mreq(MREQ_RD_SHARED, line_addr(100 + limit + 1), "second resent request");
  b.memory_read_done(r2.tag, mem);
  Msg d2 = b.take(b.out_dat, "last read");
  b.comp_ack(7, d2);
  b.expect_nothing(80, "after retry and credit");
}

void unexpected_message(Bench& b) {
  size_t before = b.errors_seen.size();
  b.send_rsp(1, RSP_COMP_ACK, 33, line_addr(9));
  b.quiet(20);
  b.check(b.errors_seen.size() == before + 1 && b.errors_seen.back().first == 4,
          "CompAck for an idle entry is logged with code 4");
  b.expect_nothing(10, "after the unexpected CompAck");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strcmp(argv[i], "--seed") && i + 1 < argc) seed = strtoull(argv[i + 1], nullptr, 0);
  Bench b(seed);
  for (int i = 1; i < argc; i++)
    if (!strcmp(argv[i], "--maxerr") && i + 1 < argc) b.max_errors = atoi(argv[i + 1]);
  b.backpressure = 25;
  b.reset();
  b.quiet(300);  // directory reset sweep
  b.check(b.top->ht_idle, "idle after reset");

  struct Step {
    const char* name;
    void (*run)(Bench&);
  } steps[] = {
      {"RdShared from memory", read_shared_from_memory},
      {"RdOwn invalidates a sharer", read_own_invalidates_sharer},
      {"RdShared from a dirty owner", read_shared_from_dirty_owner},
      {"Upgrade by a sharer", upgrade_by_sharer},
      {"stale and owner WriteBack", write_backs},
      {"consults", consults},
      {"per-line queue", line_queue},
      {"Retry and CreditGrant", retry_and_credit},
      {"unexpected message", unexpected_message},
  };
  for (auto& s : steps) {
    int before = b.errors;
    s.run(b);
    printf("%-32s %s\n", s.name, b.errors == before ? "ok" : "FAILED");
  }
  b.quiet(50);
  b.check(b.top->ht_idle, "idle at the end");
  printf("seed %lu, %lu cycles, %d checks, %d retries, %d remote reads, %d mismatches\n",
         (unsigned long)seed, (unsigned long)b.cycle, b.checks, b.retries, b.remote_reads, b.errors);
  return b.errors ? 1 : 0;
}
