===============
Protocol models
===============

Two Murphi models check the coherence protocol beside the RTL. The message
model (``dv/model/glc_msg.m``) runs the cross-socket protocol at the message
level, in four runs of one line and one run of two lines of one home that
share its tracker. Three of the one-line runs have three sockets and each
leaves out one part, and the fourth has every part with one requester. The
pipeline model (``dv/model/glc_pipe.m``) runs the home tracker's allocation
stage and the directory pipeline cycle by cycle, in three runs of reduced
size. ``make model`` generates the verifiers with rumur, compiles them with
``cc -O2 -mcx16 -pthread`` and runs each on two threads with a five-minute
limit. A run that finds an error, crashes or runs out of time fails the
target, and so does a configuration edit of the model source that does not
apply. ``make model`` stays outside CI for its run time.

Message model
=============

Every line is homed on the same socket, and the other two are only ever
requesters. Each socket has one cache per line, kept as MESI: the local
cache behind the on-die home at the home socket, and the socket's cache
behind its requester tracker (RT) at the other two. Remote sockets only hold
S or M, since the home grants only DataS and DataM. Data is a write counter
kept modulo 2. A write needs M or E and flips the value, and every valid copy
must hold the last written value. Any stale read that needs more writes to
show also shows with one, so two values are enough.

=====================  ==========================================================
Part                   Behaviour in the model
=====================  ==========================================================
Home tracker (HT)      One queue per line in arrival order, only the head is
                       served. The head holds the line until CompAck or
                       PushAck, until its last snoop answer for a write-back or
                       back-invalidation, or until the consult result is applied.
Pool                   One pool for the home, shared by its lines. Shared pool
                       of 1, no socket reserves, one reserve each for the push
                       engine and eviction. A request or WriteBack that finds
                       no entry gets Retry and raises its source's owed count.
                       An entry held for a socket goes to the next request of
                       that socket, whatever its line. A freed shared entry
                       goes to an owed source with CreditGrant. Which owed
                       source gets it is a free choice, which covers the
                       tracker's round-robin.
                       Consults wait for a free shared entry.
Directory              One way per line. Present, owned flag and a 3-bit vector.
                       A victim choice by another line of the set can take the
                       way whenever the line has no HT entry (fix d). With
                       holders, it starts a back-invalidation from the eviction
                       reserve that keeps the line locked until done.
Push                   One slot per line. It can be armed with any remote reader
                       when the home starts an ownership grant, and it expires
                       or is dropped at any time. The HT cancels a push whose writer
                       no longer owns the line, whose reader holds it or whose
                       reader is queued on it.
RT                     At most one transaction per line, retried requests kept
                       in the order of their Retry and the oldest resent on
                       each CreditGrant, write-back copy held until WbAck,
                       one push-buffer entry per line (hit, drop at any time,
                       Upgrade takes it), and snoops forwarded to the socket.
                       The one exception to a transaction per line is an
                       Upgrade that the socket sends after a push has served
                       its read, which waits until the home's DataS for
                       that read.
On-die home            ConsultShared on a local read miss, ConsultOwn on a local
                       ownership request (also from S), silent local eviction
                       with write to memory from M.
Other line             Only in the two-line run. A second line of the home whose
                       requests from the two requesters take reserved or shared
                       entries, get Retry and CreditGrant through the same
                       path, and give their entries back at any time.
=====================  ==========================================================

Fixes a, b and c can be switched off with the constants
``FixSnoopFromWriteBack``, ``FixUpgradeToRdOwn`` and
``FixPushDropOnOwnRequest``, while d and e are always in. Fix b has a second
constant. ``FixUpgradeToRdOwn`` sends as RdOwn every Upgrade of the line that
the RT holds unsent when it checks a SnpInv (a retried one, or one waiting
behind a served read), and ``FixUpgradeWhileSnpInvOpen`` does the same for
every Upgrade that the socket sends after the check until it answers the
SnpInv. The model checks a SnpInv in the step in which it reaches the RT, so
the two together cover the time from its arrival to the socket's answer.

Properties
----------

* One writer or many readers per line, counting socket caches, the home's
  local cache and push-buffer entries, so a pushed copy must be shared.
