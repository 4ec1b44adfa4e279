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

Release 1.0 builds every unit and feature of the specification and tests
them at the top level. Software reads register map version 2 in
`ID.VERSION` (`ID` reads 0x474C4302). No test of `make test` shows data
corruption or a hang.

This version repairs ten faults seen at the ports of the previous one: an
Upgrade that the socket sent while a SnpInv of its line was on its way to
it, inside the bridge or offered on `m_snp`, which completed with
`UPGRADE_DONE` for a lost copy after a read that a push had served; a
deadlock of the socket port between held snoop answers, snoop lines and a
WriteBack on one data lane; a WriteBack on the tag of a push-served read
that took that read's late data; a link that could not leave standby while
its PHY stayed awake; a retrain that a crossing REPLAY brought down; ready
and valid outputs, `irq`, `phy_sleep` and `phy_wake_out` high in the first
cycle of reset; home tracker timeouts that were never reported; an unknown
request opcode dropped without an error; registers that moved on clock
edges of a gated unit with `test_mode` high; and pool checkers that fired
on a legal write of the home tracker split. Each has a plane test and a
unit bench case that fail on the previous RTL. The link's INIT_ACK hold-off
count also keeps its value minus one in a register, which gives the same
count in every cycle and keeps the late gate enable off its carry. The
synthesis at full size, the top's wiring proof and the gate-level runs were
made on the RTL of commit 0e5f88e, which is this release's. The three units
that it changes, `glc_sp`, `glc_rt` and `glc_link`, were laid out and their
routed netlists proved from commits c2214d9, e5506a8 and 043b723, whose RTL
of those units is this release's, and the other seven units' layouts are of
earlier commits whose RTL of those units is the same. No layout took an ECO
or a metal change, so the tree holds no ECO scripts.

## Results

Each figure was measured with the make target named, at seed 7, except the
random-share rows (seed 3) and the idle and gate-level rows (seed 1). The
figures of `make test`, `make coverage`, `make formal` and `make mutants`
come from the CI run of commit 4fe20a7, and the later commits change only
documents. A row says on which RTL when it is not this release's.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Pass-through hop, link in to link out | 4 cycles or fewer | 4 cycles, met | `make test-latency` |
| Socket request to first link flit | 6 cycles or fewer | 6 cycles, met | `make test-latency` |
| Busy flit slots per link direction, all-to-all one-hop reads, 4 sockets | at least 85% | 97.0% to 97.9%, no Retry or CreditGrant flits, met | `make test-dr11` |
| The same, 8 sockets | at least 85% | 93.8% to 94.2%, met | `make test-dr11-8` |
| Halo reads that hit the push buffer, 8 sockets | at least 70% | 98.5% (37,824 of 38,400 hits at the sockets), met | `make run-halo` |
| Halo read latency and link flits against `--no-push` | 40% lower, no rise | 94.7% lower (12.4 against 235.4 cycles), 961.0 against 1,150.1 flits a step, met | `make run-halo`, `make run-halo-no-push` |
| Quiet halo reads that hit the push buffer, 8 sockets | at least 70% | 98.2% (37,712 of 38,400 hits at the sockets, every read from step 6 on), met | `make test-push-halo-quiet` |
| Quiet halo latency and link flits against `--no-push` | 40% lower, no rise | 94.4% lower (13.2 against 235.4 cycles), 964.4 against 1,150.1 flits a step, met | `make test-push-halo-quiet` |
| Quiet halo on 4 sockets, reads from step 6 that hit | at least 70% | 384 of 384, met | `make test-push-halo-quiet-short` |
| Random-share unread pushes | below 2% of remote reads | 0.17% of 592 remote reads with the failed link, met; no push issued without it (606 remote reads) | `make run-fail-link`, `make test-push-share` |
| Random-share link flits against `--no-push` | within 3% | +0.00%; +0.12% with the failed link, met | `make test-push-share`, `make test-push-share-failed` |
| Pushes never read and extra flits, wrong-guess workloads | at most the derived bounds | every short form within its bounds in `make test` | `make test-push-halo-shift-short`, `-skip-short`, `make test-push-migratory-short` |
| Time of each customer line, 8 cores | 20 minutes or less on an idle machine | 5.5, 8.8, 0.7 and 1.7 minutes, one at a time on three cores while a 2-core CI run and other harness runs shared the machine, met | `make run-customer` |
| Last transaction to every link in standby, 8 sockets | 1,000 cycles or fewer | 368 cycles, met | `make run-idle-power` |
| Clock-enable duty when idle, `UNIT8_EN` counted | below 5% | 0.00% on every instance, met | `make run-idle-power` |
| The same with lines armed at the start of the idle window | 1,000 cycles, below 5% | 333 and 368 cycles, 0.00% in both windows, met | `make run-idle-power-armed` |
| Setup slack at 360 MHz, full size, slow corner | no negative slack | +139.0 ps worst, 0 total, estimate of the routed result +23 ps, met | `make synth` |
| Setup slack per unit, full size | no negative slack, positive estimate | every unit met; the thinnest estimates are `glc_msg` at +5 ps, `glc_link` at +7 ps and `glc_rt` at +9 ps | `make synth-units` |
| Paths from an input port to an output port without a register | only those a handshake or the specification needs | 27 pairs in seven units, each listed with its reason in `syn/README.rst` | `make synth-units` |
| Layout per unit: every net routed, no DRC, no negative setup or hold slack at WC and BC | as stated | met by all ten units; worst WC setup +205.0 ps (`glc_msg`), worst BC hold +6.7 ps (`glc_link`) | `make pnr-UNIT`, `make pnr-summary` |
| Routed netlist equal to the RTL | proved | proved for all ten units, the trackers module by module, and the top's wiring | `make equiv-routed-UNIT`, `make equiv-top-wiring` |
| Layout-size netlist from unknown state | plane and latency tests pass, control outputs known after reset and low in reset | all three pass at seed 1, met | `make gate-reset`, `make gate-latency`, `make gate-plane` |
| One-line RTL faults | every one killed, proved equivalent, or one of at most two waived | 75 rows: 51 killed, 2 proved equivalent (M16, M37), 2 waived (M21, M27), 20 out of the table (line gone or refused by the design lint), met | `make mutants` |
| Line and branch coverage per unit, functional bins | at least 90%, every bin | every unit at 98.0% of lines and 98.2% of branches or more, 88 of 88 bins over the 87 tests, met | `make coverage` |
| Proofs of the key properties | every proof passes | 13 proofs and 8 cover tasks pass | `make formal` |
| Directory pipeline model | no error, liveness included, within 300 s a run | no error in three runs, 7 to 40 s of verifier time | `make model-pipe`, `-one-bank`, `-one-set` |
| Message protocol model | no error, within 300 s a run | no error in five runs, 1 to 27 s of verifier time; the models leave out the link layer, which this release changes | `make model` |

