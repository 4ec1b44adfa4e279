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
shortened customer runs, which keep the customer's seeds, and the rows that
say they stay outside it. A test fails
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
                    bound, the 2-cycle router share of the hop, no grant
                    toward a link whose stall was high a cycle before, reset
                    in traffic and a transfer in the first cycle after it,
                    and the detour tables of a failed link at full load on
                    mostly set-1 traffic, with the router at the failed
                    link and after the detour hop: every buffer fills,
                    everything drains, nothing goes back to set 0 or
                    toward the failed link.
``test-link``       Two links through a PHY model with 8 to 48 cycles of
                    latency, seeded bit errors, sleep and wake: every CRC
                    against zlib, errors on the second flit of a data packet,
                    on idle flits that carry acks and credits and on replay
                    requests, a full replay buffer after which a flit held
                    from the router leaves at the first free replay place,
                    replay timeouts, a
                    400,000-cycle busy run at a bit error rate of 1e-6
                    without link-down, retrain with flits in the replay
                    buffer, reset in traffic. Standby: entry within its bound
                    after traffic and residency while idle, the entry rule
                    checked at every sleep, errors on standby and wake
                    commands (DR6), wake racing the handshake (R5), standby
                    asked for while credits are owed, both sides waking at
                    once with flits queued at both ends, an error on the
                    first flit after wake, reset in standby and in a wake
                    with a packet in the first cycle after reset, standby not
                    allowed, ``phy_awake`` lost (error 10), and bursts with
                    standby at a high bit error rate. The router model
                    registers the stall as the router does. Replays and the
                    first ``STBY_REQ`` under a grant in every cycle, and every
                    standby probe checked against flits held or on their
                    way. In the opening traffic, under the second-flit
                    errors and around the full replay buffer, neither side
                    may send an idle flit without a command while a flit
                    that the router handed over in an earlier cycle waits
                    and a replay place is free, counted from two cycles
                    after the ack reaches the pins.
                    A side may send no flit and must hold ``phy_sleep`` and
                    ``phy_wake_out`` low in every reset cycle from the first,
                    and twelve resets of one to eight cycles start from full
                    traffic, from standby and in a wake, each kind at least
                    once. When either side's PHY stays awake as its link asks
                    it to sleep, the link must keep ``phy_sleep`` high until a
                    flit is offered, and a flit offered then on either side
                    must reach the other within both PHYs' wake delays, twice
                    the cable latency from the waking side, the latency of the
                    other direction and 24 cycles. A PHY that takes 40 cycles
                    to sleep meets wakes of either side at 60 offsets around
                    its fall, some before it and some after, and no side may
                    go down. With the replay limit at 1 and a flit offered at
                    side a, every flit from side a arrives with a bad CRC
                    until side a trains again, until both sides train with a
                    flit in flight each way, or until side a trains while side
                    b's first idle flit after side a's replay has begun is
                    turned into a ``REPLAY`` from where that replay started,
                    with a good CRC. The link must come back up without going
                    down and deliver every flit. Every idle flit that a side
                    sends from its first ``INIT`` of a retrain to its next
                    payload flit must carry that flit's ``SEQ``, which must be
                    the oldest unacknowledged one. Last, side a runs behind a
                    clock gate that the bench drives as the power manager
                    does, beside a copy of side a with ``test_mode`` high that
                    takes every clock edge and the same inputs. Every output
                    of the copy must equal side a's in every cycle, the router
                    flit, the credit and the error code only beside their
                    valids. This runs over 24 rounds from a burst to standby
                    with a PHY that sleeps after 4, 12 or 40 cycles or stays
                    awake, router frees held back by up to 2,000 cycles in
                    some rounds and a wake from either side, and over four
                    rounds in which a credit free reaches side a with its gate
                    shut and its PHY asleep. The gate must shut, and such a
                    free must arrive at least once. Each of the 24 rounds must
                    reach standby within twice the entry bound, counted from
                    the last free, credit, ack or flit still pending.
``test-link-long``  Outside ``make test``: the same with a busy run of
                    1,200,000 cycles at 1e-6 (DR7) and a longer standby run
                    with bit errors.
``test-ram``        RAM wrappers on flops and on the macro models against a
                    reference array, and the macro chosen for each size.
``test-ht``         Home tracker with the directory, driven as up to seven
                    remote requesters, the home socket's consults and memory:
                    directed flows, DR1, DR3, DR4, DR5, random traffic with a
                    tiny pool, a filled set that forces back-invalidation
                    (which must also demote a head that a directory picker
                    holds, and hold an operation in D0 behind an allocating
                    lookup of its set that then misses in the full set), a
                    demotion race in which a new head is demoted while its
                    directory picker holds it and the issue register is free,
                    which must also see a demoted head loaded into the issue
                    register in its demotion cycle, and reset in traffic.
                    The entry split is also written while entries are in
                    use. Lowered under one socket's open requests, it must
                    give that socket's next request Retry and bind exactly
                    once they have freed, and random traffic with consults
                    and pushes runs with the split rewritten every 50 to 400
                    cycles. A
                    push kill must follow a back-invalidation, an unarmed
                    grant, a hit WriteBack or a hit RdShared of its line, and
                    only the last may be late. The bench does not track the
                    last reader and writer, so it does not check that every
                    such RdShared and WriteBack kills. Its consumer model
                    answers a push that serves its own RdShared with ``KEPT``
                    and ``LATE``, which must give exactly one SERVED_LATE
                    report for that consumer and no directory update, the
                    confidence then moving only by the RdShared. ``KEPT``
                    alone gives no report and a PushAck without ``KEPT`` gives
                    DROPPED.
                    With ``TRK_TIMEOUT`` at 480, eight RdShared whose memory
                    answers after 695 cycles must each be reported with code 6
                    exactly once, within the window of the Bridge interface
                    specification (section "Tracker timeouts") counted from
                    the cycle in which the entry is written, and four whose
                    memory answers after 150 cycles must not be reported. REQ
                    messages with the opcodes 3 to 7, which name no request,
                    must each log code 4 with their line within 60 cycles and
                    leave the tracker idle, and a RdShared of the line must
                    then leave the requester in S. The tracker also runs
                    behind a unit clock gate driven as the power manager
                    drives it, in 48 short bursts with idle gaps, with pushes,
                    an overfilled set, ``TRK_TIMEOUT`` at 200 and CompAcks
                    held for 400 cycles in some bursts. The bursts run three
                    times from the same seed, twice with ``test_mode`` low and
                    once with it high, and every output of the tracker,
                    payloads only beside their valids, must equal that of the
                    first run in every cycle. Each run must shut the gate and
                    report a timeout.
``test-msg``        Message layer with its lanes looped back through a router
                    model: every message intact on the right channel, order
                    per class, the credit rule, the one-cycle packing stage.
``test-regs``       Register block: reset values from the register
                    description, every writable field, PSLVERR cases, W1C
                    interrupt status, counters, error log, the power status
                    and the write strobe toward the power manager, reset in
                    traffic.
                    ``PREADY`` and ``irq`` must be low in every reset cycle
                    from the first, and two resets in traffic, of one cycle
                    and of three, each begin with ``irq`` high.
``test-pm``         Power manager against a cycle model of its clock enables,
                    hold counters, instance idle timer, standby allow and
                    quiesce, under random idle, arrival and standby inputs and
                    random settings, with reset in work and arrivals in the
                    first cycle after it. Gating is turned off and on again
                    with the register block's timing, and every gate must stay
                    open from the cycle after each write for the hold time.
                    The tracker bank enables are counted a cycle late and only
                    under their tracker's gate, in light spells (bank 0),
                    heavy spells (every bank) and idle spells (none). Half of
                    the quiet spells keep a line armed in the push engine, and
                    in half of those a push falls due. The instance must go
                    idle with a line armed, the push engine's gate must stay
                    open while one is, and a due push must end the idle. A
                    quiet spell of 70,000 cycles with both idle times at
                    0xFFFF holds the idle and link quiet counts at their top
                    value.
``test-push``       Push engine against a cycle model of its slots: arming,
                    re-arm, kill, expiry order with a full table and the
                    request held, delay adaptation at both bounds, a late kill
                    shortening its consumer's delay, the throttle's charge,
                    refund (USED and SERVED_LATE), drain and limit (the
                    bucket, the pushes taken but not yet reported and the
                    issue register against the cap plus 32, a due push dropped
                    at the limit, and a step's first arms taken with the
                    bucket full), quiesce drops, deadlines across the wrap of
                    the cycle count (on both sides of it and on its last and
                    first values, with the earliest slot killed first or taken
                    first, each push offered exactly d + 4 cycles after its
                    arm), random traffic and reset in traffic. The engine also
                    runs behind a model of the power manager's gate, driven by
                    its own wake and busy outputs: the gate stays closed while
                    lines are only armed and opens for each arm, report,
                    remote read, kill, deadline and quiesce in the cycle after
                    it (quiesce in its own cycle), and a kill, a re-arm and
                    quiesce in the cycle after a deadline compare win over it.
                    32 lines armed before a quiet spell must all leave at
                    their deadlines, and the home tracker takes no push at a
                    deadline while two more slots fall due, which must follow
                    the first push one a cycle in deadline order. ISSUED,
                    USED, UNUSED, DROPPED and LATE reports and remote reads
                    arrive in cycles in which only they open the gate, and
                    each must reach the throttle or the delay (a due push's
                    fate at the limit shows whether the throttle saw the
                    report). Half of the random traffic runs gated, in busy
                    and quiet spells.
``test-rt-push``    Requester tracker with its push buffer against home and
                    socket models: keep and hit, drops against own RdOwn,
                    Upgrade and WriteBack, a push during the own RdShared, a
                    hit against SnpInv with ``m_dat`` stalled (DR2), the
                    Upgrade hit (DR3), a full buffer, an ErrRsp to a read
                    served by a push, a data message offered in every cycle
                    (DataS taken one a cycle, one more cycle for each
                    PushData), and random push traffic. PushAck carries
                    ``KEPT`` and ``LATE`` for a push that served the own
                    RdShared (unsent, sent, or with a second RdShared queued
                    behind it) and ``LATE`` clear otherwise: kept on an idle
                    line or after the read ended, dropped against an own RdOwn
                    or a RdShared whose answer the socket has not yet taken.
                    The random home model expects ``LATE`` exactly on the
                    pushes that served a read and no ``PUSHED`` in a later
                    snoop answer for them.
                    A WriteBack on the tag of a read that a push has served
                    must have its beats taken first, must not be taken itself
                    in the 20 cycles before the home's DataS for the read
                    arrives, and must then leave after the read's CompAck with
                    its own data. The home's DataS for a read that a push has
                    served is offered 1 to 8 cycles after the DataS of a second
                    read whose line buffer slot is in the same bank, so that in
                    one step it is taken in the cycle in which that bank is
                    read for the second read's grant data. Both reads must
                    complete once, the served one with the push's data and the
                    other with its own, each with its CompAck and with nothing
                    else sent. Snoop beats offered on lane 0 before their
                    answer, with a WriteBack's beats behind them, must all be
                    taken within 40 cycles while the answer is withheld, and
                    no data may leave before it. SnpRspData with ``SHARED``
                    and the snoop's data must follow the ``SNP_S_DATA``, and
                    the WriteBack must leave with its own data.
                    An Upgrade of a line whose SnpInv is open is offered in
                    every cycle from the SnpInv's transfer to the transfer of
                    the socket's ``SNP_I``. The socket port holds the snoops
                    back for 4 cycles, the socket takes each 2 cycles after
                    its transfer and answers 4 cycles later, and the SnpInv
                    waits behind 0 to 4 SnpInvs of other shared lines. The
                    socket holds the line in S after a read that a push
                    served, whose DataS then follows the SnpInv and is only
                    acknowledged, or after a plain read. An Upgrade taken
                    after the SnpInv's transfer must leave as RdOwn, and
                    DataM must reach the socket as ``GRANT_M`` with its
                    data, with nothing else sent. One taken in the cycle of
                    the transfer counts as taken before the SnpInv. It must
                    leave as RdOwn after the served read, behind which it
                    waits until the SnpInv has closed, and may leave as
                    either after the plain read. The same sweep on an
                    unread pushed line, whose SnpInv the tracker may answer
                    alone, needs RdOwn from a later Upgrade only when the
                    SnpInv goes to the socket, and no later Upgrade may take
                    the pushed line. In the cycle of the transfer the Upgrade
                    either takes the line, and CompUpgrade brings
                    ``GRANT_M`` with the pushed data, one used push and a
                    SnpRsp without ``PUSHED``, or leaves as RdOwn and drops
                    the line unread. The random run checks every Upgrade
                    taken while a SnpInv of its line is open in the same
                    way. It holds one taken in the cycle of the transfer to
                    RdOwn only when an earlier own request of the line still
                    waits for the home's answer as the SnpInv closes. The
                    bench raises ``sp_rt_snp_done`` a cycle after the socket
                    takes a snoop.
