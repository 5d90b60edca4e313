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
cycles per direction and per channel, and credits cross the fabric as flits
do. An agent spends a credit when its flit enters the fabric, and the flit
reaches the home's port 4 cycles later. A credit pulse of the home in cycle
c reaches the agent in c + 4, so the agent can spend it from c + 5 and its
flit reaches the port in c + 9 at the earliest. The agents receive each
outbound channel into 12 entries. An entry is freed when its flit reaches
the agent, and its credit reaches the home's port one hop later, 9 cycles
after the flit left the home. A test may delay each inbound flit's crossing
by a few random cycles, in order on each lane, and each inbound credit by
up to a number of cycles that the test states. The memory answers a read 80 cycles
after its AR handshake and a write 80 cycles after its W handshake, and
accepts one AR, one AW and one W a cycle. The performance and latency
targets below assume these figures.

Agents choose an RSP lane at random for every flit among the lanes that
hold a credit, and send two flits in one cycle whenever two are due. A lane
that has returned no credit is never used.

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
   * - R-channel use with a full filter, with a full filter whose victims
       are still held, and on random sets with an empty and a full filter,
       large build
     - ``perf_stream_full``, ``perf_stream_held``, ``perf_stream_random``,
       ``perf_stream_random_full``
     - at least 85%
   * - the same, small build
     - ``perf_stream_full``, ``perf_stream_held``, ``perf_stream_random``,
       ``perf_stream_random_full``
     - at least 45%
   * - REQ flits a cycle at one slice's port, and DAT flits a cycle over a
       burst of WriteData, both builds
     - ``link_req_rate``, ``link_dat_burst``
     - at least 0.99
   * - request to AR on an unloaded filter miss
     - ``lat_ar``
     - at most 8 cycles
   * - request to a forwarding snoop, unloaded
     - ``lat_snp``
     - at most 9 cycles
   * - completions per agent, every agent hammering one line with
       ReadUnique for 20,000 cycles
     - ``perf_hammer``, ``hammer_retry``
     - differ by at most one
   * - retries of one request
     - ``retry_grant``, ``perf_hammer``, ``hammer_retry``
     - at most one

R-channel use is the number of cycles with ``r_valid_i`` and ``r_ready_o``
both high, divided by the number of cycles, over 10,000 cycles that start
1,000 cycles after the first request. During that window each agent always
has a ReadShared to a new line waiting to be sent, and drops each line
silently after its CompAck. Each agent reads consecutive lines of its own
region, and the regions are placed so that no set receives more than 16
lines in the run.
In the random-set streams each agent instead reads a line in a random set
of slice 0, with a tag that it has never used, so that the four filter
banks are hit at random rather than in turn.

Every stream test also prints how many cycles of the window carried no RSP
flit into slice 0, one flit or two, and how many cycles the write queue of
each slice stalled (``u_sf_pipe.wq_stall``). The stall count needs the
define ``SHN_TB_WQ_STALL`` in ``dv/top/tb.f``, and without it the test says
that it did not count the stalls.

In ``perf_hammer`` each agent sends ReadUnique for the line, and sends it
again once a snoop has taken the line away. A completion is a CompData
received. The count starts after the first 1,000 cycles. ``hammer_retry``
does the same in class 3, while each agent also keeps ``3 x NumTrk /
agents + 2`` ReadShared to new lines of the slice in flight in classes 0
to 2, with memory answering after 300 cycles. The line has a class of its
own because an agent resends its retried requests of one class in the
order they were retried, so a ReadUnique behind the agent's own background
reads would measure the agent and not the home.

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
                             A snoop to the agent that appears at a slice's port after that
                             slice's offboarding ended is an error. For a request that
                             reached the slice before the end, a SnpInv for a coarse group bit
                             may be sent or omitted, because the request can have looked up
                             before step 5.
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
``dr8_grant``                Every tracker usable by class 0 waits on memory, one more read is
                             retried and the requesters hold their CompAck for 300 cycles.
                             CreditGrant follows the first CompData by one cycle, before any
                             CompAck, and the resend takes that tracker. Without the held
                             CompAck, the resend reaches the REQ port at most one cycle after
                             the first CompAck.
``dr9_latency``              Each read row on both slices, unloaded: ReadShared, ReadUnique,
                             ReadOnce and CleanUnique on I, the forwarding rows on E and O,
                             and ReadShared, ReadUnique and CleanUnique on S. The first AR
                             comes within 8 cycles and the first snoop within 9, including
                             ReadUnique on S, whose decision issues both, and no row reads
                             memory or snoops where the transaction table does not.
``dr11_unexpected``          SnpResp naming an idle tracker, SnpResp to a tracker that has
                             every response in, CompAck from an agent other than the
                             requester and WriteData to a read tracker. Each is dropped and
                             logged with its ``txn``, source and opcode, and the tracker
                             completes on the requester's own CompAck with nothing more
                             logged.
``cu_convert``               CleanUnique from an agent that is not recorded precisely, on I,
                             S, E and O, after an invalidation that crossed it, and from a
                             coarse sharer (large build). Each is served as ReadUnique.
                             CleanUnique recorded precisely on S and O is not converted.
``rand_init``                After reset from random register and RAM contents, every filter
                             set of both slices is free with good check bits, the eviction
                             buffer is empty and status, error log, counters and interrupt
                             read zero. Random traffic follows.
``reset_first``              Three resets at random points of traffic. The APB setup phase in
                             the cycle after the release edge reads ``INIT_BUSY`` set, the
                             first REQ credit comes no earlier than ``SfSets / 4`` cycles
                             after the release edge, and a queued REQ is sent in the cycle
                             after that credit. The fabric hop is 0 from each reset until
                             that REQ has been served.
``random_axi_err``           Random traffic over 64 lines with an RRESP or BRESP error on 5% of
                             the memory transfers. Every error is counted in its slice, and
                             the reads that failed are answered with the error flag. The
                             agents drop every line granted with the error flag (S or E).
``owner_rerequest``          ReadUnique and CleanUnique from an owner that dropped its E line,
                             and ReadShared, ReadUnique and CleanUnique from an owner in O
                             that lost its clean line. Then SnpSharedFwd and SnpOnceFwd to
                             such an owner, answered without forwarding and logged as
                             ``ErrFwdMissing``.
``req_err_causes``           An Atomic whose operand is not aligned to its size, and a request
                             from a node that is not defined, each answered with the error
                             flag and counted, and the line served afterwards.
``lanes_two_acks``           Two reads answered, with both CompAcks sent in one cycle, one on
                             each RSP lane. Both trackers release, and both lines are served
                             again.
``lanes_ack_snoop``          The CompAck of one read and the last SnpResp of a ReadUnique on
                             another line, in one cycle on the two lanes.
``lanes_evict_three``        A filter eviction of a dirty O line with two sharers. Both
                             sharers' SnpResps and the owner's SnpRespData reach the home in
                             one cycle, and the line is written to memory.
``lanes_duplicate``          The one expected SnpResp of a ReadUnique on lane 0 and a copy
                             on lane 1 in the same cycle. The copy is dropped and logged as
                             ``ErrRspUnexpected`` once, and the ReadUnique completes.
``lanes_unexpected``         Stray SnpResps on both lanes and a stray WriteData in one cycle,
                             each naming an idle tracker. All three are counted as
                             ``ErrRspUnexpected``.
``lanes_credit_hold``        Random traffic while the fabric keeps the credits of one lane
                             from the agents, first lane 0 and then lane 1. The other lane
                             carries every response, nothing hangs, and both lanes hold all
                             their credits once the traffic drains.
``lanes_release``            A miss that evicts line V0 and a ReadUnique of V0, sent from 4
                             cycles before to 12 cycles after the CompAck that releases the
                             tracker holding V0. Every case drains, which covers a hazard
                             match on a tracker whose release is registered.
``lanes_reset``              Reset in the cycle after both lanes of slice 0 carried a flit.
                             No credit is returned during reset, and a REQ and a stray
                             SnpResp on each lane go out with the first credits after it.
``lanes_offboard``           Offboarding an agent under traffic, with the departing agent's
                             snoop responses placed on the two lanes in turn.
``perf_stream_random``       As ``perf_stream``, with every agent reading fresh lines in
                             random sets of slice 0.
``perf_stream_random_full``  As ``perf_stream_random``, with every way of slice 0 valid as in
                             ``perf_stream_full``.
``random_all``               Every feature at once, described below.
``hammer_retry``             Every agent hammers one line with ReadUnique for 20,000 cycles
                             while its own background reads to other lines of the slice keep
                             the trackers taken, so that the line's requests are retried and
                             granted. Completions of the line per agent differ by at most
                             one, no request is retried twice, and the test fails if no
                             RetryAck or no CreditGrant was sent.
``wq_set_order``             Random reads, stores, WriteBacks and Evicts by 8 agents (16 in
                             the large build) over 24 lines in each of eight sets of slice 0,
                             two sets in each bank, preloaded full and with a 10 to 40 cycle
                             memory. The test fails unless WriteBacks and dirty evictions
                             completed, two WriteBacks of one set and a read after a
                             WriteBack of its set reached the REQ port within 8 cycles of
                             each other, and a lookup met a queued image of its set
                             (``wq_stall`` or a read from the queue) at least once.
``evict_chain_full``         Three rounds in one set of slice 0 in which every agent answers
                             snoops 600 cycles late. ``NumEvict`` + 8 new lines of the set
                             are read, and then every agent that does not hold one of the
                             first four victims still being evicted, and the I/O agent, asks
                             for it. The test fails unless the eviction buffer filled and a
                             same-line request was sent while its line's eviction was live
                             and the buffer full.
