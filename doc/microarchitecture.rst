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
                             line chains, wake-up, ordered commit of I/O write
                             streams (``shn_hazard_stream``)
``shn_tracker_table``        one ``shn_tracker`` FSM per tracker, request field
                             storage, message arbiters
``shn_sf_pipe``              filter banks, stages S0 to S5, write queue, SECDED,
                             LRU, protocol decision, initialization sweep
``shn_sf_evict``             eviction buffer, back-invalidation, recalled data
                             to memory
``shn_snoop``                snoop job queue, fan-out, response counting
``shn_rsp_rx``               inbound RSP and DAT receive, link credits, dispatch
``shn_databuf``              one line slot per tracker and eviction entry with
                             byte-valid mask
``shn_axi_master``           AR, R, writeback buffer, AW, W, B
``shn_atomic``               atomic operand buffer and the pipelined arithmetic
                             unit (``shn_atomic_alu``)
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

``shn_ingress`` registers every REQ flit before it checks or compares it,
because the slice hash and the resend match decode the flit, and an input
port passes only a few gates before a flop. The active-agent mask is registered
with the flit, so the checks see it as it was when the flit arrived. The
checked entry goes into the REQ buffer in the next cycle, and
``alloc_valid`` is driven in the cycle after that, from registers only. Every consumer takes it in
that cycle. A request with ``err`` other than ``ReqOk`` still gets a tracker,
which answers with the error flag and waits for CompAck where one is due,
but the hazard unit and the filter pipeline ignore it.

The REQ buffer keeps its flits in a register file, each with the results
of its checks (its error, whether it is a resend, and the pool of its
grant). The
head and the entry behind it are also held in flops, and the register file
is read two entries ahead of the head. Its read data is therefore loaded
only into the register of the entry behind the head, and the head checks
start from flops. A pop never waits for a read, and a flit still becomes
the head in the cycle after it enters an empty buffer.

A flit leaves the REQ buffer when it takes a tracker or receives RetryAck,
and its credit is on ``req_credit_o`` in the next cycle. A flit at the REQ
port in cycle t is in the input register in t+1, can head the buffer and
leave it in t+2, and its credit is then returned in t+3. Over two 4-cycle
fabric hops, a credit pulse in cycle c reaches the agent in c+4, is spent
in c+5, and its flit reaches the port in c+9. The credit loop is therefore
12 cycles, and the 12 entries of the large and small builds let REQ carry
one flit a cycle. At most one credit goes out a cycle. The owed count
(``owed_q``) holds only the credits that could not go out in the cycle
after their pop. These are the buffer depth, returned one a cycle after
the initialization sweep, and any pop that falls within that return. The
credits at the sender, the credit pulse, the input register, the buffer
entries and the owed count always add up to the buffer depth
(``credit_conserved_a``).

The filter pipeline registers the request in the allocation cycle and may
take it into S0 in the next cycle. ``alloc_spec_taken`` with
``alloc_spec_trk`` tells the tracker table in that cycle that it did. A
request that S0 does not take then is dropped, and its tracker replays once
it is head of its chain. The hazard unit compares the line against every active tracker and
eviction entry in the same cycle and reduces the result in the next. It
reports ``hz_res`` (chained or head) at most two cycles after allocation,
and sets ``hz_chained[t]`` no later than that. The bit stays set until the
tracker is released, so that S4 cancels a speculative lookup of a chained
tracker (``dec.retry``). An eviction entry inserted ahead of a head tracker
that has not looked up makes it chained again. The hazard unit reports this
on ``hz_rereport``, a port of its own, so that allocations in every cycle
cannot hold the report back, and it sends no wake for that tracker before
the report.

The hazard unit places an eviction entry by the lookups recorded up to the
cycle before its insert stage. A lookup acted on in that same cycle is not
seen, because the filter decision arrives too late to feed the chain update.
The filter pipeline guarantees that a lookup never names the line of an
eviction in the hazard unit's insert stage. The victim and that line share a
set, and the pipeline holds a set from S1 to S5, so no lookup on the set is
decided in that cycle. Without this rule the entry would go ahead of a
tracker that has already acted on its filter decision, and the tracker and
the back-invalidation would both work on the line. The hazard unit checks
the rule with the assertion ``lookup_apart_from_evict_a``.

Release and wake-up
~~~~~~~~~~~~~~~~~~~

A tracker completes when everything owed to it has arrived and every
message it owes has been sent. The tracker table decides its release in
that cycle and loads it into the release register (``release_valid[r]``,
``release_trk[r]``, ``NumRelease`` slots). The tracker is idle from the
next cycle, in which the register is shown to ingress, the hazard unit and
the maintenance block. Each of them acts on the register in that cycle
without registering it again, so ingress can allocate the tracker in the
cycle its release is shown. Up to two trackers are released a
cycle. The release arbiter takes the first slot, one tracker a cycle, and
CompAck releases fill the rest.

Release frees the line in the hazard unit. If the released tracker had a
successor in its line chain, the hazard unit raises ``wake`` for the
successor, which then replays. The wake can still be queued when the
successor looks up, because the filter pipeline acts on a replay handed
over in the cycle that the wait ends, and it then only sets the tracker's
head flag again after a re-report. The hazard unit drops the queued wake
of a tracker that is released, and the tracker table ignores a wake in the
allocation cycle of its tracker, because it was owed to the request just
released. An allocation and the release of the last
tracker on the same line can fall in the same cycle or one cycle apart; the
hazard unit resolves the race so that the new tracker is either head at once
or chained and later woken, never chained and forgotten. A CAM hit on an
entry whose release is in the register, or on an eviction entry released
in the cycle of the compare, is ignored, both when a new tracker is linked
and when an eviction entry is inserted. The entry's tracker may even be the
one allocated in that cycle.

