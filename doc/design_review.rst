Design review
=============

Each row below is a fault shown by a concrete failing case worked through
the plan, with the fix that the design carries and the make target that
covers it, or the planned test where none runs yet. DR1 to DR13 were found
in the first plan and R1 to R5 in the plan as changed by them.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A consult is answered and frees its line. The socket then accepts the
       ``m_req`` of a later remote RdOwn before the consult result, serves
       it, and applies the stale "no remote copies" afterwards. Two writers.
     - high
     - The consult holds its line until the socket accepts its result and
       data. Socket rule 6 makes the on-die home apply an accepted result
       before a later ``m_req``.
     - ``test-dr1``
   * - DR2
     - A push-buffer hit is still streaming its beats when a SnpInv for the
       line is accepted. The socket answers invalid, then installs the stale
       S copy.
     - high
     - A push-buffer hit is an RT transaction on its line until the last
       beat is accepted, and the snoop waits for it. The same holds for
       PushAck when a push meets the consumer's own read.
     - ``test-dr2``, a push-buffer hit held on ``m_dat`` and ``m_rsp``
       against the home's SnpInv.
   * - DR3
     - A consumer drops a pushed line whose presence bit stays set. Its later
       RdOwn, or an Upgrade whose copy was lost before a push re-added the
       bit, gets a grant without data.
     - high
     - RdOwn is always answered with DataM. PushAck says kept or dropped, and
       a drop clears the bit. An Upgrade that hits the push buffer completes
       with the pushed data.
     - ``test-dr3``, one directed case per sequence.
   * - DR4
     - RdOwn against a remote dirty owner. A memory read through ``m_req``
       lands in the line slot after the snoop data and overwrites it.
     - medium
     - With dirty data from a remote owner, DataM carries it and no memory
       read is made.
     - ``test-dr4``
   * - DR5
     - One source gets Retry for three lines, but the home records the
       source once, so one CreditGrant comes back and two requests wait
       forever. A retried WriteBack also blocks its line.
     - high
     - Owed count per source, one CreditGrant per Retry, round-robin among
       owed sources. Each grant resends the source's oldest retried request.
     - ``test-dr5``
   * - DR6
     - The standby answer is lost to a CRC error. One side sleeps, the other
       later sends without waking it and replays until the link goes down.
     - high
     - Commands repeat until answered. A side that took part in a standby
       exchange wakes its partner out of band and waits before sending.
     - ``test-link``: every standby and wake command flit hit with even odds,
       and the first three flits of each command kind lost in every
       exchange. Answers also echo the exchange number, so answers still in
       flight from an abandoned exchange are ignored.
   * - DR7
     - At a bit error rate of 1e-6 a busy link replays about every 3,000
       cycles, so a replay count that never clears reaches any limit and
       takes a healthy link down for good.
     - high
     - The count is of replays without ack progress and clears on progress.
       A link at the limit retrains with its state kept. Failed links are
       declared before traffic, and a permanent failure in traffic is fatal.
     - ``test-link`` for the retrain with flits in the replay buffer and a
       400,000-cycle busy run at 1e-6, ``test-link-long`` for a busy run of
       1,200,000 cycles at that rate, ``test-plane4`` for a short random run
       at ``--ber 1e-6``.
   * - DR8
     - A push timer expires during quiesce and its push starts traffic while
       firmware rewrites the route tables.
     - medium
     - Quiesce drops armed pushes and holds push issue until released.
     - ``test-dr8``, quiesce with an armed push, table rewrite, release.
   * - DR9
     - The router's local port moves one flit a cycle, but one-hop traffic at
       85% needs 2.55 flits a cycle in and out of the socket, so links stop
       near 33%.
     - high
     - The local port is three lanes each way, lane ``k`` serving link ``k``
       only, and the message layer and trackers handle several messages a
       cycle.
     - ``test-dr11`` and ``test-dr11-8``, all-to-all one-hop reads on four
       and eight sockets.
   * - DR10
     - Single-port line buffers see a write and a read per line, 1.28
       accesses a cycle at 85% against one.
     - high
     - Each line buffer is four banks of 64 entries, each two 64 by 256
       macros.
     - ``test-dr11``. Planned: a line-buffer bank-conflict unit test.
   * - DR11
     - The socket interface has one 256-bit data channel each way, which
       carries at most half a line a cycle and caps the links at 67%.
     - high
     - A second 256-bit data lane each way, stated as a departure with its
       reason in the interface specification and the README.
     - ``test-dr11`` and ``test-dr11-8``.
   * - DR12
     - On random-share the RT drops most unread pushes silently, so a
       throttle fed only by unused reports never sees them, and unread pushes
       reach about 22% of remote reads against 2%.
     - high
     - The bucket fills on every issued push, empties on every used report,
       and drains by one per 128 remote reads served.
     - ``test-dr12``, random sharing with every ownership grant arming a
       push, against the throttle's bound. The two random-share targets are
       measured by ``test-push-share`` and ``test-push-share-failed``.
   * - DR13
     - A push armed by the last write of a burst fires up to 4,096 cycles
       later, keeping the push engine clocked and waking a link after the
       1,000-cycle idle window.
     - medium
     - First fixed by dropping armed pushes at instance idle, which lost the
       pushes of a producer that computes between its halo writes and its
       barrier. Replaced by T5 to T7: armed pushes stay armed through idle,
       the push engine stays clocked while it holds one, and its enable is
       not part of the idle duty. A push that leaves sends a payload flit,
       so the 1,000-cycle window counts from it.
     - ``test-dr13``, an armed push after a trained burst that leaves at its
       deadline after every link has gone to standby, with every link back
       in standby within 1,000 cycles of its PushAck, and
       ``test-idle-power-short``.
   * - R1
     - A WriteBack crosses a snoop at the socket port. The snoop reaches the
       socket, which has meanwhile written the line back and answers without
       data. The home takes the WriteBack as stale, and the dirty data is
       lost.
     - high
     - If the socket answers a snoop without data while a WriteBack of that
       line has been accepted, the bridge answers SnpRspData from the
       write-back copy, and the home treats the WriteBack as stale.
     - ``test-r1`` (remote reader) and ``test-model-fix-a`` (consult from the
       home).
   * - R2
     - After a push has served a read, an Upgrade waiting on the line is
       granted without data although the socket's copy is no longer valid.
     - high
     - An Upgrade not yet sent when a SnpInv of its line is checked, taken
       between the SnpInv's arrival and the socket's answer, or still
       offered on ``s_req`` when the socket takes the SnpInv, goes out as
       RdOwn. An Upgrade that reaches the home without its requester in
       the vector gets DataM. A push to a consumer with its own Upgrade
       outstanding is dropped.
     - ``test-r2-upgrade`` (Upgrades crossing a SnpInv) and
       ``test-model-fix-b`` (a retried Upgrade must be resent as RdOwn).
       ``test-r2-push`` for the push sequence, and
       ``test-upgrade-snoop-race``, ``-queue`` and ``-tag`` for an Upgrade
       sent or offered while the SnpInv is on its way to the socket.
   * - R3
     - A directory entry whose vector is empty is chosen as victim while its
       line is being pushed, so the push's sharer is never recorded.
     - high
     - Every way whose line has an active home-tracker entry is excluded from
       both victim choices, whether or not its vector is empty.
     - ``test-r3``, with the lock held by a consult and by a parked memory
       read. ``test-model-pipeline`` hammers one set for the allocation race of
       the pipeline model. Planned: the push
       sequence, a line with an empty vector chosen as victim while it is
       pushed.
   * - R4
     - A snoop of a pushed line is answered from an older write-back copy
       that the consumer's RT still holds, so stale data reaches the home.
     - high
     - A push to a consumer with its own RdOwn, Upgrade or WriteBack
       outstanding on the line is dropped, and PushAck reports the drop.
     - ``test-r4``, a push that meets the consumer's own RdOwn, or its
       WriteBack held before ``WB_DONE`` is accepted.
   * - R5
     - A wake arrives during the standby handshake. The awake side finishes
       its standby entry anyway, and its partner, taking any flit as proof,
       sends to a sleeping side.
     - high
     - An awake side answers a wake with AWAKE and cancels its pending
       standby entry. The waking side holds wake until AWAKE arrives and
       accepts no other flit as proof.
     - ``test-link``: a packet offered at one side or both at offsets of 0 to
       about two round trips after the first ``STBY_REQ``, at PHY latencies
       of 8 and 48 cycles each way and two mixed pairs, with a check that no
       payload flit reaches a sleeping PHY and that wake drops only after an
       ``AWAKE`` that echoes the waking side's exchange number.