* Every valid copy, push-buffer entries included, holds the last written value.
* The presence vector covers every remote holder (socket copy or push-buffer
  entry). During a back-invalidation, the entry's outstanding snoops stand in
  for the vector.
* A remote M holder is the recorded owner.
* A message that the receiving state does not expect is an error, and so is
  a second message of one type for one line and socket in flight.
* Deadlock. The environment may start draining at any time, after which no
  socket starts anything new. A draining state with work still in flight and
  no enabled rule is reported as a deadlock.

Decisions
---------

Where the design leaves room, the model chooses as follows. Each choice holds
for the RTL.

1. The network delivers messages in any order, across classes and within a
   class, with one exception. Retry and CreditGrant from the home to each
   socket travel in one queue in the order sent, because both are RSP from
   the home to that socket. This is the only place where the protocol relies
   on per-class order. Without it a grant could arrive before its Retry, and
   with two lines a grant could resend a request that is not yet the oldest.
   For progress any-order delivery adds nothing that the class order could
   block, because every receiver consumes RSP and DAT without waiting.
2. Transfers across the socket port are atomic. A grant, a push-buffer hit
   and a consult result are applied to the socket in one step, and ``m_req``
   is served in one step (socket rules 2, 4 and 6). The only split transfer
   is ``m_snp``, which the socket may answer after it has issued other
   requests on ``s_req``, because that is where the races of a WriteBack and
   of an Upgrade with a snoop live.
3. The bridge sends no grant, CompUpgrade or PushData toward a socket while a
   snoop for that line is unanswered there.
4. A remote M copy is always dirty, so every snoop of an M holder returns
   SnpRspData.
5. The home's local cache may take E after ConsultShared when no remote copy
   is left, and E to M is silent.
6. The predictor is a free choice. When the home starts an ownership grant
   (RdOwn, Upgrade or ConsultOwn), the line may be armed with any remote
   reader other than the new writer, and otherwise its armed push is killed,
   as the directory does. This covers every arm that the real predictor can
   make.
7. A back-invalidation is started by a victim choice made for some other line
   of the set. That other line is not modelled, so when the real line comes
   back, the other line leaves the way with no holders of its own.
8. A push reaching an RT whose own RdShared is outstanding is served to the
   socket at once, PushAck reports kept, and the later DataS is acked without
   a second delivery. A push reaching an idle RT is kept or dropped freely,
   which stands for a full push buffer.
9. A socket does not silently drop an S copy while its own Upgrade for that
   line is outstanding.

Runs and what they leave out
----------------------------

The two requesters are alike, so the sockets are a symmetric type and the
verifier stores one state for each pair of states that differ only by
swapping them. The tracker's round robin among owed sources would break that
symmetry, so the model hands a freed entry to any owed source, which covers
every order the round robin can produce. Fairness between owed sources is not
checked.

One line with every part in has 3,311,568 states, and its search took 126 s
on two threads at a load average of 2 to 6. An earlier version of the model
with 2,707,820 states took 245 s at a load average of 23 on eight cores and
ran out of time at 38 to 45, so one line is checked in four runs, each over
its whole state space, and each leaves out one part that another run keeps.
``RemoteWriteOn`` switches off the requesters' RdOwn and Upgrade, and with
them their M copies and WriteBacks, ``PushOn`` switches off pushes, and
``NumSockets`` of 2 leaves the home with one requester.

==================================  ===============================  ==============================
Run                                 Leaves out                       Kept by
==================================  ===============================  ==============================
``make model-msg``                  RdOwn, Upgrade and WriteBack     ``model-msg-remote-writers``,
                                    from the requesters, so the      ``model-msg-consults``,
                                    home's own cores are the only    ``model-msg-two-lines``
                                    writers
``make model-msg-remote-writers``   Consults and the home's local    ``model-msg``,
                                    cache                            ``model-msg-consults``
``make model-msg-consults``         Pushes                           ``model-msg``,
                                    (``PushOn`` false)               ``model-msg-remote-writers``
``make model-msg-one-requester``    The second requester, so every   ``model-msg``,
                                    push comes from the home's own   ``model-msg-remote-writers``,
                                    cores and no remote copy is      ``model-msg-consults``
                                    snooped for another requester