A tracker that waits only for CompAck has its release decided in the cycle
the CompAck is in the RSP input register, on either lane, so it is shown in
the next cycle and never waits for the arbiter.

The release register keeps the RSP input register and the CompAck match out
of the free-tracker state of ingress and the hazard unit's wake-up logic.
The combinational release that it replaces failed setup at 600 MHz by
733.8 ps after detailed placement (``make pnr``, small slice).

Retry and grant
~~~~~~~~~~~~~~~

``shn_ingress`` keeps the rules of :doc:`protocol` (Retry and credit grant)
as counts. It never binds a tracker to a grant, so a grant needs no tracker
index and a resend takes a free tracker of its pool when it reaches the
head of the REQ buffer. A shared tracker shown in the release register is
taken first, else the lowest free one, so that the search over every
tracker starts from the state flops. The grant state is held in the
registers below.

=========================== ===================================================
Register                    Contents
=========================== ===================================================
``free_q``, ``busy_q``      free and busy trackers, one bit each
``grantable_q``             busy trackers already reported grantable
``avail_shared_q``          available shared trackers, signed
``avail_reserved_q[k]``     available reserved tracker of class ``k`` (1, 0
                            or -1)
``grant_shared_q[k][a]``    shared grants to agent ``a`` in class ``k`` that
                            no resend has used yet
``grant_reserved_q[k]``     reserved grant of class ``k`` that no resend has
                            used yet, with its agent (``reserved_agent_q``)
``resend_count_q[a]``       resends of agent ``a`` in the REQ buffer
``wait_*_q``                FIFO of waiting agents per class
``retry_count_q[k][a]``     waiting retries of agent ``a`` in class ``k``
=========================== ===================================================

An available count rises when a tracker of its pool is reported grantable,
or is released without having been reported. A report counts in its own
cycle and a release from the next, so that no decision waits for the lookup
of the released tracker's report. A count falls by one for each grant from
the pool and for each request other than a resend that takes a tracker of
it. A resend leaves it unchanged, because it turns one promised tracker into
one busy tracker. A request that is never retried can drive it below zero,
by one for each such request, and the pool then makes no grant and takes no
new request until it is positive again. A reserved tracker is promised to at
most one grant, so each class has one reserved grant register.

The class FIFOs and the retry counts have a place for each caching agent
and the I/O agent only. A request from an undefined node is therefore never
retried. It waits at the head for a tracker that it may use, like the other
requests in :doc:`protocol` (Requests that are never retried), and takes
it with ``ReqErrAgent``, which is counted, logged and signalled like any
other agent error. The assertion ``retry_queued_a`` checks that every
retried request has a place in its class FIFO.

A request with ``allow_retry`` clear is matched in the cycle after it
reaches the port, against the grant registers of its agent and class. It
uses up the oldest unused grant of its agent and class, and the REQ buffer
entry records its pool. Every shared grant count is compared in place
rather than selected, and the entry's resend flag, the grant claims and
the resend counts all come from that one match. The reserved grant
register keeps the number of the
agent's shared grants made before it (``shared_ahead_q``) for this, because
a resend must not use up a grant that is still on its way to the agent. The
resend count of the agent lets ``offb_clear`` wait for the resends that have
used their grant but have not yet taken a tracker.

``trk_grantable`` tells ingress that a tracker has sent its last data and
waits only for CompAck, so ingress can count it ahead of its release. It
comes from registers in the tracker table, one tracker a cycle. A read
whose memory data can bypass to DAT is reported in the cycle its R beat is
in the AXI master's input register, ahead of the one-a-cycle arbiter. The
grant of that cycle runs in two stages:

1. As the beat enters the master's R register, the tracker table selects
   the bypass conditions of the tracker that its ID names (a 128-way select
   in the large build) and registers the report.
2. In the next cycle ingress turns the report into one bit per pool and
   makes a grant when a pool with a waiting class has a count that is
   positive, or zero with that bit set. No grant is made in a cycle in
   which a request that is never retried takes a tracker. Every other input of the grant comes from ingress
   registers, the release register and the active mask, which decide
   whether the request at the head takes a tracker that blocks the grant. The grant loads the class FIFO, the
   retry and grant counts, the available count and the RSP queue.

The first stage is the one place where a slice input passes more than a
few gates before a flop (Departures from the architecture).

Writes
~~~~~~

A WriteFull or WritePartial tracker sends DataReq from the cycle after
allocation, like a WriteBack. Its lookup decides ``wb_post`` and the snoop
job (SnpInv for every holder, SnpCleanInv for the owner of a WritePartial)
and writes the entry free. WriteData is written to the slot as requester
data and SnpRespData as fill data, so the merge needs no ordering between
them. The tracker asks to post (``wr_req``) once its WriteData is in and
its snoop job is done, and sends Comp after ``wr_posted``. Posting copies
the slot and its byte-valid mask, which become the line and WSTRB of the
buffered write.

I/O write streams
~~~~~~~~~~~~~~~~~

``shn_hazard_stream`` keeps the writes of each I/O stream in acceptance
order and holds back each commit step of a write until the write ahead of
it in its stream has taken that step. The steps and the events that mark
them are:

================ ==================================== ===================
Step             Event                                Hold to the tracker
================ ==================================== ===================
post             ``wr_req`` taken by the AXI master   ``post_hold[t]``
Comp             Comp taken by egress                 ``comp_hold[t]``
release          ``release_valid``                    ``release_hold[t]``
================ ==================================== ===================

