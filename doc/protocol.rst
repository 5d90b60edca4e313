Protocol
========

Every coherent transaction on a line is ordered at the line's home slice.
The slice keeps an inclusive snoop filter that records, for each line held
by a caching agent, which agents may hold it and which one owns it. A
request is resolved against the filter in one lookup, which also writes the
filter's final state for the transaction. The home then snoops the agents
that must act, reads or writes memory, and answers the requester. Forwarded
data goes from the snooped agent straight to the requester. No response ever
writes the filter.

The messages and fields used here are defined in :doc:`interface`.

Directory states
----------------

A filter entry holds a tag, a state, an owner and a sharer field.

======= ==============================================================
State   Meaning
======= ==============================================================
I       entry free
S       one or more sharers, memory is current
E       one owner holding E or M, no sharer, memory may be stale
O       one owner and one or more sharers, memory may be stale
======= ==============================================================

The owner is always recorded exactly. The sharer field never records the
owner precisely, although a coarse group bit can cover it. The owner field
has no meaning in I and S.

Sharer field
------------

The small build records sharers in a precise 8-bit vector, in which bit
``a`` stands for caching agent ``a``.

The large build has a 17-bit field with a mode bit on top (bit 16).

* In pointer mode (bit 16 clear) it holds two pointers, each a valid bit and
  a 6-bit agent number. Pointer 0 is bits 6..0 and pointer 1 is bits 13..7,
  with the valid bit on top of each. Bits 15 and 14 are zero.
* In coarse mode (bit 16 set) bits 15..0 are a coarse vector. Bit ``g``
  stands for the group of agents ``4g`` to ``4g+3``.

A sharer is added to the first free pointer, pointer 0 before pointer 1. A
third sharer switches the field to coarse mode, with the group bits of all
three set. In coarse mode a new sharer sets its group bit. A removal clears
the matching pointer and leaves a coarse field unchanged, because a group
bit may cover other holders.

An entry returns to pointer mode whenever a transaction leaves it with at
most one holder. The transactions that invalidate the other holders do
so (ReadUnique, CleanUnique, WriteFull, WritePartial, Atomic and an
eviction).

An agent is recorded precisely when it is the owner, a valid pointer or a
bit of the precise vector. A coarse group bit never records an agent
precisely.

A group bit snoops all active agents in the group. An agent that does not
hold the line answers SnpResp I, which is counted like any other response.
The fan-out never includes the requester, never sends SnpInv to the
recorded owner and skips agents that are cleared in the active mask. The
owner receives only the snoop that the transaction table names for it, and
the number of responses awaited follows the same mask. This amends the
architecture (Directory state), in which a group bit covering the owner
would have sent it SnpInv, destroying its dirty data in the first phase of
a ReadUnique on O or before SnpCleanInv.

A recorded owner whose active bit is clear is not snooped either, and the
transaction goes on as if that owner had answered SnpResp I without the
line (Forwarding without data). Such an owner is left when an agent drops
a clean E line silently and its bit is then cleared directly.

Transactions
------------

In the table, the requester is R and the owner is the recorded owner. The
other sharers are the agents in the sharer field other than R and the
owner, after the fan-out rules above. The final state is written at the
lookup.

================ ===================== ================================= ============================= ==============================
Request          State at lookup       Snoops                            Requester gets                Final state
================ ===================== ================================= ============================= ==============================
ReadShared       I                     none                              CompData E from memory        E, owner R
ReadShared       S                     none                              CompData S from memory        S, R added
ReadShared       E or O                SnpSharedFwd to the owner         CompData S from the owner     O, R added
ReadUnique       I                     none                              CompData E from memory        E, owner R
ReadUnique       S                     SnpInv to the other sharers       CompData E from memory, after E, owner R
                                                                         every ack
ReadUnique       E                     SnpUniqueFwd to the owner         CompData from the owner       E, owner R
ReadUnique       O                     SnpInv to the other sharers, then CompData from the owner       E, owner R
                                       SnpUniqueFwd to the owner once
                                       every ack is in
CleanUnique      R recorded precisely  SnpInv to every other holder,     Comp M, after every ack       E, owner R
                                       the owner included
CleanUnique      otherwise             as ReadUnique                     as ReadUnique                 E, owner R
ReadOnce         I or S                none                              CompData I from memory        unchanged
ReadOnce         E or O                SnpOnceFwd to the owner           CompData I from the owner     unchanged
WriteBack        R is the owner        none                              Comp, after the line is       owner removed (E to I, O to S)
                                                                         posted to memory