==================================  ===============================  ==============================

All four parts (remote writes, consults, pushes and back-invalidations) meet
in the one-requester run, and every two of them meet in at least one run
with two requesters. Back-invalidations are in all four runs. No run has a
push, a consult and a remote write with two requesters, for example a push
from the home's own core to one requester that meets the other requester's
RdOwn while the home's local cache holds the line.

``make model-msg-two-lines`` keeps only what two lines of one home share: the
tracker's pool and reserves, the Retry and CreditGrant path and the order of
the RT's retried requests. The first line keeps its remote requests,
write-backs, snoops, Retry and CreditGrant, and leaves out its pushes, its
back-invalidations and the on-die home's consults, which take reserves that
remote requests do not share or hold a shared entry only for a while, as the
second line's requests already do. The second line is kept only as a user of
the pool. Its transactions need no further entry to finish, so freeing its
entries at any time covers every order in which it could finish.

The other shared parts are argued, not run. The push engine has 32 slots and
the push buffer 64 lines, so two lines never compete for one, and a full
table or buffer only loses a push, which the free arm and drop rules cover.
The throttle only withholds arming, which is a free choice here. Also left
out are more than one push-buffer entry per line, the predictor's confidence
and delay, and livelock other than a draining state with nothing enabled. A
consult that keeps losing its entry to owed remote sources is not detected,
because the model's consults wait for a free shared entry and the tracker's
rule that a waiting consult takes the home socket's turn is not modelled.

Pipeline model
==============

The pipeline model follows section "Directory pipeline" of the Bridge
microarchitecture and the home tracker's allocation and directory issue as
built. At full size it has two sets of one way each, two lines per set and
two banks (bank is the set index modulo the bank count), and four
transactions in all. Every stage register is kept: the allocation decision
and the cycle in which it reaches the entries, the victim FIFO, the
registered winner of each bank's picker, the tracker's issue register, the
operation in D0, D1, D2 and D3 with the set data read in D1, and the lock
bit of the set's way, taken in the cycle in which the operation issues. The
issue stall is exactly the contract's (an earlier operation on the set in D1,
D2 or D3, or an operation on the same bank in D2). A head issues a LOOKUP and
may later issue one UPDATE. A lookup that misses a set whose way is locked
gets ``wait`` and issues again.

A line head locks its way only when it knows the way, from its own lookup or
handed on by the entry ahead of it. A miss that replaces a way with holders
sends the victim to the FIFO at the D3 response. A victim is chosen for
allocation ahead of a new arrival whenever the eviction reserve has room,
which the model picks freely each cycle. When the victim's line already has
entries, the back-invalidation is placed in front of the line's head, which is
demoted. Lookups are held in the issue register while a victim waits in the
FIFO or is being placed. Each bank's picker holds one winner. A bank whose
winner was taken picks again, freely among its heads that want to issue except
the head in the issue register, the winner it held and the head being demoted,
and it picks one whenever there is one. A bank whose winner is being demoted
still offers it in the demotion cycle. The model empties that bank's winner
register at the end of the cycle without a new pick, which has the effect of
the tracker's dropped flag, and the bank picks again in the next cycle. The
issue register takes a winner from a bank other than the bank of the operation
in D1 whenever there is one, so it can take the demoted head in its demotion
cycle, when the victim hold keeps the lookup back.

A demoted head's operation is dropped from the issue register in the cycle
after the demotion. At the end of the demotion cycle the model marks the
operation in the issue register if its head is the one demoted, whether it was
loaded in that cycle or earlier. In the next cycle a marked operation does not
issue and leaves the register, and another winner can be loaded in the same
cycle. The mark stands for the tracker's compare of the issue register's entry
with its register of the demoted entry. Like the tracker, the model does not
check a winner's request again, and it asserts instead that every winner still
wants to issue. The tracker's round robins only narrow these choices, so the
model covers them.

A reference copy of each set is updated when an operation decides in D2. The
model checks that the set read in D1 equals the reference when the operation
decides, so every lookup reads the set after every earlier write and no
update is lost. It also checks that a bank is never read and written in one
cycle, that no lookup decides on a line between its victim choice and the end
of its back-invalidation, that a victim line has no head that has looked up,
that a head that knows its way finds its line there, and that two
transactions never hold one line. A liveness property checks that every
transaction completes.

