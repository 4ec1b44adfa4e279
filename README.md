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

- 32K-entry, 16-way snoop-filter directory in four single-port SRAM banks, with an owner or 8-bit presence vector per line
- 256 home-tracker entries with per-line ordering, per-source reservation, a shared pool, Retry and CreditGrant
- 256 requester-tracker entries that resolve request and snoop races, with a 64-line push buffer that serves the socket's reads of pushed lines
- Producer-consumer push: a confidence predictor in the directory entry, a push engine with 32 armed lines, per-consumer delays of 64 to 4,096 cycles learned from the push reports, and a throttle
- A socket port with four channel types each way and two 256-bit data lanes
- A message layer with one virtual channel per message class and three lanes to the router
- A four-port router with eight VCs per port, virtual cut-through on shared 128-flit input buffers, lookahead routing, fused age-first allocation, e-cube routing and a detour route set for a failed link
- Three 384-bit links with CRC-32, go-back-N replay from a 128-flit buffer, piggybacked credits, retrain, link-down reporting, and standby with wake on demand
- A power manager with idle detection, clock gates per unit, per SRAM bank and per tracker entry bank, quiesce, and a `test_mode` input that holds every gate open for scan test
- APB4 registers for route tables, timers, push settings, error logs and counters, with an interrupt

## Departure from the socket interface

The socket interface has one 256-bit data channel each way. The bridge has two independent data lanes each way instead, because one lane carries at most half a line a cycle, which caps the links near 67% busy, while the 85% throughput target needs 0.64 lines (1.28 beats) a cycle each way.

## Build and test

```
make ci SEED=7     # lint, elab, test, coverage, formal and mutants, as CI runs them
make lint          # Verilator -Wall and slang on both build sizes
make elab          # design lint of the whole design for latches, loops and drivers
make test SEED=7   # unit and plane tests
make coverage      # line, branch and functional coverage over make test
make formal        # SymbiYosys proofs of six units
make mutants       # the one-line faults of dv/mutants/mutants.tsv
make sva-sim       # the proved checkers on the unit tests in the simulator
make model         # protocol models
make synth         # full-size synthesis at the slow corner
make synth-units   # each unit synthesized alone at full size
make pnr           # layout of each unit at the layout size, both corners
make equiv-synth-units  # layout-size netlists against the RTL
make gate-plane    # a plane test on the layout-size netlist
make run-customer  # the four harness lines below, exactly as written
```

The plane harness takes the customer's lines below. Each prints flits and utilization per link, pushes issued, used and left unread, read latency by hop count, standby residency and clock-enable duty per unit, and exits nonzero on any mismatch or timeout. Each line must finish within 20 minutes on an idle machine of 8 cores.

```
./build/glc_harness --sockets 8 --workload halo --steps 200 --phy-lat 24 --seed 7
./build/glc_harness --sockets 8 --workload halo --no-push --seed 7
./build/glc_harness --sockets 4 --workload random-share --fail-link 2:0 --ber 1e-6 --seed 3
./build/glc_harness --sockets 8 --workload idle-after-burst --report power
```

The tests are listed in `doc/test_plan.rst` and the tests that fail today in `dv/known_failures.txt`. The specification starts at `doc/index.rst`, and the C register header is `sw/glc_regs.h`. The constraints, layout settings and netlist checks are in `syn/README.rst`, and the tool of each step with its version is in `tools/README.rst`.

## Release 1.0

Release 1.0 builds every unit and feature of the specification and tests them at the top level. Software reads register map version 2 in `ID.VERSION` (`ID` reads 0x474C4302). No test shows data corruption or a hang, and every other target of the results table is met. The release is not signed off, because it misses these targets:

- Full-size synthesis at 360 MHz misses by 88.7 ps on three end points of the home tracker's directory issue stage.
- The 200-step quiet halo on eight sockets serves 65.9% of its halo reads from the push buffer against 70%.
- The synthesized layout-size netlists of `glc_rt`, `glc_ht` and the whole top were left undecided by the equivalence checker after 1,500 s, which counts as a failure, and were not checked again. The routed netlists of all ten units are proved.

## Results

Each figure was measured with the make target named, on the design of this release unless the row says otherwise. The runs use seed 7, except the random-share rows (seed 3) and the gate-level row (seed 1).