``inbound_full_rate``        Four agents stream read misses into slice 0 while the other
                             agents invalidate and write back 24 shared lines and the I/O
                             agent writes full and partial lines. For 2,000 cycles the
                             memory reorders (20 to 120 cycles) and credits return at once.
                             For the next 2,000 cycles the fabric holds every RSP and DAT
                             flit of slice 0 for 24 cycles out of 40 and then lets the
                             backlog go. For the last 2,000 cycles inbound credits reach
                             the senders up to 80 cycles late, outbound credits are held
                             back in stretches and memory answers in 4 cycles. That phase
                             starts with DAT held behind the fabric while agents 4 to 7
                             write 24 lines that nobody holds, and then lets the backlog go,
                             because the mix alone never spends 12 DAT credits within the
                             lag. The test
                             fails unless R carried 4 beats back to back, DAT two, both RSP
                             lanes, DAT and R carried a flit in one cycle in at least 10
                             cycles of the burst phase, and late credits held back an RSP
                             lane and DAT.
``reset_ports``              Two resets at random points of traffic with writes and
                             Atomics. From the reset to the release edge every slice is
                             offered a ReadShared on REQ, a CompAck on each RSP lane and a
                             WriteData on DAT. No SNP, RSP, DAT, AR, AW or W transfer and no
                             inbound credit leaves the home before the release edge, none
                             of the offered flits is taken or logged, and the APB setup
                             phase in the cycle after the release edge reads
                             ``INIT_BUSY`` set. In that cycle the testbench returns one
                             credit on each outbound link and no more, and each slice
                             serves a miss, a forwarding read and an I/O write on those
                             credits alone.
``lanes_same_entry``         The requester's CompAck and the owner's SnpResp of one
                             forwarded ReadUnique or ReadShared in one cycle, with the
                             CompAck on either lane, and the WriteData of an I/O WriteFull
                             and WritePartial in the cycle of both sharers' SnpResps. Every
                             tracker completes, the line is served again with its latest
                             data, and nothing is logged.
``head_block_nogrant``       Every tracker of slice 0 waits on memory and more reads are
                             retried than trackers are busy, in every class. Memory then
                             returns every read at once, and two resends without a grant
                             reach the head of the REQ buffer ahead of the resends of the
                             granted retries, described below.
``head_block_inactive``      As ``head_block_nogrant``, with a ReadShared and a ReadUnique
                             from an agent whose active bit is clear.
``head_block_offboard``      As ``head_block_nogrant``, with a WriteBack of a dirty line and
                             a ReadShared from an agent whose offboarding started while every
                             tracker was busy.
``head_block_reserved``      Every tracker of slice 0 waits on memory, three reads of class 0
                             and two of class 3 are retried, and only the read on class 0's
                             reserved tracker returns. A resend without a grant in class 0
                             reaches the REQ head ahead of the class's first resend and takes
                             that tracker. The three retries of class 0 must then be granted
                             and served one after another through it within 5,000 cycles, no
                             grant may come before the previous resend has its AR, class 3
                             gets no grant and the other reads stay held.
``head_block_late_ack``      As ``head_block_reserved``, with a ReadShared of class 0 from an
                             agent whose active bit is clear in place of the resend. That
                             agent sends its CompAck 2,000 cycles late, so class 0's reserved
                             tracker is reported grantable and promised long before it is
                             free.
``offboard_buffered``        Every tracker of slice 0 waits on memory. A read of class 0 is
                             retried and only the read on class 0's reserved tracker returns,
                             with its CompAck 3,000 cycles late, so the class 0 resend waits
                             at the REQ head for that tracker. Another agent's ReadUnique of a
                             line in one of the first sets and then a ReadUnique of the same
                             line from the departing agent queue behind it, and the
                             offboarding starts. The other agent's read takes a tracker and is
                             held on memory until the sweep has ended. The departing agent's
                             read may be served or refused, and the offboarding must end with
                             the agent holding no line and recorded in no filter entry.
``random_all_no_retry``      ``random_all`` with streaming reads that keep every tracker of
                             slice 0 busy, resends without a grant, and requests from the
                             departing agent during and after its offboarding, described
                             below.
``offboard_buffered_pair``   Every tracker of slice 0 waits on memory and a read of an
                             inactive agent holds the REQ head. Another agent's ReadUnique
                             of a line, then a ReadUnique of the same line and a ReadShared
                             from agent 6 wait behind it when agent 6's offboarding starts.
                             Both reads of agent 6 must be answered with the error flag
                             (``ErrReqAgent`` counted three times in all), the other
                             agent's ReadUnique completes, the dirty line of agent 6 is
                             written back, no snoop reaches agent 6 after ``OFFB_DONE``,
                             and at ``OFFB_DONE`` the filter records agent 6 for none of
                             the lines.
``grant_overpromise``        The shared trackers and class 0's reserved tracker wait on
                             memory, and agents 0 and 1 are retried in class 0. A class 0
                             read of an inactive agent waits at the REQ head while the
                             reserved tracker completes, its grant goes to agent 0, and the
                             inactive read then takes it ahead of agent 0's resend. The
                             inactive read must be refused before that resend reads memory,
                             and the second class 0 grant must not come before that read
                             (its AR). Both resends are served without the error flag, only
                             the inactive read is refused and no grant is left over.
``grant_late_ack``           The shared trackers wait on memory, and a class 0 read of an
                             inactive agent takes the free reserved tracker and is refused.
                             Its CompAck is held back for 3,000 cycles. Agent 0 is retried
                             in class 0 and must get the reserved grant while the CompAck
                             is owed, and its resend must finish only after the CompAck is
                             sent, without the error flag.
``io_streams_all``           All 16 I/O write streams of a slice at once. The first line of
                             every stream is held E by an agent whose snoop answers take 40,
                             100 or 160 cycles, and each stream queues four writes into slice
                             0, then four into slice 1, the last one rewriting its first line.
                             The model's commit queue of each slice must hold a write of
                             every stream at once, a stream must overtake another, and every
                             stream must commit in order. Then every stream alternates
                             between the slices, and lines of streams 0, 8 and 15 are read
                             back.
``maint_saturated``          A flush and an offboarding of slice 0 started while eight agents
                             (seven in the small build) stream read misses into it as in
                             ``perf_stream``. The flush must end within 2,000 cycles and the
                             offboarding of slice 0 within ``4 x SfSets + 2,000`` cycles, both
                             while the stream runs. These bounds belong to the test, because
                             the specification states none. A miss is reported with the
                             time the operation took once the stream was stopped.
``offboard_power_down``      Offboarding under random traffic, one slice after the other, so
                             that the end of each slice is dated exactly by the rise of
                             ``irq_o``. In the large build a coarse group bit covers the
                             agent. No snoop may reach the agent at a slice's port from the
                             cycle of that slice's end on. The agent owns a dirty line in
                             each slice that is not one of the traffic's lines, so each
                             slice must snoop it and both lines must reach memory. After
                             both ends the agent stops answering snoops, the traffic runs
                             3,000 more cycles and must drain.
``maint_urgent_held_set``    Seven agents (eight in the large build) hammer one set of slice
                             0 and seven more sets of its bank with reads, stores, WriteBacks
                             and Evicts, so that lookups of the set are held at S0 or read
                             from the write queue. A dirty line of the set, held by an agent
                             outside the hammer, is flushed 24 times, each flush started 0 to
                             11 cycles after a request of the set reaches the REQ port. Each
                             flush must send SnpCleanInv to the holder, write the line to
                             memory and end within the flush bound below. The holder is then
                             offboarded twice while the hammer runs, and each offboarding of
                             slice 0 must end within ``4 x SfSets + 2,000`` cycles. The test
                             prints how many flushes waited while requests of the set arrived
                             and the write queue stalled (``wq_stall``), and fails if none
                             did.
``maint_urgent_replay``      Agent 1 holds a line with its CompAck held back, and a
                             ReadShared of agent 2 waits behind it in the line's chain. The
                             CompAck is released and a flush of the set is started from 8
                             cycles before to 15 cycles after it, in 48 runs on fresh sets,
                             while four agents stream read misses into slice 0 so that the
                             flush waits until it is urgent. Even runs flush the woken line,
                             odd runs a dirty line of agent 3 in the same set. A flush of the
                             woken line that goes first sends SnpCleanInv to agent 1, and the
                             ReadShared then gets E. One that goes second follows the
                             ReadShared, which agent 1 forwards, and invalidates both agents.
                             Memory must hold the dirty line after every run, and every flush
                             must end within the flush bound, counted from the CompAck of the
                             ReadShared when the flush follows it. Both orders must occur,
                             and at least one run must bring the flush and the replay to S0
                             within 2 cycles of each other, as estimated from their latencies
                             on the idle slice.
``retry_undefined_node``     The I/O agent takes every tracker of slice 0 with ReadOnce, the
                             shared trackers in class 0 and then one in each class, while
                             memory holds every R beat. A ReadShared with ``allow_retry`` set
                             from the first undefined node (``IoNode + 1``) and then one from
                             agent 2, both of class 3, arrive before memory lets the reads
                             go. The undefined node must get no RetryAck and no CreditGrant,
                             and one CompData with the error flag after the release.
                             ``ErrReqAgent`` must be counted once, logged with its ``txn``,
                             source and opcode, and raise the interrupt. Agent 2's read may
                             be retried once and is then granted, and every ReadOnce
                             completes.
