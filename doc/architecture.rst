Bridge microarchitecture
========================

One bridge instance joins a socket to one plane of up to eight sockets. On
the socket side it answers the on-die home's consults about local lines and
carries the socket's requests for remote lines to their homes. On the plane
side it routes coherence messages over three credited links. Each die holds
two instances, one per address half, and each is cabled into its own plane.
The whole instance runs on one clock at 360 MHz (2,778 ps) with one
synchronous reset, so there is no clock crossing inside it.

=====================  ============  ==========================================
Unit                   Module        Job
=====================  ============  ==========================================
Socket port (SP)       ``glc_sp``    Skid registers, address checks, steering,
                                     ordered merge toward the socket
Requester tracker      ``glc_rt``    This socket's requests to remote homes,
(RT)                                 home snoops and their races, the push
                                     buffer
Home tracker (HT)      ``glc_ht``    Transactions on local lines that involve
                                     remote sockets
Directory              ``glc_dir``   Remote caching of local lines
Push engine            ``glc_push``  Armed lines, delay timers, push issue
                                     through the HT, delay adaptation,
                                     throttle
Message layer          ``glc_msg``   Packing and unpacking of flits
Router                 ``glc_rtr``   Four ports, eight VCs each
Link layer             ``glc_link``  Three copies, CRC, replay and credits
Power manager          ``glc_pm``    Idle detection, clock enables, standby
                                     policy and quiesce
Registers              ``glc_regs``  APB4 slave, configuration, counters
Common blocks          ``glc_``      RAM wrappers, FIFOs, arbiters, CRC
=====================  ============  ==========================================

Submodules carry their unit's prefix. What the ports show, the socket rules
and the link format are in the Bridge interface specification, and the
section "Unit interfaces" below fixes the signals between the units.

How a remote read flows
-----------------------

Socket 2 reads a line homed at socket 3, in a plane of four sockets.

1. The SP takes the RdShared on ``s_req``, checks the half and the home, and
   passes it to the RT.
2. The RT allocates the entry named by the tag, checks that no other
   transaction of its own is on the line, and hands the request to the
   message layer, which looks up the first hop (link 0) and packs a one-flit
   REQ.
3. The router of socket 2 sends it on link 0, where the link layer adds the
   control field and CRC.
4. At socket 3 the link checks CRC and sequence, and the router ejects the
   flit to the message layer, which gives it to the HT.
5. The HT allocates an entry, compares the line against all active entries,
   looks the line up in the directory, and sends ``m_req RD_SHARED`` to the
   on-die home. The directory entry gains socket 2 in its vector.
6. Memory data comes back on ``s_dat``, goes into the HT's line buffer, and
   leaves as a two-flit DataS.
7. At socket 2 the RT puts the line into its line buffer and delivers it on
   ``m_rsp`` and ``m_dat``. When the socket has accepted the last beat, the
   RT sends CompAck, and the HT frees the entry and the line.

Every remote transaction has this shape. Snoops go out from step 5 when the
directory shows remote copies that must change, and consults enter the HT
from the SP instead of from the link.

Socket port
-----------

The SP holds every socket channel in a skid register, so the socket sees a
registered ready and the trackers see a registered request. It checks the half
and the home socket of every ``s_req`` and ``s_snp`` and answers a failed
check itself with an error completion, logging the code and address. WriteBack
beats go to the RT as they arrive, and the WriteBack request follows only when
the RT has taken both beats. ``s_req_ready`` is also low while the RT entry of
the offered tag is in use (``rt_tag_busy``), which gives the SP its only
paths from input ports to an output port. Every socket ready and every ``m_*`` valid is
gated with ``rst_n``, so nothing is taken or offered in a cycle of reset.

A snoop answer without data must reach the RT after every request that the
socket sent before it, so that the RT can still answer from the copy of a
WriteBack and send as RdOwn an Upgrade whose copy the snoop took. The answer
takes the number of requests still in the request skid when it is accepted,
a request accepted in the same cycle included, and that number falls as they
pass on. An answer that reaches the head of the ``s_rsp`` skid with requests
still ahead waits in a register of its snoop slot and is released when they
have gone. The skid itself never waits, because a WriteBack ahead may in turn
wait for beats that sit on a lane behind snoop data whose answer is further
back in the skid. An Upgrade that is offered on ``s_req`` but not taken in
the cycle in which the socket takes a SnpInv of its line from ``m_snp`` is
marked, and enters the request skid as RdOwn when it is taken, because it
may wait for its tag until long after the answer.

Outbound, each socket channel and data lane ends in a two-entry skid: the
output register that the socket sees and one spare entry behind it. The merge
loads a skid only while at most one entry is taken at the start of the cycle,
so a message loaded now always finds a place and the socket's ready only
moves the skid. Every tracker channel but the HT's memory requests first
passes a two-entry input stage whose ready is a register, so the ready that a
tracker sees never depends on a socket ready or on the merge. The memory
requests go straight into the ``m_req`` skid. The stages add a cycle to
grants, their data and consult results, which are not on the request path.

The SP keeps the bridge's side of socket rule 6 by comparing the line of each
candidate against the lines still waiting for acceptance on the other
channels: both entries of every skid and the line still open on a data lane
(its first beat taken, its second not yet loaded). A message whose line is
pending elsewhere waits, and others go past it. A snoop from the RT also
yields to an RT response or data beat for its line in the RT's stages, and it
is taken into its stage only while those stages have room, so it never gets
ahead of a response or beat offered before or with it. An error completion
of the SP's own is loaded only into an empty register.

Requester tracker
-----------------

The RT has 256 entries, indexed directly by the ``s_req`` tag, in four clock
banks of 64 (see "Tracker entry banks"). An entry follows one request to its
home and back and owns the line slot that its data lands in, so RSP and DAT
messages from the network can always be taken without waiting, which the
class order needs.

