Microarchitecture
=================

A slice is built from the units below. Every type named here is defined in
``shn_pkg``, and every size comes from the build's ``shn_cfg_pkg``. The top
holds one to eight slices, a reset synchronizer and the APB splitter.

.. code-block:: text

           REQ                     RSP/DAT in
            |                          |
      +-----v-----+   alloc    +-------v------+
      | ingress   +--+-------->+  rsp_rx      +------------------+
      +-----+-----+  |         +--+-----+-----+                  |
            |        |            |     | snoop responses        | slot writes
            |        v            |     v                        v
            |  +-----+----+   +---+--------------+  jobs   +-----+-----+
            |  | hazard   |   | tracker table    +-------->+  snoop    +--> SNP
            |  +-----+----+   | (one FSM each)   |<--------+-----------+
            |        |        +--+--+--------+---+  done
            |        v  replay   |  ^        |
            |  +-----+-----------v--+-+      | rd/wr    +-----------+
            +->+  sf_pipe S0..S5     +------------------>+ axi_master+--> AXI4
               |  4 banks, SECDED    |  first AR, job     +-----+-----+
               +---------------------+                          |
                                       +-----------+    +------v-----+
                                       |  egress   +<---+  databuf   |
                                       +-----+-----+    +------------+
                                             |
                                          RSP/DAT out

Unit list
---------

============================ ===================================================
Unit                         Contents
============================ ===================================================
``shn_ingress``              REQ receive buffer, link credits, tracker free list,
                             QoS reservation, RetryAck and CreditGrant
``shn_hazard``               line CAM over trackers and eviction entries, FIFO
                             line chains, wake-up
``shn_tracker_table``        one ``shn_tracker`` FSM per tracker, request field
                             storage, message arbiters
``shn_sf_pipe``              filter banks, stages S0 to S5, write queue, SECDED,
                             LRU, protocol decision, initialization sweep
``shn_snoop``                snoop job queue, fan-out, response counting
``shn_rsp_rx``               inbound RSP and DAT receive, link credits, dispatch
``shn_databuf``              one line slot per tracker and eviction entry with
                             byte-valid mask
``shn_axi_master``           AR, R, writeback buffer, AW, W, B
``shn_egress``               outbound RSP and DAT arbitration and link credits
``shn_maint``                APB registers, error logs, interrupt, maintenance
                             command checks
``shn_maint_ctrl``           flush and offboarding sequencer, sweep issue
``shn_sf_maint``             filter decision of a maintenance operation
``shn_slice_hash``           line address to slice index
============================ ===================================================

The architecture folds inbound response handling into the snoop unit and the
tracker table. It is a unit of its own here (``shn_rsp_rx``), because the
link credits, the expectation checks and the data buffer write port are the
same for every inbound response, whoever consumes it.

Conventions between units
-------------------------

Every interface is a ``*_valid`` signal with a payload, and a ``*_ready``
signal where the receiver can refuse. A transfer happens in a cycle where
both are high. An interface without ready is an event that the receiver
must take in the cycle it is valid. Events carry at most one item a cycle,
so a unit that can produce two in a cycle holds one back.

Trackers are numbered 0 to ``NumTrk-1`` and eviction entries 0 to
``NumEvict-1``. A home transaction ID (``htxn_t``) is the tracker index with
a clear top bit, or the eviction index with a set top bit; it is carried
zero-extended in the ``txn`` field of every flit. The data buffer slot of
tracker ``t`` is ``t``, and of eviction entry ``e`` is ``NumTrk + e``.

Fabric links
~~~~~~~~~~~~

Each channel is a one-cycle ``valid`` pulse per flit and a one-cycle
``credit`` pulse in the other direction per freed receive buffer entry. A
sender holds no credit after reset and sends a flit only while it holds one.
The receiver returns its buffer depth as credits, one a cycle, once it can
take flits. The home returns no inbound credit until the initialization
sweep has ended.

Allocation
~~~~~~~~~~

``shn_ingress`` drives ``alloc_valid`` in the cycle after the request leaves
the input register, from its own registers only. Every consumer takes it in
that cycle. A request with ``err`` other than ``ReqOk`` still gets a tracker,
which answers with the error flag and waits for CompAck where one is due,
but the hazard unit and the filter pipeline ignore it.

In the allocation cycle the filter pipeline may take the request into S0.
``alloc_spec_taken`` tells the tracker table in that same cycle whether it
did. The hazard unit compares the line against every active tracker and
eviction entry in the same cycle and reduces the result in the next. It
reports ``hz_res`` (chained or head) at most two cycles after allocation,
and sets ``hz_chained[t]`` no later than that. The bit stays set until the
tracker is released, so that S4 cancels a speculative lookup of a chained
tracker (``dec.retry``).

Release and wake-up
~~~~~~~~~~~~~~~~~~~

