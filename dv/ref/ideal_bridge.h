// Stand-in for a whole plane of bridges at the socket ports, used to check
// the harness: one atomic directory per line, fixed delays, no links
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "../harness/common.h"

namespace glc {

// The socket-port pins of glc_top, with the same names
struct BridgePins {
  uint8_t s_req_valid = 0, s_req_ready = 0, s_req_op = 0, s_req_tag = 0;
  uint64_t s_req_addr = 0;
  uint8_t s_snp_valid = 0, s_snp_ready = 0, s_snp_op = 0, s_snp_tag = 0;
  uint64_t s_snp_addr = 0;
  uint8_t s_rsp_valid = 0, s_rsp_ready = 0, s_rsp_op = 0, s_rsp_tag = 0;
  uint8_t s_dat0_valid = 0, s_dat0_ready = 0, s_dat0_kind = 0, s_dat0_tag = 0, s_dat0_beat = 0;
  std::array<uint32_t, 8> s_dat0_data{};
  uint8_t s_dat1_valid = 0, s_dat1_ready = 0, s_dat1_kind = 0, s_dat1_tag = 0, s_dat1_beat = 0;
  std::array<uint32_t, 8> s_dat1_data{};
  uint8_t m_req_valid = 0, m_req_ready = 0, m_req_op = 0, m_req_tag = 0;
  uint64_t m_req_addr = 0;
  uint8_t m_snp_valid = 0, m_snp_ready = 0, m_snp_op = 0, m_snp_tag = 0;
  uint64_t m_snp_addr = 0;
  uint8_t m_rsp_valid = 0, m_rsp_ready = 0, m_rsp_op = 0, m_rsp_tag = 0;
  uint8_t m_dat0_valid = 0, m_dat0_ready = 0, m_dat0_kind = 0, m_dat0_tag = 0, m_dat0_beat = 0;
  std::array<uint32_t, 8> m_dat0_data{};
  uint8_t m_dat1_valid = 0, m_dat1_ready = 0, m_dat1_kind = 0, m_dat1_tag = 0, m_dat1_beat = 0;
  std::array<uint32_t, 8> m_dat1_data{};
};

class IdealBridge {
 public:
  IdealBridge(int sockets, int half, uint64_t seed, int delay);
  void drive(int socket, BridgePins& pins, uint64_t cycle);
  void sample(int socket, const BridgePins& pins, uint64_t cycle);
  void advance(uint64_t cycle);
  void reset();

 private:
  struct Txn {
    bool consult = false;
    int op = 0, src = 0, tag = 0;
    uint64_t line = 0;
    int snoopsLeft = 0;
    bool haveData = false;
    LineData data{};
    bool srcWasSharer = false;
    int wbBeats = 0;
    LineData wbData{};
    bool wbWaiting = false;
    int partsLeft = 0;
    int memTag = -1;
    int memBeats = 0;
    bool memDone = false;
    int phase = 0;
    bool evict = false;    // back-invalidation of a directory victim
    int snoopWaiting = -1;  // snoop slot answered without data before these WB beats
  };
  struct Dir {
    int owner = -1;
    unsigned sharers = 0;
    std::deque<std::shared_ptr<Txn>> queue;
  };
  struct Msg {
    uint64_t at;
    int op, tag;
    uint64_t line;
  };
  struct DatMsg {
    uint64_t at;
    int kind, tag;
    LineData data;
    int beat = 0;
  };
  struct Port {
    std::deque<Msg> req, snp, rsp;
    std::deque<DatMsg> dat[2];
    bool ready[4] = {};
    std::map<int, std::shared_ptr<Txn>> snoops;  // snoop slot
    std::map<int, std::shared_ptr<Txn>> mem;     // m_req tag
    std::map<int, std::shared_ptr<Txn>> writeBacks;  // s_req tag
    std::map<int, std::pair<int, LineData>> earlyWb;  // WB beats before the s_req
    std::map<int, std::pair<int, LineData>> snoopData;  // beat mask, data
    std::map<int, std::pair<int, LineData>> memData;
    std::map<int, int> snoopRsp, memRsp;  // answer op
    int nextSlot = 0, nextMemTag = 0;
    std::map<int, std::shared_ptr<Txn>> grants;  // by tag, consult tags offset by 256
  };

  void arrive(std::shared_ptr<Txn> txn);
  void start(std::shared_ptr<Txn> txn);
  void step(std::shared_ptr<Txn> txn);
  void snoop(std::shared_ptr<Txn> txn, int target, int op);
  void memory(std::shared_ptr<Txn> txn, int op);
  void complete(std::shared_ptr<Txn> txn, int op, bool withData);
  void finish(std::shared_ptr<Txn> txn);
  void sendData(int socket, int kind, int tag, const LineData& data);
  void onSnoopAnswer(int socket, int slot);
  void onMemAnswer(int socket, int tag);
  bool place(std::shared_ptr<Txn> txn);
  void release(std::shared_ptr<Txn> txn);

  int sockets_, half_, delay_;
  Rng rng_;
  uint64_t now_ = 0;
  std::vector<Port> ports_;
  std::map<uint64_t, Dir> dir_;
  std::multimap<uint64_t, std::shared_ptr<Txn>> arriving_;

  // Directory capacity: 2,048 sets of 16 ways, set index line bits [11:1]
  std::map<uint64_t, std::vector<uint64_t>> sets_;
  std::multimap<uint64_t, std::shared_ptr<Txn>> retry_;
};

}  // namespace glc
