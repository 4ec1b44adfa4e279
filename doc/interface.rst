==============================
Bridge interface specification
==============================

One bridge instance sits between a socket and one plane of the cross-socket
fabric. On the socket side it talks to the socket's caches and on-die home
through eight valid/ready channels. On the plane side it drives three
point-to-point links, one per cube dimension, through a PHY. Firmware reaches
it over APB4. This document says what can be seen at those ports, so that a
testbench and a reference model can be written from it without reading the
RTL. The widths and encodings below are the macros of ``glc_defines.vh``.

Plane and addresses
===================

A plane is a binary cube of dimension 1, 2 or 3, so it has 2, 4 or 8 sockets.
The socket id is the cube coordinate, and link ``k`` joins the socket whose
id differs in bit ``k``. Links ``k`` at or above the dimension are not used.
Each die carries two instances, one per plane, and each instance owns the
lines whose line-address parity equals its half strap.

The physical address is 40 bits and a line is 64 bytes. All socket-side
addresses are line addresses, physical address bits [39:6], 34 bits wide.
Two properties of a line address matter:

* The home socket is line address bits [33:31] (physical address bits
  [39:37]).
* The half is the XOR of all 34 bits of the line address.

For example, physical address ``0x60_0102_8C40`` is line address
``0x1_8004_0A31``. Its home is socket 3 and its parity is 0, so it belongs to
the instance strapped to half 0 on socket 3.

Lines whose home is this socket are called local lines, the others remote
lines.

Ports
=====

There is one clock and no parameter. Buses marked ``T`` are ``GLC_TAG_W``
(8) bits and ``A`` is ``GLC_LADDR_W`` (34) bits.

Clock, reset and straps
-----------------------

=====================  ====  =====  ==========================================
Port                   Dir   Width  Meaning
=====================  ====  =====  ==========================================
``clk``                in    1      The only clock, 360 MHz
``rst_n``              in    1      Synchronous reset, active low
``strap_socket_id``    in    3      Socket id, below ``2**strap_dim``
``strap_dim``          in    2      Cube dimension, 1 to 3 (0 is not allowed)
``strap_half``         in    1      Address half owned by this instance
``test_mode``          in    1      Holds every clock gate open, for scan test
=====================  ====  =====  ==========================================

The straps must be stable from the start of reset onward.

``test_mode`` is tied low in operation. While it is high, every clock gate
of the instance is open: the unit gates, the tracker entry bank gates, the
directory bank gates and the buffer gates, whatever the power manager and
the trackers ask for. Nothing else changes. The ports behave exactly as
with the input low, cycle for cycle, and the enable counters (``UNIT0_EN``
to ``UNIT16_EN``) still count the enables that the power manager and the
trackers drive, so the duty figures are the same. The input may change in
any cycle, because each gate latches its enable while the clock is low.

Socket port, socket to bridge
-----------------------------

=====================  ====  =====  ==========================================
Port                   Dir   Width  Meaning
=====================  ====  =====  ==========================================
``s_req_valid``        in    1      Request for a remote line
``s_req_ready``        out   1
``s_req_op``           in    2      Opcode, see `Socket opcodes`_
``s_req_addr``         in    A      Line address
``s_req_tag``          in    T      Requester tag
``s_snp_valid``        in    1      Consult from the on-die home
``s_snp_ready``        out   1
``s_snp_op``           in    1      Consult kind
``s_snp_addr``         in    A      Line address
``s_snp_tag``          in    T      Consult tag
``s_rsp_valid``        in    1      Answer to ``m_snp`` or ``m_req``
``s_rsp_ready``        out   1
``s_rsp_op``           in    3      Response opcode
``s_rsp_tag``          in    T      Tag of the ``m_snp`` or ``m_req``
``s_datK_valid``       in    1      Data lane ``K`` (0 or 1)
``s_datK_ready``       out   1
``s_datK_kind``        in    2      Data kind
``s_datK_tag``         in    T      Tag of the owning transaction
``s_datK_beat``        in    1      0 for the low half of the line, 1 for
                                    the high half
``s_datK_data``        in    256    Beat data
=====================  ====  =====  ==========================================

Socket port, bridge to socket
-----------------------------

=====================  ====  =====  ==========================================
Port                   Dir   Width  Meaning
=====================  ====  =====  ==========================================
``m_req_valid``        out   1      Memory request for a local line
``m_req_ready``        in    1
``m_req_op``           out   2      Opcode
``m_req_addr``         out   A      Line address
``m_req_tag``          out   T      Home tracker entry
``m_snp_valid``        out   1      Snoop of a remote line
``m_snp_ready``        in    1
``m_snp_op``           out   1      Snoop kind
``m_snp_addr``         out   A      Line address
``m_snp_tag``          out   T      Snoop slot
``m_rsp_valid``        out   1      Completion of ``s_req`` or ``s_snp``
``m_rsp_ready``        in    1
``m_rsp_op``           out   3      Completion opcode
``m_rsp_tag``          out   T      Tag of the ``s_req`` or ``s_snp``
``m_datK_valid``       out   1      Data lane ``K`` (0 or 1)
``m_datK_ready``       in    1
``m_datK_kind``        out   2      Data kind
``m_datK_tag``         out   T      Tag of the owning transaction
``m_datK_beat``        out   1      0 for the low half, 1 for the high half
``m_datK_data``        out   256    Beat data
=====================  ====  =====  ==========================================

A beat carries 32 bytes of the line. Beat 0 holds bytes 0 to 31 and beat 1
bytes 32 to 63, with byte ``i`` of the beat in ``data[8i+7:8i]``.

PHY ports
---------

Each bus is three bits wide, or three flits wide, with link ``k`` in bit
``k`` or in bits ``[k*384 +: 384]``. Every PHY input, ``phy_awake`` and
``phy_wake_in`` included, is synchronous to ``clk``.

=====================  ====  =====  ==========================================
Port                   Dir   Width  Meaning
=====================  ====  =====  ==========================================
``phy_tx_valid``       out   3      A flit is sent this cycle
``phy_tx_flit``        out   1152   Transmit flits
``phy_rx_valid``       in    3      A flit is received this cycle
``phy_rx_flit``        in    1152   Receive flits
``phy_sleep``          out   3      Asks the PHY to sleep
``phy_awake``          in    3      The PHY is awake
``phy_wake_out``       out   3      Out-of-band wake, to the partner's
                                    ``phy_wake_in``
``phy_wake_in``        in    3      Out-of-band wake from the partner,
                                    brought into ``clk`` by the PHY
=====================  ====  =====  ==========================================

``phy_tx_valid`` is high in every cycle in which the link is enabled and not
down, ``phy_sleep`` is low and ``phy_awake`` was high two cycles before,
including the cycles of link init. The link registers ``phy_awake``, so it
may still send an idle flit in the cycle after ``phy_awake`` falls, which
the PHY drops. The power signals are described in section "Standby and
wake" below.

Registers and interrupt
-----------------------

=====================  ====  =====  ==========================================
Port                   Dir   Width  Meaning
=====================  ====  =====  ==========================================
``s_apb_psel``         in    1      APB4 slave
``s_apb_penable``      in    1
``s_apb_pwrite``       in    1
``s_apb_paddr``        in    12     Byte address
``s_apb_pwdata``       in    32
``s_apb_pstrb``        in    4
``s_apb_pprot``        in    3      Ignored
``s_apb_prdata``       out   32
``s_apb_pready``       out   1
``s_apb_pslverr``      out   1
``irq``                out   1      Level interrupt
=====================  ====  =====  ==========================================

Socket port
===========

