// Plane harness: command line, run loop and summary
#include <chrono>
#include <cstdlib>
#include <cstring>
#include <string>
#include <tuple>

#include "gates.h"
#include "plane.h"
#include "scenarios_plane.h"
#include "workloads.h"

using namespace glc;

namespace {

void usage() {
  std::printf(
      "usage: glc_harness [--sockets 2|4|8]\n"
      "                   [--workload random-share|halo|halo-shift|halo-skip|halo-quiet|migratory|all-to-all|\n"
      "                              idle-after-burst|idle-after-push|idle-after-read|idle-after-armed]\n"
      "                   [--steps N] [--phy-lat 8..48] [--seed N] [--no-push] [--fail-link S:L]\n"
      "                   [--ber X] [--report power|coverage] [--max-cycles N] [--txn-bound N]\n"
      "                   [--ready-low P] [--scenario NAME] [--reg-table FILE] [--stand-in]\n"
      "                   [--halo-lines N] [--barrier CYCLES] [--push-delay CYCLES] [--pm-idle CYCLES]\n"
      "                   [--against-no-push]\n"
      "                   [--cut-link S:L] [--cut-after N] [--expect-fill] [--min-replays N]\n"
      "                   [--min-data-second N] [--force-data-second P] [--tracker-timeout N]\n"
      "                   [--probe] [--push-trace] [--test-mode] [--threads N] [--window WARMUP:CYCLES]\n"
      "scenarios: plane2 reset reset-ports latency dr1 dr2 dr3 dr4 dr5 dr11 regs r1 r2-upgrade r3\n"
      "           model-fix-a model-fix-b model-pipeline push-read-race push-late push-reown\n"
      "           push-backinv push-full dr8 dr12 dr13 r2-push r4 armed-idle armed-read-idle\n"
      "           power-light power-light-fanin power-light-2hop wake-burst gated-reset power-toggle\n"
      "           err-rsp snoop-shared command-crc retrain push-snoop-race\n"
      "           phy-awake-own phy-awake-partner retrain-replay-a retrain-replay-b ht-timeout\n"
      "           unknown-op-3 unknown-op-7 gated-bursts port-deadlock push-tag-wb upgrade-snoop-race\n"
      "           upgrade-snoop-queue upgrade-snoop-tag reset-first ht-split\n");
}

[[noreturn]] void fail(const std::string& message) {
  std::fprintf(stderr, "glc_harness: %s\n", message.c_str());
  std::exit(2);
}

uint64_t number(const char* text, const char* option) {
  char* end = nullptr;
  uint64_t value = std::strtoull(text, &end, 0);
  if (!*text || *end) fail(std::string("bad number for ") + option + ": " + text);
  return value;
}

std::pair<int, int> linkPair(const std::string& spec, const char* option) {
  size_t colon = spec.find(':');
  if (colon == std::string::npos) fail(std::string(option) + " takes SOCKET:LINK");
  return {static_cast<int>(number(spec.substr(0, colon).c_str(), option)),
          static_cast<int>(number(spec.substr(colon + 1).c_str(), option))};
}

RunOptions parse(int argc, char** argv, PlaneOptions& plane) {
  RunOptions options;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&]() -> const char* {
      if (i + 1 >= argc) fail("missing value for " + arg);
      return argv[++i];
    };
    if (arg == "--sockets") {
      options.sockets = static_cast<int>(number(value(), "--sockets"));
      if (options.sockets != 2 && options.sockets != 4 && options.sockets != 8) {
        fail("--sockets must be 2, 4 or 8 (a cube of dimension 1 to 3), not " + std::to_string(options.sockets));
      }
    } else if (arg == "--workload") {
      options.workload = value();
    } else if (arg == "--scenario") {
      options.scenario = value();
    } else if (arg == "--steps") {
      options.steps = number(value(), "--steps");
    } else if (arg == "--phy-lat") {
      options.phyLatency = static_cast<int>(number(value(), "--phy-lat"));
      if (options.phyLatency < 8 || options.phyLatency > 48) fail("--phy-lat must be 8 to 48");
    } else if (arg == "--seed") {
      options.seed = number(value(), "--seed");
    } else if (arg == "--no-push") {
      options.push = false;
    } else if (arg == "--fail-link") {
      std::tie(options.failSocket, options.failLink) = linkPair(value(), "--fail-link");
    } else if (arg == "--cut-link") {
      std::tie(plane.cutSocket, plane.cutLink) = linkPair(value(), "--cut-link");
    } else if (arg == "--cut-after") {
      plane.cutAfter = number(value(), "--cut-after");
    } else if (arg == "--expect-fill") {
      plane.expectFill = true;
    } else if (arg == "--min-replays") {
      plane.minReplays = number(value(), "--min-replays");
    } else if (arg == "--min-data-second") {
      plane.minDataSecond = number(value(), "--min-data-second");
    } else if (arg == "--force-data-second") {
      plane.forceDataSecond = std::atof(value());
      if (plane.forceDataSecond < 0 || plane.forceDataSecond > 0.5) fail("--force-data-second must be 0 to 0.5");
    } else if (arg == "--tracker-timeout") {
      plane.trackerTimeout = number(value(), "--tracker-timeout");
      if (plane.trackerTimeout >= (1u << 24)) fail("--tracker-timeout must fit in 24 bits");
    } else if (arg == "--ber") {
      options.ber = std::atof(value());
      if (options.ber < 0 || options.ber > 1e-2) fail("--ber must be between 0 and 0.01");
    } else if (arg == "--report") {
      std::string what = value();
      if (what == "power") {
        options.reportPower = true;
      } else if (what == "coverage") {
        plane.reportCoverage = true;
      } else {
        fail("--report takes power or coverage");
      }
    } else if (arg == "--max-cycles") {
      options.maxCycles = number(value(), "--max-cycles");
    } else if (arg == "--txn-bound") {
      options.txnBound = number(value(), "--txn-bound");
    } else if (arg == "--ready-low") {
      options.readyLow = std::atof(value());
    } else if (arg == "--stand-in") {
      options.standIn = true;
    } else if (arg == "--halo-lines") {
      options.haloLines = static_cast<int>(number(value(), "--halo-lines"));
      if (options.haloLines < 1 || options.haloLines > 64) fail("--halo-lines must be 1 to 64");
    } else if (arg == "--barrier") {
      options.barrier = number(value(), "--barrier");
    } else if (arg == "--push-delay") {
      options.pushDelay = static_cast<uint32_t>(number(value(), "--push-delay"));
      if (options.pushDelay < 1 || options.pushDelay > 8191) fail("--push-delay must be 1 to 8191");
    } else if (arg == "--pm-idle") {
      options.pmIdle = static_cast<uint32_t>(number(value(), "--pm-idle"));
      if (options.pmIdle < 1 || options.pmIdle > 0xffff) fail("--pm-idle must be 1 to 65535");
    } else if (arg == "--against-no-push") {
      options.againstNoPush = true;
    } else if (arg == "--window") {
      std::string spec = value();
      size_t colon = spec.find(':');
      if (colon == std::string::npos) fail("--window takes WARMUP:CYCLES");
      options.warmup = number(spec.substr(0, colon).c_str(), "--window");
      options.window = number(spec.substr(colon + 1).c_str(), "--window");
      if (options.window == 0) fail("--window needs a window of at least one cycle");
    } else if (arg == "--push-trace") {
      options.pushTrace = true;
    } else if (arg == "--probe") {
      options.probe = true;
    } else if (arg == "--test-mode") {
      plane.testMode = true;
    } else if (arg == "--threads") {
      plane.threads = static_cast<int>(number(value(), "--threads"));
      if (plane.threads < 1) fail("--threads must be 1 or more");
    } else if (arg == "--reg-table") {
      options.regTable = value();
    } else if (arg == "--help" || arg == "-h") {
      usage();
      std::exit(0);
    } else {
      usage();
      fail("unknown option " + arg);
    }
  }
  if (options.probe && options.scenario != "dr11") fail("--probe goes with --scenario dr11");
  int dim = options.sockets == 8 ? 3 : options.sockets == 4 ? 2 : 1;
  if (options.failLink >= 0) {
    if (dim < 2) fail("--fail-link needs 4 or 8 sockets, a 2-socket plane has no detour");
    if (options.failSocket < 0 || options.failSocket >= options.sockets || options.failLink >= dim) {
      fail("--fail-link names a link outside the plane");
    }
  }
  if (plane.cutLink >= 0) {
    if (plane.cutSocket < 0 || plane.cutSocket >= options.sockets || plane.cutLink >= dim) {
      fail("--cut-link names a link outside the plane");
    }
    if (plane.cutLink == options.failLink &&
        (plane.cutSocket == options.failSocket || (plane.cutSocket ^ (1 << plane.cutLink)) == options.failSocket)) {
      fail("--cut-link names the failed link");
    }
  }
  return options;
}