Timing and quiet-plane changes
------------------------------

These rows come from working the same kind of cases through the registered
socket port readies and valids, the link's registered stall toward the
router, the two-level tracker picks, the registered directory lock mask and
push buffer compare, the armed pushes kept through idle, the eight-flit DAT
ejection queues and the home tracker's per-lane data pick. No fault was found
in the two-entry socket skids with socket rule 6, reset and quiesce, in the
registered ``phy_awake``, in the per-lane room counts across a route-table
change or quiesce, in the push buffer compare against a slot written or
invalidated in the same cycle, or in the credits and order of the DAT
ejection queues.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The router registers ``link_rtr_stall``. The link learns of a
       ``REPLAY`` from its partner in cycle ``r`` and stalls from ``r+1``,
       but the router now stops granting only in ``r+2``. The flits granted
       in ``r-1``, ``r`` and ``r+1`` reach the link in ``r+1`` to ``r+3``
       while the replay holds them, and the third finds the two-flit holding
       queue full. Raising the stall a cycle early works for the free-place
       count only, not for a replay, a retrain or the first ``STBY_REQ``.
       The standby probe flit now arrives three cycles after its probe, so
       the next probe still sees an empty queue and lets a second flit by.
     - high
     - The holding queue takes three flits and the free-place count includes
       the third. The probe drops the stall one cycle in four.
     - ``test-link``: the router model grants toward the link in every
       cycle while a ``REPLAY`` arrives and at the first ``STBY_REQ``, every
       flit is checked to leave once and in order, and every standby probe
       is checked against the flits held or on their way.
   * - T2
     - Two-level directory issue pick. A head's ``LOOKUP`` waits in its group
       register when a back-invalidation of its line is placed in front of
       it in cycle ``d``. Its request bit falls only at the end of ``d``, so
       the staleness check passes and level 2 loads the ``LOOKUP`` into the
       issue register in ``d``. The drop of a demoted entry's ``LOOKUP``
       looks at the issue register in ``d`` and misses it. The lookup issues
       once the victim FIFO is empty, while the back-invalidation still runs.
     - high
     - Level 2 refuses an entry demoted in the same cycle, and a demotion
       clears the entry's group register as well as the issue register. The
       pipeline model gets the group register stage.
     - A home tracker bench case that demotes a head while its ``LOOKUP``
       sits in its group register and in the cycle in which level 2 takes
       it, and ``test-model-pipeline`` with the group register.
   * - T3
     - Lock mask registered from the D0 set. Lookup A allocates way 5 of a
       set and is in D1 when B, on another line of the set, enters D0. If
       B's compare is made as it enters D0, B then waits there two cycles
       behind A, and A's entry learns way 5 in a cycle that is not the
       compare cycle, so the added OR misses it. B misses in the full set,
       the LFSR pick can take way 5, and A's line is back-invalidated during
       A's own transaction.
     - high
     - The HT compares in every cycle that an operation spends in D0 and
       registers the compare of the cycle in which it moves to D1. No
       same-set D3 falls in that cycle, so the OR is not needed. The
       pipeline model takes the moved compare.
     - A directory pipeline case in which an operation waits in D0 behind an
       allocating lookup on its set and then misses in the full set, also in
       ``test-model-pipeline``.
   * - T4
     - Push buffer compare registered from the message layer's output. A
       data message offered in cycle ``t`` is compared in ``t`` and taken in
       ``t+1`` at the earliest, and the next one is offered only after that.
       DataS then arrive one every two cycles, while every requester tracker
       takes 0.64 data messages a cycle at 85% busy links.
     - medium
     - Compare the heads of the three DAT ejection lanes before the merge, or
       hold only PushData for the cycle, because DataS and DataM land in
       their entry's own slot.
     - ``test-dr11`` and ``test-dr11-8`` for the throughput, and
       ``test-rt-push``, in which a data message is offered to the requester
       tracker in every cycle and DataS are taken one a cycle. The three
       ejection lanes meet in the message layer, so the bench offers their
       merged stream.
   * - T5
     - The push engine's gate opens only in cycles in which a slot is armed,
       freed or due. Its cycle count stops with its clock, so a slot never
       falls due in a quiet instance. With the count kept running, a slot's
       equality compare still passes unseen while the gate is closed. For
       example, slot A falls due while all 8 push entries of the HT are busy
       and waits in the issue register, and slot B's deadline passes 50
       cycles later with the gate closed, so B goes out 8,192 cycles late.
       Reports, kills and remote reads in other cycles are lost, and a lost
       ``ISSUED`` report leaves the throttle bucket short of its charge. With
       ``test_mode`` high the count moves and the ports differ.
     - high
     - Keep the push engine clocked while any slot is valid, as today. Its
       enable is not part of the idle duty. A due push then wakes the HT by
       the existing arrival term, and the power manager needs no compare.
     - ``test-test-mode-push``, pushes armed across the idle window on
       eight sockets with ``test_mode`` high against the same run with it
       low. Planned: a push engine bench case under the power manager's
       gate with the push reserve full at the first deadline, a second
       deadline while it waits, and reports in quiet cycles.
   * - T6
     - The running minimum of the deadlines. Deadlines are 13-bit and wrap.
       Slot A armed at count 8,100 with delay 200 has deadline 108, and slot
       B armed a cycle later with delay 64 has 8,165. A plain minimum keeps
       108 and opens the gates 135 cycles after B fell due. When the earliest
       slot is taken or killed, the next minimum needs the search over all
       slots that the running minimum was meant to avoid.
     - medium
     - None needed once T5 is fixed, because the slots keep their own
       compares.
     - A push engine bench case that arms slots across the wrap of the count
       and frees the earliest slot first.
   * - T7
     - A producer writes nine lines of one home 30 cycles apart, each arming
       a push to socket C with a delay of 1,600, and C reads them soon after.
       C's last CompAck is the last transaction. The pushes fall due 1,100 to
       1,340 cycles later and each is cancelled LATE at its re-read, moving
       nothing on a socket port or link. Each keeps the HT enabled about 26
       cycles and the directory about 21, some 420 enable cycles in the duty
       window against 400 (5% of eight enables). Opening the message layer,
       router and links for a due push makes four enough. Counting a push as
       a transaction would move the window and so change the target.
     - high
     - Kill an armed line in D3 when the home serves a RdShared of its last
       reader or a WriteBack of its writer, so that a push that would be
       cancelled is not kept. Open nothing for a due push but the push
       engine, and keep the specification's definition of the last
       transaction.
     - ``test-idle-armed-read``, nine armed lines on eight sockets that
       their consumer reads before the deadlines, which fall in the duty
       window.
   * - T8
     - ``test-dr13`` checks that an armed push is dropped when the instance
       goes idle, which the change removes, so it fails. The fix of DR13, the
       idle budget, the ``PM_IDLE`` and ``PUSH_DROPPED`` descriptions, the
       drop-strobe cover point and the note on lost arms all describe the
       drop.
     - low
     - Rewrite ``test-dr13`` and these texts with the design change, and
       mark DR13 as replaced by T5 to T7.
     - ``test-dr13`` rewritten: an armed push after a trained burst issues
       at its deadline once every link is in standby, and every link is back
       in standby within 1,000 cycles of its PushAck.
   * - T9
     - With the router's copy of ``link_rtr_stall``, a flit granted in a
       standby probe reaches the link three cycles after the probe, but the
       power manager closes a sleeping link's gate after two high stall
       cycles. The link probes in ``p``, a flit reaches the idle router in
       ``p+1`` and is granted from the copy of the low stall, the link's
       gate closes for ``p+2`` because the router still counts as idle, and
       the flit arrives in ``p+3``. The link missed the edge at the end of
       ``p+2``, so in its own cycles the flit comes two after the probe
       instead of three, while the holding queue and the next probe count
       on three, and its checker's
       ``m_router_stall`` fires (``test-push-halo-quiet-short`` on seed 7,
       link 1 of socket 0).
     - high
     - The top gives the power manager each link's stall ANDed with the
       router's copy, so a link's gate closes only after three high cycles
       of its stall, once every granted flit has arrived. The link then
       also stops with all three of its stall values high, as a link kept
       clocked by ``test_mode`` has them.
     - ``test-push-halo-quiet-short``, and the top checker's
       ``a_link_gated_settled``, which every plane test runs. On seed 7
       ``test-test-mode`` passes with the fix and failed without it (ports
       different from the run with ``test_mode`` low from cycle 6,885).
   * - T10
     - With the changes of T1 to T4 in place, ``test-link-cut`` at seed 7
       cuts link 0 of socket 2 in cycle 3,024. Home 3 has left socket 0's
       cached copy of line ``0x1800589c4`` out of its vector since cycle
       2,998, before the cut. The presence check fires 2,000 cycles later,
       and the run stops 2,000 cycles after that first error, before the
       link has reached its replay limit twice, so the target finds no end
       of the link down. The same run without the cut ends with no error, so
       the gap is one that the traffic lost on the cut would have closed.
       The harness depended on the traffic's timing at the cut, not on a
       fault of the home tracker or the directory.
     - medium
     - The harness waits after the first error as for a link that went down
       once a link has been cut. Errors after the cut were already allowed.
     - ``test-link-cut``

