Test plan
=========

The bridge is verified at three levels. The protocol models in rumur check
the message protocol and the home tracker's directory pipeline before and
beside the RTL. Unit testbenches in C++ over Verilator drive the hardest units
alone against models of their neighbours. The plane harness joins two to eight
complete instances through PHY models, puts a socket model behind each, and
checks every completion and data value against a transaction-level reference
model. Every test starts from random register state (``--x-initial unique``)
and runs with the bound SVA checkers on. Expected values come from the
testbench's own models, written from the specification, never from the RTL.

Every target below is part of ``make test`` and takes ``SEED``. A test fails
on any mismatch, assertion or cycle watchdog.

Unit testbenches
----------------

==================  ==========================================================
Target              What it covers
==================  ==========================================================
``test-rtr``        Router with random traffic on every port, lane and VC,
                    random stalls and credit delays: no loss, duplication or
                    reordering per VC, lookahead fields, whole-packet space
                    before a head leaves, credits back at the end, every VC's
                    reserve usable while the shared pool is full, a fairness
                    bound, the 2-cycle router share of the hop, reset in
                    traffic and a transfer in the first cycle after it.
``test-link``       Two links through a PHY model with 8 to 48 cycles of
                    latency and seeded bit errors: every CRC against zlib,
                    errors on the second flit of a data packet, on idle flits
                    that carry acks and credits and on replay requests, a full
                    replay buffer, replay timeouts, a long run at a bit error
                    rate of 1e-6 without link-down, retrain with flits in the
                    replay buffer, reset in traffic.
``test-ram``        RAM wrappers on flops and on the macro models against a
                    reference array, and the macro chosen for each size.
``test-ht``         Home tracker with the directory, driven as up to seven
                    remote requesters, the home socket's consults and memory:
                    directed flows, DR1, DR3, DR4, DR5, random traffic with a
                    tiny pool, a filled set that forces back-invalidation,
                    reset in traffic.
``test-msg``        Message layer with its lanes looped back through a router
                    model: every message intact on the right channel, order
                    per class, the credit rule, the one-cycle packing stage.
``test-regs``       Register block: reset values from the register
                    description, every writable field, PSLVERR cases, W1C
                    interrupt status, counters, error log, reset in traffic.
``test-ht-smoke``,  Short directed bring-up benches of the home tracker, the
``test-rt-smoke``,  requester tracker and the socket port.
``test-sp-smoke``
==================  ==========================================================

Plane tests
-----------

============================  ==================================================
Target                        What it covers
============================  ==================================================
``test-plane2``               Two sockets end to end: reads, ownership,
                              upgrades, write-backs and consults.
``test-plane4``,              Random sharing on four and eight sockets with
``test-plane8``               multi-hop routing and backpressure on every
                              socket channel, four sockets at a bit error rate
                              of 1e-6.
``test-plane-reset``          Whole-plane reset in mid-traffic, then requests
                              in the first cycle after reset.
``test-latency``              Pass-through hop (4 cycles or fewer) and socket
                              request to first link flit (6 cycles or fewer).
``test-top-regs``             Register reset values and PSLVERR at the top.
``test-dr1`` to               Directed cases of the design review (see the
``test-dr5``                  design review document).
``test-dr11``,                All-to-all one-hop reads on four and on eight
``test-dr11-8``               sockets (DR11), PHY latency 24, memory latency
                              100: every link direction at least 85% busy.
                              Completed reads per cycle and the share of Retry
                              and CreditGrant flits are printed per direction
                              beside the figure.
``test-r1``, ``test-r3``,     Directed cases of the second review.
``test-r2-upgrade``
``test-model-fix-a``,         Counterexamples of the protocol models, driven
``test-model-fix-b``,         from the socket ports.
``test-model-pipeline``
``test-harness-standin``      The harness against a transaction-level stand-in
                              bridge, to show that its checks work without RTL.
============================  ==================================================

Throughput workload
-------------------

DR11 keeps 192 reads in flight at every socket, eight cores with 24
outstanding reads each, spread evenly over the neighbors (96 a neighbor on
four sockets, 64 on eight). At 85% a link pair completes 0.2125 reads a
cycle in each direction, and an uncontended read takes about 195 cycles, so
the bandwidth-delay product of a pair is about 40 reads. The workload holds
well over that, so the links and not the workload set the figure. Every
line is read once, so there is no sharing. The figure is taken over 5,000
cycles, starting 3,000 cycles after the first request.

Planned
-------

These cases wait for features that are not built. Each becomes a directed
plane test when its feature lands.

* Push: a push arriving while the consumer's own read of that line is in
  flight, the producer re-requesting ownership while its downgrade is on the
  link, back-invalidation of an armed line, a push to a full push buffer, a
  push to a consumer with its own RdOwn, Upgrade or WriteBack outstanding
  (R2, R4), DR2, the push parts of DR3, DR8, DR12 and DR13, and model fix c.
* Standby: an error forced on each standby command flit (DR6), and a wake
  that crosses the standby handshake (R5).
* Power: the idle target (every link in standby and clock-enable duty below
  5% within 1,000 cycles of the last transaction).
* Coverage: line and branch coverage with Verilator and the cover points of
  this plan, once every unit runs at the top level.