``test-ht-smoke``,  Short directed bring-up benches of the home tracker, the
``test-rt-smoke``,  requester tracker and the socket port. The socket port's
``test-sp-smoke``   bench checks in every cycle that no socket ready and no
                    tracker valid or ready moves a ready or valid toward a
                    tracker within the cycle, and the line order against a
                    message in the second entry of a skid.
                    Answers of different snoops may reach the requester
                    tracker in another order, but an answer without data to a
                    snoop slot must reach it in a later cycle than every
                    request accepted before it or in the same cycle.
                    Five directed cases follow the random traffic. After a
                    WriteBack is accepted, ``SNP_I``, ``SNP_S_DATA`` and
                    ``SNP_I`` answers follow on ``s_rsp`` with the snoop line
                    on lane 0, and the WriteBack's beats are withheld for 60
                    cycles and then follow on lane 0. The data answer must
                    reach the requester tracker within 20 cycles, the three
                    answers, both snoop beats and the WriteBack with its two
                    beats must all pass, and no answer without data may pass
                    before the WriteBack. Next, ``s_req`` alternates between a
                    tag whose requester tracker entry is busy
                    (``rt_tag_busy``) and a free tag. ``s_req_ready`` must be
                    low for the busy tag and high for the free one, and high
                    for the first once its entry frees. Then four resets of
                    1, 3, 5 and 7 cycles begin with every socket ready and
                    ``m_*`` valid high and every channel offered, and from the
                    first reset cycle no socket ready and no ``m_*`` valid may
                    be high.
                    After that, ``sp_rt_req_ready`` is held low while the
                    socket takes an ``m_snp`` snoop and answers it, and
                    raised 0 to 6 cycles after the answer. An
                    ``UPGRADE``, ``RD_SHARED`` or ``RD_OWN`` is accepted 0 to
                    3 cycles before a ``SNP_I``, and in further runs two
                    requests are in the skid. ``SNP_I`` must not be offered
                    on ``sp_rt_rsp`` until every such request has passed
                    ``sp_rt_req``. A ``SNP_I_DATA`` is not held back, so with
                    the request held for 20 cycles the answer and its beats
                    must pass first. A request accepted after its answer does
                    not hold it either. There, one request is let through and
                    the next held for 20 cycles, and the answer must pass in
                    between. Four answers (``SNP_I``, ``SNP_I_DATA``,
                    ``SNP_S``, ``SNP_I``) around two requests run with and
                    without stalls on ``sp_rt_rsp_ready``. Every request and
                    answer must reach the requester tracker exactly once and
                    every request in order.
                    Last, a case plans the socket's take of a SnpInv of
                    line X on ``m_snp`` for a fixed cycle and offers an
                    ``UPGRADE`` of X 0 to 4 cycles before it, held off on
                    ``s_req_ready`` by a busy tag or by quiesce until 0 to 6
                    cycles after the ``SNP_I`` that follows the take. The
                    Upgrade must reach ``sp_rt_req`` as ``RD_OWN`` with its
                    own tag and line. Over the same sweep the op must be kept
                    when the SnpInv is of another line, when the snoop is a
                    SnpShared answered ``SNP_S``, and for a ``RD_SHARED`` or
                    ``WRITE_BACK`` of X, whose two beats must pass first. An
                    ``UPGRADE`` taken in the cycle of the take, or first
                    offered 1 to 5 cycles after it, must also stay
                    ``UPGRADE``. Every request must be taken in the cycle in
                    which its tag frees, or in the cycle after quiesce ends.
==================  ==========================================================

Plane tests
-----------

===============================  ==================================================
Target                           What it covers
===============================  ==================================================
``test-plane2``                  Two sockets end to end: five refused requests
                                 and consults (codes 1, 2, 11, 3 and 12), whose
                                 first refusal must stay in each error log with
                                 the overflow bit set until firmware clears it,
                                 then reads, ownership, upgrades, write-backs
                                 and consults. On an instance that never had 15
                                 HT entries busy and sent no Retry, no HT entry
                                 bank above bank 0 was clocked.
``test-plane4``,                 Random sharing on four and eight sockets with
``test-plane8``                  multi-hop routing and backpressure on every
                                 socket channel, four sockets at a bit error rate
                                 of 1e-6.
``test-plane-reset``             Whole-plane reset in mid-traffic, then requests
                                 in the first cycle after reset.
``test-latency``                 Pass-through hop (4 cycles or fewer) and socket
                                 request to first link flit (6 cycles or fewer),
                                 with only bank 0 of each tracker clocked.
``test-top-regs``                Register reset values and PSLVERR at the top.
``test-dr1`` to                  Directed cases of the design review (see the
``test-dr5``                     design review document).
``test-dr11``,                   All-to-all one-hop reads on four and on eight
``test-dr11-8``                  sockets (DR11), PHY latency 24, memory latency
                                 100: every link direction at least 85% busy.
                                 Completed reads per cycle and the share of Retry
                                 and CreditGrant flits are printed per direction
                                 beside the figure. Every RT bank that holds
                                 socket tags is clocked, and an HT that had more
                                 than 64b entries busy at once clocked a bank of
                                 b or above.
``test-r1``, ``test-r3``,        Directed cases of the second review.
``test-r2-upgrade``
``test-model-fix-a``,            Counterexamples of the protocol models, driven
``test-model-fix-b``,            from the socket ports.
``test-model-pipeline``
``test-harness-standin``         The harness against a transaction-level stand-in
                                 bridge, to show that its checks work without RTL.
``test-idle-power-short``        The idle target on eight sockets after a
                                 random burst: every link in standby within
                                 1,000 cycles of the last transaction,
                                 clock-enable duty below 5% per instance over
                                 the next 1,000 cycles, every tracker entry
                                 bank enable low in that window, each
                                 ``UNITn_EN`` counter read at the start and at
                                 the end of the window against the enables
                                 seen by the harness, the wake latency of the
                                 first read, a second burst, and plane resets
                                 with the links in standby and while they
                                 wake, each followed by requests in the first
                                 cycle after reset, with a burst of 10 steps.
                                 A push armed in the burst may leave after it,
                                 and then moves the last transaction. Any
                                 traffic more than 500 cycles after the
                                 sockets went quiet must lie within 1,000
                                 cycles of a PushData. The customer's full run
                                 is ``run-idle-power``. The duty of an
                                 instance is the mean over the enables 0 to 8,
                                 the push engine's enable (``UNIT8_EN``)
                                 included, because the push engine's gate can
                                 close while lines are armed. The duty tables
                                 of the power report print the push engine's
                                 column.
``test-idle-read-first``         The idle target on eight sockets with pushes
                                 whose consumers read them first
                                 (``--workload idle-after-read``). After the
                                 burst, socket h^1 writes nine lines homed at h,
                                 and socket h^2 reads them, four times to train,
                                 and then writes them again 30 cycles apart,
                                 which arms 72 pushes with a delay of 1,600
                                 cycles. The consumers read every line at once,
                                 so the deadlines fall in the idle window. Every
                                 armed line must be killed by its consumer's read
                                 (72 more in ``PUSH_DROPPED``), no push may be
                                 issued, and every check of
                                 ``test-idle-power-short`` applies.
``test-idle-armed-power-short``  The idle target with pushes still armed when
                                 the duty window starts (``--workload
                                 idle-after-armed``), on four sockets after a
                                 burst of 2 steps. After the burst, socket h^1
                                 writes nine lines homed at h and socket h^2
                                 reads them, four times to train, and socket
                                 h^1 then writes them again 30 cycles apart
                                 with the push delay at 3,000 cycles, which
                                 arms 36 pushes. The deadlines fall after the
                                 first duty window, so the lines stay armed
                                 through it, and at its end no tail push may
                                 have been issued and every home must still
                                 hold an armed line. The pushes then leave at
                                 their deadlines. 4,000 cycles after the
                                 arming writes every armed line must have been
                                 issued or dropped, at least one must have
                                 been issued, and no home may hold an armed
                                 line. The standby limit and a second duty
                                 window then count from the pushes' last flit.
                                 Both windows have every check of
                                 ``test-idle-power-short``. The run ends after
                                 the second window. The full run on eight
                                 sockets is ``run-idle-power-armed``.
``test-dr2``                     A push-buffer hit held on ``m_dat`` and ``m_rsp``
                                 while the home's write snoops the line.
``test-dr3``                     RdOwn after a push, an Upgrade that hits the push
                                 buffer, and Upgrades that cross the writer's
                                 SnpInv on trained lines.
``test-push-read-race``          A push that meets the consumer's own read,
                                 sent as the push takes its copy from the home
                                 socket. The consumer's PushAck must carry
                                 ``KEPT`` and ``LATE``.
``test-push-late``               Pushes that meet their consumer's read on its
                                 way to the home, over 8 steps on four
                                 sockets. Socket 0's cores write four trained
                                 lines of their own, and consumer 3, two hops
                                 away, reads them 990 cycles after the writes.
                                 The training runs with the push delay fixed
                                 at 1,000 cycles, so that its last reads kill
                                 the armed pushes late and leave the
                                 consumer's delay at 1,000, and
                                 ``PUSH_DELAY_MIN`` then drops to 64 with
                                 ``PUSH_DELAY_STEP`` at 64. A push cannot
                                 leave before the write that armed it has
                                 invalidated the consumer's copy, which with
                                 the consumer's links asleep brings PushData
                                 to the consumer 710 to 790 cycles after the
                                 writes even at the minimum delay, so the
                                 reads come about 200 cycles after that. In
                                 the first step at least one read must be
                                 served by its PushData (the case is not
                                 reached otherwise), and every PushAck of such
                                 a push must carry ``LATE``. Each served read
                                 makes the home shorten the consumer's delay
                                 by the step, so the pushes of the last step
                                 must reach the consumer at least one step
                                 earlier after the writes than those of the
                                 first, and every read of the last step must
                                 hit the push buffer. Every read must return
                                 the latest data.