``dat_run_slots``            Agents 5 to 7 (5 to 12 in the large build) send eight WriteFull
                             each to lines that nobody holds while the fabric holds every DAT
                             flit to slice 0 and memory holds every read. Eight Atomics of
                             every kind go with them, four on lines owned by agents 0 and 1
                             (one in O) and four on lines nobody holds, as do WritePartials
                             to an E and an O line and 8 read misses (16 large). DAT is then
                             let go at the rate its credits allow, and memory returns its
                             reads 6 cycles later. Every request must complete, none may get
                             RetryAck twice, every line must read back as the test computes
                             it, and each Atomic must return the line before it. The test
                             prints the DAT use of the run and the longest completion time.
``link_req_rate``            The I/O agent keeps a ReadOnce ready for slice 0 in every cycle,
                             to a new line and in the next QoS class each time, with memory
                             answering after 20 cycles so that no request is retried. Over
                             4,000 cycles after 500 of warm-up, the REQ port must carry at
                             least 0.99 flits a cycle. The test fails if the agent ran out of
                             requests or any request was retried.
``link_dat_burst``           Agents 0 to 7 send 40 (small build) or 60 (large build)
                             WriteFull to lines that nobody holds. The testbench holds their
                             WriteData at the agents until every DataReq has been answered,
                             and then lets them go at once. The burst must cross the DAT port
                             at least at 0.99 flits a cycle, from its first flit to its last,
                             and every line must hold its data afterwards.
``perf_stream_held``         Agents 0 to 7 read every way of 64 sets of slice 0, two lines
                             each per set, and keep the lines in E, with no eviction. They
                             then stream ReadShared misses into those sets, 64 in flight
                             each, and keep every line they are granted. Each miss evicts a
                             line whose owner answers SnpCleanInv with SnpRespData, so every
                             line read brings one DAT flit in. R-channel use is measured
                             over 3,000 (large build) or 6,000 cycles (small build) after
                             1,000 cycles of warm-up, against the targets of
                             ``perf_stream``. The test fails if no SnpRespData reached the
                             port in that window.
``case:<name>``              A case file of ``dv/tests/cases/``, described below.
============================ ================================================================

The flush bound of the ``maint_urgent`` tests follows from
:doc:`microarchitecture` (Maintenance, Eviction engine). An urgent operation
whose set is held waits at most 13 cycles for S0: 3 until it is taken from a
free set, 5 for S1 to S5, 4 for the write queue to drain an older image of
the set and 1 before the set can be read. Traffic can then add up to 80
cycles, for eight snoop jobs of up to eight snoops ahead of the flush's own
and one B round trip of a full writeback buffer. A flush under traffic must
therefore end within 93 cycles more than the same flush of a dirty line on
the idle slice, counted from its APB write to the rise of ``irq_o`` with
only the flush interrupt enabled.

On commit d9c9dff both ``maint_urgent`` tests pass in both builds
(``make test``). In ``maint_urgent_held_set`` every flush under the hammer
ends within 46 cycles against the bound of 128, and 11 of the 24 flushes in
the small build and 9 in the large build waited while requests of their set
arrived and the write queue stalled. The offboardings of slice 0 take about
3,600 cycles in the small build and 25,700 in the large build. In
``maint_urgent_replay`` the stream brings a request to the REQ port in each
of the first 13 cycles of every flush. The flush goes first when it is
started up to 5 cycles after the CompAck release and second from 6 cycles
on, and 5 runs bring the flush and the replay to S0 within 2 cycles of each
other. The longest flush takes 56 cycles, behind the woken ReadShared.

On commit 9b641fc ``io_streams_all`` and ``maint_saturated`` pass in both
builds (``make test``). Before a waiting maintenance operation took S0 ahead
of new requests, the large build's ``maint_saturated`` failed, because at
100% R-channel use the flush ended only 453 cycles after the stream stopped.
``offboard_power_down`` passes in both builds on commit 43806a6. On its first commit it failed its memory check,
because the agent's slice 1 lines were also the traffic's lines, and the
other agents took the dirty line away and rewrote it before the
offboarding started.

In the ``head_block`` tests each class's reserved tracker and every shared
tracker of slice 0 hold a read whose R beat the memory keeps back. Then
``NumTrk + 4`` more reads are retried, two in each of classes 0 to 2 and
the rest in class 3, so that more retries wait in every pool than it has
trackers. The memory then makes every held read due at once and returns
one R beat a cycle in random order. The requests that are never retried
are sent between 16 cycles before and 6 cycles after that release, at an
offset drawn from the seed, so that they reach the REQ port before the
first resend. The test fails unless every request completes, each request
that is never retried gets its answer (the error flag for the reads and
resends, ``ErrReqAgent`` counted once each, and a WriteBack served and its
line read back by another agent) and reached the port ahead of the first
resend, no RetryAck is sent after the fill, each retry gets one CreditGrant
and one resend, and no grant is left over. Afterwards the fill is repeated,
and every shared tracker and each reserved tracker must be taken again. A
hang is reported by the cycle watchdog, which these tests set to 100,000
cycles. On RTL that keeps a tracker bound to each grant, every variant
hangs.

In ``random_all_no_retry`` four agents of the large build (16 to 19), and
one agent of the small build, stream ``4 x NumTrk / 3`` reads between them
into slice 0, one class per agent, so that reads of every class are
retried. One more agent (20 large, 7 small) sends ReadShared and
ReadUnique with ``allow_retry`` clear and no grant, at random and at most
two at a time, and each must get the error flag. The departing agent gives
up two of its lines and sends a ReadShared after its ``SHN_OFFBOARD``
writes, and sends three reads after its offboarding has ended, before its
active bit is set again. None of these may get RetryAck. The small build
runs six agents in the random traffic instead of eight.

In ``perf_stream_full`` the testbench writes every set of slice 0 through
the filter backdoor after the initialization sweep. Each way holds an entry
in E for a line that no agent holds, owned by agent ``set mod 8``, and the
reference model records the same entries. Every streaming read therefore
allocates into a full set, and its eviction sends SnpCleanInv to an agent
that answers SnpResp I.

``random_all`` runs 8 agents in the small build and 16 in the large
build, with the I/O agent, over 20 lines of one set in each slice and 12
lines of their own sets in each slice. Before the traffic starts, every way
of slice 0 is written as for ``perf_stream_full``, so the filter of that
slice is full and every new line evicts. The traffic has every request type
of every class, WriteBack, Evict and silent drops, I/O WriteFull and
WritePartial on eight streams, caching agents' writes and Atomics of all
seven operations in both sizes. Every link and AXI channel is stalled in
random stretches, and 2% of the R and B transfers return an error. A
caching agent drops a line granted with the error flag at once, as it may
drop any clean line, because the line then holds what R returned and the
reference model does not follow that value into later recalls. Every
second window of 2,000 cycles a random way of a crowded set is flushed, and
in the middle window one agent (5 small, 9 large) stops, is offboarded in
both slices with its requests in flight and is made active again. The test
fails unless full and partial writes, every Atomic kind, filter evictions
with dirty data, both AXI errors and stalls on every channel took place.
``+WINDOWS=<n>`` sets the number of windows (8 by default).

The soak is ``random_all`` with more windows on a seed of its own, run
outside CI with ``Vtb +TEST=random_all +SEED=4 +WINDOWS=<n>``. No soak
has run to its end yet. Two soak runs in the small build, of 30 and 20
windows, were stopped after 31 s and 79 s of CPU time to free the machine
for other runs, and neither had reported an error by then.

Seeds beyond the list were run on commit 2d06a5f, one test per seed at its
own length, with the testbench's cycle watchdog as the hang check. The
results are in the table below.

=========== ============================================= ====== ==============================
Build       Tests                                         Seeds  Result
=========== ============================================= ====== ==============================
small       ``random_all``, ``random_evict``,             4-18   every run passed but
            ``random_mix``, ``hammer_retry``,                    ``random_all`` seed 12
            ``io_stream_order``
large       ``random_all``, ``random_evict``,             3      passed
            ``random_mix``, ``hammer_retry``,
            ``io_stream_order``
large       ``random_evict``, ``random_mix``,             4      passed
            ``io_stream_order``
=========== ============================================= ====== ==============================

The failure of ``random_all`` seed 12 lay in the testbench. A ReadShared of
the departing agent reached slice 1 a few cycles before that slice's
``SHN_OFFBOARD`` write and was served. :doc:`interface` (Where requests
meet) leaves that order free, but the reference model expected the error
flag for every request that reached any slice after the first write began.
``random_all`` now holds every REQ link while an offboarding is written,
and seed 12 and the listed seeds 1 to 3 pass with it. Seeds 19 and 20 of
the small build, seed 18 of its ``io_stream_order``, seeds 5 to 8 of the
large build, and seed 4 of the large build's ``random_all`` and
``hammer_retry`` were not run.

The reference model takes the returning agent as active in a slice from the
start of its ``SHN_ACTIVE_LO`` or ``SHN_ACTIVE_HI`` write to that slice.
A slice can snoop the agent for a coarse group bit as soon as its own bit is
set, while the next slice is still being written, and seed 1 of the large
build's ``random_all`` reaches that window. Every request sent before the
last write ends is taken as sent before the return.

Seeds 19 to 40 of the small build and 5 to 16 of the large build were
started on commit f619b0b with the plain testbench, one or two runs at a
time, while the machine's load average stood between 13 and 65. The wall
times are therefore up to several times those of an idle machine, and the
longest of each row fell in the heaviest load. None of these seeds was
added to the test list, because the CI run already takes longer than its
aim.