A new request compares its line against all active entries in the allocation
stage. The RT keeps at most one transaction per line, so a second request for
the line is parked until the first completes. The request register and the
link from the line's last entry to the new one are written in the allocation
cycle. The fields that follow from the compares (the state, the use of the
push buffer, an Upgrade's conversion) wait a cycle in pending registers laid
over the entry, so the late compare result reaches a few registers instead of
all 256 entries. The send picks read the entry's own state, so a request
becomes a candidate a cycle after its allocation.

Home snoops arrive in one of 32 snoop slots, which are also the ``m_snp``
tags. A snoop is answered without waiting for the RT's own request on the
line, because the home has ordered the snoop ahead of it. The only wait is
for data that the RT is still delivering to the socket for that line. Three
races need care:

* A WriteBack whose data the RT still holds. The RT answers SnpRspData from
  that copy and does not snoop the socket, and it does the same when the
  socket answers without data because it wrote the line back meanwhile.
  WriteBack data stays in the RT until WbAck for this reason.
* An Upgrade whose copy a SnpInv takes. A SnpInv is open from the cycle
  after it enters a snoop slot until the socket's answer reaches the RT, or
  until its check answers it without the socket, and the SP passes an answer
  without data on only after every request that the socket sent before it.
  An Upgrade allocated while a SnpInv of its line is open is sent as RdOwn,
  and so is one still unsent when the SnpInv is checked, because the socket
  no longer has the copy it meant to upgrade. Such an Upgrade does not take
  a pushed line of the buffer but drops it, like an RdOwn. An Upgrade
  allocated in the cycle in which the SnpInv enters its slot counts as
  allocated before it. If it leaves for the home before the check, the home
  answers it with DataM, because the SnpInv's transaction has taken the
  socket out of the presence vector and no other request of the socket on
  the line can list it again.
* The RT keeps retried requests in age order and resends the oldest one on
  every CreditGrant, so every Retry is matched by one resend.

Each data lane from the SP first enters a two-entry input register, and the
lane's ready is high while the register's second entry is free. The ready
therefore depends on no field of the offered beat, and a lane still takes one
beat a cycle. The kind, the snoop slot and the line buffer bank are checked
on the registered beat, which costs WriteBack and snoop data one cycle.
A snoop slot takes both beats of its line before or after the socket's
answer. The line waits in the lane register for an answer with data and is
dropped, and reported, if the answer has none. A WriteBack beat waits in the
input register while the line slot of its tag is in use. A read served by a
push gives its slot up once the socket has accepted the push's data, and the
home's DataS for it is not written, so that wait never depends on a home.
Every other slot frees with its entry, which needs only the socket's
acceptance of the tag's last completion and, after a grant, the CompAck
toward the home.
Because the SP sends a WriteBack on once the RT has taken its last beat, that
beat may still wait in the input register, for example behind a beat that a
burst of grants keeps out of its line buffer bank. The WriteBack's own read
and the read of a held copy for a snoop therefore wait while an input
register holds a WriteBack beat for their bank. The RT is not idle while an
input register holds a beat.

The picks over all 256 entries (responses and grant data toward the socket,
WriteBacks, CompAck and PushAck toward the homes) work in two levels. Each
group of 64 entries, which is one clock bank, holds its own round-robin
winner in registers, and a second round robin over the four held winners
gives one winner a cycle. The checks on a winner (a snoop at the socket for
its line, a line buffer bank in use, a CompAck still queued for its line) are
made on all four held winners before the second level chooses, and a held
winner whose request has dropped is not given out. The delivery and WriteBack
picks read the line buffer, whose read arbitration comes late in the cycle,
so their groups pick again only in the cycle after a take and give at most
one winner every two cycles. No stated order depends on the pick order.

Every channel toward the message layer and the SP ends in an output register
with a second entry behind it, except data toward the homes, which is loaded
only into an empty output register. A request waits while the CompAck that
ended the last transaction on its line still waits toward the homes, so the
CompAck leaves first.

Push buffer
~~~~~~~~~~~

The push buffer (``glc_rt_push``) holds up to 64 lines that homes have pushed
to this socket. Each slot has its line address, a valid bit, a used bit (the
socket has read it) and a pin bit in flops, and the data sits in one 64 by
512 single-port RAM. The tags are compared against the request in the
allocation stage, beside the compare against the RT entries, so a hit costs
no extra stage.

==============  ========================================  ======================
Request         Line has no RT entry                      Line has an RT entry
==============  ========================================  ======================
``RD_SHARED``   Served from the buffer. The entry goes    Queues as usual, and
                straight to DONE with ``GRANT_S`` and no  the slot stays
                CompAck, and the slot is marked used and
                pinned
``UPGRADE``     Sent as Upgrade, taking the slot.         Sent as RdOwn, and
                CompUpgrade completes with ``GRANT_M``    the slot is
                and the pushed data, DataM with its own   invalidated
                data
``RD_OWN``      Slot invalidated, sent as usual           The same
``WRITE_BACK``  Slot invalidated, sent as usual           The same
==============  ========================================  ======================

A read served from the buffer is an ordinary RT entry to the socket. It owns
its line until the socket has accepted the completion and both beats, so a
later request for the line queues behind it and a SnpInv waits in its snoop
slot. A pinned slot is never reused, and the pin is released when the entry
that holds it frees. A hit is not taken in the cycle in which a SnpInv for
the same line is handled, so the socket never installs a line that the snoop
has just invalidated. The pin, used mark and invalidation that follow from a
hit reach the slot flags a cycle after the allocation, and until then wait in
pending registers that every compare and the victim choice read.

PushData names the home's entry, not an RT entry, so its line is compared
against the RT entries and the slots in the cycle after arrival, and the push
is decided from the registered results in the cycle after that. Allocation is
held in both cycles, and the intake of data messages pauses for the compare
cycle, so a PushData takes two intake cycles and DataS and DataM one. The
outcome is one of three:

* Kept, when no RT entry has the line. The slot is chosen among the unpinned
  ones in the order that the specification gives. PushAck with ``KEPT`` goes
  into a four-place queue.
* Served, when the line's first entry is the RT's own RdShared that has not
  been granted yet (SEND, SENT or RETRY) and every other entry on the line is
  a queued RdShared. The data goes into that entry's line slot and is
  delivered as ``GRANT_S``, and PushAck with ``KEPT`` leaves once the socket
  has accepted everything, with the home's entry kept in the entry's AUX
  field. The RdShared's own DataS is later acknowledged with CompAck without
  a second delivery. An ErrRsp in its place raises error 5 and frees the
  entry without CompAck once the socket has everything and PushAck has left.
  An entry that leaves the waiting state in the compare cycle turns the serve
  into a drop.
* Dropped otherwise (an own RdOwn, Upgrade or WriteBack on the line, or every
  slot pinned). PushAck goes out without ``KEPT``.

The intake of data messages stops while the PushAck queue has fewer than two
free places, which is safe because the homes always accept RSP.

A snoop checks the buffer when it checks the RT entries. A SnpInv invalidates
the slot and answers with ``PUSHED``, and with ``PUSH_USED`` if the socket
read the line. An unread line is answered at once, because the socket cannot
hold it, and a read one goes to the socket on ``m_snp`` as usual. A SnpShared
leaves the slot and answers with ``SHARED``, again without ``m_snp`` if the
line was never read. The RT pulses ``ev_push_used`` and ``ev_push_unread``
once per counted push as the specification defines them. Up to three events
can fall in one cycle, so each kind is queued in a small counter and pulsed
out one a cycle.

Home tracker
------------

The HT has 256 entries for transactions on local lines that involve a remote
socket: remote requests, consults, pushes and back-invalidations. The entries
sit in four clock banks of 64 (see "Tracker entry banks"), and their line
slots in four RAM banks. Requests, responses and data from the message layer
(``msg_ht_req``, ``msg_ht_rsp`` and ``msg_ht_dat``), consults from the SP
(``sp_ht_con``) and pushes from the push engine (``push_ht_req``) first wait a
cycle in a two-entry queue each. The readies toward the message layer, the SP
and the push engine come from the queue counts, so no field of an arriving
message reaches past a queue register in its own cycle, and the allocation
stage, the inbound checks and the data path read the queue heads. The cost is
a cycle of latency at the home, and consults and pushes are not on the latency
targets. The HT is not idle while a queue holds a message.

Allocation
~~~~~~~~~~

Entries are split by source. Each of the eight sockets, the push engine and
directory eviction has a reserve, and the rest form a shared pool, with the
split in registers (by default 4 per socket, 8 for push, 8 for eviction and
208 shared). A reserve only keeps its source moving, and the pool carries the
bandwidth, so a home serving a few busy neighbours does not run short while
the reserves of quiet sockets sit unused.

A remote request that finds neither a reserved nor a shared entry gets Retry,
and the HT adds one to its source's owed count. When an entry frees while some
count is above zero, the HT holds it for the next owed source in round-robin
order, sends CreditGrant and lowers the count. The held entry goes to the next
request of that source that the allocation stage takes, so a request of the
source that reaches the stage ahead of the resend uses it, and the resend is
then retried once more. A CreditGrant waits a cycle in a register of its own
and then leaves ahead of every other reply, and Retry only needs that register
to be empty. Consults are not retried. A consult that finds no entry waits at
the head of the consult queue, and once the queue is full the SP holds
``s_snp`` back. The home socket's own reserve is kept for consults, and a
waiting consult counts as the home socket in the round robin, so remote
traffic cannot starve it.

An entry held for a socket is offered to that socket's requests by a picker
over the held entries, and for the first two cycles after the grant by the
free stage's registered outcome. The picker reloads a cycle after each take,
so for a cycle a held entry can exist without being offered. A request never
gets Retry then: a registered flag per socket, the OR of its held entries,
makes a request that finds no offered entry wait at the input, for at most a
few cycles. The free stage picks one finished line head a cycle, and the
entry returns to its pool's count in the cycle after the pick. The pool
counters take the allocations, Retries and grants of a cycle through
registers, and the room flags and owed counts add the ones still in flight.

HT_RSV and HT_SHARED can be written at any time, also while entries are in
use. Every entry returns to the reserve or pool that it was taken from, so a
write moves no entry. The room flags compare the counts with the split of the
cycle before, so a take decided in the cycle of a write still sees the old
split. A count that a write leaves above its new size only falls, and its
reserve or the pool takes new entries again once enough of them have freed.

Per-line order
~~~~~~~~~~~~~~

A new transaction compares its line against every active entry in one stage.
If the line is busy, the entry joins the line's queue, a linked list through
the entries, and waits until every earlier transaction on the line is done.
Only the head of a queue talks to the directory, the socket and the network.
A transaction holds its line until its CompAck or PushAck, until the last
snoop answer and memory write of a write-back or back-invalidation, or until
the socket has accepted a consult's result and its data. Holding a consult
until acceptance keeps a stale "no remote copies" answer from being applied
after a later remote RdOwn.

Serving a transaction
~~~~~~~~~~~~~~~~~~~~~

The head issues one directory lookup, which returns the current holders and
already writes the state that the transaction will leave. The HT then sends
the snoops the directory asks for, collects their answers, and reads or
writes memory through ``m_req``.

* RdShared with a remote owner snoops the owner to S. Dirty data is written
  to memory through ``m_req WR`` and forwarded in DataS. An owner that
  answers without data means ``m_req`` reads memory.
* RdOwn with a remote dirty owner forwards that data in DataM and makes no
  memory read, because a memory read could land in the line slot after the
  snoop data and overwrite it.
* Upgrade gets CompUpgrade if the requester is still in the vector, and DataM
  otherwise, since its copy was invalidated while the Upgrade travelled.
* WriteBack from the owner goes to memory. A WriteBack from a socket that is
  no longer the owner is stale. Its data is dropped and it still gets WbAck.
* A consult that misses the directory answers at once. Otherwise the HT
  snoops the remote copies and answers on ``m_rsp`` when the last answer is
  in, with ``m_dat`` if a remote owner had dirty data.

``ev_ht_remote_read`` pulses once for every DataS, that is for every RdShared
served. DataM, CompUpgrade and PushData do not count. An entry older than the
tracker timeout is logged and raises the interrupt, but it is not freed,
because freeing it could hand out a line that is still in use. Both trackers
age their entries with ``glc_trk_tick``, which ticks once in every
``TRK_TIMEOUT / 4 + 1`` cycles in which the tracker holds an entry, and an
entry is old at its fifth tick. The short tick keeps the report close to the
timeout with a 3-bit age. The HT offers its old entries to the error picker,
and the RT finds them with a scan of its entries. A REQ message whose
opcode is none of RdShared, RdOwn and Upgrade is dropped at the allocation
stage and logged with code 4, like every other message that the HT drops.

Each line buffer (HT and RT) is four banks, each two 64 by 256 single-port
macros (one per beat), because a buffer sees 1.28 accesses a cycle at full
throughput. A beat that finds its bank busy waits in a staging register.

Grant data (DataS, DataM and PushData) leaves through one output queue toward
the message layer, which stages every message on the injection lane of its
first hop. The data pick takes only an entry whose destination's lane has
room. The HT looks the lane up in the own route table (set 0) and counts per
lane the lines between its pick and the moment the message layer moves them
out of that lane's staging queue (``msg_ht_dat_sent``). A lane takes no
further line while its count equals the staging depth, two, so a line at the
head of the output queue always finds room and a full lane never holds back
the other two.

Picks over the entries
~~~~~~~~~~~~~~~~~~~~~~

Every choice of one entry out of 256 (the directory issue, snoops, replies,
memory requests, consult results, grant data, memory write data, free
entries, the free stage and the CreditGrant holds) is made in two levels. The
entries form four groups of 64 by the low two bits of their index, the split
of the line buffer banks. Each group picks one requesting entry by its own
round robin and registers it as its winner (the free entry pick takes the
lowest, see "Tracker entry banks", and the snoop pick may take an entry with
snoops left again at once). A round robin over the four groups takes one
winner a cycle, and a group whose winner was taken picks again in the same
cycle without it, so a pick sends one message a cycle even when every
requesting entry is in one group.

The message picks check a winner again in the cycle in which it is offered,
and a group whose winner no longer asks drops it and picks again. The grant
data pick also offers no winner from a group whose line buffer bank is
written in that cycle. The other picks keep their winners unchecked, because
a winner there can only stop asking by being taken:

* The directory issue. A head's operation stops asking only when it is loaded
  into the issue register or when the head is demoted. Its request bit falls
  only at the end of the demotion cycle. A group that picks again in that
  cycle leaves the head out. A group that holds it as its winner still offers
  it in that cycle and drops it in the next one, so the demotion only reaches
  registers in its own cycle. If the issue register takes the head in the
  demotion cycle, it drops the operation in the next cycle without issuing it
  (see "Directory pipeline").
* The free stage and the free entry pick. A done entry stays done, and a free
  entry stays free, until the pick takes it.
* The CreditGrant holds. The socket's picker skips a held entry for its first
  two cycles, so once the picker holds it only the picker hands it out.

A bound checker asserts for each of these picks that a winner still asks until
it is taken, or until the cycle after it is dropped. No ordering rule depends
on the round robins, because only a line head asks for any pick. A message
whose entry becomes ready waits one cycle in its group before it can be sent.

Pushes
~~~~~~

A push from the push engine is allocated like a consult. It shares the consult
input of the allocation stage, and the two take turns. A push uses only the
push reserve, never the shared pool. ``push_ht_req_ready`` is high when the
push queue has room, and a push that the queue takes is sure to be allocated,
because only the push reserve can hold it back and every push entry ends on
its own. A push is never refused. It waits at the queue head while the reserve
is in use, and the HT is not idle meanwhile. The entry keeps the consumer as
its socket and the producer in the low bits of its tag field, since PushData
carries the entry itself in ``TAG``.

The push joins its line's queue, and at the head it issues a Push lookup,
which re-reads the directory. If the directory cancels it, the entry ends at
once and reports LATE or CANCELLED. Otherwise it is served like a RdShared
whose requester is the consumer. A remote producer that owns the line gets
SnpShared, its data goes to memory with ``m_req WR`` if it answers with
SnpRspData, and that data goes out in PushData (a producer that answers
without data means a memory read). When the home socket is the producer, the
HT reads the line with ``m_req RD_SHARED``, so the on-die home downgrades its
local owner.

PushData goes to the consumer with the entry in ``TAG`` and the plain line
address. When it leaves the tracker, the HT reports ISSUED and pulses
``ev_push_issued``. The lookup has already added the consumer to the vector,
so the entry only holds the line until PushAck. With ``KEPT`` the push is
done. If ``LATE`` is set as well, the push served the consumer's own
outstanding RdShared, and the HT reports SERVED_LATE for the consumer. That
read is still answered by the home after the PushAck, as a RdShared of the
last reader. Without ``KEPT`` the entry issues a directory ``UPDATE CLEAR`` of
the consumer's bit and then ``CONF_DOWN``, reports DROPPED, and frees only
after both have issued. The same-set stall orders the next lookup of the line
after them.

A request of the consumer (RdShared, RdOwn, Upgrade or WriteBack) that joins
the line's queue before the push has loaded its lookup marks the push late.
The allocation stage registers its line compare against every entry, and the
push entry checks the requester against its consumer a cycle later. The mark
travels with the lookup (``ht_dir_req_late``) and makes the directory cancel
the push, which then reports LATE. A request that joins later waits behind
the push and is served after PushAck. In the same way a producer that asks
for the line again while the push's SnpShared or memory read is in flight
queues behind the push. Its Upgrade then finds the producer in the vector as
a sharer and gets CompUpgrade, or DataM if its copy was invalidated
meanwhile.

A snoop answer to a SnpInv that carries ``PUSHED`` reports USED or UNUSED for
the answering socket, and the entry that sent the SnpInv issues ``CONF_UP`` or
``CONF_DOWN`` on its line as an UPDATE of its own before it frees. An entry
keeps one pending update of each kind, so two answers of one kind move the
confidence once. ``PUSHED`` in an answer to SnpShared is ignored.

Reports come from four places: PushData leaving the HT, the directory's
cancel, the RSP channel (DROPPED and SERVED_LATE from PushAck, USED and UNUSED
from SnpRsp) and the DAT channel (SnpRspData). The RSP channel takes one
message a cycle, so each place has at most one report a cycle. Each is
registered into its own two-entry queue, and one report a cycle leaves by
round robin on ``ht_push_rpt_*``. A bound checker asserts that no queue
overflows.

``ht_push_kill_*`` disarms a line in the push engine for two reasons. The
first is a back-invalidation, started from the directory's victim output with
holders. The second is a lookup after which an armed push of the line would
be wrong or cancelled at its re-read, which the directory reports on
``dir_ht_disarm_*`` in the D3 cycle of its response: an ownership grant
(RdOwn, Upgrade or ConsultOwn) that wrote the line without arming it, a
RdShared of the line's last reader, and a WriteBack of its last writer. The
kill of the reader's RdShared carries ``ht_push_kill_late``, because the
re-read would have reported that push LATE. One lookup can produce both
kinds, so they are queued apart and merged one a cycle. A push already taken
when its line is back-invalidated is cancelled at its re-read, or, if it was
allocated before, has the back-invalidation placed in front of it (see
"Directory pipeline") and then misses.

Directory
---------

The directory records only remote caching of this instance's lines. It has
32K entries in 2048 sets of 16 ways, spread over four banks of 512 sets by
set index bits [1:0]. An entry is 39 bits:

=======  ==========  =====================================================
Bits     Field       Meaning
=======  ==========  =====================================================
1:0      conf        Producer-consumer confidence
4:2      reader      Last reader socket
7:5      writer      Last writer socket
15:8     vector      One-hot owner, or sharers
16       owned       The vector names an owner
38:17    tag         Line address bits above the set index
=======  ==========  =====================================================

A row holds the 16 ways of a set side by side, way ``w`` in bits ``39w+38``
to ``39w``. The set index is line address bits [11:1]. Bit 0 is not stored,
because the half strap fixes the parity of the whole address, so the tag fits
in 22 bits. An entry whose vector is empty is kept, because its writer,
reader and confidence still train the push predictor.

The banks are single-port without a write mask, so every operation reads a
whole set (624 bits), decides, and writes it back, in the four stages of
"Directory pipeline". Two operations on one set never overlap, and there is
no bypass. Four banks give four accesses a cycle against the 1.28 needed.

A transaction writes its final directory state in its own lookup, because the
HT holds the line until the transaction ends and the vector may be a superset
of the real holders. Later corrections (a dropped push clearing a bit,
confidence moving after a push report) are separate UPDATE operations.

A way whose line has an active HT entry is never chosen as a victim, even
with an empty vector, because such a line can have an empty vector for a
while (after a dropped push cleared the consumer's bit, or while a
ConsultOwn's snoops are out). A victim with holders starts a
back-invalidation from the eviction reserve. The new line takes the way at
once, and the victim's address stays locked by the back-invalidation entry
until its snoops and any memory write are done.

Push engine
-----------

The push engine moves the halo lines of a producer-consumer pattern to their
reader before the reader asks. The predictor lives in the directory entry. A
RdShared by R after a write by W records R as last reader, and confidence
rises when the same writer and reader repeat. When the home grants ownership
to a writer (a remote RdOwn or Upgrade, or a local ConsultOwn) while the
entry names another socket as last reader with confidence at or above
``cfg_push_thresh``, the directory raises ``dir_push_arm_*`` in D3 and the
engine arms the line.

Slots and issue
~~~~~~~~~~~~~~~

The engine has 32 slots, each with a line address, producer, consumer and
deadline. An arm request is taken when ``cfg_push_en`` was high and
``pm_quiesce`` low in the cycle in which it arrived. The throttle does not
hold arms back, it acts when a push is due (see "Throttle"). A taken request
for a line that a slot already holds re-arms that slot with the new
producer, consumer and deadline, and a slot that had already fallen due
starts timing again. Otherwise the request takes the lowest-numbered free
slot, and when every slot is busy it is lost and counted in
``PUSH_ARM_LOST``, not as a drop. A slot freed in a cycle can be armed from
the next one.

A free-running 13-bit cycle count keeps time, and every slot compares its
deadline with the count each cycle. Delays stay below 8,192 cycles, so the
compare never matches early. The engine takes the arm requests, kills,
reports and remote reads into input registers, and they act in the cycle
after they arrive. Only ``push_ht_req_ready`` is used in the cycle in which
it arrives. An arm that arrives in cycle ``t`` writes its slot at the end of
cycle ``t + 1`` with the deadline of the count in that cycle plus its
consumer's delay as read in that cycle. The compare matches in cycle
``t + 1 + d``, its result is registered, and the slot falls due at the end
of cycle ``t + d + 2``. In that cycle a kill, a re-arm or quiesce of the slot
wins over the due mark.

Due slots wait for the issue register, which holds one push toward the HT.
In a cycle in which that register is empty or the HT is ready, it loads the
slot that fell due first, and among slots that fell due in the same cycle
the lowest-numbered one, from a 32 by 32 age matrix, if the throttle has
room (see "Throttle"). The push is offered on ``push_ht_req_*`` from the
next cycle, so a push whose arm arrived in cycle ``t`` is offered in cycle
``t + d + 4`` at the earliest, and one push can enter the HT a cycle. The
slot keeps its line until the HT takes the push. Kills and re-arms of a line
whose push is in the issue register are ignored, because the HT re-reads the
directory before it pushes. If the slot that would be loaded is killed or
re-armed in the same cycle, nothing is loaded.

A kill frees the slot that holds the line, unless that slot is in the issue
register or is re-armed in the same cycle. A kill with ``ht_push_kill_late``
that frees a slot that has not yet fallen due shortens the consumer's delay
by the step in the next cycle, as a LATE report does, unless a report
changes that consumer's delay in the same cycle, which then wins. Without it
a consumer that reads before the deadline would never see its delay come
down. A slot that had fallen due met its deadline before the read, so its
late kill leaves the delay alone.

Quiesce frees every slot, the one in the issue register included, at the end
of the cycle after ``pm_quiesce`` is high, and ``push_ht_req_valid`` is low
in every cycle in which ``pm_quiesce`` is high and in the cycle after. The
drop waits a cycle because ``pm_quiesce`` reaches every slot and arrives
late in the cycle. This is the only case in which an offered push is
withdrawn before it is taken. Every freed slot that the HT did not take
counts as a drop. Quiesce can free 32 slots at once, so drops wait in a
counter and pulse ``ev_push_dropped`` one a cycle from the cycle after the
drop. ``push_idle`` is high when no slot is valid and no drop is left to
report, and ``push_busy`` is high when a slot has fallen due, a push waits
in the issue register or a drop is left to report.

An armed line stays armed while the rest of the instance is idle, and only
quiesce, a kill or the throttle at its deadline removes it. Take a producer
that writes its halo lines and then computes for several thousand cycles,
rewriting lines that it already owns. Its instance goes idle and its links
sleep, but every armed push still leaves at its deadline. The cycle count,
the input registers and the deadline compares run on the free clock, while
the slots, delays and throttle sit behind the engine's own clock gate (see
"Power manager" under "Unit interfaces"). An armed line therefore needs the
gate only in the cycle after its compare matches, when it falls due. A due
push reaches the HT as an arrival, and every unit on its way wakes by its
own arrivals, the links included.

Delays
~~~~~~

Each consumer socket has its own delay register, which reads as its value
clamped to the engine's copies of ``cfg_push_delay_min`` and
``cfg_push_delay_max`` (the minimum wins if the bounds cross). The register
keeps its own value, so a delay cut by a lower maximum comes back when the
maximum is raised again. It resets to zero, so it reads as the minimum until
the first report. An UNUSED or DROPPED report sets the consumer's delay to the
clamp of the read value plus the copied ``cfg_push_delay_step``, and a LATE or
SERVED_LATE report to the clamp of the read value minus the step (zero if the
step is larger). Both use one datapath. CANCELLED changes nothing. A report
changes the delay at the end of the cycle after it arrives, so an arm that
arrives one cycle after the report reads the new delay, and an arm that
arrives with it reads the old one. A delay that reads as zero acts as one
cycle.

The step alone learns slowly when a producer writes a line again soon after
its push left, because each such push adds only one step. The engine
therefore also measures how long a wrong push had been armed. For each
consumer it keeps a record of the earliest push that the HT took since the
consumer's last report, storing the count at the take less the consumer's
delay as read in that cycle, which is the arm cycle or later. An UNUSED
report while the record is open sets the delay to the record's age (the count
less the stored value) when that is longer than the step would make it, held
at the maximum. For example, a consumer at 64 cycles whose first push of a
step was taken at count 1,000 stores 936, and an UNUSED report at count 2,300
sets its delay to 1,364.

