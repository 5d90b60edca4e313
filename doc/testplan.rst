Test plan
=========

The home is verified against a transaction-level reference model written
from :doc:`interface` and :doc:`protocol`. A top-level testbench places
``shn_top`` with two slices, so that the slice hash and the wrong-slice
check are real, and drives it with behavioral MOESI caching agents, a
behavioral I/O agent and an AXI memory that returns reads out of ID order.
Each top-level test is one ``+TEST=<name>`` run of that testbench in a
build. It is listed in ``dv/tests/tests.list`` as ``<build> top <name>
<seed>`` and run by ``make test``. Unit testbenches of the hardest units sit
beside it, and the protocol and its proofs are checked by ``make model`` and
``make formal``.

Each test checks, cycle by cycle and at the end:

* single writer or multiple readers for each line, over the agents' states,
* each load value against a shadow memory, in the line's serialization
  order at the home,
* every line valid in an agent's cache is recorded in the filter,
* the response and state of each message against the reference model,
* link credits, never exceeding the receiver's depth and never lost,
* one response to each snoop, and no message after completion,
* the AXI rules of :doc:`interface`, including reads never passing a
  buffered write to the same line and no AR to a line between the posting
  of a write and its B response,
* the commit order of each I/O write stream, and the line after every
  write and Atomic, computed by the model from the WriteData and the
  recalled or memory line,
* the errors logged and the interrupt against the reference model.

A test prints its progress, prints ``TEST PASSED`` only if all checks
passed, and otherwise ``TEST FAILED``. It ends within a cycle watchdog.

Test conditions
---------------

Unless a test says otherwise, the testbench models each fabric hop as 4
cycles per direction and per channel, between the agent and the link
partner at the home's port. The link partner exchanges credits with the
home at the port without added delay. The memory answers a read 80 cycles
after its AR handshake and a write 80 cycles after its W handshake, and
accepts one AR, one AW and one W a cycle. The performance and latency
targets below assume these figures.

Agents are reset together with the home. The random tests start from
random register contents (``+verilator+rand+reset+2``) and use the seed
given in the test list.

Targets
-------

The targets are fixed by the requirements and are never changed to fit a
result.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Target
     - Test
     - Bound
   * - R-channel use, eight agents streaming read misses into one slice,
       large build
     - ``perf_stream``
     - at least 85%
   * - the same, small build
     - ``perf_stream``
     - at least 45%
   * - request to AR on an unloaded filter miss
     - ``lat_ar``
     - at most 8 cycles
   * - request to a forwarding snoop, unloaded
     - ``lat_snp``
     - at most 9 cycles
   * - completions per agent, every agent hammering one line with
       ReadUnique for 20,000 cycles
     - ``perf_hammer``
     - differ by at most one
   * - retries of one request
     - ``retry_grant``, ``perf_hammer``
     - at most one

R-channel use is the number of cycles with ``r_valid_i`` and ``r_ready_o``
both high, divided by the number of cycles, over 10,000 cycles that start
1,000 cycles after the first request. During that window each agent always
has a ReadShared to a new line waiting to be sent, and drops each line
silently after its CompAck. Each agent reads consecutive lines of its own
region, and the regions are placed so that no set receives more than 16
lines in the run.

In ``perf_hammer`` each agent sends ReadUnique for the line, and sends it
again once a snoop has taken the line away. A completion is a CompData
received. The count starts after the first 1,000 cycles.

Tests
-----

============================ ================================================================
Test                         What it shows
============================ ================================================================
``smoke``                    One ReadShared miss end to end: AR, R, CompData E, CompAck,
                             release, and a second request to the line served after it.
``rows_read``                Every ReadShared, ReadUnique (both phases on O), CleanUnique
                             (precise and converted) and ReadOnce row of the transaction
                             table, with the granted state and the final filter state.
``rows_wb``                  Every WriteBack and Evict row, the owner check, stale data
                             dropped, and Evict by the owner in E and in O.
``wb_cross_fwd``             A WriteBack or Evict crossing SnpSharedFwd, SnpUniqueFwd and
                             SnpInv at the writer.
