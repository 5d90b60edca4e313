Interface
=========

The home node is placed as ``shn_top``, which holds ``NumSlices`` slices
(``shn_slice``), a reset synchronizer and an APB splitter. Each slice is the
home of the lines that the slice hash assigns to it, and it has its own
fabric link and its own AXI4 master port. The slices share nothing but the
clock, the reset, the APB port and the interrupt output. The coherence
protocol that the home runs over these ports is given in :doc:`protocol`.

Two builds are delivered, chosen by the file list (``rtl/shn_large.f`` or
``rtl/shn_small.f``). Widths on this page that differ between builds are
given for both.

================================= ============ ============
Build parameter                   Large build  Small build
================================= ============ ============
Caching agents (``NumCaching``)   64           8
I/O agents                        1            1
Trackers per slice (``NumTrk``)   128          48
Filter sets x ways per slice      8,192 x 16   1,024 x 16
Sharer format                     pointers or  precise
                                  coarse       vector
QoS classes                       4            4
Writeback buffer entries          16           8
Eviction entries (``NumEvict``)   32           16
Atomic operand entries            8            8
I/O write streams                 16           16
================================= ============ ============

Ports
-----

The ports of ``shn_top`` other than the clock, the reset and APB are
vectors with one element per slice. Element ``s`` belongs to slice ``s``.
The agent-to-home RSP channel has two lanes (``RspInLanes``), so its
ports have a second index, ``[s][l]`` for lane ``l`` of slice ``s``.
Types are defined in ``shn_pkg``.

================= ===== =============================== ==========================================
Port              Dir   Width or type                   Meaning
================= ===== =============================== ==========================================
``clk_i``         in    1                               the one clock of the home
``rst_ni``        in    1                               active-low asynchronous reset
``req_valid_i``   in    ``NumSlices``                   REQ flit valid, agent to home
``req_flit_i``    in    ``req_flit_t`` x ``NumSlices``  REQ flit
``req_credit_o``  out   ``NumSlices``                   REQ credit returned to the agents
``rsp_valid_i``   in    ``NumSlices`` x 2               RSP flit valid per lane, agent to home
``rsp_flit_i``    in    ``rsp_flit_t`` x ``NumSlices``  RSP flit per lane
                        x 2
``rsp_credit_o``  out   ``NumSlices`` x 2               RSP credit per lane returned to the agents
``dat_valid_i``   in    ``NumSlices``                   DAT flit valid, agent to home
``dat_flit_i``    in    ``dat_flit_t`` x ``NumSlices``  DAT flit
``dat_credit_o``  out   ``NumSlices``                   DAT credit returned to the agents
``snp_valid_o``   out   ``NumSlices``                   SNP flit valid, home to agent
``snp_flit_o``    out   ``snp_flit_t`` x ``NumSlices``  SNP flit
``snp_credit_i``  in    ``NumSlices``                   SNP credit returned by the agents
``rsp_valid_o``   out   ``NumSlices``                   RSP flit valid, home to agent
``rsp_flit_o``    out   ``rsp_flit_t`` x ``NumSlices``  RSP flit
``rsp_credit_i``  in    ``NumSlices``                   RSP credit returned by the agents
``dat_valid_o``   out   ``NumSlices``                   DAT flit valid, home to agent
``dat_flit_o``    out   ``dat_flit_t`` x ``NumSlices``  DAT flit
``dat_credit_i``  in    ``NumSlices``                   DAT credit returned by the agents
``aw_valid_o``    out   ``NumSlices``                   AXI AWVALID
``aw_o``          out   ``axi_ax_t`` x ``NumSlices``    AXI AW payload
``aw_ready_i``    in    ``NumSlices``                   AXI AWREADY
``w_valid_o``     out   ``NumSlices``                   AXI WVALID
``w_o``           out   ``axi_w_t`` x ``NumSlices``     AXI W payload
``w_ready_i``     in    ``NumSlices``                   AXI WREADY
``b_valid_i``     in    ``NumSlices``                   AXI BVALID
``b_i``           in    ``axi_b_t`` x ``NumSlices``     AXI B payload
``b_ready_o``     out   ``NumSlices``                   AXI BREADY
``ar_valid_o``    out   ``NumSlices``                   AXI ARVALID
``ar_o``          out   ``axi_ax_t`` x ``NumSlices``    AXI AR payload
``ar_ready_i``    in    ``NumSlices``                   AXI ARREADY
``r_valid_i``     in    ``NumSlices``                   AXI RVALID
``r_i``           in    ``axi_r_t`` x ``NumSlices``     AXI R payload
``r_ready_o``     out   ``NumSlices``                   AXI RREADY
``psel_i``        in    1                               APB PSEL
``penable_i``     in    1                               APB PENABLE
``pwrite_i``      in    1                               APB PWRITE
``paddr_i``       in    15                              APB PADDR, bits 14..12 select the slice
``pwdata_i``      in    32                              APB PWDATA
``prdata_o``      out   32                              APB PRDATA
``pready_o``      out   1                               APB PREADY
``pslverr_o``     out   1                               APB PSLVERR
``irq_o``         out   1                               interrupt, OR of the slice interrupts
================= ===== =============================== ==========================================

``shn_top`` has one parameter, ``NumSlices``, from 1 to 8.

``shn_slice`` has the ports of one slice. Its parameters are ``NumSlices``
and ``SliceId`` (0 to ``NumSlices - 1``). The fabric and AXI ports have one
element of the types above, and the ports below differ from ``shn_top``.

============= ===== ====== =====================================================
Port          Dir   Width  Meaning
============= ===== ====== =====================================================
``rst_ni``    in    1      active-low reset, already released on a clock edge
``psel_i``    in    1      APB PSEL, decoded for this slice
``paddr_i``   in    12     register offset within the slice's window
``irq_o``     out   1      interrupt of this slice
============= ===== ====== =====================================================