A write of the I/O agent without a request error becomes a member of its
stream at allocation, with every step held. One cycle later it is linked
behind the stream's tail: it records the tail as its predecessor, and each
step that the tail has already taken, or takes in that cycle, is allowed at
once. Afterwards every step event of a predecessor allows the same step of
its successor in the next cycle. The successor is found by comparing the
event's tracker against every member's predecessor, as the line chains do,
so no list is walked. A member leaves at its release, which is its last
step and comes only after its predecessor has released.

A stream therefore passes each step on after one cycle plus the tracker
table's arbiter latency (two cycles), and a stream to distinct lines posts a
write about every three cycles when nothing else limits it. The writeback
buffer, whose entries are held until B, sets the sustained rate.

The hazard unit's line chains and the stream links both point from younger
to older transactions, so they cannot wait on each other in a cycle.

Lookup and decision
~~~~~~~~~~~~~~~~~~~

A tracker that is head of its chain and has no lookup in flight or done
raises ``replay``. The replay is accepted into an input register whenever
that register is empty or is taken by S0 in the same cycle
(``replay_ready``). S0 takes the registered replay first, then the
registered new request, then the initialization sweep. Every lookup taken
into S0, speculative or replayed, produces exactly one ``dec`` at S4.

A speculative lookup is cancelled at S4 when the hazard unit has chained its
tracker (``hz_chained``). A replayed lookup is cancelled at S4 when its
tracker waited in its chain (``hz_waiting``) in any cycle from the cycle
after the replay was accepted up to S4. This happens when an eviction is
inserted ahead of a tracker that has not looked up. The tracker learns it
from the hazard result port only when that port is free of allocation
results, so it also holds its replay request while ``hz_waiting`` is set,
and a replay already on its way is cancelled by the rule above. A decision with ``retry`` set changed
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
else is pushed. The writeback buffer compare is requested in S1
(``wbb_cmp_valid``, ``wbb_cmp_addr``). The AXI master registers the request,
compares it with its entries in S2 and answers in S3 (``wbb_cmp``), and S4
passes the match along with the read. Both links between the two units thus
start and end at flops.

The AXI master dispatches one read a cycle. The S4 read goes first, then a
read released from the wait queue, then a tracker read. A read bound for
the AR queue, the forwarding queue or the wait queue is held for one cycle
in a dispatch register and pushed from there, so the S4 valid, which is
decided late in its cycle, reaches no queue. A read that finds the AR
register free and nothing queued for AR ahead of it loads the AR register
in the cycle of its dispatch, so the path to AR keeps its cycle count. A
forwarded or waiting read reaches its queue one cycle later, and the room
promised to S4 counts the dispatch register with the queue it feeds.

Snoop jobs
~~~~~~~~~~

A job sends ``own_op`` to ``job.owner`` when ``own_valid`` is set, and
SnpInv to every agent in ``shr_mask(job.sharers)`` when ``shr_valid`` is
set. The fan-out never includes the requester, leaves the recorded owner out
of the SnpInv set when ``has_owner`` is set (an S entry has no owner, and
its owner field means nothing) or when ``own_valid`` is set, and skips
agents that are not in the active mask. The snoop to the owner goes first.
Every snoop sent is owed exactly one response, and ``done`` is raised
exactly once per job, after the last response, or at once if the job sent no
snoop. ``done.fwd`` reports that the owner forwarded, ``done.data`` that a
SnpRespData arrived (already written to the slot) and ``done.dirty`` that it
was dirty.

The snoop unit queues up to 8 jobs and takes at most one a cycle. The filter
pipeline's job goes first, and ``sf_job_ready`` is high while the queue
holds fewer than 8 jobs at the start of the cycle. The tracker table and the
eviction engine then take turns when both wait, and the tracker table has
the first turn after reset. A job taken into an empty queue is at its head
in the next cycle. The head sends one snoop a cycle while a SNP credit is
held, and the flit is on the link in the next cycle. The head leaves the
queue in the cycle in which it sends its last snoop, or in its first cycle
at the head when it has nothing to send, with or without a credit.

The expectation bit of a home transaction (``exp_trk`` or ``exp_evict``) is
set from the cycle after its job is taken until its last response has been
counted.

The unit counts up to three responses a cycle, one on each port of
``snp_rsp_valid`` (port 0 from DAT, ports 1 and 2 from RSP lanes 0 and 1).
The ports are taken in that order. A response is counted when its home
transaction still owes one after the earlier ports of the cycle have taken
theirs, so a count falls by the number of responses of the cycle but never
below zero. For each port the unit compares the entry's count with the
number of earlier ports that name the same entry, using one bit per entry
and per possible number (``owed_above``), so no adder sits in front of the
compare. Only counted responses set ``fwd``, ``data`` and ``dirty``. Every
response that is not counted is dropped, and an ``ErrRspUnexpected`` event
follows in the next cycle on the error port of the same number. Finished jobs
report ``done`` one a cycle, in round-robin order over the home
transactions, so a finished job waits at most ``NumTrk + NumEvict - 1``
cycles for its turn.

Eviction engine
~~~~~~~~~~~~~~~

``shn_sf_evict`` holds ``NumEvict`` eviction entries. S4 hands it the victim
of an allocating miss in a full set (``victim_valid``), or of a maintenance
flush, whenever ``evict_free`` is high, and it takes the lowest free entry
in that cycle. ``evict_free`` is high when an entry was free at the end of
the previous cycle, and S4 cancels an allocation that needs a victim while
it is low (``dec.retry`` with ``dec.evict_wait``). The tracker then holds its
replay until it sees ``evict_free`` high.