The record opens on a take for a consumer that has none, and closes on a USED,
DROPPED, LATE, SERVED_LATE or CANCELLED report of the consumer, on a late kill
of one of its slots, and in the cycle before the count would come round to the
stored value, so an age never wraps. ISSUED and UNUSED reports leave it open,
so every UNUSED report of a step measures from the step's first push. The
count and the records' open flags run on the free clock, so an age is exact
and a record closes before it wraps also while the engine's gate is closed. A
consumer that never reads a step's lines (the skipping halo) gets a delay of
about a step, which late kills then shorten again. This costs hits but no
wrong push, because neither bound of "Wrong guesses" below depends on the
delay.

The engine copies the two bounds, the step and ``cfg_throttle_cap`` into
registers of its own in every cycle in which its gate is open. A configuration
write opens the gate (see "Power manager"), so the copies always hold the
values of the cycle before. A new bound, step or cap therefore applies to
reports and arms that arrive in the cycle in which it reaches the engine's
inputs or later. With the copies the engine registers the points at which the
step saturates (the maximum less the step, the minimum plus the step), so the
clamp is decided beside the add. For example, with bounds of 64 and 400 and a
step of 100, an UNUSED report against a delay of 350 finds 350 above 300 and
writes 400.

Throttle
~~~~~~~~

The throttle bucket is 9 bits wide. An ISSUED report adds one, and a USED or
SERVED_LATE report and a drain each take one. The charge is applied first, so
a charge and a drain in one cycle leave the bucket unchanged. The bucket stays
at 0 when there is nothing to take and at 511 when it is full. A counter of
``ev_ht_remote_read`` drains the bucket on the read that brings it to or past
``cfg_throttle_leak`` and starts again from zero. A leak of 0 turns the drain
off.

The throttle acts when a push is due, not when a line is armed. When the
issue register can take the oldest due slot, the slot is loaded only while
the charged count, as it stands at the start of the cycle, is below the
copied ``cfg_throttle_cap`` plus 32. The charged count is the bucket, the
pushes that the HT has taken but not yet reported ISSUED, LATE or CANCELLED
(a 5-bit count, up on a taken push, down on those three reports) and the push
in the issue register. Otherwise the slot is dropped once the issue register
is empty, one slot a cycle, and counted in ``ev_push_dropped``. It makes no
report and changes no delay. We throttle at the deadline because a push
stays in the bucket until its USED report, which comes only with the snoop
of the next write of the line, that is after the grant that arms the line
again. A throttle at the arm would meet the previous step's read pushes at
the start of every step and refuse those arms for good, while at the
deadline, at least the minimum delay later, most of those reports are in. A
due push is dropped rather than held so that no slot waits for a report that
may never come, for example at the end of a workload.

Confidence is kept by the HT, which sends the directory ``CONF_UP`` on USED,
``CONF_DOWN`` on UNUSED and DROPPED, and ``CLEAR`` of the consumer's bit on
DROPPED. SERVED_LATE sends nothing, because the consumer's RdShared that the
push served reaches the home after the PushAck and raises confidence there as
a read by the last reader. The engine's signals are below, with the report
kinds of the ``GLC_PUSH_RPT_*`` macros.

============================  ==========  =====================================
Signal                        Direction   Meaning
============================  ==========  =====================================
``dir_push_arm_valid``        dir to      D3 of an ownership grant that may
                              push        arm the line, no handshake
``dir_push_arm_addr``         dir to      Line address
                              push
``dir_push_arm_writer``       dir to      Producer, the new owner
                              push
``dir_push_arm_reader``       dir to      Consumer, the last reader
                              push
``ht_push_kill_valid``        ht to push  Disarm the slot holding the line
``ht_push_kill_addr``         ht to push  Line address of the kill
``ht_push_kill_late``         ht to push  The kill comes from a RdShared of
                                          the consumer
``push_ht_req_valid``         push to ht  Push from the push reserve
``push_ht_req_ready``         ht to push  High when the HT's push queue has
                                          room. A push taken into the queue is
                                          always allocated, so a push never
                                          gets Retry
``push_ht_req_addr``          push to ht  Line address of the push
``push_ht_req_writer``        push to ht  Producer
``push_ht_req_reader``        push to ht  Consumer
``ht_push_rpt_valid``         ht to push  One push outcome, at most one a
                                          cycle
``ht_push_rpt_kind``          ht to push  ``ISSUED``, ``USED``, ``UNUSED``,
                                          ``DROPPED``, ``LATE``, ``CANCELLED``
                                          or ``SERVED_LATE``
``ht_push_rpt_reader``        ht to push  Consumer of the push
``ev_ht_remote_read``         ht to push  Remote read served by the home
``pm_quiesce``                pm to push  No arming, no issue, drop every slot
``push_idle``                 push to pm  No slot valid, no drop to report
``push_busy``                 push to pm  A slot due, a push in the issue
                                          register, or a drop to report
``push_wake``                 push to pm  The engine's arm, kill, and report
                                          or remote read input registers, and
                                          a deadline compare of the cycle
                                          before or a quiesce drop, one bit
                                          each
``pm_push_en``                pm to push  Enable of the engine's clock gate
``ev_push_dropped``           push to     One dropped slot
                              regs
============================  ==========  =====================================

The reports mean the following. ISSUED is sent when the HT sends PushData.
USED comes from a SnpRsp or SnpRspData with ``PUSHED`` and ``PUSH_USED``, and
UNUSED from one with ``PUSHED`` but without ``PUSH_USED``. DROPPED comes from
a PushAck without ``KEPT``, and SERVED_LATE from one with ``KEPT`` and
``LATE``, which the consumer sends when the push served its own outstanding
RdShared. A PushAck with ``KEPT`` alone gives no report, and no USED or UNUSED
report follows a SERVED_LATE one, because a push that served a read never
enters the push buffer. LATE means that at the directory re-read the consumer
already held the line or was queued on it, and CANCELLED that the producer no
longer owns the line.