``shn_top`` drives the slice reset from its synchronizer. When you place
``shn_slice`` alone in a testbench, release its reset on a clock edge.

The REQ, RSP and DAT valid and flit inputs and every input of the AXI R
channel go straight to flops in the slice, ahead of any check or decode,
so you can budget each of them as a flop setup after its input delay.
``r_ready_o`` comes from the slice's own state and never depends on
``r_valid_i`` in the same cycle.

Fabric links
------------

Node identifiers
~~~~~~~~~~~~~~~~

A flit names its source (``src``) and target (``tgt``) node. A slice
routes nothing and ignores ``tgt`` on inbound flits, because the fabric has
already delivered them.

================================ =================== ===================
Node                             Large build         Small build
================================ =================== ===================
Node ID width (``NodeW``)        7                   5
Caching agent ``a``              ``a`` (0 to 63)     ``a`` (0 to 7)
I/O agent (``IoNode``)           64                  8
Home slice ``s`` (``home_node``) 120 + ``s``         24 + ``s``
================================ =================== ===================

Other node IDs are undefined, and a request from one of them is an error.

Link credits
~~~~~~~~~~~~

Each of the four channels in each direction is a ``valid`` pulse, one cycle
long, per flit, and a ``credit`` pulse, one cycle long, in the other
direction per receive buffer entry that the receiver has freed. A ``valid``
and a ``credit`` pulse are independent and can fall in any cycle.

The sender holds no credit after reset. It sends a flit only while it holds
a credit and spends one per flit. The receiver returns its buffer depth as
credits, one a cycle, once it can take flits, and afterwards one credit per
flit that leaves its buffer. A credit can be spent in the cycle after its
pulse.

The home receives REQ into a buffer of 12 entries, and each of the two RSP
lanes and DAT on 12 credits of its own. After the initialization sweep it
returns 12 credits on ``req_credit_o``, on each lane of ``rsp_credit_o``
and on ``dat_credit_o``, one a cycle on each. It returns none before, which
keeps every flit out while its filter is being cleared. A lane's credits
are spent and returned on that lane alone.

The home takes each RSP and DAT flit without waiting for a request-side
resource, because each expected response has its place reserved when the
transaction starts. The heads of both RSP lanes and of DAT leave their
input registers in the cycle after they reach the port, whatever the REQ
channel, the other lane and the outbound credits are doing. A REQ flit
leaves the buffer when its request takes a tracker or is answered, so its
credit can be held back, for example while a request waits at the head for
a free tracker or while a RetryAck waits for an outbound RSP credit.

=============================== ==============================================
Inbound flit at the port in t   Its credit pulse
=============================== ==============================================
RSP (either lane)               t+3
DAT                             t+3, or later while the home holds its DAT
                                credits (below)
REQ                             the cycle after the flit leaves the head of
                                the buffer, t+3 at the earliest
=============================== ==============================================

A credit that falls due in a cycle that still returns one of the initial
credits of its link waits for the next cycle without one. With a 4-cycle
fabric hop each way, a credit pulsed in cycle c reaches the agent in c+4
and can be spent in c+5, and its flit reaches the port in c+9. Each inbound
loop is therefore 12 cycles, so REQ, each RSP lane and DAT carry one flit a
cycle.

The home writes inbound data, memory read data and atomic results through
one write port of its data buffer, and inbound data goes first. While
memory data or an atomic result waits for that port, the home holds back
its DAT credits and returns them afterwards, one a cycle, so none is lost.
DAT then stops once the credits already returned are spent, and the waiting
write is taken within 13 cycles of its first refusal. A memory read beat
that waits for the port stops R meanwhile.

When you act as the agents, you may return from 1 to 15 credits on each of
``snp_credit_i``, ``rsp_credit_i`` and ``dat_credit_i``, starting in the
cycle after the home leaves reset (see Reset). The home sends an RSP flit,
or memory data on DAT, at the earliest in the cycle after a credit pulse,
and an SNP flit or slot data on DAT two cycles after it. An outbound link
runs at one flit a cycle only with as many credits as its loop is long.
With 4-cycle hops and a credit returned in the cycle after the flit reaches
the agent, that is 10 cycles on RSP and 11 on SNP and DAT, and the
throughput targets assume at least 11 credits on each outbound link.

Responses in one cycle
~~~~~~~~~~~~~~~~~~~~~~

You may put any agent-to-home RSP message on either lane. The two lanes and
DAT are not ordered with respect to each other, so the order of responses
that reach the home in one cycle is free. The home judges the three heads
together, in the order DAT, lane 0, lane 1, and every outcome below
follows from that order and not from the time the flits were sent.

Responses that name different trackers or eviction entries never affect
each other. The table gives the outcome when two or three heads of one
cycle name the same tracker or eviction entry.

================================= ====================================================
Heads of one cycle on one entry   Outcome
================================= ====================================================
CompAck on both lanes             lane 0 completes the tracker, and lane 1 is
                                  dropped and logged
CompAck and SnpResp               both taken, the CompAck as the tracker's
                                  acknowledgment and the SnpResp counted
CompAck and SnpRespData           both taken, and the line written to the slot
WriteData and SnpResp             all taken, the WriteData as requester data and
                                  each SnpResp counted while the entry owes one
two or three snoop responses      counted in the order DAT, lane 0, lane 1 while
                                  the entry still owes a response, and the rest
                                  dropped and logged, one event each
================================= ====================================================

A snoop count therefore falls by at most what the entry owes, and never
wraps when a faulty agent repeats a response. ``fwd``, ``data`` and
``dirty`` of the snoop result come only from the responses that were
counted. A snoop response is counted in the cycle after it reaches the
head, so a repeat that arrives in the next cycle is dropped in the same way.

Flit formats
~~~~~~~~~~~~

Flits are packed structures. Fields are listed from the most significant
end.

REQ flit (``req_flit_t``, 85 bits large, 81 bits small):

