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
  and per tracker entry bank, the standby policy and quiesce, and a
  `test_mode` input that holds every clock gate open for scan test
- APB4 registers for route tables, timers, predictor settings, error logs and
  counters, with an interrupt

## Build and test

```
make ci SEED=7     # what CI runs: lint, elab, test, coverage, formal and mutants
make lint          # Verilator -Wall and slang on both build sizes
make test SEED=7   # unit and plane tests on a fixed seed
make elab          # design lint of the whole design for latches, loops and drivers
make mutants       # the drawn one-line faults of the units whose tests pass
make coverage      # line, branch and functional coverage over make test, as CI runs it
make formal        # SymbiYosys proofs of six units
make sva-sim       # the proved checkers on the unit tests in the simulator
make model         # protocol models, outside CI
make synth         # full-size synthesis at the slow corner, outside CI
make synth-units   # each unit synthesized alone at full size, outside CI
make pnr           # layout at the layout size at both corners, outside CI
make equiv-synth-units  # layout-size netlists against the RTL, outside CI
make gate-plane    # a plane test on the layout-size netlist, outside CI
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

`make run-customer` runs these four lines as written. Each must finish
within 20 minutes on an idle machine of 8 cores. The harness evaluates the
instances on several host threads, as few as give the shortest cycle on
the cores it may use, and prints its progress and plane cycles a second.
The times below were measured with the four targets of `make run-customer`,
one after the other, on a machine of 8 cores with nothing else running
(load average 1.1 at the start), with the harness built at -O2 from commit
4c6db3e, whose RTL and harness are those of this release. Every line meets
its 20 minutes.

| Line | Make target | Plane cycles | Wall time | Cycles a second | Host threads | Result |
|------|-------------|--------------|-----------|-----------------|--------------|--------|
| Halo with push | `make run-halo` | 556,547 | 8.0 minutes | 1,156 | 8 | pass, 98.5% of 38,400 halo reads from the push buffer |
| Halo with `--no-push` | `make run-halo-no-push` | 823,573 | 7.1 minutes | 1,944 | 8 | pass |
| Random sharing, failed link | `make run-fail-link` | 57,056 | 0.8 minutes | 1,204 | 4 | pass |
| Idle after a burst | `make run-idle-power` | 100,487 | 1.5 minutes | 1,106 | 8 | pass, every link in standby 526 cycles after the last transaction, highest duty 0.00% |

The tools used for each step, with their versions, are listed in
`tools/README.rst`.

### Continuous integration

CI runs `bash .ci/run` on a clean clone. It installs the packages, checks
that the tools which come with the machine are there, and runs `make ci
SEED=7 JOBS=$(nproc)`. `make ci` runs the phases below. Each keeps its log in
`build/logs/ci-PHASE.log`, and the run ends with the result, wall time and
CPU time of every phase. A failing phase fails the run.

| Phase | What it runs | When | Priority |
|---|---|---|---|
| `lint` | `make lint` | beside the shared builds | lowered by 5 |
| `elab` | `make elab` | beside the shared builds | lowered by 5 |
| `prebuild` | the plane harness and every unit testbench, built with coverage counters by one make over every core | first | normal |
| `test` | `make test` on those builds (`make coverage-tests`) | after the shared builds | normal |
| `coverage` | `make coverage-report` over the test phase's data | after the tests | normal |
| `formal` | `make formal`, one proof at a time for every four cores, within 40 minutes | beside the tests | normal |
| `mutants` | `make mutants` with the equivalence proofs | beside the tests | lowered by 5 |

The test run is the coverage run. Every model is built once, with
Verilator's line counters, and the tests run on these builds one per core,
longest first after `dv/test_times.txt`, so the short tests fill the cores
beside the long ones. Each test program writes its counts when it ends, and
the coverage phase merges them and checks every unit against 90% of its
lines and of its branches and every functional bin of the test plan. The
counters cost about 40% in build and in run time (`doc/test_plan.rst`,
"Coverage"). Each model's C++ goes through a compiler cache in
`build/ccache`, which the mutant rows share.

The unit testbenches compile their construction and initial code (the
`__Slow` files of the verilated model) at -O0 and the rest at -O1, because
that code runs once and, with coverage, holds the registration of every
counter. Built one at a time with `COVERAGE=1` and the compiler cache off,
the home tracker bench fell from 393 to 313 s of CPU time at full size and
from 175 to 110 s at the layout size, the link benches from 84 to 79 s at
full size and from 85 to 80 s at the layout size, and the router benches
went from 88 to 91 s at full size and from 81 to 77 s at the layout size,
906 s in all before and 748 s after. A run of each layout-size bench at
seed 7 changed by under a second.

The proofs keep normal priority and the mutant rows run at lower priority,
so the rows mostly use cores that the tests leave idle. Neither is lowered
further, because both have wall-clock limits: 900 s for each proof and for
each mutant row's test, and 40 minutes for the whole proof phase.

Each mutant row copies the tree, builds its test's testbench and runs the
test within the row's 900 s limit, while the design lint of the mutated
design runs beside it at the layout size. The layout size differs from the
full size only in its counts and depths, and its lint takes about a third of
the CPU time (5 s against 15 s for the whole design). Run on the 53 rows
whose line is still there, it refused M18 and M26 and took the rest, as the
full-size lint did. The build stays outside that limit, because a busy
machine can take longer than that to build the full-size home tracker
testbench. A row that the layout-size half of a two-size unit test kills
names that half (`mutant-ht-pnr`, `mutant-link-pnr`, `mutant-msg-pnr`,
`mutant-regs-pnr` and `mutant-rtr-pnr`, kept in `dv/mutants/mutants.mk`), so
it builds only the small bench. The push engine's rows run `mutant-push`,
the push test with a tenth of its random traffic, because each of them fails
in the directed cases that run first. A row that the first, full-size run of
`test-link` or `test-rtr` kills runs that run alone (`mutant-link-full`,
`mutant-rtr-full`) and skips the layout-size build. The rows of the
single-size benches run `mutant-ht-smoke`, `mutant-rt-smoke`,
`mutant-sp-smoke`, `mutant-rt-push` and `mutant-pm`, each its unit test's
line, and the RAM row runs the macro half of `test-ram` alone
(`mutant-ram-macros`). Every bench stops at its first error in these targets
(`+maxerr=1`, `--maxerr 1` or `--maxerr=1`), which fails it as the full
error count would. The 20 rows on the link, router and push engine targets
stayed killed with these stops, and their tests took 43 s of CPU time in all
at seed 7 (`make mutants` with `MUTANT_IDS`, coverage builds), where a
killed link row had run its bench on for 97 to 353 s of wall time after its
first error.

In CI the rows build with coverage counters, as the shared builds do, and
share their compiler cache. A mutant that changes a model's header changes
its precompiled header too, so only about half of the rows' compiles came
from the cache in the 8-core run below. A row writes no coverage data, and
its result line gives the CPU time of its lint, build and test. The rows
start longest first after `dv/test_times.txt`, which weighs each mutant
target by the CPU time of a row on it, so the phase ends on short rows. A
mutant whose testbench does not build is reported as not killed and fails
the run.

The equivalence proofs of M16, M30 and M37 run one after another beside the
rows. The directory proof of M16 runs its two solver processes on bitwuzla,
which proves it in about 30 s of wall time and 27 s of CPU time. On yices
the same proof took 481 s of CPU time and 467 s of wall time on a busy
machine, and about 17 minutes of wall time in the 8-core run below. The same
miter with the drawn M24 line in place of M16 fails its base case on
bitwuzla, so the proof still tells a changed directory apart.

A failing test fails the test phase unless `dv/known_failures.txt` lists it
and it failed the way its entry says: the run printed its FAIL line, and
every error it printed matches the entry's pattern. A crash, a build
failure, a time-out or another check firing fails the phase. The test phase
prints the wall and CPU time of every test and writes them to
`build/coverage/logs/test_times.txt`.

The table gives the wall time of each phase of `bash .ci/run`, in minutes,
on a clean clone with an empty home folder, so the compiler cache starts
empty. The 2-core runs were pinned with `taskset -c 0,1`. In the run of this
release, layout, equivalence and plane runs kept the other cores busy for
its first 50 minutes and left them idle after that. The 8-core runs had the
machine to themselves. The phases overlap as described above, so the total
is less than their sum. CI must end within 30 minutes on 8 cores and within
75 minutes on 2.

| Cores | Commit | lint | elab | prebuild | test | coverage | formal | mutants | Total |
|---|---|---|---|---|---|---|---|---|---|
| 2 | the release before the row lint at the layout size, the first-error stops of the single-size benches and the M16 proof on bitwuzla | 7.3 | 1.0 | 20.9 | 68.1 | 0.1 | 7.0 | 76.1 | 97.0 |
| 8 | the same | 6.2 | 0.9 | 6.5 | 15.8 | 0.1 | 2.8 | 17.9 | 24.4 |
| 2 | c60c2df, whose tests, builds and CI flow are those of this release | 9.6 | 1.1 | 19.4 | 53.7 | 0.1 | 5.6 | 47.2 | 73.1 |
| 8 | 4ff14af, this release | 6.0 | 0.8 | 5.7 | 13.7 | 0.1 | 1.9 | 13.8 | 19.6 |

Both runs of this release meet their targets, and every phase passed: the
73 tests, coverage with 88 of 88 functional bins, the 21 proofs and the
mutant rows. The 2-core run took 4,387 s and its phases 8,705 s of CPU
time (prebuild 2,104 s, test 4,229 s, mutants 2,035 s), against 10,918 s
before. The 8-core run took 1,174 s, with 9,080 s of CPU time (prebuild
2,364 s, test 4,132 s, mutants 2,244 s). The mutant phase fell most: the
directory proof of M16 went from some 480 s of CPU time on yices to 27 s on
bitwuzla, the row lint runs at the layout size, and the single-size unit
benches stop at their first error. The 2-core total is within two minutes
of its limit, so a slower machine or a busier one can take it past 75
minutes. Later commits than those in the table change only the docs, the
layout and equivalence flow and the protocol models, none of which CI
runs.

`make sva-sim`, `make model`, `make synth`, `make synth-units`, `make pnr`,
the equivalence checks (`make equiv-synth`, `make equiv-synth-units`, `make
equiv-routed`) and the gate-level runs (`make gate-reset`, `make
gate-plane`, `make gate-latency`) stay outside CI, because each takes from
several minutes to hours.

## Release 1.0

Release 1.0 is the first release of the bridge with every unit and feature
of the specification built and tested at the top level: the directory, the
home and requester trackers with the push buffer, the push engine with its
predictor and throttle, the socket port, the message layer, the router with
its detour route set, the three links with replay, retrain and standby, the
power manager with its clock gates and `test_mode`, and the APB4 registers.
Software reads register map version 2 in `ID.VERSION` (`ID` reads
0x474C4302), and `sw/glc_regs.h` is the header of that map.

The release is not signed off. The full-size design misses 360 MHz in
synthesis by 88.7 ps on three end points, and the quiet halo on eight
sockets serves 65.9% of its reads from the push buffer against 70% in its
200-step run, as the table and the known issues below say. No test shows
data corruption or a hang.

### Results

Each figure was measured on the committed design with the make target named,
unless the row says otherwise.

| Figure | Target | Make target | Result |
|---|---|---|---|
| Pass-through hop, link in to link out | 4 cycles or fewer | `make test-latency` | 4 cycles, every hop measured, met |
| Socket request to first link flit, uncontended | 6 cycles or fewer | `make test-latency` | 6 cycles, met |
| Busy flit slots per link direction, all-to-all one-hop reads, 4 sockets | at least 85% | `make test-dr11` | 95.3% to 95.4% at seed 7, 0.238 to 0.242 completed reads a cycle per direction, no Retry or CreditGrant flits, met |
| Busy flit slots per link direction, all-to-all one-hop reads, 8 sockets | at least 85% | `make test-dr11-8` | 94.4% to 94.7% at seed 7, 0.238 completed reads a cycle per direction, no Retry or CreditGrant flits, met |
| Halo neighbor reads that hit the push buffer | at least 70% | `make test-push-halo` | 98.5% (37,824 of 38,400) at seed 7, met |
| Halo read latency against `--no-push` | at least 40% lower | `make test-push-halo` | 94.7% lower (12.4 against 235.4 cycles), met |
| Halo link flits per step against `--no-push` | no rise | `make test-push-halo` | 961.0 against 1,150.1 payload flits a step (192,192 against 230,016), met; the push half took 556,547 plane cycles in 22.7 minutes and the `--no-push` half 823,573 in 26.0 minutes, on 2 host threads beside other jobs |
| Quiet halo neighbor reads that hit the push buffer, 8 sockets | at least 70% | `make test-push-halo-quiet` | 65.9% at seed 7 (`PUSH_USED` 25,320 of 38,400; 25,041 hits seen at the sockets, and 24,577 of the 37,248 reads from step 6 on, 66.0%), missed |
| Quiet halo read latency against `--no-push` | at least 40% lower | `make test-push-halo-quiet` | 64.9% lower (82.7 against 235.4 cycles), met |
| Quiet halo link flits per step against `--no-push` | no rise | `make test-push-halo-quiet` | 1,033.9 against 1,150.1 payload flits a step, met; the push half took 791,067 plane cycles in 21.5 minutes and the `--no-push` half 925,959 in 16.7 minutes, on 3 host threads beside other jobs |
| Random-share unread pushes | below 2% of remote reads | `make test-push-share`, `make test-push-share-failed` | 0.00%, and 0.00% with the failed link, met, but no push was issued in either run (619 and 591 remote reads); on an earlier version of this release, before the timing and throttle changes |
| Random-share link flits against `--no-push` | within 3% | `make test-push-share`, `make test-push-share-failed` | +0.00% (11,005 against 11,005), and +0.00% with the failed link (13,432 against 13,432), met; each run with push was the same as without; on the same earlier version |
| Shifted halo, pushes never read, 4 sockets | at most the derived bound | `make test-push-halo-shift-short` | 128 against a bound of 128 at seed 7, met |
| Shifted halo, extra link flits per step against `--no-push`, 4 sockets | at most the derived bound | `make test-push-halo-shift-short` | +26.7 against at most 53.3 (400.0 against 373.3), met |
| Skipping halo, pushes never read, 4 sockets | at most the derived bound | `make test-push-halo-skip-short` | 192 against a bound of 288 at seed 7, met |
| Skipping halo, extra link flits per step against `--no-push`, 4 sockets | at most the derived bound | `make test-push-halo-skip-short` | +58.7 against at most 120.0 (250.7 against 192.0), met |
| Migratory sharing, pushes never read, 4 sockets | at most the derived bound | `make test-push-migratory-short` | 64 against a bound of 128 at seed 7, met |
| Migratory sharing, extra link flits per step against `--no-push`, 4 sockets | at most the derived bound | `make test-push-migratory-short` | +22.0 against at most 88.0 (252.0 against 230.0), met |
| Shifted halo, pushes never read, 8 sockets | at most the derived bound | `make test-push-halo-shift` | 352 of 1,120 issued against a bound of 600 at seed 7 (0.092 per remote read against 0.156), met, on the version before the throttle change |
| Shifted halo, extra link flits per step against `--no-push`, 8 sockets | at most the derived bound | `make test-push-halo-shift` | +41.3 against at most 125.0 (1,177.3 against 1,136.0), met, on the version before the throttle change |
| Skipping halo, pushes never read, 8 sockets | at most the derived bound | `make test-push-halo-skip` | 352 of 480 issued against a bound of 592 at seed 7 (0.162 per remote read against 0.272), met, on the version before the throttle change |
| Skipping halo, extra link flits per step against `--no-push`, 8 sockets | at most the derived bound | `make test-push-halo-skip` | +68.0 against at most 123.3 (644.0 against 576.0), met, on the version before the throttle change |
| Migratory sharing, pushes never read, 8 sockets | at most the derived bound | `make test-push-migratory` | 128 of 320 issued against a bound of 384 at seed 7 (0.222 per remote read against 0.667), met, on the version before the throttle change |
| Migratory sharing, extra link flits per step against `--no-push`, 8 sockets | at most the derived bound | `make test-push-migratory` | +34.7 against at most 176.0 (546.7 against 512.0), met, on the version before the throttle change |
| Lost arm requests, 48-line halo on 4 sockets, delay fixed at 4,096 cycles | at least the lines over 32 at each home | `make test-push-overflow-short` | 128 against at least 64 at seed 7 (48 lines at each home, 256 pushes issued), met |
| Wall time of each of the customer's four harness lines on an idle machine of 8 cores | 20 minutes or less | `make run-customer` | 8.0, 7.1, 0.8 and 1.5 minutes (halo, halo with `--no-push`, failed link, idle after a burst), every line passing, met ("Build and test") |
| Time from last transaction to all links in standby | 1,000 cycles or fewer | `make run-idle-power` | 526 cycles on eight sockets, met, on the RTL of this release with armed pushes kept through idle; `make test-idle-power-short` and `make test-idle-read-first` check it in every CI run |
| Clock-enable duty when idle | below 5% | `make run-idle-power` | 0.00% on every instance, met (same run) |
| CI on a clean clone with an empty home folder | within 30 minutes on 8 cores and 75 minutes on 2 | `bash .ci/run` (`make ci`) | 19.6 minutes on 8 cores and 73.1 minutes on 2 (`taskset -c 0,1`), every phase passing, met ("Continuous integration") |
| One-line RTL faults | every one killed, proved equivalent, or one of at most two waived | `make mutants` | 65 rows: 47 killed, 2 proved equivalent (M16, M37), 2 waived (M21, M27), 14 out of the table (M01, M02, M04, M12, M23, M44, M47 to M49, M52, M58 and M61 lost their lines, M18 and M26 are refused by the design lint), met in `bash .ci/run` at seed 7 |
| Line and branch coverage per unit | at least 90% of lines and of branches | `make coverage` | every unit at 97.8% or more of its lines and 98.1% or more of its branches (design 99.4% and 99.2%, 42 waived locations), and 88 of 88 functional bins hit over the 73 tests of `make test` at seed 7, met in `bash .ci/run` |
| Proofs of the key properties | every proof passes | `make formal` | all 13 proofs and 8 cover tasks pass, every proof unbounded and every cover reached, in 115 s within `bash .ci/run` on 8 cores; the push, router input, router credit and tracker pool proofs run at reduced sizes (`doc/test_plan.rst`, known issues) |
| Message protocol model, three sockets | no error, each run within 5 minutes | `make model-msg`, `make model-msg-remote-writers`, `make model-msg-consults`, `make model-msg-two-lines` | no error in the whole state space of every run: one line in three runs that each leave out one part (remote writes, consults or pushes) kept by another, 237,108, 268,720 and 148,968 states in 10, 10 and 6 s of verifier time (40, 41 and 42 s for the whole target), and two lines of one home, 831,492 states in 32 s (61 s); two threads each, one run at a time, at a load average of 4.0 to 8.8 on eight cores, met |
| Directory pipeline protocol model | no error, liveness included, each run within 300 s | `make model-pipe`, `make model-pipe-one-bank`, `make model-pipe-one-set` | no error and liveness holds in the whole state space of every run: two sets with three requests on two banks, 217,737 states in 17 s of verifier time (26 s for the whole target), and on one bank, 199,113 states in 28 s (36 s), and one set with four requests, 72,309 states in 4 s (13 s); same conditions as the row above, and the whole of `make model` took 259 s, met |
| Setup slack at 360 MHz, full size, slow corner, before layout | no negative slack | `make synth` | -88.7 ps worst, -144.0 ps total on three end points of the home tracker's directory issue stage, missed; the synthesis estimate of the routed result is +36 ps |
| Setup slack per unit at 360 MHz, full size, slow corner | no negative slack | `make synth-units` | every unit meets; `glc_sp`, `glc_dir`, `glc_regs` and `glc_pm` keep 280 ps or more, and `glc_link` +279.7 ps, `glc_rt` +240.0 ps, `glc_ht` +183.9 ps, `glc_rtr` +94.1 ps, `glc_msg` +82.4 ps and `glc_push` +50.1 ps do not (`syn/README.rst`) |
| Every net routed, no router DRC violation, no negative setup or hold slack at 360 MHz at the slow and fast corners, layout size, unit by unit | as stated | `make pnr`, `make pnr-summary` | met by all ten units on the RTL of this release: worst WC setup +90.5 ps in `glc_push`, worst BC hold +4.0 ps in `glc_rt`, with a 50 ps hold margin for `glc_sp` and `glc_rtr`, 80 ps for `glc_rt`, and for `glc_ht` its outputs aimed 80 ps further (WC setup +218.7 ps, BC hold +18.6 ps); `make pnr-summary` over the ten units passes (`syn/README.rst`, "Layout results") |
| Synthesized netlist equal to the RTL, layout size | proved | `make equiv-synth-units`, `make equiv-synth` | eight units and the top's wiring proved on an earlier version; `glc_rt`, `glc_ht` and the whole top undecided after 1,500 s, which counts as a failure; not run again |
| Routed netlist equal to the RTL | proved | `make equiv-routed-UNIT`, `make equiv-top-wiring` | proved for all ten routed units on the RTL of this release, the eight units other than the trackers in 6 to 127 s each, `glc_rt` module by module with its table checked inside the unit (160 s) and `glc_ht` module by module (156 s), and the top's wiring (4 s), met |
| Synthesized netlist from unknown state | plane test and latency test pass, every control output known after reset | `make gate-plane`, `make gate-latency`, `make gate-reset` | all three pass at seed 1 on the layout-size netlist of the RTL of this release: 25,815 cycles of `plane2` with no error, hops of 4 cycles and requests of 6, every control output known for 824 cycles of reset, met |

Beside the seed 7 of CI, `make test SEED=11` passed all 73 tests on
builds without coverage counters. `make test SEED=12` had passed the first
48 tests to finish, the long ones among them, when it was stopped for lack
of time, and none had failed. The other 25 were not run at seed 12. `test-halo`, `test-halo-no-push` and
`test-fail-link4` keep the customer's seeds (7 and 3), so they only repeat
their seed 7 runs, and `test-power-toggle` also runs the two seeds after
`SEED`.

Per-unit synthesis figures, the layout runs and the netlist checks are in
`syn/README.rst`, the proofs and coverage in `doc/test_plan.rst`, and the
protocol models in `doc/models.rst`.

### Known issues

- Timing at full size (`make synth`): -88.7 ps worst and -144.0 ps total
  on this release, with three failing end points, the kind register of the
  home tracker's directory issue stage (`u_ht.u_sched.dir_kind_reg`), each
  from the demoted-head register of the allocation stage
  (`apply_front_onehot_reg`) through the drop check of the directory issue
  pick's groups, the round robin over the groups and the 256-to-1 field
  select (38 cells). The synthesis estimate of the routed result is +36 ps,
  and two runs of `make synth` on this RTL gave the same figures.
  This release registers the readies and valids of the socket port in
  two-entry skids, registers `phy_awake` in the link and the links' stalls
  for the router, splits the 256-entry picks of both trackers into
  registered groups and registers the directory lock mask (Design review,
  rows T1 to T4, T9 and T10). An earlier run of the same changes, before
  the fixes of rows T9 and T10 and the learned push delay, ended at +10.5 ps,
  so runs of close RTL still move by about 100 ps. The previous version,
  without these changes, ended at -181.3 ps.
- Timed alone (`make synth-units`, `syn/README.rst`), `glc_sp` (+420.5 ps),
  `glc_dir` (+547.4 ps), `glc_regs` and `glc_pm` keep the 280 ps margin
  that the timing work asked for, and `glc_link` (+279.7 ps), `glc_rt`
  (+240.0 ps), `glc_ht` (+183.9 ps), `glc_rtr` (+94.1 ps), `glc_msg` (+82.4
  ps) and `glc_push` (+50.1 ps) do not. Every unit meets with no negative
  slack. The worst path of `glc_ht` alone is the one that fails in the whole
  top. `glc_push` lost its margin with the learned push delay: its worst
  path now runs from the report's reader port (`ht_push_rpt_reader`)
  through the reader's delay select and the learned-delay choice into the
  delay registers, and a restructure that compares every consumer's age
  ahead of the report did not help (+25.5 ps). Registering the report at
  the push engine's input would close it at the cost of a cycle on every
  delay update, and was not done.
- The layout (`make pnr`) is made unit by unit, because the whole top at
  the layout size (645,000 cells) did not route in two attempts. All ten
  units are laid out from the logic of this release and routed with every
  net, no router DRC violation and no negative setup or hold slack at WC
  and BC, and `make pnr-summary` over the ten units, each named with its
  run folder, passes (`syn/README.rst`, "Layout results"). Several units
  needed more than the common 20 ps hold margin. `glc_rtr` missed hold at
  BC by 14.0 ps on 69 outputs and `glc_sp` by 5.0 ps on one output, and
  both meet every check with 50 ps. The first layouts of `glc_rt` and
  `glc_ht` missed hold at BC on outputs, by 39.2 ps on 140 end points and
  by 129.0 ps on 155. `glc_rt` meets every check with 80 ps, at the price
  of 173,315 repair buffers in 434,292 cells. In `glc_ht` five outputs of
  the scheduler got no hold buffer at all, because their nets also feed
  the module's own logic and the repair would not pad in front of those
  loads, and the other 150 outputs lost up to 71 ps of hold between the
  repair's estimate and sign-off. A margin of 160 ps for every end
  congested global routing. Its final layout gives each output that shares
  its net a buffer of its own and aims only the outputs 80 ps past the 20
  ps margin, and meets every check (WC setup +218.7 ps, BC hold +18.6 ps,
  `make pnr-ht PNR_VARIANT=final`). The thinnest figures are BC hold in
  `glc_rt` (+4.0 ps), `glc_link` (+6.0 ps), `glc_msg` (+6.3 ps) and
  `glc_rtr` (+6.6 ps), and WC setup in `glc_push` (+90.5 ps, from
  `dir_push_arm_addr` to `ev_push_arm_lost`, through the unit without a
  register).
- The port budgets take the clock tree's insertion delay as a source
  latency of 440 ps, the figure of the `glc_rt` tree, at both corners. The
  trees of the routed units are 70 to 363 ps at WC, so the budget is
  conservative there, and at BC, where the trees are about half as long,
  hold repair adds many buffers on the outputs (29,447 of the 55,371 cells
  of `glc_sp`, 41,541 of the 154,638 of `glc_msg`).
- Equivalence: the routed netlists of all ten units and the top's wiring
  are proved equal to their RTL (`make equiv-routed-UNIT`, `make
  equiv-top-wiring`). The synthesized netlists of `glc_rt`, `glc_ht` and the
  whole top were not checked again since they ended undecided after 1,500
  s.
- Routed equivalence of the trackers: the layout took out the drivers of
  kept-module outputs that only the bound checkers read and the tracker
  leaves open (`hit_open`, `victim_in_ready`, bits of `used`), so the
  first layouts' modules did not match their RTL. The layout hook of the
  kept modules now keeps those drivers, and the trackers were laid out
  again with it. The layout also leaves unread input pins of kept modules
  on nets without a driver when repair renames a net (119 bits of
  `entry_addr` at `glc_rt_home_in`), and the check wires each such pin to
  its signal from the synthesized netlist first, only where nothing inside
  the module reads it. `glc_rt_table` alone gets no answer, because its
  registers run on the four bank clocks that the unit hands in, so the
  target checks it inside the unit's job with the other modules as boxes.
  That job compares every output of the unit and every box pin, but not
  the table's `hit_open`, which only the checkers read (`syn/README.rst`,
  "Routed equivalence of the trackers").
- The gate-level runs were made at seed 1 (`make gate-reset`, `make
  gate-latency`) and at seeds 1 and 7 (`make gate-plane`) only, and the
  plane harness sees only the ports of the netlist, so the clock enable,
  tracker bank, presence and bound checks are off there (`syn/README.rst`,
  "Netlist checks"). The two error-log interrupts that `gate-plane` prints
  (socket 1 at cycle 34 with code 2, socket 0 at cycle 52 with code 12) are
  the refusals that the `plane2` scenario causes on purpose, and the RTL run
  prints them at the same cycles. The harness had counted no error-log
  interrupt other than tracker timeouts and link codes. It now fails on any
  interrupt that the scenario does not cause on purpose. It reads the log
  only when `irq` rises, so an error that follows an expected one before
  firmware clears the log is not seen. `plane2` and `err-rsp` clear the
  log after their expected errors, but `test-reset-ports` keeps the expected
  code 5 of socket 2 to the end, so a later error on that instance would
  show only as the overflow bit that the test expects anyway.
- The halo targets (`make test-push-halo`) were measured once, at seed 7,
  on the final design, with the harness on 2 host threads and other jobs on
  the same six cores. Its push half took 22.7 minutes and its `--no-push`
  half 26.0 minutes, 409 and 528 plane cycles a second. The customer's two
  halo lines, the same runs as these halves, took 8.0 and 7.1 minutes on 8
  host threads of an idle machine (`make run-halo`, `make
  run-halo-no-push`), with the same three figures.
- The random-share push runs issue no push on this version (seed 3, with
  and without the failed link), so each is the same run as without push and
  the unread-push figure says nothing about the throttle. `test-dr12` arms
  a push on every ownership grant and checks the throttle bound, and the
  wrong-guess workloads check the bounds of the push engine section.
- Push still spends link flits on wrong guesses, within the bounds that the
  confidence rule and the throttle allow. At seed 7 the runs with push
  carry more payload flits a step than without: 7.1% on 4 sockets on the
  shifted halo, 30.6% on the skipping halo and 9.6% on migratory sharing,
  and on 8 sockets, measured before the throttle change, 3.6%, 11.8% and
  6.8%. The confidence rule lets one wrong
  push per line through at every change of consumer and up to two at every
  migration, and only the throttle limits the pushes of the steps in which
  the consumer does not read.
- The quiet halo on 8 sockets is at the hit target only in short runs. In
  this workload every producer computes for four `PM_IDLE` periods after
  its halo writes and rewrites every other line meanwhile. The push engine
  now sets a consumer's delay on an UNUSED report to the age of the
  consumer's earliest push since its last report (design review rows L1 to
  L5). A run of 16 steps at seed 7, by hand with `--push-trace`, served
  1,502 of the 1,920 halo reads from step 6 on from the push buffer (78.2%
  against 70%), up from 776 (40.4%) before the change, with 192 pushes never
  read (24 a home) against 472 (59 a home). The training still takes two
  steps of wrong pushes, because the engine's count stops while its gate is
  closed (row L3), and the second step sets delays of 1,843 to 2,005 cycles,
  past the reads of the last lines written (row L5). About 4 reads a home
  are then missed in each step, with no report that shortens the delay, and
  their charges stay in the throttle bucket. From step 11 or 12 the
  throttle holds back 3 to 8 arms a home in each step, and steps 12 to 15
  served 131 to 136 of their 192 reads (68% to 71%), so a long run is
  expected to fall below the target. The same 16 steps with
  `--against-no-push` give the three push figures over the whole run: 2,124
  of 3,072 halo reads served by the push buffer (69.1%, missed, since the
  figure includes the training steps), mean latency 76.9 against 232.5
  cycles (66.9% lower, met) and 1,094.8 against 1,128.0 payload flits a
  step (met). Before the change the push half gave 40.9%, 137.7 cycles
  (40.8% lower) and 1,197.0 flits a step, a rise. The short run on 4 sockets (`make
  test-push-halo-quiet-short`) serves all 384 reads from step 6 on at seeds
  1 and 7.
- The long quiet halo (`make test-push-halo-quiet`, 200 steps at seed 7)
  misses the hit target: 65.9% of its halo reads by `PUSH_USED`, and
  24,577 of the 37,248 reads from step 6 on (66.0%) seen as hits at the
  sockets. Its latency (64.9% lower) and flit (1,033.9 against 1,150.1 a
  step) targets are met. Taken 20 steps at a time from step 12, the hits
  were 71.4%, 69.7%, 69.6% and 61.1%, and 61.8% in steps 100 to 116, so
  the hit rate falls over the run. Up to step 76 most steps served 118 to
  138 of their 192 reads and two steps in every seven 140 to 160, and
  from step 77 on the steps served 98 to 136. Two causes are seen in a
  16-step trace. Until the throttle bites, a push whose delay falls due
  after the consumer's read has left serves that read in flight, and
  neither a late kill nor a report shortens the delay or takes the charge
  out of the throttle bucket. Once the bucket is full, the throttle holds
  back the first arms of every step, because the USED reports of the
  previous step's pushes come only with the next write snoops, and those
  lines are never pushed.
- The hit figure of the push targets is `PUSH_USED` over the halo reads,
  and `PUSH_USED` also counts a push that serves a read already on its way
  to the home. Such a read waits for the home like a miss, and the sockets
  do not count it as a hit. In a 16-step quiet halo on 8 sockets at seed 7,
  run by hand with `--push-trace`, 32 reads a step in steps 7 to 10 were
  served this way, all of them reads of the lines that each producer writes
  last, and the run's `PUSH_USED` was 2,120 against 1,960 hits at the
  sockets. The target figure can therefore read higher than the hits. The
  quiet halo's own check from step 6 on counts only the hits at the sockets.
- A SnpInv of an unread pushed line can meet the consumer's own RdOwn of
  the line. The line leaves the push buffer when the requester tracker
  allocates the RdOwn, and only a snoop that finds it there answers with
  `PUSHED`, so the answer depends on which comes first at the tracker, and
  `PUSH_UNREAD` counts the line once either way. The reference model now
  accepts `PUSHED` for a line that the own request has taken only when the
  tracker took the snoop on `msg_rt_snp` no later than it allocated the
  request on `sp_rt_req`, both read at the tracker's ports. The
  specification does not say how many cycles after `msg_rt_snp` the snoop
  looks at the buffer, so either answer passes for a snoop taken at or
  before the allocation. `make test-push-snoop-race` moves the snoop across
  the allocation a cycle at a time. At seed 7 the tracker answered with
  `PUSHED` when it took the snoop two or more cycles before the allocation
  and without it from one cycle before on, every answer that left before
  the allocation carried `PUSHED`, and `PUSH_UNREAD` rose by one on every
  line. `make test-dr12` passed at seed 7 with the tightened model and
  met the race three times, each a `PUSHED` answer to a snoop that the
  tracker took no later than it allocated the socket's own request. A
  netlist build cannot read the tracker's ports, so there the model keeps
  its earlier allowance of 16 cycles after the `s_req` transfer. The model
  still does not require `PUSHED` from a snoop that finds the line in the
  buffer, because it does not follow replacements in the buffer, and its
  check that PushAck drops a push meeting an own request still allows 16
  cycles (64 for a WriteBack) after the `s_req` transfer.
- The review rows of the timing and quiet-plane changes are covered as
  `doc/design_review.rst` says, with two gaps. Row T5's plane case runs
  as `make test-test-mode-push`, outside `make test` because it takes 210 s
  of CPU. The requester tracker bench offers the three ejection lanes' merged
  stream on its one input rather than a message on each lane (row T4).
  `test-ht` accepts a push kill after any hit RdShared or WriteBack,
  because the bench does not track the last reader and writer, so it does
  not check that every such access kills.
- One poll of each instance does not prove that a plane quiesced under
  traffic has drained. This follows from reasoning and no test shows it.
  A home can read quiesced while a request to it is still on a link, and
  the requester's CompAck for that transaction can then still be in the
  routers after every instance has read 1. An instance that the CompAck
  reaches goes busy, its quiesced flag falls, and a route table write there
  gets PSLVERR. At plane init, before traffic, this cannot happen, and
  `test-err-rsp` and `test-dr8`, which quiesce after traffic, saw no
  refused write.
- The push, router input, router credit and tracker pool proofs
  (`make formal`) run at reduced sizes (4 push slots, an 8-flit input
  buffer, a 4-flit pool, 16 tracker entries), so a fault that shows only
  at larger sizes is left to the simulation checkers. The link proof also
  holds with the link's `quiet` test forced true on a copy of the RTL, so
  none of its properties depends on that test.
- The message model checks one line in three runs, because the run with
  every part in (2,707,820 states) took 245 s of its 300 s limit at a load
  average of 23 and ran out of time at 38 to 45. No run has a push, a
  consult and a requester's write on the line at once, and the two-line run
  keeps only what the lines share (`doc/models.rst`). `make model` stays
  outside CI.
- The pipeline model at full size (four requests over two sets, 3,451,369
  states on two banks) ran out of the 300 s limit at a load average of
  about 15 while proving liveness, on two banks and on one. `make model-pipe` and
  `make model-pipe-one-bank` now keep both sets with three requests
  (217,737 and 199,113 states, 17 s and 28 s of verifier time, 26 s and 36 s
  for the whole target) and `make model-pipe-one-set` keeps four requests on
  one set (72,309 states, 4 s, 13 s), measured at a load average of 4.0 to
  8.8. No run has four requests over both sets, so a demotion never meets an
  operation on the other set and two victims never wait in the FIFO at once.
- In test mode the tracker timeout tick counters and the requester
  tracker's timeout scan also move on the extra clock edges, so with
  `TRK_TIMEOUT` set a timeout can be reported in another cycle than with
  `test_mode` low. No test covers this.
- The design lint (`make elab`) prints about 300 warnings (SV-258) per size
  about registers whose clock passes through the clock-gate wrapper, which
  the lint reads as a black box. Most are the tracker entry registers behind
  their bank gates. The gated clocks come only from the wrapper.
- The requester tracker's testbench checks every cycle that a bank's clock
  enable is high while the bank has an arrival or a busy entry, and low
  otherwise. The specification does not say how long an entry stays busy
  after its CompAck, so the check allows two cycles there, a figure read
  from the RTL. The link's wake check allows up to twice the idle flits
  that credit stalls cause on top of the one held-back flit in every 8
  cycles, which is loose at the layout size.
- Mutant M21 (a reset value in the home tracker entry) and M27 (a line
  buffer write order at a bank clash) are waived with their reasons in
  `dv/mutants/waivers.tsv`. M02, M23, M44, M47 to M49 and M58 stay in the
  table but are out of the runs, because their lines were rewritten.
- The first read after the plane has gone idle waits for every link on its
  path to wake in turn, 860 cycles for three hops in `make run-idle-power`.
- The transaction bound of the specification's "Failed link" section is a
  budget, not a proof, and leaves out waits for a full directory set, so
  `test-r3` runs with its own bound of 60,000 cycles. In the failed-link
  tests the largest transaction ages are 975 to 2,608 cycles against derived
  bounds of 18,931 to 43,323.
- The DAT ejection queues of eight flits add about 6,000 flops to the
  message layer (area up about 30%). The home tracker's data pick still
  refuses a line in about 28% of cycles for bank writes and empty picks,
  which is the next limit if more throughput is wanted. These changes had no
  design review of their own.
- `glc_top.v` and `glc_ht.v` are longer than 600 lines, almost all of it
  port lists, declarations and connections.
- An earlier version of the home tracker lost coherence under the
  set-thrash stress (`test-model-pipeline` at seeds 2, 3, 5 and 8). A
  back-invalidation placed in front of a head that had not looked up could
  still let that head load into the directory issue register in the same
  cycle, and it then issued while the back-invalidation ran. The current
  design holds lookups while a victim is placed and masks the demoted head,
  so it cannot reach that case; `test-model-pipeline` keeps the stress.
- The design lint (`make elab`) warns that the home tracker's data pick
  reads its lane room with a route table port of 3, the home's own socket,
  past the end of its three lanes (SV-276). A simulator then reads X and a
  netlist any value.
- The home tracker testbench at the layout size failed at seed 3 on the
  previous version, in the push phase under random traffic, with a resend
  of a RdOwn after its CreditGrant that got Retry. On this release `make
  test-ht SEED=3` passes (its runs at seeds 3 and 1003). The cause of the
  earlier failure was not found, so it may only have moved.
- The test phase accepts a listed failure only from a log with a line that
  starts with `glc_harness: FAIL`. The unit benches end with their own
  `FAIL` lines, so a unit bench test (`test-ht`, `test-link`, `test-rtr`,
  `test-push` and the others) that fails can never be accepted from
  `dv/known_failures.txt` and always fails the phase. No unit bench test
  is listed there today.
- The plane harness builds cubes of 2, 4 or 8 sockets only.

## Departure from the socket interface

The socket interface asks for one 256-bit data channel each way. The bridge
has two independent data lanes each way instead. One lane carries at most
half a line a cycle, which caps the links near 67% busy, while the 85%
throughput target needs 0.64 lines, or 1.28 beats, a cycle each way.