``silent_e``                 A clean E line dropped silently and re-requested by its
                             recorded owner, and a forwarding snoop answered without data
                             and served from memory, with no error logged for E. The
                             dropped owner is removed, so a later ReadUnique reads memory
                             and no error is logged at all.
``cu_keep``                  CleanUnique with a dirty owner while the requester keeps its
                             copy. The owner is invalidated and the requester gets Comp M
                             with the current data.
``coarse_owner``             Large build. A coarse sharer field with a dirty owner in a set
                             group. ReadUnique from another agent never invalidates the
                             owner before it forwards, overflow to coarse mode and the
                             return to pointers.
``retry_grant``              Trackers exhausted in every QoS class. RetryAck, CreditGrant
                             in FIFO order per class, the reserved trackers, no class
                             starving and no request retried twice.
``backpressure``             Every outbound credit withheld for long stretches, and AXI
                             ready signals low, with traffic running.
``sf_ecc``                   Single-bit and double-bit errors injected into filter entries
                             and the LRU field through the backdoor, corrected or reported,
                             logged, counted and raising the interrupt when enabled.
``axi_err``                  An RRESP error (CompData with the error flag, line still
                             granted) and a BRESP error (logged with the address,
                             interrupt).
``proto_err``                Undefined opcode, unsupported opcode, caching opcode from the
                             I/O agent, request from an inactive agent, resend without a
                             grant, request to the wrong slice, and responses that match no
                             expectation.
``reset_mid``                Reset in the middle of traffic, then a REQ flit and an APB
                             access in the first cycle each port accepts after reset.
``dr4_bypass``               ReadUnique on an S line whose memory data returns before the
                             invalidation acks. No unique CompData before the last ack.
``dr5_owed``                 Late WriteData of a stale WriteBack and late snoop responses.
                             No tracker completes or is reused before everything owed has
                             arrived.
``lat_ar``                   An unloaded request to AR on a filter miss.
``lat_snp``                  An unloaded request to a forwarding snoop.
``random_mix``               Random traffic of all built opcodes from all agents over a
                             few lines, with all checkers on, on several seeds.
``perf_stream``              Eight agents streaming read misses into one slice.
``perf_hammer``              Every agent hammering one line with ReadUnique.
``io_write_rows``            WriteFull and WritePartial on lines in I, S, E (clean, dirty and
                             dropped by its owner) and O. Snoops, Comp, strobes, the merge
                             over a recalled line, and the line read back.
``dr3_partial_wbb``          A read after a partial write waits for B and reads memory. A
                             read after a full or merged write takes the buffered line and
                             issues no AR.
``atomic_rows``              Every operation and size on lines in I, S, E (clean, dirty and
                             dropped) and O, with the old line returned and the new line read
                             back.
``atomic_corner``            Wrap-around, signed and unsigned boundaries, equal operands,
                             32-bit operands in either half of a 64-bit word, and
                             compare-and-swap match and mismatch, against values worked out
                             by hand.
``dr1_atomic_operand``       An Atomic's result computed from the memory or recalled line,
                             never from its own operand, with the operand arriving before and
                             after the line.
``atomic_owned``             An Atomic to a line held in O or dirty E, recalled by
                             SnpCleanInv, with the owner's WriteBack crossing the snoop, and
                             with a WriteBack ordered before the Atomic.
``atomic_rresp``             An Atomic whose memory read fails. CompData with the error flag
                             and R's data, no write to memory, the line read back unchanged,
                             the error logged, and the operand entries freed.
``io_stream``                Ordered commit of WriteFull and WritePartial within a stream
                             while other streams overtake, in each slice and across slices.
``io_stream_retry``          Writes of three streams into a slice whose trackers are all
                             held by streaming reads. Retried writes are resent on
                             CreditGrant and their streams still commit in order.
``io_stream_rate``           The write rate of one stream whose writes wait 150 cycles for
                             their snoop answers. At least 8 of its writes are snooped and
                             not yet committed at once.
``io_stream_order``          Caching agents polling the lines of a stream never see write N+1
                             without write N, in one slice and across slices.