Wrong guesses
~~~~~~~~~~~~~

A push is a wrong guess when its consumer never reads it. Two rules limit
how many a workload can cause, and the test plan's wrong-guess workloads
are checked against the smaller of the two bounds below.

The confidence rule gives a bound per workload, from these facts of the
directory and the HT:

* An arm names the last reader, and only a RdShared served by the home
  changes it. A RdShared from a new reader also lowers confidence by one.
* A grant to a new writer lowers confidence by one, an UNUSED or DROPPED
  report lowers it by one, and a USED report or a RdShared from the last
  reader raises it by one. A SERVED_LATE report leaves it unchanged. It stays
  between 0 and 3.
* A grant decides its arm on the confidence that its own lookup writes. The
  reports of the snoops that the grant sends come later.

The throttle gives a bound at every home. Only a load into the issue
register raises the charged count, by one. A take moves the push from the
issue register to the pushes in the HT, and its ISSUED report moves it into
the bucket, so neither changes the count, while quiesce, LATE, CANCELLED,
USED, SERVED_LATE and drains only lower it. A push is loaded only while the
count is below ``THROTTLE_CAP`` + 32, so the count never exceeds
``THROTTLE_CAP`` + 32 while the cap is unchanged, and the bucket with it.
The bucket stops at 0, so issued pushes less USED and SERVED_LATE reports
less drains never exceed the cap plus 32. Every USED or SERVED_LATE report
is a push that was read, so the pushes never read in a plane
(``PUSH_ISSUED`` less ``PUSH_USED``) are at most the sum over the homes of
``THROTTLE_CAP`` + 32 + one for every ``THROTTLE_LEAK`` remote reads that the
home served. With the reset values that is 64 a home and one more per 128
remote reads. A push that the throttle drops at its deadline was never
issued.

A push also costs link flits, counted on every hop:

* A push that its consumer reads from the buffer replaces RdShared, DataS
  and CompAck (4 flits) with PushData and PushAck (3), so it saves a flit.
* A push that is never read costs PushData and PushAck, and then the SnpInv
  and SnpRsp that the next grant sends to the consumer, 5 flits between home
  and consumer. A remote producer adds SnpShared and SnpRspData, 3 flits
  between home and producer. The next writer's SnpInv then finds the
  producer shared, and its answer is a flit shorter, which we leave out.
* A push that meets its consumer's RdShared on the way costs its 3 flits on
  top of the read. The bound below gives these no allowance beyond the flit
  that each read push saves, because the delay rule is there to keep them
  rare.

So the link flits of a run with push exceed those of the same run without
push by at most the bound on never-read pushes times their cost. The test
plan gives each workload's parameters. With L lines of this half in the
plane, S steps and a cube of dimension n:

=======================  ======================================  ===========
Workload                 Never-read pushes, confidence rule      Flits each
=======================  ======================================  ===========
Shifted halo, period P   L x (ceil(S / P) - 1)                   5
Migratory, 8-step cycle  2 x L x migration phases                11
Reads every other step   L x floor(S / 2)                        5
=======================  ======================================  ===========

In the shifted halo a line changes consumer ceil(S / P) - 1 times. At the
first write of a period the last reader is still the old consumer, so that
grant may arm a push to it. Nothing was pushed to the new consumer, so its
first read reaches the home, lowers confidence and makes it the last reader,
and no later grant of the period names the old consumer. Every other push
goes to the socket that reads the line in that step. This needs the
consumer's push buffer to keep every unread line, which holds while a
socket reads at most 32 lines a step, since it never holds more than two
steps' lines.

In the migratory workload each line is trained for four steps (its home
writes it and one neighbor reads it) and then written by four other sockets
in turn, at most two hops from the home, without reads. The phase starts
with confidence at most 3 and at most one USED report still to come, from
the last push of the training. Each write of the phase is a grant to a new
writer and lowers confidence by one, and no RdShared reaches the home, so
after the k-th grant confidence is at most 4 - k. Only the first two grants
can arm, and both name the trained reader, which reads nothing in the
phase. A re-arm before the push leaves makes one push, not two. A wrong push
costs 3 flits a hop on at most two hops to the producer and 5 on the one hop
to the reader, 11 in all.

When the consumer reads its lines only in every other step, the confidence
rule does not stop the pushes of the steps without reads. Such a push is
reported UNUSED at the next write, which takes one off, and the read push
of the next step is reported USED at the write after, which gives it back,
so once trained, confidence moves between 2 and 3 and every grant arms. A
line has one grant a step, and a push armed in a step with reads is either
read, or cancelled because the read got there first, so at most one push
per line is wrong in each step without reads. Only the throttle limits
them. In a long run its bound is the smaller, and the never-read pushes
approach one per ``THROTTLE_LEAK`` remote reads.

Lost arms follow from the slots alone. A re-arm reuses its line's slot, so
a home whose workload arms at most 32 distinct lines never fills the table,
and ``PUSH_ARM_LOST`` stays 0. A home that arms A > 32 distinct lines with a
fixed delay D (``PUSH_DELAY_MIN`` = ``PUSH_DELAY_MAX`` = D), in a step whose
writes all fall within D cycles, loses at least A - 32 arms in the first
step in which it arms. Before that step no slot is valid and the bucket is
empty, the HT cannot take a push within D cycles of its arm, and each line
has one grant a step, so no kill frees a slot either. An idle instance
keeps its armed lines, so a quiet barrier does not free slots either.

Message layer
-------------

The message layer turns tracker messages into router flits and back. A REQ,
SNP or RSP message is one flit, and a DAT message two flits with the same
header.

Outbound, the lane of a message is decided once, where the message layer
takes it. Each tracker channel looks its registered destination up in the own
route table, which names the first hop and so the lane, and the message goes
into a staging queue of that channel on that lane. There are eighteen queues
(six channels on three lanes), each two messages deep and held in flops, with
the whole line in the queues of the two DAT channels. A channel is ready
whenever the queue of its message's lane has room, so it waits only while its
own lane already holds two of its messages, and never behind a message for
another lane. A single head per channel would let a DAT message, which holds
its lane for two cycles, hold back the next message of the channel when that
message's own lane was free.

Each lane picks round-robin among the heads of its six queues that fit the
credit rule and loads the winner into its injection register. An empty queue
passes an arriving message straight to the pick, so a message for an idle
lane reaches the injection register in the cycle after it is taken, and a
socket request still reaches its first link flit in six cycles. A DAT packet
locks its lane for the cycle after its first flit, which carries beat 0, and
the second flit with beat 1 follows at once. Every class keeps its own VC on
every lane, so the class order is kept. Each lane has its own credit counters
for its input buffer in the router.

Inbound, each ejection lane fills per-VC queues in flops, four flits deep for
REQ, SNP and RSP and eight for DAT, and the DAT queues release a message only
when both its flits are in. The queues merge round-robin onto the tracker
channels, with RSP and DAT steered to the RT or the HT by opcode. A data
packet holds its two ejection credits for about eight cycles, from the
router's grant until the message layer has merged it and returned both frees.
A DAT queue of four flits would carry at most one packet every four cycles,
barely above the 0.21 a cycle that a lane brings at 85%, and eight flits
double that.

The local port is three lanes wide each way because one-hop traffic at 85%
needs 2.55 flits a cycle in and out of the socket. Lane ``k`` serves link
``k`` only, so the message layer knows its lane from the first hop.

Router
------

The router has four ports (links 0 to 2 and the local port 3) with eight VCs
each, one per class and route set. A packet keeps its class and takes the set
that the route table names, so its output VC is fixed and VC allocation is
only a check that the VC is free.

Each input port has a 128-flit buffer in a 1R1W macro, shared by its VCs with
2 flits reserved per VC. The per-VC queues are linked lists in flops. The
upstream side counts occupancy per VC and for the shared part, and starts a
packet only when the whole packet fits (virtual cut-through). A data packet
whose second flit is held up by a replay therefore blocks only its own VC.

Allocation is separable and fused. Each input offers one VC and each output
picks one input, in both cases the oldest local arrival first, with ties
broken round-robin. The age comparison is a matrix of all pairs, because a
comparator tree would not fit in the allocation stage. A head flit holds its
output VC until its tail has gone.

An input marks at most one VC a cycle as its newest, and a VC gets its mark
before it can queue anything, so the queued VCs of an input are in a strict
age order and the input's pick needs no round robin. The outputs keep theirs,
because inputs that have not yet sent through an output are tied there after
reset. A flit that arrives on a VC with nothing queued is the newest packet of
its input, so the input offers it only when none of its queued VCs can go, and
the arriving header reaches only its own check and the final select of the
offer. The grant's effects at the outputs (the output VC it holds and the
packet's charge against the downstream credits) are registered one flag per VC
and applied at the start of the next cycle. The space test of each VC then
starts from its own flags, and no register fans out to the tests of all eight
VCs. The flags are decoded from each input's request before the grant, so an
output's grant only selects among the flags of its four inputs.

An output's oldest-first and round-robin choice is formed as one pairwise
precedence from its age matrix and round-robin mask, which are registers.
Because the age order is a ranking with ties, the input that no other
requesting input precedes is the same one that the two steps would choose,
and the late requests meet the precedence only in the last two gates of the
grant.

Each link's stall is registered again at the router's input, and the link
leaves room for the cycle that this adds (see "Link layer"). That copy is
kept at the top on the free-running clock, because a copy on the router's
gated clock would go stale while the clock stands, and the router would grant
toward a stalled link in its first clocked cycle.

The pass-through pipeline has four stages:

1. CRC check into the link receive register,
2. sequence check, buffer write and allocation, with a bypass when the VC
   queue is empty,
3. switch traversal and lookahead route into the router output register,
4. control field, CRC and replay write into the link's transmit register.

Routing uses lookahead. The header names the output port and set at the
receiving router, and at switch traversal the router replaces it from its
copy of that neighbor's table. Set 0 is ascending e-cube order, the reset
default. A failed link in dimension ``d`` is routed around by firmware. At
the two routers whose set-0 hop would use it, the hop goes on dimension
``(d+1) mod n`` into set 1 instead, and set 1 is dimension order with ``d``
first and the rest ascending. Nothing returns from set 1 to set 0, so the
channel dependency graph stays acyclic.

For example, with the link between sockets 3 and 7 failed (``d`` = 2) in the
8-socket cube, a packet from 0 to 7 goes 0, 1, 3 in set 0, detours to 2 on
dimension 0 into set 1, then crosses dimension 2 to 6 and dimension 0 to 7.
That is five hops, the longest detour in the cube.

Link layer
----------

There are three copies, one per link. Every cycle the transmitter loads its
register with a new payload flit, a replayed one, or an idle flit, and every
flit carries the cumulative ack and one VC's cumulative credit count, the VC
rotating by one a flit. Commands ride on idle flits. Only payload flits take
sequence numbers and places in the 128-flit replay buffer (a 1R1W macro of
the 320 router bits, with control and CRC formed again on every send).
Because the CRC is affine in its data, the transmitter forms the payload's
share and the control field's share apart and adds them. The payload comes
from the replay buffer exactly when a replay read is valid, so its share
starts from a source chosen by a register, and the late choice between a
payload and an idle flit only gates 32 bits.

Replay is go-back-N. The receiver drops a bad flit and every later payload
flit until the expected one arrives, and asks for replay once per gap. The
transmitter also replays when no ack has advanced for the replay timeout. The
replay count clears on every ack progress, so only a link that stops making
progress reaches the limit. It then retrains with its state kept, and goes
down if that does not help. The link keeps the sequence number at which its
last replay started until the ack moves, and drops a ``REPLAY`` for that
number, which crossed the replay on the cable. From the start of a retrain
the sequence number of its idle flits follows the oldest unacknowledged
flit, because the retrain ends in a replay from there.

The link raises a registered stall toward the router while it has fewer than
four free places, while it replays or trains, and while it owes a command, so
the router never sends a flit that the link cannot hold. The router registers
the stall again, so up to three flits that it granted may still arrive after
the link raises it. The holding queue has three places, and a replay, a
command or training takes the transmitter from the router only when the
queue can take every flit still on its way.

The link registers ``phy_awake`` on the way in, so it sees the PHY wake and
fall asleep a cycle late. ``glc_link_stby`` keeps ``phy_sleep`` one cycle
longer to pair with it. A PHY seen awake after a cycle without sleep stays
awake, so only a fall after such a cycle is a PHY fault (error 10), and only
such a PHY ends a wake. A PHY that goes down on the edge at which a wake
lowers ``phy_sleep`` is therefore never taken for a failed one.