Every channel is valid/ready. A transfer happens in a cycle in which both are
high. The sender holds its payload stable while valid is high and ready is
low, and never waits for ready before raising valid.

The socket sends requests for remote lines of this half on ``s_req``, and its
on-die home consults the bridge on ``s_snp`` about local lines of this half.
The bridge sends requests to the on-die home on ``m_req`` on behalf of
remote requesters, and snoops the socket's caches on ``m_snp`` for remote
lines that the socket holds.

Socket opcodes
--------------

``s_req_op``:

=====  ==============  ======================================================
Value  Name            Meaning
=====  ==============  ======================================================
0      ``RD_SHARED``   Read a shared copy
1      ``RD_OWN``      Read an owned (M) copy
2      ``UPGRADE``     Turn the socket's S copy into M
3      ``WRITE_BACK``  Write back an M copy, two ``WB`` data beats follow
=====  ==============  ======================================================

``s_snp_op``:

=====  ===================  =================================================
Value  Name                 Meaning
=====  ===================  =================================================
0      ``CONSULT_SHARED``   A local read. A remote owner must be downgraded
                            to S.
1      ``CONSULT_OWN``      A local write. Every remote copy must go.
=====  ===================  =================================================

``s_rsp_op``:

=====  ==================  ==================================================
Value  Name                Meaning
=====  ==================  ==================================================
0      ``SNP_I``           Snoop done, the socket now holds no copy
1      ``SNP_S``           Snoop done, the socket keeps an S copy
2      ``SNP_I_DATA``      As ``SNP_I``, with two ``SNP`` beats of dirty data
3      ``SNP_S_DATA``      As ``SNP_S``, with two ``SNP`` beats of dirty data
4      ``MEM_WR_DONE``     The ``m_req`` write is in memory
5      ``MEM_RD_DONE``     The ``m_req`` read is done, two ``MEM`` beats
6, 7   reserved            Never sent
=====  ==================  ==================================================

``s_datK_kind``:

=====  ========  ===========================================================
Value  Name      Carries
=====  ========  ===========================================================
0      ``WB``    WriteBack data, tag of the ``s_req``
1      ``SNP``   Snoop data, tag of the ``m_snp``
2      ``MEM``   Read data for an ``m_req``, tag of the ``m_req``
3      reserved  Never sent
=====  ========  ===========================================================

``m_req_op``:

=====  ==============  ======================================================
Value  Name            Meaning
=====  ==============  ======================================================
0      ``RD_SHARED``   Return the current line and leave local copies at most
                       S
1      ``RD_OWN``      Return the current line and invalidate every local
                       copy
2      ``WR``          Write the two ``MEM_WR`` beats to memory
3      reserved        Never sent
=====  ==============  ======================================================

``m_snp_op``:

=====  ==========  ==========================================================
Value  Name        Meaning
=====  ==========  ==========================================================
0      ``SHARED``  Keep at most an S copy. Answer ``SNP_S`` or ``SNP_I``,
                   with data if the copy was dirty.
1      ``INV``     Keep no copy. Answer ``SNP_I`` or ``SNP_I_DATA``.
=====  ==========  ==========================================================

``m_rsp_op``:

=====  ===================  ================================================
Value  Name                 Meaning
=====  ===================  ================================================
0      ``GRANT_S``          ``s_req`` granted in S, two ``RD`` beats
1      ``GRANT_M``          ``s_req`` granted in M, two ``RD`` beats
2      ``UPGRADE_DONE``     Upgrade granted in M without data
3      ``WB_DONE``          WriteBack done
4      ``REQ_ERROR``        ``s_req`` refused, see `Errors`_
5      ``CONSULT_DONE``     Consult done, no data
6      ``CONSULT_DATA``     Consult done, two ``CONSULT`` beats of dirty data
                            recovered from a remote owner
7      ``CONSULT_ERROR``    Consult refused, see `Errors`_
=====  ===================  ================================================

``m_datK_kind``:

=====  ============  =======================================================
Value  Name          Carries
=====  ============  =======================================================
0      ``RD``        Read data for an ``s_req``, tag of the ``s_req``
1      ``CONSULT``   Dirty data for a consult, tag of the ``s_snp``
2      ``MEM_WR``    Write data for an ``m_req`` ``WR``, tag of the
                     ``m_req``
3      reserved      Never sent
=====  ============  =======================================================

Transactions
------------

Every transaction is started by one transfer on a request channel and ends
with exactly one completion on the opposite side.

===============  ======================  ===================================
Started on       Completed on            Data
===============  ======================  ===================================
``s_req``        ``m_rsp``               ``GRANT_S`` and ``GRANT_M`` bring
                                         two ``m_dat`` beats of kind ``RD``.
                                         A WriteBack sends two ``s_dat``
                                         beats of kind ``WB``.
``s_snp``        ``m_rsp``               ``CONSULT_DATA`` brings two
                                         ``m_dat`` beats of kind
                                         ``CONSULT``.
``m_snp``        ``s_rsp``               The ``_DATA`` answers send two
                                         ``s_dat`` beats of kind ``SNP``.
``m_req``        ``s_rsp``               ``MEM_RD_DONE`` sends two ``s_dat``
                                         beats of kind ``MEM``. A ``WR``
                                         brings two ``m_dat`` beats of kind
                                         ``MEM_WR``.
===============  ======================  ===================================

The order between a completion and its data beats is free, and so is the
order between a WriteBack or ``WR`` request and its data beats. Neither side
may make one of them wait for the acceptance of another. A transaction takes
effect at the socket when its completion and all its data beats have been
accepted.

The grants for each ``s_req`` opcode are:

==============  ===========================================================
Request         Completion
==============  ===========================================================
``RD_SHARED``   ``GRANT_S`` with data
``RD_OWN``      ``GRANT_M`` with data
``UPGRADE``     ``UPGRADE_DONE``, or ``GRANT_M`` with data when the socket's
                copy may have been lost on the way (see `Where requests
                meet`_)
``WRITE_BACK``  ``WB_DONE``
any             ``REQ_ERROR`` without data
==============  ===========================================================

Remote grants are S or M, never E. A socket that holds a remote line in M must
write it back before it drops it. S copies may be dropped silently, because the
bridge's presence vector only has to cover the real holders.

A consult's result means that the remote copies are now as the consult asked.
After ``CONSULT_SHARED`` remote sharers may remain, and ``CONSULT_DONE`` does
not say whether any do, so the on-die home must grant the local reader S,
never E. A later local write then consults again with ``CONSULT_OWN``. Data
that comes with ``CONSULT_DATA`` is the newest copy of the line and is dirty
with respect to memory.

Tags
----

=================  ===========  ================  ==============================
Tag                Chosen by    Range             Free for reuse when
=================  ===========  ================  ==============================
``s_req_tag``      socket       0 to 255 (0 to    its ``m_rsp`` and both ``RD``
                                63 at layout      beats are accepted, and for a
                                size)             WriteBack both ``WB`` beats
``s_snp_tag``      on-die home  0 to 255          its ``m_rsp`` and both
                                                  ``CONSULT`` beats are accepted
``m_req_tag``      bridge       0 to 255 (0 to    its ``s_rsp`` and both ``MEM``
                                63 at layout      beats are accepted
                                size)
``m_snp_tag``      bridge       0 to 31           its ``s_rsp`` and both
                                                  ``SNP`` beats are accepted
=================  ===========  ================  ==============================

An ``s_req`` tag is the index of a requester tracker entry, so the socket must
keep every tag of its outstanding requests distinct and inside the range. The
tracker's entries are clocked in banks by the tag's top two bits, so a socket
that hands out its lowest free tag keeps the upper banks gated under light
load. Any order of tags is correct. A tag in use or out of range is a protocol
violation of the socket and its outcome is not defined. The same holds for a
consult tag in use. Data beats are told apart by kind first, so an ``RD`` beat
and a ``MEM_WR`` beat may carry the same tag value.

