// One plane: bridge instances, their sockets and the PHYs between them
#pragma once

#include <array>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "../ref/ref_model.h"
#include "Vglc_top.h"
#include "common.h"
#include "enables.h"
#include "fcover.h"
#include "monitors.h"
#include "phy.h"
#include "pool.h"
#include "presence.h"
#include "socket.h"
#include "tracker_ports.h"
#include "verilated.h"

namespace glc {

// Reset value of HT_SHARED at the build's size
#ifdef GLC_PNR_SIZE
constexpr int kHomeSharedReset = 24;
#else
constexpr int kHomeSharedReset = 208;
#endif

// A build on a netlist sees only the ports, so the checks that read signals
// inside the design (clock enables, tracker entries, directory contents and
// the bound assertions) are off there
#ifdef GLC_NETLIST
constexpr bool kSeesInside = false;
#else
constexpr bool kSeesInside = true;
#endif

struct PlaneConfig {
  int sockets = 2;
  int phyLatency = 24;
  double ber = 0;
  uint64_t seed = 1;
  int failSocket = -1;
  int failLink = -1;
  uint64_t txnBound = 0;  // from transactionBound unless the run names one
  SocketConfig socket;
  bool push = true;  // CTRL.PUSH_EN as firmware leaves it
  bool standIn = false;  // socket models against the stand-in bridge, no RTL
  double forceDataSecond = 0;   // chance of a forced bit error on a DAT flit with POS 1
  uint64_t trackerTimeout = 0;  // written to TRK_TIMEOUT at set-up when nonzero
  int homeShared = kHomeSharedReset;  // HT_SHARED as the scenario leaves it
  int homeReserve = 4;          // HT_RSV.SOCK as the scenario leaves it
  bool testMode = false;        // the test_mode input of every instance
  int threads = 0;              // host threads for the instances, 0 for the default
  // In every reset cycle the sockets offer on every s_* channel and take
  // every m_* channel, so that a port that is not held in reset transfers
  bool offerInReset = false;
};

// The transaction bound of the specification's "Failed link" section,
// computed from the plane's figures and the workload's
struct TransactionBound {
  int hops = 0;            // longest path, two more with a failed link
  uint64_t message = 0;    // one message from port to port, uncontended
  uint64_t hold = 0;       // one transaction holding its line at the home
  uint64_t line = 0;       // the transactions ahead on the line and its own
  uint64_t retry = 0;      // Retry, CreditGrant and the resent request
  uint64_t entry = 0;      // waiting for a freed home tracker entry after Retry
  uint64_t load = 0;       // every flit that outstanding transactions can put ahead on one link
  uint64_t replays = 0;    // replays budgeted on the path at the bit error rate
  uint64_t replay = 0;     // cycles for those replays
  uint64_t total = 0;
};
TransactionBound transactionBound(const PlaneConfig& config);

// Link counters of one transmit lane, kept by the harness since the last reset
struct LaneErrors {
  uint64_t payload = 0;         // payload flits on the wire, replays included
  uint64_t corrupted = 0;       // flits that arrived with a bad CRC
  uint64_t corruptedUp = 0;     // of those, after the first good payload flit arrived
  uint64_t payloadHit = 0;      // corrupted payload flits
  uint64_t dataSecondHit = 0;   // corrupted second flits of data packets
  uint64_t forced = 0;          // second flits given a forced error
  uint64_t payloadAfterCut = 0; // payload flits sent into a cut cable
  bool goodPayloadSeen = false;
};

// Input buffer of the partner router as the sender sees it through the
// credit counts that come back: flits sent on each VC less flits freed
struct LaneBuffer {
  int occupancy[8] = {};
  uint32_t freed[8] = {};
  int peakTotal = 0;
  int peakShared = 0;
  uint64_t cyclesShared = 0;    // cycles with the shared part at least nearly full
};

struct LinkDownEvent {
  int socket = 0;
  int link = 0;
  uint64_t cycle = 0;
  bool irq = false;
  uint32_t status = 0, irqStatus = 0, errInfo = 0;
  uint64_t errAddr = 0;
};

// Pin values of one instance in the first cycle after reset
struct FirstCycle {
  bool seen = false;
  bool sReq = false, sSnp = false, sRsp = false, sDat0 = false, sDat1 = false, apb = false;
  bool mReadyHigh = false;
  bool mValid = false;
};

// Register offsets used by the harness
enum Register : uint32_t {
  kRegId = 0x000,
  kRegStrap = 0x004,
  kRegCtrl = 0x008,
  kRegStatus = 0x00c,
  kRegLinkEn = 0x010,
  kRegLinkFailed = 0x014,
  kRegHtRsv = 0x018,
  kRegHtShared = 0x01c,
  kRegTrkTimeout = 0x020,
  kRegReplayTimeout = 0x024,
  kRegReplayLimit = 0x028,
  kRegStbyIdle = 0x02c,
  kRegPushCfg = 0x030,
  kRegPushDelayMin = 0x034,
  kRegPushDelayMax = 0x038,
  kRegPushDelayStep = 0x03c,
  kRegErrInfo = 0x040,
  kRegErrAddrLo = 0x044,
  kRegErrAddrHi = 0x048,
  kRegIrqStatus = 0x050,
  kRegPmCfg = 0x058,
  kRegPmIdle = 0x05c,
  kRegPmStatus = 0x064,
  kRegRouteOwn = 0x080,  // set 0, set 1 at +4, neighbor k at 0x088 + 8k
  kRegLinkTxPayload = 0x100,  // link k at +0x20k, as every link counter below
  kRegLinkRxPayload = 0x108,
  kRegLinkCrcErr = 0x10c,
  kRegLinkReplay = 0x110,
  kRegLinkStandby = 0x114,
  kRegHtRetry = 0x160,
  kRegHtRemoteRead = 0x164,
  kRegPushIssued = 0x168,
  kRegPushUsed = 0x16c,
  kRegPushUnread = 0x170,
  kRegPushDropped = 0x174,
  kRegCycles = 0x178,
  kRegPushArmLost = 0x17c,
  kRegUnitEn = 0x180,
};
constexpr uint32_t kIdValue = 0x474c4302;
constexpr uint32_t kCtrlQuiesce = 0x1, kCtrlPushEn = 0x2, kCtrlCntClear = 0x100;

// Event counters of one instance, read over APB
struct InstanceCounters {
  uint64_t pushIssued = 0, pushUsed = 0, pushUnread = 0, pushDropped = 0, pushArmLost = 0, remoteReads = 0;
  uint64_t txPayload[kLinks] = {};
};

// Plane totals of the counters above, with the harness's own counts
struct PushFigures {
  bool read = false;
  uint64_t issued = 0, used = 0, unread = 0, dropped = 0, armLost = 0, remoteReads = 0, linkFlits = 0;
  uint64_t left() const { return issued >= used + unread ? issued - used - unread : 0; }