WriteBack        otherwise             none                              Comp, data dropped            unchanged
Evict            R is the owner, or a  none                              Comp                          R removed
                 precise sharer
Evict            otherwise             none                              Comp                          unchanged
Atomic           I or S                SnpInv to every holder, memory    CompData I with the old line  I, new line written to memory
                                       read
Atomic           E or O                SnpCleanInv to the owner, SnpInv  CompData I with the old line  I, new line written to memory
                                       to the sharers
WriteFull        any                   SnpInv to every holder            Comp, after every ack and     I
                                                                         the posting of the line
WritePartial     I or S                SnpInv to every holder            Comp, after every ack and     I
                                                                         the posting of the line
WritePartial     E or O                SnpCleanInv to the owner, SnpInv  Comp, after every ack and     I
                                       to the other sharers              the posting of the line
================ ===================== ================================= ============================= ==============================

Any request but WriteBack and Evict from the agent recorded as owner is
looked up as if that owner were absent. An entry in E is then treated as I,
and an entry in O as S with the same sharers. The entry is written as it
was treated, and a ReadOnce from the owner of an E entry therefore leaves
it I. WriteBack and Evict see the owner as recorded. The agent can only
have dropped a clean E line silently, so memory is current. This and the
silent drop of E lines amend the architecture (Fabric interface, rule 5),
because a mandatory Evict would cost a second request and filter operation
per streaming read.

Removing R leaves E as I, O owned by R as S, the last sharer of S as I, and
the last sharer of O as E.

WriteBack gets DataReq as soon as its tracker is allocated, and Comp only
after its WriteData has arrived. Its data is posted to the writeback
buffer, and a later read of the line may be served from there, as described
in :doc:`interface` (AXI4 memory port).

Forwarding without data
~~~~~~~~~~~~~~~~~~~~~~~

When a forwarding snoop is answered with SnpResp and ``fwd`` clear, the
owner had dropped its line. The home then reads memory and sends CompData
itself, with the state in the table (S for ReadShared, E for ReadUnique, I
for ReadOnce). Memory is current because only a clean line can be dropped.
This is normal for an entry found in E, and is logged as ``ErrFwdMissing``
for an entry found in O.

The lookup has already recorded that owner (O with the owner kept for
ReadShared, the entry unchanged for ReadOnce), so the transaction corrects
the entry before it completes. Its tracker looks the line up a second time
and removes the recorded owner as an Evict from that owner would (E to I, O
to S). The second pass sends no message and changes no other holder, and
the line stays busy until it is done. A ReadUnique needs no repair, because
its requester is already the owner. Every owner recorded in O therefore
holds the line, and ``ErrFwdMissing`` means that an owner lost its line.

A filter eviction can take the entry between the lookup and the second
pass. The second pass then misses the array and changes nothing, and the
eviction back-invalidates the image it took, so it sends SnpCleanInv to
the owner that dropped the line. That owner answers SnpResp I, which
costs one snoop and logs nothing, and the line leaves the filter with the
eviction. Expect this extra snoop in that window.

This amends the architecture (Transactions), which writes the filter only
at the lookup, because a phantom owner would otherwise raise the interrupt
in ordinary operation.

An owner that answers a forwarding snoop with SnpRespData instead of
forwarding breaks agent rule 2. The home then takes the line from the
SnpRespData, answers the requester with CompData from it, with the state in
the table, and writes it to memory through the writeback buffer, dirty or
clean. It logs ``ErrFwdMissing`` when the write is issued. No second filter
pass is made, because the owner held the line. This amends the architecture
(Errors), which answers from memory and would give the requester stale data
when the owner held the line dirty.

Writes
~~~~~~

WriteFull and WritePartial write the requester's bytes to memory and leave
the line uncached. The home sends DataReq as soon as the tracker is
allocated, so the WriteData travels while the line waits in its chain and
while the holders are snooped. The bytes go to the tracker's line slot,
where each byte has a valid bit.

* The requester's bytes (``be`` of the WriteData) are written and marked
  valid.
* Recalled data (SnpRespData) fills only the bytes that are still invalid,
  whatever order the WriteData and the recall arrive in.

Once the WriteData and every snoop response are in, the slot is posted to
the writeback buffer with its valid mask as the strobes. Comp follows the
posting.

The outcome per case is as follows.

================================= ==============================================
Case                              Memory write
================================= ==============================================
WriteFull                         the requester's bytes, normally the whole line
WritePartial on I or S            the requester's bytes only, with their strobes
WritePartial on E or O, the owner the whole line, the requester's bytes over the
returns SnpRespData               owner's line (dirty or clean)
WritePartial on E, the owner      the requester's bytes only, with their strobes
answers SnpResp I
================================= ==============================================