The hazard unit keeps no copy of the victim lines. Its CAM reads the line
of every entry from the eviction engine (``evict_addr``), which holds it
from the cycle after S4 until the entry frees. The hazard unit ignores the
line of an entry that it does not hold.

An entry goes through these steps, each taken by one entry a cycle:

1. In the cycle after S4 the entry is inserted into the hazard unit under
   the victim line, and its data buffer slot (``NumTrk + e``) is marked
   empty.
2. The hazard unit raises ``evict_wake`` once the entry heads its chain.
3. The back-invalidation goes to the snoop unit as one job with home
   transaction ID ``evict_htxn(e)`` and the home node as requester.
4. The snoop unit reports ``done`` after the last response. SnpRespData has
   already been written to the slot by then.
5. If the recalled line was dirty, the slot is posted to the writeback
   buffer through the AXI master's eviction port, which goes ahead of the
   tracker table's writes.
6. The entry releases its line in the hazard unit and frees.

When several entries wait for step 3, or several for step 5, the engine
serves them in round-robin order. It takes the lowest waiting entry above
the one it served last for that step, or else the lowest waiting entry, and
both pointers start at entry 0 after reset. No entry therefore waits
behind more than ``NumEvict - 1`` others for either step.

The hold of an entry, from the cycle after S4 to its release, is given
below for an entry that heads its chain at once, with the fabric hop of 4
cycles that the performance tests assume and an agent that answers in the
cycle after the snoop arrives.

============================== ======== ==================================
Step                           Cycles   Notes
============================== ======== ==================================
S4 to the wake of the entry    4        insert register, hazard compare
                                        and insert, wake register
job to SNP flit                3        job queue, fan-out, SNP register
snoop and response on the link 9        two hops and the agent
response to ``done``           4        RSP input, count, done register
release                        1
total, clean line or no data   21
post of a dirty line           4        slot read, writeback buffer fill
total, dirty line              25
============================== ======== ==================================

Each further sharer adds one cycle of fan-out. A slice whose filter is full
evicts once per allocating miss, and an agent that streams reads drops its
clean lines silently, so every miss of such a stream evicts a clean line.
The R-channel targets (85% large, 45% small) then need 0.85 and 0.45
evictions a cycle, which at 21 cycles each takes 18 and 10 entries. The
buffer therefore has 32 entries in the large build and 16 in the small
build, which sustain 1.5 and 0.76 clean evictions a cycle (1.28 and 0.64
dirty ones). The data buffer keeps its macro count, because its slot count
stays within the same macro rows.

Inbound responses
~~~~~~~~~~~~~~~~~

``shn_rsp_rx`` registers every flit of the two RSP lanes and of DAT before
it is classified, so the valid and flit inputs reach only flops. The three
heads leave in every cycle in which they are valid, so no head waits for
another and each lane runs at one flit a cycle. A head therefore never
stays longer than one cycle, and the input register is the whole receive
buffer of its link. The credits advertised (``RspInDepth`` per lane and
``DatInDepth``, 12 each in the product builds) cover the credit loop of the
link, not storage. Every head has its own snoop response port and its own
error port, and responses that name the same home transaction in one cycle
are resolved by the snoop unit.

A flit holds its credit while it is in the input register, and the credit
then passes the owed count (``rsp_owed_q``, ``dat_owed_q``) and the credit
register to the port. The two RSP lanes and DAT have the same timing:

======= ==========================================================
Cycle   Flit and its credit
======= ==========================================================
t       flit at the port
t+1     flit in the input register, leaves it
t+2     credit in the owed count
t+3     credit pulse on ``rsp_credit_o[l]`` or ``dat_credit_o``, or
        later for DAT while a data buffer write waits
======= ==========================================================

With a 4-cycle fabric hop each way, a credit pulsed in cycle c reaches the
agent in c+4, can be spent in c+5, and its flit reaches the port in c+9.
The loop from a flit at the port to the next flit on the same credit is
therefore 12 cycles on each lane and on DAT, and 12 credits carry one flit
a cycle. In the first cycle with ``init_busy`` low, the owed count is
loaded with the whole depth, and its credits are pulsed one a cycle from
two cycles later.

DAT credits are also paced by the data buffer. In every cycle in which
``dat_hold_i`` is high, the DAT credit stays in ``dat_owed_q``, and no DAT
credit is pulsed in the next cycle. The credits held back are pulsed one a
cycle once the hold drops, so none is lost. With the two 4-cycle hops, a
hold that rises in cycle h lets the flits of credits pulsed up to h reach
the port until h+9, and DAT is then absent from the port from h+10 until
10 cycles after the hold drops. The RSP lanes are never held.

A CompAck is taken when ``ack_exp[t]`` is set and its source is the
requester of tracker ``t``, WriteData when ``wdata_exp[t]`` is set and its
source is that requester, and a snoop response when the snoop unit's
expectation bit for its home transaction is set. The requester of every
tracker is kept in flops, written at allocation, because a CompAck is
matched in the cycle it is in the input register. Each lane has its
own CompAck port (``compack_valid[l]``, ``compack_trk[l]``), valid in that
cycle, so the match has the same depth as with one lane. When both lanes
ack one tracker in one cycle, lane 0 is kept and lane 1 is dropped, because
the tracker owes one CompAck.

WriteData is written to the slot as requester data, SnpRespData as fill
data. The WriteData of an Atomic goes to the atomic unit instead. A second
WriteData for a tracker whose first one is still in the output register is
dropped, because the tracker clears ``wdata_exp`` a cycle later. Any other
flit is dropped and logged as ``ErrRspUnexpected`` on the error port of its
head (0 for DAT, 1 and 2 for the lanes). It never changes a tracker or a
slot.