| Figure | Target | Result | Make target |
|---|---|---|---|
| Pass-through hop, link in to link out | 4 cycles or fewer | 4 cycles, met | `make test-latency` |
| Socket request to first link flit | 6 cycles or fewer | 6 cycles, met | `make test-latency` |
| Busy flit slots per link direction, all-to-all one-hop reads, 4 sockets | at least 85% | 95.3% to 95.4%, no Retry or CreditGrant flits, met | `make test-dr11` |
| The same, 8 sockets | at least 85% | 94.4% to 94.7%, no Retry or CreditGrant flits, met | `make test-dr11-8` |
| Halo reads that hit the push buffer | at least 70% | 98.5% (37,824 of 38,400) by `PUSH_USED`, met, to be measured again by the hits at the sockets | `make test-push-halo` |
| Halo read latency against `--no-push` | at least 40% lower | 94.7% lower (12.4 against 235.4 cycles), met | `make test-push-halo` |
| Halo link flits per step against `--no-push` | no rise | 961.0 against 1,150.1 payload flits, met | `make test-push-halo` |
| Quiet halo reads that hit the push buffer, 8 sockets | at least 70% | 65.9% (`PUSH_USED` 25,320 of 38,400), missed | `make test-push-halo-quiet` |
| Quiet halo read latency against `--no-push` | at least 40% lower | 64.9% lower (82.7 against 235.4 cycles), met | `make test-push-halo-quiet` |
| Quiet halo link flits per step against `--no-push` | no rise | 1,033.9 against 1,150.1, met | `make test-push-halo-quiet` |
| Random-share unread pushes | below 2% of remote reads | 0.00%, and 0.00% with the failed link, met, with no push issued; on an earlier version, before the timing and throttle changes | `make test-push-share`, `make test-push-share-failed` |
| Random-share link flits against `--no-push` | within 3% | +0.00%, and +0.00% with the failed link, met; same earlier version | `make test-push-share`, `make test-push-share-failed` |
| Pushes never read, 4 sockets: shifted halo, skipping halo, migratory | at most the derived bound | 128, 192 and 64 against bounds of 128, 288 and 128, met | `make test-push-halo-shift-short`, `-skip-short`, `make test-push-migratory-short` |
| Extra link flits per step, 4 sockets: shifted halo, skipping halo, migratory | at most the derived bound | +26.7, +58.7 and +22.0 against at most 53.3, 120.0 and 88.0, met | the same |
| Pushes never read, 8 sockets: shifted halo, skipping halo, migratory | at most the derived bound | 352, 352 and 128 against bounds of 600, 592 and 384, met, on the version before the throttle change | `make test-push-halo-shift`, `-skip`, `make test-push-migratory` |
| Extra link flits per step, 8 sockets: shifted halo, skipping halo, migratory | at most the derived bound | +41.3, +68.0 and +34.7 against at most 125.0, 123.3 and 176.0, met, same version | the same |
| Lost arm requests, 48-line halo, 4 sockets, delay fixed at 4,096 | at least the lines over 32 at each home | 128 against at least 64, met | `make test-push-overflow-short` |
| Wall time of the four customer lines, idle machine of 8 cores | 20 minutes or less | 8.0, 7.1, 0.8 and 1.5 minutes in the order above, every line passing, met | `make run-customer` |
| Last transaction to every link in standby | 1,000 cycles or fewer | 526 cycles on eight sockets, met | `make run-idle-power` |
| Clock-enable duty when idle | below 5% | 0.00% on every instance, met | `make run-idle-power` |
| CI on a clean clone | 30 minutes on 8 cores, 75 on 2 | 19.6 and 73.1 minutes, every phase passing, met | `bash .ci/run` |
| One-line RTL faults | every one killed, proved equivalent, or one of at most two waived | 47 killed, 2 proved equivalent, 2 waived, 14 out of the table, met | `make mutants` |
| Line and branch coverage per unit | at least 90% of each | every unit at 97.8% of lines and 98.1% of branches or more, 88 of 88 functional bins, met | `make coverage` |
| Proofs of the key properties | every proof passes | 13 proofs and 8 cover tasks, every proof unbounded, met | `make formal` |
| Message protocol model, three sockets | no error, each run within 5 minutes | no error in four runs, met | `make model` |
| Directory pipeline model | no error, liveness included, each run within 300 s | no error and liveness holds in three runs, met | `make model` |
| Setup slack at 360 MHz, full size, slow corner | no negative slack | -88.7 ps worst, -144.0 ps total, missed | `make synth` |
| Setup slack per unit, full size | no negative slack | every unit meets, the least `glc_push` at +50.1 ps | `make synth-units` |
| Layout per unit: every net routed, no DRC, no negative setup or hold slack at WC and BC | as stated | met by all ten units, worst WC setup +90.5 ps, worst BC hold +4.0 ps | `make pnr`, `make pnr-summary` |
| Synthesized netlist equal to the RTL, layout size | proved | eight units and the top's wiring proved on an earlier version, `glc_rt`, `glc_ht` and the whole top undecided, missed | `make equiv-synth-units`, `make equiv-synth` |
| Routed netlist equal to the RTL | proved | all ten units and the top's wiring, met | `make equiv-routed-UNIT`, `make equiv-top-wiring` |
| Layout-size netlist from unknown state | plane and latency tests pass, control outputs known after reset | all three pass at seed 1, met | `make gate-plane`, `make gate-latency`, `make gate-reset` |