=========== ============================= ============ ====================== ===============
Build       Test                          Seeds        Result                 Wall time a run
=========== ============================= ============ ====================== ===============
small       ``random_all``                19-40        every run passed       35 s to 1,838 s
small       ``random_mix``,               19-40        every run passed       17 s to 69 s
            ``random_mix_io``
small       ``random_evict``              19-25        every run passed       21 s to 85 s
small       ``random_axi_err``            19           passed                 55 s
large       ``random_all``                5-10         every run passed       139 s to 2,225 s
=========== ============================= ============ ====================== ===============

Seeds 26 to 40 of ``random_evict`` and 20 to 40 of ``random_axi_err`` in the
small build, seeds 11 to 16 of the large build's ``random_all``, and the
large build's other random tests on seeds 5 to 16 were not run, for lack of
machine time.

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

The testbench samples the cover points of the table below at the
transaction level. It takes them from the flits, AXI beats and APB
accesses at the ports of ``shn_top``, from the reference model's directory
entry at each lookup, and from the behavioral agents, and never from a
signal inside the design. Each test prints its hits at its end, one line
``cover bin <bin> <count>`` for every bin that it hit, followed by ``cover
bins <n>`` with the number of those lines. A hit of a test that fails is not
counted.

The bins and the build whose suite must hit each one are listed in
``dv/coverage/cover_points.list``. The sharer format bins belong to the
large build and every other bin to the small build. In the bin names,
``<state>`` is the state of the entry as the lookup found it (I, S, E or O,
where O without sharers counts as E), ``<request>`` a request opcode and
``<class>`` a QoS class from 0 to 3.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Group and bins
     - A bin is hit by
   * - request x state found (``row.<request>.<state>``,
       ``row.CleanUnique.precise.<state>`` or ``other.<state>``,
       ``row.WriteBack.owner.<state>`` or ``other``,
       ``row.Evict.owner.<state>``, ``sharer.<state>`` or ``other``)
     - A lookup of the request on the state found. CleanUnique counts as
       ``precise`` when its requester is a precise sharer. WriteBack and
       Evict count as ``owner`` when sent by the recorded owner of an E or O
       entry, and Evict as ``sharer`` when sent by a precise sharer of an S
       or O entry. A ReadShared, ReadUnique or CleanUnique from the recorded
       owner of an E or O entry counts in the next group and not here.
   * - recorded owner requesting (``owner.<request>.<state>``)
     - A ReadShared, ReadUnique or CleanUnique from the recorded owner of an
       E or O entry. An owner in O holds its line, so ``owner_rerequest``
       drops a clean O copy to stand for a lost line, which breaks agent rule
       5.
   * - sharer format (``format.pointer.<state>``, ``format.coarse.<state>``,
       ``format.enter_coarse``, ``format.leave_coarse``,
       ``format.coarse_covers_owner``)
     - A lookup on S or O in pointer or in coarse mode, a lookup that leaves
       a pointer entry in coarse mode, an invalidating request that finds
       coarse mode and leaves pointers, and a lookup on O whose coarse vector
       has the owner's group bit set.
   * - forwarding result (``fwd.<snoop>.<state>.with`` or ``without``)
     - The answer to the snoop, for an entry found in E or O. With forwarding
       is SnpResp with ``fwd`` set, and without is SnpResp with ``fwd`` clear
       or SnpRespData.
   * - race 1 (``race.1.same_line_waits``)
     - A request that reaches the REQ port while a transaction on its line is
       in progress.
   * - race 2 (``race.2.unique_grant_after_acks``, ``race.2.two_phase``)
     - A ReadUnique or CleanUnique that sent SnpInv completing, and a
       ReadUnique on O that snoops in two phases.
   * - race 3 (``race.3.request_waits_for_compack``)
     - A request that reaches the REQ port after its line's transaction was
       answered and before its CompAck arrived.
   * - races 4 and 5 (``race.4.WriteBack.<snoop>``, ``race.5.Evict.<snoop>``)
     - A snoop of a transaction that reaches an agent with a WriteBack or
       Evict of the line outstanding. The snoops are SnpSharedFwd,
       SnpUniqueFwd, SnpOnceFwd and SnpCleanInv for WriteBack, SnpSharedFwd
       and SnpUniqueFwd for Evict, and for both the SnpInv of a CleanUnique
       (``SnpInv_CleanUnique``).
   * - race 6 (``race.6.cleanunique_converted``)
     - A CleanUnique from a caching agent that is not recorded precisely.
   * - race 7 (``race.7.cleanunique_dirty_owner``)
     - A CleanUnique recorded precisely on O whose owner held the line dirty
       when the request reached the REQ port.
   * - race 8 (``race.8.silent_drop_fwd``)
     - A forwarding snoop on E answered by SnpResp with ``fwd`` clear.
   * - race 9 (``race.9.snoop_meets_own_request``)
     - A snoop of a transaction that reaches an agent with another request of
       its own outstanding on the line.
   * - race 10 (``race.10.read_meets_write``)
     - A read served by memory or the writeback buffer that reached the REQ
       port before the B response of an earlier write of its line.
   * - retry and grant (``retry.<class>.retryack``, ``creditgrant``,
       ``reserved``, ``grant_early``, ``resend_waits``)
     - RetryAck and CreditGrant of the class at the port. For ``reserved``, a
       first send answered without RetryAck and without the error flag, while
       another class had a waiting retry and its own class had none, from its
       arrival until it or a later request of the slice was answered. For
       ``grant_early`` and ``resend_waits``, a resend whose tracker (the
       ``dbid`` or snoop ``txn`` of its first answer) received the CompAck of
       its previous transaction after the CreditGrant, or after the resend
       arrived.
   * - memory side (``mem.read_from_buffer``, ``mem.r_out_of_order``,
       ``mem.rresp_error``, ``mem.bresp_error``)
     - A read from memory that completes without an AR, an R beat for another
       ID than the oldest outstanding AR, and an R or B handshake whose
       response is not OKAY.
   * - errors (``err.code.<n>``, ``err.cause.<cause>``, ``err.compdata``,
       ``err.comp``)
     - Events of error code ``n`` (1 to 9), counted from the
       ``SHN_ERR_COUNT`` reads of the test and from the reads of every
       counter of both slices that each test makes at its end. A request with
       the error flag, by the first cause of the request error table of
       :doc:`interface` (Errors) that applies: ``slice``,
       ``opcode_undefined``, ``opcode_io_caching``, ``atomic_aop``,
       ``atomic_offset``, ``agent_undefined``, ``agent_inactive``,
       ``agent_offboarding`` or ``resend_without_grant``. CompData and Comp
       with ``err`` at the port.
   * - reset (``reset.mid_traffic``, ``reset.first_apb``,
       ``reset.first_req``)
     - A reset asserted while traffic has not drained, an APB setup phase in
       the cycle after the release edge, and a REQ flit in the cycle after
       the home's first REQ credit.
   * - inbound RSP lanes (``lanes.compack_lane1``, ``lanes.both``,
       ``lanes.two_compacks``, ``lanes.three_to_one``)
     - A CompAck on lane 1, flits on both lanes in one cycle, a CompAck on
       each lane in one cycle, and a flit on each lane together with a
       SnpRespData or WriteData that all name the same home transaction (a
       tracker or an eviction entry) in one cycle.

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
Every unit testbench reports a mismatch through the ``fail`` function of
``dv/include/shn_tb_fail.svh``, which prints the cycle and the message and
stops the test after 20 errors.

================== ==============================================================
Unit               What its model checks
================== ==============================================================
``ingress``        Link credits, allocation, RetryAck and CreditGrant order per
                   class, and the request error checks. Up to two trackers are
                   freed a cycle, and a resend takes its tracker in the cycle
                   the free is shown.
``hazard``         Line chains in arrival order with eviction entries inserted
                   at the head or behind a head that has looked up, results,
                   wake-ups and re-reports within their bounds. For I/O write
                   streams, that no post, Comp or release of a write is allowed
                   before every older write of its stream has taken it, that it
                   is allowed in the cycle after the last of them did, that
                   other requests are never held, and that each of four streams
                   reaches at least 8 writes in flight. Resets in mid-traffic.
                   Up to two releases a cycle, a released tracker allocated
                   again in its release cycle, and a phase on one line with a
                   request and an eviction in every cycle, which must meet a
                   tracker release at every distance from two cycles before to
                   two cycles after.
``sf_pipe``        Every decision, victim and maintenance result of the filter
                   pipeline against its own directory and LRU model, with random
                   replays, new requests, cancelled lookups, stale replays,
                   repair passes, a full eviction buffer and injected SECDED
                   errors. Every write queue drain, every read of a set from
                   the queue and the ``wq_stall`` probe are checked in every
                   cycle. Reads of random sets must sustain at least 0.85
                   lookups a cycle with writes drained past the oldest
                   entry, and five sets of one bank, each written four
                   times, must keep their last owner. Lookups of one set
                   must be 6 cycles apart, each reading the image of the
                   one before from the queue. A set read from the queue
                   while cancelled reads of its bank keep the older image
                   there must hold a third lookup while it has two images,
                   and some queue read must keep the other port from a
                   drain.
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
                   ``ErrRspUnexpected`` event of stray responses. Up to three
                   responses a cycle are counted in port order, grouped on one
                   entry, and a surplus beyond what an entry owes is dropped
                   with one event per port. The active mask changes under
                   traffic, and the unit is reset with jobs in flight.