The receiver checks the CRC as the PHY flit enters its receive register and
keeps the result in a flop beside the flit, so the router's allocation
starts from a registered good flag behind only the 8-bit sequence compare.

Standby and wake are run by ``glc_link_stby``, one per link, with the
handshake of the Bridge interface specification, section "Standby and wake".
It holds the standby state, the idle timer, the count of flits sent since the
ack or a credit count last changed, the exchange numbers and the
``phy_sleep`` and ``phy_wake_out`` flops. The link tells it whether anything
is owed, and takes from it the command for idle flits and whether payload may
be sent. A forced ``AWAKE`` or ``STBY_NAK`` holds back new payload and
replay reads for one cycle like the other owed commands.

While a standby exchange runs or the link sleeps, the link's stall register
drops for one cycle in four when the holding queue is empty and no flit is on
its way, so the router can hand over a single flit, which wakes the link. A
flit granted in such a cycle reaches the link three cycles later, so the next
probe already sees it. The probe waits for ``pm_link_en`` as well, so a link
that ``test_mode`` keeps clocked holds its stall high like a stopped one.

The power manager allows standby per link on ``pm_link_stby_allow`` and reads
``ev_link_standby``, which is high in exactly the cycles in which
``phy_sleep`` is high. In standby these parts of a link must stay clocked,
because they decide when to wake or must catch what arrives:

* ``glc_link_stby`` whole,
* the stall registers and the three-flit holding queue, which take a flit
  from the router,
* the credit counts toward the partner, which count buffer frees from the
  router.

The rest of the link (replay buffer, transmit register and CRC, receive
register and CRC, sequence, replay and training state) can be gated while
``ev_link_standby`` is high, because a link in standby sends nothing, even
to a PHY that stays awake. The link leaves standby on a wake at once, and
a PHY that did go down takes its wake latency to come up after
``ev_link_standby`` falls, so an enable that follows ``ev_link_standby`` is
early enough. A credit free wakes a sleeping link one cycle later than the
other causes, from the settle count. The free can be the arrival that opens
the gate, and in that cycle the registered ``phy_awake`` may still hold its
value from before the PHY went down.

With ``test_mode`` high the link is clocked where its gate would be shut.
Besides the probe, the stall history (on a high stall), the registered
``phy_awake`` and the ``INIT_ACK`` holdoff move only with ``pm_link_en``, so
the link stays as a stopped one does. The receive register and the fields
taken from it still follow the PHY's flit bus on those edges, and they are
read only beside a valid that is low there.

``phy_tx_valid``, ``phy_sleep`` and ``phy_wake_out`` are gated with ``rst_n``
at the outputs, and so is the replay buffer's write, so the link shows the
reset values from the first cycle of reset and takes nothing on the edge
that resets it.

Power, quiesce and registers
----------------------------

The power manager gates the clocks of the home tracker, the requester
tracker, the directory, the message layer, the router, each link and the
push engine, one enable per unit, from the units' idle outputs and the valids
that arrive at them. The directory banks and the buffer RAMs have gates of
their own, and the entries of each tracker are gated in four banks under
their unit's gate. The power manager counts the instance as idle once every
unit has been idle for a register-set time, and then allows every link into
standby. Lines armed in the push engine do not count as work and stay armed.
A link may also sleep alone once it has carried nothing for a longer time.
The enables, the policy and quiesce are specified under "Power manager" and
"Tracker entry banks" in "Unit interfaces" below.

The register block is an APB4 slave that drives the configuration of every
unit, counts the events that the units report, and holds the power manager's
settings and status. Errors from the units land in one error log with a code
and a line address, and raise the interrupt. The map and the C header are
generated from one register description (``sw/glc_regs.csv``).

Budgets
-------

Latency
~~~~~~~

A pass-through hop is the four router stages above, which meets the
specification's limit of four cycles exactly. A socket request takes six
register stages to the link pins: socket skid, RT allocation with its line
and push-buffer match, message packing into the injection register,
allocation, switch traversal, and the transmit register. Six is also the
limit, so nothing can be added on this path.

Throughput
~~~~~~~~~~

Take all-to-all one-hop reads on eight sockets. A read costs RdShared and
CompAck on one link direction and two data flits on the other, so each link
direction carries 4 flits for every read between its two sockets. 85% busy
therefore needs 0.2125 reads a cycle per ordered pair, and each socket issues
and serves 3 x 0.2125, about 0.64 reads a cycle. From there:

=========================  ===============  ==================================
Resource                   Needed a cycle   Provided a cycle
=========================  ===============  ==================================
Local port flits, each     2.55             3 (three lanes)
way
Socket data beats, each    1.28             2 (two lanes)
way
Line buffer accesses,      1.28             4 (four banks)
each tracker
Directory bank accesses    1.28             4 (four banks)
HT inbound messages        1.28             3 (one channel per class)
=========================  ===============  ==================================

From request to CompAck a read takes about 190 cycles at PHY latency 24 and
memory latency 100, so by Little's law each tracker holds about 0.64 x 190,
or 122 entries, against 256. The ack round trip at PHY latency 48 is about
105 flits, under the 128-flit replay buffer, and the credit loop needs about
the same share of the 128-flit input buffer.

On the halo workload a line costs SnpInv, SnpRsp, RdShared, two data flits
and CompAck without push, 6 flits a step, and SnpInv, SnpRsp, two PushData
flits and PushAck with push, 5 flits, so push must not add link traffic.

Idle
~~~~

The default standby idle timer of 256 cycles plus a handshake of about two PHY
latencies stays under the 1,000-cycle limit. Armed pushes are kept through an
idle period. The push engine is gated while it holds one, and its enable is
part of the idle duty. A push that goes out later sends PushData, a payload
flit, so it is a transaction, and the limit and the duty window count again
from its last flit. A push that the directory re-read cancels sends nothing on
a port or a link, so it moves neither the limit nor the window, while the HT
and directory cycles that it takes, each followed by the hold time, and the
push engine's cycles count in the duty. A deadline costs the engine about 5
enable cycles (the compare's wake, the due slot, the load, the busy copy and
the hold of one cycle) and a cancelled push about 2 more for its report, so a
cancelled push costs about 54 enable cycles (HT 26, directory 21, engine 7)
against 450 for nine enables. Nine such pushes in one window take an instance
past 5%, so the directory kills an armed line when the home serves the
RdShared of its consumer or the WriteBack of its producer, the two accesses
after which the re-read would cancel the push. A push that is still cancelled
is one whose producer lost the line to a third socket, which is traffic of its
own.

Memories
~~~~~~~~

The layout build (``GLC_PNR_SIZE``) uses 4K directory entries, 64 tracker
entries and 32-flit router and replay buffers.

======================  ==========================  ==========================  ==========
Memory                  Full size                   Layout size                 Type
======================  ==========================  ==========================  ==========
Directory               4 banks of 512 by 624       4 banks of 64 by 672        1RW
                        (tag 22 bits)               (tag 25 bits)
Router input buffers    6 of 128 by 320 (3 link     6 of 32 by 320              1R1W
                        inputs, 3 injection lanes)
Replay buffers          3 of 128 by 320             3 of 32 by 320              1R1W
HT line buffer          4 banks of 64 by 512        4 banks of 16 by 512        1RW, two
                                                                                by 256
                                                                                per bank
RT line buffer          4 banks of 64 by 512        4 banks of 16 by 512        as HT
Push buffer             64 by 512, tags in flops    64 by 512, tags in flops    1RW
======================  ==========================  ==========================  ==========

Unit interfaces
---------------

This section fixes the signals between the units of one instance. Every
width and encoding named here is a macro of ``rtl/glc_defines.vh``. Unless a
row says otherwise, a channel is valid/ready: a transfer happens in a cycle
in which both are high, the sender keeps its payload stable while valid is
high and ready is low, and valid never waits for ready. Signals are named
``<from>_<to>_<channel>_<field>`` with the unit abbreviations ``sp``, ``rt``,
``ht``, ``dir``, ``msg``, ``rtr``, ``link``, ``regs``, ``pm`` and ``push``.
Per-lane and per-link signals are packed vectors, element ``k`` in bits
``[k*W +: W]``.

Every unit has the ports ``clk`` and ``rst_n`` (synchronous, active low).
Size-dependent widths come from ``GLC_PNR_SIZE``, which is defined for the
layout build and left undefined for the full-size build. ``glc_top`` has the
ports of the Bridge interface specification, section "Ports", and no
parameters. ``glc_link`` has three instances, and every other unit one.

Common blocks
~~~~~~~~~~~~~

=========================  ===================================================
Module                     Ports and behaviour
=========================  ===================================================
``glc_ram_1rw``            Parameters ``DEPTH``, ``WIDTH``. Ports ``clk``,
                           ``ce``, ``we``, ``addr``, ``wdata``, ``rdata``.
                           Read data appears the cycle after a read (``ce``
                           high, ``we`` low) and holds until the next read.
                           One read or one write a cycle, no write mask.
``glc_ram_1r1w``           Parameters ``DEPTH``, ``WIDTH``. Ports ``clk``,
                           ``we``, ``waddr``, ``wdata``, ``re``, ``raddr``,
                           ``rdata``. Read data the cycle after ``re``. A read
                           and a write to one address in one cycle return the
                           old data.
``glc_clock_gate``         Ports ``clk``, ``en``, ``test_en``, ``gclk``.
``glc_bank_gate``          Parameter ``BANKS``. Ports ``clk``, ``rst_n``,
                           ``gate_en``, ``test_mode``, ``busy_next``,
                           ``arrive``, ``bank_en``, ``bank_clk``. Bank ``b``
                           is enabled in reset, with ``gate_en`` low in the
                           cycle before, with ``busy_next[b]`` in the cycle
                           before or with ``arrive[b]``.
``glc_fifo``               Parameters ``DEPTH``, ``WIDTH``. Ports ``clk``,
                           ``rst_n``, ``in_valid``, ``in_ready``, ``in_data``,
                           ``out_valid``, ``out_ready``, ``out_data``,
                           ``count``. Registered output, no combinational path
                           from ``out_ready`` to ``in_ready``.
``glc_arb_rr``             Parameter ``N``. Ports ``clk``, ``rst_n``, ``req``,
                           ``advance``, ``grant`` (one-hot, combinational).
                           The pointer moves past the winner when
                           ``advance`` is high.
``glc_crc32``              Function-style module. Port ``data``
                           (``GLC_CRC_DATA_W`` bits), ``crc`` (32 bits).
                           Combinational, equal to zlib's ``crc32`` over
                           the 44 bytes ``data[8i+7:8i]`` for ``i`` from 0
                           to 43, in that order.
``glc_sync_pulse``         Not used. There is one clock domain.
=========================  ===================================================

RAMs over 4,096 bits are mapped onto the ASAP7 ``fakeram7`` and
``fakeregfile`` macros inside the wrappers, tiled by depth and width. The
macros' simulation models live in ``rtl/common/macros/``.

Socket port and trackers
~~~~~~~~~~~~~~~~~~~~~~~~

Every ready and valid that the SP gives a tracker comes from a register. The
SP reports the socket's acceptance of an outbound message back
to the unit that sent it with a ``done`` strobe, because the trackers must
act on acceptance by the socket (CompAck, a consult's release, a snoop's
wait), not on acceptance by the SP.

Inbound, SP to RT and HT:

=====================  ========  =============================================
Channel                To        Fields
=====================  ========  =============================================
``sp_rt_req``          RT        ``op`` (``GLC_SREQ_*``), ``addr``, ``tag``
                                 (the RT entry index)
``sp_rt_rsp``          RT        ``op`` (``GLC_SRSP_SNP_*``), ``tag`` (snoop
                                 slot)
``sp_rt_dat``          RT        per lane ``k``: ``kind`` (``GLC_SDAT_WB`` or
                                 ``GLC_SDAT_SNP``), ``tag``, ``beat``,
                                 ``data``; ``valid`` and ``ready`` are
                                 two-bit vectors
