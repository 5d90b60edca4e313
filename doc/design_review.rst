Design review
=============

The slice architecture was reviewed before any RTL was written, by working
concrete cases through it: operations that meet on one line or resource,
full queues, errors and resets in mid-operation, and the budgets. Each row
below is a case that broke the plan as first written, the fix that was made
and the test or run that covers it. Rows DR-1 to DR-11 come from the first
review of the architecture and rows R2-1 to R2-5 from a second review of the
amended plan. Tests are top-level tests (``+TEST=<name>``), described in
:doc:`testplan`.

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - An Atomic's operand was written to the line slot as requester data,
       so the memory line filled only the other bytes and the ALU read its
       own operand as the old value (add 3 to 5 returned 3 and wrote 6).
     - high
     - Operands go to the atomic operand buffer and never to the slot.
       DataReq is sent at lookup once an operand entry is reserved.
     - ``dr1_atomic_operand``
   * - DR-2
     - An Evict from an E owner crossed SnpSharedFwd, which left the owner
       in O. The Evict then changed nothing, so the filter kept an owner
       that no longer held the line.
     - high
     - An Evict from the recorded owner removes it in E or O (E to I, O to
       S). Memory is current because only a clean line is evicted.
     - ``rows_wb``, ``wb_cross_fwd``
   * - DR-3
     - A partial write to an uncached line was posted with strobes, and a
       later read forwarded from that buffer entry got undefined bytes.
     - high
     - Only full-line entries forward. A read whose newest match is partial
       waits for its B response and then reads memory.
     - ``dr3_partial_wbb``
   * - DR-4
     - A ReadUnique on an S line got its memory data back early and sent
       unique CompData while an invalidation ack was outstanding, so a
       sharer still read the old value after the new owner wrote.
     - high
     - R data goes straight to the requester only when the grant condition
       already holds. Otherwise it waits in the slot.
     - ``dr4_bypass``
   * - DR-5
     - A stale WriteBack, or a transaction awaiting snoop responses, freed
       its tracker early. The tracker was reused and took the late
       WriteData or ack of the old transaction.
     - high
     - A transaction completes only when everything owed to it has
       arrived, and a unique grant waits for every invalidation ack.
     - ``dr5_owed``, ``dr5_writes``
   * - DR-6
     - An agent being offboarded had a retried request waiting. After it
       was powered down its class's reserved tracker was granted to it and
       never used, so the class could starve.
     - medium
     - Offboarding waits until the agent has no waiting retry and no
       outstanding grant, and its reads are answered with the error flag
       instead of RetryAck.
     - ``offboard_retry``
   * - DR-7
     - The large layout slice came to about 130,000 cells, about twice what
       routes in the available memory, and the small slice had little
       margin.
     - high
     - Tracker request fields, writeback buffer data and byte masks go to
       register-file macros. The large slice is placed unit by unit if it
       still does not route.
     - ``make synth``, ``make pnr``
   * - DR-8
     - The tracker hold budget left out the CompAck and resend round trips.
       Once every tracker was held, reads were retried and R-channel use
       fell to about 50%, and the small build sat at 45% to 47%.
     - high
     - A tracker is granted to a waiting requester once it waits only for
       CompAck. Budgets count usable trackers per class, and the fabric hop
       latency of the performance tests is fixed.
     - ``perf_stream`` (the small build misses its target, a known
       issue), ``retry_grant``
   * - DR-9
     - The first AR and snoop of a decision passed the tracker table's
       arbiter, giving 9 cycles to AR and 10 to a snoop.
     - high
     - S4 pushes the first AR and snoop job into flow-through queues, and
       the writeback buffer compare runs in S2 and S3 (7 and 8 cycles).
     - ``lat_ar``, ``lat_snp``
   * - DR-10
     - S4 held the decision, sharer update, SECDED encode and placement,
       about 2.2 ns against 1.667 ns.
     - medium
     - Stage S5 does placement, encode and the write queue load. The
       same-set hold covers S1 to S5.
     - ``make synth`` timing at 600 MHz (the large build misses it, a
       known issue)
   * - DR-11
     - The error list promised to detect duplicate snoop responses, which a
       response count cannot see while other responses are outstanding.
     - medium
     - Only responses to idle trackers, with none outstanding, or of the
       wrong type or source are detected. Agent rule 1 and the exact-once
       proof exclude duplicates.
     - ``proto_err``, ``make formal``
   * - R2-1
     - In coarse mode a group bit covering the owner sent it SnpInv, which
       destroyed the only dirty copy in the first phase of a ReadUnique on
       O.
     - high
     - The fan-out never includes the requester and never sends SnpInv to
       the recorded owner. The response count follows the same mask.
     - ``coarse_owner``
   * - R2-2
     - Offboarding reported done while a transaction that had looked up
       before the sweep still had to snoop the departing agent for its
       data.
     - high
     - After the sweep, offboarding waits for every tracker and eviction
       entry active at that time, and reports done only when every snoop
       sent to the agent has been answered.
     - ``offboard_inflight``
   * - R2-3
     - A sharer dropped its copy silently while its CleanUnique waited. The
       dirty owner was then invalidated and the requester got Comp without
       data, so the line was lost.
     - high
     - The requester keeps its copy from CleanUnique until Comp or CompData
       and gives it up only to a snoop.
     - ``cu_keep``
   * - R2-4
     - Requiring Evict for every clean E line cost a second request and
       filter operation per streaming read and held R-channel use near
       50%.
     - high
     - Clean E lines may be dropped silently. A forwarding snoop that finds
       the line gone is answered without data and the home serves the
       requester from memory.
     - ``silent_e``, ``perf_stream``
   * - R2-5
     - An Atomic whose memory read returned an error wrote the line it had
       computed from bad data back to memory as good.
     - high
     - The memory write is cancelled, CompData carries the error flag and
       the line is released.
     - ``atomic_rresp``