Data buffer
~~~~~~~~~~~

A requester-data write sets the byte-valid bits of the bytes it writes. A
fill write writes only bytes whose valid bit is clear, and then sets them.
A read accepted in any cycle after a write was accepted returns data that
includes that write, ``BufRdLat`` cycles after the read was accepted, with
the byte-valid mask. A clear resets the mask of a slot at allocation.

The line RAM takes one write a cycle from three ports:

================ ==================== ========================================
Port             Source               Data
================ ==================== ========================================
``BufWrRx``      ``shn_rsp_rx``       WriteData as requester data, SnpRespData
                                      as fill data
``BufWrAtomic``  ``shn_atomic``       atomic result as requester data
``BufWrMem``     ``shn_axi_master``   memory read or forwarded line as fill
                                      data
================ ==================== ========================================

``BufWrRx`` is never refused and wins every cycle in which it is valid,
because inbound DAT has no backpressure. The other two ports share the
cycles without a receive write in round-robin order. A write held on one of
them is therefore taken in the first cycle without a receive write, or in
the second when both ports wait. A run of n receive writes in consecutive
cycles delays such a write by n cycles, or n+1 for the second port.

While ``BufWrMem`` waits, the AXI master keeps the beat in its data stage,
so at most one more beat enters its R register and R then stops, and no
forwarded line moves on. A read beat uses this port only when its line
cannot go straight to the requester, for example an Atomic, a tracker whose
snoop job is still open or a beat that egress refuses. While ``BufWrAtomic``
waits, the atomic write queue fills and X0 stops once the queue could
overflow, so the trackers of later Atomics wait for execution.

A receive run lasts as long as the agents keep DAT busy with expected data.
A waiting write is therefore bounded by pacing the DAT credits, with the two
signals below.

================ =============== ==============================================
Signal           Unit            Meaning
================ =============== ==============================================
``wr_wait_o``    ``shn_databuf`` high in the cycle after one in which
                                 ``BufWrMem`` or ``BufWrAtomic`` was valid and
                                 not granted
``dat_hold_i``   ``shn_rsp_rx``  driven by ``wr_wait_o``, keeps the DAT
                                 credits in the owed count
================ =============== ==============================================

The flag is taken from a flop, so the arbitration and the write sources
stay out of the credit path of ``shn_rsp_rx``. A write refused first in
cycle s raises the hold from s+1. From then on, the receive port writes at
most ``DatInDepth`` (12) more times, because no DAT credit leaves the owed
count while the hold is high. The 13 cycles from s+1 to s+13 therefore
contain at least one cycle without a receive write. A write that waits
alone is taken no later than cycle s+13, and the second of two waiting
writes no later than s+14. The hold stays high for one cycle after the last
waiting write is taken, which delays one DAT credit by a cycle.

Memory side
~~~~~~~~~~~

ARID is the tracker index; every read is one 64-byte beat. Every write uses
AWID 0, so B responses return in order. The R beat is taken into an input
register (ID, data and the error bit of RRESP) before anything decodes its
ID, so the R inputs reach only flops. ``r_ready_o`` is high while that
register is empty or its beat moves on in the same cycle, and it never
depends on ``r_valid_i``. In the beat's first cycle in the register the
master reports its tracker on ``rd_arrive``, from flops. The tracker table
reports the tracker grantable in the same cycle, from its own register,
when ``bypass_ok`` and the bypass grant condition held as the beat entered
the register. The beat moves on to the data stage once
that stage is free and no forwarded line waits, and the master then asks
for the tracker's CompData header (``hdr_req``, with ``hdr`` one cycle
later). It bypasses only when ``hdr.bypass_ok`` is set and egress takes the
flit in that cycle, so CompData leaves two cycles after the R handshake at
the earliest. ``rd_done`` follows once
the line is in the slot, or once it has been sent straight to the requester
(``bypassed``). A line forwarded from the writeback buffer is not reported
on ``rd_arrive``, and its tracker is reported grantable by the arbiter after
CompData. ``wr_req`` copies a slot and its
byte-valid mask into the writeback buffer as data and strobes;
``wr_posted`` follows, after which the tracker may complete.

AW is issued for the oldest filled entry. Its data is then read from the
writeback buffer into a W queue of four beats, whenever forwarding does not
need the read port. The queue keeps every beat in its own register file and
drives W from the read register, so a beat reaches W three cycles after its
read and the four entries still cover the loop from a W handshake to the
next beat at one beat a cycle.

Atomic unit
~~~~~~~~~~~

``shn_atomic`` holds the operand buffer of ``NumAtomic`` entries (8 in both
product builds) and the arithmetic pipeline. An Atomic's tracker uses it in
three steps, each through an arbiter of the tracker table:

1. After its lookup the tracker asks for an operand entry
   (``opnd_req``). The unit grants the lowest free entry, one a cycle,
   and records the tracker index in it. The operation, size and offset of
   the tracker's request are kept in a small RAM written at allocation and
   are copied into the entry in the next cycle. Only then does the tracker
   send DataReq.
2. ``shn_rsp_rx`` sends the WriteData of a tracker whose ``opnd_exp`` bit
   is set to the unit (``opnd_wr``) instead of the data buffer. The unit
   finds the entry by a compare of the tracker index over all entries and
   writes the 64-bit word that holds the operand and the 64-bit word at the
   same place in the other half of the line, which holds a compare value,
   into a register file of one 128-bit word per entry. This port is never
   refused, because the entry was reserved before DataReq.
