// Host threads that evaluate the plane's instances side by side
#pragma once

#include <atomic>
#include <condition_variable>
#include <cstdint>
#include <memory>
#include <mutex>
#include <thread>
#include <vector>

namespace glc {

// Every pass runs each item once and returns when all are done. A thread
// takes the items of its own share first (item i belongs to thread i mod the
// thread count, the calling thread being thread 0), then any item that no
// thread has taken yet, so a thread that the machine holds back costs little.
// The items of one pass must touch disjoint state, so the result does not
// depend on the thread count or on which thread ran what.
class EvalPool {
 public:
  using Work = void (*)(void* context, int item);

  explicit EvalPool(int threads);
  ~EvalPool();
  EvalPool(const EvalPool&) = delete;
  EvalPool& operator=(const EvalPool&) = delete;

  int threads() const { return threads_; }
  void run(int items, Work work, void* context);

  // Threads for a plane of the given instances: --threads, else
  // GLC_HARNESS_THREADS, else one per instance up to the usable cores
  static int choose(int requested, int instances);

 private:
  static constexpr int kMaxItems = 64;

  void worker(int index);
  void share(int index, uint64_t pass);
  bool claim(int item, uint64_t pass);

  int threads_;
  std::vector<std::thread> pool_;
  Work work_ = nullptr;
  void* context_ = nullptr;
  std::atomic<int> items_{0};
  alignas(64) std::atomic<uint64_t> pass_{0};
  alignas(64) std::atomic<int> done_{0};
  std::unique_ptr<std::atomic<uint64_t>[]> taken_;  // the last pass that took each item
  std::atomic<bool> stop_{false};
  std::mutex mutex_;
  std::condition_variable start_, finish_;
};

}  // namespace glc
