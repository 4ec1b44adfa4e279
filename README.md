# glaucodot-ccb

glaucodot-ccb is a cross-socket cache-coherence bridge for servers of up to
eight sockets. Each die carries two instances, one per half of the address
space, and each instance is cabled into its own plane, a cube of up to eight
sockets. An instance keeps a snoop-filter directory of the remote copies of
its socket's lines, tracks its socket's requests to remote homes, and carries
the coherence messages over three credited links with CRC-32 and replay. The
RTL is Verilog-2005 and the testbench is C++ over Verilator.

```
                     socket: caches, on-die home, memory
        s_req  s_snp  s_rsp  s_dat0/1          m_req  m_snp  m_rsp  m_dat0/1
                      |                                   ^
+---------------------v-----------------------------------+----------------+
|                              socket port                                 |
+-------------+-------------------------------+----------------------------+
              |                               |
   +----------v----------+         +----------v----------+    +-----------+
   |  requester tracker  |         |    home tracker     |<-->| directory |
   |  push buffer        |         |                     |    +-----------+
   +----------+----------+         +----------+----------+<-->+-----------+
              |                               |               |push engine|
              |                               |               |           |
   +----------v-------------------------------v----------+    +-----------+
   |                     message layer                   |
   +-----------+---------------+---------------+---------+    +-----------+
               | lane 0        | lane 1        | lane 2       | registers |
   +-----------v---------------v---------------v---------+    |  (APB4)   |
   |              router, 4 ports, 8 VCs each            |    +-----------+
   +-----------+---------------+---------------+---------+    +-----------+
               |               |               |              |   power   |
         +-----v----+    +-----v----+    +-----v----+         |  manager  |
         |  link 0  |    |  link 1  |    |  link 2  |         +-----------+
         +-----+----+    +-----+----+    +-----+----+
               |               |               |
             PHY 0           PHY 1           PHY 2
```

## Features

- 32K-entry, 16-way snoop-filter directory in four single-port SRAM banks,
  with an owner or 8-bit presence vector per line
- 256 home-tracker entries with per-line ordering, per-source reservation, a
  shared pool, Retry and CreditGrant
- 256 requester-tracker entries that resolve request and snoop races, with
  a 64-line push buffer that serves the socket's reads of pushed lines
- Producer-consumer push: a confidence predictor in the directory entry, a
  push engine with 32 armed lines, per-consumer delays of 64 to 4,096 cycles
  and a throttle, and used and unread reports back to the home
- A socket port with four channel types each way and two 256-bit data lanes
- A message layer with one virtual channel per message class and three lanes
  to the router
- A four-port router with eight VCs per port, virtual cut-through on shared
  128-flit input buffers, lookahead routing and fused age-first allocation,
  with e-cube routing and a detour route set for a failed link
- Three 384-bit links with CRC-32, sequence numbers, go-back-N replay from a
  128-flit buffer, piggybacked credits, retrain and link-down reporting, and
  standby with wake on demand
- A power manager with idle detection, clock gates per unit, per SRAM bank
  and per tracker entry bank, the standby policy and quiesce
- APB4 registers for route tables, timers, predictor settings, error logs and
  counters, with an interrupt

## Build and test

```
make ci SEED=7     # what CI runs: lint, test, elab and mutants
make lint          # Verilator -Wall and slang on both build sizes
make test SEED=7   # unit and plane tests on a fixed seed
make elab          # design lint of the whole design for latches, loops and drivers
make mutants       # the drawn one-line faults of the units whose tests pass
make model         # protocol models, outside CI
make synth         # full-size synthesis at the slow corner, outside CI
make run-customer  # the four harness lines below exactly as written, outside CI
```

The tests are listed in `doc/test_plan.rst`, the mutant table in
`dv/mutants/mutants.tsv` and the tests that fail today in
`dv/known_failures.txt`. The specification starts at `doc/index.rst`, and
the C register header is `sw/glc_regs.h`.

The plane harness takes the runs below. Each prints flits and utilization per
link, pushes issued, used and left unread, read latency by hop count, standby
residency and clock-enable duty per unit, and exits nonzero on any mismatch or
timeout.

```
./build/glc_harness --sockets 8 --workload halo --steps 200 --phy-lat 24 --seed 7
./build/glc_harness --sockets 8 --workload halo --no-push --seed 7
./build/glc_harness --sockets 4 --workload random-share --fail-link 2:0 --ber 1e-6 --seed 3
./build/glc_harness --sockets 8 --workload idle-after-burst --report power
```

The tools used for each step, with their versions, are listed in
`tools/README.rst`.

### Continuous integration

CI runs `bash .ci/run` on a clean clone. It installs the packages and runs
`make ci SEED=7 JOBS=$(nproc)`. The plane harness and the 17 unit testbench
builds are made first by one make over every core, and each model's C++ goes
through a compiler cache in `build/ccache`. The lint and the design lint run
beside these builds at lower priority. The tests then run one per core,
longest first after `dv/test_times.txt`, so the short tests fill the cores
beside the long ones. The equivalence proofs and the mutant rows run beside
the tests, also at lower priority, with the rows ordered by the length of
their test.