3. Once CompData has left the slot, the tracker asks for execution
   (``exec``). The unit frees the entry as it takes the request, so an entry
   is held only from DataReq to execution. An Atomic whose memory read
   failed asks with ``discard`` set, and the entry is freed with nothing
   read or written.

Execution runs one Atomic a cycle through these stages:

======== ====================================================================
Stage    Work
======== ====================================================================
X0       entry compare, slot read request on ``BufRdAtomic``, entry freed
X1       slot read in flight, operand words read from the register file
X2       slot data and operand words return. The 64-bit word at the offset
         and its 32-bit half are selected, and the three operands are
         extended to 64 bits, signed for the signed minimum and maximum,
         else unsigned.
X3       64-bit add, equality and signed and unsigned less-than, in parallel
X4       result chosen by the operation and placed at the offset, with the
         byte mask of the operand, into the write queue
======== ====================================================================

The write queue (8 entries) writes the new operand bytes into the slot on
``BufWrAtomic`` as requester data, leaving the rest of the line alone. The
unit then raises ``alu_done`` for the tracker, which posts the slot to the
writeback buffer. A counter of Atomics between X0 and the end of the queue
holds X0 while the queue could overflow, because the data buffer read
cannot be stalled once issued. Note that an entry freed at X0 keeps its
operand words until they are read at X1, because a new reservation copies
its request fields a cycle later and operands can only be written after
that.

The tracker sends CompData from the slot before it asks for execution, so
CompData carries the old line and the unit never has to keep the old value.
The order within one Atomic is lookup, operand entry, DataReq, WriteData,
snoop responses and line in the slot (in any order), CompData, execution,
post, release. Atomics of different trackers overlap in every step.

The unit is reset with the slice. A reset in the middle of an Atomic
drops its entry together with its tracker.

Egress
~~~~~~

Outbound RSP takes the tracker table and ingress in round-robin order, with
ingress first after reset. The flit chosen is on the link in the same cycle, because both sources hold it
in registers. Outbound DAT takes memory data bypassed from the AXI master
first, then slot reads requested by the tracker table. A bypassed line is
also on the link in the cycle egress takes it, while a slot read goes
through the output register. A bypass is therefore refused only in a cycle
in which that register holds a slot flit. Egress reserves a link credit
before it reads a slot, so a read slot never waits for a credit. It sends
the bytes whose valid bit is clear in the slot as zero, because an error
answer from a cleared slot must carry zero data.

Maintenance
~~~~~~~~~~~

``shn_maint`` checks each write to ``SHN_FLUSH`` and ``SHN_OFFBOARD`` and
starts ``shn_maint_ctrl``, which runs one operation at a time. The
sequencer offers operations to S0 on ``maint_valid``, and S0 takes one
(``maint_ready``) in a cycle in which it takes no replay and no new
request. An operation that has waited two cycles on the port is urgent:
in its third cycle S0 takes it ahead of a replay and a new request, and
stays idle if its own set is held. A new request passed over in this way
is replayed, and a replay waits in its register. A stream of requests
therefore cannot hold off a flush or an offboarding, and an operation
waits at most three cycles for S0 while its set is free. The filter pipeline registers the operation and takes it from
that register, no earlier than in its second cycle on the port, so that
the compare of its set with the sets in flight starts at flops. The
operation must therefore hold until it is taken, which costs each one a
cycle. S4 answers each operation taken with exactly one ``maint_done``,
in order. ``shn_sf_maint`` computes that answer from the corrected set: the way
to remove, the victim image handed to the eviction engine, the entry left in
the way, and ``more`` when another way of the set still records the agent.
A result with ``full`` changed nothing (the eviction buffer was full), and
the operation is offered again. An eviction entry taken at S4 shows in the
eviction engine's valid vector from the next cycle on. A flush therefore
waits for the one entry that was free in the cycle of its result and is
valid in the next, because S4 moves at most one victim a cycle.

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
at the head of its buffer, so a request that was buffered before the command
is also refused. A check on entry alone would let such a read take a tracker
after the command, which offboarding does not wait for, and give the agent a
line that the sweep can miss. A read from that agent, or any request from an
inactive caching agent, is marked ``ReqErrAgent``, and such requests never
get RetryAck. They take a free tracker as given in :doc:`protocol` (Requests
that are never retried), even one that a grant counts on, because the
resends of the waiting classes may be queued behind the request. A request
sent with ``allow_retry`` clear and no grant outstanding to its agent and
class takes the same path, because it must not be retried either.
``offb_clear`` tells the sequencer that the agent has no retry counted in
any class, no grant that a resend has not used and no resend waiting in the
REQ buffer. It is registered from the ingress state and therefore lags by
one cycle.

Each slice has ten error sources: ingress, three in the response receiver,
three in the snoop unit, the filter pipeline, the AXI master and the tracker
table. ``shn_maint`` adds, for each code, the number of sources that report
it in a cycle to that code's counter, with an increment wide enough for
every source at once. The log takes one event of the cycle, the lowest
code, and among equal codes the lowest source. The events are registered
in ``shn_maint`` before the count and the pick, because some sources drive
them from a slice input in the same cycle. A counter and the log therefore
change two cycles after the event.

Pipelines and latency budget
----------------------------

The filter pipeline takes one operation a cycle. A stage holds at most one
32-bit add with light muxing (1.1 ns of the 1.667 ns cycle at the slow
corner). The CAM compare and its reduction are therefore separate stages,
and the SECDED check of a set and the 64-bit atomic add have a stage each.