``rsp_rx``         Both RSP lanes and DAT against a model of the receive
                   buffers, the tracker expectations and the snoop counts. The
                   CompAck ports in the cycle of the head, two CompAcks in one
                   cycle, both lanes acking one tracker (lane 1 dropped), a
                   CompAck beside the last SnpResp of another transaction, three
                   responses for one eviction entry, a duplicate SnpResp on
                   lane 1 in the cycle of the expected one, three unexpected
                   flits in one cycle, and a second WriteData behind the
                   first. Credits per lane are checked against the buffer
                   depth and the 8-cycle return bound, with one lane held and
                   with both lanes and DAT at one flit a cycle. DAT is held
                   at one flit a cycle over two 4-cycle hops, and no DAT flit
                   may reach the port from 10 cycles after the hold rises
                   until 10 cycles after it drops, when one flit a cycle must
                   resume. No DAT credit is pulsed in the cycle after a held
                   one. The unit is reset with flits offered on every port,
                   and the first flits go out in the cycle their credits
                   allow.
``egress``         The RSP round-robin from reset, the DAT bypass and slot
                   reads against the link credits, the credit reserved for a
                   slot read, the slot flit with the bytes that were never
                   written sent as zero, and every ready signal, under slow
                   credit returns and a busy read port, with resets in
                   mid-traffic.
``databuf``        The byte-valid merge: requester data over any bytes, fill
                   data only over invalid bytes, in any order, on back-to-back
                   writes to one slot, with clears, and the read latency and
                   returned mask on each port. Memory and atomic writes are
                   offered behind receive runs and must be taken in the first
                   cycles without a receive write, and ``wr_wait_o`` must be
                   high in exactly the cycles after one of them was refused.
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
                   ``wr_posted``, the error log, and exactly one ``rd_arrive``
                   of the right tracker in the cycle after each R handshake.
``tracker_table``  The tracker table with stand-ins for the hazard unit, the
                   filter pipeline, the snoop unit, the AXI master and the
                   response receiver, with random delays and back-pressure on
                   every port. Reads from memory with and without snoops,
                   forwarded reads, forwards that bring no line (with the
                   second pass and ``ErrFwdMissing``) or bring it to the home,
                   two-job ReadUnique, CleanUnique, Evict, WriteBack,
                   WriteFull and WritePartial, and requests with errors, with
                   chained trackers, retried and speculative lookups, bypassed
                   memory data and RRESP errors. Each replay, job, read, post,
                   DataReq, Comp and CompData against the decision, and every
                   release and grantable report against what the tracker
                   still owes, where a read may be reported grantable as its
                   memory data arrives only if its header then allows the
                   bypass. CompAcks arrive on both lanes, a tracker that
                   owes only its CompAck must be released in the next cycle,
                   and an idle tracker is allocated again in the cycle its
                   release is shown. Atomics and the I/O stream holds are not
                   driven.
================== ==============================================================

Mutants
-------

A mutant is a one-line fault planted in a copy of the repository, never in
the product. The table ``dv/mutants/mutants.tsv`` gives each mutant's file,
line, old and new text, and the tests that must catch it, separated by
semicolons. Every row names a unit test first. A row can add top-level tests
after it, and such a row also runs the smoke list ``dv/mutants/smoke.list``
when its own tests do not catch the mutant. ``make mutants`` runs every row
and is part of CI. You can limit a run to some units with
``MUTANT_UNITS`` (prefixes of the file names, for example
``MUTANT_UNITS=shn_snoop``).

For each mutant the script copies the sources from one snapshot taken at the
start, changes the line, builds only the testbench that the next test needs,
and stops at the first test that fails. A test judges a mutant only after it
has passed on the unmutated design, which is built from the same snapshot
the first time a row needs that test. A mutant is killed when its simulation
ends by itself and reports a failure. A failed assertion, a ``$fatal`` and
the testbench's own cycle watchdog all count. The following outcomes are not
kills, and each of them fails the run:

- a build error, or a build still running after 3,600 s,
- a test still running at its wall-clock limit of 900 s,
- a test ended by a signal without a failure message,
- a test that fails on the unmutated design,
- a line that can no longer be found in its file.

A survivor fails the run too, unless it is listed in
``dv/mutants/equivalent.list`` or ``dv/mutants/known_survivors.list``. The
run writes one verdict per row to ``build/mutants/results.tsv``, with the
deciding test and the first failure line it printed, and ends that file with
a summary line. Each row's build and test output is kept in
``build/mutants/logs``, and every build's time and peak memory in
``build/mutants/builds.tsv``.

Build cost
~~~~~~~~~~

Mutant builds pass ``--output-groups 0 -fno-dfg`` to Verilator (through
``SIM_EXTRA_FLAGS``) and compile through ccache when it is installed. Every
generated C++ file is then compiled on its own, and Verilator's data-flow
optimizer is left out, so a mutant recompiles only the few files that hold
the changed code. With the grouped files of ``make test``, the changed module
shares a compile with half of the design. The optimizer numbers its
temporaries across the whole model, so a mutant that adds or removes one
changes most files. With the optimizer on, the filter pipeline's mutants
(M01, M06 and M30) rebuilt their unit testbench in 303 s to 306 s, as long as
from an empty cache, and with it off the longest mutant build took 40 s
(``make mutants``, ``build/mutants/builds.tsv``). Every copy sits at the same
depth below ``build/mutants``, which is the cache's base directory, so the
copies hit each other's objects.

The table compares the small top-level build of the unmutated design, with
an empty cache, and that of mutant M04 after it, with the optimizer still
on. It was measured by hand with the rule of
``make top-build BUILD=small VJOBS=2`` and the cache set as ``make mutants``
sets it, on 8 cores while other jobs kept the load average near 25. Memory
is the peak resident size of the whole build, Verilator included.

=============================================== ========= =========== ================
Build, two compile jobs                         Wall time Peak memory Objects compiled
=============================================== ========= =========== ================
Grouped files, empty cache                      394 s     2.8 GiB     11 of 11
Grouped files, mutant after the unmutated build 190 s     1.4 GiB     1 of 11
Split files, empty cache                        353 s     2.7 GiB     71 of 71
Split files, mutant after the unmutated build   50 s      0.65 GiB    1 of 71
=============================================== ========= =========== ================

Verilator itself takes about 40 s of each top-level build and 0.37 GiB, and
one file of the testbench needs 2.1 GiB to compile. In a trial run of
``scripts/mutants.py`` on a copy whose rows M04, M13 and M19 named only
top-level tests, with the optimizer off, the unmutated small top-level
testbench built in 209 s with 4 compile jobs. The mutant builds of M04 and
M13 then took 33 s and 30 s with at most 0.67 GiB, but M19 (a loop bound in
the snoop unit) still changed 12 of the 69 files and took 257 s and 2.45
GiB, about as much as an empty cache. The smoke list passed on the
unmutated build with these options.

Each build holds a share of the memory that was free when the run started,
less 3 GiB. A top-level build holds 2.5 GiB and a unit build 1.5 GiB, with
0.5 GiB more for each further compile job, and a build waits until its share
is free. ``MUTANT_JOBS`` sets how many mutants run at a time. Its default of
0 takes the number of cores, or fewer when the memory cannot hold that many
unit builds. ``VJOBS`` sets the compile jobs of each build, and its default
shares the cores among the mutants. Each build of the unmutated design gets
half of the cores, because every mutant of its unit waits for it. A build
killed for memory is retried once, alone.

Results
~~~~~~~

``make mutants`` in the run of ``.ci/run`` on commit 79f2a74 ran all 64
rows of the table in 8.9 minutes on 8 cores, 8 mutants at a time, on a
machine shared with the proofs and a layout run. It killed 56 rows with
their unit tests, took M18, M19, M21, M25, M39 and M56 as equivalent from
``dv/mutants/equivalent.list``, and took M46 and M48 as the two waived
survivors of ``dv/mutants/known_survivors.list``. No top-level testbench
was built.