struct RunResult {
  int errors = 0;
  PushFigures push;
  RunFigures workload;
  uint64_t steps = 0;
};

using Clock = std::chrono::steady_clock;

// Long runs print their progress, so that a log shows how far they got
constexpr uint64_t kProgressCycles = 100000;

RunResult runPlane(const RunOptions& options, const PlaneOptions& planeOptions, OutputTrace* trace = nullptr) {
  Clock::time_point started = Clock::now();
  RunResult result;
  std::string error;
  std::unique_ptr<Scenario> scenario = makePlaneScenario(options, planeOptions, &error);
  if (!scenario) fail(error);

  PlaneConfig config;
  config.sockets = options.sockets;
  config.phyLatency = options.phyLatency;
  config.ber = options.ber;
  config.seed = options.seed;
  config.failSocket = options.failSocket;
  config.failLink = options.failLink;
  config.socket.readyLow = options.readyLow;
  config.standIn = options.standIn;
  config.push = options.push;
  config.forceDataSecond = planeOptions.forceDataSecond;
  config.threads = planeOptions.threads;
  config.testMode = trace && trace->filled;
  scenario->tune(config);

  // The bound follows from the run's own figures, after the scenario has set
  // its tags and latencies. A run that names one keeps it.
  TransactionBound bound = transactionBound(config);
  config.txnBound = options.txnBound ? options.txnBound : bound.total;

  // With a failed link the bridge's own trackers check the transaction bound too
  config.trackerTimeout = planeOptions.trackerTimeout;
  if (options.failLink >= 0 && !config.trackerTimeout) config.trackerTimeout = config.txnBound;
  uint64_t maxCycles = options.maxCycles ? options.maxCycles : 200000 + options.steps * 4000;

  Errors errors;
  Plane plane(config, errors);
  std::unique_ptr<TestModeCheck> testMode;
  if (trace) testMode.reset(new TestModeCheck(plane, *trace));
  std::printf("glc_harness: %d sockets, %s, %llu steps, PHY latency %d, seed %llu%s%s%s\n", options.sockets,
              options.scenario.empty() ? options.workload.c_str() : ("scenario " + options.scenario).c_str(),
              (unsigned long long)options.steps, options.phyLatency, (unsigned long long)options.seed,
              options.push ? "" : ", no push", options.failLink >= 0 ? ", failed link" : "",
              !trace ? "" : config.testMode ? ", test_mode high" : ", test_mode low");

  std::printf("transaction bound %llu cycles: %d hops, message %llu, line hold %llu, line queue %llu, retry %llu, "
              "entry wait %llu, link load %llu, %llu replays %llu%s\n",
              (unsigned long long)config.txnBound, bound.hops, (unsigned long long)bound.message,
              (unsigned long long)bound.hold, (unsigned long long)bound.line, (unsigned long long)bound.retry,
              (unsigned long long)bound.entry, (unsigned long long)bound.load, (unsigned long long)bound.replays,
              (unsigned long long)bound.replay, options.txnBound ? " (the run names its own)" : "");

  // Reset, firmware set-up, then traffic
  plane.reset(16);
  plane.run(16);
  if (!options.push) plane.setPush(false);
  if (config.trackerTimeout && !config.standIn) {
    std::printf("tracker timeout %llu cycles\n", (unsigned long long)config.trackerTimeout);
    for (int i = 0; i < options.sockets; ++i) plane.apb(i, true, kRegTrkTimeout, static_cast<uint32_t>(config.trackerTimeout));
  }
  if (options.failLink >= 0) {
    std::printf("declaring link %d:%d failed\n", options.failSocket, options.failLink);
    plane.declareFailedLink();
  }
  plane.clearCounters();
  scenario->begin(plane);
  plane.measure(options.scenario != "dr11");

  // After the first error the run goes on for a while so that the report
  // shows the consequences. A link that went down gets longer, so that the
  // other end can reach its replay limit as well.
  uint64_t firstError = 0;
  bool watchdog = false;
  Clock::time_point lastProgress = Clock::now();
  uint64_t lastCycle = plane.cycle();
  while (!(scenario->done(plane) && plane.quiet())) {
    plane.tick();
    if (plane.cycle() % kProgressCycles == 0) {
      Clock::time_point now = Clock::now();
      double seconds = std::chrono::duration<double>(now - lastProgress).count();
      std::printf("cycle %llu, %.0f cycles a second\n", (unsigned long long)plane.cycle(),
                  seconds > 0 ? (plane.cycle() - lastCycle) / seconds : 0.0);
      lastProgress = now;
      lastCycle = plane.cycle();
    }
    scenario->tick(plane);
    plane.service();
    if (errors.count() && !firstError) firstError = plane.cycle();
    // A cut link loses the snoops on it, so a holder can stay out of its
    // presence vector long before the link reaches its replay limit. The run
    // then waits as for a link that went down.
    bool cutWaiting = planeOptions.cutLink >= 0 && plane.linkCut(planeOptions.cutSocket, planeOptions.cutLink);
    uint64_t grace = plane.linkDowns().empty() && !cutWaiting ? 2000 : 12000;
    if (firstError && plane.cycle() > firstError + grace) break;
    if (plane.cycle() >= maxCycles) {
      errors.report(plane.cycle(), "watchdog: run passed --max-cycles %llu", (unsigned long long)maxCycles);
      watchdog = true;
      break;
    }
  }
  uint64_t endOfTraffic = plane.cycle();
  if (!errors.count()) {
    // Drain: every payload flit must reach its receiver
    plane.run(4 * options.phyLatency + 400);
  }
  plane.service();
  if (!watchdog) plane.finalChecks();
  if (testMode) testMode->finish();
  scenario->finish(plane);
  double seconds = std::chrono::duration<double>(Clock::now() - started).count();
  plane.report(options.reportPower);
  if (planeOptions.reportCoverage) plane.reportCoverage();
  std::printf("\nglc_harness: %llu plane cycles in %.1f s, %.0f cycles a second on %d host threads\n",
              (unsigned long long)plane.cycle(), seconds, seconds > 0 ? plane.cycle() / seconds : 0.0,
              plane.threads());

  uint64_t requests = 0;
  for (int i = 0; i < options.sockets; ++i) {
    requests += plane.socket(i).stats().requestsIssued + plane.socket(i).stats().consultsIssued;
  }
  std::printf("\nglc_harness: %s sockets=%d %s=%s seed=%llu%s cycles=%llu traffic-end=%llu requests=%llu errors=%d%s%s\n",
              errors.count() ? "FAIL" : "PASS", options.sockets, options.scenario.empty() ? "workload" : "scenario",
              options.scenario.empty() ? options.workload.c_str() : options.scenario.c_str(),
              (unsigned long long)options.seed, options.push ? "" : " no-push", (unsigned long long)plane.cycle(),
              (unsigned long long)endOfTraffic, (unsigned long long)requests, errors.count(),
              errors.count() ? " first: " : "", errors.first().c_str());
  result.errors = errors.count();
  result.push = plane.figures();
  scenario->figures(result.workload);
  return result;
}