A tracker completes when everything owed to it has arrived and every
message it owes has been sent. The tracker table then raises
``release_valid`` for it, one tracker a cycle. Release frees the line in
the hazard unit and returns the tracker to ingress, which may allocate it
again from the next cycle. If the released tracker had a successor in its
line chain, the hazard unit raises ``wake`` for the successor, which then
replays. An allocation and the release of the last tracker on the same line
can fall in the same cycle or one cycle apart; the hazard unit resolves the
race so that the new tracker is either head at once or chained and later
woken, never chained and forgotten.

``trk_grantable`` tells ingress that a tracker has sent its last data and
waits only for CompAck, so ingress can grant it to a retried requester ahead
of its release.

Lookup and decision
~~~~~~~~~~~~~~~~~~~

A tracker that is head of its chain and has no lookup in flight or done
raises ``replay``. S0 takes replays first, then the new request, then the
initialization sweep. Every lookup taken into S0, speculative or replayed,
produces exactly one ``dec`` at S4. A decision with ``retry`` set changed
nothing and wrote nothing; the tracker replays once it is head. Otherwise
the filter's final state for the transaction has been written, and the
decision tells the tracker what it owes:

================ ===========================================================
Field            Meaning for the tracker
================ ===========================================================
``mem_read``     the requester's data comes from memory; if ``ar_pushed``
                 is clear the tracker issues the read itself
``snp_wait``     one snoop job (``job``) is owed responses; if
                 ``snp_pushed`` is clear the tracker issues it itself
``snp2``         once the first job is done, a second job goes to
                 ``job.owner`` alone with ``snp2_op``, forwarding to the
                 requester
``fwd``          the last snoop forwards the line to the requester; if its
                 ``done`` shows no forwarding, the tracker reads memory and
                 sends CompData itself
``send_data``    the requester gets CompData, else Comp
``grant``        the state carried in CompData or Comp
``wb_post``      the slot is posted to memory once its WriteData is in
``state``        the filter state found, used for the error log
================ ===========================================================

A ReadShared, ReadUnique, CleanUnique or ReadOnce from the agent recorded
as owner is looked up as if that owner were absent, because the agent can
only have dropped a clean E line silently. A WriteBack or Evict sees the
owner as recorded.

S4 pushes the first memory read to the AXI master and the first snoop job
to the snoop unit directly when their ``ready`` is high in that cycle;
``ready`` there means the queue has room for a push in this cycle whatever
else is pushed. The writeback buffer compare is requested in S2
(``wbb_cmp_valid``) and answered in S3 (``wbb_cmp``), and S4 passes the match
along with the read.

Snoop jobs
~~~~~~~~~~

A job sends ``own_op`` to ``job.owner`` when ``own_valid`` is set, and SnpInv
to every agent in ``shr_mask(job.sharers)`` when ``shr_valid`` is set. The
fan-out never includes the requester, leaves the recorded owner out of the
SnpInv set when ``has_owner`` is set (an S entry has no owner, and its owner
field means nothing), and skips agents that are not in the active mask. The snoop
to the owner goes first. Every snoop sent is owed exactly one response, and
``done`` is raised exactly once per job, after the last response, or at once
if the job sent no snoop. ``done.fwd`` reports that the owner forwarded,
``done.data`` that a SnpRespData arrived (already written to the slot) and
``done.dirty`` that it was dirty.

Inbound responses
~~~~~~~~~~~~~~~~~

``shn_rsp_rx`` takes every inbound flit within a fixed number of cycles. A
CompAck is taken when ``ack_exp[t]`` is set, WriteData when ``wdata_exp[t]``
is set and a snoop response when the snoop unit's expectation bit for its
home transaction is set. WriteData is written to the slot as requester data,
SnpRespData as fill data. Any other flit is dropped and logged as
``ErrRspUnexpected``; it never changes a tracker or a slot.

Data buffer
~~~~~~~~~~~

Write port ``BufWrRx`` is never refused. A requester-data write sets the
byte-valid bits of the bytes it writes. A fill write writes only bytes whose
valid bit is clear, and then sets them. A read accepted in any cycle after a
write was accepted returns data that includes that write, ``BufRdLat`` cycles
after the read was accepted, with the byte-valid mask. A clear resets the
mask of a slot at allocation.

Memory side
~~~~~~~~~~~

ARID is the tracker index; every read is one 64-byte beat. Every write uses
AWID 0, so B responses return in order. ``rd_done`` follows the R beat once
the line is in the slot, or once it has been sent straight to the requester
(``bypassed``). The master asks for the tracker's CompData header one cycle
ahead (``hdr_req`` then ``hdr``) and bypasses only when ``hdr.bypass_ok`` is
set and egress takes the flit in that cycle. ``wr_req`` copies a slot and its
byte-valid mask into the writeback buffer as data and strobes;
``wr_posted`` follows, after which the tracker may complete.

Egress
~~~~~~