Transaction rules
-----------------

These rules bind both sides.

* Every ``s_req`` gets exactly one ``m_rsp``. ``GRANT_S`` and ``GRANT_M`` come
  with two ``m_dat`` beats of kind ``RD`` with the same tag, and a WriteBack
  brings two ``s_dat`` beats of kind ``WB`` with its tag.
* Every ``m_snp`` gets exactly one ``s_rsp`` of the ``SNP_*`` group. The
  ``_DATA`` forms add two ``s_dat`` beats of kind ``SNP``.
* Every ``m_req`` gets exactly one ``s_rsp``, ``MEM_RD_DONE`` with two
  ``s_dat`` beats of kind ``MEM`` for a read, ``MEM_WR_DONE`` for a write.
  A ``WR`` sends its two beats on ``m_dat`` with kind ``MEM_WR``.
* Every ``s_snp`` gets exactly one ``m_rsp``: ``CONSULT_DONE``,
  ``CONSULT_DATA`` with two ``m_dat`` beats of kind ``CONSULT``, or
  ``CONSULT_ERROR``.
* The two beats of a line are consecutive transfers on one lane, beat 0 first.
  No other beat is sent on that lane between them, although cycles without a
  transfer may come between them. A line is never split across the lanes.

Socket rules
------------

The socket and its on-die home must keep six rules. The bridge relies on them
to avoid deadlock and to keep ownership single.

1. ``m_rsp`` and both ``m_dat`` lanes are accepted without waiting for any
   other transfer on any channel.
2. Every ``m_snp`` is answered, and every ``m_req`` completed, without waiting
   for any ``s_req`` or ``s_snp`` that the socket has outstanding at the
   bridge. This is what keeps a consult from deadlocking against a remote
   request on the same line, where the bridge waits on ``m_req`` for line X
   while the on-die home waits on a consult for X. Until the bridge accepts
   a WriteBack on ``s_req``, the socket still holds the line in M and
   answers a snoop of it with data, because the bridge cannot see a
   WriteBack that it has not accepted.
3. The on-die home never consults the bridge about a line while it is serving
   an ``m_req`` for that line.
4. A line counts as received when its last data beat has been accepted. The
   bridge sends the home's CompAck only after that, so a later snoop always
   finds the line installed.
5. The on-die home consults the bridge on every local read miss and every local
   ownership request (S to M included) for a line of this half, because only
   the bridge knows the remote copies.
6. Messages about one line take effect at the socket in the order in which the
   socket accepts them, whatever their channels. In particular the on-die
   home applies an accepted consult result before it serves an ``m_req``
   accepted after it.

The bridge keeps its side of rule 6. While an earlier completion, data beat or
snoop about a line is not yet accepted, it presents nothing further about that
line toward the socket. A message counts from the cycle in which the bridge
queues it for its channel, whether it is presented or still waits behind
another message of that channel. The completion and the data beats of one
transaction count as one message here, so they may be presented together.
This wait is bounded by rules 1 and 2.

The ``WB`` beats of a WriteBack may arrive while its ``s_req`` still waits on
``s_req_ready`` because the tag is in use at the bridge. If the tag is held
only for a read that a push has served, the bridge takes the beats at once and
keeps them for the WriteBack. Otherwise a ``WB`` beat whose tag is still in
use waits on ``s_datK_ready`` until the bridge frees the tag, which depends
on no home's answer and on no further socket transfer.

Two data lanes
--------------

Each direction has two independent 256-bit data lanes, ``dat0`` and ``dat1``.
This is a departure from the socket interface that the customer specified,
which has one data channel each way. One lane carries at most half a line a
cycle, and that caps the links near 67% busy against the throughput target of
85%. At 85% on all-to-all one-hop reads every socket moves 0.64 lines a cycle
each way, which is 1.28 beats a cycle, so one lane is not enough and two are.

Either lane may carry any line, and the choice of lane is free on both
sides. The lanes are independent, and there is no order between lines on
different lanes. Note that socket rule 1 covers both ``m_dat`` lanes, so a
socket cannot leave one of them unserved.

Push at the consumer
--------------------

A home may push a line to a socket that is likely to read it next. The
pushed copy is shared and goes into the consumer bridge's push buffer of 64
lines, not to the socket, so push adds nothing to the socket's ports. What
the socket sees is:

* A ``RD_SHARED`` of a line in the push buffer completes with ``GRANT_S`` and
  two ``RD`` beats of the pushed data, without any link traffic.
* An ``UPGRADE`` of a line in the push buffer completes with ``GRANT_M`` and
  two ``RD`` beats, as described under `Where requests meet`_.
* ``m_snp`` comes for a pushed line only if the socket has read it. A line
  that the socket never read is answered by the bridge alone.
* When a push arrives while the socket's own ``RD_SHARED`` of that line is
  outstanding, the read completes from the push. Its tag stays in use at the
  bridge until the home has also answered the read, so a new ``s_req`` with
  that tag waits on ``s_req_ready`` until then.

The consumer treats a PushData as follows, matching it against its own
requests on the line (queued ones included):

=========================================  ===================================
Own requests on the line                   Outcome
=========================================  ===================================
None                                       Kept in the push buffer, PushAck
                                           with ``KEPT``
An ``RD_SHARED`` not yet answered by the   The socket is served from the push,
home, with at most further queued          PushAck with ``KEPT`` after the
``RD_SHARED`` requests behind it           socket has accepted the completion
                                           and both beats
Anything else, for example an own          Dropped, PushAck without ``KEPT``
``RD_OWN``, ``UPGRADE`` or
``WRITE_BACK``
=========================================  ===================================

An own request counts on its line from the requester tracker's allocation
of it until the socket has accepted its completion and data beats. The
allocation follows the ``s_req`` transfer by one cycle at the earliest, and
later when requests ahead of it are still waiting or, for a WriteBack, until
both ``WB`` beats are in. A push decided before the allocation meets the line
as if the request had not been made. A WriteBack still counts after the
home's WbAck, until the socket accepts ``WB_DONE``.

A push that serves an outstanding read does not enter the push buffer. A
later request for the line therefore finds no pushed line (an Upgrade, for
example, goes to the home as Upgrade and completes with ``UPGRADE_DONE`` on
CompUpgrade, because the socket holds the line from the read), and a SnpInv
of the line is answered with ``PUSHED`` clear.

A push is also dropped when every buffer slot holds a line that a socket
read is still taking. A kept push takes the slot that holds its own line if
there is one, else a free slot, else a slot whose line the socket has
already read, else any slot. A line leaves the buffer when it is replaced,
when a SnpInv invalidates it, when an own ``RD_OWN``, ``WRITE_BACK`` or
``UPGRADE`` of the line is accepted (the Upgrade takes the data with it), or
at reset. A read hit leaves the line in the buffer, marked as read.

The registers count pushes at the consumer. ``PUSH_USED`` counts a pushed
line read by the socket for the first time, whether from the buffer, by an
Upgrade that takes it, or by serving an outstanding read. ``PUSH_UNREAD``
counts a pushed line that leaves the consumer without having been read,
whether replaced, invalidated, dropped by an own request, or dropped on
arrival. Summed over the instances of a plane, the pushes issued equal used
plus unread plus the unread lines still in push buffers.

Where requests meet
===================

This section gives the outcome wherever two requests can meet on one line or
one resource, or says that the order is free. The home tracker of the line's
home instance is the only ordering point for a line once a remote socket is
involved.