``sp_ht_con``          HT        consult: ``op`` (``GLC_SSNP_*``), ``addr``,
                                 ``tag`` (the socket's consult tag)
``sp_ht_rsp``          HT        ``op`` (``GLC_SRSP_MEM_*``), ``tag`` (HT
                                 entry)
``sp_ht_dat``          HT        per lane: ``kind`` (``GLC_SDAT_MEM``),
                                 ``tag``, ``beat``, ``data``
=====================  ========  =============================================

The two beats of a line arrive back to back on one lane, beat 0 first. The SP
never splits a line across lanes or interleaves two lines on one lane.
``sp_rt_dat_ready`` comes from a register in the RT for each lane and does not
depend on the lane's valid, kind, tag or beat. Beats of a kind other than
``WB`` or ``SNP`` are taken and dropped. ``rt_tag_busy`` (RT to SP, one bit
per entry) is high while the entry is active, and the SP refuses an
``s_req`` whose tag has its bit set.

Outbound, RT and HT to SP. Each carries ``addr`` (the line address) in
addition to the socket-visible fields, so that the SP can keep socket rule 6.

=====================  ========  =============================================
Channel                From      Fields
=====================  ========  =============================================
``rt_sp_rsp``          RT        ``op`` (``GLC_MRSP_*``), ``tag``, ``addr``
``rt_sp_dat``          RT        per lane: ``kind`` (``GLC_MDAT_RD``), ``tag``,
                                 ``beat``, ``data``, ``addr``
``rt_sp_snp``          RT        ``op`` (``GLC_MSNP_*``), ``tag`` (snoop
                                 slot), ``addr``
``ht_sp_req``          HT        ``op`` (``GLC_MREQ_*``), ``tag`` (HT entry),
                                 ``addr``
``ht_sp_rsp``          HT        ``op`` (``GLC_MRSP_CONSULT_*``), ``tag``
                                 (consult tag), ``addr``
``ht_sp_dat``          HT        per lane: ``kind`` (``GLC_MDAT_CONSULT`` or
                                 ``GLC_MDAT_MEM_WR``), ``tag``, ``beat``,
                                 ``data``, ``addr``
=====================  ========  =============================================

Acceptance strobes, SP to the sending unit, one cycle after the socket takes
the transfer: ``sp_rt_rsp_done`` (with ``sp_rt_rsp_done_tag``),
``sp_rt_dat_done[1:0]`` (last beat only, with ``sp_rt_dat_done_tag``),
``sp_rt_snp_done`` (with tag), ``sp_ht_req_done``, ``sp_ht_rsp_done``,
``sp_ht_dat_done[1:0]``, each with its tag.

Address errors are answered by the SP itself with ``GLC_MRSP_REQ_ERROR`` or
``GLC_MRSP_CONSULT_ERROR`` on ``m_rsp``. A WriteBack in error has its data
beats dropped by the SP. The SP raises ``sp_err_valid`` with ``sp_err_code``
and ``sp_err_addr`` toward the registers.

Tracker to message layer
~~~~~~~~~~~~~~~~~~~~~~~~

Each tracker has one channel per message class in each direction. A message
has the fields ``dest`` (outbound) or ``src`` (inbound), ``op``, ``tag``,
``addr``, ``flags`` and, on DAT channels, ``data`` (``GLC_LINE_W`` bits, beat
0 in the low half). The message layer fills ``class`` from the channel and
the routing fields from its tables. For DataS, DataM and CompUpgrade the
``addr`` field carries the home tracker entry in its low eight bits (the
``aux`` field) and the requester entry in ``tag``.

=================  ====  ==================================================
Channel            Dir   Messages
=================  ====  ==================================================
``rt_msg_req``     out   RdShared, RdOwn, Upgrade
``rt_msg_rsp``     out   SnpRsp, CompAck, PushAck
``rt_msg_dat``     out   SnpRspData, WriteBack
``msg_rt_snp``     in    SnpShared, SnpInv
``msg_rt_rsp``     in    CompUpgrade, WbAck, Retry, CreditGrant, ErrRsp
``msg_rt_dat``     in    DataS, DataM, PushData
``ht_msg_snp``     out   SnpShared, SnpInv
``ht_msg_rsp``     out   CompUpgrade, WbAck, Retry, CreditGrant, ErrRsp
``ht_msg_dat``     out   DataS, DataM, PushData
``msg_ht_req``     in    RdShared, RdOwn, Upgrade
``msg_ht_rsp``     in    SnpRsp, CompAck, PushAck
``msg_ht_dat``     in    SnpRspData, WriteBack
=================  ====  ==================================================

Each channel moves at most one message a cycle. An outbound channel is ready
exactly when the staging queue of that channel on the lane of the offered
message's destination holds fewer than two messages, whatever the other lanes
hold. Bit ``k`` of ``msg_ht_dat_sent`` is asserted for one cycle, a cycle
after an ``ht_msg_dat`` message has left the staging queue of lane ``k`` (or
passed it) for the injection register. The HT counts its lines in flight per
lane with it, so ``ht_msg_dat`` is always ready when it is valid. Inbound RSP
and DAT channels may deassert ready only for a bounded time that does not
depend on any other message arriving, because RSP and DAT must drain for the
class order to stay deadlock free. The message layer never delivers a message
to a tracker for the tracker's own socket; a request whose home is the own
socket never reaches the network.

Message layer to router
~~~~~~~~~~~~~~~~~~~~~~~

The local port is three lanes wide. Injection lane ``k`` feeds only link
output ``k`` and ejection lane ``k`` takes only from link input ``k``.
Router flits are ``GLC_RFLIT_W`` bits, payload in the low 256 bits and the
header above.

=============================  ====  =========================================
Signal                         Dir   Meaning
=============================  ====  =========================================
``msg_rtr_inj_valid[2:0]``     out   Flit on injection lane ``k``, driven
                                     from the message layer's output register
``msg_rtr_inj_flit``           out   ``3*GLC_RFLIT_W`` bits
``rtr_msg_inj_free_valid``     in    One flit of lane ``k``'s input buffer
``rtr_msg_inj_free_vc``              was freed, on VC ``vc`` (3 bits a lane)
``rtr_msg_ej_valid[2:0]``      in    Flit on ejection lane ``k``, from the
``rtr_msg_ej_flit``                  router's output register
``msg_rtr_ej_free_valid``      out   One flit of the ejection buffer of lane
``msg_rtr_ej_free_vc``               ``k`` was freed, on VC ``vc``
=============================  ====  =========================================

Injection uses the same credit rule as a link (see below) against the
router's input buffer of ``GLC_BUF_FLITS`` flits per lane. Ejection has no
shared pool: the message layer holds ``GLC_EJ_DEPTH`` (4) flits per control
VC and ``GLC_EJ_DAT_DEPTH`` (8) flits per DAT VC on every lane, and the
router starts a packet toward ejection lane ``k`` only when that VC has room
for the whole packet.

On injection the header's ``set`` is 0, and ``la_port`` and ``la_set`` come
from the own route table entry for the destination in set 0. The flit goes on
lane ``la_port``. A message taken while its lane has nothing staged, no DAT
packet half sent and room under the credit rule is on that lane in the next
cycle.

Router to link layer
~~~~~~~~~~~~~~~~~~~~

=============================  ====  =========================================
Signal                         Dir   Meaning
=============================  ====  =========================================
``link_rtr_valid[k]``          in    Good in-order payload flit from link
``link_rtr_flit``                    ``k``. From the link's receive register
                                     and its registered CRC result through
                                     the sequence check. The router writes it
                                     to its buffer or bypass in the same
                                     cycle.
``rtr_link_free_valid[k]``     out   One flit of input buffer ``k`` was
``rtr_link_free_vc``                 freed on VC ``vc``. The link returns it
                                     upstream as a cumulative per-VC count.
``rtr_link_valid[k]``          out   Flit for link ``k`` from the router's
``rtr_link_flit``                    output register. The link always takes
                                     it.
``link_rtr_stall[k]``          in    Registered in the link and again at the
                                     router. While the router's copy is high
                                     it grants nothing toward link ``k``, so
                                     a flit granted in the last cycle of a
                                     low stall reaches the link three cycles
                                     after it. The link raises it while it
                                     has fewer than four free places (replay
                                     buffer and a three-flit holding queue),
                                     while it replays, while it is not up and
                                     awake, and during standby, except for
                                     single cycles that let one flit
                                     through.
``link_rtr_crd_valid[k]``      in    Credit return from the partner router:
``link_rtr_crd_vc``                  ``num`` flits were freed on VC ``vc``
``link_rtr_crd_num``                 (``GLC_CRD_W`` bits, the difference of
                                     two cumulative counts)
=============================  ====  =========================================

Credit rule, used by every upstream sender (router output toward a link,
message layer toward an injection lane). The sender tracks ``occ[v]``, the
flits of VC ``v`` that it sent and that are not yet freed, and the shared use
``sum(max(0, occ[v] - GLC_VC_RESERVE))``. A packet of ``n`` flits on VC ``v``
may start when ``occ[v] + n <= GLC_VC_RESERVE``, or when the shared use after
the packet is at most ``GLC_BUF_FLITS - GLC_NVC * GLC_VC_RESERVE``. The whole
packet then goes without a further check (virtual cut-through). The router
registers each credit return from a link before it counts it, because the
return comes from the link's receive stage and the pool update behind it is
long. A credit counted a cycle late only holds a flit back, and the loop has
room for it in the 128-flit buffer.

Routing tables
~~~~~~~~~~~~~~

A table entry for destination ``d`` and route set ``s`` is three bits
``{next_set, port[1:0]}`` at bit ``(s*8 + d)*3`` of a 48-bit table. The own
table is ``cfg_route_own``; the copies of the neighbors' tables are
``cfg_route_nbr`` (three tables, neighbor on link ``k`` at ``[k*48 +: 48]``).
A flit that arrives on a VC of set ``s`` with lookahead ``(la_port,
la_set)`` leaves on port ``la_port`` in VC ``{la_set, class}``; at switch
traversal the router replaces the lookahead with the entry of neighbor
``la_port``'s table for ``(dest, la_set)``. A flit for ejection carries
``la_port = 3`` and keeps its arrival VC, which is the VC its ejection
credit is counted on.

Directory pipeline
~~~~~~~~~~~~~~~~~~

The HT issues at most one directory operation a cycle. An operation is a
read-modify-write of a whole set and passes four stages.

The HT keeps one issue register in front of D0 and one entry picker per
directory bank, each a two-level pick (see "Picks over the entries") over the
line heads that want a lookup or an update in that bank. When the issue
register is loaded, the bank of the operation now in D1 is skipped, because
that operation is in D2 in the next cycle and its bank would refuse the issue.
A round robin over the remaining banks with a waiting head chooses the picker,
so a run of lines in one bank does not hold the issue register for a cycle out
of two while heads in other banks wait. The HT knows the skipped bank from a
register of its own, the bank of the operation that issued in the last cycle,
and a same-set stall still holds the issue register until the earlier
operation has written back. Each line's operations stay in one picker, so a
line is served in allocation order and only heads of different lines are
reordered.

======  =====================================================================
Stage   Work
======  =====================================================================
D0      Issue. Bank is ``set[1:0]``. The operation waits (issue stall) while
        an earlier operation on the same set is in D1, D2 or D3, or while
        its bank is written in the cycle in which it would read.
D1      Bank read of all ways. The lock mask of the set arrives from an HT
        register: the ways whose line is held by an HT line-head entry,
        compared in the cycle in which the operation issued.
D2      Compare tags, pick the way (hit, else first way with an empty vector
        and no lock, else an LFSR pick among unlocked ways), apply the
        operation's update to the entry, form the response.
D3      Write the whole set back to its bank. Response to the HT.
======  =====================================================================

There is no bypass. The same-set stall is what orders two operations on one
set, and it is exactly the behaviour that the pipeline model checks. An
operation whose set has every way locked and that misses returns ``wait``,
and the HT issues it again later.

Operations (``dir_req_op``): ``LOOKUP`` applies the final state of the
transaction kind given in ``dir_req_kind`` (RdShared, RdOwn, Upgrade,
WriteBack, ConsultShared, ConsultOwn, Push, with the requester socket) and
allocates a way on a miss; ``UPDATE`` changes an existing entry (clear one
presence bit after a dropped push, confidence up or down after a push-used
report).

The HT and the directory are joined by the signals below. The operation and
kind encodings are the ``GLC_DIR_*`` macros of ``rtl/dir/glc_dir_defines.vh``.
``W`` is ``GLC_DIR_WAYS``.

=============================  ====  =========================================
Signal                         Dir   Meaning
=============================  ====  =========================================
``ht_dir_req_valid/ready``     in    Issue in D0. Ready depends on the set of
                                     ``addr`` (same-set and bank stalls) and
                                     is low during the reset sweep.
``ht_dir_req_op``              in    ``LOOKUP`` or ``UPDATE``
``ht_dir_req_kind``            in    Transaction kind, or the update
                                     (``CLEAR``, ``CONF_UP``, ``CONF_DOWN``)
``ht_dir_req_addr``            in    Line address
``ht_dir_req_sock``            in    Requester (the own socket for a consult,
                                     the consumer for a push, the socket to
                                     clear for ``CLEAR``)
``ht_dir_req_writer``          in    Producer of a push, else unused
``ht_dir_req_entry``           in    HT entry, returned with the response
``ht_dir_req_late``            in    Push whose consumer is queued on the
                                     line, to be cancelled as late
``dir_ht_lock_valid/set``      out   Issue in D0 and the set index of the
                                     operation, for the lock compare
``ht_dir_lock_mask``           in    ``W`` bits from an HT register, the
                                     compare of the issue cycle, taken in D1
``dir_ht_rsp_valid``           out   D3 response, always taken by the HT
``dir_ht_rsp_entry``           out   HT entry of the operation
``dir_ht_rsp_wait``            out   Miss in a fully locked set, nothing was
                                     written
``dir_ht_rsp_hit/way``         out   Hit, and the way used (hit or allocated)
``dir_ht_rsp_owned/vec``       out   State before the operation (zero on a
                                     miss)
``dir_ht_rsp_cancel``          out   Push that must not go ahead
``dir_ht_rsp_late``            out   With ``cancel``: the consumer holds the
                                     line or is queued on it
``dir_ht_rsp_sock``            out   Requester of the operation (the
                                     consumer of a push)
``dir_ht_rsp_victim_*``        out   ``valid``, ``addr``, ``owned`` and
                                     ``vec`` of a replaced way with holders
``dir_push_arm_*``             out   ``valid``, ``addr``, ``writer``,
                                     ``reader`` in D3, no handshake
``dir_ht_disarm_valid/addr``   out   D3 of an ownership grant that wrote the
                                     line without arming it, of a hit
                                     RdShared of the last reader, or of a
                                     WriteBack of the last writer
``dir_ht_disarm_late``         out   The disarm is the last reader's RdShared
=============================  ====  =========================================

A way whose ``owned`` bit is set with an empty vector is invalid, because an
owned line always has exactly one holder. After reset the directory writes
this pattern into every way of every set, one set of each bank a cycle, and
refuses operations until it is done (512 cycles at full size, 64 at the layout
size). We chose the sweep over a flop per set because it costs a row counter
instead of 2,048 flops and a wide read mux, and the HT has nothing to look up
that early.

A lookup allocates on a miss only for RdShared, RdOwn, Upgrade and
ConsultOwn. ConsultShared, WriteBack and Push on a miss change nothing, since
they have no remote copy to record. ``UPDATE`` on a miss is a no-op. The
final state that a lookup writes, for requester ``R``, is:

===================  ==========================================================
Kind                 Final state
===================  ==========================================================
RdShared             ``R`` added, ``owned`` cleared (a previous owner stays as
                     a sharer)
RdOwn, Upgrade       Owned by ``R`` alone
WriteBack            Emptied when ``R`` is the owner, else unchanged (stale)
ConsultShared        ``owned`` cleared
ConsultOwn           Emptied
Push                 The consumer added and ``owned`` cleared, so a remote
                     producer stays as a sharer, when the producer still
                     owns the line (a remote producer as the only holder, or
                     the own socket as last writer with no remote owner),
                     the consumer holds no copy, is not queued on the line
                     (``late`` low) and is not the own socket; otherwise
                     unchanged and ``cancel`` is set
===================  ==========================================================

The predictor is trained in the same write. A hit RdShared from a socket
other than the last writer raises confidence by one when that socket is the
last reader, and otherwise lowers it by one and records the socket as last
reader. An ownership grant (RdOwn, Upgrade or ConsultOwn, the last with the
own socket as writer) to a socket other than the last writer lowers
confidence and records the new writer. The arm output fires on an ownership
grant when the written confidence is at or above ``cfg_push_thresh`` and the
last reader differs from the writer and from the own socket. A newly
allocated entry starts with the requester as both writer and reader and
confidence 0, so it cannot arm. An entry allocated by a ConsultOwn names the
own socket as last reader, and the own socket is never pushed to, which is
why the arm also checks the reader against it. Every other ownership grant
that writes the line raises ``dir_ht_disarm_valid`` instead. So do a hit
RdShared from the last reader, when that socket is not the last writer, and
a WriteBack accepted from the last writer, because an armed push of the line
would be cancelled at its re-read, LATE in the first case (which sets
``dir_ht_disarm_late``) and CANCELLED in the second.

A cancelled push has ``late`` set when the consumer is in the vector or the
HT marked it queued, and then the HT reports LATE, otherwise CANCELLED. A push
that misses is cancelled too. LATE wins when both causes hold, because the
consumer already has or is about to get the line.

The victim of an allocation is the first way with an empty vector and no
lock, else the first unlocked way at or after the position given by the low
four bits of a 16-bit LFSR that steps every cycle. Only the second choice
replaces holders, and then the victim's address, ``owned`` and vector are
returned for a back-invalidation. Line-address bit 0 of the victim is
rebuilt from the requester's address parity.

The lock mask covers only line heads that already know their way, from their
own lookup or inherited from the entry ahead of them in the line's queue. A
head that has not looked up yet can therefore have its line chosen as a
victim (for example when it was allocated in the cycle after the lock
compare). The HT handles this when it allocates the back-invalidation: if the
victim line has an active entry, that entry is a head without a lookup, and
the back-invalidation is placed in front of it as the new head. The demoted
entry looks up after the back-invalidation ends and misses, as if it had
arrived later. Three HT rules keep this true, and the pipeline model checks
them together with the stages above:

* Every ``LOOKUP`` waits in the HT's issue register while a victim is in the
  victim FIFO or is being placed.
* A demoted entry's operation is dropped from the issue register in the
  cycle after the demotion, and it does not issue in that cycle. The issue
  register compares its entry with a register of the demoted entry, so the
  check only reads registers, and it loads another pick in the same cycle.
* The demoted entry can still be loaded into the issue register in the cycle
  in which it is demoted, because a group can hold the head as its winner in
  that cycle and the pick does not check it again. The first rule holds its
  lookup in that cycle, and the second rule drops it in the next one. Without
  the second rule, a head that became head just before the victim was placed
  could be loaded in the demotion cycle and issue once the FIFO is empty,
  while the back-invalidation is still running.

The D3 term of the same-set stall is needed here too. It keeps a head of the
victim's line from issuing in the cycle of the D3 response, before the victim
reaches the FIFO.

The lock compare is made in the cycle in which the operation issues, not
when it enters the issue register. An operation can wait in D0 behind an
earlier operation on its set, and that earlier lookup can take a way and
tell its head in D3. A compare made when the waiting operation was loaded
would miss that way, and the operation could then choose the new line as a
victim under its own transaction. In the issue cycle no operation on the
same set is in D1 to D3, so no head of the set can learn its way in that
cycle, and the registered mask is exact for D1. Heads that leave or lose
their line between the compare and D1 only leave extra ways locked for that
operation.

Registers and events
~~~~~~~~~~~~~~~~~~~~

``glc_regs`` drives configuration to the units as ``cfg_*`` signals and
counts events that the units report as one-cycle ``ev_*`` strobes (or levels
for residency counts). Error reports are ``<unit>_err_valid``,
``<unit>_err_code`` (4 bits) and ``<unit>_err_addr`` (line address). The
register map itself is in ``doc/interface.rst`` section "Registers".

==============================  =====  ==========================================
Signal                          Width  Use
==============================  =====  ==========================================
``cfg_route_own``               48     Own route table (message layer)
``cfg_route_nbr``               144    Neighbor table copies (router)
``cfg_link_en``                 3      Link enable (link layer)
``cfg_link_failed``             3      Links declared failed (link layer)
``cfg_ht_rsv_sock``             4      HT entries reserved per socket
``cfg_ht_rsv_push``             4      HT entries reserved for the push engine
``cfg_ht_rsv_evict``            4      HT entries reserved for eviction
``cfg_ht_shared``               9      HT shared pool size
``cfg_trk_timeout``             24     Tracker timeout in cycles (0 = off)
``cfg_replay_timeout``          16     Link replay timer in cycles
``cfg_replay_limit``            8      Replays without ack progress
``cfg_stby_idle``               16     Link standby idle timer in cycles
``cfg_push_en``                 1      Push enable
``cfg_push_thresh``             2      Confidence threshold for arming
``cfg_push_delay_min``          13     Delay bounds and step in cycles
``cfg_push_delay_max``          13
``cfg_push_delay_step``         13
``cfg_throttle_cap``            8      Unread-push bucket cap
``cfg_throttle_leak``           8      Remote reads per bucket drain
``cfg_quiesce``                 1      Quiesce request (power manager)
``cfg_pm_gate_en``              1      Clock gating enable (power manager)
``cfg_pm_stby_en``              1      Standby enable (power manager)
``cfg_pm_hold``                 8      Enable hold time in cycles
``cfg_pm_idle``                 16     Instance idle time in cycles
``cfg_pm_link_idle``            16     Link idle time in cycles (0 = off)
``cfg_write``                   1      An APB write was accepted this cycle
``ev_link_tx_payload``          3      Payload flit sent, per link
``ev_link_tx_idle``             3      Idle or command flit sent, per link
``ev_link_rx_payload``          3      Good payload flit taken, per link
``ev_link_crc_err``             3      Flit dropped for a bad CRC, per link
``ev_link_replay``              3      Replay started, per link
``ev_link_standby``             3      Level: link in standby this cycle
``ev_link_down``                3      Level: link down
``ev_ht_retry``                 1      Retry sent
``ev_ht_remote_read``           1      Remote read served by the home
``ev_push_issued``              1      PushData sent
``ev_push_used``                1      Push reported used
``ev_push_unread``              1      Push reported unread
``ev_push_dropped``             1      Armed push dropped
``ev_unit_en``                  17     Level: clock enable of each gated unit,
                                       in the order of the power manager
                                       table below
==============================  =====  ==========================================

Error codes (``<unit>_err_code``) are those of the Bridge interface
specification, section "Errors".

Power manager
~~~~~~~~~~~~~

Every gated unit gets its clock from a ``glc_clock_gate`` in ``glc_top``,
and the power manager drives the gate's enable from the units' own idle
outputs. The socket port, the registers and the power manager itself are
never gated, so the socket side and APB are always seen.

The enable of a unit is high while the unit is busy, while a valid or done
strobe arrives at one of its inputs, and for a hold time after both
(``PM_CFG.HOLD``, 16 cycles by default). The push engine's hold is always one
cycle, because its busy output covers every longer tail, and each deadline
would otherwise add the hold time to the idle duty. Busy is the unit's
``<unit>_idle`` output, low, registered once. The arrival term is not
registered. It is the OR of the valids that enter the unit, and every one of
them comes from a register outside the unit's gate (the socket port's skid and
output registers, or the output register of another unit, which holds its
valid while it waits). The gate is therefore open for the very edge that takes
the transfer, the unit is busy from the next cycle on, and a new request pays
no wake latency in the trackers, the message layer or the router. The hold
time lets the units' own event strobes and pipeline tails finish before the
gate closes.

