// Transaction-level model of the cross-socket protocol, as seen at the socket ports
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <unordered_map>

#include "../harness/common.h"

namespace glc {

enum class SocketState { Invalid, Shared, Modified };

class RefModel {
 public:
  RefModel(int sockets, int half, Errors& errors);

  void setMemory(uint64_t line, uint64_t stamp) { latest_[line] = stamp; }
  void planeReset(const std::function<uint64_t(uint64_t)>& memoryStamp);
  uint64_t latest(uint64_t line) const;
  SocketState state(int socket, uint64_t line) const;

  // Core accesses
  void coreWrite(uint64_t cycle, int socket, uint64_t line, uint64_t stamp);
  void coreRead(uint64_t cycle, int socket, uint64_t line, uint64_t stamp);

  // Requests on s_req and their completions on m_rsp and m_dat
  int predictRequest(int socket, int op, uint64_t line) const;
  void requestIssued(uint64_t cycle, int socket, int tag, int op, uint64_t line);
  void requestCompleted(uint64_t cycle, int socket, int tag, int op, bool hasData, uint64_t stamp,
                        bool dataGood);

  // Consults on s_snp and their results
  void consultIssued(uint64_t cycle, int socket, int tag, int op, uint64_t line);
  void consultCompleted(uint64_t cycle, int socket, int tag, int op, bool hasData, uint64_t stamp,
                        bool dataGood);

  // Bridge-initiated traffic at a socket
  void snoopSeen(uint64_t cycle, int socket, int op, uint64_t line);
  void snoopAnswered(uint64_t cycle, int socket, uint64_t line, int rspOp);
  void memRequestSeen(uint64_t cycle, int socket, int op, uint64_t line);
  void memoryWritten(uint64_t cycle, int socket, uint64_t line, uint64_t stamp, bool dataGood);

  // A shared copy left the socket without a message
  void silentDrop(int socket, uint64_t line);

  int outstanding() const { return static_cast<int>(requests_.size() + consults_.size()); }
  uint64_t completions(int op) const { return completions_[op & 7]; }

 private:
  struct Pending {
    int op;
    uint64_t line;
    uint64_t issued;
  };
  struct LineState {
    SocketState holder[kMaxSockets] = {};
    // The newest data is held by the bridge (a snoop or write-back returned
    // it) and has reached neither memory nor a new owner.
    bool bridgeDirty = false;
  };

  bool mapped(uint64_t line) const;
  LineState& line(uint64_t addr) { return lines_[addr]; }

  int sockets_;
  int half_;
  Errors& errors_;
  std::unordered_map<uint64_t, uint64_t> latest_;
  std::unordered_map<uint64_t, LineState> lines_;
  std::map<std::pair<int, int>, Pending> requests_;
  std::map<std::pair<int, int>, Pending> consults_;
  uint64_t completions_[8] = {};
};

}  // namespace glc
