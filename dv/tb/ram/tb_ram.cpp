// RAM wrappers against a reference array, with and without the macro models

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <vector>

#include "Vtb_ram_top.h"
#include "verilated.h"
#include "../../coverage/write_coverage.h"

namespace {

const int kSlotWords = 20;  // 640 bits per instance on the test bus

struct Size {
  int depth, width, kind;  // kind: expected macro, -1 for flops
};

// Expected macro kinds follow the wrapper's rule: fewest stored bits with
// 8,192 bits charged per macro. Single-port kinds: 0 2048x39, 1 256x256,
// 2 64x256, 3 256x32, 4 256x34, 5 128x64, 6 64x21, 7 64x25, 8 64x28.
// Register-file kinds: 0 128x64, 1 64x64, 2 32x46.
const Size kSp[] = {{512, 624, 1}, {64, 624, 2}, {64, 256, 2}, {64, 512, 2}, {200, 100, 4}, {16, 32, -1}};
const Size kTp[] = {{128, 320, 0}, {32, 320, 1}, {100, 70, 0}, {8, 16, -1}};
const int kNumSp = 6;
const int kNumTp = 4;

using Row = std::vector<uint32_t>;

struct Ref {
  Size size;
  std::vector<Row> mem;
  std::vector<bool> written;
  Row last;
  bool have_last = false;
  explicit Ref(Size s) : size(s), mem(s.depth, Row(kSlotWords, 0)), written(s.depth, false), last(kSlotWords, 0) {}
};

Row masked(const Row& data, int width) {
  Row r(kSlotWords, 0);
  for (int i = 0; i < kSlotWords; i++) {
    int lo = 32 * i;
    if (lo >= width) break;
    uint32_t m = width - lo >= 32 ? 0xffffffffu : ((1u << (width - lo)) - 1);
    r[i] = data[i] & m;
  }
  return r;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  uint64_t seed = 1;
  uint64_t cycles = 40000;
  int max_failures = 0;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[i + 1], nullptr, 0);
    if (!std::strcmp(argv[i], "--maxerr") && i + 1 < argc) max_failures = std::atoi(argv[i + 1]);
  }
  std::mt19937_64 rng(seed);
  auto top = std::make_unique<Vtb_ram_top>(ctx.get());

#ifdef TB_MACROS
  const bool macros = true;
#else
  const bool macros = false;