  // Per instance, for the bounds that hold at each home
  uint64_t homeIssued[kMaxSockets] = {};
  uint64_t homeArmLost[kMaxSockets] = {};
  uint64_t homeRemoteReads[kMaxSockets] = {};
};

// Clock enables of the power manager, in the order of the UNITn_EN counters
constexpr int kUnitCounters = kEnableCount;
constexpr int kGatedUnits = 9;
constexpr int kUnitLink0 = 5;
// Tracker entry banks: HT banks 0 to 3, then RT banks 0 to 3
constexpr int kUnitBank0 = 9;
constexpr int kTrackerBanks = 8;
constexpr int kHtEntries = 256;
const char* unitName(int unit);

// Error codes of the error log
enum ErrorCode { kErrHtTimeout = 6, kErrRtTimeout = 7, kErrReplayLimit = 8, kErrInitFail = 9, kErrPhyAsleep = 10 };

// Answers driven onto the socket inputs in the first cycle after reset,
// beside the socket model, for idle snoop slots
struct ResetPoke {
  bool rsp = false;
  int rspOp = 0, rspTag = 0;
  bool dat[2] = {false, false};
  int datKind[2] = {0, 0}, datTag[2] = {0, 0}, datBeat[2] = {0, 0};
  bool mReady = false;
  uint64_t acceptedAt = 0;
};

// Credit rule of the router input buffers (the specification's figures)
constexpr int kBufferFlits = 128;
constexpr int kVcReserve = 2;
constexpr int kSharedPool = kBufferFlits - 8 * kVcReserve;
constexpr int kSharedFull = kSharedPool - 2;  // full to within one data packet

// Figures of the specification that the transaction bound is built from
constexpr uint64_t kHopCycles = 4;        // pass-through hop, phy_rx_flit to phy_tx_flit
constexpr uint64_t kEndCycles = 6;        // socket port to the first link flit, and back
constexpr uint64_t kReplayTimeout = 256;  // REPLAY_TIMEOUT after reset
constexpr uint64_t kReplayFlits = 128;    // replay buffer

struct ApbResult {
  bool done = false;
  bool error = false;
  uint32_t data = 0;
};

class Plane {
 public:
  explicit Plane(const PlaneConfig& config, Errors& errors);
  ~Plane();