``random_mix_io``            ``random_mix`` with WriteFull, WritePartial and Atomic from the
                             I/O agent, in four streams, and from caching agents that do not
                             hold the line.
``backpressure_io``          ``backpressure`` with WriteFull, WritePartial and Atomic.
``reset_mid_io``             Reset with writes and Atomics in flight, then a write and an
                             Atomic as the first requests after reset.
``dr5_writes``               Late WriteData and late snoop answers of writes and Atomics,
                             with traffic on the same lines. No tracker completes or is
                             reused before everything owed has arrived.
``perf_stream_full``         As ``perf_stream``, with every way of every set of slice 0
                             valid when the stream starts, so that every allocation evicts.
``wb_cross_race``            WriteBack crossing SnpSharedFwd, SnpUniqueFwd, SnpOnceFwd and
                             the SnpInv of a CleanUnique, and Evict crossing SnpSharedFwd
                             and SnpUniqueFwd. The writer sends its request in the cycle
                             its snoop leaves the home, and the test fails unless the
                             request reaches the home before the snoop response.
``fwd_data``                 An owner that breaks agent rule 2 and answers SnpSharedFwd,
                             SnpUniqueFwd and SnpOnceFwd with SnpRespData. The requester gets
                             the owner's data, memory is written and ``ErrFwdMissing`` is
                             logged each time.
``evict_own_sharer``         A miss into a full set evicts a line whose sharer sends
                             CleanUnique for it in the next cycle. The sharer answers the
                             eviction's SnpInv with its request in flight, and the request
                             then misses and refills the line, evicting the next oldest way.
``evict_dirty_o``            Eviction of a dirty O line with two sharers. The owner returns
                             the line, both sharers are invalidated, memory is written and a
                             later read returns the dirty data.
``evict_coarse``             Large build. Eviction of a coarse entry snoops the owner and
                             every active agent of its groups, and no inactive one. The line
                             comes back in pointer mode.
``evict_full``               Every eviction entry waits on an agent that answers snoops 400
                             cycles late while more allocations arrive. Every allocation
                             completes and never more evictions than entries are in flight.
``evict_reset``              Reset with evictions in flight, then evictions after reset.
``random_evict``             Random traffic over 20 lines of one set in each slice, so that
                             evictions race with every request type.
``flush``                    Set/way flush of a clean, a dirty, a shared and (large build) a
                             coarse entry, of a line with a transaction in flight, and of a
                             free way, and commands refused while a flush runs.
``offboard``                 Offboarding an agent that holds E, M, S and O lines while other
                             agents run, its reads refused from the start, and its return.
                             A snoop to the agent that appears at a slice's port after the
                             testbench has read that slice's ``OFFB_DONE`` is an error. For a
                             request that reached the slice before that read, a SnpInv for a
                             coarse group bit may be sent or omitted, because the request can
                             have looked up before step 5.
``offboard_inflight``        Offboarding an agent with reads in flight and a forwarding
                             snoop waiting at it, while another agent's ReadUnique meets the
                             sweep on a line the agent shares.
``offboard_reset``           Reset during the offboarding sweep, then an APB access in the
                             first cycle after reset and commands refused during the
                             initialization sweep.
``offboard_retry``           Offboarding an agent with a read and an Evict retried and another
                             agent's retry queued behind them. The offboarding stays in step 1
                             until both are resent, the read's resend and a read sent during
                             the offboarding get the error flag and never RetryAck, the Evict
                             is served, and afterwards every class's reserved tracker is free.
``retry_qos``                Slice 0 filled with reads of one class that wait on memory.
                             Exactly the trackers that the class may use are taken and the
                             rest are retried, each other class's reserved tracker takes one
                             read, and the released shared trackers are granted to the
                             highest waiting class first. Then every class keeps requesting
                             into both slices for 8,000 cycles. Every class is granted within
                             that window, and each RetryAck is followed by exactly one
                             CreditGrant and one resend.