======== ====================================================================
Stage    Work
======== ====================================================================
In       input registers for the replay and the new request.
S0       arbitration between replay, new request, maintenance and the
         initialization sweep, in that order, from registers only. An
         urgent maintenance operation goes first (Maintenance). A
         candidate is skipped when an operation in S1 to S5 holds its set,
         when two entries of the write queue hold its set, or when the
         write queue is full and holds its bank.
S1       bank access. The bank's request registers hold the read. The
         write queue reads the image of a set taken with one queued image.
         The writeback buffer compare is requested.
S2       set word from the bank or the write queue, SECDED check and
         correction of the 16 entries, check bits included, and of the LRU
         field. The AXI master compares the line with its writeback buffer.
S3       tag match, sharer decode, LRU victim, writeback buffer match.
S4       decision. Cancel if the hazard unit chained the request, if a
         replay went stale, or if a victim is needed and no eviction entry
         is free. First AR and first snoop job pushed, victim to the
         eviction buffer, decision to the tracker.
S5       new entry encoded and placed in the set image (in the victim's
         way after an eviction), LRU field encoded, write queue load. The
         other ways keep their corrected codewords from S2, and an
         uncorrectable way is written back as it was read. A maintenance
         eviction writes its way with what stays of the entry (free after
         a flush) and leaves the LRU order alone.
======== ====================================================================

Every bank is a ``shn_ram_1p`` with its request registered at each macro
column (``RequestReg``), so the S0 choice drives flops only and never the
enables of a row of macros. A read taken by S0 reaches the macros in S1 and
its set word leaves them in S2, where it goes straight into the SECDED
check. The check has room for this because the macro output is valid about
220 ps after the clock at the slow corner, so the registered request costs
no cycle. The write data is not registered in the bank (``LateWdata``).
Instead each bank has a write word register of its own, which takes the
image of the drained entry from the write queue in the cycle of the
request. The word therefore reaches the macros from flops in the next
cycle. During the sweep the register takes zero.

The write queue holds 4 sets. In every cycle the oldest queued write whose
bank S0 does not read goes to its bank, so a read of one bank never blocks
the writes of the other three. When that write is the oldest entry, the
oldest entry of another bank goes to its bank in the same cycle, unless S0
reads that bank. The second write is needed because every lookup pushes
one write, so a queue that drains one write a cycle only keeps pace with
the pipeline. On random sets such a queue fills whenever its writes wait
on the read bank, and each full-queue stall costs a lookup cycle that a
saturated stream never wins back. A full queue stalls reads of the banks it
holds, so that it drains. A write passes the same request registers as a
read, so it reaches the macros one cycle after it leaves the queue.

A lookup of a set that has one image in the queue takes that image instead
of the bank's word. S0 compares the set of each candidate with every
entry, and passes the slot of the one match to the queue. The lookup still
reads its bank, which keeps the entry from draining in that cycle and its
slot from being refilled in the next. In S1 the other read port of the
queue is read at that slot instead of at its drain candidate, and the image
is registered for the SECDED check in S2, where it takes the place of the
bank's word. In that S1 cycle the other port serves no drain, unless its
drain candidate is the entry that was read, so only the head can drain.
The port is shared because a separate read mux for S2 would be as wide as
the set word. A queue read therefore costs at most one cycle of the other
port and never holds back a lookup. Lookups of one set are at least 6
cycles apart: 5 cycles of hold in S1 to S5, and the take in the first cycle
in which the image is queued. On random sets a
lookup that meets its set again in the queue is not delayed, just as on
sequential streams, where this never happens.

A lookup that read its set from the queue pushes a new image at S5. When
reads of the bank have kept the older image in the queue until then, the
queue holds two images of the set. Both lie in one bank, and only the
oldest entry of a bank can drain, so they reach the bank in the order of
their lookups. A candidate whose set has two queued images is held at S0
until the older one drains, because the queue reads only one matching
slot. The queue therefore never holds three images of one set. The hold on
two images and the full-queue stall are the only stalls that the write
queue causes, and the pipeline model contains exactly these and the queue
read.

The first drained write is either the oldest entry or, when S0 reads the
oldest entry's bank, the oldest entry of another bank. The second is always
that oldest entry of another bank. Both candidates are chosen a cycle ahead,
so the two read ports of the queue (head and other) are addressed from
registers and never from the S0 choice. A bank whose number is the
registered bank of the other entry takes the other port's image into its
write word register, and every other bank takes the head's image. The head
and the other entry never share a bank, so this select does not depend on
the S0 choice either, which only decides which of the two entries drain.

Every read must see the newest write of its set. S0 therefore never takes a
set that is in S1 to S5, reads a set with one queued image from the queue,
and holds a set with two. A set without a queued image is read from its
bank, which never drains a write in the cycle of a read. A set can be read
from the bank from the cycle after its image drains, because the write
reaches the macros in that cycle and the read one cycle later. The
assertions ``one_lookup_per_set_a``, ``queued_set_read_a``,
``queued_one_image_a`` and ``no_drained_set_read_a`` of ``shn_sf_pipe``
check this rule in every simulation, and the unit testbench compares each
set word at S2 with the last image pushed for that set.

The filter pipeline drives a performance probe named ``wq_stall``. It has
no port, and you reach it at the hierarchical path ``u_sf_pipe.wq_stall``
inside each slice (``g_slice[0].u_slice.u_sf_pipe.wq_stall`` from
``shn_top``). The probe is high in every cycle in which the write queue
alone holds back a valid S0 candidate (the replay, the new request or a
maintenance operation). A candidate whose set is also held by an operation
in S1 to S5 does not count.

=============================== ==============================================
Cause                           Condition on the candidate
=============================== ==============================================
two queued images               two entries of the write queue hold its set
full queue                      the queue holds 4 sets, one of them in its bank
=============================== ==============================================