=============== ====== ====== ==================================================
Field           Large  Small  Meaning
=============== ====== ====== ==================================================
``op``          4      4      request opcode (``req_op_e``)
``src``         7      5      requester node
``tgt``         7      5      home node of the line's slice
``txn``         8      8      requester transaction ID
``addr``        42     42     line address (byte address bits 47..6)
``offset``      6      6      byte offset of the operand in the line, used by
                              Atomic
``qos``         2      2      QoS class, 3 is the highest
``allow_retry`` 1      1      set on a first send, clear on a resend after
                              CreditGrant
``stream``      4      4      I/O write stream (WriteFull, WritePartial)
``aop``         3      3      atomic operation (``atomic_op_e``)
``asize``       1      1      atomic operand size (0 for 32 bits, 1 for 64 bits)
=============== ====== ====== ==================================================

SNP flit (``snp_flit_t``, 82 bits large, 76 bits small):

=============== ====== ====== ==================================================
Field           Large  Small  Meaning
=============== ====== ====== ==================================================
``op``          3      3      snoop opcode (``snp_op_e``)
``src``         7      5      home node
``tgt``         7      5      snooped agent
``txn``         8      8      home transaction ID
``addr``        42     42     line address
``fwd_node``    7      5      requester, for a forwarding snoop
``fwd_txn``     8      8      requester transaction ID, for a forwarding snoop
=============== ====== ====== ==================================================

RSP flit (``rsp_flit_t``, 40 bits large, 36 bits small):

=============== ====== ====== ==================================================
Field           Large  Small  Meaning
=============== ====== ====== ==================================================
``op``          3      3      response opcode (``rsp_op_e``)
``src``         7      5      sending node
``tgt``         7      5      receiving node
``txn``         8      8      transaction ID of the receiver
``dbid``        8      8      home transaction ID, which the agent returns in
                              ``txn`` of CompAck or WriteData
``state``       3      3      cache state (``cstate_e``)
``fwd``         1      1      the snooped agent forwarded the line
``err``         1      1      error flag
``qos``         2      2      QoS class of RetryAck and CreditGrant
=============== ====== ====== ==================================================

DAT flit (``dat_flit_t``, 613 bits large, 609 bits small), a header
(``dat_hdr_t``, 37 bits large, 33 bits small) followed by the byte mask and
the line:

=============== ====== ====== ==================================================
Field           Large  Small  Meaning
=============== ====== ====== ==================================================
``op``          2      2      data opcode (``dat_op_e``)
``src``         7      5      sending node
``tgt``         7      5      receiving node
``txn``         8      8      transaction ID of the receiver
``dbid``        8      8      home transaction ID, which the agent returns in
                              ``txn`` of CompAck
``state``       3      3      cache state (``cstate_e``)
``dirty``       1      1      the line differs from memory
``err``         1      1      error flag
``be``          64     64     byte mask, bit ``i`` for byte ``i``
``data``        512    512    the line, byte ``i`` in bits ``8i+7`` to ``8i``
=============== ====== ====== ==================================================

The home transaction ID is the tracker index, zero-extended to 8 bits. A
snoop of a filter eviction carries an ID with bit 7 set (large) or bit 6
set (small) and the eviction entry index below it (0x80 to 0x9F large, 0x40
to 0x4F small), its ``fwd_node`` is the home node and its ``fwd_txn`` is 0.
It is SnpCleanInv to the recorded owner or SnpInv to a sharer, and the agent
answers it like any other snoop.

Encodings
~~~~~~~~~

=================== ================================================================
Type                Values
=================== ================================================================
``req_op_e``        ReadShared 0, ReadUnique 1, CleanUnique 2, ReadOnce 3,
                    WriteBack 4, Evict 5, WriteFull 6, WritePartial 7, Atomic 8
``snp_op_e``        SnpSharedFwd 0, SnpUniqueFwd 1, SnpOnceFwd 2, SnpInv 3,
                    SnpCleanInv 4
``rsp_op_e``        RetryAck 0, CreditGrant 1, DataReq 2, Comp 3, SnpResp 4,
                    CompAck 5
``dat_op_e``        CompData 0, WriteData 1, SnpRespData 2
``cstate_e``        I 0, S 1, E 2, O 3, M 4
``atomic_op_e``     add 0, swap 1, compare-and-swap 2, signed minimum 3,
                    signed maximum 4, unsigned minimum 5, unsigned maximum 6
=================== ================================================================

Request opcodes 9 to 15, snoop opcodes 5 to 7, response opcodes 6 and 7 and
data opcode 3 are undefined.

Messages
~~~~~~~~

The table lists the fields that each message uses. A field that is not
listed is undefined, and the receiver must ignore it. All messages carry
``op``, ``src`` and ``tgt``.

================ ============= =========================================================
Message          Channel       Fields
================ ============= =========================================================
request          REQ in        ``txn`` chosen by the requester, ``addr``, ``qos``,
                               ``allow_retry``, and for its opcode ``stream``,
                               ``offset``, ``aop`` and ``asize``
forwarding snoop SNP out       ``txn`` (home), ``addr``, ``fwd_node``, ``fwd_txn``
other snoop      SNP out       ``txn`` (home), ``addr``
RetryAck         RSP out       ``txn`` of the request, ``qos`` of the request
CreditGrant      RSP out       ``qos`` of the class granted
DataReq          RSP out       ``txn`` of the request, ``dbid``
Comp             RSP out       ``txn`` of the request, ``dbid``, ``state`` granted,
                               ``err``
CompData (home)  DAT out       ``txn`` of the request, ``dbid``, ``state`` granted,
                               ``err``, ``data``, ``be`` all ones, ``dirty`` clear
SnpResp          RSP in        ``txn`` of the snoop, ``state`` after the snoop, ``fwd``
CompAck          RSP in        ``txn`` equal to the ``dbid`` received
WriteData        DAT in        ``txn`` equal to the DataReq's ``dbid``, ``be``,
                               ``data`` (for an Atomic, the operands as given in
                               Atomic operands)