Two sockets on one line
   Requests from different sockets for one line are served one at a time in
   the order in which they pass the home tracker's allocation stage. A request
   that finds the line busy joins that line's queue. Each transaction holds
   the line until its CompAck (or PushAck), until its last snoop answer and
   memory write for a write-back or back-invalidation, or until the socket
   accepts a consult's result. As a result a home never has two snoops for one
   line outstanding at one socket, and no snoop overtakes a grant.

One socket, two requests on one line
   The requester tracker keeps at most one transaction per line. A second
   ``s_req`` for a line that already has one outstanding is accepted and waits
   in the tracker until the first completes.

A consult against a remote request
   Whichever of the two the home tracker allocates first is served first, and
   the other waits in the line's queue. Socket rules 2, 3 and 6 keep this free
   of deadlock. For example, a remote RdOwn allocated first sends ``m_req``
   ``RD_OWN`` for line X, which the on-die home must serve even though its own
   consult for X is waiting. The consult is then answered after the RdOwn's
   CompAck, and it finds the remote owner in the directory.

A snoop against the requester's own request
   The requester tracker answers a home snoop through ``m_snp`` without waiting
   for its own outstanding request on that line, which the home has ordered
   after the snoop. It waits only until data that it is delivering to the
   socket for that line has been accepted, so the snoop finds the line
   installed. The socket answers with its current state (rule 2).

A snoop against a write-back
   If the requester tracker still holds the data of a WriteBack for the
   snooped line, it answers SnpRspData from that copy without snooping the
   socket. If the socket answers a snoop without data while a WriteBack of
   that line has meanwhile been accepted, the bridge still answers SnpRspData
   from the write-back copy. In both cases the home then treats the WriteBack
   as stale, drops its data and answers WbAck, and the socket sees
   ``WB_DONE`` as usual.

An Upgrade whose copy was invalidated
   A socket that holds a line in S may send an Upgrade of it while a SnpInv of
   the line is on its way to it, still inside the bridge or offered on
   ``m_snp``. Once the socket takes the SnpInv its copy is gone, so the
   Upgrade must bring data. The bridge checks a SnpInv against its own
   requests a cycle or more after the SnpInv arrives, and it sends an
   Upgrade of the line as RdOwn in three cases: it has not yet sent the
   Upgrade to the home at that check, it takes the Upgrade on ``s_req``
   between the SnpInv's arrival and the socket's answer, or the Upgrade was
   already offered on ``s_req`` and not taken in the cycle in which the
   socket took the SnpInv. The last case covers an Upgrade that waits on
   ``s_req_ready`` for its tag until after the answer. An Upgrade that
   reaches the home while its requester is not in the presence vector gets
   DataM. In both
   cases the socket sees ``GRANT_M`` with two ``RD`` beats of the line's
   newest data instead of ``UPGRADE_DONE``.
   For example, socket 1 holds X in S after a read that a push served, and
   the home's SnpInv of X for a local write waits on ``m_snp`` while socket 1
   sends ``UPGRADE`` of X and then takes the SnpInv. The Upgrade leaves as
   RdOwn, and its ``GRANT_M`` carries the local write, although the home's
   later DataS for the served read lists socket 1 as a sharer again.

Retry and CreditGrant
   A remote request that finds neither a reserved entry of its source nor a
   free shared entry gets Retry, and the home adds one to that source's owed
   count. Whenever an entry frees while some owed count is above zero, the
   home reserves it for one owed source, chosen round-robin among the sources
   with a count above zero, sends that source CreditGrant and lowers its
   count. Each CreditGrant makes the requester resend its oldest retried
   request. The held entry goes to the next request of that source that the
   home takes, whatever its line. This is normally the resend, which then
   allocates. If the home takes another request of the same source first (one
   that was already on its way when the Retry was decided), that request takes
   the entry, and the resend gets Retry again and is owed a new CreditGrant.
   The socket sees only a longer wait. An entry is held for its source from
   the cycle in which its CreditGrant leaves the home at the latest, until a
   request of that source takes it. A request never gets Retry while an
   entry is held for its source. In the cycle or two in which a held entry is
   not yet offered to the allocation stage, the request waits at the home
   instead. Consults are never retried. They are held back on ``s_snp``
   instead, and the home socket's own reserve serves only its consults, so it
   is never handed out with CreditGrant. A consult that finds no room takes
   part in the round-robin of freed entries as the home socket's turn, and the
   entry is held for it without a message.

A full directory set
   A request whose directory set has every way held by an active home tracker
   transaction waits until one of them ends.

Router arbitration
   Where flits from several inputs or VCs compete for one output, the oldest
   local arrival goes first, and ties are broken round-robin. The order
   between packets on different VCs is free, and so is the order of messages
   that travel between different pairs of sockets.

Data lanes
   The order between lines on different data lanes is free in both
   directions, within the bridge's rule 6 and the socket's rule 6.

A CRC error on the second flit of a data packet
   The receiver drops the flit and every later payload flit, and the packet is
   replayed from that flit. Packets on other VCs may go ahead in the meantime.
   The socket sees only a longer wait.

A push against a demand read
   A push is a home tracker transaction on the line like any other, so it and
   the consumer's read are served in allocation order. When the push reaches
   the head of the line's queue it re-reads the directory, and it is
   cancelled if the writer no longer owns the line, or if the consumer
   already holds the line or is queued on it. If the consumer's own RdShared
   is outstanding when PushData arrives, the consumer serves the socket from
   the push with ``GRANT_S``, answers PushAck with ``KEPT`` after the socket
   has accepted the completion and both beats, and later acknowledges the
   DataS with CompAck without delivering it a second time.

A push to a consumer with its own RdOwn, Upgrade or WriteBack outstanding
   The consumer drops the push and answers PushAck without ``KEPT``, which
   clears the consumer's presence bit before the push releases the line. The
   socket sees its own request complete as usual.

A push-buffer hit against a snoop
   A read served from the push buffer counts as a requester transaction on
   the line until the socket accepts its completion and both beats, so a
   SnpInv for that line waits until then and the socket then receives
   ``m_snp``. The same holds for a read served by a push that met it. A read
   that reaches the bridge in the cycle in which a SnpInv of its line is
   handled does not use the buffer and goes to the home.

A read or write against a pushed line
   A RdShared with no other own request on the line is served from the
   buffer. A RdShared queued behind another own request on the line goes to
   the home as usual. A RdOwn or WriteBack drops the pushed line and goes to
   the home. An Upgrade that finds the line and no other own request on it
   takes the pushed data and goes to the home as Upgrade. CompUpgrade then
   completes it with ``GRANT_M`` and the pushed data, because the socket's
   own copy may have been invalidated before the push was made, and DataM
   completes it with ``GRANT_M`` and DataM's data. An Upgrade queued behind
   another own request on a pushed line drops the line and is sent as RdOwn.

Link
====

Every link carries 384-bit flits, one per cycle each way while it is up and
awake. A flit holds the router's 320 bits (payload and header) and two fields
that belong to the link hop, a 32-bit control field and a CRC.

Flit format
-----------

=========  =========  =====================================================
Bits       Field      Meaning
=========  =========  =====================================================
255:0      payload    A data beat, or zero in one-flit messages and idle
                      flits
319:256    header     Routing and message fields. In idle flits only
                      the exchange numbers of bits 263:256 (see
                      "Standby and wake"), the rest zero
351:320    control    Link control field
383:352    CRC        CRC-32 of bits 351:0
=========  =========  =====================================================

Header fields, bit positions within the header:

=======  ============  =======================================================
Bits     Field         Meaning
=======  ============  =======================================================
2:0      ``DEST``      Destination socket
5:3      ``SRC``       Source socket
7:6      ``CLASS``     0 REQ, 1 SNP, 2 RSP, 3 DAT
8        ``SET``       Route set of the VC on this hop (VC is bits 8:6,
                       ``set * 4 + class``)
10:9     ``LA_PORT``   Output port at the receiving router (3 is the local
                       port)
11       ``LA_SET``    Route set on that output
12       ``POS``       Flit position, 0 or 1 in a data packet, 0 otherwise
15:13    ``OP``        Opcode within the class
23:16    ``TAG``       Transaction tag
57:24    ``ADDR``      Line address
31:24    ``AUX``       Home tracker entry, in DataS, DataM and CompUpgrade
                       only (overlaps the low bits of ``ADDR``)
60:58    ``FLAGS``     Message flags
63:61    reserved      Zero
=======  ============  =======================================================

Opcodes within each class:

======  ===============  ===============  ===============  ================
``OP``  REQ              SNP              RSP              DAT
======  ===============  ===============  ===============  ================
0       RdShared         SnpShared        SnpRsp           DataS
1       RdOwn            SnpInv           CompAck          DataM
2       Upgrade                           PushAck          SnpRspData
3                                         CompUpgrade      WriteBack
4                                         WbAck            PushData
5                                         Retry
6                                         CreditGrant
7                                         ErrRsp
======  ===============  ===============  ===============  ================

REQ, SNP and RSP messages are one flit. DAT messages are two flits with the
same header except ``POS``, carrying beat 0 in the flit with ``POS`` 0 and
beat 1 in the other.

``TAG`` carries the sender's own entry in a message that starts a transaction
(a request, WriteBack, snoop or PushData), and the receiver's entry in a
message that answers one. DataS, DataM and CompUpgrade carry the requester's
entry in ``TAG`` and the home's entry in ``AUX``, and the CompAck that answers
them carries the home's entry in ``TAG``. CreditGrant carries zero in ``TAG``
and ``ADDR``. Every other message carries its line address in ``ADDR``.

Flags:

===  =============  =========================================================
Bit  Name           Meaning
===  =============  =========================================================
0    ``SHARED``     SnpRsp and SnpRspData: the snooped socket keeps an S copy
1    ``PUSH_USED``  SnpRsp and SnpRspData: the pushed copy had been read
2    ``PUSHED``     SnpRsp and SnpRspData: the snooped socket held a pushed
                    copy of the line, and ``PUSH_USED`` says whether it was
                    read
0    ``KEPT``       PushAck: the consumer kept the pushed line
1    ``LATE``       PushAck: the push served the consumer's own outstanding
                    ``RD_SHARED`` (set with ``KEPT``)
===  =============  =========================================================

``PUSHED`` lets the home tell an unused push (``PUSHED`` without
``PUSH_USED``) from a snoop of a socket that never had one, so that
confidence can fall on an unused push. The consumer sets ``PUSHED`` only in
the answer to a SnpInv that finds the line in its push buffer, and sets
``PUSH_USED`` with it when its socket has read the line from there. Every
other snoop answer carries both bits clear. That includes a SnpShared of a
buffered line, which leaves the line in the buffer and is answered with
``SHARED``, and a SnpInv of a pushed line that has already left the buffer
(see `Push at the consumer`_).

PushData carries the home's entry in ``TAG``. The consumer answers every
PushData with exactly one PushAck, to the home, with the same ``TAG`` and
``ADDR``. ``KEPT`` is set when the consumer kept the line in its push buffer
or served its own outstanding read with it, and clear when it dropped the
push. ``LATE`` is set, with ``KEPT``, only when the push served the
consumer's own outstanding read, which the home takes as a sign that the
consumer's push delay is too long.

Control field, bit positions within the field:

=======  ============  =====================================================
Bits     Field         Meaning
=======  ============  =====================================================
1:0      ``KIND``      0 idle, 1 payload, 2 and 3 reserved and never sent
4:2      ``CMD``       Link command, see below
12:5     ``SEQ``       Sequence number of a payload flit. An idle flit
                       carries the number the sender's next payload flit
                       will take, new or replayed
20:13    ``ACK``       Sequence number of the last payload flit received good
                       and in order
23:21    ``CRD_VC``    VC whose credit count this flit carries
31:24    ``CRD_CNT``   Flits freed on ``CRD_VC`` in the sender's input buffer
                       since reset, modulo 256
=======  ============  =====================================================

Link commands:

=====  ==============  =====================================================
Value  Name            Meaning
=====  ==============  =====================================================
0      ``NONE``
1      ``REPLAY``      Resend from the flit after ``ACK``
2      ``STBY_REQ``    Standby request
3      ``STBY_ACK``    Standby accepted
4      ``STBY_NAK``    Standby refused
5      ``AWAKE``       Answer to a wake
6      ``INIT``        Link init
7      ``INIT_ACK``    Link init answer
=====  ==============  =====================================================

Commands ride only in idle flits, and a payload flit always carries
``NONE``. A side that owes a command sends an idle flit for it at the next
chance, holding back new payload flits for that cycle.

CRC
---

The CRC is the standard CRC-32 of zlib's ``crc32`` function, computed over the
44 bytes of flit bits 351:0, where byte ``i`` is bits ``[8i+7:8i]`` and
bytes are taken from ``i = 0`` upward. The resulting 32-bit value is stored as
an integer in bits 383:352, its least significant bit in bit 352. A PHY model
can therefore check a flit with ``zlib.crc32(flit_bytes[0:44])`` and compare
it with ``int.from_bytes(flit_bytes[44:48], "little")``, taking the flit as
48 little-endian bytes.

Worked example
--------------

In a plane of four sockets, socket 2 reads line ``0x1_8004_0A31`` (home
socket 3, half 0). Its RdShared leaves on link 0, because 2 and 3 differ in bit
0. Socket 3 is the destination, so the lookahead names its local port. The
flit looks like this on the wire:

=============  ===========================================================
Field          Value
=============  ===========================================================
payload        0
``DEST``       3
``SRC``        2
``CLASS``      0 (REQ), ``SET`` 0
``LA_PORT``    3, ``LA_SET`` 0
``POS``        0
``OP``         0 (RdShared)
``TAG``        5 (requester entry)
``ADDR``       ``0x1_8004_0A31``
header         ``0x0180_040A_3105_0613``
``KIND``       1 (payload), ``CMD`` 0
``SEQ``        ``0x10``
``ACK``        ``0x07``
``CRD_VC``     2, ``CRD_CNT`` ``0x25``
control        ``0x2540_E201``
=============  ===========================================================

Bytes 0 to 31 are zero, bytes 32 to 39 are ``13 06 05 31 0A 04 80 01`` and
bytes 40 to 43 are ``01 E2 40 25``. zlib's ``crc32`` of these 44 bytes is
``0x208C_71DC``, so bytes 44 to 47 are ``DC 71 8C 20``, and flit bits 383:256
read ``0x208C_71DC_2540_E201_0180_040A_3105_0613``. An idle flit with ``ACK``
``0x11``, ``CRD_VC`` 3 and ``CRD_CNT`` ``0x40`` has the control field
``0x4062_2000`` and the CRC ``0x9A7E_6849``.

Init
----

After reset every enabled link that is not marked failed trains, with
``phy_tx_valid`` high and an idle flit in every cycle.

1. A training side sends ``INIT`` in its idle flits.
2. Any side, training or up, that receives a good ``INIT`` answers with one
   idle flit carrying ``INIT_ACK``. ``INIT_ACK`` itself is never answered.
3. A training side is up once it receives a good ``INIT_ACK``.