==== ====================== ========== ============================
Row  Unit                   Verdict    Deciding test
==== ====================== ========== ============================
M01  ``shn_secded_enc``     killed     small unit sf_pipe 1
M02  ``shn_axi_wbb``        killed     small unit axi_master 1
M03  ``shn_axi_master``     killed     small unit axi_master 1
M04  ``shn_snoop``          killed     small unit snoop 1
M05  ``shn_axi_master``     killed     small unit axi_master 1
M06  ``shn_sf_pipe``        killed     small unit sf_pipe 1
M07  ``shn_egress``         killed     small unit egress 1
M08  ``shn_databuf``        killed     small unit databuf 1
M09  ``shn_snoop``          killed     small unit snoop 1
M10  ``shn_axi_master``     killed     small unit axi_master 1
M11  ``shn_snoop``          killed     small unit snoop 1
M12  ``shn_hazard``         killed     small unit hazard 1
M13  ``shn_egress``         killed     small unit egress 1
M14  ``shn_snoop``          killed     small unit snoop 1
M15  ``shn_axi_master``     killed     small unit axi_master 1
M16  ``shn_tracker_arb``    killed     small unit tracker_table 1
M17  ``shn_hazard``         killed     small unit hazard 1
M18  ``shn_hazard``         equivalent none, proved equivalent
M19  ``shn_snoop``          equivalent none, proved equivalent
M20  ``shn_axi_master``     killed     small unit axi_master 1
M21  ``shn_snoop``          equivalent none, proved equivalent
M22  ``shn_axi_master``     killed     small unit axi_master 1
M23  ``shn_sf_decide``      killed     small unit sf_pipe 1
M24  ``shn_ingress``        killed     small unit ingress 1
M25  ``shn_sf_victim``      equivalent none, proved equivalent
M27  ``shn_snoop``          killed     small unit snoop 1
M28  ``shn_sf_decide``      killed     small unit sf_pipe 1
M29  ``shn_snoop``          killed     small unit snoop 1
M30  ``shn_sf_pipe``        killed     small unit sf_pipe 1
M31  ``shn_sf_evict``       killed     small unit sf_evict 1
M33  ``shn_atomic``         killed     small unit atomic 1
M34  ``shn_atomic_alu``     killed     small unit atomic 1
M35  ``shn_maint_ctrl``     killed     small unit maint 1
M36  ``shn_maint``          killed     small unit maint 1
M37  ``shn_hazard_stream``  killed     small unit hazard 1
M38  ``shn_hazard_stream``  killed     small unit hazard 1
M39  ``shn_rsp_rx``         equivalent none, proved equivalent
M40  ``shn_rsp_rx``         killed     small unit rsp_rx 1
M41  ``shn_snoop``          killed     small unit snoop 1
M42  ``shn_snoop``          killed     small unit snoop 1
M43  ``shn_rsp_rx``         killed     small unit rsp_rx 1
M44  ``shn_rsp_rx``         killed     small unit rsp_rx 1
M45  ``shn_sf_wq``          killed     small unit sf_pipe 1
M46  ``shn_sf_wq``          waived     none, listed as a known survivor
M47  ``shn_sf_wq``          killed     small unit sf_pipe 1
M48  ``shn_sf_wq``          waived     none, listed as a known survivor
M49  ``shn_tracker_table``  killed     small unit tracker_table 1
M50  ``shn_tracker_table``  killed     small unit tracker_table 1
M51  ``shn_hazard``         killed     small unit hazard 1
M52  ``shn_hazard``         killed     small unit hazard 1
M53  ``shn_hazard``         killed     small unit hazard 1
M54  ``shn_ingress``        killed     small unit ingress 1
M55  ``shn_hazard``         killed     small unit hazard 1
M56  ``shn_ingress``        killed     small unit ingress 1
M57  ``shn_hazard``         killed     small unit hazard 1
M58  ``shn_hazard``         killed     small unit hazard 1
M59  ``shn_pkg``            killed     small unit sf_evict 1
M60  ``shn_sf_wq``          killed     small unit sf_pipe 1
M61  ``shn_sf_wq``          killed     small unit sf_pipe 1
M62  ``shn_sf_wq``          killed     small unit sf_pipe 1
M63  ``shn_sf_pipe``        killed     small unit sf_pipe 1
M64  ``shn_sf_pipe``        killed     small unit sf_pipe 1
M65  ``shn_sf_pipe``        killed     small unit sf_pipe 1
M66  ``shn_sf_pipe``        killed     small unit sf_pipe 1
==== ====================== ========== ============================

Rows M39 to M44 were drawn over the lines of ``shn_rsp_rx`` and
``shn_snoop`` that changed for the second RSP lane, rows M45 to M48 over
the write queue drain, rows M49 to M58 over the registered tracker release
in the tracker table, ingress and the hazard unit, and M59 over the shared
round-robin pick in ``shn_pkg``, each with ``scripts/mutants.py draw``.
M32 left the table, because its line moved from ``shn_sf_evict`` into the
shared pick, where M59 plants the same fault. M46 and M48 each extend a
loop one past the last slot of the write queue, so the extra iteration
only writes out of range, as in M18, M19, M21 and M25, and both are proved
equivalent (see Survivors below). Rows M60 to M66 were drawn over
the lines of the second write queue drain in ``shn_sf_wq`` and
``shn_sf_pipe``, and the sf_pipe unit test kills every one of them with its
second drain and newest-image checks. Rows M67 to M72 were drawn over the
lines of the queue read and of the registered write data selects of each
bank. Their run with the sf_pipe unit test alone (``scripts/mutants.py run
--units shn_sf_wq shn_sf_pipe``, 30.7 minutes for the six rows, one at a
time) is listed below. M67, M68 and M71 survive it. M67 and M68 are
proved equivalent, and M71 is the one waived survivor.

==== ====================== ========== ============================
Row  Unit                   Verdict    Reason
==== ====================== ========== ============================
M67  ``shn_sf_wq``          equivalent the line feeds only the assertion
                                       ``wq_two_images_per_set_a``, which
                                       the mutant silences
M68  ``shn_sf_pipe``        equivalent the extra loop pass selects the
                                       write data of a bank that does not
                                       exist, as in M46 and M48
M69  ``shn_sf_wq``          killed     ``wq_read_slot_a`` in the sf_pipe
                                       unit test
M70  ``shn_sf_pipe``        killed     the S0 take and ``wq_stall`` checks
                                       of the sf_pipe unit test
M71  ``shn_sf_pipe``        waived     the reset value of the queue read flag
                                       of S1 reaches only the S2 select of a
                                       stage that holds no lookup
M72  ``shn_sf_pipe``        killed     the newest-image check of the sf_pipe
                                       unit test
==== ====================== ========== ============================

The write queue later moved its images from two register files into one
flop array, and each bank took its write data from a register of its own.
The lines of M63, M66 and M72 left the pipeline with the per-bank write
data selects. These rows were redrawn with their class over the bank drive
next to the new write word registers. M63 and M72 clear the write enable
of the first and of the second queue drain, and M66 runs the bank loop one
past the last bank. Every row of the two files except M30 and M70, whose
lines did not move, was run again with the sf_pipe unit test, one at a time with one compile job each, with the
results below. M65's line number now points at the second drain's request
again, which it was drawn on.

==== ====================== ========== ===================================
Row  Unit                   Verdict    Deciding check
==== ====================== ========== ===================================
M06  ``shn_sf_pipe``        killed     the directory model of the unit test
M45  ``shn_sf_wq``          killed     ``wq_drain_idle_bank_a``
M46  ``shn_sf_wq``          equivalent survives, listed as equivalent
M47  ``shn_sf_wq``          killed     the second drain model
M48  ``shn_sf_wq``          equivalent survives, listed as equivalent
M60  ``shn_sf_wq``          killed     the second drain model
M61  ``shn_sf_wq``          killed     the second drain model
M62  ``shn_sf_wq``          killed     the second drain model
M63  ``shn_sf_pipe``        killed     the directory model of the unit test
M64  ``shn_sf_pipe``        killed     ``write_newest_a``
M65  ``shn_sf_pipe``        killed     the newest-image check at S2
M66  ``shn_sf_pipe``        killed     ``s1_reads_bank_a``
M67  ``shn_sf_wq``          equivalent survives, listed as equivalent
M68  ``shn_sf_pipe``        equivalent survives, listed as equivalent
M69  ``shn_sf_wq``          killed     ``wq_read_slot_a``
M71  ``shn_sf_pipe``        waived     as before
M72  ``shn_sf_pipe``        killed     the newest-image check at S2
==== ====================== ========== ===================================

M66 plants an out-of-range pass of a loop, like M68, but the unit test
kills it, so the Verilator model does not leave that write out. M71 still
applies, because the S1 flag only selects the word that S2 checks, and the
word reaches payloads whose valid is low. The proofs of M46, M48 and M67
now read the formal build, as M68 does, because the queue images are flops
and no longer a black box, and the small build holds 4,800 image bits.

Survivors
~~~~~~~~~

A surviving mutant gets a test written from the specification, or is
proved equivalent to the design. ``make mutants-equiv`` runs eqy on the
mutated module against the original for every mutant in
``dv/mutants/equivalent.list``, ``EQUIV_JOBS`` proofs at a time. Each line
of that list names the mutant and the build whose packages its proof reads.
A mutant that is neither caught nor proved is listed in
``dv/mutants/known_survivors.list`` with its reason.

Both copies are read with ``SYNTHESIS`` defined, so a proof compares the
logic and leaves the assertions out. eqy matches the nets of the two copies
by name, cuts the module into partitions between matched nets, and proves
each partition with its SAT strategy to a depth of 5 cycles. Every bit of
a matched net goes into the same partition. The RAM
wrappers ``shn_ram_1p`` and ``shn_ram_1r1w`` are read as black boxes, so
their ports are compared but their arrays are not partitioned bit by bit.
With the arrays in, the two copies of the set images split the write queue
of the small build into 23,544 partitions, and a proof of M46 had covered
about 1,200 of them after ten minutes. A constant index past the end of an
array is read as a warning, as in the Verilator build, because the extra
pass of a generate loop (M68) indexes one bank past the last.

A proof of M68 on the small build's pipeline still has 13,624 partitions,
of which 475 were proved in its first three minutes, so M68 is proved on
the formal build, whose filter has 4 sets of one way. The black boxes were
checked with a copy of the write queue whose other word is read at the
wrong address, and eqy failed on the partition of that address.

Each partition costs one start of Yosys, which is why the bits of a net
are joined. Cut bit by bit, the proof of M18 has 3,827 partitions, 2,688 of
them single bits of the hazard unit's line CAM (``addr``), and took 428 s
on one core (commit ae3c6ba). Cut bit by bit, the write queue's flop copy
of the set images gives M46 1,565 partitions, of which 311 were proved in
its first 300 s.

The table gives the proofs with every bit of a net in one partition, as
on commit c7ca982, run one at a time on one core of the shared machine
(``make mutants-equiv EQUIV_JOBS=1`` on commit ccaf572 for M18 to M39, and
the script of that target for the others). M48 and M67, on the same module
as M46, were not timed.

