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

A review of the retry and grant rules found DR-17, and a review of the
counted grants that fix it found DR-18 to DR-23. The rules are given in
:doc:`protocol` (Retry and credit grant).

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
       ``head_block_offboard``, ``head_block_reserved`` (small, large),
       ``random_all_no_retry``
   * - DR-18
     - The shared pool had no available tracker, and agents A and B waited
       in class 0. Class 0's reserved tracker was granted to A, freed and
       taken by a request that is never retried. When that request's
       tracker was reported grantable, a rule that granted on the report
       alone granted the tracker again, to B, while A's resend was on the
       link, so one of the two reserved grants was lost.
     - high
     - A pool grants only when its available count plus the report of the
       cycle is at least one, and no grant is made in a cycle in which a
       request that is never retried takes a tracker. Each such request
       over-promises its pool by one until the count is positive again.
     - ``head_block_reserved``, ``head_block_late_ack``,
       ``grant_overpromise`` (small, large)
   * - DR-19
     - A ReadUnique of the agent being offboarded was in the REQ buffer at
       the ``SHN_OFFBOARD`` write, behind a stalled head and behind another
       agent's ReadUnique of the same line. Checked as retryable on entry,
       it took a tracker after step 2 and looked up after the sweep had
       passed its set, so ``OFFB_DONE`` was set with the agent recorded as
       owner.
     - high
     - A read of the departing agent is refused at the REQ head, also when
       it entered the buffer before the write.
     - ``offboard_buffered``, ``offboard_buffered_pair`` (small, large)
   * - DR-20
     - The progress argument assumed that an agent sends CompAck while its
       own requests wait for REQ credits. An agent that queued CompAck
       behind a REQ flit of its own hung a slice whose REQ buffer was full
       behind a resend waiting at the head.
     - medium
     - Agent rule: CompAck, snoop responses and WriteData are sent without
       waiting for a REQ credit or for a request of the agent's own.
     - The testbench agents follow the rule by construction, because they
       send RSP and DAT flits on their own links and credits.
   * - DR-21
     - An agent sent a read after its offboarding had ended and was powered
       down after the CompData with the error flag, without its CompAck.
       The reserved tracker that the read held never completed, and the
       resend of a grant that counted on it waited at the head for good.
     - medium
     - An agent is powered down only when it has received every Comp and
       CompData it waits for and has sent every CompAck it owes.
     - ``head_block_late_ack`` and ``grant_late_ack`` (small, large) send
       the CompAck of an inactive agent's read 2,000 and 3,000 cycles late
       while a reserved grant counts on its tracker. A CompAck that is never sent is not tested,
       because the slice then cannot complete.
   * - DR-22
     - A tracker that owed only CompAck was reported grantable in the cycle
       in which its release was decided, and ingress counted it for the
       report and again for a release without a report, one available
       tracker too many.
     - minor
     - A tracker is reported grantable at least two cycles before its
       release, so it is counted once. A report counts in its own cycle and
       a release of a tracker that was not reported counts from the next.
     - The available count assertions of ingress, which run in the unit
       and top-level tests. No top-level test can place that cycle from
       the ports.
   * - DR-23
     - An agent that abandoned a reserved grant kept its class's reserved
       tracker promised for good, and no rule placed the RetryAck of a
       request before the CreditGrant that serves it.
     - minor
     - Agent rule: every CreditGrant is answered by exactly one resend of a
       retried request of its class to that slice. The home sends the
       RetryAck before the CreditGrant that serves it.
     - The testbench agents resend one request for every CreditGrant and
       fail one with nothing to resend, and the reference model fails a
       CreditGrant to an agent with no retried request.

Maintenance under load
----------------------

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-24
     - Eight agents streamed read misses into slice 0 of the large build at
       100% R-channel use, so S0 took a new request in almost every cycle.
       A flush started then did not end until the stream stopped, and an
       offboarding stayed in its sweep, because maintenance takes S0 only
       in a cycle without a new request or replay.
     - high
     - A maintenance operation that has waited two cycles takes S0 ahead
       of replays and new requests (microarchitecture, Maintenance). A new
       request passed over is replayed.
     - ``maint_saturated``

Link credit review
------------------