If the answer to an ``INIT`` is lost, the next ``INIT`` is answered again, so
the loss of any one flit only delays init. Until the first good ``INIT`` or
``INIT_ACK`` arrives after reset, the receiver ignores every other flit, so
stale flits still in the PHY do no harm. After init from reset the first
payload flit is sequence 0, ``ACK`` reads 255 until a payload flit has been
received, and every cumulative credit count starts at 0.

Training that has not finished within the replay timeout starts again, and
after as many further tries as the replay limit the link gives up. After
reset this is an init failure (error 9), and the link stays down until
firmware clears its ``LINK_EN`` bit and sets it again, which trains it once
more.

Normal operation
----------------

* In every cycle the transmitter sends a payload flit if the router has one,
  and otherwise an idle flit. Both kinds carry the current ``ACK`` and one
  VC's cumulative credit count, with the VC advancing by one in every flit
  sent, so a lost flit loses no credit. No flit is sent while ``phy_sleep``
  is high, and a count that changes in standby wakes the link.
* Only payload flits take sequence numbers, which count up by one modulo 256,
  and only they take a place in the 128-flit replay buffer. A flit leaves the
  replay buffer when an ``ACK`` at or beyond its sequence number arrives.
* The receiver takes ``ACK``, credit and command fields from every flit with a
  good CRC, even from a payload flit that it drops as out of order.
* Credits count flits freed in the receiving router's input buffer. A sender
  starts a packet on a VC only when the whole packet fits, either in that
  VC's 2 reserved places or in the shared part of the 128-flit buffer.

Replay
------

Replay is go-back-N.

* The receiver drops a flit with a bad CRC and every later payload flit until
  the expected sequence number arrives good.
* A good flit of either kind whose ``SEQ`` is 1 to 127 ahead of the expected
  number, modulo 256, opens a gap. Because idle flits carry the transmitter's
  next sequence number, the loss of the last flit of a burst shows up in the
  first idle flit after it, and the receiver asks for replay at once instead
  of leaving it to the replay timer.
* It asks for replay once per gap, with ``REPLAY`` in one flit, and asks
  again only after the gap has closed and a new one opened.
* The transmitter replays from the flit after the received ``ACK`` when it
  receives ``REPLAY``, and from its oldest unacknowledged flit when no ``ACK``
  has advanced for the replay timeout while flits are unacknowledged. The
  timer covers a lost ``REPLAY``.
* While the replay buffer is full or a replay is running, the router sends
  nothing toward that link.

Replay limit, retrain and link down
-----------------------------------

The transmitter counts the replays it starts without ``ACK`` progress. The
count clears whenever ``ACK`` advances, so random bit errors never reach the
limit. A ``REPLAY`` that asks for flits from the point where the last replay
started, with no ``ACK`` progress since, has crossed that replay on the
cable. Such a ``REPLAY`` is dropped and does not count, and if the
replayed flits were lost as well, the replay timer recovers them.

When a replay is due and the count has reached the replay limit, the link
retrains. It trains again as after reset, but keeps its replay buffer,
sequence numbers, ``ACK`` and credit counts, so a transient fault loses
nothing. The partner stays up and only answers the ``INIT`` flits. Once the
retrain is done, the transmitter replays from its oldest unacknowledged
flit, so from the start of the retrain its idle flits, ``INIT`` and
``INIT_ACK`` among them, carry the sequence number of that flit.

If the retrain does not finish, or the limit is reached again before ``ACK``
has advanced, error 8 is logged and the link goes down. The link also goes
down, with error 10, if the PHY breaks the power rules of section "Standby
and wake" by dropping ``phy_awake`` while the link is up and ``phy_sleep`` is
low. A down link sends nothing (``phy_tx_valid`` low), ignores what it
receives, and raises the interrupt through its error.

A link that fails in traffic is fatal to the plane and needs a plane reset,
because packets in its buffers and on routes through it are lost. A link known
to be broken is declared failed by firmware at plane init, before any
traffic, and the route tables then send traffic around it.

Failed link
-----------

Firmware declares a broken link failed at plane init, after reset and before
the sockets start traffic, in four steps:

1. Set ``CTRL.QUIESCE`` on every instance of the plane, then poll
   ``STATUS.QUIESCED`` on each instance until it reads 1.
2. Set the link's bit in ``LINK_FAILED`` at both ends of the link.
3. On every instance, write the own route table and the three neighbor
   copies, both route sets, with the detour tables below.
4. Clear ``CTRL.QUIESCE`` on every instance.

At plane init ``STATUS.QUIESCED`` can read 1 before the links have finished
their init, and it stays 1 through steps 2 and 3 while the links train.

The detour tables differ from the reset tables in two ways. At the two ends
of the failed link, in dimension ``d`` of an ``n``-dimensional plane, every
set-0 entry whose hop would cross the failed link names port
``(d+1) mod n`` and next set 1 instead. Set 1 is dimension order with ``d``
first and the other dimensions ascending, and every set-1 entry names set 1
as its next set. A neighbor copy holds the tables computed for the
neighbor's socket id. For example, with link 0 between sockets 2 and 3 of a
4-socket plane failed, socket 2 sends a message for socket 3 on link 1 into
set 1. Socket 0 then sends it on link 0 to socket 1, which sends it on link 1
to socket 3.

A detour makes a path at most two hops longer, five hops at most in the
8-socket cube, and the links next to the failed one carry its traffic beside
their own. Every transaction that starts after the release still completes.

Transaction bound
~~~~~~~~~~~~~~~~~

A request or consult completes within a bound ``B`` of being presented on
the socket port, in a plane with or without a failed link, provided that the
sockets keep the socket rules and answer ``m_snp`` and ``m_req`` within the
memory latency. Firmware sets ``TRK_TIMEOUT`` to the bound, so that a tracker
entry is logged with code 6 or 7 only when its transaction outlives the bound
(see `Tracker timeouts`_ for when). The bound is a budget
built from the figures below. It is not a proof, and it is loose where the
load is light.

=========  ==================================================================
Figure     Meaning
=========  ==================================================================
``N``      Sockets in the plane
``H``      Hops of the longest path: the cube dimension, and two more with a
           failed link
``L``      PHY latency each way, in cycles
``M``      Memory latency of the sockets (100 cycles in the testbench)
``T``      Tags that one socket can have in use at once, requests and
           consults together
``E``      Home tracker entries open to requests and consults,
           ``HT_SHARED`` plus ``N`` times ``HT_RSV.SOCK`` (240 on eight
           sockets after reset)
``b``      Bit error rate of the links
=========  ==================================================================

We add up these terms:

1. One message takes ``m = H(L + 4) + 13`` cycles from port to port. Each hop
   costs the PHY latency and the 4-cycle pass-through, each end costs the 6
   cycles of the request path, and a line takes one more cycle for its
   second flit.
2. A transaction holds its line at the home for at most ``s = 4m + 2M``: a
   snoop, the socket's answer and the snoop answer, a memory access, the
   grant and its CompAck.
3. The requester tracker keeps one transaction per line, so at most ``N - 1``
   remote requests, a consult, a push and a back-invalidation are ahead of a
   transaction on its line. With its own, the line queue costs
   ``(N + 3)s``.
4. A request that gets Retry adds ``3m`` for Retry, CreditGrant and the
   resent request, and it waits for a freed entry. Every entry frees at
   least once in ``s``, CreditGrant goes to the owed sources in turn, and
   the requester resends its oldest retried request first, so the wait is
   at most ``ceil(NT / E) s``.
5. The link load is ``NT(N + 5)``. Each outstanding transaction puts at most
   ``N + 5`` flits on one link direction (its line, the request and its
   resend, Retry or CreditGrant, CompAck, and a snoop or snoop answer for
   every socket), and a link moves one flit a cycle.
