// Presence vectors against the real holders of each line
#include "presence.h"

#include <algorithm>

namespace glc {

bool PresenceCheck::attach(VerilatedContext& context, int sockets, std::string* error) {
  views_.assign(sockets, DirectoryView());
  for (int i = 0; i < sockets; ++i) {
    if (!views_[i].attach(context, "socket" + std::to_string(i), error)) return false;
  }
  return true;
}

// Holders are the socket-level copies of remote lines in the socket models
// and the pushed copies that the reference model keeps from link traffic
void PresenceCheck::endOfCycle(uint64_t cycle, const std::vector<std::unique_ptr<Socket>>& sockets) {
  if (views_.empty()) return;
  int count = static_cast<int>(sockets.size());

  // Holders of every held line. A socket holds exactly the remote lines of
  // its remoteHeld set, so no other line needs a look.
  held_.clear();
  for (int s = 0; s < count; ++s) {
    for (uint64_t line : sockets[s]->remoteHeld()) held_.push_back({line, 1u << s});
  }
  ref_.forEachPushedCopy([this, count](int s, uint64_t line) {
    if (s < count) held_.push_back({line, 1u << s});
  });
  std::sort(held_.begin(), held_.end());
  lines_.clear();
  for (const auto& entry : held_) {
    if (!lines_.empty() && lines_.back().first == entry.first) {
      lines_.back().second |= entry.second;
    } else {
      lines_.push_back(entry);
    }
  }

  for (const auto& [line, mask] : lines_) {
    int home = homeOf(line);
    if (home >= count) continue;
    unsigned holders = mask & ~(1u << home);
    if (!holders) continue;
    DirEntry entry;
    int ways = views_[home].lookup(line, &entry);
    ++lookups_;
    if (ways > 1) {
      errors_.report(cycle, "directory of socket %d holds line 0x%09llx in %d ways", home,
                     (unsigned long long)line, ways);
    }
    unsigned vector = ways ? entry.vector : 0;
    for (int s = 0; s < count; ++s) {
      if (!((holders >> s) & 1)) continue;
      ++holdersSeen_;
      auto key = std::make_pair(line, s);
      if ((vector >> s) & 1) {
        missingSince_.erase(key);
        continue;
      }
      auto it = missingSince_.find(key);
      if (it == missingSince_.end()) {
        missingSince_[key] = cycle;
      } else if (cycle - it->second == kGrace) {
        ++lateHolders_;
        errors_.report(cycle,
                       "line 0x%09llx: socket %d has held a %s copy for %llu cycles while the directory of socket "
                       "%d %s",
                       (unsigned long long)line, s, ref_.pushedCopy(s, line) ? "pushed" : "cached",
                       (unsigned long long)kGrace, home,
                       ways ? "leaves it out of the presence vector" : "has no entry for the line");
      }
    }
  }
  // Pairs whose holder has gone are forgotten
  for (auto it = missingSince_.begin(); it != missingSince_.end();) {
    uint64_t line = it->first.first;
    int s = it->first.second;
    auto found = std::lower_bound(lines_.begin(), lines_.end(), std::make_pair(line, 0u));
    bool held = found != lines_.end() && found->first == line && ((found->second >> s) & 1);
    it = held ? std::next(it) : missingSince_.erase(it);
  }
}

}  // namespace glc