// The customer's push targets: a run with push against the same run without
bool compareTargets(const RunOptions& options, const RunResult& with, const RunResult& without) {
  struct Row {
    std::string figure, target, measured;
    bool met;
  };
  std::vector<Row> rows;
  char text[160];
  if (!with.push.read || !without.push.read) {
    std::printf("\nTargets: not measured, the counters of one of the runs were not read\n");
    return false;
  }
  double flitsWith = static_cast<double>(with.push.linkFlits), flitsWithout = static_cast<double>(without.push.linkFlits);
  if (options.workload == "halo" || options.workload == "halo-quiet") {
    const RunFigures& a = with.workload;
    const RunFigures& b = without.workload;
    // Hits as the sockets saw them: PUSH_USED also counts pushes that served
    // a read already sent to the home
    double hitRate = a.haloReads ? static_cast<double>(a.haloHits) / a.haloReads : 0;
    snprintf(text, sizeof text, "%.1f%% (%llu of %llu halo reads hit at the sockets; PUSH_USED %llu)", 100 * hitRate,
             (unsigned long long)a.haloHits, (unsigned long long)a.haloReads, (unsigned long long)with.push.used);
    rows.push_back({"Halo neighbor reads that hit the push buffer", "at least 70%", text, a.haloReads && hitRate >= 0.70});
    double drop = b.haloLatency > 0 ? 1 - a.haloLatency / b.haloLatency : 0;
    snprintf(text, sizeof text, "%.1f%% lower (%.1f against %.1f cycles)", 100 * drop, a.haloLatency, b.haloLatency);
    rows.push_back({"Mean latency of those reads against --no-push", "at least 40% lower", text, drop >= 0.40});
    double perStepWith = a.steps ? flitsWith / a.steps : 0, perStepWithout = b.steps ? flitsWithout / b.steps : 0;
    snprintf(text, sizeof text, "%.1f against %.1f", perStepWith, perStepWithout);
    rows.push_back({"Link flits per step against --no-push", "no rise", text, a.steps && perStepWith <= perStepWithout});
  } else if (options.workload != "random-share") {
    // The bound on pushes never read and the flits each may cost, from the run with push
    const RunFigures& a = with.workload;
    if (!a.wrongGuess) {
      std::printf("\nTargets: not measured, the run with push gave no bound\n");
      return false;
    }
    uint64_t neverRead = with.push.issued - std::min(with.push.issued, with.push.used);
    snprintf(text, sizeof text, "%llu of %llu issued, %.4f per remote read (bound %.4f)", (unsigned long long)neverRead,
             (unsigned long long)with.push.issued,
             with.push.remoteReads ? static_cast<double>(neverRead) / with.push.remoteReads : 0.0,
             with.push.remoteReads ? static_cast<double>(a.neverReadBound) / with.push.remoteReads : 0.0);
    std::string bound = "at most " + std::to_string(a.neverReadBound);
    rows.push_back({"Pushes never read", bound, text, neverRead <= a.neverReadBound});
    double steps = a.steps ? static_cast<double>(a.steps) : 1;
    double extra = (flitsWith - flitsWithout) / steps;
    double allowed = static_cast<double>(a.flitsPerWrongPush * a.neverReadBound) / steps;
    snprintf(text, sizeof text, "%+.1f (%.1f against %.1f a step)", extra, flitsWith / steps, flitsWithout / steps);
    char limit[48];
    snprintf(limit, sizeof limit, "at most %.1f", allowed);
    rows.push_back({"Extra link flits per step against --no-push", limit, text, a.steps && extra <= allowed});
  } else {
    uint64_t neverRead = with.push.issued - std::min(with.push.issued, with.push.used);
    double unread = with.push.remoteReads ? static_cast<double>(neverRead) / with.push.remoteReads : 1;
    snprintf(text, sizeof text, "%.2f%% (%llu pushes never read, %llu remote reads)", 100 * unread,
             (unsigned long long)neverRead, (unsigned long long)with.push.remoteReads);
    rows.push_back({"Unread pushes against remote reads", "below 2%", text, with.push.remoteReads && unread < 0.02});
    double change = flitsWithout > 0 ? flitsWith / flitsWithout - 1 : 1;
    snprintf(text, sizeof text, "%+.2f%% (%.0f against %.0f)", 100 * change, flitsWith, flitsWithout);
    rows.push_back({"Link flits against --no-push", "within 3%", text, change <= 0.03 && change >= -0.03});
  }
  bool all = true;
  std::printf("\nTargets (push run against the same run with --no-push, counters read over APB)\n");
  for (const Row& row : rows) {
    std::printf("  %-46s %-20s %-8s %s\n", row.figure.c_str(), row.target.c_str(), row.met ? "met" : "MISSED",
                row.measured.c_str());
    all = all && row.met;
  }
  return all;
}

}  // namespace