The full model has 3,459,961 states. Without the liveness property, in a copy
that no make target runs, its search took 127 s on two threads at a load
average of 14 to 17. With liveness, an earlier version of the model with
3,451,369 states ran out of the 300 s limit at a load average of about 15
while the verifier proved liveness, which it does after the search in passes
that grow faster than the state count. ``make model`` therefore checks the
pipeline in three runs, each over its whole state space with every property
and the liveness check. Two keep both sets and lower ``Requests`` from four to
three, and the third keeps four requests on the two lines of one set
(``NumSets`` 1).

==============================  ==========================  ===========================  ==============================
Run                             Sizes                       Leaves out                   Kept by
==============================  ==========================  ===========================  ==============================
``make model-pipe``             two sets, two banks,        the fourth request           ``model-pipe-one-set``
                                three requests
``make model-pipe-one-bank``    two sets in one bank,       the fourth request and the   ``model-pipe-one-set``,
                                three requests              second bank                  ``model-pipe``
``make model-pipe-one-set``     one set of two lines,       the second set, with the     ``model-pipe``,
                                four requests               bank stall and operations    ``model-pipe-one-bank``
                                                            on another set
==============================  ==========================  ===========================  ==============================

Three requests are the fewest that reach the victim cases on one set: the
first leaves holders in the way, the other line of the set misses and chooses
the first line as victim, and a third request for the victim's line becomes
its head around the D3 response and is demoted. Both victim rules of the
tracker still fail when switched off in the three-request run with two banks
(see Results), so that run reaches the demotion. It also reaches a demoted
head that is loaded into the issue register in its demotion cycle, and an
issue register that drops a demoted head and loads another winner in the same
cycle. The bank stall needs only two requests on two sets. No run has four
requests over both sets, so a demotion never meets an operation on the other
set and two victims are never in the FIFO at once. An invariant of one victim
at a time, added to copies of the three runs, holds in all of them.

Results
=======

=============================  ======================================  =========  ========  =======  ==========================================
Run                            Target                                  States     Verifier  Target   Result
=============================  ======================================  =========  ========  =======  ==========================================
One line, requesters read      ``make model-msg``                      237,108    8 s       27 s     No error
only
One line, no consults          ``make model-msg-remote-writers``       304,424    10 s      29 s     No error
One line, no pushes            ``make model-msg-consults``             156,068    5 s       29 s     No error
One line, one requester        ``make model-msg-one-requester``        38,064     1 s       22 s     No error
Two lines                      ``make model-msg-two-lines``            833,652    27 s      48 s     No error
Pipeline, three requests       ``make model-pipe``                     217,881    13 s      18 s     No error, liveness holds
Pipeline, three requests,      ``make model-pipe-one-bank``            199,257    25 s      29 s     No error, liveness holds
one bank
Pipeline, one set              ``make model-pipe-one-set``             73,149     3 s       8 s      No error, liveness holds
=============================  ======================================  =========  ========  =======  ==========================================

The rows come from one run of ``make model`` on two threads, which took
210 s in all while other work kept the machine's load average (over one
minute) between 2.1 and 3.9 on eight cores. The verifier column is the
verifier's own time, to which the five-minute limit applies, and the target
column adds generating and compiling the verifier.

``make model-extra`` runs the model with a fix or a victim rule switched off,
to show that the check still finds the fault. Fix a is switched off in the run
without pushes, fixes b and c in the run without consults, fix b's check part
alone (``FixUpgradeWhileSnpInvOpen`` false) in the one-requester run without
back-invalidations, and the victim rules (``HoldLookupIssue`` and
``DropDemotedIssue``) in the three-request run with two banks. The failing
runs stop at the first error, and their state counts vary with thread timing.
The rows come from one run of ``make model-extra`` (107 s in all). Copies of
the pipeline model at full size fail on the same two checks, after 157,963
and 1,344,043 states on two threads.