Two-lane response review
------------------------

The change that gives the agent-to-home RSP channel two lanes, registers
the tracker release and lets any idle bank drain the write queue was
reviewed in the same way. Its rows follow.

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-12
     - Two agents hammered one line. The CompAck of B completed its tracker
       and the release sat in the release register, while A's new
       ReadUnique compared against the line, still saw B's tracker and was
       chained behind it. That tracker never released again, so A and every
       later request on the line hung. An eviction entry inserted behind it
       in the same window never freed either.
     - high
     - A CAM hit on an entry whose release is in the register, or that is
       released in the cycle of the compare, is ignored when a new tracker
       is linked and when an eviction entry is inserted.
     - unit test ``hazard`` (small, large), ``lanes_release``,
       ``perf_hammer``
   * - DR-13
     - The write queue drained only its oldest write, which waited whenever
       S0 read that write's bank. On random sets this capped the pipeline
       near 0.8 operations a cycle, below the 0.85 that the large stream
       needs. Sequential streams rotate the banks and hid it.
     - high
     - The oldest queued write whose bank S0 does not read drains in every
       cycle, and beside it the oldest write of another bank that S0 does
       not read. Only the oldest entry of a bank drains, so writes to one
       set drain in order.
     - unit test ``sf_pipe`` (small, large), ``perf_stream_random``,
       ``sf_pipeline`` and ``sf_pipeline_wq1`` in ``make model``
   * - DR-14
     - The small build had no margin at 45% with a full filter, and a
       registered release added a cycle to the tracker hold of every
       streaming read, which took it below its target.
     - high
     - Ingress, the hazard unit and maintenance act on the release register
       in the cycle it is shown, so a tracker is allocated or granted again
       in the same cycle as with the release of the CompAck cycle. A
       tracker that owes only CompAck is released in the cycle after the
       CompAck, from either lane.
     - ``perf_stream``, ``perf_stream_full``, ``lanes_two_acks``,
       ``dr8_grant``, unit tests ``tracker_table`` and ``ingress``
   * - DR-15
     - A tracker expected one SnpResp. Lane 0 carried it and lane 1 a
       duplicate in the same cycle. Each passed a check against a count
       that was not zero, the count fell by two and wrapped, and the
       tracker never completed, with nothing logged.
     - medium
     - A count falls by no more than it owes in a cycle. Responses are
       counted in the order DAT, lane 0, lane 1, and the surplus is
       dropped with one ``ErrRspUnexpected`` event per response, each
       counted, while the log keeps one.
     - unit tests ``rsp_rx`` and ``snoop`` (both builds),
       ``lanes_duplicate``, ``lanes_unexpected``, ``lanes_evict_three``
   * - DR-16
     - The architecture's table of builds gave 16 and 8 eviction entries,
       while 0.85 and 0.45 victims a cycle held about 25 cycles each need
       32 and 16.
     - minor
     - The architecture's table now gives 32 and 16, as this
       specification always had.
     - ``evict_full``, ``perf_stream_full``