``backpressure_links``       Outbound SNP, RSP and DAT credits withheld, inbound senders
                             paused with home credits delivered late, AXI AR, AW and W ready
                             low and R and B held back, each in long random stretches, with
                             reads, writes and atomics running, then with every tracker taken
                             and every class retried and granted. AR, AW and W stay stable
                             until their ready.
``rsp_round_robin``          More Evicts than trackers while the outbound RSP credits of a
                             slice are held. Once one credit is returned every eight
                             cycles, RetryAck and CreditGrant from ingress take every
                             other flit with the trackers' Comp, and every Evict completes.
``apb_regs``                 Every register of each slice after reset against the register
                             tables, writes to read-only, reserved and absent bits ignored,
                             unlisted offsets reading zero, and PSLVERR with zero data from
                             slices that are not built.
``err_events``               WriteData naming an idle tracker is dropped and logged as
                             ``ErrRspUnexpected`` with the DAT bit, and a double-bit error in
                             the LRU field is logged as ``ErrSfDed`` with way 0xFF.
``fwd_miss_burst``           24 lines whose E owners dropped them silently, each read by
                             another agent while AR is held low. Every SnpSharedFwd is
                             answered without data, and every read is served from memory
                             once AR runs again.
``axi_err_paths``            An RRESP error on the memory read that follows a forwarding
                             snoop answered without data (CompData with the error flag, line
                             still granted), and a BRESP error on the write of an I/O
                             WriteFull, each logged with its address and raising the
                             interrupt.
``snp_data_unexpected``      SnpRespData naming every tracker of a slice while a read miss
                             waits for memory. Every flit is dropped and logged as
                             ``ErrRspUnexpected``, and the read returns the memory line.
``case:<name>``              A case file of ``dv/tests/cases/``, described below.
============================ ================================================================

In ``perf_stream_full`` the testbench writes every set of slice 0 through
the filter backdoor after the initialization sweep. Each way holds an entry
in E for a line that no agent holds, owned by agent ``set mod 8``, and the
reference model records the same entries. Every streaming read therefore
allocates into a full set, and its eviction sends SnpCleanInv to an agent
that answers SnpResp I.

Case files
----------

A case file is a directed stimulus written by hand or from a counterexample
of a protocol model. You run one with ``+TEST=case +CASE=<file>``, where the
file lies in ``dv/tests/cases/`` (``<name>.case``) and the path is given
from the top of the repository. ``+TEST=case:<name>`` is the same as
``+TEST=case +CASE=dv/tests/cases/<name>.case``, and the test list names it
as ``<build> top case:<name> <seed>``. The case runs with every check of the
top-level testbench on, and the expectations of the file are checked once
the traffic has drained.

A case file is plain text with one directive a line. Words are separated by
spaces, ``#`` starts a comment, and blank lines are ignored. Numbers are
decimal, or hexadecimal with a ``0x`` prefix.

Lines and agents are named symbolically, so that one file runs in both
builds:

========= ================================================================
Name      Meaning
========= ================================================================
``L0``    lines ``L0`` to ``L15`` are homed in slice 0, each in a set of its
          own
``K0``    lines ``K0`` to ``K15`` are homed in slice 1, each in a set of its
          own
``V0``    lines ``V0`` to ``V63`` are homed in slice 0 and share one filter
          set, so that ``V16`` and later force filter evictions
``0``     caching agent 0, and so on up to ``NumCaching - 1``
``io``    the I/O agent
========= ================================================================

Stimulus is timed in cycles from the start of the case or from the last
``quiet``. Directives of one cycle run in file order, and requests of one
agent to one slice reach the home in the order they were issued.

=============================================== ==========================================
Directive                                       Action
=============================================== ==========================================
``build small`` or ``build large``              the case belongs to that build only, is
                                                listed for it alone and fails in the other
``at <cycle> <agent> <request> <line>``         the agent sends the request (``ReadShared``,
                                                ``ReadUnique``, ``CleanUnique``,
                                                ``ReadOnce``, ``WriteBack``, ``Evict``,
                                                ``WriteFull``, ``WritePartial`` or
                                                ``Atomic``), optionally followed by
                                                ``qos <class>``