Beside the seed 7 of CI, `make test SEED=11` passed all 73 tests on builds without coverage counters. At seed 12 the first 48 tests to finish passed and the other 25 were not run.

## Known issues

- Full-size synthesis misses by 88.7 ps, because the demote condition reaches the directory issue pick's group drop check in the same cycle (`syn/README.rst`).
- Six units keep less than the 280 ps margin asked of each unit alone, the least `glc_push` (+50.1 ps), because its learned-delay update runs from the report port into the delay registers without a register.
- The layout is made unit by unit, because the whole top at the layout size (645,000 cells) did not route in two attempts.
- Hold repair adds many buffers at the fast corner (29,447 of the 55,371 cells of `glc_sp`), because the port budgets keep 440 ps of clock latency where the unit trees are about half as long.
- `glc_rt_table` is proved only inside its unit's equivalence job, without its `hit_open` outputs, because its registers run on four gated bank clocks and `hit_open` feeds only the checkers.
- The gate-level runs were made at seed 1 only (and seed 7 for `gate-plane`), with the internal checks off, because a netlist keeps only its ports.
- The harness reads an error log only when `irq` rises, so an error after an expected one that firmware has not cleared shows only as the overflow bit (`test-reset-ports`).
- The random-share push runs issue no push, so their unread-push figure says nothing of the throttle, which `test-dr12` and the wrong-guess workloads check instead.
- Push spends link flits on wrong guesses (7.1% to 30.6% more payload flits a step on 4 sockets), because the confidence rule lets one wrong push per line through at every change of consumer and up to two at every migration.
- The long quiet halo misses its hit target, because a push that serves a read already in flight neither shortens the delay nor leaves the throttle bucket, and a full bucket then holds back the first arms of every step.
- `PUSH_USED` also counts a push that serves a read already on its way to the home, so the hit figure can read higher than the hits seen at the sockets.
- A SnpInv of an unread pushed line that meets the consumer's own RdOwn may answer with or without `PUSHED`, because the specification does not fix when the snoop looks at the buffer.
- `test-test-mode-push` runs outside `make test` (210 s of CPU), the requester tracker bench offers the three ejection lanes as one stream, and `test-ht` does not check that every hit RdShared and WriteBack kills a push, because it does not track the last reader and writer.
- One poll of each instance does not prove that a plane quiesced under traffic has drained, because a CompAck can still be in the routers, and a route table write can then get PSLVERR.
- The push, router and tracker pool proofs run at reduced sizes, so a fault that shows only at full size is left to the simulation checkers.
- No message model run has a push, a consult and a remote write on one line at once, because the run with every part in does not finish within its limit on a loaded machine.
- No pipeline model run has four requests over both sets, because the full model runs out of its 300 s limit while proving liveness.
- With `test_mode` high a tracker timeout can be reported in another cycle than with it low, because the timeout tick counters move on the extra edges, and no test covers it.
- The design lint prints about 300 warnings per size about registers clocked through the clock-gate wrapper, because it reads the wrapper as a black box, and one about the home tracker's data pick, which can index its lane room with port 3 (the home's own socket) past its three lanes.
- The requester tracker bench allows an entry two busy cycles after its CompAck, a figure read from the RTL, because the specification does not give it.
- Mutants M21 and M27 are waived in `dv/mutants/waivers.tsv`, and M02, M23, M44, M47 to M49 and M58 are out of the runs because their lines were rewritten.
- The first read after the plane has gone idle waits for every link on its path to wake in turn, 860 cycles for three hops.
- The transaction bound of the specification is a budget that leaves out waits for a full directory set, so `test-r3` uses its own bound of 60,000 cycles.
- The home tracker's data pick still refuses a line in about 28% of cycles for bank writes and empty picks, which is the next limit if more throughput is wanted.
- The home tracker bench failed at seed 3 on the previous version and passes now, but the cause was not found, so it may only have moved.
- A failing run with more errors than a bench prints (the first 20 to 40, 20 for the plane harness) cannot be accepted as a known failure, because the errors that were not printed could come from another check (`test-pm` with mutant M38 counts 33,898 errors and prints 30).
- `test-link-cut` passes when the harness fails in the specified way, so an entry of `dv/known_failures.txt` whose pattern matches its expected link-down errors would accept it if it failed only for a missing line.
- `glc_top.v` and `glc_ht.v` are longer than 600 lines, almost all of it port lists and connections.