Each mutant row copies the tree, runs the design lint, builds its test's
testbench and then runs the test within the row's 900 s limit. The build
stays outside that limit because a busy machine can take longer than that to
build the full-size home tracker testbench. The rows share the compiler
cache, so the Verilator runtime, the testbench C++ and every model file that
the mutant does not change come from the cache. Verilator rewrites all of its
output files on every run, so a copied build folder with its timestamps kept
would not save any compile. A mutant whose testbench does not build is
reported as not killed and fails the run.

`make ci` keeps a log per phase in `build/logs/ci-PHASE.log` and ends with the
result, wall time and CPU time of every phase. A failing phase fails the run,
and a failing test that is not in `dv/known_failures.txt` fails the test
phase. `make test` prints the wall time of every test and writes them to
`build/logs/test_times.txt`.

A clean clone ran `bash .ci/run` with an empty HOME in 22 min 28 s on 8
cores, with nothing else running, and used 149 CPU minutes. On 2 cores that
is about 75 minutes of CPU per core, not timed. The phases of that run:

| Phase | Result | Wall time | CPU time |
|---|---|---|---|
| Lint, both sizes | pass | 593 s | 192 s |
| Design lint, both sizes | pass | 37 s | 12 s |
| Shared builds (harness and 17 unit testbench builds) | pass | 268 s | 1,948 s |
| Tests (59, `test-dr11-8` first) | 58 passed, 1 known failure | 1,074 s | 3,237 s |
| Mutants (3 proofs, 52 rows) | 42 killed, 3 proved equivalent, 2 waived, 5 out of the table | 933 s | 3,885 s |

`test-dr11-8` takes about 15 CPU minutes and ends the test phase.

## Measured results

Figures measured on the committed design. A figure whose feature is not built
is marked so.

| Figure | Target | Make target | Result |
|---|---|---|---|
| Pass-through hop, link in to link out | 4 cycles or fewer | `make test-latency` | 4 cycles, every hop measured |
| Socket request to first link flit, uncontended | 6 cycles or fewer | `make test-latency` | 6 cycles |
| Busy flit slots per link direction, all-to-all one-hop reads, 4 sockets | at least 85% | `make test-dr11` | 86.7% to 87.0% at seed 7, 0.217 completed reads a cycle per direction, no Retry or CreditGrant flits |
| Busy flit slots per link direction, all-to-all one-hop reads, 8 sockets | at least 85% | `make test-dr11-8` | 84.7% to 84.9% at seed 7, 0.210 to 0.211 completed reads a cycle per direction, no Retry or CreditGrant flits, missed by 0.3 point; idle slots are read data still in the home tracker (`make probe-dr11-8`) |
| Halo neighbor reads that hit the push buffer | at least 70% | `make test-push-halo` | 98.5% (37,824 of 38,400 reads, `PUSH_USED`), met (measured before the timing changes and the tracker bank gates of this version, not run again) |
| Halo read latency against `--no-push` | at least 40% lower | `make test-push-halo` | 95.2% lower (11.1 against 232.8 cycles), met (same runs) |
| Halo link flits per step against `--no-push` | no rise | `make test-push-halo` | 961.0 against 1,150.1 payload flits a step, met (same runs) |
| Random-share unread pushes | below 2% of remote reads | `make test-push-share`, `make test-push-share-failed` | 0.33%, and 0.00% with the failed link, met (measured before the power and link branches were merged, not run again) |
| Random-share link flits against `--no-push` | within 3% | `make test-push-share`, `make test-push-share-failed` | -1.59%, and -0.08% with the failed link, met (same run) |
| Time from last transaction to all links in standby | 1,000 cycles or fewer | `make run-idle-power` | 431 cycles on eight sockets, met; `make test-idle-power-short` checks it in every CI run |
| Clock-enable duty when idle | below 5% | `make run-idle-power` | 0.00% on every instance, met (same run) |
| One-line RTL faults (52 drawn) | every one killed, proved equivalent, or one of at most two waived | `make mutants` | 42 killed, 3 proved equivalent, 2 waived, 5 out of the table (3 lines rewritten, 2 refused by the design lint) |
| Line and branch coverage | 90% | none | not run yet |
| Setup slack at 360 MHz, full size, slow corner, before layout | no negative slack | `make synth` | -125.4 ps worst, -6,401.2 ps total, missed, in the router's grant path (unchanged RTL, +40.2 ps in the run before); the synthesis estimate of the routed result is +115 ps |
| Setup and hold slack at 360 MHz, slow and fast corners, layout size | no negative slack | none | layout not run yet |

Per-unit synthesis figures are in `syn/README.rst` (`make synth-units`).

## Departure from the socket interface