``at <cycle> <agent> store <line> <value>``     the agent writes the 64-bit value to every
                                                word of the line, which it must hold in E
                                                or M
``at <cycle> <agent> drop <line>``              the agent drops its clean S or E copy
                                                silently
``at <cycle> <agent> load <line>``              the agent's copy is checked against the
                                                latest value of the line
``at <cycle> snoopdelay <agent> <cycles>``      the agent answers every later snoop that
                                                many cycles after it arrives (0 restores
                                                an immediate answer)
``at <cycle> respdelay <agent> <cycles>``       the agent sends the SnpResp or SnpRespData
                                                of every later snoop that many cycles late,
                                                while forwarded data leaves at once
``at <cycle> datadelay <agent> <cycles>``       the agent sends every later WriteData that
                                                many cycles late
``at <cycle> memlat <cycles>``                  the memory answers later reads and writes
                                                after that many cycles
``quiet``                                       wait until every request has completed and
                                                every link and the memory are idle, then
                                                restart the cycle count at 0
``expect state <agent> <line> <state>``         the agent holds the line in ``I``, ``S``,
                                                ``E``, ``O`` or ``M``
``expect filter <line> <state> [<agent> ...]``  the filter entry of the line is in ``I``,
                                                ``S``, ``E`` or ``O``, and the agents listed
                                                are the owner first (for ``E`` and ``O``)
                                                and then the sharers, recorded precisely
``expect value <line> <value>``                 the latest value of the line has the
                                                64-bit value in every word
``expect memory <line> <value>``                memory holds the 64-bit value in every
                                                word of the line
``expect error <code> <count>``                 the event counter of the error code in
                                                slice 0 reads exactly the count
=============================================== ==========================================

The error code is the number of the code in ``err_code_e`` (for example 8
for ``ErrRspUnexpected``).

A line that was never written holds the testbench's initial pattern, so
``expect value`` and ``expect memory`` are only meaningful after a store. An
``expect`` directive is checked after the last stimulus and a final
``quiet``, whatever its place in the file. A case that names a line or agent
that does not exist in the build, or that cannot be parsed, fails. This
example makes a WriteBack cross a forwarding snoop::

   # WriteBack from the owner meets SnpSharedFwd
   at 0 0 ReadUnique L0
   quiet
   at 0 0 store L0 0x1111
   at 0 snoopdelay 0 20
   at 0 1 ReadShared L0
   at 6 0 WriteBack L0
   quiet
   expect state 1 L0 S
   expect memory L0 0x1111
   expect filter L0 S 1

Cover points
------------

Each of these must be hit by the test suite of the build that can reach
it. The tests print their counts on their ``cover:`` lines, but ``make
coverage`` does not collect them yet, so no cover point below has been
checked against its bins. ``make coverage`` measures Verilator's line,
branch and toggle points of the small build only, as described above.

============================== =============================================================
Group                          Bins
============================== =============================================================
request x state found          ReadShared, ReadUnique and ReadOnce on I, S, E and O.
                               CleanUnique recorded precisely on S and O, and not recorded
                               precisely on I, S, E and O. WriteBack from the owner in E and
                               in O, and from another agent. Evict from the owner in E and O,
                               from a precise sharer in S and O, and from another agent.
recorded owner requesting      ReadShared, ReadUnique and CleanUnique from the recorded
                               owner of an entry in E and in O.
sharer format (large build)    Request on S and O in pointer mode and in coarse mode. Third
                               sharer entering coarse mode. Invalidating request leaving
                               coarse mode. Coarse group covering the owner.
forwarding result              SnpSharedFwd, SnpUniqueFwd and SnpOnceFwd each answered
                               with and without forwarding, on E and on O.
races                          Each of races 1 to 10 of :doc:`protocol` (Ordering and
                               races), including WriteBack and Evict crossing SnpSharedFwd,
                               SnpUniqueFwd and the SnpInv of a CleanUnique.
retry and grant                For each QoS class, RetryAck sent, CreditGrant sent, reserved
                               tracker used, grant at the grantable point, and a resend that
                               waits for its tracker's release.