SnpRespData      DAT in        ``txn`` of the snoop, ``state`` after the snoop,
                               ``dirty``, ``be`` all ones, ``data``
================ ============= =========================================================

A forwarded CompData goes from the snooped agent straight to the requester
and never passes the home. It carries ``txn`` equal to the snoop's
``fwd_txn``, ``dbid`` equal to the snoop's ``txn`` (so that the requester
can send CompAck to the home), the granted ``state`` and the line.

The requester chooses ``txn`` and must keep it unique among its own
outstanding requests to one slice. The home returns it unchanged in
RetryAck, DataReq, Comp and CompData and never interprets it.

The state granted to a requester is:

========================================= =========================================
Request and data source                   ``state``
========================================= =========================================
ReadShared, from memory on I              E
ReadShared, from memory on S              S
ReadShared, after a forwarding snoop      S
ReadUnique, from memory                   E
ReadUnique, forwarded by SnpUniqueFwd     E, or M when the owner held it dirty
CleanUnique, Comp                         M
ReadOnce                                  I
Atomic                                    I
WriteBack, Evict                          I
WriteFull, WritePartial                   I
a request with a request error (Errors)   I
a read whose memory read failed           the state of its row above, with ``err``
========================================= =========================================

A caching requester sends CompAck for ReadShared, ReadUnique and
CleanUnique, also when the answer carried ``err``. No other request is
acknowledged.

Atomic operands
~~~~~~~~~~~~~~~

An Atomic names one naturally aligned operand in its line. ``asize``
gives the size (4 or 8 bytes) and ``offset`` the byte of the line at which
the operand starts, which must be a multiple of the size. The operand is
little-endian, like the line. The home sends DataReq for an Atomic after
its lookup, and the requester answers with one WriteData that carries the
operands at these bytes:

=================== ========================================================
Operation           WriteData bytes read by the home
=================== ========================================================
add, swap, minimum, the operand at ``offset`` to ``offset + size - 1``
maximum
compare-and-swap    the swap value at ``offset`` to ``offset + size - 1`` and
                    the compare value at the same place in the other half of
                    the line, from byte ``offset ^ 32``
=================== ========================================================

The home ignores every other byte of the WriteData and its ``be`` field.
Set ``be`` to the operand bytes.

The operation is done on the operand of the line (``old``) and the
operand of the WriteData (``value``), both of the given size:

=================== ========================================================
Operation           New operand
=================== ========================================================
add                 ``old + value``, wrapping around at the operand size
swap                ``value``
compare-and-swap    ``value`` if ``old`` equals the compare value, else
                    ``old``
signed minimum      the smaller of ``old`` and ``value`` as two's-complement
                    numbers
signed maximum      the larger, as two's-complement numbers
unsigned minimum    the smaller as unsigned numbers
unsigned maximum    the larger as unsigned numbers
=================== ========================================================

Only the operand's bytes change. The home answers with CompData that
carries the whole line as it was before the operation (so ``old`` is at
``offset``), state I, ``be`` all ones and ``dirty`` clear. It writes the
whole new line to memory with ``WSTRB`` all ones. The line is written also
when the operand is unchanged (a failed compare, or a minimum or maximum
that keeps ``old``), because the line may have been recalled dirty from
its owner.

Agent rules
~~~~~~~~~~~

The home relies on the agents to behave as follows. Rules 2, 5 and 8 to 12
amend the architecture (Fabric interface). Rule 5 lets an agent drop a clean
E line silently, because a mandatory Evict would cost a second request and a
second filter operation per streaming read and hold R-channel use near 50%.
Rule 6 is needed because the home looks up a read or CleanUnique from the
recorded owner as if that owner had dropped a clean E line, and serves it
from memory. A second request sent while the first was outstanding would get
stale data if the agent had written the line that the first granted it.
Rule 8 closes a hole in which a copy dropped during an upgrade lost the only
dirty data. Rule 9 is needed because a write or an Atomic never snoops its
own requester. Rules 10 to 12 keep every busy tracker able to complete, on
which the progress of the requests at the REQ head rests (Retry and grant).

1. An agent answers every snoop exactly once, and never waits for one of
   its own requests to finish before it does.
2. SnpSharedFwd moves an E, M or O holder to O and sends CompData (S) to the
   requester. SnpUniqueFwd moves the holder to I and sends CompData (E, or M
   if the line was dirty) to the requester. SnpOnceFwd leaves the holder's
   state alone and sends a copy (I) to the requester. Each answers the home
   with SnpResp with ``fwd`` set. An agent that no longer holds the line
   answers SnpResp I with ``fwd`` clear and forwards nothing.
3. SnpInv moves the holder to I and never returns data. SnpCleanInv moves
   the holder to I, and an E, M or O holder returns its line as SnpRespData
   with ``dirty`` set or clear.
4. An agent with a WriteBack or Evict outstanding answers snoops for that
   line from its writeback buffer, in the state it had before the eviction,
   and keeps the data until the home's Comp for that WriteBack or Evict.
5. S and E lines may be dropped silently. M and O lines leave only by
   WriteBack. An E line may also leave by Evict.
6. An agent never requests a line that it owns (E, M or O) or has a
   WriteBack or Evict outstanding for. A caching agent never sends a
   request for a line while another of its requests for that line is
   outstanding. An agent sends WriteData only after DataReq, and always
   sends it once DataReq has arrived.
7. An I/O agent issues write N of a stream only after write N-1 of that
   stream was accepted (answered with anything but RetryAck). Across slices
   it orders a stream by waiting for Comp.
8. From sending CleanUnique until Comp or CompData arrives, the requester
   keeps its copy and gives it up only to a snoop.
9. A caching agent sends WriteFull, WritePartial or Atomic only for a line
   that it does not hold. It drops a clean copy silently first, and it
   writes a dirty one back first.
10. An agent sends CompAck, snoop responses and WriteData without waiting
    for a REQ credit or for any request of its own.