  void tick();
  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) tick();
  }
  void reset(int cycles);
  bool declareFailedLink();

  uint64_t cycle() const { return cycle_; }
  int threads() const { return pool_ ? pool_->threads() : 1; }
  int sockets() const { return config_.sockets; }
  int dimension() const { return dim_; }
  const PlaneConfig& config() const { return config_; }
  Socket& socket(int i) { return *sockets_[i]; }
  Vglc_top& top(int i) { return *tops_[i]; }
  VerilatedContext& context() { return *context_; }
  RefModel& ref() { return ref_; }
  Errors& errors() { return errors_; }
  bool quiet() const;
  uint64_t lastActivity() const;

  ApbResult apb(int instance, bool write, uint32_t addr, uint32_t data, uint32_t strobe = 0xf);

  using FlitHook = std::function<void(int socket, int link, bool transmit, const Flit& flit)>;
  void onFlit(FlitHook hook) { hooks_.push_back(std::move(hook)); }
  // Called every cycle outside reset, after the inputs are driven and before the clock edge
  void onSample(std::function<void()> hook) { sampleHooks_.push_back(std::move(hook)); }
  void measure(bool on) { measuring_ = on; }
  uint64_t retries() const { return retries_; }
  uint64_t creditGrants() const { return creditGrants_; }
  uint64_t pushesIssued() const { return pushesIssued_; }
  void setPush(bool on);
  bool pushEnabled() const { return config_.push; }
  void clearCounters();
  InstanceCounters readCounters(int instance);
  const PushFigures& figures() const { return figures_; }
  PhyLane& lane(int socket, int link) { return lanes_[socket][link]; }
  PhyEnd& phyEnd(int socket, int link) { return ends_[socket][link]; }
  bool linkUsed(int socket, int link) const;
  double utilization(int socket, int link) const;

  void finalChecks();
  void report(bool power);
  void reportCoverage() const { coverage_.report(); }
  const TrackerPorts& trackerPorts() const { return trackerPorts_; }

  // Power: clock enables as the harness sees them, standby at the PHYs
  uint64_t unitEnables(int i, uint64_t* raw = nullptr) const;
  uint64_t enablesSeen(int i) const { return lastEnables_.empty() ? 0 : lastEnables_[i]; }
  int htBusy(int i) const;
  bool unitCounted(int unit) const;
  bool linkAsleep(int i, int k) const;
  bool allLinksAsleep() const;
  bool anyLinkWaking() const;
  void powerWindow(uint64_t start, uint64_t end);
  double windowDuty(int i, int unit) const;
  double instanceDuty(int i) const;
  bool checkUnitCounters(int i, uint32_t* values = nullptr);
  // Cycles since reset in which an enable was seen high
  uint64_t enabledCycles(int i, int unit) const { return enSeen_[i][unit]; }
  // The HT allocation rule under light load: with fewer than 15 entries busy
  // and no Retry, nothing is allocated above bank 0. Returns the instances
  // the rule applied to.
  int checkLightHtBanks(const char* who);
  // Under heavy load: every RT bank that holds socket tags was clocked, and
  // an HT that had more than 64b entries busy at once clocked a bank of b or
  // above
  void checkHeavyBanks(const char* who);

  // Enable window: every UNITn_EN counter of every instance read at the
  // start and at the end, each read and each difference against the
  // enables seen in between. The end returns the cycles each enable was
  // seen high between the two reads of its counter.
  using EnableCounts = std::array<uint64_t, kUnitCounters>;
  void enableWindowBegin();
  bool enableWindowEnd(std::vector<EnableCounts>* counts = nullptr, std::vector<EnableCounts>* cycles = nullptr);
  uint64_t resets() const { return resets_; }
  // Bank slack: a tracker bank enable that is high must see a busy entry in
  // its bank from the cycle before to kBankSlack cycles after. Off while
  // quiesce or PM_CFG.GATE_EN 0 can hold a bank open with nothing busy.
  static constexpr int kBankSlack = 8;
  void checkBankSlack(bool on) { bankSlack_ = on; }

  // Firmware and error service between cycles: interrupts and links that
  // went down, read over APB. Returns true when a fatal link error was seen.
  bool service();
  // Error-log interrupts that the scenario causes on purpose, by socket, unit
  // and code. service() fails the run on any other, apart from the link
  // codes that it judges itself. A tracker timeout fails the run unless it
  // is expected here.
  void expectError(int socket, int unit, int code) { expectedErrors_.insert({socket, unit, code}); }
  void clearExpectedErrors() { expectedErrors_.clear(); }
  const std::vector<LinkDownEvent>& linkDowns() const { return linkDowns_; }
  void cutLink(int socket, int link);
  bool linkCut(int socket, int link) const;
  void pokeAfterReset(int instance, const ResetPoke& poke) { pokes_[instance] = poke; }
  bool pokesPending() const;
  const FirstCycle& firstCycle(int instance) const { return first_[instance]; }
  const LaneErrors& laneErrors(int socket, int link) const { return laneErrors_[socket][link]; }
  const LaneBuffer& laneBuffer(int socket, int link) const { return buffers_[socket][link]; }
  void listStuck();

  static uint32_t routeWord(int owner, int set, int sockets, int failSocket, int failLink);

 private:
  struct ApbPort {
    bool active = false;
    bool access = false;
    bool write = false;
    uint32_t addr = 0, data = 0, strobe = 0;
    ApbResult result;
  };

  void tickStandIn();
  void evalAll(bool clock);
  void drivePhy(int i);
  void samplePhy(int i, bool inReset);
  void checkResetOutputs(int i);
  void offerInReset(int i);
  void noteReceived(int i, int k, const Flit& flit);
  void noteSent(int i, const Flit& flit);
  static uint64_t routeFree(const Flit& flit);
  bool passedBack(int i, const Flit& flit);
  void checkCounters();
  uint32_t ctrlWord(uint32_t extra) const { return (config_.push ? kCtrlPushEn : 0) | extra; }
  void watchCredits(int i, int k, const Flit& flit);
  void drivePokes(int i);
  void samplePokes(int i);
  void reportLinks();
  void reportPower(bool power);

  PlaneConfig config_;
  int dim_;
  Errors& errors_;
  std::unique_ptr<VerilatedContext> context_;
  std::vector<std::unique_ptr<Vglc_top>> tops_;
  std::unique_ptr<EvalPool> pool_;
  uint8_t clockLevel_ = 0;
  RefModel ref_;
  PlaneChecks checks_;
  std::vector<std::unique_ptr<Socket>> sockets_;
  std::vector<std::vector<PhyLane>> lanes_;  // transmit lane of [socket][link]
  std::vector<std::vector<PhyEnd>> ends_;
  std::vector<std::vector<WakeWire>> wires_;
  std::vector<ApbPort> apb_;
  std::unique_ptr<IdealBridge> standIn_;
  std::vector<BridgePins> pins_;
  std::vector<FlitHook> hooks_;
  std::vector<std::function<void()>> sampleHooks_;
  uint64_t cycle_ = 0;
  int resetLeft_ = 0;
  int resetEdges_ = 0;
  bool powerUp_ = false;  // the reset that starts before the first clock edge
  std::vector<bool> resetReported_;
  bool measuring_ = false;
  uint64_t retries_ = 0, creditGrants_ = 0, pushesIssued_ = 0, dataSent_ = 0;
  PresenceCheck presence_;
  FunctionalCoverage coverage_;
  TrackerPorts trackerPorts_;
  std::map<std::array<int, 4>, Flit> pushHalves_;  // first PushData flit by receiver, link, source, tag
  std::vector<std::map<uint64_t, int>> bounced_;  // own flits back from a detour, by socket and route-free header
  uint64_t passedBack_ = 0;
  std::vector<std::array<uint64_t, kLinks>> txPayload_;  // since the last counter clear
  PushFigures figures_;
  uint64_t lastLinkActivity_ = 0;

  // Enabled cycles per unit since the end of the last reset, kept for the
  // last four cycles so that a counter read can be matched to its cycle
  std::vector<std::array<uint64_t, kUnitCounters>> enSeen_;
  std::vector<uint64_t> bankBefore_;
  std::vector<std::array<std::array<uint64_t, kUnitCounters>, 4>> enRing_;
  std::vector<std::array<uint64_t, kUnitCounters>> enWindow_;
  std::vector<int> htBusyMost_;  // most HT entries valid at once since reset
  uint64_t windowStart_ = 0, windowEnd_ = 0;

  // Enabled cycles per unit over the whole run, for the enable windows
  struct CounterRead {
    bool done = false;
    uint32_t value = 0;
    uint64_t total = 0, cycle = 0;
  };
  CounterRead readUnitCounter(int i, int row);
  std::vector<EnableProbe> probes_;
  std::vector<uint64_t> lastEnables_;  // enables of the last cycle run
  std::vector<uint64_t> busyBefore_;    // banks with a busy entry in the last cycle run
  std::vector<bool> bankReported_;
  bool bankSlack_ = false;
  std::vector<std::array<uint64_t, 16>> rawRing_, busyRing_;  // by cycle modulo 16
  std::vector<bool> slackReported_;
  std::vector<std::array<uint64_t, kUnitCounters>> enTotal_;
  std::vector<std::array<std::array<uint64_t, kUnitCounters>, 4>> totalRing_;
  std::vector<std::array<CounterRead, kUnitCounters>> windowReads_;
  uint64_t resets_ = 0, clears_ = 0, windowResets_ = 0, windowClears_ = 0;
  bool windowOpen_ = false;

  Rng forceRng_;
  std::vector<std::vector<LaneErrors>> laneErrors_;
  std::vector<std::vector<LaneBuffer>> buffers_;
  std::vector<std::vector<std::vector<Flit>>> shadow_;  // flit as sent, by lane and PHY slot
  std::vector<std::vector<bool>> cut_;
  std::vector<std::vector<bool>> txSeen_, txDown_, awakeBefore_, awakeTwoBefore_;
  std::vector<bool> irqLevel_;
  std::vector<int> irqPending_;
  std::vector<LinkDownEvent> linkDowns_;
  std::vector<std::pair<int, int>> downPending_;
  std::vector<ResetPoke> pokes_;
  std::vector<FirstCycle> first_;
  std::vector<std::string> deferred_;  // findings reported at the end of the run
  std::set<std::tuple<int, int, int>> expectedErrors_;
  bool firstAfterReset_ = false;
};

}  // namespace glc