Rate measurements at the ports with both fabric hops inside the inbound
credit loops found DR-25, DR-26 and DR-28, and a directed run found DR-27.
A review of the changes that fix them, made in the same way as that of
the architecture, found DR-29 to DR-33. With 4-cycle hops, a credit
pulse that a receiver sends in cycle c reaches the sender in c+4 and is
spent in c+5, and the flit it pays for reaches the receiver's port in c+9.

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-25
     - With both hops inside the credit loop, REQ carried 12 flits in 13
       cycles (0.923 a cycle) in both builds. A flit at the port in cycle t
       reached ``req_credit_o`` only in t+4, so the loop was 13 cycles
       against 12 entries, and the large build's sequential stream reached
       92.3% R-channel use instead of 100%.
     - medium
     - The credit leaves in the cycle after the flit leaves the REQ
       buffer, at t+3, so the loop is 12 cycles and the 12 entries cover
       it. The path from request to AR is unchanged.
     - ``link_req_rate`` (small, large), ``perf_stream``
   * - DR-26
     - DAT returned 4 credits against a loop of 12 cycles, so a burst of
       WriteData crossed at 0.357 flits a cycle in the small build and
       0.349 in the large build. In a full filter whose victims are still
       held in E, every line read brings one SnpRespData, and R-channel use
       stopped at 33.33% in both builds.
     - high
     - A DAT flit is held only in the input register, which empties in
       every cycle, and DAT returns 12 credits. A flit at the port in t
       returns its credit in t+3, so DAT carries one flit a cycle. Each RSP
       lane keeps its 12 credits.
     - ``link_dat_burst``, ``perf_stream_held`` (small, large)
   * - DR-27
     - With every tracker of a small-build slice busy, node 9, which is
       undefined, sent ReadShared with ``allow_retry`` set and received
       RetryAck. Retries are counted only for defined agents, so no class
       held it and no CreditGrant could ever reach node 9. The request was
       never answered and ``ErrReqAgent`` was never logged. Node 65 does
       the same in the large build.
     - medium
     - A request from a node that is neither a caching agent nor the I/O
       agent is never retried. It waits at the REQ head for a tracker, as
       the other requests that are never retried do, and is answered with
       the error flag (``ErrReqAgent``).
     - ``retry_undefined_node`` (small, large)
   * - DR-28
     - The top-level testbench let an inbound flit wait out its hop before
       it spent a credit at the port, and a credit returned by the home was
       usable at once. No hop lay inside any inbound credit loop, so every
       rate was measured on a faster link than the one the targets name,
       and DR-25 and DR-26 did not show.
     - high
     - The testbench link spends the credit as the flit enters the fabric,
       delivers the flit one hop later and passes each credit of the home
       on one hop after its pulse. Every rate test uses this link, and the
       stream with held victims is measured in both builds.
     - ``link_req_rate``, ``link_dat_burst``, ``perf_stream_held``
       (small, large), ``perf_stream``, ``perf_stream_full``
   * - DR-29
     - An agent may return from 1 to 15 credits on each outbound link, but
       the targets hold only with as many credits as the loop is long. With
       4-cycle hops and an agent that returns a credit in the cycle after
       the flit reaches it, the loop is 10 cycles on RSP and DAT and 11 on
       SNP. Agents that return 8 SNP credits allow 0.73 snoops a cycle, so
       a full-filter stream of the large build, which needs one SnpCleanInv
       a line, stays below 73% against 85%. The small build sends a
       RetryAck and a CreditGrant for every line and needs 0.9 RSP flits a
       cycle. The testbench exchanges outbound credits at the port, so no
       test could see this.
     - high
     - The interface states the outbound loops (10 cycles on RSP, 11 on
       SNP and DAT) and that the targets assume at least 11 credits on each
       outbound link. The testbench link puts both hops inside the outbound
       loops as well and returns 12 credits on each.
     - ``perf_stream_held`` and ``perf_stream_full`` (small, large) on
       that link
   * - DR-30
     - Every SnpRespData is written to its slot, even the clean line of an
       eviction, which is then dropped. In the large build's full-filter
       stream with held victims at 100%, inbound DAT therefore takes the
       data buffer's write port in every cycle. An Atomic from the I/O
       agent to an uncached line must write its memory line to the slot, so
       its R beat waits for a cycle without inbound DAT and the R channel
       stops behind it. Inbound DAT pauses only when the trackers have run
       out and the last victims have answered, about 60 cycles later. A
       read whose CompData finds no DAT credit stops the R channel in the
       same way.
     - medium
     - While a memory or atomic write waits for the write port, the home
       holds back its DAT credits, so DAT stops and the write is taken
       within 13 cycles of its first refusal. A clean SnpRespData of an
       eviction is still written to its slot, so in that stream such a
       write can still stop R for up to 13 cycles. This is listed in the
       known issues.
     - unit ``rsp_rx`` and ``databuf`` (small, large), ``dat_run_slots``,
       ``perf_stream_held`` (small, large)
   * - DR-31
     - The reset rules ask for the agents and the memory side to be reset
       with the home and say nothing of the fabric between them. With the
       hops inside the credit loops, a REQ credit that the home returned
       just before a reset shorter than a hop is still in the fabric and
       reaches an agent after it has left reset. Once the home has returned
       its 12 credits after the sweep, the agents hold more credits than
       the REQ buffer has entries and can overrun it while a request waits
       at the head. Outbound credits on their way to the home are counted
       after its reset in the same way.
     - medium
     - The interface (Reset) requires every flit and credit in flight on
       the fabric links to be dropped by a reset of the home, and the
       testbench link clears its hops on reset.
     - ``reset_mid``, ``reset_ports`` and ``lanes_reset`` on the link of
       DR-28, by the check that no sender holds more credits than the
       receiver's depth
   * - DR-32
     - After the sweep the home returns its 12 REQ credits in cycles s to
       s+11. A sender at the port spends the first one in s+1, the flit
       leaves the buffer in s+3 and its credit falls due in s+4, a cycle
       that already carries an initial credit. If the credit of a pop always
       leaves in the next cycle, with no count to hold it, one of the two
       is lost, and a link whose loop is L cycles long, with L below 12,
       loses 12 minus L credits at every reset. With both 4-cycle hops in
       the loop the first such credit falls in s+12, so the rate tests
       never reach this window.
     - medium
     - A credit that falls due in a cycle that already carries one waits
       in a count and leaves in the next free cycle. Only the initial
       credits can meet a pop credit, so the loop keeps its 12 cycles in
       steady state.
     - ``reset_first`` with the sender at the port, which sends a queued
       REQ in the cycle after the first credit, and the slice proof of
       link credit conservation
   * - DR-33
     - Every tracker of a small-build slice was busy with an I/O WriteFull
       whose WriteData was held back, and caching agents 0 to 7 had each
       been retried once, in all four classes. Node 9 then sent Evict in
       class 0 at every REQ credit, and its requests, never retried, took
       each released tracker at the head. Writes and errored Evicts are
       released without a grantable report, so each tracker was taken again
       before its pool could grant, and once the trackers of node 9
       recycled it took one in every cycle at one REQ flit a cycle. No
       grant is made in a cycle with such a take, so from then on no
       CreditGrant was sent in any class while node 9 kept sending, even
       while the reserved trackers of classes 1 to 3 were free. A stream
       from an inactive agent, or of requests with ``allow_retry`` clear
       and no grant, does the same.
     - medium
     - None yet. A grant that a pool can make would have to go ahead of a
       request that is never retried, which would take its tracker in a
       later cycle. The fault is listed in the known issues.
     - no test yet