## Known issues

- The estimate of the routed result is thin at full size: +23 ps for the whole top (`make synth`), on the path from the read pointer of the home tracker's request queue into its allocation stage. Synthesis runs of close RTL move by tens of picoseconds, as the link's hold-off count did before this release.
- A push-served read gives up its line-buffer slot once the socket has taken the push's data, and the home's later DataS for it is dropped, so the beats of a WriteBack that reuses the tag enter the slot while the read's entry is still active (its `s_req` waits on `s_req_ready` until the entry frees). Beats that waited for the entry to free could deadlock, because they would hold up snoop lines on their lane.
- While a replay is due but has not started, idle flits carry the sequence number of the next new flit rather than the oldest unacknowledged one. A receiver that sees the gap asks for a REPLAY of the same flits, which does not count toward the replay limit.
- The socket-port deadlock and the pool checker faults are reproduced at full size only, by directed tests, because the plane harness builds only at full size. Random sharing on four sockets at full size, with the sockets taking `m_*` in 80% of the cycles, did not wedge on the previous RTL at seeds 1 to 6.
- The requester tracker push bench counts a read that completes from the push buffer while a PushAck for its line is still owed as served by the push, and then expects `LATE`, which the specification gives only for a read that was outstanding when the push was decided (interface, "Push at the consumer"). The push bench at commit a03ed66 fails so at seed 5.
- A push that waited for the home tracker and comes back LATE or SERVED_LATE still shortens its consumer's delay, because the report does not say that the push waited.
- A socket's newer requests can take the entry that the home tracker holds for its retried request, because the held entry goes to the source's next request, so the transaction bound's retry term assumes more than the design guarantees.
- `glc_pm` keeps a path from `push_idle` to `pm_unit_en[8]` without a register, through the push gate's quiesce term.
- `test-push-late` reads 200 cycles past the earliest arrival of a push, so a change in link wake time or PHY latency can move its reads onto that arrival.
- `test-test-mode-push` runs outside `make test` (210 s of CPU) and prints the push gate's state with lines armed instead of checking it, because the gate may close while lines are only armed.
- The 2-core CI time depends on the machine. The run of this release took 40.7 minutes, while the previous release took 70.6 minutes on a slower machine, over the 65-minute limit (Continuous integration).
- `test-ht` spent 188 s of CPU in the 8-core CI run of this release and 381 s on the slower machine of the previous one, over three times its figure before the `test_mode` runs were added. Its `test_mode` runs take about a third of its full-size half, and where the rest of the rise comes from was not measured.
- The layout is made unit by unit, because the whole top at the layout size did not route in two attempts, and hold repair adds many buffers at the fast corner because the port budgets keep 440 ps of clock latency.
- `glc_rt_table` is proved only inside its unit's equivalence job, because its registers run on four gated bank clocks.
- The synthesized layout-size netlists of `glc_rt`, `glc_ht` and the whole top were left undecided by the equivalence checker after 1,500 s on an earlier RTL and were not checked again.
- Push spends link flits on wrong guesses within the confidence rule and throttle bounds, because the confidence rule lets one wrong push per line through at every change of consumer.
- `PUSH_USED` also counts a push that serves a read already on its way to the home; the halo targets therefore count the hits seen at the sockets.
- A SnpInv of an unread pushed line that meets the consumer's own RdOwn may answer with or without `PUSHED`, because the specification does not fix when the snoop looks at the buffer.
- One poll of each instance does not prove that a plane quiesced under traffic has drained, because a CompAck can still be in the routers.
- The push, router and tracker pool proofs run at reduced sizes, so a fault that shows only at full size is left to the simulation checkers.
- No message model run has a push, a consult and a remote write on one line at once, and no pipeline model run has four requests over both sets, because those runs do not finish within five minutes. No model covers the link layer's replay, retrain and standby rules.
- The message model sends a socket's Upgrade in one step, so it has no Upgrade that waits on `s_req_ready` across the socket's take of a SnpInv. That case is checked by the socket port bench and `test-upgrade-snoop-tag` only.
- The push bench requires RdOwn for an Upgrade taken in the cycle in which a SnpInv of its line enters its slot only when the ports show it queued behind another request of the line. In the random runs at seeds 1, 2, 3 and 7 no such Upgrade occurred, so that branch of the check has not run.
- The message model's socket write rule also writes E copies while draining, because of the precedence of its guard; the poison model's copy has the parentheses and gives the same state count.
- The poison and containment model passes only with two rules that the plan lacks (a request from a recorded owner served as poisoned, and DataM for every Upgrade at a viral home), and leaves open the late messages of a timed-out home tracker entry.
- The design lint warns about registers clocked through the clock-gate wrapper, which it reads as a black box.
- The requester tracker bench allows an entry two busy cycles after its CompAck, a figure read from the RTL, because the specification does not give it.
- Mutants M21 and M27 are waived; rows whose lines were rewritten are out of the runs (`doc/test_plan.rst`, "Mutants").
- The first read after the plane has gone idle waits for every link on its path to wake in turn, about 870 cycles for three hops.
- The transaction bound leaves out waits for a full directory set, so `test-r3` uses its own bound of 60,000 cycles.
- A failing run with more errors than a bench prints (20 to 40) cannot be accepted as a known failure, because the unprinted errors could come from another check.
- `glc_top.v`, `glc_ht.v` and `glc_rt.v` are longer than 600 lines, almost all of it port lists and connections.