Reads win the bank port over the queue, so a candidate is never held back
because its bank is written in that cycle, and a set with one queued image
is read from the queue. A count of ``wq_stall`` cycles therefore measures
the hold on two queued images and the full-queue stall, and nothing else.

The banks are written a whole set at a time. The ASAP7 macros have no
write mask, and a set word of the small build shares each 256-bit macro
between four ways, so a write of one way and the LRU field would need a
macro per way (68 instead of 16 in the small build) or a read before each
write. The write queue therefore holds set images, in one array of 5 slots
of flops (``image_q``), from which both the drains and the queue read are
served. The images are not held in register file macros, because in the
placed slice the output pins of those macros drove long nets with no buffer
near the macro, and these words must reach all four banks and S2. In the small build the
array holds 5 images of 960 bits, and the four bank write words add 4 more.
The array is a packed array, so that the layout flow's synthesis does not
infer a memory from it. Its entries stay in their slot from push to drain,
with an age matrix for the drain order, and it holds at most two images of
one set. A push goes to the lowest slot that was free at the start of the
cycle, so a slot drained in a cycle takes no push in that cycle. The fifth
slot keeps room for a push while 4 sets wait.

The latency of an unloaded request counts the cycles after the one in which
``req_valid_i`` is high, up to the cycle in which the output is valid. The
flit is in the REQ input register in that first cycle and in the head
register of the REQ buffer in the second.

=========================== ======================================== ======
Path                        Stages                                   Cycles
=========================== ======================================== ======
request to ``ar_valid_o``   REQ buffer head, ingress with CAM        8
                            compare (allocation, into the S0 input
                            register), S0, S1, S2, S3, S4 into the
                            AR queue, AR register
request to ``snp_valid_o``  as above to S4, snoop job queue, SNP     9
                            register
=========================== ======================================== ======

The S0 input register keeps the tracker request field RAM and ingress out
of the path through the S0 choice to the bank request registers. It and the
REQ input register cost one cycle each on both paths. The interface allows
8 and 9 cycles, so no margin is left (``make test``, top tests ``lat_ar``
and ``lat_snp``).

A streaming read holds its tracker from one allocation to the next for the
cycles below, under the test conditions of the test plan (4-cycle fabric
hops, 80-cycle memory) and with no other traffic in the way.

=============================================== ======
Step                                            Cycles
=============================================== ======
allocation to the AR handshake                  6
AR handshake to the R beat taken                81
R beat to CompData on the DAT link (bypass)     2
CompData to CompAck at the RSP port             9
CompAck in the RSP input register, release      1
release register shown, tracker allocated again 1
total                                           100
=============================================== ======

When every tracker is held, the next user of a tracker is a retried
request. The tracker is grantable in the cycle after the R beat, when the
beat is in the R input register, and a grant counts on it in that cycle.
The CreditGrant is on the RSP link one cycle later, and the resend reaches
the REQ port 9 cycles after that. It passes the REQ input register and
reaches the head two cycles after it reaches the port, which is also the
cycle in which the release register shows the tracker. The resend takes
that tracker, or any shared tracker that was freed earlier. Both round trips therefore end in the same cycle, and the hold is
100 cycles. With one QoS class in use, 45 trackers of the small build and
125 of the large build can be held at once. The small build therefore
sustains 45 lines in 100 cycles, exactly its 45% target, and the large
build does not run out of trackers on this traffic. Every further cycle
from allocation to AR, from the R beat to the grant or to CompData, or
from CompAck to release costs the small build about 0.45% of R-channel
use.

With a full filter, each line also needs the SnpResp of its victim on the
inbound RSP link, so the two RSP lanes carry two flits a line between
them. The small build measures 45.0% with an empty filter and 45.0% with a
full one, and the large build 100.0% with both (``make test``, top tests
``perf_stream`` and ``perf_stream_full``).

Departures from the architecture
--------------------------------

A CreditGrant counts on a pool of trackers instead of keeping one tracker
for the resend, and a request that is never retried may take a tracker
that a grant counts on. :doc:`protocol` (Retry and credit grant) gives the
hang that a kept tracker allows. Counting also takes the tracker index out
of the grant, so the grant stage no longer picks one tracker out of every
grantable one.

The ID of an AXI R beat passes the tracker select of the grantable report
before it reaches a flop, although the architecture (Budgets) lets an input
port pass only a few gates. Selecting the tracker from the R register
instead would put the select and the grant into one cycle, which missed
600 MHz, or add a cycle to the tracker hold of every retried read, which
the small build's streams cannot spare. The select and the register of
the report fit in the cycle that is left after the 500 ps input delay of
the constraints, with about a quarter of the cycle to spare.

CompData of an Atomic carries the line as it was before the operation,
not the old operand alone. The tracker sends it from the slot before the
arithmetic unit writes the new operand there, so the unit needs no second
copy of the line or a data path of its own to egress.

The slot keeps the line and receives only the new operand bytes, so the
line is written to memory with every strobe set. A failed compare or a
minimum or maximum that keeps the old value still writes the line, because
it may be dirty data recalled from its owner.

An Atomic on E or O whose owner answers SnpCleanInv without data reads
memory. The architecture reads memory only on I and S, which would have
left the slot empty when an E owner had dropped its clean line.

The registered release does not match CompAck as it enters the RSP buffer
and does not free the tracker at its last data. Instead the users of the
release register act on it in the cycle it is shown, which keeps the hold
of a streaming read at the same length as with the release of the CompAck
cycle. The hazard unit frees the line one cycle later than before, which
delays only the wake of a chained successor.