#endif
  std::printf("RAM wrappers, seed %" PRIu64 ", %s\n", seed, macros ? "macro models" : "behavioral arrays");

  std::vector<Ref> sp, tp;
  for (int k = 0; k < kNumSp; k++) sp.emplace_back(kSp[k]);
  for (int k = 0; k < kNumTp; k++) tp.emplace_back(kTp[k]);

  int failures = 0;
  uint64_t reads = 0, writes = 0, same_address = 0;
  auto fail = [&](const char* what, int k, uint64_t c) {
    if (failures < 10) std::printf("ERROR cycle %" PRIu64 ": %s instance %d read data differs\n", c, what, k);
    failures++;
    if (max_failures && failures >= max_failures) {
      std::printf("FAIL: stopped at %d failures\n", failures);
      std::exit(1);
    }
  };

  // Mapping
  top->clk = 0;
  top->eval();
  for (int k = 0; k < kNumSp; k++) {
    int kind = static_cast<int>((static_cast<uint64_t>(top->sp_kind) >> (8 * k)) & 0xff);
    int want = macros && kSp[k].kind >= 0 ? kSp[k].kind : 0xff;
    std::printf("1RW  %4d x %3d: %s %d\n", kSp[k].depth, kSp[k].width, kind == 0xff ? "flops" : "macro kind", kind);
    if (kind != want) {
      std::printf("ERROR 1RW instance %d maps to kind %d, expected %d\n", k, kind, want);
      failures++;
    }
  }
  for (int k = 0; k < kNumTp; k++) {
    int kind = static_cast<int>((static_cast<uint64_t>(top->tp_kind) >> (8 * k)) & 0xff);
    int want = macros && kTp[k].kind >= 0 ? kTp[k].kind : 0xff;
    std::printf("1R1W %4d x %3d: %s %d\n", kTp[k].depth, kTp[k].width, kind == 0xff ? "flops" : "macro kind", kind);
    if (kind != want) {
      std::printf("ERROR 1R1W instance %d maps to kind %d, expected %d\n", k, kind, want);
      failures++;
    }
  }

  for (uint64_t c = 0; c < cycles; c++) {
    Row wdata(kSlotWords);
    for (auto& w : wdata) w = static_cast<uint32_t>(rng());
    for (int i = 0; i < kSlotWords; i++) top->wdata[i] = wdata[i];
    uint32_t sp_ce = 0, sp_we = 0, tp_we = 0, tp_re = 0;
    std::vector<int> sp_addr(kNumSp), tp_waddr(kNumTp), tp_raddr(kNumTp);
    for (int k = 0; k < kNumSp; k++) {
      // Early on mostly writes, so that later reads find data
      bool ce = rng() % 10 < 7;
      bool we = rng() % 100 < (c < 4000 ? 80 : 40);
      sp_addr[k] = static_cast<int>(rng() % sp[k].size.depth);
      sp_ce |= ce << k;
      sp_we |= we << k;
    }
    for (int k = 0; k < kNumTp; k++) {
      tp_waddr[k] = static_cast<int>(rng() % tp[k].size.depth);
      tp_raddr[k] = rng() % 4 == 0 ? tp_waddr[k] : static_cast<int>(rng() % tp[k].size.depth);
      tp_we |= (rng() % 10 < 6) << k;
      tp_re |= (rng() % 10 < 6) << k;
    }
    top->sp_ce = sp_ce;
    top->sp_we = sp_we;
    top->tp_we = tp_we;
    top->tp_re = tp_re;
    uint64_t wa = 0, ra = 0;
    uint32_t a[3] = {0, 0, 0};
    for (int k = 0; k < kNumSp; k++)
      for (int b = 0; b < 11; b++)
        if ((sp_addr[k] >> b) & 1) a[(11 * k + b) / 32] |= 1u << ((11 * k + b) % 32);
    for (int k = 0; k < kNumTp; k++) {
      wa |= static_cast<uint64_t>(tp_waddr[k]) << (11 * k);
      ra |= static_cast<uint64_t>(tp_raddr[k]) << (11 * k);
    }
    for (int i = 0; i < 3; i++) top->sp_addr[i] = a[i];
    top->tp_waddr = wa;
    top->tp_raddr = ra;
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();

    // Reference: reads see the array before this edge's write
    for (int k = 0; k < kNumSp; k++) {
      Ref& r = sp[k];
      if (!((sp_ce >> k) & 1)) continue;
      if ((sp_we >> k) & 1) {
        r.mem[sp_addr[k]] = masked(wdata, r.size.width);
        r.written[sp_addr[k]] = true;
        writes++;
      } else {
        // A read of a never written word is random data and is not compared
        r.last = r.mem[sp_addr[k]];
        r.have_last = r.written[sp_addr[k]];
        reads++;
      }
    }
    for (int k = 0; k < kNumTp; k++) {
      Ref& r = tp[k];
      if ((tp_re >> k) & 1) {
        r.last = r.mem[tp_raddr[k]];
        r.have_last = r.written[tp_raddr[k]];
        reads++;
        if (((tp_we >> k) & 1) && tp_raddr[k] == tp_waddr[k]) same_address++;
      }
      if ((tp_we >> k) & 1) {
        r.mem[tp_waddr[k]] = masked(wdata, r.size.width);
        r.written[tp_waddr[k]] = true;
        writes++;
      }
    }

    // Read data holds from one read to the next
    for (int k = 0; k < kNumSp; k++) {
      if (!sp[k].have_last) continue;
      for (int i = 0; i < kSlotWords; i++)
        if (top->sp_rdata[k * kSlotWords + i] != sp[k].last[i]) {
          fail("1RW", k, c);
          break;
        }
    }
    for (int k = 0; k < kNumTp; k++) {
      if (!tp[k].have_last) continue;
      for (int i = 0; i < kSlotWords; i++)
        if (top->tp_rdata[k * kSlotWords + i] != tp[k].last[i]) {
          fail("1R1W", k, c);
          break;
        }
    }
    ctx->timeInc(1);
  }

  std::printf("%" PRIu64 " cycles, %" PRIu64 " reads, %" PRIu64 " writes, %" PRIu64
              " reads of the address written in the same cycle\n",
              cycles, reads, writes, same_address);
  std::printf("%s: %d failures\n", failures ? "FAIL" : "PASS", failures);
  glc::writeCoverage(ctx.get());
  top->final();
  return failures ? 1 : 0;
}