=============================  ======================================  =========  ===========================================================================
Switched off                   Target                                  States     Result
=============================  ======================================  =========  ===========================================================================
Fix a                          ``make model-no-fix-a``                 17,934     "Every copy holds the last written value" fails
Fix b                          ``make model-no-fix-b``                 196,822    Error "CompUpgrade with no valid copy at the socket"
Fix b after its check          ``make model-fix-b-check-only``         24,853     Error "CompUpgrade with no valid copy at the socket"
Fix c                          ``make model-no-fix-c``                 18,907     "One writer or many readers" fails
Issue hold                     ``make model-pipe-no-issue-hold``       61,867     "Victim line has a head that has looked up" fails
Late drop                      ``make model-pipe-no-drop``             75,886     "Lookup decides while the line's old holders are not invalidated" fails
=============================  ======================================  =========  ===========================================================================

``LockAtIssue`` switched off takes the lock when the operation enters the
issue register instead of when it issues. No make target runs that variant.

Counterexamples
===============

Most of the faults below are driven from the socket ports by ``test-model-fix-a``,
``test-model-fix-b`` and ``test-model-pipeline``. The push case of fix c is
covered by ``test-r4`` for RdOwn and WriteBack, and its Upgrade case is
planned (Test plan, "Planned").

Fix a off (write-back against snoop)
   Socket 1 takes line 0 in M with RdOwn and writes it. The on-die home of
   socket 0 sends ConsultShared, and the HT sends SnpShared to socket 1.
   Before socket 1 accepts the snoop it writes the line back, and the RT
   accepts the WriteBack. The socket answers the snoop with no data, the RT
   passes on a SnpRsp without data, and the HT answers the consult from
   memory, which is stale. The WriteBack arrives later and is dropped as
   stale, so the write is lost. The test holds ``m_snp`` at the requester
   while it writes the line back, and the consult result must carry the
   written data.

Fix b off (Upgrade after SnpInv)
   Socket 1 sends RdShared. The home's own core takes the line with
   ConsultOwn, which arms a push to socket 1, and the push serves socket 1's
   read while its RdShared is still on the way to the home. A second local
   write sends SnpInv to socket 1, and before socket 1 answers it, the socket
   sends an Upgrade, which waits in the RT behind the served read. The socket
   then answers the SnpInv and loses its copy. After the consult the home
   serves the RdShared with DataS, which lists socket 1 in the vector again,
   so fix e does not apply. The RT drops the DataS and sends the Upgrade,
   and the home answers CompUpgrade to a socket that holds no copy. With the
   check part of fix b alone (``make model-fix-b-check-only``) the model
   fails on exactly this sequence, because the SnpInv was checked before the
   Upgrade came in. With fix b off as a whole, an Upgrade that already waits
   behind the served read when the SnpInv arrives stays an Upgrade too, and
   the run without consults fails with a back-invalidation in place of the
   consult. ``test-model-fix-b`` drives only the retried Upgrade of the check
   part. It gets Retry, a SnpInv for the line is handled, then the
   CreditGrant arrives, and the RT must send RdOwn.

Fix c off (push during own request)
   The other requester W takes the line with RdOwn, which arms a push to R,
   while R's own RdOwn gets Retry. The push expires before the resent RdOwn
   reaches the home, the home snoops W with SnpShared and sends the data to R
   in PushData, R keeps it, and R's RdOwn then brings M while its push buffer
   still holds a shared copy. A later write at R leaves that copy stale. The
   test pushes to a consumer whose RdOwn or Upgrade for the line is in
   flight, and PushAck must report the drop.

Victim chosen while its line gets a new head
   Lines 0 and 1 share set 0. A transaction on line 1 allocates the way and
   leaves holders. A lookup for line 0 reads the set in D1 while line 1 has no
   entry, a new transaction on line 1 becomes line head in the next cycle, and
   in D2 the lookup picks line 1 as victim, so line 1 has a live transaction
   that would miss in its own lookup while the old holders are still to be
   invalidated. The tracker therefore places the back-invalidation in front of
   the line's head and holds lookups while a victim is on its way. The issue
   register may take the demoted head in its demotion cycle, where the victim
   hold keeps its lookup back, and it drops the operation in the next cycle
   without issuing it (``DropDemotedIssue``). The same late drop handles a
   head whose lookup was in the issue register before the demotion. With the
   late drop switched off the model fails on that case. Line 0's head is
   loaded into the issue register at the D3 response that sends line 0 to the
   FIFO as a victim, and the lookup is held. The back-invalidation is chosen
   in the next cycle and placed in front of the head at the end of the cycle
   after. One cycle later no victim is left to hold the lookup, so it issues
   and decides a miss on line 0 in D2 while the back-invalidation of the old
   holders is still running. The test fills a set, frees the last entry of one
   of its lines while a missing lookup to the set is in D1 and the LFSR points
   at that line's way, and lets a new request for that line arrive around the
   D3 response, and again with the arrival moved by a cycle either way, so
   that the new head is loaded into the issue register both before and in its
   demotion cycle. The back-invalidation must finish before the new request
   looks up, and the request must then miss.

