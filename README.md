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
make ci SEED=7     # what CI runs: lint, test, elab and mutants
make lint          # Verilator -Wall and slang on both build sizes
make test SEED=7   # unit and plane tests on a fixed seed
make elab          # design lint of the whole design for latches, loops and drivers
make mutants       # the drawn one-line faults of the units whose tests pass
make model         # protocol models, outside CI
make formal        # SymbiYosys proofs of six units, outside CI
make sva-sim       # the proved checkers on the unit tests in the simulator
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
| Busy flit slots per link direction, all-to-all one-hop reads, 4 sockets | at least 85% | `make test-dr11` | 100.0% at seeds 7 and 3, 0.250 completed reads a cycle per direction, no Retry or CreditGrant flits, met |
| Busy flit slots per link direction, all-to-all one-hop reads, 8 sockets | at least 85% | `make test-dr11-8` | 91.2% to 91.3% at seeds 7 and 3, 0.228 completed reads a cycle per direction, no Retry or CreditGrant flits, met |
| Halo neighbor reads that hit the push buffer | at least 70% | `make test-push-halo` | 98.5% (37,824 of 38,400 reads, `PUSH_USED`), met on an earlier version, not measured on this one (see known issues) |
| Halo read latency against `--no-push` | at least 40% lower | `make test-push-halo` | 95.2% lower (11.1 against 232.8 cycles), met (same runs) |
| Halo link flits per step against `--no-push` | no rise | `make test-push-halo` | 961.0 against 1,150.1 payload flits a step, met (same runs) |
| Random-share unread pushes | below 2% of remote reads | `make test-push-share`, `make test-push-share-failed` | 0.00%, and 0.00% with the failed link, met, but no push was issued in either run (619 and 591 remote reads) |
| Random-share link flits against `--no-push` | within 3% | `make test-push-share`, `make test-push-share-failed` | +0.00% (11,005 against 11,005), and +0.00% with the failed link (13,432 against 13,432), met; each run with push was the same as without |
| Shifted halo, pushes never read, 4 sockets | at most the derived bound | `make test-push-halo-shift-short` | 128 against a bound of 128 at seed 7, met |
| Shifted halo, extra link flits per step against `--no-push`, 4 sockets | at most the derived bound | `make test-push-halo-shift-short` | +37.3 against at most 53.3 (410.7 against 373.3), met |
| Skipping halo, pushes never read, 4 sockets | at most the derived bound | `make test-push-halo-skip-short` | 128 against a bound of 288 at seed 7, met |
| Skipping halo, extra link flits per step against `--no-push`, 4 sockets | at most the derived bound | `make test-push-halo-skip-short` | +48.0 against at most 120.0 (240.0 against 192.0), met |
| Migratory sharing, pushes never read, 4 sockets | at most the derived bound | `make test-push-migratory-short` | 64 against a bound of 128 at seed 7, met |
| Migratory sharing, extra link flits per step against `--no-push`, 4 sockets | at most the derived bound | `make test-push-migratory-short` | +22.0 against at most 88.0 (252.0 against 230.0), met |
| Shifted halo, pushes never read, 8 sockets | at most the derived bound | `make test-push-halo-shift` | 352 of 1,120 issued against a bound of 600 at seed 7 (0.092 per remote read against 0.156), met |
| Shifted halo, extra link flits per step against `--no-push`, 8 sockets | at most the derived bound | `make test-push-halo-shift` | +41.3 against at most 125.0 (1,177.3 against 1,136.0), met |
| Skipping halo, pushes never read, 8 sockets | at most the derived bound | `make test-push-halo-skip` | 352 of 480 issued against a bound of 592 at seed 7 (0.162 per remote read against 0.272), met |
| Skipping halo, extra link flits per step against `--no-push`, 8 sockets | at most the derived bound | `make test-push-halo-skip` | +68.0 against at most 123.3 (644.0 against 576.0), met |
| Migratory sharing, pushes never read, 8 sockets | at most the derived bound | `make test-push-migratory` | 128 of 320 issued against a bound of 384 at seed 7 (0.222 per remote read against 0.667), met |
| Migratory sharing, extra link flits per step against `--no-push`, 8 sockets | at most the derived bound | `make test-push-migratory` | +34.7 against at most 176.0 (546.7 against 512.0), met |
| Lost arm requests, 48-line halo on 4 sockets, delay fixed at 4,096 cycles | at least the lines over 32 at each home | `make test-push-overflow-short` | 128 against at least 64 at seed 7 (48 lines at each home, 256 pushes issued), met |
| Time from last transaction to all links in standby | 1,000 cycles or fewer | `make run-idle-power` | 431 cycles on eight sockets, met; `make test-idle-power-short` checks it in every CI run |
| Clock-enable duty when idle | below 5% | `make run-idle-power` | 0.00% on every instance, met (same run) |
| One-line RTL faults (63 drawn) | every one killed, proved equivalent, or one of at most two waived | `make mutants` | rows 1 to 52 before the shared bank gate: 42 killed, 3 proved equivalent, 2 waived, 5 out of the table (3 lines rewritten, 2 refused by the design lint); M47 to M49 have since lost their lines, and of the rows run again after the move (`MUTANT_IDS="M51 M53 M54 M55" make mutants`) M51 and M53 were killed and M54 and M55 survived until `test-rt-smoke` gained its bank enable check, which kills both; of M56 to M63, drawn last on the standby, power manager, push buffer and route set lines and run alone (`MUTANT_IDS="M56 M57 M58 M59 M60 M61 M62 M63" make mutants`), M58, M59, M62 and M63 were killed, M56 was killed after the link test gained its held-flit check, M60 and M61 were killed after both moved from `test-rt-smoke` to `test-rt-push`, and M57 was killed after the link test gained its wake hold-back check; each of these rows took 1 to 6 minutes on a busy machine |
| Line and branch coverage | 90% | none | not run yet |
| Setup slack at 360 MHz, full size, slow corner, before layout | no negative slack | `make synth` | -30.5 ps worst, -102.9 ps total over six end points, missed; the synthesis estimate of the routed result is +1 ps |
| Every net routed, no router DRC violation, no negative setup or hold slack at 360 MHz at the slow and fast corners, layout size | as stated | `make pnr` | not reached: global routing did not converge, so nothing was routed in detail (see `syn/README.rst`) |