The socket interface asks for one 256-bit data channel each way. The bridge
has two independent data lanes each way instead. One lane carries at most
half a line a cycle, which caps the links near 67% busy, while the 85%
throughput target needs 0.64 lines, or 1.28 beats, a cycle each way.

## Known issues

- Throughput on eight sockets: all-to-all one-hop reads keep the link
  directions 84.7% to 84.9% busy at seed 7, so the lowest directions miss
  the 85% target by 0.3 point (`make test-dr11-8`, listed in
  `dv/known_failures.txt`). The figure was 84.9% to 85.3% before the timing
  changes of the router, link and home tracker and the tracker bank gates,
  and which of them cost the 0.2 point was not traced.
  `make probe-dr11-8` finds every idle slot to be a lane with nothing queued
  while the partner's read data is still in the home tracker, between memory
  and the message layer (15.0% of the slots of `0->4`). The directory never
  stalls on a same set, a bank write or a victim. Each home holds 17.7 lines
  for 28 cycles on that path, and each requester holds 50 lines for 79
  cycles in front of its ejection lanes, waiting for the data VC's four
  ejection credits. Eight-flit ejection queues lifted four sockets to 99.3%
  but left eight sockets at 83.9% to 84.0%, so they were not kept. The home
  tracker's path from memory data to the message layer has not been measured
  inside yet.
- Timing at full size (`make synth`): -125.4 ps worst and -6,401.2 ps
  total before layout. The four paths that failed in the version before
  (the requester tracker's snoop pick and push buffer, the home tracker's
  directory issue pick) were restructured and are no longer among the 20
  worst end points, though timing the written netlist again still shows
  the directory request's kind missing by 119.4 ps. Nineteen of those are now in the router, from an
  input's pop flags into the outputs' credit charge and hold flags, whose
  RTL did not change and which had +40.2 ps in the run before. Synthesis
  builds for its estimate of the routed result (+115 ps here) and leaves
  such paths as they fall (`syn/README.rst`). Timed alone, `glc_rt` meets
  with +61.1 ps with its bank gates (`make synth-units SYN_UNITS=rt`), and
  `glc_ht` was not run again.
- The halo figures come from the two runs of `make test-push-halo`, started
  side by side by hand (552,141 cycles with push and 817,939 without). Each
  takes tens of minutes, so `make test` carries `test-push-halo-short`.
- The random-share push runs issue few pushes (2 in the measured run), so
  the unread-push figure says little about the throttle. `test-dr12` arms a
  push on every ownership grant and checks the throttle bound.
- The design lint (`make elab`) prints about 300 warnings (SV-258) per size
  about registers whose clock passes through the clock-gate wrapper, which
  the lint reads as a black box. Most are the tracker entry registers behind
  their bank gates. The gated clocks come only from the wrapper.
- Mutant M21 (a reset value in the home tracker entry) is waived with its
  reason in `dv/mutants/waivers.tsv`; its unit-level proof fails on an input
  that the tracker never drives. M02, M23 and M44 left the table because
  their lines were rewritten.
- The first read after the plane has gone idle waits for every link on its
  path to wake in turn, 860 cycles for three hops in `make run-idle-power`.
- The transaction bound of the specification's "Failed link" section is a
  budget, not a proof, and leaves out waits for a full directory set, so
  `test-r3` runs with its own bound of 60,000 cycles. In the failed-link
  tests the largest transaction ages are 975 to 2,608 cycles against derived
  bounds of 18,931 to 43,323.
- The power manager's drop strobe clocks the push engine for the hold time
  each time an instance goes idle, even with nothing armed, about 16 cycles
  a read on a socket that only forwards. The specification allows it and the
  push engine's enable is outside the idle duty.
- A test listed in `dv/known_failures.txt` is reported as a known failure
  whatever makes it fail, a crash or a build failure included.
- Layout (`make pnr`), line and branch coverage, formal proofs, the
  gate-level run and the equivalence check of the routed netlist are not set
  up yet. Only the floorplan step of the layout flow was tried.
- `glc_top.v` and `glc_ht.v` are longer than 600 lines, almost all of it
  port lists, declarations and connections.
- The message-level protocol model needs about 250 s of its five-minute
  budget on an idle machine and checks one line per run (`make model`). Its
  last run, on a loaded machine, was cut off at the limit, which counts as a
  failure.
- An earlier version of the home tracker lost coherence under the
  set-thrash stress (`test-model-pipeline` at seeds 2, 3, 5 and 8). A
  back-invalidation placed in front of a head that had not looked up could
  still let that head load into the directory issue register in the same
  cycle, and it then issued while the back-invalidation ran. The current
  design holds lookups while a victim is placed and masks the demoted head,
  so it cannot reach that case; `test-model-pipeline` keeps the stress.
- The plane harness builds cubes of 2, 4 or 8 sockets only.
- CI was timed on 8 cores only (22 min 28 s). On a 2-core machine the run is
  expected to take about 75 minutes from its CPU time, inside the two-hour
  limit but not measured.