int main(int argc, char** argv) {
  // Line-buffered, so that a long run shows its progress in a log file
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  PlaneOptions planeOptions;
  RunOptions options = parse(argc, argv, planeOptions);
  static const char* const compared[] = {"halo", "random-share", "halo-shift", "halo-skip", "halo-quiet", "migratory"};
  bool comparable = false;
  for (const char* name : compared) comparable = comparable || options.workload == name;
  if (options.againstNoPush && (!options.scenario.empty() || !options.push || !comparable)) {
    fail("--against-no-push takes the halo, random-share, halo-shift, halo-skip, halo-quiet or migratory workload "
         "with push on");
  }
  if (planeOptions.testMode) {
    if (options.againstNoPush || options.standIn || options.probe) {
      fail("--test-mode goes without --against-no-push, --stand-in and --probe");
    }
    OutputTrace trace;
    RunResult low = runPlane(options, planeOptions, &trace);
    std::printf("\n==== the same run with test_mode high ====\n\n");
    RunResult high = trace.filled ? runPlane(options, planeOptions, &trace) : RunResult();
    bool ran = trace.filled;
    std::printf("\nglc_harness: test mode %s, errors %d with test_mode low and %d with it high\n",
                ran && !low.errors && !high.errors ? "passed" : "FAILED", low.errors, high.errors);
    return (!ran || low.errors || high.errors) ? 1 : 0;
  }
  RunResult with = runPlane(options, planeOptions);
  if (!options.againstNoPush) return with.errors ? 1 : 0;

  std::printf("\n==== the same run with --no-push ====\n\n");
  RunOptions plain = options;
  plain.push = false;
  RunResult without = runPlane(plain, planeOptions);
  bool met = compareTargets(options, with, without);
  std::printf("\nglc_harness: targets %s, errors %d with push and %d without\n", met ? "met" : "missed", with.errors,
              without.errors);
  return (with.errors || without.errors || !met) ? 1 : 0;
}