For example, the socket sends a RdShared to an instance that has been idle
for a while. The SP takes it into its skid register, and in the next cycle
``sp_rt_req_valid`` is high, so the RT's enable is high and the RT allocates
the entry at the end of that cycle. From then on ``rt_idle`` is low and the
RT stays clocked. The message layer's enable rises with ``rt_msg_req_valid``,
the router's with ``msg_rtr_inj_valid``, and a sleeping link wakes and opens
with ``rtr_link_valid``.

=====  ======================  ==============================================
Unit   Enable of               Gated while
=====  ======================  ==============================================
0      Home tracker            ``ht_idle`` and no arrival for the hold time
1      Requester tracker       ``rt_idle`` and no arrival for the hold time
2      Directory               ``dir_idle`` and no request for the hold time
3      Message layer           ``msg_idle`` and no arrival for the hold time
4      Router                  ``rtr_idle`` and no arrival for the hold time
5-7    Link 0 to 2             The link is in standby (``ev_link_standby``)
                               with ``rtr_idle``, or disabled or failed, and
                               nothing arrives (``rtr_link_valid``,
                               ``rtr_link_free_valid``, ``phy_rx_valid``,
                               ``phy_wake_in``) for the hold time, and its
                               stall toward the router was high in this
                               cycle and the two before
8      Push engine             ``push_busy`` low, no ``push_wake`` term,
                               and no quiesce while ``push_idle`` is low,
                               for one cycle
9-12   HT entry bank 0 to 3    See "Tracker entry banks" below
13-16  RT entry bank 0 to 3    See "Tracker entry banks" below
=====  ======================  ==============================================

The push engine takes its arms, kills, reports and remote reads into input
registers on the free clock, and its cycle count and deadline compares run
there too, while its slots, delays and throttle sit behind its own
``glc_clock_gate``, which ``pm_unit_en[8]`` drives. Those input registers and
the registered compare results are the engine's arrivals (``push_wake``), so
the gate opens in the cycle in which they act, one cycle after the request
or the compare, as for every other unit. Quiesce while ``push_idle`` is low
is an arrival as well, because it drops the armed lines. An armed line alone
therefore leaves the gate closed, and a push still falls due at its deadline
however quiet the plane is. A due push opens the HT by its offer, and the
directory, message layer, router and link by their own arrivals. The power
manager opens nothing else for it.