memory side                    Read forwarded from a full buffered write, R out of ID order,
                               RRESP error, BRESP error.
errors                         Each error code 1 to 9, each request error cause, and
                               each of CompData and Comp with the error flag.
reset                          Reset during traffic, first APB access, first REQ flit.
============================== =============================================================

Backdoor
--------

The testbench reads the filter through hierarchical paths into the RAM
models and the eviction buffer, below the slice instance
``u_dut.g_slice[s].u_slice`` of slice ``s``. An entry of the eviction buffer
is part of the filter from the lookup that evicted it until it frees, so a
line is recorded when either the array or a valid eviction entry holds it.

=============================================== ===============================================
Path below the slice                            Content
=============================================== ===============================================
``u_sf_pipe.g_bank[b].u_ram.mem[r]``            set word (``sf_set_t``) of set ``4r + b``, as
                                                laid out in :doc:`protocol` (Set word and
                                                banks). The write queue can hold a newer image
                                                for a few cycles after a lookup, so read it
                                                when the slice is idle.
``u_sf_evict.valid_q[e]``                       eviction entry ``e`` is valid (``NumEvict``
                                                bits)
``u_sf_evict.entry_q[e]``                       recorded holders of entry ``e``
                                                (``sf_victim_t``): line address (42 bits),
                                                state (``sf_state_e``), owner (``agent_t``)
                                                and sharer field (``shr_t``), from the most
                                                significant bit down. The fields keep the
                                                encoding of a filter entry and are meaningful
                                                only while the entry is valid.
=============================================== ===============================================

Unit testbenches
----------------

Each unit testbench drives one unit alone from random stimulus and checks
it against a model of its own, written from :doc:`microarchitecture`. It is
listed as ``<build> unit <unit> <seed>`` and runs with assertions on.

================== ==============================================================
Unit               What its model checks
================== ==============================================================
``ingress``        Link credits, allocation, RetryAck and CreditGrant order per
                   class, and the request error checks.
``hazard``         Line chains in arrival order with eviction entries inserted
                   at the head or behind a head that has looked up, results,
                   wake-ups and re-reports within their bounds. For I/O write
                   streams, that no post, Comp or release of a write is allowed
                   before every older write of its stream has taken it, that it
                   is allowed in the cycle after the last of them did, that
                   other requests are never held, and that each of four streams
                   reaches at least 8 writes in flight. Resets in mid-traffic.
``sf_pipe``        Every decision, victim and maintenance result of the filter
                   pipeline against its own directory and LRU model, with random
                   replays, new requests, cancelled lookups, stale replays,
                   repair passes, a full eviction buffer and injected SECDED
                   errors.
``sf_evict``       The eviction engine with stand-ins for the hazard unit, the
                   snoop unit and the writeback buffer, with random delays and
                   back-pressure. The entry taken, the chain insert, the snoop
                   job, the round-robin order of jobs and dirty writes, and the
                   release of every entry.
``snoop``          Job intake from the three sources with the queue full at
                   times, every snoop flit and its fan-out (owner first, no
                   requester, no owner in the SnpInv set, inactive agents
                   skipped) against the SNP credits, response counting, the
                   expectation bits, exactly one ``done`` per job with its flags
                   and within its round-robin bound, and the
                   ``ErrRspUnexpected`` event of stray responses. The active mask
                   changes under traffic, and the unit is reset with jobs in
                   flight.
``egress``         The RSP round-robin from reset, the DAT bypass and slot
                   reads against the link credits, the credit reserved for a
                   slot read, the slot flit with the bytes that were never
                   written sent as zero, and every ready signal, under slow
                   credit returns and a busy read port, with resets in
                   mid-traffic.
``databuf``        The byte-valid merge: requester data over any bytes, fill
                   data only over invalid bytes, in any order, on back-to-back
                   writes to one slot, with clears, and the read latency and
                   returned mask on each port.
``atomic``         Every operation and size, at random aligned offsets, against
                   a byte-level computation of the new line, with boundary and
                   random operands.
``maint``          Register reads and writes, refused commands, flush and
                   offboarding sequences against a filter model, with tracker,
                   eviction and snoop traffic around them.