==== ================= ====== ========== ==========
Row  Module            Build  Partitions Time
==== ================= ====== ========== ==========
M18  ``shn_hazard``    small  130        104 s
M19  ``shn_snoop``     small  84         30 s
M21  ``shn_snoop``     small  84         30 s
M25  ``shn_sf_victim`` small  3          2 s
M39  ``shn_rsp_rx``    small  54         15 s
M46  ``shn_sf_wq``     small  43         229 s
M56  ``shn_ingress``   small  126        33 s
M68  ``shn_sf_pipe``   formal 295        30 s
==== ================= ====== ========== ==========

M67 clears a flag that feeds only the assertion
``wq_two_images_per_set_a``. Its proof shows that the logic is unchanged,
and the assertion could fire only if the queue held three images of one
set, which S0 prevents by holding a set that has two.

M71 is waived. It sets the S1 queue-read flag at reset, and the flag is
loaded from S0 in the first cycle after reset. In the cycle after that, S2
selects the write queue word instead of a bank word, although S2 holds no
lookup. The word reaches the error payload, the S3 to S5 registers and one
free slot of the write queue, and each of these is read only with a valid
or overwritten before it is, so no test can tell the mutant apart. The
mutant is not equivalent net by net, because those payloads differ while
their valids are low. A proof through a harness that clears each payload
of ``shn_sf_pipe`` while its valid is low, with all outputs in one eqy
partition and the ``abc pdr`` engine, was stopped without a result after
two minutes on the formal build. A bounded check of that partition with
``abc bmc3``, from a reset in its first cycle, found no difference in the
13 cycles after reset in 12.8 minutes, and the same check fails on M70 at
cycle 8. It supports the reason above but proves nothing past its depth.

Coverage
--------

``make coverage`` builds the top-level testbench of the small and the large
build with Verilator line and toggle coverage, runs every top-level test of
both builds in ``dv/tests/tests.list`` on them, and merges the results of
each build. ``COVERAGE_BUILDS`` picks the builds (``small large`` by
default). The testbench is excluded from the count. The report
``build/cov_<build>/report.txt`` gives line, branch and toggle coverage by
module, and ``holes.txt`` beside it lists every point that was never hit.
``build/cov_merged/report.txt`` counts both builds together, with a point
hit when either build hit it. The run fails when line or branch coverage of
the design is below 90% in any of these reports. Every exclusion in
``dv/coverage/exclusions.list`` applies to both builds and gives its
reason.

Each coverage run of a test also writes the verdict that ``make test``
would give it, by the same rule (``TEST PASSED`` and no assertion
message). ``make test REUSE_COVERAGE=1`` takes that verdict and log
instead of running the test again, but only when the instrumented binary is
up to date with the sources and the verdict is newer than the binary. CI
runs ``make coverage`` before ``make test`` in this way, so each top-level
test runs once. The instrumented binary is built from the same sources and
options as the plain one, with line and toggle counters added.

The same run collects the cover points of the test plan from the logs of
its tests. ``scripts/cover_points.py`` adds up the hits of every passing
test and writes ``build/cov_small/cover_points.txt``, with the hits of each
bin in each build and the first test, in list order, that hit it. When the
large build is left out, the run builds the large top-level testbench
without coverage and runs the tests of ``dv/coverage/cover_large.list`` in
it, because only the large build has pointers and a coarse vector. The run
fails when any of these holds:

* a bin of ``dv/coverage/cover_points.list`` has no hit in the build that
  must reach it and is not excluded,
* an excluded bin is hit,
* a passing test prints a ``cover bin`` line that cannot be parsed or names
  a bin that is not listed, or a bin count that differs from its ``cover
  bins`` line,
* the log of a listed test is missing.

An exclusion in ``dv/coverage/cover_exclusions.list`` names the bin, says
``unreachable`` or ``unhit``, and gives the reason. An unreachable bin says
why no test can reach it. A bin that can be reached but that no test hits
stays listed as ``unhit`` and is a known issue.

The last ``make coverage`` run recorded here ran the 68 top-level tests of
the small build and the three large-build tests of the cover list, and
every test passed. Line and branch coverage of the large build has not
been measured yet. Its instrumented testbench was built, but the machine
it shared ran only a few of the large top-level tests in the time
available, too few for a figure.

=================================== ===================== =========================
Figure                              Target                Result
=================================== ===================== =========================
line coverage, small build          at least 90%          99.6% (449 of 451)
branch coverage, small build        at least 90%          97.4% (859 of 882)
toggle coverage, small build        none                  94.4%
cover points of the test plan       every bin hit, or     115 of 115 bins hit (108
                                    excluded with its     small, 7 large), none
                                    reason                excluded
=================================== ===================== =========================

Requested items
---------------

The table below maps each requested part of the top-level environment and
each requested test to the tests that cover it. Every test named runs in
both builds unless a build is given. A test named with its builds in
parentheses was added for the item because it was missing or covered only
in part before.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Item
     - Tests and builds
     - What is checked
   * - Transaction-level reference model
     - every top-level test
     - Each outbound message, granted state, data and final filter state
       against a model of :doc:`protocol`, kept in ``dv/top/shn_tb_pkg.sv``.
   * - Behavioral MOESI agents
     - ``wb_cross_fwd``, ``wb_cross_race``, ``case:wb_cross_shared``,
       ``silent_e``, ``random_mix``, ``backpressure``
     - Agent rules 1 to 9. Snoops are answered from the writeback buffer
       while a WriteBack or Evict is outstanding, clean S and E lines are
       dropped silently, and requests leave after a random think time
       (each agent requests with a fixed chance per cycle). The agents
       withhold their credits as link partners.
   * - Behavioral I/O agent
     - ``rows_read``, ``io_write_rows``, ``io_stream``,
       ``io_stream_order``, ``dr3_partial_wbb``, ``atomic_rows``,
       ``random_mix_io``
     - ReadOnce, ordered write streams (agent rule 7), WritePartial with
       random strobes and every Atomic operation.
   * - Fabric model
     - every top-level test, ``random_mix`` (jitter), ``fwd_data``
     - Per-channel link credits, a hop latency of 4 cycles with optional
       jitter, and forwarded data sent directly from agent to agent after
       8 cycles.
   * - AXI memory
     - every top-level test, ``lat_ar``, ``perf_stream``, ``axi_err``
     - R returned out of ID order from a random latency of 20 to 120
       cycles, or a fixed 80 cycles, with RRESP and BRESP errors injected
       on chosen lines or at random.
   * - Shadow memory and the three invariants
     - every top-level test
     - Single writer or multiple readers over the agents in every cycle
       (off in the streaming tests, whose agents drop their lines), every
       load against the shadow memory in the line's serialization order,
       and every line valid in an agent found in the filter through the
       backdoor, at the end of each test and during the random tests.
   * - Cycle watchdog and assertions
     - every test
     - A test fails after 200,000 cycles unless it sets its own limit. The
       simulators are built with ``--assert``, and a failed assertion
       fails the test. A module without a clock (the SECDED coder, the
       filter check, victim, LRU, maintenance and decision logic, the
       slice hash) checks its outputs with immediate assertions
       (``SHN_ASSERT_COMB``) that hold for any input, because they also
       run before reset.
   * - Each transaction table row
     - ``rows_read``, ``rows_wb``, ``io_write_rows``, ``atomic_rows``
     - Every row of :doc:`protocol` (Transactions), each checked to be
       reached.
   * - CleanUnique conversion
     - ``rows_read``, ``coarse_owner`` (large), ``cu_convert`` (small,
       large)
     - CleanUnique not recorded precisely on I, S, E and O, crossing an
       invalidation and from a coarse sharer, against the precise case.
   * - Retry and credit grant in every QoS class
     - ``retry_grant``, ``retry_qos``, ``backpressure_links``,
       ``dr8_grant`` (small, large)
     - Trackers exhausted in every class, the reserved tracker of each
       class, the grant order per class and between classes, no class
       without a grant while all saturate, and no request retried twice.
   * - Backpressure on every channel
     - ``backpressure``, ``backpressure_links``, ``backpressure_io``
     - SNP, RSP and DAT credits withheld, REQ, RSP and DAT senders paused,
       AR, AW and W ready low, R and B held back by the memory. The home
       never lowers ``r_ready_o`` or ``b_ready_o``, so those two channels
       are stalled from the memory side only.
   * - SECDED single- and double-bit errors
     - ``sf_ecc``, ``err_events``
     - Errors in an entry and in the LRU field, corrected or reported,
       logged, counted and raising the interrupt.
   * - AXI read and write errors
     - ``axi_err``, ``axi_err_paths``, ``atomic_rresp``,
       ``random_axi_err`` (small, large)
     - CompData with the error flag and the line still granted, the
       Atomic's memory write cancelled, each error logged, and every
       error of random traffic counted.
   * - Protocol errors and requests to the wrong slice
     - ``proto_err``, ``err_events``, ``snp_data_unexpected``,
       ``dr11_unexpected`` (small, large)
     - Each request error cause with its code, and responses that match
       no expectation.
   * - Reset in the middle of traffic, first REQ and APB access
     - ``reset_mid``, ``reset_mid_io``, ``evict_reset``,
       ``offboard_reset``, ``reset_first``, ``reset_ports`` (small, large)
     - Reset during traffic, then the APB setup phase in the cycle after
       the release edge and a REQ in the cycle after the first credit. A
       REQ cannot go earlier, because the sender holds no credit until the
       sweep has ended. ``reset_ports`` also returns the first SNP, RSP and
       DAT credits in the cycle after the release edge and offers inbound
       flits throughout the reset.
   * - Random initial state
     - every test, ``rand_init`` (small seeds 1 to 3, large seeds 1 and 2)
     - Every run starts from random register contents seeded by its test
       list seed. ``rand_init`` checks the filter, eviction buffer and
       registers after the sweep.
   * - DR-3
     - ``dr3_partial_wbb``
     - A read after a partial write waits for B and reads memory.
   * - DR-4
     - ``dr4_bypass``
     - No unique CompData before the last invalidation ack.
   * - DR-5
     - ``dr5_owed``, ``dr5_writes``
     - No tracker completes or is reused before everything owed has
       arrived.
   * - DR-8
     - ``dr8_grant`` (small, large), ``perf_stream``, ``retry_grant``
     - A tracker that waits only for CompAck is granted before its
       release.
   * - DR-9
     - ``dr9_latency`` (small, large), ``lat_ar``, ``lat_snp``
     - First AR and first snoop of every read row within 8 and 9 cycles.
   * - DR-11
     - ``dr11_unexpected`` (small, large), ``proto_err``
     - Responses to idle trackers, with none outstanding, or of the wrong
       type or source are dropped and logged.
   * - DR-12
     - unit ``hazard`` (small, large), ``perf_hammer``
     - A same-line request and an eviction insertion meet a tracker
       release at every distance from two cycles before to two cycles
       after, and neither is linked behind the released tracker.
   * - DR-14
     - ``perf_stream``, ``perf_stream_full``, ``dr8_grant``, unit
       ``tracker_table`` and ``ingress``
     - A tracker that owes only CompAck is released in the next cycle and
       can be allocated again in the cycle its release is shown, so the
       hold of a streaming read keeps its length.
   * - DR-17
     - ``head_block_nogrant``, ``head_block_inactive``,
       ``head_block_offboard``, ``head_block_reserved``,
       ``random_all_no_retry`` (small, large)
     - Requests that are never retried reach the REQ head ahead of the
       resends while every tracker is granted, and every request completes
       with its answer.
   * - DR-18
     - ``head_block_reserved``, ``head_block_late_ack`` (small, large)
     - No second grant of a reserved tracker before the resend of the first
       has its AR, while a request that is never retried over-promises it.
   * - DR-19
     - ``offboard_buffered`` (small, large)
     - A read of the departing agent buffered at the ``SHN_OFFBOARD``
       write leaves the agent recorded nowhere at ``OFFB_DONE``.
   * - DR-25, DR-26 and DR-28
     - ``link_req_rate``, ``link_dat_burst``, ``perf_stream_held``
       (small, large), unit ``ingress`` and ``rsp_rx``
     - With both fabric hops inside every credit loop, REQ and DAT carry
       one flit a cycle, and the stream whose victims are still held meets
       the R-channel targets.
   * - DR-27
     - ``retry_undefined_node`` (small, large), unit ``ingress``
     - A request from an undefined node gets no RetryAck and is answered
       with the error flag.
   * - DR-29 and DR-31
     - every rate test and ``reset_mid``, ``reset_ports``, ``lanes_reset``
       (small, large)
     - The agents return 12 outbound credits across the hop, and no sender
       holds more credits than the receiver's depth across a reset.
   * - DR-30
     - ``dat_run_slots`` (small, large), unit ``rsp_rx`` and ``databuf``
     - Memory data and atomic results reach their slots under a run of
       inbound data, and DAT credits are held while such a write waits.
   * - DR-32
     - ``reset_first``, ``link_req_rate`` (small, large), unit ``ingress``
     - No REQ credit is lost when a pop meets the return of the initial
       credits.
   * - Model counterexamples M-1, M-2, M-3 and P-1
     - ``case:owner_wb_written``, ``case:ack_before_snpresp``,
       ``case:stale_wb_late_data``, ``case:evict_buffer_full_wake``
     - Each replayed on the RTL with every check on.
   * - Counterexample P-2
     - ``case:snpinv_no_owner`` (small, large), ``random_mix``
     - A sharer in an S entry left by its owner's WriteBack is invalidated
       by ReadUnique.
   * - Latency and throughput figures
     - ``lat_ar``, ``lat_snp``, ``perf_stream``, ``perf_hammer``
     - Each figure is printed on a ``measure:`` line that names the make
       target and test (``make test``, ``<build> top <test>``), and fails
       the test when it misses the target of Targets above.