``test-push-reown``              A remote producer writes again while the answer
                                 to the push's SnpShared is on the link.
``test-push-backinv``            Back-invalidation of an armed line in a full
                                 directory set. No PushData may follow it.
``test-push-full``               72 pushes to one consumer, more than its push
                                 buffer holds, then reads of every line.
``test-dr8``                     Quiesce with an armed push, route-table rewrite
                                 and release. No payload flit while quiesced,
                                 the push still armed at quiesce, counted dropped
                                 by it and never issued.
``test-dr12``                    Random sharing with the push threshold at 0.
                                 The throttle keeps issued pushes, less used
                                 reports, less PushAcks with ``LATE`` and less
                                 drains, within its cap.
``test-dr13``                    An armed push after a trained burst, with a
                                 delay of 2,000 cycles. Every link must sleep
                                 while it waits, its PushData must arrive 2,000
                                 to 3,000 cycles after the write, nothing may be
                                 dropped, and every link must be back in standby
                                 within 1,000 cycles of the push's last flit.
``test-r2-push``                 A push serves a read, then the reader's Upgrade
                                 crosses a third socket's RdOwn.
``test-r4``                      A push that meets the consumer's own RdOwn, or its
                                 WriteBack held at ``WB_DONE``, must be dropped.
``test-push-snoop-race``         The home's SnpInv of 30 unread pushed lines on 2
                                 sockets, each against the consumer's own RdOwn
                                 of the line. The RdOwn starts 8 to 33 cycles
                                 after the snoop leaves the home, one cycle later
                                 on every line, so that the requester tracker
                                 takes the snoop before, in and after the cycle
                                 in which it allocates the RdOwn, and 42 to 66
                                 cycles after on four more lines, whose answers
                                 leave before the allocation. An answer that leaves
                                 before the allocation must carry ``PUSHED``, a
                                 snoop taken after it must not, ``PUSH_USED`` is
                                 never set, and ``PUSH_UNREAD`` rises by exactly
                                 one for every line.
``test-push-halo-short``         8 halo steps on 4 sockets with every check
                                 on. At least 70% of the halo reads from step
                                 3 on must hit the push buffer, as the socket
                                 models saw them served (see "Halo workload").
``test-push-share-short``        Random sharing with push on 4 sockets with a
                                 failed link at a bit error rate of 1e-6.
``test-push-overflow-short``     The overflowing halo for 5 steps: lost arm
                                 requests at every home with more than 32
                                 lines (see "Halo workload"). The short
                                 wrong-guess runs are listed under
                                 "Wrong-guess workloads".
``test-halo``,                   The customer's runs, shortened, on the customer's
``test-halo-no-push``,           seeds: halo with and without push on eight
``test-fail-link4``              sockets, and random sharing on four sockets with
                                 link 2:0 failed at a bit error rate of 1e-6.
                                 Every report line reads the bridge's counters
                                 over APB.
``test-fail-link8-d0`` to        A failed link in each dimension of the 8-socket
``test-fail-link8-d2``           cube, declared by the firmware procedure of the
                                 interface specification, once under random
                                 sharing and once under all-to-all reads that
                                 fill the input buffer behind each detour hop
                                 (seen through the returned credits). The
                                 transaction bound of the specification is
                                 checked at the sockets and by the trackers'
                                 own timeout. The fill is a case that the run
                                 must reach, not a rule of the design. Its
                                 peak sits within a place or two of the
                                 112-place pool and moves by one with the
                                 seed and the timing of the socket port and
                                 the trackers, so the all-to-all run takes
                                 1,200 reads a socket to fill with margin.
``test-link-cut``                A link cut in traffic: each end with flits to
                                 deliver goes down with error 8 and raises the
                                 interrupt, and the harness stops with the link
                                 down and the stuck transactions listed. The
                                 harness run fails by design and the target
                                 checks that it failed for this reason. Messages
                                 lost on the cut can leave a holder out of its
                                 presence vector, so the presence check may fire
                                 first. Errors after the cut are allowed, and
                                 the run waits for the link as after a link
                                 down (12,000 cycles past the first error),
                                 because a cut link goes down only after it has
                                 reached its replay limit twice, around a
                                 failed retrain.
``test-reset-ports``             Whole-plane reset in mid-traffic, then in the
                                 first cycle after it a request, a consult,
                                 answers for idle snoop slots on ``s_rsp`` and
                                 both ``s_dat`` lanes, every ``m_*`` ready high
                                 and an APB read. The answers must be dropped
                                 and logged as error 5.
``test-port-deadlock``           Snoop answers and a WriteBack on one lane, on two
                                 sockets with ``m_*`` taken in 80% of the cycles.
                                 Socket 1 holds lines A and B in M, C in S and W in
                                 M, all homed at socket 0, whose cores then write
                                 A, read B and write C. Socket 1 parks the three
                                 snoop answers until all are in, for at most the
                                 memory latency, and presents them together on
                                 ``s_rsp`` in this order: one answer with data,
                                 ``SNP_I`` and the other answer with data. Both
                                 snoop lines go on lane 0, and behind them on lane
                                 0 the beats of a WriteBack of W whose ``s_req``
                                 comes zero to two cycles after the answers. In
                                 each of six rounds the answers and the WriteBack
                                 must be presented and the plane must be quiet
                                 again within the transaction bound after the
                                 home's cores start, and at least one round must
                                 present all three answers and the WriteBack
                                 together.
``test-push-tag-wb``             A WriteBack on the tag of a push-served read, on
                                 two sockets, in four rounds. Four writes of line X
                                 by its home, socket 1, each read by socket 0,
                                 train a push of X to socket 0, which holds line Y
                                 in M and hands out freed tags first. When the next
                                 push of X takes its copy from the home socket
                                 (``m_req`` RD_SHARED), socket 0 reads X, 0 to 12
                                 cycles later by round, so that the PushData serves
                                 the read while it is outstanding, and the PushAck
                                 must then carry ``KEPT`` and ``LATE``. Socket 0
                                 flushes Y as soon as the read has completed, so
                                 the WriteBack of Y takes the read's tag. ``s_req``
                                 must not accept it before the home's DataS for
                                 that tag has reached the bridge, and memory must
                                 hold Y's latest data after every round. A round
                                 counts only when the push served the read, the
                                 WriteBack took the read's tag and the DataS came
                                 after the read completed, and at least one round
                                 must count.
``test-upgrade-snoop-race``      An Upgrade sent while the home's SnpInv of its
                                 line waits for the socket, on two sockets with
                                 PHY latency 24, memory latency 90 and
                                 ``PUSH_DELAY_MIN`` and ``PUSH_DELAY_MAX`` at
                                 107. Socket 0 is the home of line X, and four
                                 writes of X by it, each read by socket 1, train
                                 a push of X to socket 1. When the next push
                                 takes its copy (``m_req`` RD_SHARED), socket 1
                                 reads X, accepted 70 cycles later, so that the
                                 PushData serves the read while it waits at the
                                 home, and socket 0 writes X again, its consult
                                 accepted 3 cycles after the push's
                                 ``MEM_RD_DONE``. The home orders the consult
                                 between the push and the read, so the consult's
                                 SnpInv of X leaves ahead of the read's DataS.
                                 Socket 1 holds ``m_snp_ready`` low, has its
                                 ``UPGRADE`` of X accepted a number of cycles
                                 after the SnpInv reaches its link, and takes the
                                 SnpInv 26 cycles after that arrival. The number
                                 starts at 0 and rises by one a round, each round
                                 on a new line, until the Upgrade is accepted in
                                 the cycle of the take. Every Upgrade must leave
                                 the bridge as RdOwn and complete with
                                 ``GRANT_M`` and two ``RD`` beats of socket 0's
                                 newest data. Socket 1 then writes X back and
                                 socket 0 reads it, and memory must hold socket
                                 1's write. Each round must have played this
                                 order, the push serving the read (PushAck with
                                 ``KEPT`` and ``LATE``), the DataS leaving after
                                 the SnpInv and the Upgrade accepted in its
                                 planned cycle, and the sweep must reach the take
                                 with Upgrades both while the SnpInv was inside
                                 the bridge and while it was offered on
                                 ``m_snp``. The case is not reached otherwise.
``test-upgrade-snoop-queue``     The same with one to four other lines that
                                 socket 1 holds in S, which socket 0 writes
                                 together with X, so that their SnpInvs reach
                                 socket 1 first and X's waits behind them inside
                                 the bridge. Socket 1 starts taking the SnpInvs
                                 16 cycles after X's arrival, and every one of
                                 them must be taken before X's. The Upgrade
                                 sweeps every cycle from X's arrival to the take
                                 of its SnpInv once for each count of lines.
``test-upgrade-snoop-tag``       The same as ``test-upgrade-snoop-race``, but
                                 socket 1 sends its ``UPGRADE`` of X with the tag
                                 of the read that the push served. That tag stays
                                 in use at the bridge until the home's DataS for
                                 the read, which comes after the SnpInv, so the
                                 Upgrade is offered on ``s_req`` and waits there,
                                 unchanged, until long after the take. The cycle
                                 in which ``s_req_valid`` rises sweeps from X's
                                 arrival to the take, after a first round that
                                 raises it 4 cycles before the arrival. The
                                 bridge must take the Upgrade only after the
                                 DataS has reached socket 1, and it must leave as
                                 RdOwn and complete with ``GRANT_M`` and two
                                 ``RD`` beats of socket 0's newest data. Each
                                 round must also have used the read's tag and
                                 kept the Upgrade offered past the take.
``test-reset-first``             Six plane resets of one to eight cycles in
                                 random traffic on four sockets, the first of
                                 one cycle and the second of eight, with
                                 ``rst_n`` falling between two edges. In
                                 every reset cycle, the power-up reset
                                 included, the sockets offer on every ``s_*``
                                 channel and take every ``m_*`` channel, and
                                 the port check below applies from the first
                                 cycle. New traffic starts after each reset
                                 and must finish with every check on.
``test-ht-split``                ``HT_RSV`` and ``HT_SHARED`` written in
                                 random sharing on two sockets with the push
                                 threshold at 0 and four misses in flight a
                                 core. Every 100 to 260 cycles the instance
                                 with the most home tracker entries in use,
                                 at least 4, gets a new value in one of the
                                 two registers, which keeps the reservations
                                 of eight sources and the pool within the
                                 tracker's entries. At least 20 such writes
                                 and one push are needed. The bound checkers
                                 built into the harness must stay quiet, and
                                 every other check of the run must hold.
``test-ber-short``               Bit errors at 1e-6 with errors forced on the
                                 second flit of data packets, every link
                                 replaying, the bridge's CRC and payload
                                 counters against the PHY model.