One finding was rejected. It held that a streamed victim is an E line
whose owner returns SnpRespData on DAT, so that a second RSP lane gains
nothing. The agent rules let a clean E line be dropped silently (R2-4), so
in steady state the victim's owner answers SnpResp I on RSP beside the
requester's CompAck, and one lane caps the stream at 50%, as measured
before the change. An owner that still holds the line answers on DAT, and
the two lanes serve both cases.

Retry and grant review
----------------------

A review of the retry and grant rules found the case below. The rules that
replace the tracker bound to a grant are given in :doc:`protocol` (Retry and
credit grant).

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-17
     - Every tracker of a slice was busy and more retries waited than
       trackers were busy. A request that is never retried (a resend
       without a grant, or a request from an inactive agent or from the
       agent being offboarded) reached the head of the REQ buffer ahead of
       the resends. It could take only a tracker that no grant held, every
       tracker that became grantable was bound to a grant, and the resends
       waited behind it, so the slice hung.
     - high
     - A grant counts on an available tracker of a pool and names none. A
       request that is never retried takes any free tracker that it may
       use when it reaches the REQ head, even one that a grant counts on,
       and no grant is made from that pool until it is no longer
       over-promised. A resend takes a free tracker of its grant's pool at
       the head and waits there for one. Every busy tracker completes
       without a further request, so the head always gets a tracker.
     - ``head_block_nogrant``, ``head_block_inactive``,
       ``head_block_offboard`` (small, large), ``random_all_no_retry``

Counted grant review
--------------------

The counted grants were reviewed from the specification alone, with cases
that meet a never-retried request, a release, a report or an offboarding in
the same window. The fixes below are those that :doc:`protocol`,
:doc:`microarchitecture` and :doc:`interface` (Agent rules) state for the
counted grants.

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-18
     - The shared pool had no available tracker and class 0 waited with
       agents A and B. A got the reserved grant of class 0, the reserved
       tracker completed, and a class 0 request that is never retried took
       it, leaving the count at -1. When that request was answered the
       tracker was reported grantable, and a grant stage that grants on a
       positive count or a set report bit gave B a second grant on it while
       A's resend was on the link. One reserved grant register per class
       then loses one of the two grants, and A's resend can be refused.
     - high
     - A pool is over-promised by one for each never-retried request that
       takes a promised tracker, and makes no grant until its count is
       positive again. A grant needs a count that is positive, or zero with
       the report bit of the cycle set, and no grant is made in a cycle in
       which such a request takes a tracker. A reserved tracker is promised
       to at most one grant.
     - ``grant_overpromise`` (small, large)
   * - DR-19
     - At the ``SHN_OFFBOARD`` write the REQ buffer held a stalled head,
       another agent's ReadUnique of line L and a ReadUnique of L from the
       departing agent, accepted as retryable on entry. Step 2 counts only
       the departing agent's retries, grants and resends, so it ended, the
       sweep passed L's set while the other ReadUnique held it, and the
       departing agent then became the owner of L. ``OFFB_DONE`` was set with
       the agent still recorded.
     - high
     - Ingress checks the active mask and the agent being offboarded at the
       head of the REQ buffer, so a read buffered before the command is
       refused as well.
     - ``offboard_buffered_pair`` (small, large)
   * - DR-20
     - Every shared tracker waited for a CompAck while a resend waited at
       the head and the REQ buffer filled. A requester that queues its
       CompAck behind a REQ flit of its own, in one ordered outbound queue,
       then never sends it, and the slice hangs. No agent rule covers
       CompAck or forbids waiting for a REQ credit.
     - medium
     - Agent rule 10: an agent sends CompAck, snoop responses and
       WriteData without waiting for a REQ credit or for any request of its
       own. The progress argument cites it.
     - The testbench agents send CompAck, snoop responses and WriteData
       without waiting for REQ credits. No test can break this without
       breaking the rule.
   * - DR-21
     - After ``OFFB_DONE`` a still powered agent sent a ReadShared, which
       took the reserved tracker of its class and was answered with the
       error flag. The interface lets the agent power down once every
       request has its Comp or CompData, so it left without its CompAck.
       The tracker was reported grantable, a reserved grant counted on it,
       and that resend waited at the head for good.
     - medium
     - Agent rule 12: an offboarded agent powers down only once it has sent
       every CompAck that it owes.
     - ``grant_late_ack`` (small, large), with the CompAck sent late. An
       agent that never sends it breaks the rule of the fix, so no test
       can cover that case.
   * - DR-22
     - A tracker that waited only for CompAck was picked by the
       one-a-cycle report in the cycle in which its CompAck decided its
       release. The report reached ingress with the release, and both
       raised the available count, which stayed one too high.
     - low
     - A tracker is reported grantable at least two cycles before its
       release, so it is counted once. A report counts in its own cycle and
       a release of a tracker that was not reported counts from the next.
     - The available count assertions of ingress, which run in the unit
       and top-level tests.
   * - DR-23
     - An agent that received the reserved grant for a retried prefetch
       and dropped the prefetch left the reserved tracker promised for
       good. Its class got no further reserved grant, and the agent's
       offboarding never left step 1. No rule orders the RetryAck ahead
       of the CreditGrant that serves it.
     - low
     - Agent rule 11: every CreditGrant is answered by exactly one resend,
       to that slice, of a retried request of the granted class. The home
       sends the RetryAck of a request before the CreditGrant that serves
       it.
     - The testbench agents resend once for every CreditGrant and check
       that a retried request is waiting. No test can break this without
       breaking the rule.