T5 to T8 are built as their fix column says. The planned push engine cases
of T5 and T6 run as the gated cases of ``test-push`` and its cases across the
wrap of the count, beside ``test-test-mode`` on ``--workload
idle-after-push`` and ``test-idle-read-first`` for the kills of T7. The kill of T7 carries a late
mark for the reader's RdShared, so that the killed push still shortens its
consumer's delay as the LATE report of its re-read would have.

The push engine is now gated while lines are only armed. Its count, input
registers and deadline compares run on the free clock, and a compare's
registered result opens the gate for the cycle in which its slot falls due.
This replaces the fix of T5 (keep the engine clocked while a slot is valid),
and the engine's enable is counted in the idle duty.

The fix of T2 has since changed. A group that holds the demoted head as its
winner still offers it in the demotion cycle and drops it in the next one,
and the issue register drops the head's operation in the cycle after the
demotion, by a compare with a register of the demoted entry. The victim hold
keeps the lookup back in the demotion cycle itself.

Learned push delay
------------------

These rows come from working cases through the learned push delay, in which
an UNUSED report sets its consumer's delay to the age of the consumer's
earliest push since its last report (Bridge microarchitecture, "Push
engine").

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The quiet halo on eight sockets. Each producer rewrites half of its
       lines 256 cycles after its last halo write, and its write phase takes
       up to 1,427 cycles. Every push that leaves before the rewrite is
       reported UNUSED and adds one step of 64 cycles, so each consumer's
       delay takes about 20 wrong pushes to pass the rewrite. At seed 7 over
       16 steps the homes sent 472 pushes that were never read, 59 a home,
       which the throttle keeps in the bucket beside a step of read pushes
       that wait for their USED reports. The committed count reaches the
       cap plus 32 and part of every step is held back, and 776 of the 1,920
       halo reads from step 6 on hit the push buffer (40.4%).
     - high
     - An UNUSED report sets the delay to the age of the consumer's earliest
       push taken since its last report, if that is longer than the step
       makes it, held at the maximum. The same run then sends 192 pushes
       that are never read, 24 a home, from two steps of training (L3), and
       serves 1,502 of the 1,920 reads from step 6 on (78.2%).
     - The ``learned delay`` cases of ``test-push`` and
       ``test-push-halo-quiet-short``. The eight-socket figures are in the
       README, sections "Results" and "Known issues".
   * - L2
     - The record stores a 13-bit count. A consumer whose push was taken
       8,200 cycles before its UNUSED report would read an age of 8 cycles
       and keep a short delay.
     - medium
     - The record closes in the cycle before the count comes round to the
       stored value, so a later UNUSED report adds the step only.
     - The ``learned delay closes`` case of ``test-push``.
   * - L3
     - The engine's count stops while its gate is closed. A push is taken,
       no slot stays valid and the gate closes until the rewrite's grant
       arms the line again, so the age comes out short by that time. In the
       quiet halo on eight sockets the first step of training set the delays
       to 842 to 1,364 cycles, short of the rewrites, and a second step of 12
       wrong pushes a home was needed.
     - medium
     - The engine's count now runs on the free clock, so an age is exact.
     - ``test-push``
   * - L4
     - A consumer that does not read a step's lines, as in the skipping
       halo. The UNUSED reports come with the next step's writes, a whole
       step after the take, so the delay grows to about a step and the
       consumer's pushes of the next step wait past its reads. Late kills
       then shorten the delay by one step each.
     - low
     - None in the engine. Fewer pushes leave, and the bounds on pushes
       never read and on link flits come from the confidence rule and the
       throttle, which do not depend on the delay. Hits are lost on the
       shifted and skipping halo and on migratory sharing, which have no hit
       target. Pushes armed in the last step can now leave after the
       harness's end of the run, which failed
       ``test-push-halo-skip-short`` with a snoop at a socket after the
       end, so these workloads now end only once every home's pushes have
       settled. Random sharing with the push threshold at 0
       (``test-dr12`` at seed 7) then ended with a push still on a link, so
       random sharing waits in the same way.
     - ``test-push-halo-shift-short``, ``test-push-halo-skip-short`` and
       ``test-push-migratory-short`` against their bounds.
   * - L5
     - The age is taken while the training disturbs the step. The early
       pushes make the producer's rewrites ConsultOwn round trips, so the
       last rewrites and their UNUSED reports come several hundred cycles
       later than in a trained step. In the quiet halo on eight sockets the
       second step of training set the delays to 1,843 to 2,005 cycles,
       while the last lines written are read about 1,712 cycles after the
       write phase. From step 6 on each home missed about 4 reads a step
       with no kill and no LATE, UNUSED or DROPPED report, and received 4
       USED reports fewer than the pushes it sent, which fits pushes that
       leave while their consumer's read is on its way to the home. Nothing
       then shortens the delay, the unreported charges stay in the bucket,
       and from step 11 or 12 the throttle held back 3 to 8 arms a home in
       each step. How the requester tracker ends such a push was not
       traced.
     - high
     - The consumer marks the PushAck of a push that served its own
       outstanding read with ``LATE``, the home reports SERVED_LATE, and the
       engine shortens the consumer's delay by the step and returns the charge
       to the bucket.
     - ``test-push-halo-quiet``, whose hit target is missed (README,
       section "Known issues").

Sleeping push engine and late pushes
------------------------------------

These rows come from working cases through the planned changes to the push
engine, before their RTL was written: the engine gated while lines are only
armed with ``UNIT8_EN`` counted in the idle duty, the SERVED_LATE report of
a push that served its consumer's own read, and the throttle moved from the
arm to the issue. The plan then had a due push that the throttle refused
wait in its slot, and S1, S3 and S4 follow from that.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A home at the throttle's limit holds a consumer's due push past its
       deadline. The consumer's read reaches the home first, the home kills
       the slot with a late mark, and the delay drops by a step although it
       was right. Four such pushes in a step take a trained delay of 1,850
       cycles to 1,594, below the distance after which the quiet halo
       rewrites its first lines, so the next step pushes wrong lines.
     - high
     - The throttle no longer holds a due push. At the issue decision it is
       loaded or dropped, and a dropped push makes no report. A late kill of
       a slot that has already fallen due leaves the delay alone. A push
       that waited for the home tracker (not for the throttle) and comes
       back LATE or SERVED_LATE still takes a step, as LATE did before.
     - ``test-push``, the late kill of a due slot and the throttle drop at
       the issue decision.
   * - S2
     - A kill, re-arm or quiesce drop reaches a slot in the cycle after its
       deadline compare matched, so either a freed slot becomes due or a
       re-armed push leaves at once with its new consumer.
     - medium
     - The events win. A match makes its slot due only if the slot is not
       freed or re-armed in that cycle. Checkers assert that a due slot is
       valid and that a slot armed in a cycle is not due in the next.
     - ``test-push``, a kill, a re-arm and a quiesce each in the cycle after
       the compare with the gate closed before the deadline.
   * - S3
     - A push held by the throttle after the last remote read of a run is
       never released, because nothing lowers the bucket any more, so a
       random-sharing run that waits for every push to settle ends on its
       time-out.
     - medium
     - Gone with the fix of S1. Every due push is loaded or dropped in the
       first cycle in which the issue register is free.
     - ``test-dr12``, run to its end.
   * - S4
     - With ``UNIT8_EN`` counted, every held deadline opens the engine's
       gate for its own cycle and the 16-cycle hold. Twenty-seven held
       deadlines in an idle window cost 459 enable cycles against the 450
       that 5% of nine enables allows.
     - medium
     - No deadline is held (S1), and the engine's hold is one cycle whatever
       ``PM_CFG.HOLD`` says, because ``push_busy`` covers every longer tail.
       A deadline then costs about 5 enable cycles.
     - ``test-pm``, ``test-idle-armed-power-short`` and
       ``run-idle-power-armed``.
   * - S5
     - A push that the home cancels at its directory re-read restarts no
       idle window but opens the engine, the home tracker and the
       directory. With ``UNIT8_EN`` counted and the 16-cycle hold, six such
       pushes in one window reach 5.1% duty.
     - medium
     - The one-cycle hold of S4. A cancelled push now costs about 54 enable
       cycles (home tracker 26, directory 21, engine 7), so about eight fit
       in a window, as before the engine's enable was counted.
     - ``test-idle-armed-read``, ``test-idle-power-short``.
   * - S6
     - SERVED_LATE was planned to store the minimum delay when the step is
       larger than the delay, while LATE stores the clamp of zero. After
       firmware lowers ``PUSH_DELAY_MIN`` the two would read differently.
     - low
     - LATE and SERVED_LATE share one datapath and store the same value.
     - ``test-push``, both reports with the step above the delay and then a
       lower minimum.