6. With ``b`` above zero, every link of the path may replay once more than
   the number of bad flits that a busy link takes in the time of terms 3 to
   5, which is ``384b`` times that time, rounded up. A replay can wait out
   the replay timeout of 256 cycles, a round trip and the whole 128-flit
   replay buffer, ``2(L + 4) + 384`` cycles.

The failed-link procedure adds nothing. It ends before the sockets start
traffic, and a transaction is timed from its presentation. The budget leaves
out the wait for a directory set whose every way is held by an active
transaction (see `Where requests meet`_). A workload that aims many lines at
one set makes them wait for back-invalidations one after another, and that
can take longer than the bound.

For example, the testbench's sockets use 64 request tags and 32 consult tags,
so ``T`` is 96, and all-to-all reads raise the request tags to 224, so ``T``
is 256. At PHY latency 24 this gives:

=============================================  ===  ====  ======  ==========
Plane and workload                             H    m     s       ``B``
=============================================  ===  ====  ======  ==========
8 sockets, random sharing                      3    97    588     19,095
8 sockets, random sharing, failed link         5    153   812     22,623
8 sockets, all-to-all reads                    3    97    588     38,675
8 sockets, all-to-all reads, failed link       5    153   812     43,323
4 sockets, random sharing, failed link, 1e-6   4    125   700     18,931
8 sockets, every tag in use (``T`` = 512)      3    97    588     70,591
=============================================  ===  ====  ======  ==========

Standby and wake
----------------

A link with nothing to do puts its PHY to sleep after a short exchange of
commands with its partner, and wakes it again when there is something to
send. Standby keeps the sequence numbers, ``ACK``, credit counts and replay
state, so traffic resumes where it stopped. ``LINKn_STANDBY`` counts the
cycles in which ``phy_sleep`` is high.

PHY power signals
~~~~~~~~~~~~~~~~~

The link asks its PHY to sleep with ``phy_sleep``, and the PHY reports its
state on ``phy_awake``. The PHY must follow these rules:

* ``phy_awake`` may fall only while ``phy_sleep`` is high. A PHY that is asked
  to sleep may also stay awake.
* After ``phy_sleep`` falls, ``phy_awake`` rises after the PHY's wake
  latency and stays high until the next sleep.
* While ``phy_awake`` is low, the PHY neither sends nor delivers flits. A
  flit that reaches a sleeping PHY from the cable is lost.
* ``phy_wake_out`` reaches the partner's ``phy_wake_in`` after the cable
  latency, whether the PHYs are awake or not.

The link keeps ``phy_sleep`` high for the whole of standby, however late its
PHY goes down, and lowers it only to wake, whether the PHY has gone down or
not. A PHY that goes down at the edge at which ``phy_sleep`` falls has kept
the rules, so ``phy_awake`` may read low in the first cycle with
``phy_sleep`` low. If ``phy_awake`` falls while the link is up and
``phy_sleep`` was low in the cycle before the fall, the link goes down with
error 10.

Owing
~~~~~

A side owes its partner something while any of the following holds:

* it has a payload flit to send, from the router or waiting in the link,
* its replay buffer holds a flit that is not yet acknowledged, or a replay is
  due or running,
* it owes an ``INIT_ACK`` or a ``REPLAY`` command,
* it has sent fewer than 16 flits since its ``ACK`` or any of its credit
  counts last changed.

The last rule is how a side makes sure that every ``ACK`` and credit it owes
has been sent. The credit VC rotates by one in every flit, so 16 flits carry
each count twice, and the loss of one flit to a CRC error cannot strand a
credit while both sides sleep. No side enters standby while it owes
something, so a side never sleeps with flits unacknowledged.

Exchange numbers
~~~~~~~~~~~~~~~~

Every idle flit carries two 4-bit exchange numbers in its header:

=======  ============  =====================================================
Bits     Field         Meaning
=======  ============  =====================================================
3:0      ``XNUM``      The sender's own exchange number
7:4      ``XECHO``     ``XNUM`` of the last good idle flit that the sender
                       received
=======  ============  =====================================================

A side adds one to its ``XNUM``, modulo 16, when it starts a standby request
and when it starts a wake. Both numbers are zero after reset. An answer
(``STBY_ACK``, ``STBY_NAK`` or ``AWAKE``) counts only if its ``XECHO``
equals the receiver's ``XNUM``. Answers that are still in flight from an
exchange that was abandoned, for example because a short standby idle timer
started a new request within a round trip, carry an older number and are
ignored. Commands are not sequenced and may be lost, so every command below
is repeated until it is answered.

Entering standby
~~~~~~~~~~~~~~~~

1. A side whose link is up and awake counts the cycles in which it owes
   nothing and its ``phy_wake_in`` is low. When the count reaches the
   standby idle timer (register ``STBY_IDLE``, 0 turns requests off), it
   starts a request and sends ``STBY_REQ`` in every idle flit.
2. A side that receives ``STBY_REQ`` agrees if it owes nothing, its
   ``phy_wake_in`` is low and standby is allowed. It then sends ``STBY_ACK``
   in every idle flit. Otherwise it sends one ``STBY_NAK`` for each
   ``STBY_REQ`` received. A side that is itself requesting agrees in the same
   way, so two requests that cross end in agreement.
3. The requesting side enters standby when it receives ``STBY_ACK``. On
   ``STBY_NAK`` it returns to normal operation and counts its idle time
   again from zero.
4. The agreeing side enters standby in the first cycle without a received
   flit, because its partner has entered standby. If its own request
   crossed its partner's, it also enters standby on a ``STBY_ACK``.
5. In standby the link raises ``phy_sleep`` and sends nothing, whether its
   PHY goes down or stays awake.

The power manager can forbid standby on a link. A link that is not allowed
standby neither requests it nor agrees to it (it answers ``STBY_NAK``).

No payload flit is sent from the first ``STBY_REQ`` or ``STBY_ACK`` of a side
until it is back in normal operation. During that time, and in standby, the
link lowers ``link_rtr_stall`` for single cycles, so that the router can hand
over one flit, which then counts as owed and wakes the link.

Wake
~~~~

1. A side that comes to owe something while in standby, or while its request
   or its ``STBY_ACK`` is pending, wakes the link. It starts a wake, lowers
   ``phy_sleep`` at once, and waits until ``phy_awake`` is high in a cycle
   with ``phy_sleep`` low.
2. It then raises ``phy_wake_out`` and sends idle flits. It holds
   ``phy_wake_out`` until a good ``AWAKE`` with its ``XNUM`` in ``XECHO``
   reaches its pins while ``phy_wake_out`` is high. No other flit counts as
   proof that the partner is awake, because idle and standby flits from
   before may still be in flight.
3. Only then does it lower ``phy_wake_out`` and send payload flits.
4. A side in standby that sees ``phy_wake_in`` lowers ``phy_sleep`` at once,
   and returns to normal operation once ``phy_awake`` is high in a cycle with
   ``phy_sleep`` low.
5. A side that is not in standby and sees ``phy_wake_in`` sends ``AWAKE`` in
   every idle flit while ``phy_wake_in`` is high. While it has payload to
   send, it holds back payload for one idle flit once every 8 cycles,
   so the answer cannot be starved and the payload keeps 7 cycles in 8. A
   pending request or ``STBY_ACK`` of its own is cancelled, so it never goes
   to sleep on a handshake that its partner has abandoned.
6. A side in standby does not answer a wake. It answers once it has lowered
   ``phy_sleep`` (step 4), so no ``AWAKE`` leaves a PHY that is going down.

Both sides may wake at once. Each raises its wake pin and each answers the
other's, and each resumes on the other's ``AWAKE``.