Protocol model
--------------

The rows below come from the two rumur models (``make model``): the
message-level protocol model (``model/shn_protocol.m``) and the
cycle-by-cycle model of the filter pipeline (``model/shn_sf_pipeline.m``).
Each row is a counterexample the model found against the plan as first
written, or a point that had to be decided to write the model.

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M-1
     - The owner-absent rule was applied to every request, so a WriteBack
       from the recorded owner was treated as stale and its dirty data was
       dropped. The next read of the line returned stale memory.
     - high
     - The rule applies to every request but WriteBack and Evict, which
       see the owner as recorded.
     - ``rows_wb``, ``wb_cross_fwd``, ``case:owner_wb_written``
   * - M-2
     - A forwarding owner sent CompData and SnpResp together, and the
       requester's CompAck reached the home before the SnpResp. The home did
       not expect CompAck yet, dropped it as unexpected and the tracker
       never completed.
     - high
     - CompAck is expected from the decision of the lookup on.
     - ``random_mix``, ``perf_hammer``, ``case:ack_before_snpresp``
   * - M-3
     - A stale WriteBack got Comp before its WriteData had arrived. The
       agent freed its writeback buffer at Comp and then had nothing to
       send for the DataReq still in flight.
     - medium
     - Comp for a WriteBack is sent only once its WriteData has arrived.
     - ``dr5_owed``, ``case:stale_wb_late_data``
   * - P-1
     - An allocation cancelled because the eviction buffer was full, in the
       same cycle that an eviction entry freed, missed the one-cycle wake-up
       and waited forever.
     - high
     - A cancelled allocation replays whenever an eviction entry is free at
       the end of a cycle.
     - ``evict_full``, ``case:evict_buffer_full_wake``,
       filter pipeline model
   * - P-2
     - The snoop job had no way to say that the entry has no owner, so the
       snoop unit left agent 0 (the owner field of an S entry) out of the
       SnpInv set, and agent 0 kept a stale S copy after a ReadUnique. This
       was found by the top-level tests, not by a model.
     - high
     - The job carries ``has_owner``, and only a recorded owner is left out
       of the SnpInv set.
     - ``random_mix``, ``backpressure``

Each counterexample of a model is also a case file of the top-level
testbench (``dv/tests/cases/<name>.case``, run as ``case:<name>``), which
replays it on the RTL and expects every request to complete with every
check passing.

Model variants
--------------

Neither model is run whole. The message-level model with three caching
agents, the I/O agent and two colliding lines did not finish within 300 s
(1.79 million states explored and 1.18 million still queued), so ``make
model`` checks it as four variants. Together they contain every request and
race of the model, but not every combination of them. Every variant also
keeps the simplifications of the whole model: the home acts atomically, the
filter holds a single entry and the sharer field is one pointer that
overflows to a coarse bit. The home's answer to a read, CleanUnique or I/O
request, the CompAck that follows it and a snoop response without forwarded
data are delivered in the step that sends them.