With these loops and the fixes above, the budgets are met, except under
DR-33. In the stream
with held victims every line brings one REQ flit (two in the small build,
with the resend), one SnpCleanInv, one SnpRespData, one CompData and one
CompAck. At 85% the large build holds 85 of its 125 usable trackers and 18
of its 32 eviction entries, and at 45% the small build holds 45 of 45
trackers and 10 of 16 entries, with a tracker hold of 100 cycles and an
eviction hold of 21. Each inbound link carries one flit a cycle on 12
credits. A request from an undefined node with ``allow_retry`` clear
matches no grant, because grants are counted only for defined agents. It
owes neither CompAck nor WriteData, so it holds a reserved tracker only
until its answer has left.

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

The grant model (``model/shn_grant.m``) checks the retry and grant rules of
ingress given in :doc:`protocol` (Retry and credit grant) on their own,
with grants counted as promises on a pool. Each class has one reserved tracker
and the rest are shared. Agents form a scalarset, and each has a fixed
number of request slots. A request either may be retried or is never
retried, which stands for a request from an agent that is being offboarded
or is not active and for a request sent with ``allow_retry`` clear and no
grant. The REQ buffer is one FIFO, and an agent can send while it has room.
RetryAck and CreditGrant reach their agent after any delay and in either
order, and an agent that holds a grant resends one retried request of that
class. Any busy tracker can be reported grantable or released at any time,
with no REQ input. A resend is matched to its pool at the head rather than
at the REQ port, and with grants on both pools of its class it may take
either, which includes every match made at the port. A request that is
never retried may also take a tracker of either pool it may use, so the
order of preference is left open.

