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
make lint          # Verilator -Wall and slang on both build sizes
make test SEED=7   # unit and plane tests on a fixed seed
make elab          # design lint of the whole design for latches, loops and drivers
make model         # protocol models, outside CI
```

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

None of the figures below has been measured yet.

| Figure | Target | Make target | Result |
|---|---|---|---|
| Pass-through hop, link in to link out | 4 cycles or fewer | `make test` | not measured yet |
| Socket request to first link flit | 6 cycles or fewer | `make test` | not measured yet |
| Busy flit slots per link direction, all-to-all one-hop reads | at least 85% | `make test` | not measured yet |
| Halo neighbor reads that hit the push buffer | at least 70% | `make test` | not measured yet |
| Halo read latency against `--no-push` | at least 40% lower | `make test` | not measured yet |
| Halo link flits per step against `--no-push` | no rise | `make test` | not measured yet |
| Random-share unread pushes | below 2% of remote reads | `make test` | not measured yet |
| Random-share link flits against `--no-push` | within 3% | `make test` | not measured yet |
| Time from last transaction to all links in standby | 1,000 cycles or fewer | `make test` | not measured yet |
| Clock-enable duty when idle | below 5% | `make test` | not measured yet |
| Line and branch coverage | 90% | `make coverage` | not measured yet |
| Setup and hold slack at 360 MHz, slow and fast corners, layout size | no negative slack | `make pnr` | not measured yet |
| Setup slack at 360 MHz, full size | no negative slack | `make synth` | not measured yet |

## Departure from the socket interface

The socket interface asks for one 256-bit data channel each way. The bridge
has two independent data lanes each way instead. One lane carries at most
half a line a cycle, which caps the links near 67% busy, while the 85%
throughput target needs 0.64 lines, or 1.28 beats, a cycle each way.

## Known issues

- The push buffer, push engine and power manager are not built (only the
  power manager's quiesce exists). Standby is reserved in the encoding but not
  built.
- The `model`, `coverage`, `pnr` and `synth` make targets are not in place
  yet, so the figures that depend on them cannot be measured.
- No test yet covers the design review findings. Each has a planned test in
  the design review document.