11. An agent answers every CreditGrant with exactly one resend, to that
    slice, of a retried request of the granted class. The home sends the
    RetryAck of a request before the CreditGrant that serves it.
12. An agent that has been offboarded powers down only once it has sent
    every CompAck that it owes.

Caching agents may send any request opcode. The I/O agent may send
ReadOnce, WriteFull, WritePartial and Atomic only.

Retry and grant
~~~~~~~~~~~~~~~

A request with ``allow_retry`` set either takes a tracker or receives
RetryAck, and its agent must then wait for a CreditGrant of the same class
before it resends the request with ``allow_retry`` clear. A CreditGrant names
no tracker. It promises one tracker of a pool (the shared trackers, or the
class's reserved tracker) that is free or will complete without any further
request, so it can be sent before any tracker is free. The order and
pools of the grants are given in :doc:`protocol` (Retry and credit grant).

A request with ``allow_retry`` clear is a resend when its agent and class
have a grant outstanding, and it uses up one of them. A grant is
outstanding from the cycle in which the home decides it, which can be
before its CreditGrant leaves on RSP. A request with ``allow_retry`` clear
that reaches the REQ port in between is also taken as the resend. A resend
is never retried. It waits at the head of the REQ buffer until a tracker of
the pool that its grant counted on is free, and holds back the requests
behind it meanwhile.

A request that is not a resend can never be retried when it comes from an
undefined node (Node identifiers), from a caching agent whose active bit is
clear or from the agent being offboarded, or when it has ``allow_retry``
clear. It never receives RetryAck. It waits at the head of the REQ buffer
until a tracker that it may use is free (a shared one, or its class's
reserved one) and then takes it, even if a CreditGrant counts on that
tracker. The resends behind it then wait until a tracker of their pool is
free again. A request from an undefined node is answered with the error
flag once it has its tracker (``ErrReqAgent``, Errors).

Every request at the head of the REQ buffer gets a tracker. A busy tracker
completes without any further request, because its completion depends
only on snoop responses, data, CompAck and memory, and none of them waits
for a request (agent rules 1, 6 and 10). A request that waits at the head for a
free tracker therefore gets one once the busy trackers that it may use have
completed, and no tracker is kept for a resend that is queued behind it.

Writes
~~~~~~

A WriteFull or WritePartial is answered with DataReq as soon as it has a
tracker, and the requester then sends one WriteData carrying the bytes to
write in ``data`` and their mask in ``be`` (all ones for WriteFull). The
home answers with Comp (state I) once the line has been posted to memory
and every snoop response and the WriteData have arrived. A write that has
a request error gets Comp with ``err`` and no DataReq.

The ``stream`` field of a write from the I/O agent names one of 16 streams.
Stream numbers are local to a slice, and two slices can each have a stream
0, and a write from a caching agent belongs to no stream. Within one slice
and one stream, the writes post to the writeback buffer, send Comp and
release their lines in the order in which they were accepted, as
:doc:`protocol` (I/O write streams) describes. The I/O agent sends write N
of a stream only after the first answer to write N-1 that is not RetryAck
(agent rule 7), so a stream holds at most one unanswered request.

AXI4 memory port
----------------

Each slice is an AXI4 master with 512-bit data. Each access is one line in
one beat.

================ ===================================================
Field            Value
================ ===================================================
ARID             tracker index, zero-extended to 8 bits
AWID             0 for every write, so B responses return in order
AxADDR           line address followed by six zero bits
AxLEN            0
AxSIZE           6 (64 bytes)
AxBURST          INCR (1)
AxCACHE          0011 (normal, non-cacheable, bufferable)
AxPROT           000
WSTRB            byte-valid mask of the line
WLAST            1
================ ===================================================

WSTRB is all ones for a WriteBack, an eviction and a write whose line was
recalled from its owner. A WritePartial that recalled no data is written
with the strobes of its WriteData, and a WriteFull with its ``be``.

The AXI payloads are ``axi_ax_t`` (``id`` 8, ``addr`` 48, ``len`` 8, ``size``
3, ``burst`` 2, ``cache`` 4 and ``prot`` 3 bits), ``axi_w_t`` (``data`` 512,
``strb`` 64, ``last`` 1), ``axi_b_t`` (``id`` 8, ``resp`` 2) and ``axi_r_t``
(``id`` 8, ``data`` 512, ``resp`` 2, ``last`` 1), the same in both builds.

Each tracker has at most one read outstanding. An ARID is therefore never
reused before its R beat. R beats are accepted in any ID order. Up to
``NumWbb`` writes (16 large, 8 small) are outstanding. The home may drive
``r_ready_o`` and ``b_ready_o`` low, and W may be presented before, with or
after its AW.

A write goes through the writeback buffer, which owns its data until the B
response. Reads never pass an earlier write to the same line:

* a read of a line whose newest buffered write covers the whole line takes
  the data from the buffer and issues no AR,
* a read of a line whose newest buffered write has partial strobes, or has
  not yet been read from its slot, waits for that write's B response and
  then issues its AR.

As a result no AR to a line is issued between the acceptance of a write to
that line into the writeback buffer and its B response. Writes to one line
reach AW in the order in which the home decided them, and the writes of one
I/O stream reach AW in the order in which they were accepted.

APB registers
-------------

Each slice has a 4 KiB window at ``slice << 12``. The registers are 32 bits
wide and word aligned, and an offset with bit 1 or bit 0 set matches no
register. The slice answers each access without wait states. It decodes
the access in the setup phase, so a read returns the register as it was in
that phase, one cycle before ``penable_i``. An event that changes the
register in the access phase shows in the next read. An access to a slice
that is not built gets ``pslverr_o`` with zero read data. An offset
that is not listed reads as zero and ignores writes, without an error. A
write to a read-only register is ignored without an error. The only other
accesses that get ``pslverr_o`` are the refused writes listed in Maintenance
operations.

============================ ====== ====== ==============================================
Register                     Offset Access Contents
============================ ====== ====== ==============================================
``SHN_ID``                   0x000  RO     bits 31..16 0x5348, bits 15..8 version 0x01,
                                           bits 7..0 slice index
``SHN_CONFIG``               0x004  RO     build configuration, below
``SHN_STATUS``               0x008  RO     status, below
``SHN_ACTIVE_LO``            0x010  RW     active mask of caching agents 31..0
``SHN_ACTIVE_HI``            0x014  RW     active mask of caching agents 63..32
``SHN_IRQ_STATUS``           0x020  W1C    bit ``n`` (1 to 9) set by an event of error
                                           code ``n``, bit 10 by the end of a flush,
                                           bit 11 by the end of an offboarding
``SHN_IRQ_ENABLE``           0x024  RW     bit ``n`` enables status bit ``n``,
                                           reset 0x000003FC
``SHN_ERR_LOG_CODE``         0x030  RW     bit 31 valid, bits 3..0 code of the first
                                           error since the log was cleared, and
                                           any write clears the log
``SHN_ERR_LOG_INFO_LO``      0x034  RO     info bits 31..0 of the logged error
``SHN_ERR_LOG_INFO_HI``      0x038  RO     info bits 47..32 in bits 15..0
``SHN_ERR_COUNT(code)``      0x040  RW     bits 15..0 event count of error code
                             + 4 x         ``code`` (1 to 9), saturating at 0xFFFF,
                             code          and any write clears it
``SHN_FLUSH``                0x080  RW     bits 12..0 set, bits 19..16 way. A write
                                           starts a set/way flush
``SHN_OFFBOARD``             0x084  RW     bits 5..0 caching agent. A write starts
                                           its offboarding
============================ ====== ====== ==============================================

``SHN_CONFIG`` fields:

=========== ============ ================ ================
Bits        Field        Large build      Small build
=========== ============ ================ ================
7..0        agents       64               8
15..8       trackers     128              48
20..16      log2 sets    13               10
27..24      slices       ``NumSlices``    ``NumSlices``
28          precise      0                1
=========== ============ ================ ================

A trackers value of 0 would mean 256.

``SHN_STATUS`` fields (other bits read as zero):

=========== ================ ===================================================
Bits        Field            Meaning
=========== ================ ===================================================
0           ``INIT_BUSY``    the initialization sweep runs
1           ``FLUSH_BUSY``   a flush runs
2           ``FLUSH_DONE``   the last flush has ended
3           ``OFFB_BUSY``    an offboarding runs
4           ``OFFB_DONE``    the last offboarding has ended
10..8       ``OFFB_STEP``    step of the running offboarding: 0 none, 1 draining
                             the agent's reads, retries and grants, 2 sweeping
                             the filter, 3 draining transactions and evictions,
                             4 draining snoops to the agent
=========== ================ ===================================================

The active mask resets to ones for every caching agent that exists. Bits of
agents that do not exist read as zero and ignore writes.

Bits 0 and 12 to 31 of ``SHN_IRQ_STATUS`` and ``SHN_IRQ_ENABLE`` read as
zero and ignore writes. Bits 10 and 11 count no event and are never logged.
``irq_o`` is high from the cycle after any slice has a bit set in both
registers until the cycle after none has.

When an event and a clearing write fall in the same cycle, the event is
kept. The status bit stays set, the counter reads the number of events of
that cycle and the log holds one of them. Every event is counted, also when
several of one code occur in one cycle (up to six ``ErrRspUnexpected``
drops, three in the receiver and three in the snoop counts). The log keeps
one event of a cycle, the one with the lowest code, and among events of
that code the first of the order ingress, receiver (DAT, lane 0, lane 1),
snoop counts (DAT, lane 0, lane 1), filter pipeline, AXI master and tracker
table.

Clear an agent's active bit directly only when it holds no line and has no
request in flight, because snoops skip inactive agents and coherence of its
lines would otherwise be lost. To remove an agent that may hold lines, use
offboarding.

Maintenance operations
~~~~~~~~~~~~~~~~~~~~~~

A slice runs at most one maintenance operation at a time, either a set/way
flush or the offboarding of one caching agent. The sequences are given in
:doc:`protocol` (Maintenance). A write to ``SHN_FLUSH`` or
``SHN_OFFBOARD`` that starts an operation sets its ``*_BUSY`` bit and clears
its ``*_DONE`` bit, both visible from the next access. When the operation
ends, ``*_BUSY`` clears, ``*_DONE`` and the matching ``SHN_IRQ_STATUS`` bit
(10 or 11) are set in the same cycle, and ``*_DONE`` stays set until the next
operation of the same kind starts or the home is reset. Reading
``SHN_FLUSH`` or ``SHN_OFFBOARD`` returns the fields of the last operation of
that kind that was started (zero after reset).

A write is refused when any of the conditions below holds. A refused write
gets ``pslverr_o`` and changes nothing. Reads never get an error, and every
register can be read while an operation runs.

==================================== ================================================
Write                                Refused when
==================================== ================================================
``SHN_FLUSH``                        ``INIT_BUSY`` is set, a flush or an offboarding
                                     runs, or the set is not below the filter's set
                                     count (1,024 in the small build)
``SHN_OFFBOARD``                     ``INIT_BUSY`` is set, a flush or an offboarding
                                     runs, the agent does not exist, or its active
                                     bit is clear
``SHN_ACTIVE_LO``, ``SHN_ACTIVE_HI``  an offboarding runs
==================================== ================================================

A second command before the first has ended is therefore refused and does
not queue, and you must poll ``SHN_STATUS`` or take the interrupt before you
issue the next one. Bits outside the fields of ``SHN_FLUSH`` and
``SHN_OFFBOARD`` are ignored. A flush may run while other agents'
traffic runs, and so may an offboarding. Every other register behaves as
described above while an operation runs. A reset abandons a running
operation, clears both ``*_BUSY`` and ``*_DONE`` bits and loses the filter,
as described in Reset.

Offboarding works on one slice. To remove an agent from the home, start its
offboarding in every slice (the slices run in parallel) and wait for
``OFFB_DONE`` in each. When all have ended, the home holds no line for the
agent, expects no response from it and sends it nothing more, and the
agent's active bit is clear in every slice. A request that the agent sends
from then on is answered with the error flag (``ErrReqAgent``). Power the
agent down only when it also has no request of its own outstanding, that
is, every request it sent has received its Comp or CompData.

To bring an agent back, first make sure that its caches hold no line (it
was powered down or reset after its offboarding ended). Power the agent up
before you set its bit, because a slice can snoop it from then on. A
transaction that is already under way can send it the SnpInv of a coarse
group bit (large build), and the agent must answer it like any other snoop,
with SnpResp I. Then set its bit in ``SHN_ACTIVE_LO`` or ``SHN_ACTIVE_HI``
in every slice, and only then let it send requests. A request that reaches
a slice before its bit is set there is answered with the error flag.

Reset
-----

The home has one clock, ``clk_i``, and one active-low reset, ``rst_ni``. The
reset takes effect asynchronously and is released through a two-stage
synchronizer, so the home leaves reset at the second rising edge of
``clk_i`` at which ``rst_ni`` is high. A reset drops all transactions,
retried requests and grants, clears the error log, counters and
interrupt status, and loses the contents of the filter. Because the filter
is lost, you must reset the agents and the memory side together with the
home. An agent that kept lines across a reset of the home would hold them
unrecorded, and a memory that still returned R or B beats for the home's
old IDs would complete transactions that no longer exist. The fabric links
must be reset with the home as well, so that no flit or credit sent before
the reset is delivered after it. A credit pulse of the home that reached an
agent after the reset would let that agent send more flits than the
receive buffer holds.

After reset the filter pipeline runs the initialization sweep, which writes
every set free in ``SfSets / 4`` cycles (2,048 large, 256 small).

========================= ==================================================
Port                      First transfer after reset
========================= ==================================================
APB                       setup phase in the cycle after the release edge
Outbound credits          accepted on ``snp_credit_i``, ``rsp_credit_i``
                          and ``dat_credit_i`` from the cycle after the
                          release edge
REQ, RSP and DAT inbound  after the home's first credit on that channel,
                          which comes after ``INIT_BUSY`` has cleared
AXI R and B               only for reads and writes issued after reset
========================= ==================================================

No inbound flit is accepted and no AXI or SNP transfer is started while the
logic behind the port is in reset. ``SHN_STATUS.INIT_BUSY`` reads 1 from the
first APB access until the sweep has ended.

Errors
------

The home answers a request that it cannot serve with the error flag set and
allocates nothing in the filter. The answer depends only on the opcode:

=========================================== ===============================================
Request                                     Answer
=========================================== ===============================================
ReadShared, ReadUnique, ReadOnce, Atomic    CompData with ``err``, state I, zero data
any other opcode                            Comp with ``err``, state I
=========================================== ===============================================

An erroneous request gets no DataReq, and a caching requester still sends
CompAck for ReadShared, ReadUnique and CleanUnique. A request with
``allow_retry`` set can receive RetryAck first when no tracker is free, and
is checked again when it is resent. A request that can never be retried
waits for a tracker instead, as given in Retry and grant. The request
errors are checked in the order of the table below, and the first
that applies is reported.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Request error
     - Code
     - Log info
   * - line hashes to another slice
     - ``ErrReqSlice`` (5)
     - bits 7..0 ``txn``, bits 15..8 source node, bits 19..16 opcode
   * - opcode undefined, a caching opcode (ReadShared, ReadUnique,
       CleanUnique, WriteBack or Evict) from the I/O agent, or an Atomic
       with an undefined ``aop`` (7) or an ``offset`` that is not a multiple
       of its operand size
     - ``ErrReqOpcode`` (6)
     - as above
   * - source neither an active caching agent nor the I/O agent, a
       ReadShared, ReadUnique, CleanUnique, ReadOnce or Atomic from the
       agent being offboarded, or a resend (``allow_retry`` clear) without
       an outstanding grant to its agent and class
     - ``ErrReqAgent`` (7)
     - as above

The home also logs these events:

==================================== ======================= ============================
Event                                Code                    Log info
==================================== ======================= ============================
filter single-bit error, corrected   ``ErrSfSec`` (1)        bits 7..0 way, bits 31..8 set
filter double-bit error              ``ErrSfDed`` (2)        as above
memory read error (RRESP not OKAY)   ``ErrAxiRresp`` (3)     byte address of the line
memory write error (BRESP not OKAY)  ``ErrAxiBresp`` (4)     byte address of the line
response matching no expectation     ``ErrRspUnexpected``    bits 7..0 ``txn``, bits 15..8
                                     (8)                     source node, bits 18..16
                                                             opcode, bit 19 set for DAT,
                                                             bit 20 set for RSP lane 1
owner of an O entry not forwarding   ``ErrFwdMissing`` (9)   byte address of the line
forwarding snoop answered with data  ``ErrFwdMissing`` (9)   byte address of the line
==================================== ======================= ============================

A filter lookup that finds correctable errors reports one ``ErrSfSec``
event, with the lowest way in error, and one that finds an uncorrectable
error reports one ``ErrSfDed`` event in the same way. The LRU field is
reported as way 0xFF. A single-bit error is corrected and the set is written
back corrected. A double-bit error makes the way miss the lookup, and
coherence of the line it held is lost, so software must treat the event as
fatal.

An RRESP error sets ``err`` in the requester's CompData and the line is
still granted, with the data that R returned. An Atomic whose memory read
returns an error answers CompData with ``err`` and the data that R returned,
and writes nothing to memory, so memory keeps the line it held. The error is
logged as ``ErrAxiRresp`` like any other. A BRESP error is logged and raises
the interrupt, and no message is sent to an agent, because the write was
completed to it when it was posted.

A response matches no expectation when it names an idle tracker, a tracker
that expects no response of its kind, or the wrong type or source. Such a
flit is dropped and never changes a tracker. Responses are counted rather
than tracked per agent, so a duplicate snoop response that arrives while
other responses of the same snoop are still outstanding is counted in their
place and is not detected. Agent rule 1 and the exact-once proof exclude
it.

A forwarding snoop answered without forwarding is normal for an entry in E,
because its owner may have dropped a clean line. The home then reads memory,
answers the requester itself and removes that owner from the filter before
the line is released. For an entry in O it does the same and logs
``ErrFwdMissing``, which then always means that the owner lost its line. An
O owner that answers the SnpCleanInv of an Atomic without its line is
treated in the same way.

Latency and throughput
----------------------

The targets below are measured at the slice ports. A request counts from
the cycle in which ``req_valid_i`` is high.
The throughput targets of the requirements hold with a 4-cycle fabric hop
each way and at least 11 credits on each outbound link (Link credits).

=================================================== ==========
Unloaded case                                       Bound
=================================================== ==========
request to ``ar_valid_o`` on a filter miss          8 cycles
request to ``snp_valid_o`` of a forwarding snoop    9 cycles
=================================================== ==========

Unloaded means that the sweep has ended, no other transaction is in the
slice, every outbound credit is held and ``ar_ready_i`` is high. A slice
accepts one request, makes one filter operation, issues one AR, takes one R
beat and sends one DAT flit and one SNP flit a cycle.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests meeting on
     - Outcome
   * - one line in one slice
     - Served one at a time in the order in which they reached the slice's
       REQ port (a resend counts when it arrives). A later request waits
       until the earlier one has completed and is never retried for it.
   * - one line in two slices
     - Cannot happen, because the slice hash gives each line one home.
   * - one set, different lines
     - Independent. The order is free, except that the lookup order decides
       the LRU order.
   * - different lines
     - Independent. Completion order is free.
   * - one agent, two requests
     - Independent when they are on different lines. On one line, only the
       I/O agent can have two, and they are ordered as above.
   * - a snoop and a request of the snooped agent
     - The agent answers the snoop while its request waits (agent rule 1).
       Between CompData or Comp of a request and the arrival of its CompAck
       at the home, no snoop for that line is sent to the requester.
   * - a WriteBack or Evict and a forwarding snoop to the writer
     - The home's order decides, as given in :doc:`protocol` (Ordering and
       races).
   * - an Atomic and another request on one line
     - Served in arrival order like any other pair on one line, as given
       in :doc:`protocol` (Atomics). A request after the Atomic sees the new
       line, and one before it is served before the Atomic looks up.
   * - Atomics to different lines
     - Independent, and executed in parallel. Eight Atomics per slice can
       hold an operand entry at a time, and a further Atomic waits for its
       DataReq until one frees.
   * - a read and a buffered write to one line
     - The read takes the buffered full line or waits for B, and never
       reads memory past the write.
   * - one tracker
     - A tracker is reused only after it has completed. A grant names no
       tracker, and a resend takes any free tracker of the pool that its
       grant counted on.
   * - a request that can never be retried and the resends queued behind it
     - The request at the head takes the first free tracker that it may
       use, even one that a grant counts on, and the resends wait until a
       tracker of their pool is free again, as given in Retry and grant.
   * - trackers, within a QoS class
     - FIFO per class, as given in :doc:`protocol` (Retry and credit
       grant).
   * - trackers, across QoS classes
     - Higher classes get shared trackers first, and each class keeps one
       reserved tracker, so none starves.
   * - outbound credits
     - Shared by all transactions. The order of messages of different
       transactions is free.
   * - inbound RSP and DAT
     - Never wait for a request, a tracker or an outbound credit.
   * - one I/O write stream
     - Posts, sends Comp and releases its lines in acceptance order. Later
       writes are looked up, snoop and take their data in parallel.
   * - two I/O write streams, or a stream and any other request
     - Independent, apart from the rules for one line.
   * - two writes to one line
     - Served in arrival order. Their AW transfers follow that order.
   * - a write and a read of one line
     - A read ordered after the write gets its data, from the writeback
       buffer when the posted line is whole, or from memory after the B
       response when it was strobed.
   * - a write and a WriteBack or Evict of one line
     - The home's order decides. A WriteBack ordered after the write finds
       its writer no longer the owner and is dropped. A WritePartial has
       recalled the dirty bytes first and a WriteFull overwrites them, as
       given in :doc:`protocol` (Ordering and races).
   * - one writeback buffer entry
     - Held until its B response and until every read that matched it has
       copied the data.
   * - a flush or an offboarding removal and transactions on the line
     - Ordered in the line's chain as a filter eviction is. Transactions
       that have looked up come first, and those that have not look up
       after the removal has ended.
   * - a maintenance operation and requests on other lines
     - Independent. The operation takes filter pipeline cycles that no
       replay or new request uses, and once it has waited two cycles it
       goes ahead of both, so it ends within a bound while traffic runs.
   * - offboarding of an agent and that agent's requests
     - A request that reaches the REQ port after the ``SHN_OFFBOARD`` write
       is handled by the offboarding rules. For one already in the REQ
       buffer at that time the order is free, and it is handled either way.
   * - offboarding of an agent and snoops for a coarse group bit that
       covers it
     - Free in a slice from its ``SHN_OFFBOARD`` write to its
       ``OFFB_DONE``. The SnpInv to the departing agent may be sent or
       left out, and one that is sent is awaited like any other, as given
       in :doc:`protocol` (Offboarding).
   * - APB and fabric traffic
     - Independent, apart from the effect of the active mask and of a
       running offboarding on later requests and snoops. A change of the
       active mask applies to every snoop sent after the write, also for a
       transaction that looked up before it, and to every request that
       reaches the REQ port after it. For a request already in the REQ
       buffer the order is free.
