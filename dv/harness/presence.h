// Presence vectors against the real holders of each line
#pragma once

#include <map>
#include <memory>
#include <vector>

#include "../ref/ref_model.h"
#include "directory.h"
#include "socket.h"

namespace glc {

class PresenceCheck {
 public:
  // A holder may be missing from the vector only while a transaction on the
  // line is rewriting it, which ends with the holder's snoop answer. A
  // holder missing for longer than this is reported.
  static constexpr uint64_t kGrace = 2000;

  PresenceCheck(Errors& errors, RefModel& ref) : errors_(errors), ref_(ref) {}
  bool attach(VerilatedContext& context, int sockets, std::string* error);
  void endOfCycle(uint64_t cycle, const std::vector<std::unique_ptr<Socket>>& sockets);
  void reset() { missingSince_.clear(); }
  uint64_t lookups() const { return lookups_; }
  uint64_t holdersSeen() const { return holdersSeen_; }
  uint64_t lateHolders() const { return lateHolders_; }

 private:
  Errors& errors_;
  RefModel& ref_;
  std::vector<DirectoryView> views_;
  std::map<std::pair<uint64_t, int>, uint64_t> missingSince_;
  std::vector<std::pair<uint64_t, unsigned>> held_, lines_;  // line and its holders
  uint64_t lookups_ = 0, holdersSeen_ = 0, lateHolders_ = 0;
};

}  // namespace glc