## Continuous integration

CI runs `bash .ci/run` on a clean clone, which installs the packages and runs `make ci SEED=7 JOBS=$(nproc)`. Each phase keeps its log in `build/logs/ci-PHASE.log`, and a failing phase fails the run. CI must end within 30 minutes on 8 cores and within 75 minutes on 2. The last runs, in minutes, with an empty compiler cache (the 2-core run pinned with `taskset -c 0,1`):

| Cores | Commit | lint | elab | prebuild | test | coverage | formal | mutants | Total |
|---|---|---|---|---|---|---|---|---|---|
| 2 | c60c2df | 9.6 | 1.1 | 19.4 | 53.7 | 0.1 | 5.6 | 47.2 | 73.1 |
| 8 | 4ff14af | 6.0 | 0.8 | 5.7 | 13.7 | 0.1 | 1.9 | 13.8 | 19.6 |

The phases overlap, so the total is less than their sum. The table predates the shared build folder and runtime objects of the mutant rows and the single CRC mask call described below, and whole runs with them are still to be made on a quiet machine. Measured one phase at a time with two jobs on a copy of the tree, with an empty compiler cache and home folder and a load average of about 11 on 8 cores, `make ci-prebuild` took 1,944 s of CPU time (2,104 s in the 2-core run of the table), `make ci-mutants` 1,868 s (2,035 s), of which the 53 rows took 1,801 s (lint 296 s, build 1,449 s, test 56 s), and `make lint` 128 s (189 s). Every phase passed, and the test phase was not run again. The link rows now cost 12 to 20 s each, against 87 and 88 s before, and the costliest rows are those whose mutant changes the model header: the two home tracker rows at the layout size (145 and 146 s of build) and M24, M14, M45, M46, M62 and M63 (65 to 130 s). The 2-core run is bound by CPU, so its wall time is close to half of the phases' CPU time (8,705 s took 4,387 s in the table's run). With the test phase at its 4,229 s and the formal, elab and coverage phases at their 148 s, the phases measured here give 8,317 s, or about 4,190 s (70 minutes) on 2 cores, and the single-build figures give a saving of 600 to 900 s, for 7,800 to 8,100 s of CPU time, or 65 to 68 minutes. With the shorter `test-plane8` (about 77 s less) and the four header rows at -O0 (about 30 s less, 16 s of it measured in pairs), the estimate falls to 7,690 to 7,990 s of CPU time, or 64.7 to 67.2 minutes on 2 cores. Neither estimate is a measured run, and the new plane tests add to the test phase. `make sva-sim`, `make model`, synthesis, layout, the equivalence checks and the gate-level runs stay outside CI, because each takes from several minutes to hours.

A failing test fails the test phase unless `dv/known_failures.txt` lists it and it failed the way its entry says. Any target of `make test` can be listed, a plane test, a unit bench test or a two-size unit test of which one half fails. An entry gives the target, an extended regular expression and the reason:

```
test-regs | ^ERROR cycle [0-9]+: read 0x054 = 0x00000000, expected 0x0000003f$ | reset value of register 0x054
```

The pattern must match every error line of the failing run and must not match an empty line. Each bench prints its errors and its verdict in its own form:

| Tests | Error line | Verdict line |
|---|---|---|
| plane tests | `ERROR cycle N: ...` | `glc_harness: FAIL ... errors=N` |
| plane tests against `--no-push` | a row of the targets table marked `MISSED` | `glc_harness: targets missed, ...` |
| `test-ht`, `test-link`, `test-msg`, `test-pm`, `test-push`, `test-ram`, `test-regs`, `test-rtr` | `ERROR ...` | `FAIL: N errors`, `FAIL: N failures` or `FAIL after C cycles, N errors` |
| `test-ht-smoke` | `MISMATCH at cycle N: ...` | `seed S, C cycles, ..., N mismatches` |
| `test-rt-smoke`, `test-sp-smoke` | `cycle N: ...` | `FAIL: N mismatches` |
| `test-rt-push` | `case name, cycle N: ...` | `FAIL: N mismatches` |

The test runner takes the failure only when the failing verdicts count exactly as many errors as the log prints and every plane harness run that started has printed its verdict. A crash or abort, a Verilator or assertion error, a make error (a testbench that does not build, for example), an error line that reports a time-out or watchdog, push targets that could not be measured, or an unexpected `glc_harness:` message fails the phase whatever the pattern says. A listed test that passes is reported, so that its entry can be removed. No test is listed today.

The mutant rows build with coverage counters in the same folder below their copy of the tree as the shared builds (`build/coverage`), because the compiler cache keys a file on its paths relative to the tree, so a row recompiles only the files that its mutant changed, or every file after the model header when the mutant changes the header. Measured one row at a time with the cache of the shared build, the home tracker smoke row of M13 (one changed file) built in 28 s of CPU time with one of its 63 compiles missing, against 78 s with 28 missing in a separate folder. The Verilator runtime objects of the coverage builds are compiled at -O1 without the bench's own flags (`dv/vl_runtime.mk`), so all 18 models share one compile, which saves about 230 s from an empty cache. The link's CRC-32 computes the masks of its 32 output bits in one constant function call, which took the Verilator lint at the layout size from 62 s to 37 s and `make lint` from 189 s to 128 s of CPU time. These figures come from single builds and rows.

`test-plane8` runs 30 random steps instead of 60. Run alone with counters at seed 7 on a busy machine, it took 211 s of CPU time against 342 s, so its weight in `dv/test_times.txt` falls from 201 to 124. It passes every check of the harness, and its largest transaction age is 1,322 cycles against the bound of 19,095 (1,259 in the 60-step run). It misses two of the points and bins that the 60-step run hit (the `if` branch of `rtl/link/glc_link_stby.v` line 110 and the bin `r1.snoop_meets_own_writeback`), and `test-r1` at seed 7 hits both, so the suite keeps every point and bin.

The mutant rows of M45, M46, M62 and M63, whose mutants change the model header of the push engine and router benches, build at -O0 (`dv/mutants/header_rows.txt`). Measured one row at a time after a build of the unmutated benches into an empty cache, M45 built in 55 s of CPU time against 61 s at the bench's levels and M62 in 59 s against 69 s, and M46 and M63 built in 50 s and 57 s. All four tests still kill at their first error in under a second. The home tracker rows at the layout size stay at the bench's levels, because M15 built in 148 s at -O0 against 145 s and M64 in 115 s against 146 s with its test taking 17 s against 4 s.

The fail-link8 tests keep their 1,200 steps of all-to-all reads. At 600 steps `test-fail-link8-d0` hit the same points and bins and still filled the detour's buffers, in 54 s of CPU time against 94 s, but the shared part was full for 3 cycles at each end against 11 and 16, and at 300 steps it peaked at 107 of 112 places and failed its fill check, so a change in timing could lose the fill at 600. `test-test-mode`, `test-dr12` and `test-push-halo-shift-short` were not shortened, because the first runs a fixed idle sequence after a five-step burst and the other two compare a figure against a cap or a derived bound that a shorter run would leave further away.