The last case is an owner that had dropped a clean E line, so memory is
current and no read is needed. WriteFull sends SnpInv to the owner as well,
because its data is overwritten. A WriteFull must carry ``be`` all ones. If
it does not, only the named bytes are written and the other bytes of the
line are undefined afterwards.

A caching agent may also send WriteFull and WritePartial, for a line that
it does not hold (agent rule 9). It is not snooped, and if the filter still
records it after a silent drop, it is removed with the others. Its
``stream`` field is ignored.

I/O write streams
~~~~~~~~~~~~~~~~~

The I/O agent names one of 16 streams in each WriteFull and WritePartial.
Writes of one stream commit in acceptance order within a slice. A write is
accepted when the send that gets a tracker reaches the slice's REQ port (a
resend after CreditGrant counts when it arrives), and committing a write
takes three steps:

1. posting the line to the writeback buffer, after which reads see it,
2. sending Comp,
3. releasing the line.

Each step of write N+1 waits until write N of the same stream has taken
that step. Everything else goes ahead in parallel: the lookup, the snoops,
the WriteData and the recall of later writes, and the earlier steps of
write N+1 while write N finishes its later ones. A stream to distinct
lines therefore keeps many writes in flight, and its commits follow each
other a few cycles apart. A write that is answered with the error flag
belongs to no stream.

Ordering each step on its own amends the architecture (Ordering and races,
rule 7), in which the whole commit of write N+1 waits for the commit of
write N. No agent can tell the two apart, because the posts, the Comps and
the releases each stay in order. The overlap lets a stream commit a write
every few cycles rather than one per commit latency.

The I/O agent sends write N of a stream only after write N-1 of that
stream was accepted, that is, after its first answer other than RetryAck
(agent rule 7). Streams are independent of each other, and a stream orders
nothing but its own writes. Across slices the I/O agent orders a stream by
waiting for Comp.

Atomics
~~~~~~~

An Atomic performs one operation on one operand of its line at the home,
as given in :doc:`interface` (Atomic operands). The line is first
gathered into the Atomic's line slot, recalled from its owner by
SnpCleanInv or read from memory, while every other copy is invalidated.
The home then computes the new operand, answers with the old line and
writes the new line to memory. No agent holds the line afterwards.

Each slice has an operand buffer of eight entries. An Atomic reserves an
entry after its lookup and only then gets DataReq, so that its WriteData
has a place and never waits. The operands go to that entry and never to
the line slot, because they must not mask the recalled or memory line.
When all eight entries are held, further Atomics wait for their DataReq
until an entry frees. Their snoops and memory reads go ahead meanwhile. An
entry frees when the arithmetic unit has taken its operands, which needs
only that Atomic's own snoop responses, memory read and WriteData, so a
full buffer delays Atomics and never deadlocks.

An Atomic on I or S reads memory at its lookup. On E or O it reads memory
only if the owner answers SnpCleanInv with SnpResp and no data, which an E
owner does after dropping its clean line. An O owner always returns the
line, and if it does not the home logs ``ErrFwdMissing`` and reads memory.

CompData is sent once every snoop response, the line and the WriteData
have arrived. The new line is posted to the writeback buffer after that,
and the Atomic completes when it is posted. The order of CompData and the
memory write at the ports is free. No CompAck is sent for an Atomic.

An Atomic whose memory read returns an error answers CompData with the
error flag and the data that R returned, writes nothing to memory and
completes once its WriteData has arrived. Memory keeps its old contents,
and the filter keeps the state I that the lookup wrote. This amends the
architecture (Errors), which would have written a line computed from bad
data back as good.

An Atomic meets other requests on its line in the order of arrival
(race 1), with these outcomes:

* A read ordered after the Atomic gets the new line, from the writeback
  buffer or from memory after the write.
* A read ordered before it is answered first, and its copy is then
  invalidated by the Atomic's snoops.
* A WriteBack that crosses the Atomic's SnpCleanInv is answered from the
  writer's writeback buffer (agent rule 4). The Atomic uses that line, and
  the WriteBack later finds its writer no longer owner and drops its data
  (race 4).
* A WriteBack ordered before the Atomic posts its line, and the Atomic's
  memory read takes the line from the writeback buffer.
* WriteFull and WritePartial are ordered with the Atomic in arrival order,
  and each sees the line that the other left.