``test-power-light``,            One core of socket 0 reads lines of socket 1
``test-power-light-fanin``,      one at a time on four sockets, or two cores of
``test-power-light-2hop``        each other socket read lines of socket 0, each
                                 one at a time, which keeps at most 12 home
                                 tracker entries busy, or on eight sockets one
                                 core of socket 0 reads lines of socket 7, three
                                 hops away. Over a window of the run, every
                                 enable of the sockets off the path, every
                                 enable but the router's and the links' of a
                                 socket that only forwards, the home tracker
                                 and directory of a requester, the requester
                                 tracker of the home, the disabled link and
                                 every tracker entry bank above bank 0 stay
                                 low, and the counters agree. The push engine
                                 is clocked at the home only, since nothing is
                                 armed.
``test-wake-burst``              A request and a consult on every socket in the
                                 first cycle after the unit enables of every
                                 instance have fallen, and again after every
                                 enable, links included, has fallen, each
                                 followed by a random burst with every check
                                 on. Unit enables that have already fallen when
                                 the cores run out of work are raised for the
                                 hold time by a write of ``PM_CFG`` with its own
                                 value.
``test-gated-reset``             Plane resets with every gate closed, in the
                                 cycle after a gate opens for a request, while a
                                 link wakes, and with ``PM_CFG.GATE_EN`` at 0.
                                 Every enable is high from the first reset edge
                                 to the end of reset, the unit enables for the
                                 hold time after it, and every enable all the
                                 time while gating is off. A request and a
                                 consult wait on every socket in the first cycle
                                 after each reset, and ``PM_CFG`` returns to its
                                 reset value.