## Continuous integration

CI runs `bash .ci/run` on a clean clone, which installs the packages and
runs `make ci SEED=7 JOBS=$(nproc)`. The phases are lint, elab, a shared
build of every model with coverage counters, the tests on those builds,
the coverage report, the proofs and the mutant rows. Each keeps its log in
`build/logs/ci-PHASE.log`, and a failing phase fails the run. CI must end
within 30 minutes on 8 cores and within 65 minutes on 2.

On a clean clone of commit 4fe20a7 with an empty home folder, `bash
.ci/run` took 12.2 minutes on 8 cores of an otherwise idle machine and 40.7
minutes on 2 (`taskset -c 0,1`), while harness runs used the other six
cores. The phases overlap, and their wall times were, on 8
and on 2 cores: lint 2.0 and 2.7, elab 0.4 and 0.6, prebuild 2.9 and 9.6,
test 9.2 and 30.9, formal 1.3 and 2.6, and mutants 8.2 and 25.2 minutes,
with 5,686 and 4,857 s of CPU time over the phases. Both runs passed every
phase: 87 tests, every unit at 98.0% of lines and 98.2% of branches or
more, 88 of 88 bins, 21 proofs, and 51 mutant rows killed, 2 proved
equivalent and 2 waived. The machine was faster than the one of the
earlier figures, on which the 2-core run of the previous release took 70.6
minutes.

A failing test fails the test phase unless `dv/known_failures.txt` lists it
and every error line of its run matches the entry's pattern. Any test can
be listed. A crash, a build failure, an assertion, a time-out or an
unexpected harness message fails the phase whatever the pattern says, and
the failing verdicts must count exactly the errors that the log prints. No
test is listed today. `doc/test_plan.rst` gives the error and verdict lines
of each bench.