============================ =============================================== ==============================
Variant                      Scope                                           Leaves out
============================ =============================================== ==============================
``proto_ag3``                3 caching agents, 1 line                        evictions, the I/O agent
``proto_ag2``                2 caching agents, 2 colliding lines             the third agent, the I/O agent
``proto_io``                 2 caching agents and the I/O agent, 1 line      evictions, the third agent
``proto_io_evict``           1 caching agent and the I/O agent, 2 lines      sharing between caching agents
``sf_pipeline``              2 trackers, 1 eviction entry, a write queue of  the full-queue stall
                             2, 5 lines in 3 one-way sets and 2 banks
``sf_pipeline_wq1``          as ``sf_pipeline`` with a write queue of 1      the drain order among queued
                                                                             writes, the second drain, the
                                                                             queue read
============================ =============================================== ==============================

Both pipeline variants leave out maintenance, the initialization sweep,
SECDED and the LRU order. With two trackers a write queue of two can never
be kept full, because only a third lookup in flight can stop its oldest
write from draining, so the full-queue stall is reached only with a queue
of one. A full queue of one stalls every read of the bank that holds its
entry, so that variant never reads a set from the queue. Neither variant
keeps an image in the queue long enough for a second image of its set, so
the hold on two queued images is covered only by the unit test
``sf_pipe``.

No variant combines three caching agents with filter evictions, so the
back-invalidation of a coarse entry with an owner and two sharers is
covered only by simulation (``evict_coarse``, ``random_evict``). Three cut
versions of the message-level model with three caching agents, two lines
and no I/O agent were tried, and none finished within 300 s:

==================================================== ==================== ===================
Cut                                                  Explored             Still queued
==================================================== ==================== ===================
at most two requests issued at a time                900,000 in 198 s     306,000
as above, and one tracker busy at a time             410,000 in 229 s     138,000
as above, no CleanUnique, and ReadUnique and stores  690,000 in 207 s     143,000
on one line only
==================================================== ==================== ===================

Because a lookup is taken as soon as it is ready, the message-level model
never places a back-invalidation ahead of a transaction that waits at the
head of the victim line's chain. The pipeline model reaches that placement.

Model and proof runs
--------------------

The protocol rules above are checked again by each run of ``make model``
and ``make formal``. The table lists the last runs on a shared, heavily
loaded machine, with two model variants at a time on one thread each.
Times are those of the verifier and leave out its build. A run that stopped
at its limit is undecided and counts as failed.

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Run
     - Size
     - Result
   * - ``proto_ag3``
     - 33,947 states
     - no error, 15 s
   * - ``proto_ag2``
     - 209,672 states
     - no error, 102 s
   * - ``proto_io``
     - 516,823 states
     - no error, 266 s, close to the 300 s limit under this load
   * - ``proto_io_evict``
     - 212,970 states
     - no error, 120 s
   * - ``sf_pipeline``
     - 415,628 states
     - no error, 114 s
   * - ``sf_pipeline_wq1``
     - 393,374 states
     - no error, 123 s
   * - M-1, M-2, M-3 and P-1 put back into their models
     - one run each
     - each found (stale memory read, unexpected CompAck, WriteBack data
       read before it arrived, deadlock)
   * - Slice proof of link credit conservation (SNP, RSP and DAT out,
       REQ, RSP and DAT in), with the two lines colliding in a one-way
       filter and writes from the abstract agents, as in every slice proof
     - unbounded
     - proved by k-induction at depth 3, 187 s
   * - Slice proofs of one active tracker per line (eviction entries
       included), retry and grant credits, and filter agreement
     - depth 16
     - passed BMC, 244 s to 470 s
   * - Slice proofs of one active tracker per line and filter agreement
     - depth 20
     - passed BMC, 506 s and 1,826 s
   * - Slice proof of message conformance
     - depth 16
     - passed BMC in 707 s with a 1,200 s limit, after a run stopped by
       the 600 s limit in step 15
   * - Slice check of the snoop property from five start states recorded
       in the harness runs, four a few cycles before a snoop and one with
       a snoop unanswered (a bounded check from named states, not a proof)
     - depth 12 from each state
     - passed BMC, 33 s to 85 s, and a snoop sent or unanswered in every
       window
   * - Slice proof of completion within 128 cycles
     - depth 16
     - undecided, the bound lies beyond the depth
   * - Slice proofs of every property and of the APB port with the
       extended harness, which adds atomics, flushes and offboarding
     - depth 14
     - passed BMC in 440 s, a depth at which no Atomic has received
       DataReq yet
   * - PDR and k-induction of the tracker property
     - unbounded
     - not run on the current harness, and undecided on the earlier one