``test-test-mode``               The idle workload on eight sockets (a burst,
                                 the idle window, a wake and resets in
                                 standby), with 72 lines armed after the burst
                                 with a delay of 4,000 cycles
                                 (``--workload idle-after-push``). None may be
                                 issued by the end of the idle window, and every
                                 home must still hold an armed line then (a
                                 producer's WriteBack may kill some). It runs
                                 once with ``test_mode`` low and once with it
                                 high. The harness finds every
                                 clock gate of every instance in the symbol
                                 table (47 each) and reads its enable and
                                 latch before every clock edge. With the input
                                 low every latch follows its enable. With it
                                 high every latch must be open, every gate must
                                 have had its enable low for at least 200
                                 cycles, and every output port must show the
                                 same value as in the first run in every cycle
                                 after reset. Every other check of the workload
                                 runs in both.
``test-test-mode-push``          Pushes armed across the idle window on eight
                                 sockets, compared with ``test_mode`` high as
                                 above. It takes minutes, so it is run by hand
                                 and stays outside ``make test``. Trained
                                 lines of socket 0 are written by socket 0 for
                                 consumers 1, 3 and 7 and by socket 6 for
                                 consumer 5, with the push delay at 3,000
                                 cycles. Before the deadline ``PM_STATUS`` of
                                 the home must show the instance idle and the
                                 push engine busy. The state of the engine's
                                 gate is printed, because it can close while
                                 lines are armed. Each PushData must reach its
                                 consumer 3,000 to 5,000 cycles after the
                                 write, after every link has slept, with
                                 ``PUSH_ISSUED`` up by 4 and ``PUSH_DROPPED``
                                 unchanged. Every link must be in standby
                                 within 1,000 cycles of the last flit, and
                                 each consumer's read must then hit its push
                                 buffer.
``test-idle-armed-read``         Armed lines read before their deadline on eight
                                 sockets. Socket 0 writes nine trained lines of
                                 its own, 30 cycles apart with the push delay at
                                 2,000 cycles, and consumer 5 reads them at once,
                                 so that every deadline would fall in the duty
                                 window. Each read kills its line at the home.
                                 The idle target must hold as in
                                 ``test-idle-power-short``, nothing may move on a
                                 port or link after the consumer's last CompAck,
                                 ``PM_STATUS`` of the home must show the instance
                                 and the push engine idle, ``PUSH_ISSUED`` must
                                 not change and ``PUSH_DROPPED`` must rise by
                                 nine.
``test-power-toggle``            Heavy all-to-all reads on four sockets (384 a
                                 socket to every other socket, 192 in flight)
                                 with writes on shared lines, in three rounds
                                 separated by long gaps, in which the links
                                 sleep, and a short one, in which only the unit
                                 gates close, at three seeds (``SEED`` and the
                                 next two). Every enable of a used unit, each
                                 tracker entry bank included, must rise and
                                 fall at least twice, and each round is an
                                 enable window.
``test-err-rsp``                 A wrong route-table entry on four sockets. Under
                                 quiesce, the table of socket 0 (its own copy and
                                 the copies at its neighbors) sends destination
                                 2 to the local port, so socket 1's RdShared of
                                 a line homed at socket 2 ends at socket 0.
                                 Socket 0 must log code 4 with the line at the
                                 home tracker, raise the interrupt, send one
                                 ErrRsp and pass nothing on to socket 2. Socket 1
                                 must complete the request with ``REQ_ERROR``
                                 within 3,000 cycles and log nothing. The reset
                                 tables then go back under quiesce, and the line
                                 is read and random sharing runs with no ErrRsp
                                 and no error logged.
``test-quiesce-init``            The quiesce of the failed-link procedure at
                                 plane init on four sockets: quiesce on every
                                 instance right after reset, a poll of each
                                 until it reads quiesced, then every route table
                                 of every instance written with its reset value
                                 while each status is read again. Quiesced must
                                 hold until the release and no write may be
                                 refused.
``test-snoop-shared``            ``SNP_S`` at the socket port. Socket 1 reads a
                                 line homed at socket 0 and takes it in M with
                                 an Upgrade that no core follows with a write,
                                 so its copy stays clean. The home's next
                                 SnpShared, for socket 2's read or for a local
                                 read at the home, is answered ``SNP_S``. The
                                 bridge must send SnpRsp with ``SHARED`` and no
                                 data, and the home must read memory once for
                                 socket 2 or end the consult with
                                 ``CONSULT_DONE``. A later write by socket 3
                                 must send socket 1 a SnpInv. Six lines, the two
                                 readers in turn.
``test-command-crc``             Bit errors on link commands in a plane of two
                                 sockets. After a random burst the first three
                                 ``STBY_REQ`` and the first three ``STBY_ACK``
                                 flits are hit, and after every link sleeps, a
                                 read wakes the link and the first three
                                 ``AWAKE`` flits are hit. Every link must sleep
                                 within 1,000 cycles of the last transaction,
                                 the read must complete, each receiver must
                                 count exactly the hits that reached it in
                                 ``LINKk_CRC_ERR``, and no link may replay,
                                 retrain, go down or log an error (DR6).
``test-retrain``                 A retrain in traffic on four sockets, with the
                                 replay limit at 4. From 3,000 cycles into a
                                 random run every payload flit of socket 0 on
                                 link 0 is hit until the link starts to
                                 retrain. The sender must retrain after at
                                 least 4 replays and within the bound of its
                                 replay timers, the partner must answer
                                 ``INIT_ACK`` and send no ``INIT``, and the
                                 first payload flit after the retrain must be
                                 the oldest unacknowledged one. The run must
                                 finish with nothing lost, no link down and no
                                 error logged.
``test-phy-stay-awake``          A PHY that stays awake when its link raises
                                 ``phy_sleep``, which the PHY rules allow, on two
                                 sockets. Once the link of that end has held
                                 ``phy_sleep`` high for 64 cycles, socket 1 reads a
                                 line homed at socket 0. In the first run socket
                                 1's PHY stays awake, so the link wakes for its own
                                 flit, and in the second socket 0's PHY does, so it
                                 wakes for ``phy_wake_in``. The read must complete
                                 with ``GRANT_S`` within the transaction bound.
``test-retrain-replay``          A retrain crossed by a REPLAY on two sockets, with
                                 the replay limit at 1 and standby off. Socket 1
                                 reads a line homed at socket 0, and from its
                                 request flit on every flit from socket 1 to socket
                                 0 arrives with a bad CRC. In the first run the
                                 errors stop when socket 1 starts to train. In the
                                 second socket 0 also reads a line homed at socket
                                 1, and the errors last until both ends have
                                 started to train. The link must come back up with
                                 no link down and no error logged, nothing may be
                                 lost and both reads must complete. Every idle flit
                                 that socket 1 sends from its first ``INIT`` to its
                                 first payload flit after the retrain must carry
                                 that flit's ``SEQ``.
``test-ht-timeout``              Tracker timeouts on two sockets, with
                                 ``TRK_TIMEOUT`` at 480, standby off and memory
                                 answering after 695 cycles. Eight RdShared of
                                 socket 1 to lines homed at socket 0 run one at a
                                 time, 1,500 cycles apart, 60 cycles more than
                                 three timeout periods, so that their allocations
                                 meet every phase of a timer that counts whole
                                 periods. Each home entry lives about 838 cycles,
                                 from the request flit's arrival to the CompAck's,
                                 and a read whose entry lives no longer than
                                 ``TRK_TIMEOUT`` fails the run. Every home entry
                                 outlives its window, so for every read the home
                                 must log code 6 at the home tracker, with the
                                 line. Socket 1 must log code 7 at the requester
                                 tracker for every read whose entry is held past
                                 its window, that is whose last completion beat
                                 reaches the socket after it, and may log it for
                                 the others. Each ``irq`` must rise within
                                 its tracker's window of the Bridge interface
                                 specification (section "Tracker timeouts"), which
                                 at the pin ends 2 cycles later because of the
                                 status and ``irq`` registers. The home's
                                 allocation is taken to lie between the request
                                 flit's arrival and the ``m_req``, and the
                                 requester's between the ``s_req`` transfer and the
                                 request flit, so each window opens from the first
                                 and closes from the second. Firmware clears both
                                 logs after each read.
``test-unknown-opcode``          An unknown request opcode at the home on two
                                 sockets, with ``TRK_TIMEOUT`` at 1,500. Socket 1's
                                 RdShared of a line homed at socket 0 is replaced
                                 on the link by the same flit with ``OP`` 3, in the
                                 second run ``OP`` 7, and a good CRC. The home must
                                 log code 4 at the home tracker with the line, set
                                 ``HT_ERR`` and raise ``irq``, and it must neither
                                 issue an ``m_req`` for the line nor send anything
                                 about it. The request is lost, so socket 1 must
                                 log code 7 with the line within the requester's
                                 window of ``test-ht-timeout``. Firmware then
                                 resets the plane, and a read of the line must
                                 complete.
``test-test-mode-bursts``        ``test_mode`` on two sockets. Six short bursts of
                                 random sharing are separated by idle gaps of 400
                                 to 1,200 cycles, so that the units gate off and
                                 wake, and ``TRK_TIMEOUT`` is 200, so that the
                                 trackers report timeouts. Firmware clears both
                                 logs after each burst. The run goes once with
                                 ``test_mode`` low and once with it high, and every
                                 port, ``irq`` included, must be equal in every
                                 cycle outside reset. With ``test_mode`` high every
                                 clock gate must be open, every gate must have had
                                 its enable low in at least 200 cycles, and each
                                 socket must raise ``irq`` in both runs.
===============================  ==================================================

The plane tests above inject bit errors into the PHY model's cable after
the sending link has put the flit there, so the harness's copy of each flit
as sent is unchanged and the receiver's CRC count is checked against the
flits that arrived damaged.
``test-unknown-opcode`` changes a flit in the cable in the same way but
gives it a good CRC, and the harness then expects the changed flit at the
receiver.

Every plane test also runs the port checker of the top and reports a link
that stops sending, with the error log of its instance. The port checker
requires every ready output and ``s_apb_pready``, every valid output,
``irq``, ``phy_sleep`` and ``phy_wake_out`` to be low in every cycle with
``rst_n`` low, from the cycle in which it falls, and names the outputs that
are high and the transfers that the edge then makes. Until the first edge
of the power-up reset the registers hold the simulator's random initial
values, and the outputs must be low there too. What the checker finds in
that cycle is reported at the end of the run, so that it does not hide the
run's own errors.

The top's bound reset checker (``glc_top_reset_sva``) asserts that the same
outputs are low, one assertion each, at every clock edge with ``rst_n`` low.
An assertion samples just before the edge, so the first reset cycle is checked
too. The checker runs in every build of the plane harness, the one on the
layout-size netlist included. Outside ``make test``, ``make gate-reset`` runs
the layout-size netlist of one instance from unknown state. Every control
output (the socket readies and valids, ``phy_tx_valid``, ``phy_sleep``,
``phy_wake_out``, ``s_apb_pready``, ``s_apb_pslverr`` and ``irq``) must be
known in every cycle and low in every reset cycle. The first cycle of a reset
is judged 1 ns after ``rst_n`` goes low and every other cycle at its falling
edge, before the inputs change. The run starts with a reset of 16 cycles from
time 0, idles for 600 cycles with random payload inputs and makes four
register accesses. A request for the other half then raises ``irq``, a reset
of one cycle follows with ``rst_n`` falling between two edges, and after 600
idle cycles an ID read must answer without PSLVERR.

When an instance raises ``irq``, the harness reads its error log over APB
and prints it. A link code fails the run as described above, and so does any
other code, a tracker timeout included, unless the scenario causes it on
purpose at that socket and unit: the refusals of ``test-plane2``, code 4 at
the home tracker in ``test-err-rsp`` and ``test-unknown-opcode``, code 5 at
the requester tracker in ``test-reset-ports``, code 7 in
``test-unknown-opcode``, and codes 6 and 7 in ``test-ht-timeout`` and
``test-test-mode-bursts``. The log keeps its first report until firmware
clears it. ``test-plane2`` and ``test-err-rsp`` clear it after their
expected errors, but ``test-reset-ports`` does not, so a later error on its
socket 2 would show only as the overflow bit.

Clock-enable checks
-------------------

The harness reads every clock enable of every instance in every cycle, through
the symbol table under the signal names that the specification gives, and
counts the cycles in which each is high. A table in the harness lists one row
per ``UNITn_EN`` counter with its register, its signal and bit, and, for a
tracker entry bank, the tracker enable under which the bank is counted and the
entry busy bits of the bank. In every cycle a bank that held a busy entry in
the cycle before must have its enable high. In the light-load, wake-burst and
toggle tests, which neither quiesce nor turn gating off, a bank enable that is
high must also find a busy entry in its bank from the cycle before to 8 cycles
after. The specification lets the enable stay high one cycle after the last
entry is freed and while an allocation is on its way, and the 8 cycles are the
harness's bound for the requester tracker's wait at its input. A counter
without an enable must read 0. Every counter read is checked against the count
up to two cycles before the read's setup cycle, and a bank counter against the
count up to three cycles before it, as the register description gives it. An
enable window reads every counter of every instance at its start and at its
end, and the rise of each counter must equal the cycles in which its enable
was seen high between the two reads. ``test-idle-power-short`` and the four
power tests above use enable windows, and every run checks each counter once
more at the end.

Runs outside ``make test``
--------------------------

========================  =========================================================
Target                    What it runs
========================  =========================================================
``run-halo``,             The customer's four harness command lines exactly as
``run-halo-no-push``,     written (``run-customer`` runs all four).
``run-fail-link``,
``run-idle-power``
``run-ber-long``          A long run at a bit error rate of 1e-6 in which every
                          link replays many times, with errors forced on the
                          second flit of data packets and counted in the report.
``run-idle-power-armed``  The run of ``test-idle-armed-power-short`` on eight
                          sockets after the default burst of 200 steps.
``probe-dr11``,           DR11 on four and eight sockets in the probe build of
``probe-dr11-8``          the harness, which makes a few internal signals public
                          and prints why each link slot was idle, the time the
                          reads spend in each part of their path, and the
                          directory's issue stalls (see "Throughput workload").
========================  =========================================================


Formal proofs
-------------

``make formal`` proves the key invariants of six units with SymbiYosys. Yosys
reads each unit alone through ``read_slang``, with a checker from
``dv/formal`` bound into it. That checker holds every property in the
single-expression form that the proof reads, the interface rules it assumes
under ``m_`` names, and covers for the triggers. The same properties and
assumptions stand under the same names as concurrent SVA in the unit's
checker in ``rtl/sva``, so every simulation checks them too, and there the
assumptions check that the unit's neighbours keep the rules. ``make sva-sim``
builds the unit tests of the six units in the simulator and runs them with
those checkers at the layout size, and all six pass at seed 1.

RAM read data and the CRC outputs are free values in the proofs, and the
clock gate in front of a RAM passes the clock, so a proof holds for any RAM
contents and any CRC.

Each unit is proved at the smallest size at which its properties still say
what they say at full size. The link and the register block run at the
layout size (``GLC_PNR_SIZE``). The power manager has one size, and the
output arbiter runs with its four requesters. The other units run with the
formal size set, which ``dv/formal/fv_size.vh`` lays over the layout size
ahead of the unit, or with the parameters of the proved module.

=====================  ===========================  =====================================
Proof                  Size                         Why it is enough
=====================  ===========================  =====================================
``link``               Layout size, 32-flit replay  At the layout size the proof takes
                       buffer (covers: 8 flits)     seconds. The covers use the 8-flit
                                                    buffer of the formal size set, where a
                                                    full buffer is reached in 14 cycles.
``rtr:in_*``           8-flit input buffer          The buffer fills, is shared by
                                                    several VCs and wraps its free list.
``rtr:credit_link``    Reserve 2, pool 4, 4-bit     A charge is at most two flits and
                       counts                       the space test looks four flits
                                                    ahead, so every reserve and pool flag
                                                    takes both values.
``rtr:credit_ej``      Reserve 4, 8 on the DAT      The ejection lane's own sizes.
                       VCs, no pool, 4-bit counts
``push``               4 slots                      The slot and order properties are
                                                    over pairs and triples of slots, and
                                                    the bucket does not depend on the
                                                    slot count.
``ht_pool``            16 home and 16 requester     Ten sources with reserves of up to
                       tracker entries              15 entries and a pool of up to 511
                                                    still exceed the entries, so the
                                                    free-entry rule binds.
=====================  ===========================  =====================================

Every proof is unbounded. k-induction closes each one at the depth in the
table below, and PDR closes the output arbiter. Two properties were added for
the inductions, and both hold of the design in their own right. In the link,
``a_hold_pending`` states that the holding queue and the flits that the last
four stall values still let the router send never exceed four. In the router
credits, ``a_owed_range`` bounds the flits owed per VC by the VC's reserve and
the pool, which rules out counts that wrap.

The proofs run two at a time, each with a limit of 300 seconds, and print
one line each. A failure, an undecided result, an error or the limit fails
the run.

=========================  ==============================================  ===========  ==========  =======
Proof                      Properties                                      Form         Result      Time
=========================  ==============================================  ===========  ==========  =======
``link:prove``             At most ``GLC_BUF_FLITS`` flits unacked, a new  k-induction  Proved      89 s
                           flit only with a free replay slot, a replay     6
                           read within the flits still held, the replay
                           pointer within the buffer behind the next
                           sequence number, no new flit during a replay,
                           the holding queue never above two and within
                           three with the flits still allowed in, the
                           credit count per VC equal to the frees
``rtr:age``                One grant, only to a requester, and a grant     PDR          Proved      2 s
                           whenever one requests (output arbiter)
``rtr:credit_ej``          Occupancy per VC equal to the flits sent less   k-induction  Proved      10 s
                           those returned and within reserve and pool,     2
                           flits owed within the same bound, pool use
                           equal to the excess over the reserves and
                           within the pool, room flags equal to the
                           counts, one charge at a time (ejection lanes)
``rtr:credit_link``        The same for a link output (registered          k-induction  Proved      15 s
                           returns)                                        2
``rtr:in_link``            No flit written to a full buffer, slots and     k-induction  Proved      21 s
                           list counts conserved, counts equal to the      3
                           flits whose credit is out, one-hot VC pick,
                           request and departure, the age order strict
                           and transitive over marked VCs (link input)
``rtr:in_inject``          The same for an injection lane                  k-induction  Proved      17 s
                                                                           3
``push:prove``             No two valid slots on one line, due slots       k-induction  Proved      12 s
                           valid                                           2
``push:bucket``            Nothing armed once the bucket, the armed        k-induction  Proved      10 s
                           slots and the pushes in the home tracker        3
                           reach the cap plus the slots, that sum rising
                           only by one after a new slot, the bucket
                           within it, moving by at most one up and two
                           down and saturating at its top, with the
                           issue properties
``push:issue``             The slot under issue valid and not due, one     k-induction  Proved      10 s
                           oldest due slot, a strict expiry order          3
``pm:prove``               Gate open with an arrival, in the cycle after   k-induction  Proved      3 s
                           it and while the unit was busy, a link gate     2
                           closed only after two stall cycles, bank
                           enables under their tracker's gate, every gate
                           open in reset
``ht_pool:prove``          Reserve, pool and owed counts equal to the      k-induction  Proved      17 s
                           takes, releases, Retries and grants, room       2
                           flags equal to the counts against the split of
                           the cycle before, a reserve or pool count
                           rising only to within the split that its take
                           saw, owed counts within the requester
                           tracker's entries, one grant among the owed
                           sockets, with the split free in every cycle
``regs:prove``             PREADY low in reset and high in every access    k-induction  Proved      55 s
                           out of reset, PSLVERR only in an access, for a  3
                           misaligned offset and for a route-table write
                           while not quiesced, never for a route-table
                           read or a quiesced write
``regs:map``               PSLVERR exactly for the offsets that the        k-induction  Proved      56 s
                           register map does not list                      5
=========================  ==============================================  ===========  ==========  =======

Every proof has covers for its triggers, run as cover tasks, and every cover
was reached:

=====================  ===================================================  =====  =======
Cover task             Covers                                               Depth  Time
=====================  ===================================================  =====  =======
``link:cover``         A full replay buffer, a replayed flit, a full        16     15 s
                       holding queue, a credit return
``rtr:cover_age``      Two requests at once                                 4      1 s
``rtr:cover_credit``   A full reserve, a full DAT reserve, a full pool      8      34 s
``rtr:cover_in``       A flit into a full buffer as another leaves, two     12     34 s
                       VCs queued at a grant
``push:cover``         A re-arm while a push waits at issue, two due        16     18 s
                       slots, a push taken, the committed count at its
                       limit with slots armed and a push in the tracker
``pm:cover``           A gate shut with gating on, an arrival at an idle    12     3 s
                       tracker
``ht_pool:cover``      A full reserve, a full pool, a CreditGrant, a        12     15 s
                       reserve count and a pool count back within a
                       lowered split
``regs:cover``         A route-table write refused, a write taken, an       8      57 s
                       access right out of reset
=====================  ===================================================  =====  =======

The times are from ``make formal FORMAL_JOBS=2`` on two cores of a machine
that other jobs kept at a load average of 28 to 65 on its 8 cores, so they
are longer than on idle cores. Those of ``push:bucket`` and ``push:cover``
come from a later run of the push tasks alone, and those of ``ht_pool:prove``
and ``ht_pool:cover`` from a run of the pool tasks alone at a load average of
about 12. Most of each register task's
time is Yosys reading the register block.

A proof at a reduced size says nothing of a fault that shows only past the
fourth push slot, the eighth buffer slot, the 16th tracker entry or a pool of
four flits. The simulation checkers hold the same properties at every size.
The link proof also holds with the link's ``quiet`` test forced true on a
copy of the RTL, so none of the link's properties depends on that test.

``make ci`` runs ``make formal`` as a phase beside the tests, one proof at a
time for every four cores, and stops it after 40 minutes, which fails CI as
any failed proof does.

Each proof assumes only the interface rules below. In simulation the same
rules are checked as assumptions in the unit's checker, where the
neighbouring unit or the testbench must keep them.

================  ==========================  ===================================
Unit              Assumption                  Rule
================  ==========================  ===================================
Link              ``m_router_stall``          The router sends a flit only when
                                              the link's stall was low three
                                              cycles earlier.
Link              ``m_free_held``             The router frees only flits that
                                              the link gave it.
Link              ``m_partner_credit``        The partner sends a payload flit
                                              only while the router holds fewer
                                              than ``GLC_BUF_FLITS`` of its flits.
Router            ``m_charge_fits``           A packet starts only on a VC where
                                              it fits downstream.
Router            ``m_return_sent``           A credit return carries only flits
                                              that were sent and not returned.
Router            ``m_packet_order``          A data packet arrives as head then
                                              body on its VC, other classes as
                                              single flits.
Router            ``m_credit_rule``           A flit arrives only while fewer than
                                              ``GLC_BUF_FLITS`` flits of the port
                                              wait for their credit.
Router            ``m_grant_req``             An output grants only a request.
HT pool           ``m_entry_free``            An entry is taken only while one of
                                              the ``GLC_HT_ENTRIES`` is free.
HT pool           ``m_take_room``             A take uses its source's reserve
                                              only with room there, and the pool
                                              only with room there.
HT pool           ``m_release_taken``         An entry is released once after its
                                              take, to the same source or pool.
HT pool           ``m_retry_bound``           A socket has at most
                                              ``GLC_RT_ENTRIES`` Retries waiting
                                              for a CreditGrant.
HT pool           ``m_grant_turn``            A CreditGrant goes to the socket
                                              picked in a turn, never in the home
                                              socket's own turn.
Push              ``m_settled_in_flight``     An ISSUED, LATE or CANCELLED report
                                              comes only while the home tracker
                                              holds a push taken from the engine
                                              (in simulation: ``test-ht`` checks
                                              that the taken pushes equal these
                                              reports, and the push bench sends
                                              reports freely).
Registers         ``m_apb_setup_first``       An access phase follows its setup
                                              phase.
Registers         ``m_apb_hold``              Address, direction, data and
                                              strobes hold from setup to the end
                                              of the access.
================  ==========================  ===================================


Push checks
-----------

Push adds nothing to the socket's ports, so the harness follows it on the
links. PushData taken by a consumer's link puts a pushed copy into the
reference model, PushAck and the consumer's snoop answers take it out, and a
RdShared that completes without a request leaving for the home must be a
push-buffer hit. The reference model then checks:

* PushData carries the newest data, and no other socket holds the line in M
  when it arrives or at any later time while the copy is there.
* A push-buffer hit completes with ``GRANT_S`` and the pushed data. RdOwn
  and Upgrade always reach the home, and an Upgrade that took a pushed copy
  completes with ``GRANT_M``.
* PushAck clears ``KEPT`` when the consumer's own RdOwn, Upgrade or WriteBack
  of the line was outstanding, and sets it when the consumer's own RdShared
  was waiting at the home. ``LATE`` is set only with ``KEPT``. It must be set
  when the push served a RdShared that had already left for the home, which
  the harness sees as the read completing before the PushAck, and must be
  clear when no read was served by the push. A read served from the pushed
  copy without leaving, before the PushAck, may go either way, because the
  harness cannot tell whether the tracker had taken it before the PushData.
  The report prints the count of PushAcks with ``LATE``. ``PUSHED`` and
  ``PUSH_USED`` in a snoop answer match what the consumer was pushed and read.
  The consumer's own RdOwn, Upgrade or WriteBack takes the line out of the
  push buffer when the requester tracker allocates it, so a SnpInv that the
  tracker took on ``msg_rt_snp`` no later than that allocation on
  ``sp_rt_req`` may still answer with ``PUSHED``, however late its answer
  leaves. It is then checked against the copy as it was, and its unread copy
  is counted once. The harness reads both transfers at the tracker's ports
  through the symbol table. A netlist build cannot, and there an answer within
  16 cycles of the ``s_req`` transfer is let through instead.

In every cycle the presence vector of every line with a holder is read from
the directory's RAM models through Verilator's symbol table and decoded as
the microarchitecture's Directory section gives the entry. Holders are the
socket models' copies of remote lines and the pushed copies. A holder may be
missing from the vector while a transaction rewrites the line, and is
reported once it has been missing for 2,000 cycles.

At the end of every run the harness reads ``PUSH_ISSUED``, ``PUSH_USED``,
``PUSH_UNREAD``, ``PUSH_DROPPED``, ``PUSH_ARM_LOST``, ``HT_REMOTE_READ`` and
the link payload counters of every instance over APB and checks them against
its own counts:

=====================  =====================================================
Counter (plane sum)    Checked against
=====================  =====================================================
``PUSH_ISSUED``        PushData sent by the homes
``PUSH_USED``          First push-buffer reads plus reads that met their
                       push, and at most the Upgrades that took a pushed copy
                       on top
``PUSH_UNREAD``        At least the PushAck without ``KEPT``, the snoop
                       answers with ``PUSHED`` and without ``PUSH_USED``, and
                       the unread copies dropped by own requests
Issued - used -        Not negative, and at most the pushed copies that the
unread                 reference model still holds unread
``HT_REMOTE_READ``     DataS sent by the homes
``PUSH_ARM_LOST``      0 with push off. The halo and migratory workloads
                       check it at each home as "Halo workload" gives.
``LINKk_TX_PAYLOAD``   Payload flits that the PHY model took from link ``k``
=====================  =====================================================

The report prints every counter with the harness's count beside it.

Halo workload
-------------

In every step each socket's cores write the halo lines that they own for
each neighbor, a barrier passes, and each neighbor's cores read them. The
next step starts when the reads are done. The two options below set the
size.

================  =======  =====================================================
Option            Default  Reason
================  =======  =====================================================
``--halo-lines``  16       Lines per neighbor per step, of both halves, so
                           about 8 reach this plane. On 8 sockets a home then
                           arms about 24 lines a step for its three neighbors,
                           most of the 32 push slots, and a consumer receives
                           about 24 lines a step, over a third of its 64-line
                           push buffer. The lines are spread over the four
                           cores of the producer and of the reader.
``--barrier``     1,200    Cycles from the last halo write to the first read.
                           A dissemination barrier over 8 sockets takes three
                           rounds, each a remote flag write and a remote read
                           of about 200 cycles each at PHY latency 24 and
                           memory latency 100.
================  =======  =====================================================

The hit figure counts the neighbor reads of halo lines that the socket
models saw served by the push buffer. ``PUSH_USED`` is printed beside it but
not used, because it also counts pushes that served a read already sent to
the home. Every halo run with push on and at most 32 halo lines at each home
checks that at least 70% of its halo reads from step 3 on hit the push
buffer. The predictor first reaches the threshold in the fourth step (index
3), because a new entry starts at confidence 0 and the first read by the
consumer only names it last reader. The quiet halo starts its check at step
6. The overflowing halo has no hit target.

A halo run, a run of migratory sharing and a run of random sharing end only
once no home holds an armed push or a push that its home tracker has taken and
not yet reported, because a learned delay can reach past the last step, and a
push that left during the final drain would find the run already judged.

``--halo-lines 48`` overflows the slots. On 4 sockets a home then arms about
48 lines a step for its two neighbors. It runs as ``make
test-push-halo-overflow`` (20 steps) with the push delay fixed at 4,096
cycles (``--push-delay``, which sets ``PUSH_DELAY_MIN`` and
``PUSH_DELAY_MAX``) and a barrier of 5,000 cycles, so that every write
phase of a step is shorter than the delay and the pushes still leave before
the reads. ``PM_IDLE`` stays at its reset value of 128 cycles, so every
instance goes idle in each barrier with its pushes armed, and the pushes
must still be issued (the halo workload fails a run with push on that issues
none). The hit rate is information without a target.
``PUSH_ARM_LOST`` is checked as the push engine section of the
microarchitecture derives it ("Wrong guesses"): every home with A > 32
distinct lines must have lost at least A - 32 arm requests, and the harness
fails the run if a write phase was not shorter than the delay. In every
halo run, and in the migratory workload, a home with at most 32 lines must
lose none, and with push off no instance may count one.
``test-push-overflow-short`` runs the same for 5 steps in ``make test``.

Quiet halo
~~~~~~~~~~

``--workload halo-quiet`` puts a compute phase between the halo writes and
the barrier. Once its writes are done, each producer computes for four
periods of ``PM_IDLE`` at its reset value (512 cycles), and 256 cycles into
that time each of its cores writes every other line of its blocks again.
The barrier and the reads follow as in the halo. A producer still owns the
lines that it rewrites unless their push has already left, so once the
delays have adapted the compute phase has no bridge traffic and the
instance goes idle with its pushes armed.

The delays adapt as follows. A push that leaves before the rewrite of its
line is invalidated by it and reported UNUSED, which sets its consumer's
delay to the age of the consumer's first push of the step, measured at the
report (Bridge microarchitecture, "Push engine"). One step of early pushes
therefore brings the delays past the rewrites, which takes the longest write
phase plus 256 cycles of delay. The reads of the last lines written come
about 1,712 cycles after the write phase ends, so a delay that overshoots is
brought back by late kills. Rewrites of lines that no other socket reads
would leave the delays at ``PUSH_DELAY_MIN``, every push would leave during
the write phase, and the compute phase would act as a longer barrier.

The push targets apply to the quiet halo as to the halo:

===============================  ==========================================  =========
Make target                      Arguments                                   In
===============================  ==========================================  =========
``test-push-halo-quiet-short``   ``--sockets 4 --workload halo-quiet         make test
                                 --steps 12 --phy-lat 24``
``test-push-halo-quiet``         ``--sockets 8 --workload halo-quiet         figures
                                 --steps 200 --phy-lat 24 --seed 7
                                 --against-no-push``
===============================  ==========================================  =========

The short run takes ``SEED`` and has every check of ``test-push-halo-short``.
With no run without push beside it, it checks the hit rate alone: at least
70% of the halo reads from step 6 on must hit the push buffer. The first
three steps train the predictor, and the delays climb from then on. The
error gives ``PUSH_DROPPED`` and ``PUSH_ISSUED`` beside the figure. The long
run checks the three targets against ``--no-push`` as ``test-push-halo``
does, and the hit rate from step 6 on as well. Its results, and the reasons
for its missed hit target, are in the README, sections "Results" and "Known
issues".

Wrong-guess workloads
---------------------

These workloads train the predictor and then make it wrong. Their bounds
are derived in the Bridge microarchitecture, section "Wrong guesses", from
the confidence rule and the throttle. Each target runs the
workload with push and again with ``--no-push`` and checks two rows:

* pushes never read (``PUSH_ISSUED`` less ``PUSH_USED``) are at most the
  smaller of the confidence rule's bound and the throttle's, which is
  printed beside the figure per remote read;
* the link flits of the run with push exceed those without by at most that
  bound times the flits of one wrong push, per step.

The report of every run prints pushes issued, used, unread, dropped and
``PUSH_ARM_LOST``, and the throttle's bound of every home.

==============  ============================================================
Workload        What it does
==============  ============================================================
``halo-shift``  The halo (16 lines per neighbor of both halves, barrier
                1,200 cycles), but every 4 steps each block goes to the
                neighbor across the next dimension, so the consumer of last
                period's lines stops reading them. Every socket still reads
                one block from each neighbor per step.
``halo-skip``   The halo with reads only in even steps. The producer writes
                every step.
``migratory``   8 lines per home in cycles of 8 steps. In the first 4 the
                home writes them and its neighbor across dimension 0 reads
                them after the barrier. In the last 4 they are written,
                without reads, by sockets home ^ 2, home ^ 3, home ^ 1 and
                home ^ 2 on 4 sockets, and home ^ 2 to home ^ 5 on 8.
==============  ============================================================

=================================  ==============================================  =========
Make target                        Arguments                                       In
=================================  ==============================================  =========
``test-push-halo-shift-short``     ``--sockets 4 --workload halo-shift --steps     make test
                                   12``
``test-push-halo-skip-short``      ``--sockets 4 --workload halo-skip --steps      make test
                                   12``
``test-push-migratory-short``      ``--sockets 4 --workload migratory --steps      make test
                                   16``
``test-push-halo-shift``           ``--sockets 8 --workload halo-shift --steps     figures
                                   24 --seed 7``
``test-push-halo-skip``            ``--sockets 8 --workload halo-skip --steps      figures
                                   24 --seed 7``
``test-push-migratory``            ``--sockets 8 --workload migratory --steps      figures
                                   24 --seed 7``
=================================  ==============================================  =========

Every one runs at PHY latency 24 with ``--against-no-push``. The short
targets take ``SEED``. With these parameters the confidence rule allows
128 never-read pushes for the short shifted halo (64 lines, two changes),
384 for the short skipping halo and 128 for the short migratory run (32
lines, two migrations), and the throttle 288 and one more per 128 remote
reads on 4 sockets. On 8 sockets the throttle allows 576 and one per 128
remote reads.

Push figures
------------

These are the specification's push targets. Each make target runs the
customer's command with push and again with ``--no-push``
(``--against-no-push``), prints both reports and a target table, and fails on
a missed target. They take minutes and stay outside ``make test``, which runs
``test-push-halo-short`` and ``test-push-share-short`` instead. The results
are in the README, section "Results". Its halo hit figure of 98.5% was
measured with ``PUSH_USED`` and must be measured again.

=============================================  ============  ===========================
Figure                                         Target        Make target
=============================================  ============  ===========================
Halo neighbor reads that hit the push buffer   at least 70%  ``test-push-halo``
at the sockets (``PUSH_USED`` beside them)
Mean latency of those reads against            at least 40%  ``test-push-halo``
``--no-push``                                  lower
Link flits per step against ``--no-push``      no rise       ``test-push-halo``
Quiet halo reads that hit the push buffer      at least 70%  ``test-push-halo-quiet``
Mean latency of those reads against            at least 40%  ``test-push-halo-quiet``
``--no-push``                                  lower
Quiet halo link flits per step against         no rise       ``test-push-halo-quiet``
``--no-push``
Random-share pushes never read against remote  below 2%      ``test-push-share``,
reads                                                        ``test-push-share-failed``
Random-share link flits against ``--no-push``  within 3%     ``test-push-share``,
                                                             ``test-push-share-failed``
=============================================  ============  ===========================

``test-push-halo`` runs ``--sockets 8 --workload halo --steps 200 --phy-lat
24 --seed 7``. ``test-push-share`` runs ``--sockets 4 --workload
random-share --seed 3``, and ``test-push-share-failed`` adds ``--fail-link
2:0 --ber 1e-6``. On random-share the predictor rarely reaches the
threshold, so the unread-push figure says little about the throttle, which
``test-dr12`` and the wrong-guess workloads cover. ``test-push-halo-overflow``
gives its hit rate as information, without a target.

Throughput workload
-------------------

DR11 keeps 192 reads in flight at every socket, eight cores with 24
outstanding reads each, spread evenly over the neighbors (96 a neighbor on
four sockets, 64 on eight). Every line is read once, so there is no
sharing. The figure is taken over 2,500 cycles, starting 2,000 cycles after
the first request (``--window 2000:2500``). Each socket issues 3,000 reads
on four sockets and 3,700 on eight, which keeps every link busy past the end
of the window. The workload makes no random choice, so every seed gives the
same figures.

A read costs four flits on the two directions of its link, so at 85% a pair
of sockets completes 0.2125 reads a cycle each way, and a full link carries
0.25. An uncontended read takes 195 cycles from ``s_req`` to completion, so
a pair needs about 41 reads in flight for 85% and 49 for a full link. Each
pair has 64 reads, on eight sockets with three links as on four, so a pair
keeps 85% only while a read takes at most 301 cycles, and any queue on the
read's path spends that margin.

``make probe-dr11-8 SEED=7`` runs DR11 on eight sockets in the probe build
and classifies every slot of every link direction at the router's output
allocation, which fills the link slot two cycles later. A slot without a
grant is charged to the first of these that holds: the link holds the router
off, a flit waits at the router's local input, the message layer has a
message queued for the lane but no local-port credit, or nothing is queued
for the lane, in which case the partner's reads at this home are looked up
by phase. The probe also follows a read's data through every stage of its
path and gives each stage's rate, mean occupancy and share of stalled
cycles. It has not been run on the design of this release.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and the
functional cover points of the plane over the tests of ``make test``. It
builds the plane harness and every unit testbench again with Verilator's
``--coverage-line``, in the ``coverage`` folder of the build folder so that
the normal builds are left alone, and runs the test targets of ``make test``
with their own arguments through the same test runner. It takes ``SEED`` and
``JOBS`` as ``make test`` does. Every program of a coverage build writes its
counts when it ends, and ``verilator_coverage`` merges them. ``make
coverage-report`` prints the figures again from the last run's data.

The report fails when there is no data, when a line of the merged data
can't be parsed, when an RTL file belongs to no unit, when a unit is under
90% of its lines or of its branches after waivers, when a waiver matches no
coverage point or its line was reached, and when a functional bin was never
hit. A failing test fails the target as well, and its data is still counted
when its program ended normally, as ``test-link-cut``'s does. A test that
stops on a crash or a fatal checker error leaves no data.

CI runs its tests this way, so there is no second test run. The shared
builds of ``make ci`` are the coverage builds, its test phase is ``make
coverage-tests`` and its coverage phase is ``make coverage-report``. The
counters cost about 40% more in both build and run time. The generated
function that registers the coverage points of a model is split into pieces
(``--output-split-cfuncs 500``), because in one piece it had not compiled
after half an hour for the home tracker's testbench.

In ``bash .ci/run`` at seed 7 every unit reached 97.9% or more of its lines
and 98.2% or more of its branches (the design 99.6% and 99.5%, with 43
waived locations), and all 88 functional bins were hit over the 84 tests of
``make test``.

Lines and branches
~~~~~~~~~~~~~~~~~~

Verilator puts a line point on every statement block and on every arm of an
if/else chain or case statement, each with the source lines that it spans.
An ``if`` without an ``else`` and every ``?:`` operator get a pair of branch
points instead, one for each outcome. The report counts these, per unit and
over the whole design:

* Lines. Every source line spanned by a line point or a branch point. A line
  is covered when a point that spans it was reached at least once.
* Branches. Every arm of an if/else chain or case statement (the line points
  marked ``if``, ``elsif``, ``else`` and ``case``) and every branch point, so
  that a lone ``if`` counts as two branches, taken and not taken, as does a
  ``?:``.

A point is the same point in every instance of its module and at both sizes,
so its counts are summed over the instances of the plane and over the unit
testbenches at full and layout size. The bound checkers in ``rtl/sva`` and
the behavioral models of the macros in ``rtl/common/macros`` are not
counted. The units are the folders of ``rtl``: ``sp``, ``rt``, ``ht``,
``dir``, ``push``, ``msg``, ``rtr``, ``link``, ``regs``, ``pm``, ``common``
and ``top``.

A point that no test can reach is waived in ``dv/coverage/waivers.tsv``, one
source line a row with its file, line and reason. The waiver takes every
point on that line out of both figures.

Functional cover points
~~~~~~~~~~~~~~~~~~~~~~~

The harness counts the bins below in every run and prints them with
``--report coverage``. Under ``make coverage`` every run also writes them to
the data folder, and the report sums them over the runs. Message bins count
the first flit of every new payload message that an instance starts on a
link (``sends``) and of every message that reaches its destination good and
in order (``takes``). The unit is the one that starts or ends the message:
the requester tracker (``rt``) or the home tracker (``ht``). Socket port bins
count transfers on the channels of the socket port (``sp``).

=================================================  =====================================================
Bin                                                Counted when
=================================================  =====================================================
``rt.sends.X``, ``ht.takes.X``                     X is RdShared, RdOwn, Upgrade, SnpRsp, CompAck,
                                                   PushAck, SnpRspData or WriteBack
``ht.sends.X``, ``rt.takes.X``                     X is SnpShared, SnpInv, CompUpgrade, WbAck, Retry,
                                                   CreditGrant, ErrRsp, DataS, DataM or PushData
``sp.s_req.X``                                     RdShared, RdOwn, Upgrade, WriteBack
``sp.s_snp.X``                                     ConsultShared, ConsultOwn
``sp.s_rsp.X``                                     SnpI, SnpS, SnpIData, SnpSData, MemWrDone, MemRdDone
``sp.m_req.X``                                     RdShared, RdOwn, Wr
``sp.m_snp.X``                                     SnpShared, SnpInv
``sp.m_rsp.X``                                     GrantS, GrantM, UpgradeDone, WbDone, ReqError,
                                                   ConsultDone, ConsultData, ConsultError
``race.push_meets_own_read``                       PushData reaches a consumer whose own RdShared of the
                                                   line is open (sent, no DataS yet)
``race.push_meets_own_ownership_request``          The same with its own RdOwn or Upgrade open (R4)
``race.reown_while_downgrade_on_link``             A socket sends RdOwn or Upgrade for a line while a
                                                   SnpShared to it, or its own answer to one, is on
                                                   the link
``race.back_invalidation_of_armed_line``           The directory's back-invalidation victim is a line
                                                   armed in the push engine
``race.credit_grant_with_several_owed``            CreditGrant reaches a requester that holds two or
                                                   more Retries from that home (DR5)
``race.quiesce_with_armed_push``                   Quiesce starts with a line armed (DR8)
``race.push_offered_at_instance_idle``             A push is offered to the home tracker while its
                                                   instance is idle (DR13)
``link.replay_request``                            A ``REPLAY`` command is sent (DR7)
``link.crc_error_second_data_flit``                The second flit of a data packet arrives with a bad
                                                   CRC
``link.crc_error_standby_or_wake_command``         A ``STBY_REQ``, ``STBY_ACK``, ``STBY_NAK`` or
                                                   ``AWAKE`` arrives with a bad CRC (DR6)
``link.retrain``                                   ``INIT`` is sent on a lane that had sent payload,
                                                   once a retrain, seen at the transmit pins
``link.standby_accepted``                          ``STBY_ACK`` is sent
``link.standby_refused``                           ``STBY_NAK`` is sent, as for a request while acks or
                                                   credits are owed
``link.awake_answer``                              ``AWAKE`` is sent
``link.wake_during_standby_handshake``             ``AWAKE`` is sent by a side whose last command was
                                                   ``STBY_REQ`` or ``STBY_ACK`` and which has not slept
                                                   since (R5)
``route.set1_dimensionK``                          A message leaves on a link of dimension K in route
                                                   set 1, the detour set, for K of 0 to 2
``dr1.remote_rdown_meets_open_consult``            A remote RdOwn reaches a home whose socket has a
                                                   consult of the line open
``dr2.snoop_inv_of_pushed_line``                   SnpInv reaches a consumer that holds a pushed copy
``dr3.ownership_request_with_pushed_copy``         A consumer holding a pushed copy sends RdOwn or
                                                   Upgrade for the line
``dr4.rdown_meets_dirty_owner``                    SnpRspData reaches the home while another socket's
                                                   RdOwn of the line is open
``dr9.own_messages_on_three_links_in_one_cycle``   An instance starts messages on three links between
                                                   two samples of its pins
``dr11.s_dat_both_lanes_in_one_cycle``,            Both data lanes of the socket port move a beat in
``dr11.m_dat_both_lanes_in_one_cycle``             one cycle
``r1.snoop_meets_own_writeback``                   A snoop is accepted by a socket whose WriteBack of
                                                   the line has no ``WB_DONE`` yet
``r2.upgrade_meets_snoop_inv``                     SnpInv reaches a socket whose own Upgrade of the
                                                   line is open
=================================================  =====================================================

DR10 (line-buffer banks), DR12 (the throttle) and R3 (victims with an active
entry) happen inside a unit, and the harness has no bin for them. Their
directed tests in the design review stand for them. Some bins are reached
only by their own tests: both ErrRsp bins by ``test-err-rsp``,
``sp.s_rsp.SnpS`` by ``test-snoop-shared``,
``link.crc_error_standby_or_wake_command`` by ``test-command-crc``,
``link.retrain`` by ``test-retrain`` and ``race.quiesce_with_armed_push`` by
``test-dr8``.

Mutants
-------

``make mutants`` applies each row of the mutant table
(``dv/mutants/mutants.tsv``) to a copy of the tree, runs the design lint of
the whole design on it at the layout size, builds the row's testbench and
runs the row's test. A row is killed when that test fails on a check, an
assertion or the cycle watchdog. A build failure or a wall-clock time-out is
not a kill, and a mutant whose testbench does not build is reported as not
killed. A row that the design lint refuses leaves the runs (M18 and M26). A
row is waived only with its reason in ``dv/mutants/waivers.tsv``, and a row
whose line was rewritten stays in the table but leaves the runs.

The draw script picks the lines with ``shuf`` from a keyed stream, half from
control logic and half from the datapath, and takes the operator from a
fixed list. A later draw is limited to the lines of one area by a line list
beside the table, whose first line says how its lines were chosen, and lines
that already carry a row are left out. A row may also be written by hand on
new logic, as M64 (a home tracker bank keeps a held pick whose entry was
dropped in the same cycle) and M65 (a socket port lane loads a line while
its skid is full) were.

A row runs against the shortest test that kills it, and a row moves to a
shorter target only after ``make mutants`` has run it there and the test has
killed it. The targets, kept in ``dv/mutants/mutants.mk`` outside ``make
test``, are these:

=============================  ==============================================
Target                         Runs
=============================  ==============================================
``mutant-ht-pnr``,             The layout-size half of a two-size unit test
``mutant-link-pnr``,           alone
``mutant-msg-pnr``,
``mutant-regs-pnr``,
``mutant-rtr-pnr``
``mutant-link-full``,          The full-size half of ``test-link`` or
``mutant-rtr-full``            ``test-rtr`` alone
``mutant-ht-smoke``,           The unit test of a single-size bench, with a
``mutant-rt-smoke``,           stop at the first error
``mutant-sp-smoke``,
``mutant-rt-push``,
``mutant-pm``
``mutant-push``                The push test with a tenth of its random
                               traffic, because every push engine row fails
                               in the directed cases that run first
``mutant-ram-macros``          The macro half of ``test-ram`` alone
=============================  ==============================================

Every bench stops at its first error in these targets, which fails it as the
full error count would, so a killed row stays killed and a surviving row
runs as before. The push buffer's rows run against ``test-rt-push``, the
push buffer's own bench, because ``test-rt-smoke`` sends no push, and the
unit test table maps the push buffer's file to it.

Some rows needed a check of their own to be killed, and those checks stay in
the benches:

* ``test-link`` counts idle flits sent without a command while a flit from
  the router is due and a replay place is free, which the Bridge interface
  specification forbids (section "Normal operation"). M56 sends them in the
  second-flit error phase at both sizes.
* A phase of ``test-link`` holds side a's wake pin high for 1,600 cycles
  under full load and counts the ``AWAKE`` flits sent while a payload flit
  waits. It expects one in 8 (section "Wake", item 5), plus at most twice the
  idle flits seen in the 1,600 cycles before with the wake pin low, because
  idle flits for want of credit carry ``AWAKE`` as well. This kills M57.
* ``test-rt-smoke`` checks ``rt_bank_en`` in every cycle against its own
  record of the entries. An entry counts as busy from the cycle after the
  socket port hands it over until the socket takes its response, and may
  stay busy until its CompAck has gone and two cycles more, because the
  tracker frees it from a registered done. The enable must be high for a
  busy entry or an arrival and low when no entry of the bank can be busy and
  nothing arrives. This kills M54 and M55.

In CI the equivalence proofs of M16, M30 and M37 run one after another beside
the rows. The directory proof of M16 runs on bitwuzla, and the same miter
with the drawn M24 line in place of M16 fails its base case, so the proof
still tells a changed directory apart.

The release moved the lines of M05, M07, M08, M13, M17 to M19, M30, M36 to
M40, M42, M50, M51, M53, M56 and M59 without changing their text, and their
rows now name the new lines. It rewrote the lines of M41, M43, M46, M54 and
M64, which leave the runs with the rows whose lines had gone before. The
runner reports each of them as gone. The conversion of an Upgrade across an
open SnpInv later moved the lines of M08, M11, M20 and M55, and the link's
registered hold-off count minus one those of M05, M19, M36 and M56, without
changing their text, and their rows name the new lines too.

The next draw took ten rows, M66 to M75, from the lines that the release
added or changed, listed in ``lines_release.tsv`` and drawn with the key
``glc-release``. The design lint refuses M74, whose generate loop counts
down, so it leaves the runs. The others ran with ``MUTANT_IDS`` at seed 7
and ``MUTANT_COVERAGE=1``, and so did every row whose line had moved.

===  ===================================  ===================  =================================
Row  Line                                 Test                 Result
===  ===================================  ===================  =================================
M66  Kill of an armed line                ``mutant-push``      killed (drop count of a kill)
M67  Ready of the consult queue           ``mutant-ht-pnr``    killed (consults never finish)
M68  RT write-back group toward the SP    ``mutant-rt-smoke``  killed (write-back data)
M69  HT idle                              ``mutant-ht-pnr``    killed (HT idle check)
M70  Deadline of an armed line            ``mutant-push``      killed (push wake)
M71  Consult waiting for a freed line     ``mutant-ht-pnr``    killed (Upgrade never finishes)
M72  Age order of the router arbiter      ``mutant-rtr-full``  killed (grant assertion)
M73  Learned push delay                   ``mutant-push``      killed (push wake)
M74  Router request generate loop         ``test-rtr``         does not build
M75  Throttle drop count                  ``mutant-push``      killed (push dropped)
===  ===================================  ===================  =================================

M67, M69 and M71 survived ``mutant-ht-smoke``. M67 and M71 were then
killed by the layout-size home tracker bench, which their rows now name.
M72 was killed by the full-size half of ``test-rtr`` and runs that half
alone. M69 lets ``ht_idle`` rise while a message from the message layer
waits in an input queue, which the architecture specification forbids
(section "Home tracker"). The home tracker bench now checks that
``ht_idle`` is low in the cycle after the tracker takes such a message,
and M69 fails that check in cycle 21 at seed 7.

Every moved row kept its verdict except M30, whose proof still holds. Its
mutant now fails the router input's assertion that at most one arrival is
registered, in the first cycle after reset, so ``mutant-rtr-full`` kills it.

Planned
-------

These cases wait for features that are not built. Each becomes a directed
plane test when its feature lands.

* Push: a push to a consumer with its own Upgrade outstanding (R4 covers
  RdOwn and WriteBack), and model fix c.


Known failures
--------------

A test listed in ``dv/known_failures.txt`` as ``target | pattern | reason``
may fail in CI only the way its entry says. The pattern is an extended
regular expression that must match every error line of the run and must
not match an empty line. The error and verdict lines of each bench are:

==========================================  ====================================  ==============================================
Tests                                       Error line                            Verdict line
==========================================  ====================================  ==============================================
plane tests                                 ``ERROR cycle N: ...``                ``glc_harness: FAIL ... errors=N``
plane tests against ``--no-push``           a target row marked ``MISSED``        ``glc_harness: targets missed, ...``
``test-ht``, ``test-link``, ``test-msg``,   ``ERROR ...``                         ``FAIL: N errors``, ``FAIL: N failures`` or
``test-pm``, ``test-push``, ``test-ram``,                                         ``FAIL after C cycles, N errors``
``test-regs``, ``test-rtr``
``test-ht-smoke``                           ``MISMATCH at cycle N: ...``          ``seed S, C cycles, ..., N mismatches``
``test-rt-smoke``, ``test-sp-smoke``        ``cycle N: ...``                      ``FAIL: N mismatches``
``test-rt-push``                            ``case name, cycle N: ...``           ``FAIL: N mismatches``
==========================================  ====================================  ==============================================

The failure is taken only when the failing verdicts count exactly as many
errors as the log prints and every plane harness run that started has
printed its verdict. A crash or abort, a Verilator or assertion error, a
make error, an error line that reports a time-out or watchdog, push targets
that could not be measured, or an unexpected ``glc_harness:`` message fails
the phase whatever the pattern says. A listed test that passes is reported,
so that its entry can be removed.