Completion
~~~~~~~~~~

A transaction completes, and its tracker and its line are released, only
when it has sent the messages it owes and everything owed to it has
arrived:

* each snoop response, SnpResp or SnpRespData,
* the WriteData of each DataReq sent, even when the data is dropped,
* CompAck, for ReadShared, ReadUnique and CleanUnique from a caching agent,
* the posting of its line to the writeback buffer, when it writes memory.

A grant that makes the requester the only holder (CompData for ReadUnique,
Comp or CompData for CleanUnique) is sent only after all invalidation
acks have arrived. Memory data that comes back earlier waits in the tracker's
line slot.

Filter eviction
---------------

An allocating miss in a set whose 16 ways all hold valid entries evicts the
least recently used entry of the set. The victim leaves the array in the
same lookup, its way takes the new line, and its entry moves to an eviction
buffer entry, which counts as part of the filter until it frees. A slice
has ``NumEvict`` eviction entries (32 large, 16 small).

The eviction is placed in the victim line's chain directly behind a
transaction on that line that has already looked up, or at the head if none
has. Requests waiting on the line therefore look up after the eviction and
miss, including a request from one of the victim's own holders. A tracker
that was head of the line without having looked up is pushed back behind
the eviction, and a lookup of it already under way is cancelled.

Once the eviction heads its chain, the home back-invalidates every recorded
holder with one snoop job:

===================== =========================================================
Entry state           Snoops
===================== =========================================================
E                     SnpCleanInv to the owner
S                     SnpInv to each sharer
O                     SnpCleanInv to the owner, SnpInv to each sharer
===================== =========================================================

The fan-out rules of the sharer field apply as for any transaction. In the
large build a coarse group bit sends SnpInv to every active agent of the
group, and each of them owes one response. An owner that holds the line in
M or O returns it as SnpRespData marked dirty, and the home writes it to
memory through the writeback buffer. Clean data and SnpResp are counted and
dropped. A later read of the line takes the recalled line from the
writeback buffer or from memory after the write, by the same-line write
order of the AXI4 memory port.

An eviction entry frees when every response has arrived and its dirty line,
if any, has been posted to the writeback buffer. The line is then released
and its next transaction wakes up.

An allocation that finds every eviction entry busy is cancelled. Its
tracker looks up again once an eviction entry is free at the end of a
cycle. The condition is held as a level rather than sent as an event, and an
entry freed in the same cycle as the cancel still wakes the tracker.

Ordering and races
------------------

1. **Same line.** A line is busy from the allocation of a transaction until
   it completes. A later transaction on the line waits in the line's chain,
   in the order of arrival, and looks up when its predecessor completes. A
   busy line is never answered with RetryAck. RetryAck is used only when no
   tracker is free.
2. **Unique grant and invalidation acks.** A unique grant waits for all
   invalidation acks. No stale copy can then be read after the new owner
   writes. For the same reason a ReadUnique on O snoops in two phases.
3. **Snoop overtaking data.** The line stays busy until CompAck arrives, so
   no later snoop can reach the requester before its data.
4. **WriteBack crossing a snoop.** The writer answers the snoop from its
   writeback buffer (agent rule 4), and its WriteBack is decided at its own
   lookup by the owner check. After SnpSharedFwd or SnpOnceFwd the writer is
   still the owner, so its data is written. After SnpUniqueFwd, SnpCleanInv
   or the SnpInv of a CleanUnique it is no longer the owner, so its data is
   dropped.
5. **Evict crossing a snoop.** After SnpSharedFwd the evicting agent owns
   the entry in O, and its Evict removes it (O to S). Memory is current,
   because Evict is only sent for a clean line and SnpSharedFwd does not
   dirty it. After SnpUniqueFwd the agent is no longer recorded and the
   Evict changes nothing.
6. **CleanUnique after an invalidation.** A CleanUnique whose requester is
   no longer recorded precisely gets the line as ReadUnique does, because
   its copy may have been invalidated by an earlier transaction.
7. **CleanUnique with a dirty owner.** The requester keeps its copy from
   sending CleanUnique until Comp or CompData arrives, and gives it up only
   to a snoop (agent rule 8). The owner is invalidated by SnpInv and the
   requester's copy, equal to the owner's, becomes the only one, so Comp
   grants M. This amends the architecture (Fabric interface), because a
   silent drop during the upgrade would lose the owner's dirty data.
8. **Silent drop crossing a forwarding snoop.** An E holder that dropped
   its line answers SnpResp I, and the home serves the requester from
   memory, as given above.