The buffer RAMs have gates of their own under their unit's gate, each enabled
only in a cycle in which the RAM is written or read, so a gated RAM's read
register holds as with its enable low. They add no counter.

==========================  ====================  ==========================
RAM                         Unit                  Enable
==========================  ====================  ==========================
Directory bank 0 to 3       ``glc_dir``           Reset sweep, D1 read or D3
                                                  write of that bank
HT line buffer (8 RAMs)     ``glc_ht_lbuf``       Write or read of that RAM
RT line buffer (8 RAMs)     ``glc_rt_linebuf``    Write or read of that RAM
Push buffer data            ``glc_rt_push``       Push kept or line read
Router input buffer         ``glc_rtr_in``        Flit arrives or the buffer
(one per input port)                              offers one
Replay buffer (per link)    ``glc_link``          New flit sent or a replay
                                                  read
==========================  ====================  ==========================

The duty of the idle target is taken over the enables 0 to 8, as the Bridge
interface specification defines it. The bank enables (9 to 16) are counted but
are not part of that duty.

A link that is up and awake sends a flit every cycle, so its gate closes only
in standby, and then the whole link is gated, its standby controller
included. Everything that can wake a sleeping link reaches it as an arrival:
a flit that the router passes into its empty holding queue, a freed input
buffer place whose credit it then owes, and a flit or the wake pin from its
partner. A flit waiting in the router is the exception, because the link's
probe that lets it through needs the link's clock, so a sleeping link is
gated only while the router is idle. Its gate also closes only after three
cycles of high stall, so that the link stops with the router held off and
nothing on its way. The gate of a disabled or failed link stays closed once
the hold time has passed, because such a link is held in its reset state.

The power manager waits for two high cycles of the stall that it is given, so
the top gives it each link's stall ANDed with the router's registered copy.
With the link's stall alone, a flit granted on the probe could arrive in the
cycle after the gate closed. For example, the link probes in cycle ``p``, the
router has a flit arrive in ``p+1`` and grants it from its copy of the low
stall, the gate closes for ``p+2`` with the router still counted idle, and
the flit reaches the link in ``p+3``. The link misses the edge at the end of
``p+2``, so in its own cycles the flit comes two after the probe instead of
three.

During reset, and while ``PM_CFG.GATE_EN`` is 0, every gate is open. Every
unit is clocked for the hold time after reset and after any APB write, so a
unit that registers part of its configuration sees the new value.

The input ``test_mode`` drives the ``test_en`` input of every
``glc_clock_gate``: the eight unit gates in ``glc_top``, the push engine's
gate in ``glc_push``, the four entry bank gates of each tracker, the four
directory bank gates and the gates of the line buffers, the push buffer, the
router input buffers and the replay buffers. It reaches nothing else, so the
enables, the ``UNITn_EN`` counters and ``PM_STATUS`` are the same as with the
input low. The ports must be the same cycle for cycle as well, so no register
may rely on its gate to hold, and no register of a gated unit may change on
an edge on which the unit has no work. A gated unit is idle and has no
arrival, so most registers keep their value on an extra edge, a gated RAM
sees its own enables low, and a tracker entry that is not busy is rewritten
in full when it is allocated. The push engine's cycle count, input registers
and deadline compares run on the free clock, so they are the same either
way. Registers that would otherwise move take a condition of work: the
link's standby probe waits for ``pm_link_en``, the directory's victim LFSR
steps only with ``pm_dir_en``, the tracker timeouts' tick counters, entry
ages and the RT's timeout scan move only while the tracker holds an entry,
and the HT line buffer's write priority (``msg_first_reg``) alternates only
while a message write is staged.

The instance is idle once the SP, RT, HT, directory, message layer, router
and every enabled link have reported idle, and the push engine has had no
push due (``push_busy`` low), for ``PM_IDLE`` cycles (128 by default). Lines
that wait in the push engine for their deadline do not count, so every link
can go to standby with pushes still armed.

The standby policy is a level per link, ``pm_link_stby_allow``. It is high
for every link while the instance is idle, and for one link once that link
alone has been idle (``link_idle``) for ``PM_LINK_IDLE`` cycles (512 by
default, 0 turns it off), so a link that carries nothing can sleep while the
rest of the instance works. ``PM_CFG.STBY_EN`` = 0 holds every allow low.
The link decides itself when to send its standby request, after its own
standby idle timer (``STBY_IDLE``), which runs whatever its allow. While its
allow is low it neither asks for standby nor agrees to its partner's request.
A link already in standby is woken by traffic, not by its allow falling. With
the defaults a link asks for standby once both its 256 idle cycles and the
instance's 128 have passed, and sleeps a handshake of about two PHY latencies
later. The other gates close 16 cycles after their unit went idle.

Quiesce stops ``s_req`` and ``s_snp`` at the SP and keeps serving remote
requests and snoops. It reaches the SP and the push engine as ``pm_quiesce``,
in the cycle after ``CTRL.QUIESCE`` is set, and the push engine drops every
armed push and holds push issue until release, so that no push starts traffic
during a table change. The SP takes ``pm_quiesce`` into the register behind
``s_req_ready`` and ``s_snp_ready``, so it can still accept a request and a
consult in the first cycle of ``pm_quiesce`` and accepts neither from the
second cycle on. The power manager therefore looks at the idle outputs only
from that second cycle on, when such a request is already in the SP.
``pm_quiesced`` is set once the SP, both trackers, the message layer, the
router, every enabled link and the push engine are idle, at the earliest three
cycles after ``CTRL.QUIESCE`` is set. After the release, ``pm_quiesced`` falls
in the next cycle and the readies can rise one cycle later. From then on the
links are not watched, and the flag stays set until quiesce is released or one
of the other units goes busy, which only a message still in flight toward the
instance can cause. Link init, acks, credits and standby commands carry no
messages, so the flag may rise while the links still train after reset, and a
broken link does not hold it low until its init fails. Firmware sets quiesce
on every instance of the plane before it polls any of them. Route tables can
be written only while quiesced.

The registers ``UNITn_EN`` count the cycles in which enable ``n`` is high (for
a tracker bank, the cycles in which the bank enable and its tracker's enable
were both high in the cycle before), ``LINKn_STANDBY`` the cycles in which
link ``n`` reports standby, and ``PM_STATUS`` shows the registered idle bits,
instance idle, links in standby and the gates that are closed.

A bound checker (``glc_pm_gate_sva``) asserts, from its own list of every
valid and done strobe that enters each unit, that no transfer reaches a unit
whose enable is low, that a busy unit's enable is high, that every gate is
open in reset, and that a link gate closes only in standby or while the link
is disabled.

Tracker entry banks
~~~~~~~~~~~~~~~~~~~

The entries of the HT and of the RT are clocked in four banks each, under
their unit's gate. Clock bank ``b`` holds the entries whose index has ``b``
in its top two bits, entries 64b to 64b+63 at full size and 16b to 16b+15 at
layout size. These are not the line buffer banks, which are chosen by the
index's low two bits, so the entries of one clock bank spread their line
buffer traffic over all four RAM banks. The HT entry index is the tag of the
entry's ``m_req`` requests, and the RT entry index is the ``s_req`` tag.

A bank's gate clocks these registers of the bank's entries:

* HT: every register of the entry (``glc_ht_entry``): the transaction, its
  place in the line queue, the pending work, the directory way and the age.
* RT: the entry table's registers (state, opcode, line address, next entry,
  aux tag, response opcode, the per-entry flags and the push buffer slot) and
  the entry's age in the timeout.

The rest of each tracker stays on the unit clock: the pickers, the
reservation and pool counts, the CreditGrant holds, the schedulers, the
inbound and outbound registers, the line and push buffers and the timeout's
tick counter, scan and report bits.

An entry is busy while it holds a transaction (HT: ``e_valid``, RT: state
not idle). Apart from the write that allocates it, every write into an entry
is addressed to a busy entry: a directory response, a message, response or
data write for it, a send or acceptance strobe, a queue link, promotion or
free. An event that names an idle entry is dropped before the entries, and
logged where the error table says so. The HT's timeout tick reaches every
entry, but only a busy entry's age advances, and allocation clears it.
So a bank enable only has to cover the bank's busy cycles and its
allocations.

Both trackers drive their bank gates through ``glc_bank_gate``, which holds
the busy register, forms the enables and instances the gates. The HT
registers, in every cycle, whether the bank will need the next edge: an entry
of the bank is valid, or an allocation into the bank is written in this cycle
or was chosen in this cycle. The allocation stage chooses an entry in one
cycle and writes it in the next, so the register is already high when the
entry is written. The RT writes a new entry in the cycle in which the socket
port's request register offers it, so its enable adds that arrival, decoded
from the tag in that register. For bank ``b`` in cycle ``t``:

======  ================================================================
Unit    Bank enable
======  ================================================================
HT      ``!rst_n`` or, in ``t-1``, ``!PM_CFG.GATE_EN`` out of reset, an
        entry of the bank valid, an allocation into the bank written, or an
        allocation into the bank chosen
RT      ``!rst_n`` or, in ``t-1``, ``!PM_CFG.GATE_EN`` out of reset, an
        entry of the bank active or a request written into the bank, or,
        in ``t``, ``sp_rt_req_valid`` with ``sp_rt_req_tag`` in the bank
======  ================================================================

So a bank enable rises at the latest in the cycle in which the first
transaction is written into the bank. If the bank's last busy entry is
freed at the end of cycle ``t``, the enable is still high in ``t+1`` and low
from ``t+2``, unless a new allocation into the bank is on its way. A request
that waits at the RT's input (its tag's entry still busy, a push decision,
quiesce) keeps its bank open while it waits. Both enables come from a
register, or for the RT from a two-bit decode of the socket port's request
register, so they reach the gate in a few gates at 360 MHz and add no cycle
to any path.

The gate enable is registered in ``glc_bank_gate``, so a write of
``PM_CFG.GATE_EN`` reaches the bank enables one cycle later. It can only open
banks, and a bank that is busy is open whatever its value, so the delay never
gates a bank that is needed.

The HT's free entries come from four pickers, one for each group of entries
that share the index's low two bits, and allocation takes the picks of the
groups in round-robin order. Each picker holds the lowest free entry of its
group (not valid, not held for a CreditGrant and not being written), chosen
when its last pick was taken. The HT therefore fills bank 0 first and moves
up a bank only once a group has no free entry left below. While fewer than
15 entries (3 at layout size) are busy or held for a CreditGrant, every
allocation goes into bank 0, because the entry being written is the only
other one that a picker skips. The reservations and the shared pool are
counts per source, not sets of entries, so any free entry serves any source and the
bank choice does not depend on them. An entry held for a CreditGrant is not
busy, and its bank can stay gated until the socket's request is allocated
into it, which opens the bank like any other allocation.

The RT cannot choose, because its entry is the socket's tag. A socket that
hands out its lowest free tag keeps the RT's upper banks gated while no more
than 64 requests (16 at layout size) are outstanding. The harness's socket
model hands out 64 tags in turn unless a scenario sets more, so at full size
its RT uses bank 0 only, while DR11 with 224 tags uses all four.

The power manager counts the bank enables as units 9 to 16. A counted enable
is high in the cycles in which the bank's clock runs, that is with both the
unit's enable and the bank's enable high. ``UNIT9_EN`` to ``UNIT12_EN``
count HT banks 0 to 3 and ``UNIT13_EN`` to ``UNIT16_EN`` RT banks 0 to 3.
The bank enables run only under the enables of their trackers (0 and 1), so
they stay out of the duty of the idle target. ``PM_STATUS.GATED`` keeps
its nine bits for the unit gates.

The harness may read these signals of each instance:

==========================  =====  ===========================================
Signal                      Width  Meaning
==========================  =====  ===========================================
``glc_top.pm_unit_en``      17     Counted enables, bit ``n`` for ``UNITn_EN``
``glc_top.ht_bank_en``      4      HT bank enables as driven into the gates
``glc_top.rt_bank_en``      4      RT bank enables as driven into the gates
``glc_top.u_ht.e_valid``    256    HT entry busy, one bit per entry (64 at
                                   layout size)
``glc_top.u_rt.active``     256    RT entry busy, one bit per entry (64 at
                                   layout size)
==========================  =====  ===========================================

The bound checkers ``glc_ht_bank_sva`` and ``glc_rt_bank_sva`` assert,
each from its own list of the strobes that address an entry, that none
reaches an entry whose bank enable is low, that a busy entry's bank enable is
high, and that every bank enable is high in reset.
