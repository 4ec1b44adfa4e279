Design review
=============

The plan was reviewed before design work by readers who had no part in it.
They worked concrete cases through it, recomputed its budgets and reported
only faults that they could show with a failing case. Every finding below
changed the plan. A second review of the changed plan found R1 to R5, which
were settled as shown. The last column names the make target that covers
each row, or the planned test where none runs yet.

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
     - An Upgrade not yet sent when a SnpInv of its line is handled goes out
       as RdOwn. An Upgrade that reaches the home without its requester in
       the vector gets DataM. A push to a consumer with its own Upgrade
       outstanding is dropped.
     - ``test-r2-upgrade`` (Upgrades crossing a SnpInv) and
       ``test-model-fix-b`` (a retried Upgrade must be resent as RdOwn).
       ``test-r2-push`` for the push sequence.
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
