// Host threads that evaluate the plane's instances side by side
#include "pool.h"

#include <sched.h>

#include <algorithm>
#include <chrono>
#include <cstdlib>

#if defined(__x86_64__) || defined(__i386__)
#include <immintrin.h>
#define GLC_PAUSE() _mm_pause()
#else
#define GLC_PAUSE() std::this_thread::yield()
#endif

namespace glc {

namespace {

// A pass of the plane's evaluations comes every few hundred microseconds,
// so a waiting thread spins that long before it sleeps. Sleeping at once
// costs a wake-up on every pass, and spinning on would hold a core that a
// loaded machine needs elsewhere.
constexpr auto kSpin = std::chrono::microseconds(400);

template <class Ready>
bool spinUntil(Ready ready) {
  auto start = std::chrono::steady_clock::now();
  for (;;) {
    for (int i = 0; i < 64; ++i) {
      if (ready()) return true;
      GLC_PAUSE();
    }
    if (std::chrono::steady_clock::now() - start > kSpin) return ready();
  }
}

int usableCores() {
  cpu_set_t set;
  if (sched_getaffinity(0, sizeof set, &set) == 0) return std::max(1, CPU_COUNT(&set));
  return std::max(1u, std::thread::hardware_concurrency());
}

}  // namespace

int EvalPool::choose(int requested, int instances) {
  int threads = requested;
  if (threads <= 0) {
    const char* text = std::getenv("GLC_HARNESS_THREADS");
    if (text && *text) threads = std::atoi(text);
  }
  if (threads <= 0) threads = usableCores();
  return std::max(1, std::min(threads, instances));
}

EvalPool::EvalPool(int threads) : threads_(std::max(1, threads)), taken_(new std::atomic<uint64_t>[kMaxItems]) {
  for (int i = 0; i < kMaxItems; ++i) taken_[i].store(0);
  for (int i = 1; i < threads_; ++i) pool_.emplace_back(&EvalPool::worker, this, i);
}

EvalPool::~EvalPool() {
  {
    std::lock_guard<std::mutex> lock(mutex_);
    stop_.store(true);
    pass_.fetch_add(1, std::memory_order_release);
  }
  start_.notify_all();
  for (std::thread& thread : pool_) thread.join();
}

// Passes only grow, so a thread that wakes after its pass has ended finds
// every item taken by a later pass and takes none
bool EvalPool::claim(int item, uint64_t pass) {
  uint64_t last = taken_[item].load(std::memory_order_relaxed);
  return last < pass && taken_[item].compare_exchange_strong(last, pass, std::memory_order_acq_rel);
}

void EvalPool::share(int index, uint64_t pass) {
  int items = items_.load(std::memory_order_relaxed);
  for (int round = 0; round < 2; ++round) {
    for (int item = 0; item < items; ++item) {
      bool own = item % threads_ == index;
      if (own != (round == 0) || !claim(item, pass)) continue;
      work_(context_, item);
      if (done_.fetch_add(1, std::memory_order_acq_rel) + 1 == items) {
        std::lock_guard<std::mutex> lock(mutex_);
        finish_.notify_one();
      }
    }
  }
}

void EvalPool::run(int items, Work work, void* context) {
  if (threads_ == 1 || items <= 1 || items > kMaxItems) {
    for (int item = 0; item < items; ++item) work(context, item);
    return;
  }
  work_ = work;
  context_ = context;
  items_.store(items, std::memory_order_relaxed);
  done_.store(0, std::memory_order_relaxed);
  uint64_t pass;
  {
    std::lock_guard<std::mutex> lock(mutex_);
    pass = pass_.fetch_add(1, std::memory_order_release) + 1;
  }
  start_.notify_all();
  share(0, pass);

  auto finished = [this, items] { return done_.load(std::memory_order_acquire) == items; };
  if (spinUntil(finished)) return;
  std::unique_lock<std::mutex> lock(mutex_);
  finish_.wait(lock, finished);
}

void EvalPool::worker(int index) {
  uint64_t seen = 0;
  for (;;) {
    auto started = [this, seen] { return pass_.load(std::memory_order_acquire) != seen; };
    if (!spinUntil(started)) {
      std::unique_lock<std::mutex> lock(mutex_);
      start_.wait(lock, started);
    }
    seen = pass_.load(std::memory_order_acquire);
    if (stop_.load()) return;
    share(index, seen);
  }
}

}  // namespace glc