Terms of the same-set stall
   Each term was removed from copies of the three pipeline runs, which no
   make target runs. Without the D1 term all three fail on a lookup that
   reads the set before an earlier write, and without the D3 term all three
   fail on a head that knows its way but does not find its line there,
   because a head of the victim's line can issue in the cycle of the D3
   response, before the victim reaches the FIFO. Without the bank term the
   one-bank run fails on a bank read and written in one cycle, while the
   other two pass. Without the D2 same-set term all three pass, because one
   set lies in one bank.

Poison and containment model
============================

The third model (``dv/model/glc_poison.m``) is a copy of the message model
with data poison and containment added ahead of their RTL. It carries a
poison bit on every copy of the line, lets a socket's M copy go bad at any
time, and lets one link fail once, losing at most one message in flight.
After the failure the entries of both trackers can time out. A timeout makes
its instance viral. A viral instance poisons every data beat it sends, marks
its snoop answers ``VIRAL`` and stops pushing. A timed-out RT entry ends with
``REQ_ERROR``, and a timed-out HT entry that has not answered sends ErrRsp,
poisons memory and clears the owner when an owner snoop is unanswered, and
is retired. The model checks that every request completes (as a deadlock
check), that every copy at a socket holds the last written value or is
poisoned, and that memory does too unless the newest data is elsewhere.
Single writer and the presence vector are checked only until the failure,
because containment does not keep the caches coherent across a failed link.
Its targets are outside ``make model``.

====================================  ==================================  =============================  ==========  ===========
Run                                   Keeps                               Leaves out                     States      Verifier
====================================  ==================================  =============================  ==========  ===========
``make model-poison``                 failure, socket poison, remote      pushes, back-invalidations,    1,016,492   126 s
                                      reads and writes                    consults
``make model-poison-push``            socket poison, pushes,              failure, consults              552,176     67 s
                                      back-invalidations, remote writes
``make model-poison-viral-push``      failure, pushes, consults           remote writes,                 1,154,752   211 s
                                                                          back-invalidations, socket
                                                                          poison
====================================  ==================================  =============================  ==========  ===========

The runs were made one at a time on two threads at a load average of 24 to
29. Every run has one line and three sockets, loses no Retry or CreditGrant,
times out only the head entry of a line, and lets a socket start at most one
new transaction after the failure. ``make model-poison-extra`` switches off
one rule at a time, and each run fails: the poisoned downgrade of a push,
the drop of a poisoned PushData, the silence of an entry that has already
sent its grant, the poisoned write of a timed-out owner snoop, and the
poisoned line after a viral owner's answer without data each break the
memory or copy check. Link credits and replay buffers are not in the model,
so the down link's discard of routed flits needs a router or plane test.

Two further rules are needed for the checks to pass, and the model has them
on. A request from the recorded owner itself, after its WriteBack was lost
and its RT entry timed out, would read stale memory unmarked, so the home
serves it as poisoned. An Upgrade from a socket still in the vector after a
lost snoop answer would get CompUpgrade with no copy, so a viral home answers
every Upgrade with DataM. Each fails its run when switched off
(``make model-poison-no-owner-request``, ``make
model-poison-no-viral-upgrade``). The model also leaves open what happens to
the snoops and grants of a timed-out HT entry that are still in flight. It
times an entry out only once what the entry waits for is lost, and with late
messages switched on in the first run's cut it found no error (1,682,886
states, 221 s), but no target runs that case.