9. **Snoop meeting the snooped agent's own request.** The agent answers the
   snoop at once (agent rule 1). Its own request is ordered after the
   snooping transaction and sees the state that transaction left.
10. **Read meeting a buffered write.** A read never takes memory data older
    than a write that the home has posted to the same line, as described in
    :doc:`interface` (AXI4 memory port).
11. **Filter eviction.** The eviction is ordered in the victim line's chain
    as given in Filter eviction above. A request from one of the victim's
    own holders waits behind it, answers its snoop as any agent does (agent
    rule 1) and then misses. A CleanUnique from that holder is then no
    longer recorded precisely and gets the line as ReadUnique does. A
    WriteBack waiting behind the eviction answers the SnpCleanInv from its
    writeback buffer (agent rule 4), so the eviction writes the dirty line
    and the WriteBack finds its writer no longer owner and drops its data.
    An allocation cancelled on a full eviction buffer is woken by the free
    level, never by an event sent in the cycle an entry frees, because an
    allocation cancelled in that same cycle would miss the event and the
    slice would deadlock.
12. **CompAck overtaking the snoop response.** A forwarding owner sends
    CompData to the requester and SnpResp to the home at the same time, so
    the requester's CompAck can reach the home first. The home accepts
    CompAck for a ReadShared, ReadUnique or CleanUnique from the cycle its
    lookup decided, not from the cycle its answer went out.
13. **WriteBack answered before its data.** The agent frees its writeback
    buffer at Comp (agent rule 4), so the home sends Comp for a WriteBack
    only once its WriteData has arrived, also when the data is dropped.
14. **I/O write streams.** Writes of one I/O stream within a slice post,
    send Comp and release in acceptance order, as given above. An agent
    that reads the data of write N+1 of a stream and then reads the line of
    write N gets the data of write N or newer, because write N was posted
    before write N+1 and the line of write N+1 stays busy until write N has
    released.
15. **Two writes on one line.** They are served in arrival order like any
    other requests, and their AW transfers leave in that order, so memory
    ends with the later write's bytes over the earlier one's.
16. **Write and read on one line.** A read that looks up before the write
    gets the old data. A read that looks up after it gets the written data:
    from the writeback buffer if the posted line is whole, or from memory
    after the write's B response if it was strobed (review finding DR-3).
17. **Write and WriteBack on one line.** A WriteBack ordered before the
    write posts its line first, and the write then overwrites or merges over
    it in memory. A WriteBack ordered after the write was crossed by the
    write's snoop. Its writer answers from its writeback buffer (agent rule
    4), with SnpRespData for the SnpCleanInv of a WritePartial, so the dirty
    bytes are merged under the requester's. The WriteBack then finds its
    writer no longer the owner and its data is dropped. An Evict behaves in
    the same way without data.

Retry and credit grant
----------------------

A slice has ``NumTrk`` trackers. One is reserved for each of the four QoS
classes and the rest are shared (124 large, 44 small). The home keeps no
copy of a retried request, and a CreditGrant names no tracker. Instead the
home counts its trackers in five pools, the shared pool and the reserved
tracker of each class.

A tracker becomes grantable once its transaction has sent its last data and
waits only for CompAck, or when it is released without reaching that point.
A read whose memory data can go straight to the requester becomes grantable
in the cycle after its R beat, one cycle before the data is offered to the
DAT link. A tracker is reported grantable at least two cycles before its
release, so that it is never counted twice. A tracker is available when it
is free, or busy and already grantable, and no grant counts on it. The
available count of a pool is its free and grantable trackers less the grants
that count on it.

A request with ``allow_retry`` set takes a free shared tracker if the
shared pool has an available tracker and no class has a waiting retry.
Otherwise it takes its class's reserved tracker if that tracker is free and
available and its own class has no waiting retry. Otherwise it gets
RetryAck and its class counts one waiting retry for its agent. Free
trackers are kept for the grants in this way, and a steady stream of new
requests cannot overtake the retried ones.

A grant takes one available tracker. While the shared pool has one, the
highest class with a waiting retry (class 3 is the highest) gets a
CreditGrant that counts on the shared pool. Otherwise the lowest waiting
class whose reserved tracker is available gets a CreditGrant that counts
on that tracker. One grant is made a cycle at most. A tracker that no class
waits for stays available for new requests.

Within a class, grants follow a FIFO of agents with a count of waiting
retries for each. The agent at the head gets a CreditGrant for that class,
its count falls by one, and it returns to the tail while its count is
non-zero. An agent with one waiting retry is therefore granted in the order
of its retry.

