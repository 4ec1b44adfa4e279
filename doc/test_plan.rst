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

Every target below is part of ``make test`` and takes ``SEED``, except the
shortened customer runs, which keep the customer's seeds. A test fails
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
                    traffic and a transfer in the first cycle after it,
                    and the detour tables of a failed link at full load on
                    mostly set-1 traffic, with the router at the failed
                    link and after the detour hop: every buffer fills,
                    everything drains, nothing goes back to set 0 or
                    toward the failed link.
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
``test-dr5``, ``test-dr11``   design review document).
``test-r1``, ``test-r3``,     Directed cases of the second review.
``test-r2-upgrade``
``test-model-fix-a``,         Counterexamples of the protocol models, driven
``test-model-fix-b``,         from the socket ports.
``test-model-pipeline``
``test-harness-standin``      The harness against a transaction-level stand-in
                              bridge, to show that its checks work without RTL.
``test-halo``,                The customer's runs, shortened, on the customer's
``test-halo-no-push``,        seeds: halo with and without push on eight
``test-fail-link4``,          sockets, random sharing on four sockets with link
``test-idle-power``           2:0 failed at a bit error rate of 1e-6, and
                              idle after a burst with the power report. Every
                              report line reads the bridge's counters over
                              APB, or says that its feature is not built.
``test-fail-link8-d0`` to     A failed link in each dimension of the 8-socket
``test-fail-link8-d2``        cube, declared by the firmware procedure of the
                              interface specification, once under random
                              sharing and once under all-to-all reads that
                              fill the input buffer behind each detour hop
                              (seen through the returned credits). The
                              transaction bound of the specification is
                              checked at the sockets and by the trackers'
                              own timeout.
``test-link-cut``             A link cut in traffic: each end with flits to
                              deliver goes down with error 8 and raises the
                              interrupt, and the harness stops with the link
                              down and the stuck transactions listed. The
                              harness run fails by design and the target
                              checks that it failed for this reason.
``test-reset-ports``          Whole-plane reset in mid-traffic, then in the
                              first cycle after it a request, a consult,
                              answers for idle snoop slots on ``s_rsp`` and
                              both ``s_dat`` lanes, every ``m_*`` ready high
                              and an APB read. The answers must be dropped
                              and logged as error 5.
``test-ber-short``            Bit errors at 1e-6 with errors forced on the
                              second flit of data packets, every link
                              replaying, the bridge's CRC and payload
                              counters against the PHY model.
============================  ==================================================

Every plane test also runs the port checker of the top (ready low and
nothing offered while in reset) and reports a link that stops sending, with
the error log of its instance.

Runs outside ``make test``
--------------------------

=====================  =========================================================
Target                 What it runs
=====================  =========================================================
``run-halo``,          The customer's four harness command lines exactly as
``run-halo-no-push``,  written (``run-customer`` runs all four).
``run-fail-link``,
``run-idle-power``
``run-ber-long``       A long run at a bit error rate of 1e-6 in which every
                       link replays many times, with errors forced on the
                       second flit of data packets and counted in the report.
=====================  =========================================================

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