Besides deadlock, the model checks these properties:

* every retried request is counted as waiting or holds a grant, and every
  grant is on the link, held by its agent or resent, so every resend finds
  its grant and no request is retried twice,
* each waiting agent is queued once in its class, and a grant counts on
  the shared pool or its own class's reserved tracker,
* the promises of a pool equal its grants outstanding and never exceed its
  trackers, or the trackers that are free or reported grantable plus those
  taken over a promise by a request that is never retried and still busy,
* from every state, a state in which every request has been served can be
  reached.

Cover points show that a resend waits at the head, that a grant counts on a
tracker that is still busy and that a request that is never retried takes a
promised tracker. Where a variant has two shared trackers or two classes,
they also show a pool over-promised by two and a shared tracker granted to
the higher of two waiting classes.

The fault variants must deadlock. ``fault_grant_bind`` puts back the rule
that counted promises replaced, in which a grant binds one tracker and a
request that is never retried takes only a free tracker that no grant
holds. It deadlocks with three agents, one class, the reserved and one
shared tracker and a REQ buffer of one entry, as follows.

1. A request from B takes the shared tracker and one from A the reserved
   one.
2. A request from C is retried. A second request from B arrives, both
   trackers complete, and it is retried because its class waits.
3. The shared tracker is bound to C and the reserved one to B.
4. A sends a request that is never retried (a read while A is being
   offboarded). It waits at the REQ head for a free tracker that no grant
   holds, and the resends of B and C wait behind it for a REQ credit.

In a slice the same hang needs every shared tracker and the reserved
tracker of that request's class to be bound. The top-level tests
``head_block_nogrant``, ``head_block_inactive`` and ``head_block_offboard``
build it in slice 0. ``fault_grant_wait`` keeps
counted promises but lets a request that is never retried take only an
available tracker. The same three agents deadlock, because both trackers
are promised to B and C while A's request waits at the head.

A request that is never retried and takes a promised tracker over-promises
its pool by one, and a second one taken before a tracker of the pool
becomes available adds another. With both shared trackers free and
promised, two such requests leave the shared pool over-promised by two.
Grants from the pool stop until it is no longer over-promised, and each
resend waits at the head until a busy tracker completes, so progress is
kept.

The table gives the results of one ``make model`` run with one variant at
a time on one thread, while other jobs shared the machine. Times are those
of the verifier. The passing variants allow two requests that are never
retried in flight at a time, and the fault variants one.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Variant
     - Scope
     - Result
   * - ``grant_ag6``
     - 6 agents with one slot, 1 class, the reserved and 1 shared tracker,
       a buffer of 4
     - no error, 75,663 states, 28 s
   * - ``grant_slots2``
     - 2 agents with two slots, 1 class, the reserved and 1 shared tracker,
       a buffer of 3
     - no error, 86,211 states, 7 s
   * - ``grant_shared2``
     - 5 agents with one slot, 1 class, the reserved and 2 shared
       trackers, a buffer of 3
     - no error, 205,830 states, 48 s
   * - ``grant_classes2``
     - 3 agents with one slot, 2 classes, 2 reserved and 1 shared tracker,
       a buffer of 3
     - no error, 86,521 states, 18 s
   * - ``fault_grant_bind``
     - 3 agents with one slot, 1 class, 2 trackers, a buffer of 1
     - deadlock after 1,344 states
   * - ``fault_grant_wait``
     - as ``fault_grant_bind``
     - deadlock after 1,344 states

The grant model leaves out the cycle timing of ingress, so a release, a
grant and an allocation never meet in one cycle, and the space in the RSP
queue that RetryAck and CreditGrant need. It also leaves out the error
answers and the offboarding steps, the requests refused for a wrong slice
or opcode, and the order of an I/O write stream. It assumes that every busy
tracker completes without a further REQ flit, which is the argument of the
rule and is not checked here. Only two of the four classes and at most three
trackers are modeled. Larger sizes were tried alone. Three agents with two
slots each and a buffer of 2 passed in 156 s (1,161,441 states), too close
to the limit on a loaded machine. Two agents with three slots had explored
1.81 million states after 130 s, and seven agents with one slot gave no
progress report within 40 s, so both were stopped. The liveness
property shows that every request can still be served from every state, and
not that it is served under every schedule.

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