``axi_master``     The AXI master with its writeback buffer against a memory
                   that reorders R by ID, stalls every valid and ready at random
                   and returns RRESP and BRESP errors. Read data against the
                   line as ordered by the posts, no AR to a line with a write
                   before its B, AW and W in post order with the posted strobes,
                   the compare result, bypass and slot writes, ``rd_done``,
                   ``wr_posted`` and the error log.
``tracker_table``  The tracker table with stand-ins for the hazard unit, the
                   filter pipeline, the snoop unit, the AXI master and the
                   response receiver, with random delays and back-pressure on
                   every port. Reads from memory with and without snoops,
                   forwarded reads and forwards that bring no line, Evict and
                   WriteBack, with chained trackers, retried and speculative
                   lookups, bypassed memory data and RRESP errors. Each
                   replay, job, read, post, DataReq, Comp and CompData against
                   the decision, and every release and grantable report against
                   what the tracker still owes.
================== ==============================================================

Mutants
-------

A mutant is a one-line fault planted in a copy of the repository, never in
the product. The table ``dv/mutants/mutants.tsv`` gives each mutant's file,
line, old and new text, and the tests that must catch it, separated by
semicolons. ``make mutants`` runs the mutants of the units that have their
own unit tests and is part of CI. ``make mutants-all`` runs every row.

For each mutant the script copies the sources, changes the line, and builds
only the testbench that the next test needs. It runs the tests named in the
row and then the smoke list ``dv/mutants/smoke.list``, and stops at the
first test that fails. A mutant counts as killed only when a test fails. A
build error, a test still running at its wall-clock limit, or a line that can
no longer be found is not a kill. The smoke list must first pass on the
unchanged design. The verdicts are written to ``build/mutants/results.tsv``.

Builds go through ccache when it is installed, because the copies differ in
one line and most objects are reused. ``MUTANT_JOBS`` sets how many mutants
run at a time, and ``VJOBS`` the compile jobs of each.

A surviving mutant gets a test written from the specification, or is
proved equivalent to the design. ``make mutants-equiv`` runs eqy on the
mutated module against the original, with the small build's packages, for
every mutant in ``dv/mutants/equivalent.list``. A mutant that is neither
caught nor proved is listed in ``dv/mutants/known_survivors.list`` with its
reason.

Coverage
--------

``make coverage`` builds the top-level testbench of one build (``BUILD``,
small by default) with Verilator line and toggle coverage, runs every
top-level test of that build in ``dv/tests/tests.list``, and merges the
results. The testbench is excluded from the count. The report
``build/cov_small/report.txt`` gives line, branch and toggle coverage by
module, and ``holes.txt`` beside it lists every point that was never hit.
The run fails when line or branch coverage of the design is below 90%.

Results
-------

The last full run of ``make test`` recorded here, in a run of ``.ci/run``,
covered the 152 tests in ``dv/tests/tests.list`` with their seeds, eight at
a time. 151 tests passed, and ``large top perf_stream_full`` missed its
target, as listed in ``dv/tests/known_failures.list``.

The targets measured in that run are these:

=================================== ================ ============ ============
Figure                              Target           Small build  Large build
=================================== ================ ============ ============
request to AR, filter miss          at most 8 cycles 7 cycles     7 cycles
request to forwarding snoop         at most 9 cycles 8 cycles     8 cycles
R-channel use, ``perf_stream``      at least 45%     45.5%        100.0%
                                    small, 85% large
R-channel use, ``perf_stream_full`` at least 45%     45.0%        50.0%
                                    small, 85% large              (missed)
completions per agent, max minus    at most 1        1            1
min (``perf_hammer``)
writes of one I/O stream in flight  at least 8       14           14
(``io_stream_rate``)
=================================== ================ ============ ============

With a full filter every line of the large build's stream needs two flits
on the inbound RSP link, the requester's CompAck and the SnpResp of its
victim. The link carries one flit a cycle, so R-channel use cannot pass 50%
there.

``make coverage`` and the formal and model runs are described above and in
:doc:`design_review` (Model and proof runs).