For example, with a cable latency of 24 cycles each way, a PHY that sleeps
4 cycles after it is asked and wakes 16 cycles after the request drops, side
A sends its first ``STBY_REQ`` 16 flits plus the idle timer after its last
activity. B's first ``STBY_ACK`` leaves about 27 cycles later, and A raises
``phy_sleep`` about 53 cycles after its first request. B sees A's flits stop
about 26 cycles after that and raises its own ``phy_sleep``. When the router
later hands A a flit, A raises ``phy_wake_out`` about 17 cycles after it
lowers ``phy_sleep``, B's PHY is awake about 42 cycles after that, and B's
``AWAKE`` reaches A about 26 cycles later, so the flit leaves A about 90
cycles after it arrived.

Reset ends standby. The link holds ``phy_sleep`` and ``phy_wake_out`` low
from the first cycle of reset and trains as usual once ``phy_awake`` has
risen. A link that goes down or retrains also leaves standby.

.. include:: registers.rst

``PSLVERR`` is returned, and a write has no effect, for an access to an
address that no register occupies and for a write to a route table while the
instance is not quiesced.

Errors
======

Every error that has a code is logged with its code and line address in the
error log registers and raises ``irq`` until firmware clears it.

====  ====================================  ==================================
Code  Case                                  Action
====  ====================================  ==================================
1     ``s_req`` for a line of the other     ``REQ_ERROR`` on ``m_rsp``. The
      half                                  data beats of a WriteBack are
                                            accepted and dropped.
2     ``s_req`` or ``s_snp`` whose home     ``REQ_ERROR`` or
      socket is outside the plane           ``CONSULT_ERROR``
11    ``s_req`` for a local line            As code 1
3     ``s_snp`` for a line of the other     ``CONSULT_ERROR`` on ``m_rsp``
      half
12    ``s_snp`` for a remote line in the    ``CONSULT_ERROR`` on ``m_rsp``
      plane
4     Unexpected message at the home        Dropped
      tracker (an answer for an idle
      entry, an unknown opcode, a request
      for a line this instance does not
      home)
5     Unexpected message at the requester   Dropped
      tracker, including an ``s_rsp`` or
      ``s_dat`` for an idle snoop slot
6     Home tracker entry older than the     Logged. The entry is not freed.
      tracker timeout
7     Requester tracker entry older than    Logged. The entry is not freed.
      the tracker timeout
8     Replay limit reached and the retrain  The link goes down. Fatal, the
      did not restore progress              plane must be reset.
9     Link init failure after reset         The link stays down until
                                            firmware clears its ``LINK_EN``
                                            bit and sets it again.
10    PHY dropped ``phy_awake`` while the   The link goes down. Fatal, the
      link was up and ``phy_sleep`` low     plane must be reset.
none  Directory set with every way held     No error. The request waits.
====  ====================================  ==================================

An ``s_req`` that fails more than one address check is logged with the first
failing check in the order half (1), plane (2), own home (11), and an
``s_snp`` in the order half (3), plane (2), remote home (12). A request for a
line that its home does not own can only follow from wrong route tables. The
home logs code 4 and answers ErrRsp, and the requester completes the
``s_req`` with ``REQ_ERROR``. The ErrRsp comes from the instance that took
the request rather than from the line's home, so the requester takes it from
any source for the sent request that its ``TAG`` names, as long as its
``ADDR`` names the same home as that request's line. A ``RD_SHARED`` that a
push has already served (see `Push at the consumer`_) has had its
``GRANT_S``, so the requester logs an ErrRsp to it with code 5 instead, sends
no CompAck and frees the tag.

Tracker timeouts
----------------

The HT logs code 6 and the RT code 7 for an entry that has been held for
longer than ``TRK_TIMEOUT`` cycles, once for each entry, with the entry's
line address. Counted from the cycle in which the entry was allocated, the
report comes no earlier than ``TRK_TIMEOUT`` cycles and no later than 1.25
times ``TRK_TIMEOUT`` plus 16 cycles. The RT finds its old entries with a
scan that visits one entry a cycle, so its report can take one more cycle
for every RT entry (256, or 64 at the layout size). Every other error that
the same tracker logs in the meantime delays the report by one cycle. An
entry that frees before its report is due may free without one.
Because no entry is logged before it is ``TRK_TIMEOUT`` cycles old, an entry
whose transaction keeps the `Transaction bound`_ is never logged when
firmware sets ``TRK_TIMEOUT`` to that bound. ``TRK_TIMEOUT`` = 0 turns both
timeouts off.

Reset
=====

``rst_n`` resets the whole instance. While it is low every ready output
(``s_req_ready``, ``s_snp_ready``, ``s_rsp_ready``, ``s_dat0_ready``,
``s_dat1_ready``) and ``s_apb_pready`` are low, every valid output and
``irq`` are low, and ``phy_sleep`` and ``phy_wake_out`` are low. This holds
from the first cycle in which ``rst_n`` is low, before a clock edge has seen
it, and for a reset of a single cycle, so no transfer takes place at the edge
that resets the instance.

In the first cycle after reset every port follows the normal rules. A request
accepted before its link is up waits until the link is up. The directory
clears its sets after reset (512 cycles at full size, 64 at layout size), and
home transactions and consults wait until it is done.

The plane is reset as a whole, all its instances in the same cycles. Reset of
one instance alone while its partners run is outside the supported use. Its
partners then see no ``ACK`` for their unacknowledged flits, replay on the
replay timeout, reach the replay limit and retrain. The retrain cannot restore
the sequence state that the reset instance lost, so the limit is reached again
and the link goes down with error 8. Transactions that involved the reset
instance are lost.

Performance targets
===================

These are the specification's figures, measured by the harness at 360 MHz.
The measured results, each with the make target that measured it, are in the
README, section "Results".

* A pass-through hop takes 4 cycles or fewer from ``phy_rx_flit`` to
  ``phy_tx_flit``, uncontended.
* A socket request reaches its first link flit in 6 cycles or fewer,
  uncontended.
* With all-to-all one-hop reads, PHY latency 24 and memory latency 100, at
  least 85% of the flit slots in every link direction carry payload flits.
* On the 8-socket halo workload at least 70% of neighbor reads of halo lines
  hit the push buffer, their mean latency drops by at least 40% against a run
  without push, and link flits per step do not rise. On random-share, unread
  pushes stay below 2% of remote reads and link flits stay within 3% of a run
  without push.
* Within 1,000 cycles of the last transaction every link is in standby and the
  clock-enable duty is below 5%. The last transaction is the last cycle in
  which a socket port of the plane transfers anything or a link carries a
  payload flit. A push that leaves after the plane went quiet is therefore a
  transaction, because its PushData is a payload flit, while a push that its
  home cancels at the directory re-read moves nothing and is not. A link is in
  standby while both of its ends drive ``phy_sleep`` high and both PHYs are
  asleep. The duty of one clock enable is the fraction of cycles in which it
  is high, over the 1,000 cycles that start 1,000 cycles after the last
  transaction. An instance's duty is the mean over its counted enables: the
  home tracker, requester tracker, directory, message layer and router
  (``UNIT0_EN`` to ``UNIT4_EN``), the links below the dimension strap
  (``UNIT5_EN`` to ``UNIT7_EN``) and the push engine (``UNIT8_EN``). The
  target holds for every instance of the plane. The tracker entry bank enables
  (``UNIT9_EN`` to ``UNIT16_EN``) are not part of the duty, because each runs
  only under its tracker's enable. They are defined in section "Tracker entry
  banks" of the Bridge microarchitecture, with the signals that a testbench
  may read.