Per-unit synthesis figures are in `syn/README.rst` (`make synth-units`).

## Departure from the socket interface

The socket interface asks for one 256-bit data channel each way. The bridge
has two independent data lanes each way instead. One lane carries at most
half a line a cycle, which caps the links near 67% busy, while the 85%
throughput target needs 0.64 lines, or 1.28 beats, a cycle each way.

## Known issues

- Timing at full size (`make synth`): -30.5 ps worst and -102.9 ps total
  before layout, after five runs that each mended the worst paths of the
  one before (from -347.3 ps). Six end points fail, in the requester
  tracker's snoop pick and push buffer and in the home tracker's directory
  issue pick (`syn/README.rst`). Runs of unchanged RTL moved these paths by
  30 to 60 ps, and the estimate of the routed result is +1 ps. Timed alone,
  `glc_rt` misses by 260.1 ps from its `rt_msg_rsp_ready` input into the
  entry registers behind its bank gates, and `glc_ht` meets with +0.3 ps,
  while both met by 68 ps or more with their entries on the unit clock. The
  cause of that loss was not found.
- The halo figures come from the two runs of `make test-push-halo` on an
  earlier version, started side by side by hand (552,141 cycles with push
  and 817,939 without), before the timing changes and the tracker bank
  gates. On this version the target was started and stopped after 61
  minutes and 13 minutes of CPU, still in its run with push, because it got
  about a fifth of a core on a loaded machine. So the halo targets are not
  measured on this version. `make test` carries `test-push-halo-short` and
  `test-halo`.
- The random-share push runs issue no push on this version (seed 3, with
  and without the failed link), so each is the same run as without push and
  the unread-push figure says nothing about the throttle. `test-dr12` arms
  a push on every ownership grant and checks the throttle bound, and the
  wrong-guess workloads check the bounds of the push engine section.
- Push still spends link flits on wrong guesses, within the bounds that the
  confidence rule and the throttle allow. At seed 7 the runs with push
  carry more payload flits a step than without: 10.0% on 4 sockets and
  3.6% on 8 on the shifted halo, 25.0% and 11.8% on the skipping halo, and
  9.6% and 6.8% on migratory sharing.
  The confidence rule lets one wrong push per line through at every change
  of consumer and up to two at every migration, and only the throttle
  limits the pushes of the steps in which the consumer does not read.
- The instance idle drop takes every armed push once the plane has been
  quiet for `PM_IDLE` cycles (128 after reset), so a push whose delay
  outlasts the quiet start of a barrier is dropped rather than sent. A
  first run of the overflowing halo with a 4,096-cycle delay issued no push
  for this reason, and the overflow runs now set `PM_IDLE` to 65,535.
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
- A test listed in `dv/known_failures.txt` is reported as a known failure
  whatever makes it fail, a crash or a build failure included.
- The layout (`make pnr`) has not reached detailed routing. The clock tree
  and hold repair were met, but global routing stayed over capacity.
- Line and branch coverage, formal proofs, the gate-level run and the
  equivalence check of the routed netlist are not set up yet.
- `make formal` does not pass yet and stays outside CI (2,722 s for the
  whole run, three proofs at a time). On this shared, heavily loaded machine
  (load average near 37 on 8 cores) the link proof, the push engine's slot
  and throttle proofs and three cover tasks ran out of their limit,
  where the link proof had closed by PDR in 281 s in a run of its own. The
  two bounded proofs did not reach their depth within the limit. The
  register map proof fails at 0x17C (`PUSH_ARM_LOST`), which the register
  block does not decode yet. `doc/test_plan.rst`, "Formal proofs", has the
  table.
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