Results
-------

The figures below were measured by ``make test`` with the link model of
Test conditions, both fabric hops inside every credit loop, on the RTL that
returns a REQ credit in the cycle after its pop and 12 DAT credits. Each
comes from the ``measure:`` line of its test (``<build> top <test>``).

=================================== ================ ============ ============
Figure                              Target           Small build  Large build
=================================== ================ ============ ============
request to AR, filter miss          at most 8 cycles 8 cycles     8 cycles
request to forwarding snoop         at most 9 cycles 9 cycles     9 cycles
R-channel use, ``perf_stream``      at least 45%     45.00%       100.0%
                                    small, 85% large
R-channel use, ``perf_stream_full`` as above         45.00%       100.0%
R-channel use, ``perf_stream_held`` as above         45.00%       100.0%
R-channel use,                      as above         44.96%       99.71%
``perf_stream_random``                               (missed)
R-channel use,                      as above         44.99%       99.85%
``perf_stream_random_full``                          (missed)
REQ flits a cycle,                  one a cycle      1.000        1.000
``link_req_rate``
DAT flits a cycle,                  one a cycle      1.000        1.000
``link_dat_burst``
completions per agent, max minus    at most 1        1            1
min (``perf_hammer``)
writes of one I/O stream in flight  at least 8       13           13
(``io_stream_rate``)
=================================== ================ ============ ============

In the large build's full-filter stream both RSP lanes carry a flit in
every cycle, the requester's CompAck and the SnpResp of its victim.

``make coverage`` and the formal and model runs are described above and in
:doc:`design_review` (Model and proof runs).

CI time
-------

``.ci/run`` starts ``make coverage`` first and lets every other step run
beside it. Both instrumented builds are compiled at once, and each build's
tests start as soon as its binary is ready, those of
``dv/coverage/long_tests.list`` first, so that no long test starts near the
end. ``make formal`` and ``make mutants-equiv`` start with it, because
the proofs set the length of the run, and ``make lint`` and ``make elab``
run while the instrumented tops compile. A failed lint or elaboration
stops the run and every step beside it. ``make mutants`` waits for the
instrumented builds, so that the mutant builds do not compete with them
for memory, and the large build's unit testbenches are compiled beside it
(``make test-build`` on the large unit tests alone). ``make test`` then
runs in two parts with lists of their own. The unit tests start as soon
as their testbenches are built, beside the last coverage tests, and the
top-level tests follow the coverage run and take over its verdicts. The
run adds up both summaries into one ``N passed, N failed`` line, and a
part that prints no summary counts as a failure. At its end the run prints
the CPU time of every step it waited for, which tells you how long it
would take on fewer cores.

``make mutants-equiv`` runs three eqy proofs at a time in CI
(``EQUIV_JOBS``, one by default), in the order of
``dv/mutants/equivalent.list``. A proof that ends without eqy's summary
of a full proof, or that runs past ``EQUIV_TIMEOUT`` (3,600 s by default),
fails the step.

No testbench is compiled twice. Each top-level test runs once, on the
instrumented binary of its build. The small build's unit tests run on the
unmutated binaries that ``make mutants`` builds for its own rows, and only
the large build's unit testbenches are compiled for ``make test``.

The top-level testbench, plain and instrumented, is compiled at ``-O1``,
except for the one C++ file that holds the test coroutine, which stays at
``-O0`` (``dv/top/tb_cflags.mk``). A test spends most of its time in the
evaluation of the design, and the line and toggle counters of the
instrumented binary add to that part, so the optimization pays most there.
The unit testbenches stay at ``-O0``. The figures below were measured one
job at a time on the shared 8-core machine under a load of 8 to 10, for
the large build, with ``make build/top_large/Vtb`` and ``make
build/cov_large/Vtb`` (``VJOBS=1``) on commit bc2a789 for ``-O1`` and on
its parent ef2566e for ``-O0``. Each test time is the CPU time that
Verilator reports for ``random_all`` on seed 1, once with ``+WINDOWS=2``
and once with its default of 8 windows.

============================================= ========== ==========
Step                                          ``-O0``    ``-O1``
============================================= ========== ==========
plain top-level testbench, build, one job     229 s      373 s
instrumented top-level testbench, build       484 s      721 s
``random_all``, 2 windows, plain              42.1 s     9.0 s
``random_all``, 2 windows, instrumented       109.6 s    22.1 s
``random_all``, 8 windows, plain                         15.1 s
``random_all``, 8 windows, instrumented                  34.5 s
============================================= ========== ==========

A test therefore costs about a fifth of its former CPU time on either
binary, for 2.5 to 4 minutes more CPU time to compile each build.
Running the tests that measure targets on the plain binary instead was
measured too and not taken. The large streaming tests and the two hammer
tests took 11.5 to 20.0 s on the instrumented binary and 5.3 to 10.3 s on
the plain one, so the 18 target runs of both builds would save about
2 minutes of CPU time and cost two plain builds of about 6 minutes each.

``make formal`` holds one queue with no wait between its parts. The reads
of both harnesses, the two Verilator harness builds and the two unit
testbench runs start first. The solver tasks follow by their limits,
longest first, so the longest proofs and the tasks that are listed in
``formal/known_failures.list`` and run to their limits never start last.
The proof limits are wall-clock times, so in CI the proofs run at the same
priority as the simulations (``NICE=0``). Below that priority a proof that
takes a minute on a quiet machine can reach its limit.

No run of the present ``.ci/run`` has completed yet. Surabaya-HN, Known
issues, gives the last complete run.