Outbound RSP takes the tracker table and ingress in round-robin order.
Outbound DAT takes memory data bypassed from the AXI master first, then slot
reads requested by the tracker table. Egress reserves a link credit before it
reads a slot, so a read slot never waits for a credit.

Maintenance
~~~~~~~~~~~

``shn_maint`` checks each write to ``SHN_FLUSH`` and ``SHN_OFFBOARD`` and
starts ``shn_maint_ctrl``, which runs one operation at a time. The
sequencer offers operations to S0 on ``maint_valid``, and S0 takes one
(``maint_ready``) only in a cycle in which it takes no replay and no new
request. S4 answers each operation taken with exactly one ``maint_res``, in
order. ``shn_sf_maint`` computes that answer from the corrected set: the way
to remove, the victim image handed to the eviction engine, the entry left in
the way, and ``more`` when another way of the set still records the agent.
A result with ``full`` changed nothing (the eviction buffer was full), and
the operation is offered again. An eviction entry taken at S4 shows in the
eviction engine's valid vector from the next cycle on, so a flush waits, from
that cycle, for every entry then valid.

The sweep offers sets back to back from a register that holds the set until
S0 takes it. A set whose result asks for more, or was refused as full, goes
into a redo queue that is served ahead of new sets. The sets in the
pipeline and in the redo queue are kept in two 8-entry queues, and a new set
is offered only while the offer and the two queues together hold fewer than
8, so neither queue can overflow. The same-set hold of S0 to S5 keeps a
redone set from meeting its own earlier operation.

The sequencer follows tracker allocation and release in its own busy
vector. A wait step loads a snapshot of it and of the eviction valid vector
(or of the snoop unit's expectation bits ``exp_trk`` and ``exp_evict``) and
clears a bit at each release, or when the valid or expectation bit drops,
until none is left. The snapshot of expectations is taken in the cycle in which the
active bit is cleared. Any snoop to the agent sent up to that cycle has
raised the bit of its transaction, and the fan-out skips the agent from the
next cycle on.

``shn_ingress`` receives the agent being offboarded. It checks each request
at the head of its buffer, so a request that was buffered before the
command is also refused. A read from that agent, or any request from an
inactive caching agent, is marked ``ReqErrAgent``, and such requests never
get RetryAck. They take a free shared tracker, or their class's reserved
one, ahead of the waiting classes, and no grant is made in that cycle.
Waiting for the classes could deadlock, because their resends may be queued
behind the request. ``offb_clear`` tells the sequencer that the agent has no
retry counted in any class and no grant outstanding. It is registered from
the ingress state and therefore lags by one cycle.

Pipelines and latency budget
----------------------------

The filter pipeline takes one operation a cycle. A stage holds at most one
32-bit add with light muxing (1.1 ns of the 1.667 ns cycle at the slow
corner). The CAM compare and its reduction are therefore separate stages,
and the SECDED check of a set and the 64-bit atomic add have a stage each.

======== ====================================================================
Stage    Work
======== ====================================================================
S0       arbitration between replay, new request, maintenance and the
         initialization sweep, in that order. A candidate is skipped when an
         operation in S1 to S5 holds its set or its bank is written this
         cycle.
S1       RAM read. The newest image of the same set in the write queue
         replaces the RAM data.
S2       SECDED check and correction of the 16 entries and the LRU field.
         The writeback buffer compare is requested.
S3       tag match, sharer decode, LRU victim, writeback buffer match.
S4       decision. Cancel if the hazard unit chained the request. First AR
         and first snoop job pushed, victim to the eviction buffer, decision
         to the tracker.
S5       new entry placed in the set image, SECDED encode, write queue load.
======== ====================================================================

The write queue holds 4 sets. A write goes to its bank in a cycle when that
bank is not read, and a full queue stalls reads of the banks it holds. The
same-set hold, the write queue bypass in S1 and the full-queue stall are the
only stalls and bypasses of the pipeline, and the pipeline model contains
exactly these.

The latency of an unloaded request counts register stages from the cycle in
which ``req_valid_i`` is high.

=========================== ======================================== ======
Path                        Stages                                   Cycles
=========================== ======================================== ======
request to ``ar_valid_o``   input register, ingress with CAM compare 7
                            and speculative S0, S1, S2, S3, S4, AR
                            register
request to ``snp_valid_o``  as above to S4, snoop job queue, SNP     8
                            register
=========================== ======================================== ======

The interface allows 8 and 9 cycles, which leaves one cycle of margin on
each path.

A streaming read holds its tracker for about 6 cycles to AR, 80 cycles of
memory, 1 cycle to DAT and the CompAck round trip, about 100 cycles in all.
With one QoS class in use, 45 trackers of the small build and 125 of the
large build can be held at once. The small build therefore sustains about
45 lines in 100 cycles, which meets its 45% target with little margin, and
the large build does not run out of trackers on this traffic.
