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
   |  push buffer (*)    |         |                     |    +-----------+
   +----------+----------+         +----------+----------+<-->+-----------+
              |                               |               |push engine|
              |                               |               |    (*)    |
   +----------v-------------------------------v----------+    +-----------+
   |                     message layer                   |
   +-----------+---------------+---------------+---------+    +-----------+
               | lane 0        | lane 1        | lane 2       | registers |
   +-----------v---------------v---------------v---------+    |  (APB4)   |
   |              router, 4 ports, 8 VCs each            |    +-----------+
   +-----------+---------------+---------------+---------+    +-----------+
               |               |               |              |   power   |
         +-----v----+    +-----v----+    +-----v----+         | manager(*)|
         |  link 0  |    |  link 1  |    |  link 2  |         +-----------+
         +-----+----+    +-----+----+    +-----+----+
               |               |               |
             PHY 0           PHY 1           PHY 2

(*) not built yet
```

## Features

- 32K-entry, 16-way snoop-filter directory in four single-port SRAM banks,
  with an owner or 8-bit presence vector per line
- 256 home-tracker entries with per-line ordering, per-source reservation, a
  shared pool, Retry and CreditGrant
- 256 requester-tracker entries that resolve request and snoop races
- A socket port with four channel types each way and two 256-bit data lanes
- A message layer with one virtual channel per message class and three lanes
  to the router
- A four-port router with eight VCs per port, virtual cut-through on shared
  128-flit input buffers, lookahead routing and fused age-first allocation,
  with e-cube routing and a detour route set for a failed link
- Three 384-bit links with CRC-32, sequence numbers, go-back-N replay from a
  128-flit buffer, piggybacked credits, retrain and link-down reporting
- APB4 registers for route tables, timers, predictor settings, error logs and
  counters, with an interrupt
- Producer-consumer push, clock gating and link standby are planned (see
  Known issues)

## Build and test

```
make ci SEED=7     # what CI runs: lint, test, elab and mutants
make lint          # Verilator -Wall and slang on both build sizes
make test SEED=7   # unit and plane tests on a fixed seed
make elab          # design lint of the whole design for latches, loops and drivers
make mutants       # the drawn one-line faults of the units whose tests pass
make model         # protocol models, outside CI
make synth         # full-size synthesis at the slow corner, outside CI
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

## Measured results

Figures measured on the committed design. A figure whose feature is not built
is marked so.

| Figure | Target | Make target | Result |
|---|---|---|---|
| Pass-through hop, link in to link out | 4 cycles or fewer | `make test-latency` | 4 cycles, every hop measured |
| Socket request to first link flit, uncontended | 6 cycles or fewer | `make test-latency` | 6 cycles |
| Busy flit slots per link direction, all-to-all one-hop reads, 4 sockets | at least 85% | `make test-dr11` | 86.5% to 86.6% at seeds 7 and 3, with 0.216 to 0.217 completed reads a cycle per direction and no Retry or CreditGrant flits |
| Busy flit slots per link direction, all-to-all one-hop reads, 8 sockets | at least 85% | `make test-dr11-8` | 70.6% at seeds 7 and 3, with 0.176 to 0.177 completed reads a cycle per direction and no Retry or CreditGrant flits, missed |
| Halo neighbor reads that hit the push buffer | at least 70% | none | push not built |
| Halo read latency against `--no-push` | at least 40% lower | none | push not built |
| Halo link flits per step against `--no-push` | no rise | none | push not built |
| Random-share unread pushes | below 2% of remote reads | none | push not built |
| Random-share link flits against `--no-push` | within 3% | none | push not built |
| Time from last transaction to all links in standby | 1,000 cycles or fewer | none | standby not built |
| Clock-enable duty when idle | below 5% | none | clock gating not built |
| One-line RTL faults (30 drawn) | every one killed, proved equivalent, or one of at most two waived | `make mutants` | 24 killed, 3 proved equivalent, 1 waived, 2 out of the table because the design lint refuses them |
| Line and branch coverage | 90% | none | not run yet |
| Setup slack at 360 MHz, full size, slow corner, before layout | no negative slack | `make synth` | -217 ps worst, -20.2 ns total, missed; the synthesis estimate of the routed result is 0 ps |
| Setup and hold slack at 360 MHz, slow and fast corners, layout size | no negative slack | none | layout not run yet |

Per-unit synthesis figures are in `syn/README.rst` (`make synth-units`).

## Departure from the socket interface

The socket interface asks for one 256-bit data channel each way. The bridge
has two independent data lanes each way instead. One lane carries at most
half a line a cycle, which caps the links near 67% busy, while the 85%
throughput target needs 0.64 lines, or 1.28 beats, a cycle each way.

## Known issues

- The push buffer, the push engine, clock gating and link standby are not
  built. The power manager has only its quiesce part. Standby and the AWAKE
  answer are reserved in the link encoding, the requester tracker sends the
  push flags of SnpRsp as zero, and the directory's push-arm output is left
  unconnected. The push, standby and idle figures above cannot be measured.
- `test-dr2` and `test-dr3` fail because their push sequences need the push
  engine (listed in `dv/known_failures.txt`).
- Throughput on eight sockets: all-to-all one-hop reads keep each link
  direction 70.6% busy against the 85% target (`make test-dr11-8`, listed
  in `dv/known_failures.txt`). The links, the router and the message layer
  have almost nothing queued. The limit is the directory: the home tracker
  offers one operation at a time, and the directory refuses an operation
  whose bank it writes back in the cycle in which the operation would read.
  The workload brings runs of lines in one bank, so the directory takes one
  lookup every other cycle, about 0.53 a cycle against the 0.64 needed, and
  about 85 home tracker entries wait for their lookup. Four sockets need
  0.43 lookups a cycle and meet the target.
- Timing at full size (`make synth`): the worst path, -217 ps before
  layout, runs inside the router from the credit register of an ejection
  lane through the space test and both allocation stages. About 640 ps of
  it are the unbuffered fan-out of that register. The path from a link's
  receive register through the CRC check into the router's allocation no
  longer appears among the worst endpoints, because the router now offers
  an arriving flit only when no queued VC can go. Alone, `glc_rtr` misses
  by -114 ps on the same kind of path (estimate +122 ps), and `glc_sp`
  passes with +1.7 ps (see `syn/README.rst`).
- Layout (`make pnr`), line and branch coverage, formal proofs, the
  gate-level run and the equivalence check of the routed netlist are not set
  up yet. Only the floorplan step of the layout flow was tried.
- `glc_top.v` and `glc_ht.v` are longer than 600 lines, almost all of it
  port lists, declarations and connections.
- The message-level protocol model needs about 250 s of its five-minute
  budget on an idle machine and checks one line per run (`make model`).
- An earlier version of the home tracker lost coherence under the
  set-thrash stress (`test-model-pipeline` at seeds 2, 3, 5 and 8). The
  current version passes seeds 1 to 20 of that stress, but the cause of the
  earlier failure was not isolated.
- The plane harness builds cubes of 2, 4 or 8 sockets only.
