Test plan
=========

The home is verified against a transaction-level reference model written
from :doc:`interface` and :doc:`protocol`. A top-level testbench places
``shn_top`` with two slices, so that the slice hash and the wrong-slice
check are real, and drives it with behavioral MOESI caching agents, a behavioral I/O agent and an AXI memory that returns reads out of
ID order. Each top-level test is one ``+TEST=<name>`` run of that testbench
in a build. It is listed in ``dv/tests/tests.list`` as
``<build> top <name> <seed>`` and run by ``make test``. Unit testbenches of
the hardest units sit beside it, and the protocol and its proofs are
checked by ``make model`` and ``make formal``.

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
                             and served from memory, with no error logged for E.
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
============================ ================================================================

Tests of features that this release does not build are planned as follows.
Each will be added when its feature lands.

============================ ================================================================
Test                         What it will show
============================ ================================================================
``evict_own_sharer``         A filter eviction that picks a line its own sharer is
                             requesting. The request looks up after the eviction and
                             misses.
``offboard_inflight``        Offboarding an agent with requests in flight and transactions
                             that still snoop it. Done is reported only after they
                             complete.
``offboard_retry``           Offboarding an agent with a retried request waiting. Its
                             resend gets the error flag and no reserved tracker is lost.
============================ ================================================================

Cover points
------------

The coverage run reads these from the coverage database. Each must be hit
by the test suite of the build that can reach it.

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

Results
-------

Results are entered here from actual runs of ``make test`` and the coverage,
formal and model runs, with the build and the seeds. No test has been run
against this specification yet.

============================ ========= ========= ==========================
Test                         Build     Seeds     Result
============================ ========= ========= ==========================
(none yet)
============================ ========= ========= ==========================