On CreditGrant the agent resends one of its retried requests of that class,
with ``allow_retry`` clear. A request with ``allow_retry`` clear is a
resend when its agent and class have a grant outstanding, and it uses up
one such grant when it reaches the REQ port. At the head of the REQ buffer
the resend takes any free tracker of the pool that its grant counted on. If
none is free, it waits at the head until one is. A resend is never retried,
and no request is retried twice. A request with ``allow_retry`` clear and no
grant outstanding to its agent and class is an error (``ErrReqAgent``).

Requests that are never retried
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Besides a resend, four kinds of request never receive RetryAck: a request
from a caching agent whose active bit is clear, a request from the agent
being offboarded, a request from an undefined node (a source that is
neither a caching agent nor the I/O agent), and a request with
``allow_retry`` clear and no grant outstanding. A resend of the first two
kinds is handled as a resend. At the head of the REQ buffer such a request
takes any free tracker that it may use, which is a shared one or its
class's reserved one, even a tracker that a grant counts on. It takes an
available tracker first, a shared one before the reserved one. When it
takes a tracker that a grant counts on, that pool is over-promised by one
more, once for each such request, and no grant and no new request is served
from the pool until its available count is positive again. No grant is made
in the cycle in which such a request takes a tracker. While no tracker that
it may use is free, it waits at the head. A request from an undefined node
is answered with the error flag (``ErrReqAgent``) once it has its tracker.

Every request at the head of the REQ buffer gets a tracker in bounded time.
A busy tracker completes without any further REQ flit, because its
completion depends only on snoop responses, data, CompAck and memory, which
the agents send without waiting for a request of their own (agent rules 1, 6
and 10). A request that waits at the head for a free tracker of a pool
therefore gets one once the busy trackers of that pool have completed. No
tracker is kept idle for a resend that is queued behind the head, so the
resends behind a request that is never retried cannot hold it back.

The counted grants depart from the architecture (Flow control and deadlock
avoidance), which keeps the granted tracker for the resend of its agent.
With bound trackers the slice hangs when every tracker is bound to a grant
whose resend is queued behind a request that is never retried, because no
tracker is then ever free for that request. Stopping the grants while such a
request waits does not avoid this, since every tracker can already be bound
when it arrives, with the resends still on the link behind it.

Filter entry protection
-----------------------

Each entry and the LRU field of each set are protected by a separate
SECDED code, an extended Hamming code over the ``k`` data bits
``d[k-1:0]``. For an entry the data is ``sf_entry_t`` as a packed vector,
and for the LRU field it is the field itself, bit 0 being the least
significant bit in both. The code has ``r`` check bits, where ``r`` is the
smallest value with ``2^r >= k + r + 1``, and one overall parity bit.

================ ======= ====== ==========
Protected field  ``k``   ``r``  Code bits
================ ======= ====== ==========
entry, large     54      6      7
entry, small     45      6      7
LRU field        120     7      8
================ ======= ====== ==========

Encode as follows.

1. Number the code word positions 1 to ``k + r``. The positions that are
   powers of two (1, 2, 4 and so on) hold the check bits ``c[0]``, ``c[1]``,
   ``c[2]`` and so on. The other positions hold the data bits in increasing
   order (``d[0]`` at position 3, ``d[1]`` at 5, ``d[2]`` at 6, ``d[3]`` at 7,
   ``d[4]`` at 9).
2. Set ``c[i]`` to the XOR of every data bit whose position has bit ``i``
   set.
3. Set ``p`` to the XOR of all data bits and check bits.
4. Store ``{p, c[r-1:0]}``, with ``p`` in the most significant bit.

Decode as follows.

1. Compute the syndrome ``s[i]`` as ``c[i]`` XOR the data bits whose
   position has bit ``i`` set, from the bits as read.
2. Compute ``q`` as ``p`` XOR all data bits and check bits as read.
3. With ``s = 0`` and ``q = 0`` there is no error.
4. With ``q = 1`` there is a single error at position ``s``, which is
   corrected. ``s = 0`` means that ``p`` itself is in error.
5. With ``s != 0`` and ``q = 0`` there is a double error, which cannot be
   corrected.

An all-zero data field has an all-zero code, which makes an all-zero set word a
valid free set. These examples let you check an implementation:

======= ========================== ======
``k``   Data (hexadecimal)         Code
======= ========================== ======
54      0x1                        0x43
54      0x2                        0x45
54      0x1_2345_6789_ABCD         0x5D
54      0x20_0000_0000_0000        0x7C
54      0x3F_FFFF_FFFF_FFFF        0x03
45      0x1                        0x43
45      0x1000_0000_0000           0x73
45      0x1FFF_FFFF_FFFF           0x7F
120     0x1                        0x83
120     0x2                        0x85
120     0x1_2345_6789_ABCD         0x9D
120     bit 119 alone              0x7F
120     all 120 bits set           0xFF
======= ========================== ======

Set word and banks
~~~~~~~~~~~~~~~~~~

One RAM word (``sf_set_t``) holds a whole set. Way ``w`` (``sf_way_t``, the
code above the entry) is placed at the low end, way 0 lowest, followed by
the LRU field and its code on top.

======================== ===================== =====================
Part                     Large build (bits)    Small build (bits)
======================== ===================== =====================
entry tag                53..25 (29)           44..13 (32)
entry state              24..23                12..11
entry owner              22..17                10..8
entry sharer field       16..0                 7..0
way code                 60..54                51..45
way ``w``                ``61w+60`` .. ``61w`` ``52w+51`` .. ``52w``
LRU field                1095..976             951..832
LRU code                 1103..1096            959..952
set word                 1,104 bits            960 bits
======================== ===================== =====================

The set index is the low ``SetW`` bits of the line address (13 large, 10
small) and the tag is the rest. The filter is four banks, and set ``x``
lies in bank ``x[1:0]`` at row ``x >> 2``.

The LRU field is a pairwise order of the 16 ways. For ways ``i < j`` its bit
``i*(31 - i)/2 + j - i - 1`` is set when way ``i`` was used more recently
than way ``j``. Using way ``w`` sets the bits of every pair ``(w, j)`` and
clears the bits of every pair ``(i, w)``. The least recently used way is the
one that is older than all the others. A lookup that matches an entry uses
its way, an allocation uses the way it fills, and a lookup that does neither
leaves the order unchanged. An allocation takes the lowest-numbered free
way, and only a full set picks the least recently used way as the victim.

Each operation writes its set back, corrected, whether or not the entry
changed.

Slice hash
----------

The home slice of a line, for ``n`` slices (1 to 8), is computed as
follows (``shn_pkg::slice_of``).

1. Zero-extend the 42-bit line address ``a`` to 48 bits.
2. Fold it to 16 bits as ``f = a[15:0] ^ a[31:16] ^ a[47:32]``.
3. Multiply ``f`` by ``n`` into a 19-bit product.
4. The slice is bits 18..16 of the product.

============= ======== ====================================
Line address  ``f``    Slice for ``n`` = 1 to 8
============= ======== ====================================
0x0000000FFFF 0xFFFF   0 1 2 3 4 5 6 7
0x00080000000 0x8000   0 1 1 2 2 3 3 4
0x12345678ABC 0xCEF8   0 1 2 3 4 4 5 6
0x20000002000 0x2200   0 0 0 0 0 0 0 1
============= ======== ====================================

A slice answers a request whose line hashes elsewhere with the error flag.

Maintenance
-----------

Software starts a set/way flush or an offboarding through the slice's
registers, as described in :doc:`interface` (Maintenance operations). Both
work through filter pipeline operations of the lowest priority, which take
a cycle when no replay and no new request is taken, or ahead of both once
an operation has waited two cycles, so that they progress while traffic
runs. Each such
operation reads its set, checks and corrects it as a lookup does, reports
``ErrSfSec`` or ``ErrSfDed`` in the same way, and writes the set back. It
never changes the LRU order.

Removal of an entry
~~~~~~~~~~~~~~~~~~~

Both operations remove holders from a filter entry as a filter eviction
does (Ordering and races, rule 11). The removed part of the entry leaves
the array at once and is placed in an eviction entry. The eviction is placed
in the line's chain directly behind a transaction that has already looked
up, or at its head if none has, so requests on the line that have not looked
up yet do so after the eviction has ended. The eviction then snoops the
removed holders:

* the owner gets SnpCleanInv, and a line it returns with ``dirty`` set is
  written to memory as a full line (WSTRB all ones),
* every other removed holder gets SnpInv, and for a coarse group bit this
  is every active agent of the group other than the owner.

A line returned clean is not written. The eviction ends when every snoop
response has arrived and its dirty line, if any, has been posted to the
writeback buffer. A later read of the line is served from the writeback
buffer or after the write, as for any buffered write.

Set/way flush
~~~~~~~~~~~~~

A flush names a set and a way. The home looks the set up once. If the way
holds a valid entry, the whole entry is removed (the way is written free)
and evicted as above, and the flush ends when that eviction ends. A free
way, or a way with an uncorrectable error, is left as it is, and the flush
ends without a snoop.

The flush is ordered on the line only by the chain. A transaction that
looked up before the flush completes first, and the flush then removes the
state that transaction wrote. A request on the line that looks up after the
flush misses. A WriteBack or Evict that crosses the flush's SnpCleanInv is
handled as when it crosses any SnpCleanInv (Ordering and races, rule 4).

Offboarding
~~~~~~~~~~~

Offboarding removes caching agent A from a slice while the other agents
keep running. It runs in the steps below, and ``SHN_STATUS.OFFB_STEP``
shows the step that waits.

1. From the ``SHN_OFFBOARD`` write on, every ReadShared, ReadUnique,
   CleanUnique, ReadOnce and Atomic from A is answered with the error flag
   (``ErrReqAgent``), a resend included, which uses up its grant and takes
   a tracker of the pool its grant counted on. WriteBack and Evict from A
   are still served. No request from A receives RetryAck, and each takes a
   tracker as given in Retry and credit grant (Requests that are never
   retried).
2. Wait until every tracker that was active when step 1 began has
   completed, A has no retried request waiting and no CreditGrant to A is
   outstanding (``OFFB_STEP`` 1). Because A's reads are refused from step
   1 on, no tracker then holds a read or upgrade from A, and A can no
   longer gain a line.
3. Sweep every set of the slice (``OFFB_STEP`` 2). For each entry that
   records A, remove A as follows, one entry per pipeline operation.

   ============================================ ========================================
   A is recorded as                             Removal
   ============================================ ========================================
   covered by a coarse group bit (large build)  the whole entry is removed, as a flush
   the owner, and no coarse bit covers it       A alone, and A gets SnpCleanInv. E
                                                becomes I, and O becomes S with the same
                                                sharers.
   a precise sharer (pointer or vector bit)     A alone, and A gets SnpInv. S loses A,
                                                or becomes I if none is left. O loses A,
                                                or becomes E if none is left.
   ============================================ ========================================

4. Wait until every tracker and every eviction that was active when the
   sweep ended has completed (``OFFB_STEP`` 3).
5. Clear A in the active mask, so that snoops skip A from then on.
6. Wait until every snoop already sent to A has been answered
   (``OFFB_STEP`` 4), then report the end (``OFFB_DONE`` and
   ``SHN_IRQ_STATUS`` bit 11).

Between the end of the sweep and step 5, another agent of A's coarse group
can become a sharer of a line, and a later transaction then still snoops A,
which answers SnpResp I. Step 6 waits for those answers too. From step 5
on, a group bit that covers A no longer snoops it, and the responses
awaited are one fewer. A holds no line by then, so no invalidation is
skipped.

Each slice keeps its own active mask and runs its own steps, so A's bit
clears in each slice at a different time, and the cycle of step 5 is not
seen at the fabric ports. A transaction or eviction of a slice that looks up
between the ``SHN_OFFBOARD`` write to that slice and its ``OFFB_DONE`` may
therefore send or omit the SnpInv to A for a coarse group bit, and the
order is free. If the snoop is sent, A must answer it, and it is counted
like any other response. In either case a grant that needs every
invalidation ack still waits for each snoop that was sent. A recorded as
owner or as a precise sharer is always snooped, because the sweep removes
those records before step 5.

A WriteBack or Evict that A sent before the sweep removed its line crosses
the sweep's snoop as it would cross any snoop, and its data is dropped if A
is no longer the owner at its lookup.

Step 4 and the condition of step 6 amend the architecture (Maintenance). A
transaction that looked up before the sweep can still snoop A for its data,
and would otherwise find A gone. Step 2 waits for every tracker active at
its start rather than only for A's, which is a superset of the
architecture's condition and ends as soon as those trackers complete.
Step 6 is a superset in the same way. Responses are counted per transaction
and not per agent, so it waits until every transaction and eviction that
owed any snoop response when A's bit was cleared owes none.

Offboarding and a resend
~~~~~~~~~~~~~~~~~~~~~~~~

A retried request of A that is still waiting when offboarding starts is
granted in its turn, as every retry is (Retry and credit grant). The resend
of a read then takes a tracker, is answered with the error flag and frees
the tracker again, and a resent WriteBack or Evict is served. Step 2 therefore ends only once A has
resent every retried request and each resend has taken its tracker, so
that no grant still counts on a tracker for an agent that has been powered
down.
