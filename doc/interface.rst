Yeppoon-ASU interface specification
===================================

The ASU sits beside one cluster's directory home node and owns the atomics and
synchronization of that home's slice of shared SRAM. Cores send atomics,
sync-object operations and monitor arms on one request channel and receive
every answer, including the wake of a parked request, on one response channel.
The home node and the ASU exchange ownership of lines through the home port.
DMA channels ring object doorbells through an AXI4 subordinate port, and
software configures the block through APB4.

This document describes what is seen at the ports and registers. It is the
reference for the testbench and the reference model. Types and encodings are
defined once in ``rtl/asu_pkg.sv`` and repeated here by name and value.

Clock, reset and parameters
---------------------------

The whole block runs on ``clk_i`` (533 MHz target). ``rst_ni`` is an
active-low asynchronous reset. It is synchronized inside the block, so the
internal reset is released two clock edges after ``rst_ni`` rises.

=================  ======  =============  ==========================================
Parameter          Full    Reduced        Meaning
=================  ======  =============  ==========================================
NumTrackers        32      32             atomic requests in flight
NumOwnedLines      8       8              lines held at once
NumObjects         256     64             sync objects (credit, flag, barrier, ring)
NumWaiters         64      64             waiter pool entries
NumMonitors        32      8              exact wait-on-address monitors
FilterBits         1024    1024           overflow filter bits
NumSources         32      32             request sources (5-bit source field)
NumClusters        4       4              clusters on the cluster link (2-bit cluster id)
NumCombined        16      16             objects that can be combined across clusters
=================  ======  =============  ==========================================

Lines are 64 bytes and words 8 bytes. A line address is ``addr[39:6]`` and
the word index within the line is ``addr[5:3]``. Data is little-endian.

Ports
-----

Every channel except APB is a valid/ready channel. A transfer happens in a
cycle where valid and ready are both high. A sender holds valid and the
payload stable until the transfer. The payload types are packed structs of
``asu_pkg``.

A payload has no meaning while its valid is low. The block then drives
whatever its output registers hold, which is X in simulation until the first
transfer after reset. The AXI R channel is the exception: RRESP is OKAY and
RLAST is 0 while RVALID is low.

=====================  =====  ===============  ======================================
Port                   Dir    Type             Content
=====================  =====  ===============  ======================================
core_req_*             in     core_req_t       core request beats
core_rsp_*             out    core_rsp_t       responses and wakes
home_req_*             out    home_req_t       ACQUIRE and READ
home_rel_*             out    home_rel_t       RELEASE and RECALL_ACK
home_rsp_*             in     home_rsp_t       GRANT, READ_DATA and RECALL, one ordered channel
home_notice_*          in     home_notice_t    NOTICE, one per grant and write in the slice
axi_aw/w/b/ar/r_*      mixed  axi_*_t          AXI4 doorbell subordinate, 64-bit data, 4-bit ID
apb_i, apb_o           mixed  apb_req_t/rsp_t  APB4 configuration, 12-bit address
irq_error_o            out    logic            error interrupt, level
irq_threshold_o        out    logic [3:0]      threshold interrupts, one level per domain
cluster_id_i           in     cluster_id_t     this instance's cluster number, a static strap
link_out_*             out    link_msg_t       combined-barrier messages to the cluster link
link_in_*              in     link_msg_t       combined-barrier messages from the cluster link
=====================  =====  ===============  ======================================

Core request channel
--------------------

A request beat (``core_req_t``) carries an opcode, a size, a 40-bit address,
64-bit data, an 8-bit argument, a 5-bit source and a 6-bit tag. Every request
is answered by exactly one response (``core_rsp_t``) with the request's
source and tag, 64-bit data and a status. A 64-bit compare-and-swap is one
request made of two beats.

A source must not reuse a tag until the response to its earlier request with
that tag has been transferred. A parked TAKE, an armed monitor and a first
CAS beat that waits for its partner all keep their tag open. The block does
not check this, and two open requests with one source and tag would get two
responses that the core cannot tell apart.

Sizes are ``SIZE_32`` (0) and ``SIZE_64`` (1).

Opcodes
~~~~~~~

=====  ===============  ======  ==================================================
Code   Opcode           Window  Operation
=====  ===============  ======  ==================================================
0x00   OP_AMO_SWAP      memory  write data, return old value
0x01   OP_AMO_ADD       memory  add data
0x02   OP_AMO_XOR       memory  bitwise xor
0x03   OP_AMO_AND       memory  bitwise and
0x04   OP_AMO_OR        memory  bitwise or
0x05   OP_AMO_MIN       memory  signed minimum
0x06   OP_AMO_MAX       memory  signed maximum
0x07   OP_AMO_MINU      memory  unsigned minimum
0x08   OP_AMO_MAXU      memory  unsigned maximum
0x09   OP_CAS           memory  compare-and-swap (32-bit, or first beat of 64-bit)
0x0A   OP_CAS_NEW       memory  second beat of a 64-bit compare-and-swap
0x0B   OP_ARM           memory  monitor arm (wait on address)
0x10   OP_OBJ_POST      object  post credits
0x11   OP_OBJ_TAKE      object  blocking take of credits
0x12   OP_OBJ_TRY_TAKE  object  non-blocking take
0x13   OP_OBJ_SET       object  set a flag
0x14   OP_OBJ_CLEAR     object  clear a flag
0x15   OP_OBJ_WAIT      object  wait until a flag is set
0x16   OP_OBJ_ARRIVE    object  arrive at a barrier
0x17   OP_OBJ_READ      object  read the object state
=====  ===============  ======  ==================================================

Every other opcode value is answered ERROR.

Statuses
~~~~~~~~

=====  ==========  ========================================================
Code   Status      Meaning
=====  ==========  ========================================================
0      ST_OK       done; data as given for the operation
1      ST_FAIL     a try-take found too few credits, or a non-empty queue
2      ST_RETRY    no resource now (source quota, waiter pool, monitors); nothing was done
3      ST_TIMEOUT  a monitor arm timed out
4      ST_ERROR    the request was refused or failed; nothing was done
=====  ==========  ========================================================

RETRY and ERROR responses carry data 0.

Address decode
~~~~~~~~~~~~~~

Two windows are programmed through APB. The object window is checked first:
it is hit when ``addr[39:11] == OBJ_BASE[39:11]``. The object at index ``i``
is at ``OBJ_BASE + 8 * i``, so the object index is ``addr[10:3]``. The
reduced instance with 64 objects keeps the 2 KiB window and answers an index of
64 or more with ERROR (``ERR_OBJ_OFF``). Otherwise the memory window is hit when
``((addr ^ MEM_BASE) & MEM_MASK) == 0``. After reset the memory window holds
every address, and the object window is the top 2 KiB of the address space.

A request is checked in this order, and the first failing check decides its
error code (``err_code_e``), which is logged:

1. The opcode is not in the table: ``ERR_OPCODE``.
2. The address hits neither window: ``ERR_ADDR``.
3. An object opcode in the memory window, or a memory opcode in the object
   window: ``ERR_WINDOW``.
4. A 32-bit operation with ``addr[1:0] != 0``, a 64-bit operation with
   ``addr[2:0] != 0``, or an object operation that is not ``SIZE_64``:
   ``ERR_ALIGN``.
5. A broken 64-bit compare-and-swap pair (below): ``ERR_CAS_BEAT``.

A request that passes these checks is then checked against its source's
quota (below). A 64-bit CAS is checked once, when its two beats join, so a
pair at quota gets one RETRY.

Memory atomics
~~~~~~~~~~~~~~

An atomic operates on the aligned 32- or 64-bit location at ``addr``. A
32-bit location with ``addr[2] == 1`` is the upper half of its 8-byte word.
The ALU semantics are those of the RISC-V A extension and Zacas: the location
is read, the new value is computed from the old value and ``data`` (the low
32 bits of ``data`` for a 32-bit operation), written back, and the old value
is returned. A 32-bit old value is returned sign-extended to 64 bits, for
every opcode. The other half of the word is never changed by a 32-bit
operation.

Compare-and-swap writes the new value only when the old value equals the
compare value, and always returns the old value, so software sees the outcome
by comparing the two. The status is OK either way.

* A 32-bit CAS is one beat with ``data[31:0]`` = compare value and
  ``data[63:32]`` = new value.
* A 64-bit CAS is an ``OP_CAS`` beat with ``SIZE_64`` and ``data`` = compare
  value, followed in the very next transfer on the channel by an
  ``OP_CAS_NEW`` beat with the same address, size, source and tag and
  ``data`` = new value. It gets one response.
* The second beat joins the first only with the same address, size, source
  and tag. A first beat waits for its partner as long as it takes.
* The checks of the decode list apply to the pair as a whole, with the first
  beat's opcode, address and size, once both beats have arrived. A pair that
  fails a check gets one ERROR with that check's code, and nothing else.
* If the transfer after a first beat is anything else, the first beat is
  answered ERROR and the other beat is then handled on its own. The code is
  the first failing check of the first beat, or ``ERR_CAS_BEAT`` when it
  passed them. An ``OP_CAS_NEW`` beat that does not follow a first beat is answered
  ERROR with the code of its first failing check, which is ``ERR_CAS_BEAT``
  when it passes the others.

Atomics and monitor arms to one line complete in their arrival order at the
request port. The response of each atomic therefore returns the value left by
the previous operation on that location in arrival order, unless a write by a
caching core took place between them at the home (see the home port). No
ordering holds between different lines. aq and rl ordering stays in the core.

The block issues one atomic or arm per cycle, picked round robin over its 32
tracker entries rather than over lines. A request whose earlier requests to
its line have all issued, whose word is held and ready and which has a
response place is issued within 31 cycles of waiting, one for each other
entry. This holds however few lines compete, so a line with a steady stream
of requests to one word issues them at most 33 cycles apart (two cycles of
hand-over to the next request plus the 31).

Source quota
~~~~~~~~~~~~

Each source may have at most ``QUOTA`` memory requests in the block. A request
counts from its acceptance until its response has been transferred on the
response channel (an arm until it is armed). Requests answered RETRY or ERROR
at decode never count. A memory request from a source that already has
``QUOTA`` or more requests counted is answered RETRY and has no effect.

The count is exact at the clock edge that accepts the request. For a request
accepted at edge E it covers the source's earlier requests accepted before E
whose responses were not transferred at or before E. This holds whenever the
request is decoded in the cycle after it is accepted, which is always the
case unless the request channel is stalled by a full tracker or a full
operand table (eight arms and 64-bit CAS in flight, whose second values the
tracker keeps). A request that waits in ingress is checked with the count of
its decode cycle. RETRY is not logged. The core is expected to send it again
later.
Object operations do not count against the quota.

Monitor arms
~~~~~~~~~~~~

An arm (``OP_ARM``) carries an address, a size, the expected value in
``data`` and a timeout in ``arg``, counted in ticks of the TICK_DIV divider
(0 means no timeout). The arm is ordered with the atomics to its line. It
first compares the current value at the address with the expected value.

* If they differ, or if a write notice for the line arrived while the value
  was being read, the arm is answered OK at once with the current value
  (sign-extended for 32 bits).
* Otherwise it is armed and answered later: OK with data 0 on the next write
  notice for its line, or TIMEOUT with data 0 when its timeout expires. The
  timeout fires after between ``arg - 1`` and ``arg`` ticks. To be exact, an
  arm that becomes armed in cycle R expires at the ``arg``-th tick after
  cycle R (a tick in cycle R itself does not count), and its TIMEOUT is ready
  from the next cycle. When a notice for its line arrives in the two cycles
  before that tick or in its cycle, either answer may come, and exactly one
  does.
* If every exact monitor is busy and the source's overflow slot is busy too,
  the arm is answered RETRY.

A write notice is any NOTICE from the home for the line, or a write-back of
an atomic on the line by the ASU itself. Spurious wakes are allowed (a wake
with no change of the value, or an overflow wake caused by another line with
the same filter hash). A lost wake is never allowed: every armed monitor
whose line is written is woken.

An arm that finds every one of the ``NumMonitors`` exact monitors busy takes
its source's overflow slot. The slot keeps a 10-bit hash of the line instead
of the line, and sets that bit of the 1,024-bit filter. The hash folds the
34-bit line address ``addr[39:6]`` into 10-bit pieces with XOR, so bit k of
the hash is the XOR of line bits k, k + 10, k + 20 and, for k below 4,
k + 30. A write notice to any line with the same hash wakes every overflow
arm that has it, and an overflow arm that is still reading its value is then
answered at once as for a notice to its own line. For example, the lines of
addresses ``0x00_0048_D140`` and ``0x00_0000_C340`` (lines ``0x12345`` and
``0x0030D``) both hash to ``0x30D``, so a store to one wakes overflow arms
on both. A notice reaches every overflow arm that has its hash when the
filter bit is cleared. An arm that takes its slot in the cycle of the clear
sets the bit again, so the next notice on the hash reaches it. It reads its
value only after that, so it sees the write that the clearing notice stood
for. Exact monitors compare the whole line.

Sync objects
~~~~~~~~~~~~

Each object has a mode (``obj_mode_e``: off 0, credit 1, flag 2, barrier 3,
ring 4), a generation bit, a 32-bit count, a 32-bit limit, a 32-bit interrupt
threshold and a FIFO list of parked waiters. Ring objects are credit objects
that hand out slot indices with their grants (see Ring objects below). Software configures objects through the
APB object window. Cores operate on an object with object opcodes at its
address, with ``data[31:0]`` as the amount where one is used. DMA channels
ring it through the doorbell port.

In flag mode the count is the flag (0 clear, 1 set). In barrier mode the
count is the number of arrivals in the current generation and the limit is
the number of arrivals that releases it. Objects 0 to 15 can also be combined
with the same object in other clusters, which changes what an arrival does
(see Combined barriers).

=================  ==========================================  ===================  ================================
Operation          Credit                                      Flag                 Barrier
=================  ==========================================  ===================  ================================
POST               count += amount; ERROR if count + amount    ERROR                ERROR
                   would pass the limit
TRY_TAKE           take amount; FAIL if count < amount or      ERROR                ERROR
                   waiters are parked
TAKE               take amount, or park (below); ERROR if      ERROR                ERROR
                   amount is 0 or above the limit
SET, CLEAR         ERROR                                       count = 1 (SET) or   ERROR
                                                               0; SET wakes every
                                                               waiter
WAIT               ERROR                                       OK at once if set,   ERROR
                                                               else park
ARRIVE             ERROR                                       ERROR                count += 1; on reaching the limit
                                                                                    wake every waiter, count = 0,
                                                                                    flip generation; a core arrival
                                                                                    that does not release parks
READ               OK                                          OK                   OK
=================  ==========================================  ===================  ================================

Any operation on an off object is answered ERROR (``ERR_OBJ_OFF``). An
operation not allowed in the mode is answered ERROR (``ERR_OBJ_MODE``). A post
past the limit is ERROR (``ERR_OBJ_LIMIT``), and a take of 0 or above the limit
is ERROR (``ERR_OBJ_AMOUNT``). An ERROR leaves the object unchanged.

Response data:

* POST, TRY_TAKE, and a TAKE granted at once return the count before the
  operation. A FAIL returns the count.
* SET and CLEAR return the flag before the operation. WAIT answered at once
  returns 1.
* ARRIVE returns the generation of the phase it joined in ``data[0]``, both
  for the arrival that releases the barrier and for the parked arrivals it
  wakes.
* A wake of a parked TAKE or WAIT returns data 0.
* TRY_TAKE has no amount check: an amount of 0 takes nothing and answers OK,
  and an amount above the limit answers FAIL.
* A READ of an off object is answered ERROR like any other operation on it.
* READ returns ``count`` in ``data[31:0]``, the generation in ``data[32]``,
  mode bits 1 and 0 in ``data[34:33]``, 1 in ``data[35]`` when waiters are
  parked, 1 in ``data[36]`` when the object is a held combined barrier, mode
  bit 2 in ``data[37]`` and a ring's head index in ``data[63:48]``. The
  other bits are 0, so credit, flag and barrier objects read as they did
  before ring mode existed.

Waiters of one object are served first in, first out, and the OK wakes of one
object leave in list order. The ERROR wakes of a flush (reconfiguration or
uncorrectable error) leave in any order. When an object has a
parked waiter, a new TAKE parks behind it and a TRY_TAKE answers FAIL,
whatever the count, so a large take at the head is never passed. A post lets
the head take its amount when the count allows it, then the next, until the
head's amount is more than the count. The engine grants the first waiter in
the post's own pass and each further one in a continuation pass, an engine
operation of its own. A post to a credit object, or a continuation pass, is
followed by a further pass whenever two or more waiters were parked and the
count plus the amount posted covered the head's amount, even when the post
failed past the limit. The sum is exact and does not wrap at 32 bits. A post
refused for the object's mode or for its domain runs no pass.
Such a pass finds nothing to do when the count is short by then. This is seen
only through ECC_INJECT, whose uncorrectable record the pass reads first. A post and
the wakes it causes are one operation for the object: no other operation on
that object sees a state between them. A SET or a barrier release wakes every parked waiter of the
object. Arrivals of the next generation join an empty list while the old
generation's waiters are still being answered.

A request that must park while the 64-entry waiter pool is full is answered
RETRY and has no effect (a barrier arrival answered RETRY is not counted).
Parked requests take no tracker entry and do not count against the quota.

When the count passes the threshold upward (count before the operation below
the threshold, count after its increase at or above it), the object's
THRESH_PEND bit is set. Only POST, SET and ARRIVE, from a core or a doorbell,
increase a count, and the increase is taken before any take that the post
frees and before a barrier release clears the count. A threshold of 0 never
fires.

After reset the engine writes every object record as off with an empty list
before it accepts any object operation. STATUS.INIT_BUSY is high during this
sweep (two cycles per object). Core object operations that pass the decode
checks are answered RETRY, the doorbell port accepts nothing, and an APB
OBJ_CMD write waits until the sweep ends. A decode error, such as an index of
``NumObjects`` or more, is still answered ERROR during the sweep.

The object engine serves the doorbell port and continuation passes ahead of
core and APB operations, but never for more than four operations in a row
while a core or APB operation waits. It then serves one core or APB
operation, alternating between the two. Operations owed by the cluster link
(see Combined barriers) are served ahead of all of these. There is at most
one per combined barrier and generation, so they cannot hold the others off.

A core object operation or an OBJ_CMD that waits at the engine while the
engine can take it therefore has at most four doorbell or continuation
operations granted ahead of it, or nine (four, the other kind and four more)
when a core operation and an OBJ_CMD wait together. The engine grants one
operation every two cycles, so the waiting operation is taken at most 9
cycles later than on an idle engine, or 19 cycles later when both kinds
wait, plus two cycles for each operation owed to the cluster link. A doorbell
flood therefore slows the core operations of every domain but never stops
them. The engine can take an operation when its object owes no continuation
pass and the engine has room for its answer, and the bound does not count
cycles spent waiting for those.

Reconfiguring an object (OBJ_CMD WRITE) replaces its record with the
written mode, count, limit and threshold, generation 0 and an empty list, and
answers every parked waiter of the object with ERROR. The command is logged
once with ``ERR_RECONFIG`` (source and tag 0) when it found waiters parked.

An uncorrectable error in a record read (see Record protection) fails the
operation with ERROR (``ERR_ECC``, logged with the operation's source and
tag, 0 for a doorbell beat, a command, a scrub, a link operation or a
continuation pass), turns
the object off and answers its parked waiters with ERROR. A continuation pass
is the engine's own work on the waiters a post has freed, so when it meets an
uncorrectable error the post has been answered already and only the waiters
not yet granted get ERROR. A doorbell beat that meets it fails as any failed
beat, so its burst answers SLVERR, but it is logged once with ``ERR_ECC`` and
not with ``ERR_DOORBELL``. An OBJ_CMD READ loads the off state (every field 0
except OBJ_MODE.DOMAIN, which keeps the domain as stored). An OBJ_CMD WRITE
does not depend on the old record and replaces it without an error. Outside
an uncorrectable error an OBJ_CMD READ loads the record as it stands, so an
off object written with a count or threshold reads them back, and after the
sweep every field is 0.

Every object operation writes its record back, a READ or a refused operation
too, so ECC_INJECT corrupts the record of the next operation of any kind
that reaches the engine after the write that armed it, a scrub included. The
sweep after reset does not consume it.

Ring objects
~~~~~~~~~~~~

A ring object serves a ring buffer of S slots that producers fill and
consumers drain, for example a DMA channel writing chirp samples and the
cores that process them. It counts filled slots as a credit object counts
credits, and every grant also tells the consumer which slots it owns, so no
second atomic on a shared head pointer is needed.

A ring has a size S (1 to 65,535, the limit of the object), a count of filled
slots (0 to S) and a head, the index of the oldest filled slot (0 to S - 1).
The tail, the index of the first free slot, is (head + count) mod S. It
follows from the other two and is never stored. The generation of a ring is
always 0.

A ring acts as a credit object in every respect below, and the rules of Sync
objects for credit objects hold for it: parking, first-in first-out service,
a fresh TAKE behind parked takes, TRY_TAKE failing while a waiter is parked,
the post's pass and its continuation passes, the threshold and the pool-full
RETRY.

==================  =======================================================
Operation           Ring
==================  =======================================================
POST n              count += n, filling the n slots from the tail. ERROR
                    (``ERR_OBJ_LIMIT``) when count + n > S, and nothing
                    changes.
TAKE n              the n slots from head are taken, head = (head + n) mod
                    S and count -= n, or the TAKE parks. ERROR
                    (``ERR_OBJ_AMOUNT``) when n is 0 or above S.
TRY_TAKE n          as TAKE when granted at once, FAIL when count < n or a
                    waiter is parked. No amount check: n = 0 takes nothing
                    and answers OK, and n above S answers FAIL.
SET, CLEAR, WAIT,   ERROR (``ERR_OBJ_MODE``)
ARRIVE
READ                OK, the state (layout above)
==================  =======================================================

Every OK or FAIL answer of POST, TAKE and TRY_TAKE carries the count before
the operation in ``data[31:0]`` and a slot index in ``data[63:48]``. For POST
it is the tail before the post, the first slot the post fills. For TAKE and
TRY_TAKE it is the head before the operation, the first slot granted, or the
slot the take would have started at when it fails. ``data[47:32]`` is 0. A
parked TAKE is woken with OK, ``data[31:0]`` = 0 and its own first slot index
in ``data[63:48]``. A take of n owns the n slots from that index, wrapping
from S - 1 to 0.

A post grants parked takes in list order, the head waiter in the post's own
pass and each further one in a continuation pass. Each grant takes the slots
from the head of the moment and moves head on by the waiter's amount, so the
slots handed out by one post are contiguous and in list order. For example,
on a ring of 4 slots, empty with head 0, a TAKE of 3 parks (W1). A POST of 2
(answered with count 0 and slot 0) does not cover W1. A fresh TAKE of 1 (W2)
parks behind W1, whatever the count. A second POST of 2 (answered with count
2 and slot 2) brings the count to 4. W1 is woken with slot 0 in the post's
own pass, owning slots 0 to 2, and head becomes 3. W2 is woken with slot 3 in
the continuation pass, and the ring is left empty with head 0. Had the second
post been of 1, W1 would have been woken alone and W2 would wait for the next
post.

A doorbell write on a ring posts ``wdata[31:0]`` slots, as on a credit
object, and fails (SLVERR, ``ERR_DOORBELL``) where a core POST would get
ERROR. A doorbell read returns the READ layout.

A ring is written through OBJ_CMD WRITE with OBJ_MODE = 4, OBJ_LIMIT = S,
OBJ_COUNT = count and OBJ_RING.HEAD = head (see Configuration registers), and
OBJ_CMD READ loads count, size, head and tail back. A READ and a write-back of
the same values therefore keep the ring where it was, for example to change
its threshold between laps. The write flushes parked takes with ERROR as for
any object, and so does a write that changes a ring to another mode or
another mode to a ring. An uncorrectable error on a ring turns it off and answers its
parked takes with ERROR, as for a credit object.

Record protection
~~~~~~~~~~~~~~~~~

Each object record is one 128-bit word of the engine's SRAM and carries a
SECDED code, so a single flipped bit is corrected and the operation completes
as if it had not happened. Only two flipped bits (or a pattern that names no
bit) fail the operation. The word holds the 116 data bits of the record, 8
check bits and 4 unused bits:

==========  ===========  ==========================================================
Word bits   Field        Meaning
==========  ===========  ==========================================================
127:124     unused       written 0, never checked
123:116     check        check bits 7 to 0 of the code
115:114     domain       software domain
113         held         held combined barrier
112:110     mode         ``obj_mode_e``
109         generation   barrier generation
108         list_valid   the waiter list is not empty
107:102     head         first waiter of the list
101:96      tail         last waiter of the list
95:64       count        count (a ring's filled slots)
63:32       limit        limit (a ring's size in bits 15:0 and head in 31:16)
31:0        threshold    interrupt threshold
==========  ===========  ==========================================================

The code is a Hsiao code with 8 check bits over the 116 data bits, so the 124
bits of data and check bits form the codeword. Check bit j is the XOR of the
data bits whose column in the check matrix has bit j set. Every data column
has an odd weight of 3, 5 or 7 and no two are equal, and the column of check bit j
has bit j alone set. The matrix is given in Check matrix below. An all-zero
word is a codeword, so the records that the sweep writes after reset are
valid.

When the engine reads a record it computes the syndrome, the XOR of the
stored check bits and the check bits of the stored data. The syndrome
decides the outcome:

=============================================  =================================================
Syndrome                                       Outcome
=============================================  =================================================
zero                                           no error
equal to the column of a data bit              that data bit is flipped, corrected
one bit set                                    that check bit is flipped, corrected
any other value (an even weight, or an odd     uncorrectable
weight that matches no column)
=============================================  =================================================

So one flipped codeword bit is always corrected, two are always
uncorrectable, and a flip of an unused bit is no error at all.

A corrected error is not an error of the operation. The operation sees the
corrected record and completes exactly as it would without the error (same
response, data, status, object state and wakes), writes the record back
with fresh check bits, and so clears the error from the SRAM. It takes one
cycle more in the engine, and every operation granted after it is delayed by
that cycle. The correction increments ECC_COUNT, writes the object's index to
ECC_LAST and sets IRQ_STATUS.CORRECTED. It enters neither the error log nor
ERR_COUNT.

Every operation is checked: core operations, doorbell beats, continuation
passes, operations owed to the cluster link, OBJ_CMD READ and WRITE and the
scrub (below). The domain compare, the mode checks and every other check of
the operation see the corrected record. For example, when a domain bit of an
object of domain 1 is flipped, an operation of domain 1 is corrected and
completes without a domain error, and an operation of domain 2 is corrected
and then refused with a domain error as usual.

An uncorrectable error takes the path described in Sync objects: ERROR with
``ERR_ECC``, the object off, its waiters and a kept completer answered with
ERROR, and a combined barrier aborted. The record written off keeps the
domain bits as they were stored, a flipped bit included, and the manager
assigns the object again. An OBJ_CMD WRITE that meets an uncorrectable record
replaces it without an error and clears the object's THRESH_PEND bit, because
the domain that bit belonged to is not known.

An operation that follows another on the same object back to back takes the
record from the engine's write stage instead of the SRAM. That record is
newer than the SRAM word and is never checked or held, so it costs no cycle.
When it carries an armed injection (below), the operation is classified as
it would be if the word had been read from the SRAM: a flip of a single
codeword bit is a correction with the same count, ECC_LAST and status bit,
two flipped codeword bits are an uncorrectable error that keeps the stored
domain bits with the flips applied, and flips of unused bits are nothing. The
result, count and status are the same on both paths, and only the extra
cycle differs.

Injection
^^^^^^^^^

ECC_INJECT arms a flip of one or two bits of the next record word the engine
writes, for an operation of any kind, a scrub included. ARM clears after that
write, and the sweep after reset does not consume it. The bits flipped are:

==============  ==============  ===================================================
USE_A           USE_B           Bits flipped
==============  ==============  ===================================================
0               0               check bits 0 and 1 (word bits 116 and 117)
1               0               word bit BIT_A
0               1               word bit BIT_B
1               1               word bits BIT_A and BIT_B, none when they are equal
==============  ==============  ===================================================

At the reset value ARM alone gives an uncorrectable error, exactly where a
parity error appeared before ECC, so software and tests written for parity
see the same outcome. BIT_A and BIT_B address any bit of the word, so a
single error can be placed on every codeword bit and on the unused bits.
Software changes USE_A, USE_B, BIT_A and BIT_B only while ARM is 0 or in
the write that sets ARM. A write to ECC_INJECT in the cycle in which ARM
clears takes precedence over the clear, whatever bytes it enables, so ARM
stays set unless the write clears it. The outcome is decided when the flipped word is read:

=============================================  ===============
Flipped bits                                   Outcome
=============================================  ===============
none, unused bits only, or one bit twice       no error
one codeword bit (word bits 123:0)             corrected
two distinct codeword bits                     uncorrectable
=============================================  ===============

Reporting
^^^^^^^^^

ECC_COUNT counts corrections and saturates at 0xFFFF. A write with any byte
enabled clears it, and a correction in the cycle of the clearing write is
counted after the clear, so the count then reads 1. ECC_LAST holds the index
of the object of the last correction. IRQ_STATUS.CORRECTED is set by every
correction and cleared by writing 1. A correction in the cycle of that write
leaves it set. With IRQ_ENABLE.CORRECTED set it drives ``irq_error_o`` beside
ERROR and DOMAIN. At the reset values nothing of this is visible, because the
enable is 0 and a parity-style injection is uncorrectable.

Patrol scrub
^^^^^^^^^^^^

A record that no operation touches can collect a second flip and become
uncorrectable. The patrol scrub reads every object in turn to correct single
errors before that happens. It is off at reset. With SCRUB.ENABLE set, a scrub
falls due at every INTERVAL-th monitor tick (the tick of TICK_DIV, so the
scrub stops while TICK_DIV is 0). A due scrub becomes pending (SCRUB.PENDING)
for the object SCRUB.NEXT. If a scrub is still pending when the next one falls
due, the later one is dropped and NEXT skips no object. A write to SCRUB
with any byte enabled restarts the count of ticks, and a tick in the cycle of that write is not
counted. Ticks are counted only while ENABLE is set. A scrub that falls due in
the cycle in which the engine takes the pending one becomes pending itself.
Clearing ENABLE makes no new scrub, and a scrub already pending is still
done.

A pending scrub is issued to the engine through the same command port as
OBJ_CMD, as soon as no OBJ_CMD is being issued or waiting for the engine to
finish it. When the engine takes the scrub, PENDING clears and NEXT moves to
the next object, from ``NumObjects`` - 1 back to 0. The scrub reads the
record, corrects and counts a single error and writes the word back. An
uncorrectable record takes the uncorrectable path and is logged with
``ERR_ECC``, source and tag 0 and the object's address, as a command would
be. The scrub makes no mode, limit or domain check, answers nobody and
changes nothing else, so scrubbing an off object or another domain's object
logs nothing. It meets the same rules as any operation on its object: it
waits while its object owes a continuation pass, and it takes the record from
the write stage when it follows an operation on that object back to back.

Because it uses the command port, a scrub has the OBJ_CMD's place in the
engine's arbitration and the same wait bound (Sync objects): it is taken at
most 9 cycles later than on an idle engine, or 19 when a core operation waits
too, plus 2 cycles for each operation owed to the cluster link. A doorbell
flood therefore cannot stop the scrub. An OBJ_CMD issued while a scrub is on
the port waits until the engine has finished that scrub, and then its own
bound applies. When a scrub finishes with an OBJ_CMD and a new scrub both
waiting, the OBJ_CMD goes first, so an OBJ_CMD waits behind at most one
scrub, and APB sees that wait as PREADY held low. An operation that meets a
corrected error adds its extra cycle to the wait of every operation behind
it, and the bounds above do not count that cycle.

With ENABLE set, INTERVAL N and a tick every T cycles, a scrub falls due every
N times T cycles and every object is read once in ``NumObjects`` scrubs, so
a full pass of the 256 objects takes 256 times N times T cycles plus the
waits above. For example, at TICK_DIV 64 and INTERVAL 255 a pass takes about
4.2 million cycles, about 8 ms at 533 MHz.

Check matrix
^^^^^^^^^^^^

.. include:: ecc_matrix.rst

Responses
~~~~~~~~~

The atomics and arms of one line that pass decode are answered in their
arrival order, apart from an arm that waits, whose answer is its wake. The
OK wakes of the waiters of one object leave in list order. Nothing else is
ordered. In particular the answer to an object operation and a wake of the
same object may leave in either order while the response channel is stalled,
even when the operation ran in the engine before the wake's release, because
answers and wakes wait in queues of their own. A refusal decided at decode
(RETRY or ERROR) waits in ingress for a place in its queue and can leave
after answers decided later. For example, with the response channel stalled,
an atomic refused with RETRY for its source's quota can leave after the OK of
an atomic that the same source sent to another line three cycles later. The
block holds reserved space for every response it has committed to, so a
stalled response channel never loses one. It backs up into the request
channel and the doorbell port instead.

The response channel never depends on the request channel: a core must be
able to take responses while its requests are not accepted.

Home port
---------

The ASU acts toward the home as a caching agent that holds lines exclusively
in ``NumOwnedLines`` slots (see Ownership in the ASU for how many the home can
see granted). It stores only one 8-byte word of each line it holds. The rest
of the line stays at the home, and the home must merge the returned word into
the line.

Messages
~~~~~~~~

==============  =============  =============================================
Message         Channel        Fields
==============  =============  =============================================
ACQUIRE         home_req       line, word, id (slot index 0 to 7)
READ            home_req       line, word, id (tracker entry 0 to 31)
RELEASE         home_rel       line, word, has_data = 1, data (the held word)
RECALL_ACK      home_rel       line, word, has_data, data
GRANT           home_rsp       id of the ACQUIRE, data = current value of the word
READ_DATA       home_rsp       id of the READ, data = current value of the word
RECALL          home_rsp       line
NOTICE          home_notice    line
==============  =============  =============================================

Rules
~~~~~

* The home answers ACQUIRE with GRANT only after it has invalidated or
  recalled every other copy of the line, and it sends a NOTICE for the grant.
* READ returns the current word without giving the ASU ownership and sends no
  notice. Before answering, the home downgrades any writable copy to shared,
  so the next store by a core needs a grant and raises a notice. The ASU sends
  READ only for a line it does not hold.
* GRANT, READ_DATA and RECALL share one ordered channel, so a RECALL never
  overtakes the GRANT it follows.
* A RECALL for a line that the ASU does not hold, or holds only as acquiring,
  is stale: it crossed a RELEASE. The ASU answers it with RECALL_ACK with
  ``has_data = 0``. The home treats a RELEASE of a line it is recalling as the
  recall's data, and the RECALL_ACK without data that follows closes the
  recall.
* Every GRANT lets the operation that asked for it complete before a RECALL
  of that line is honoured. The ASU then stops further operations on the line,
  waits for the last write-back and answers with RECALL_ACK with
  ``has_data = 1`` and the final word. A RECALL therefore may wait for one
  operation, and that operation never waits on the core response channel,
  because its response space was reserved before the ACQUIRE.
* The home must accept the release channel without waiting on the request
  channel, and it applies an accepted RELEASE before any later request for
  the same line. The ASU sends no request for a line whose RELEASE has not
  yet been accepted.
* The ASU never stalls the response channel or the notice channel outside
  reset: ``home_rsp_ready_o`` and ``home_notice_ready_o`` are high in every
  cycle after reset. A notice is never dropped.

Rules settled by the protocol model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The home port was model-checked with rumur before the home agent was
trusted (``make model``, see ``dv/model/README.rst``). The models forced
these rules, which both sides must keep.

* The home sends a NOTICE for every grant of write permission, to a core or
  to the ASU, no later than the grant itself. A read grant to a core and a
  READ raise none. Notices may be merged but never dropped.
* The home sends at most one RECALL for a line until it receives that
  recall's RECALL_ACK, and it recalls only lines it has granted to the ASU
  and not yet received back. Every RECALL gets exactly one RECALL_ACK. The
  home keeps the recall open until the ack arrives, even after it has
  accepted a RELEASE of the line. The ASU queues up to
  ``NumOwnedLines + 5`` (13) stale acks, one for every line the home can see
  granted (Ownership in the ASU), which covers every recall such a home can
  have open.
* The home expects a RECALL_ACK without data exactly when it accepted a
  RELEASE of the line in or after the cycle in which it sent the RECALL. A
  RECALL that reaches a slot in the cycle the ASU gives the slot up (a
  RELEASE for an eviction, forced release or word switch) is stale too.
* RELEASE and RECALL_ACK share one channel and are taken in the order sent,
  so an ack is never taken ahead of an earlier RELEASE of the same line. The
  home accepts the release channel in every state, also while it has a recall
  open for the line and while the request channel is stalled.
* The ASU sends no ACQUIRE or READ for a line while a RELEASE or a
  RECALL_ACK with data for that line waits on the release channel. The
  request goes out in the cycle after that handshake at the earliest.
* A word switch waits until no operation on the slot is in flight, then
  sends RELEASE with the written-back word, then ACQUIRE for the new word.
* An arm's compare-read on an owned word changes nothing and raises no
  notice. An arm whose word is not the one held releases the line first and
  reads the word through READ. The monitor is pending before READ leaves, so
  a notice that reaches the ASU ahead of READ_DATA marks it hit.
* For any one line, at most one GRANT or READ_DATA and one RECALL are on the
  response channel, and at most one RELEASE and one RECALL_ACK on the release
  channel.

Ownership in the ASU
~~~~~~~~~~~~~~~~~~~~

A line stays held after use until it is recalled, evicted or flushed. The
ASU evicts the least recently used idle line when it needs a place, sending
RELEASE. An atomic on another word of a held line releases the line with its
word and acquires it again for the new word. A flush (CTRL.FLUSH) releases
every held line. None of these orders is visible to the cores, apart from the
home's serial order of core stores and ASU epochs.

A line counts against ``NumOwnedLines`` until its RELEASE or RECALL_ACK with
data is queued. The release queue has four entries ahead of the release
channel's output register, so the home can see up to ``NumOwnedLines + 5``
(13) lines granted to the ASU and not yet given back. An ACQUIRE can reuse the
id of a slot whose RELEASE the home has not yet accepted. For example, with
eight lines held and the release channel held low, four evictions each queue
a RELEASE and send an ACQUIRE with the evicted line's slot id, and once these
are granted the home has 12 lines out to the ASU. A fifth eviction fills the
queue and makes 13.

The serial order of one word is therefore: the atomics of one ownership epoch
of the ASU (from a GRANT to the RELEASE or RECALL_ACK with data) apply in
arrival order to the value carried by the GRANT, and the data returned at the
end of the epoch is the value after the last of them. Core stores at the home
fall between epochs.

Doorbell port
-------------

The doorbell port is an AXI4 subordinate with 64-bit data and 4-bit IDs,
shared by the DMA channels. Addresses are the same 40-bit physical addresses
as on the request channel, and only the object window is mapped.

Each write beat is one doorbell on the object at the beat's address
(``addr[10:3]``). It acts by mode:

=======  ================================================================
Mode     Doorbell write
=======  ================================================================
credit   post ``wdata[31:0]`` credits, wakes parked takes as a core post does
flag     set when ``wdata[0]`` is 1, clear when 0
barrier  arrive; a doorbell arrival never parks
ring     post ``wdata[31:0]`` filled slots, wakes parked takes as a core
         post does
off      beat fails
=======  ================================================================

A beat applies when ``wstrb[3:0]`` is all ones. A beat with ``wstrb[3:0]``
all zero is ignored and does not fail, unless it points at an index of
``NumObjects`` or more or past the window's end (below), which fails it
whatever its strobes. Any other strobe on the low word fails
the beat. A beat also fails for every case in which the same core operation
would be answered ERROR, and for an object index of ``NumObjects`` or more.
A held combined barrier is the exception. It refuses a core arrival but
counts a doorbell below the limit (see Combined barriers). A failed beat is
not applied and is logged (``ERR_DOORBELL``, source and tag 0, the beat's
address, or ``ERR_ECC`` for an uncorrectable error as in Sync objects). The other
beats of the burst still take effect.

Bursts of type INCR advance by the beat size. FIXED bursts repeat the same
object. A 4-byte beat carries its data on the byte lanes of its address, so a
beat with ``addr[2] == 1`` uses lanes 7 to 4. Its ``wstrb[3:0]`` is then 0 and
the beat is ignored, which makes an INCR burst of 4-byte beats ring each object
once with its low word. A read beat of either size returns the whole 64-bit
state on all lanes.

AWSIZE and ARSIZE may be 2 (4 bytes) or 3 (8 bytes). WRAP bursts, and any
other size, apply no beat and answer SLVERR. A burst whose start
address is outside the object window applies no beat and answers DECERR. Each
such refused burst, read or write, is logged once (``ERR_DOORBELL``, its start
address).

The write response is sent after every beat of the burst has been applied or
has failed. It is SLVERR when any beat failed. Several bursts may be
outstanding on any IDs. B responses come in the order of the AW requests, and
R data comes in the order of the AR requests.

A read beat returns the object's state in the format of OP_OBJ_READ with
RRESP OKAY. A read beat fails, with SLVERR and data 0, where a core READ would
get ERROR (an off object, an uncorrectable error) and for an index of ``NumObjects`` or
more. The other beats of the burst are not affected. A refused read burst
returns ``ARLEN + 1`` beats of data 0 with SLVERR (WRAP or a bad size) or
DECERR (outside the window). A burst that is both outside the window and of a
refused type answers DECERR. WLAST and the beat count from AWLEN must agree,
and the port counts beats by AWLEN.

The 2 KiB window starts at a 2 KiB boundary, so with ``OBJ_BASE[11] = 0`` a
legal INCR burst can run past the window's end. Each beat past the end fails
and is logged with its address. No beat wraps to object 0.

Cluster link
------------

The four ASUs of the chip meet at combined barriers (next section) by
exchanging short messages over a cluster link fabric outside the block. Each
ASU has one valid/ready channel to the fabric and one from it, each carrying
one ``link_msg_t`` per transfer. The strap ``cluster_id_i`` gives the ASU its
own cluster number. The four instances must have different numbers, and the
strap must not change while ``rst_ni`` is high.

================  ===  ============  ============================================
Port              Dir  Type          Content
================  ===  ============  ============================================
cluster_id_i      in   cluster_id_t  this instance's cluster number, 0 to 3
link_out_valid_o  out  logic         a message is offered to the fabric
link_out_ready_i  in   logic         the fabric takes it
link_out_o        out  link_msg_t    the message, from one output register
link_in_valid_i   in   logic         the fabric offers a message
link_in_ready_o   out  logic         high in every cycle out of reset
link_in_i         in   link_msg_t    the message
================  ===  ============  ============================================

A message is 15 bits wide. Its fields, from the most significant bit, are:

=====  ===========  ==================================================================
Bits   Field        Content
=====  ===========  ==================================================================
14:13  kind         0 ARRIVE, 1 RELEASE, 2 ABORT (``link_kind_e``), 3 is reserved
12:11  destination  the cluster that acts on the message
10:9   source       the cluster that sent it
8:5    barrier      combined barrier index, which is also the object index
4:1    epoch        the sender's entry epoch when the message was built
0      generation   the generation that completed, 0 in an ABORT
=====  ===========  ==================================================================

=============  ========================================  ================================
Message        Sent by and to                            Generation field
=============  ========================================  ================================
ARRIVE(b, g)   a member that is not the root, to the     the local generation that
               root                                      completed
RELEASE(b, g)  the root, to every other member           the generation that completed
ABORT(b)       a member, to the root                     0, ignored when received
ABORT(b)       the root, to every other member except    0, ignored when received
               the one whose ABORT started the abort
=============  ========================================  ================================

The output follows the rules of every valid/ready channel, so valid stays
high and the message stable until the transfer. The fabric may hold
``link_out_ready_i`` low for as long as it likes. Messages then wait inside
the block as owed bits of the link table, none is lost, and the barriers
concerned wait with them. At most one message leaves per cycle. When several
are owed, the entries of the link table take turns round robin, and an entry
that owes several messages sends to the lowest-numbered destination first. A
message is built, with its entry's epoch at that moment, when it enters the
output register, and from then on it leaves whatever happens to the entry.

The input never waits. ``link_in_ready_o`` is high in every cycle out of
reset, so every message offered is accepted in the cycle it is offered. A
message that fails a check is dropped and logged (see Combined barriers).
Neither channel transfers during reset (see Reset).

The fabric must deliver every message exactly once, to the ASU whose cluster
is the message's destination. It may delay a message for any time and deliver
messages in any order, also two messages between the same two clusters. An
ASU never sends a message to itself.

Combined barriers
-----------------

A combined barrier lets cores and DMA channels of several clusters meet at
one barrier, for example at the end of a radar frame. It counts in two
levels. Every member cluster counts its own participants on an ordinary
barrier object. When that local count completes, the cluster's ASU reports it
to the root, a member chosen by software, which counts member clusters. When
every member has arrived, the root releases its own object and tells every
other member to release theirs. Parked cores wait in the waiter pool of their
own cluster, and the link carries one ARRIVE and one RELEASE per member and
generation.

Objects 0 to 15 can be combined. Combined barrier b is object b in every
cluster of its group, so messages carry the barrier index and never an
address. Each ASU has a link table with one entry per combined barrier,
written through LINK_CFG[b] and shown through LINK_STATE[b] (see
Configuration registers).

Configuration
~~~~~~~~~~~~~

An entry holds ENABLE, the ROOT cluster, the member MASK (one bit per
cluster) and a 4-bit EPOCH. Software writes the same root, mask and epoch
into the entry in every member cluster, and writes object b there as a
barrier whose limit is the number of local participants (cores and doorbell
arrivals of that cluster). The mask must contain the root and the cluster
itself. A LINK_CFG write with ENABLE = 1 that breaks this rule is refused
with PSLVERR and changes nothing. A write clears the entry's state
(generation 0, nothing arrived, nothing owed) and sends no message. A message
already in the link output register still leaves, and an operation already
presented to the object engine still runs.

Object b acts as a combined barrier while it is a barrier object and entry b
is enabled, and also after an abort has disabled the entry until the entry's
owed abort operation has been taken by the object engine (see Abort).
Otherwise it acts as described in Sync objects, except that a held object
(below) stays held. The entry does not look at the object's mode, so an
enabled entry over an object that is not a barrier has no effect on it, apart
from aborts.

Local count
~~~~~~~~~~~

An arrival on a combined barrier that is not held, from a core or a doorbell,
adds one to the count, and the threshold works as on any barrier. A core
arrival that leaves the count below the limit parks, or it is answered RETRY
and not counted when the waiter pool is full.

The arrival that brings the count to the limit completes the local
generation. The count is cleared and the object becomes held. It keeps its
generation and its list of parked arrivals, and the completion goes to the
link entry. A core arrival that completes the count takes no waiter pool
entry, so it never gets RETRY. Its source and tag are kept with the object,
and this kept completer is answered when the barrier is released. The kept
completer is not part of the waiter list and does not show in READ
``data[35]``. A doorbell arrival that completes the count is applied like any
beat, and the write response of its burst does not wait for the release.

Collection at the root
~~~~~~~~~~~~~~~~~~~~~~

A member that is not the root sends ARRIVE(b, g) to the root when its local
generation g completes. The root entry keeps the generation it is collecting
and a mask of the members that have arrived for it. The root's own local
completion sets its own bit, and an accepted ARRIVE from cluster m sets bit m.
When both happen in one cycle, both count.

When the arrived mask equals the member mask, the root entry flips its
generation, clears the arrived mask, owes RELEASE(b, g) to every other member
and owes its own object a release of generation g. The flip comes before any
RELEASE leaves, so an ARRIVE of generation g + 1 from a fast member is counted
at once, even while the RELEASE to a slower member is still owed or in the
fabric.

Release
~~~~~~~

A member that accepts RELEASE(b, g) owes its own object a release of
generation g. The releases owed at the root and at the members are operations
of the object engine, served ahead of every other operation. A release of
generation g that finds the object a held barrier of generation g does this:

1. It answers every parked arrival of the object with OK and ``data[0]`` = g,
   in list order, and the kept completer with OK and the same data.
2. It flips the object's generation.
3. When the count is below the limit, the object is no longer held. When the
   count is at the limit, doorbells of the next generation have completed it
   already (see Held barriers). The count is then cleared, the object stays
   held, and the new generation goes to the link entry at once, so the
   member's next ARRIVE follows without another arrival.

A release that finds the object not a held barrier, or held with another
generation, has no effect and is logged (``ERR_LINK``, drop reason
NO_EFFECT). The answer to the kept completer and the wakes of the list leave
in any order relative to each other.

Held barriers
~~~~~~~~~~~~~

An object is held from its local completion until its release. Every local
core of the generation is then parked or kept, so a core arrival can only
come from a core outside the barrier. DMA channels are different. They never
park, and at a member whose participants are doorbells they ring again for
the next frame before the release comes. A held barrier handles arrivals as
follows.

================================  ==================================================
Arrival on a held barrier         Outcome
================================  ==================================================
core ARRIVE                       ERROR (``ERR_HELD``), not counted
doorbell, count below the limit   counted for the next generation. It may bring the
                                  count to the limit, which completes nothing until
                                  the release.
doorbell, count at the limit      the beat fails (SLVERR, ``ERR_DOORBELL``), not
                                  counted
================================  ==================================================

These rules hold as long as the object is held, whatever its link entry. Only
a release, an abort operation, an OBJ_CMD WRITE or an uncorrectable error ends the
held state. READ and doorbell reads report it in ``data[36]``, and an OBJ_CMD
READ loads it into OBJ_MODE.HELD.

Generations and epochs
~~~~~~~~~~~~~~~~~~~~~~

At the root, the entry's generation is the one being collected. At any other
member, it is the generation of the last local completion, which its ARRIVE
carries. The root counts an ARRIVE only for the generation it is collecting.
In a run without aborts a member sends ARRIVE(g + 1) only after the release
of g in its cluster, which the root's RELEASE(g) caused, and the root sent
that only after it had counted ARRIVE(g). So each member has at most one
message per barrier in flight in each direction, and the fabric may reorder
messages freely.

Every message carries its sender's epoch, and a receiver drops one whose
epoch differs from its entry's. Software writes a new epoch at every
reconfiguration, so a message from an earlier configuration, left in the
fabric or in an output register, is never counted or acted on. For example,
with root 0 and members {0, 1}, cluster 1's ARRIVE(3, 0) of epoch 4 may still
be in the fabric when software reconfigures barrier 3 with epoch 5. Cluster 0
drops it when it arrives and logs it with drop reason EPOCH. The new epoch
must differ from that of every message still in the fabric. Counting the
epoch up by one at every reconfiguration does that, unless a message stays in
the fabric across 15 reconfigurations.

Abort
~~~~~

A combined barrier fails as a whole, so that no arrival parked anywhere on it
is stranded. An abort starts in a cluster when an uncorrectable error turns object b
off, or an OBJ_CMD WRITE rewrites it, while entry b is enabled. That operation
has already answered the object's parked arrivals and its kept completer with
ERROR. The entry is then disabled, any release owed to the object is
cancelled. A member that is not the root then owes an ABORT to the root,
which replaces an owed ARRIVE. The root owes an ABORT to every other member,
which replaces owed RELEASEs.

When the root accepts an ABORT for an enabled entry, it disables the entry,
owes an ABORT to every other member except the sender and owes its object an
abort operation. When any other member accepts one, it disables the entry,
drops the messages it owes and owes its object an abort operation. In both
cases the abort operation takes the place of an owed release.

The abort operation writes the object off (every field 0 and not held, with
its domain kept). It
answers the parked arrivals with ERROR, in list order when the list is sound,
and the kept completer with ERROR. Until the engine takes the abort
operation, the object still acts as a combined barrier, so an arrival in the
meantime parks or is counted and cannot release the list. A disabled entry
still sends the ABORTs it owes, and its owed abort operation still runs.

A cluster logs an abort once, with ``ERR_ABORT``, when the abort disables its
enabled entry, whether the abort started there or was received. The log has
SOURCE 0, TAG 0 and ERR_ADDR = OBJ_BASE + 8b. The cluster where the abort
started also logs the operation that started it (``ERR_ECC``, or
``ERR_RECONFIG`` when arrivals were parked or a completer was kept). An
ABORT that finds its entry already disabled, with the same epoch, is ignored
and not logged. This happens when two clusters abort one barrier at once,
because the root then sends an ABORT to a member that has aborted already.

After an abort every entry of the group is disabled, and every member's
object is off, except in a cluster where an OBJ_CMD WRITE started the abort,
which keeps the record software wrote. Software configures the barrier again
with a new epoch (see Software sequence).

Errors
~~~~~~

A received message is checked in the order below, and the first check that
fails decides. The checks of a row apply only to the kinds it names.

=====  ===============  ================================================  ==============
Order  Message          Dropped when                                      Drop reason
=====  ===============  ================================================  ==============
1      any              kind is 3, or destination is not this cluster     FORMAT (9)
2      ABORT            epoch differs from the entry's                    EPOCH (2)
3      ARRIVE, RELEASE  entry disabled                                    DISABLED (1)
4      ARRIVE, RELEASE  epoch differs from the entry's                    EPOCH (2)
5      ARRIVE           this cluster is not the entry's root              NOT_ROOT (3)
6      ARRIVE           source outside the mask, or source is the root    SOURCE (4)
7      ARRIVE           source already counted for this generation        COUNTED (5)
8      ARRIVE           generation is not the one being collected         GENERATION (6)
9      RELEASE          source is not the root, or this cluster is the    SOURCE (4)
                        root
10     RELEASE          an object operation is owed already               OWED (7)
=====  ===============  ================================================  ==============

An ABORT that passes its check is ignored without a log when its entry is
disabled, and acted on otherwise. An ARRIVE or a RELEASE that passes every
check is counted or owes its release. The source of an ABORT and the
generation field of every ABORT are not checked.

Every drop is logged once with ``ERR_LINK``. ERR_INFO.SOURCE is 0,
ERR_INFO.TAG is the drop reason (``link_drop_e``), ERR_ADDR_LO[14:0] holds the
message and every other address bit is 0. The table below lists every
outcome of a combined barrier other than the normal ones.

=================================================  ==========================  ==========================
Case                                               Outcome                     Logged
=================================================  ==========================  ==========================
core arrival on a held barrier                     ERROR, not counted          ``ERR_HELD``
doorbell arrival on a held barrier at its limit    beat fails, burst SLVERR    ``ERR_DOORBELL``
core arrival below the limit, waiter pool full     RETRY, not counted          not logged
message failing a check                            dropped                     ``ERR_LINK``, its reason
ABORT for a disabled entry of the same epoch       ignored                     not logged
root's own completion of another generation        dropped                     ``ERR_LINK``, GENERATION
release that finds no held barrier of its          no effect                   ``ERR_LINK``, NO_EFFECT
generation
completion while the entry is disabled             ignored. The object stays   not logged
                                                   held until an abort
                                                   operation or software ends
                                                   it.
abort started here or received                     see Abort                   ``ERR_ABORT``
LINK_CFG write with ENABLE = 1 and a mask          refused with PSLVERR        not logged
without ROOT or without this cluster
=================================================  ==========================  ==========================

A completion of the root's own object is dropped when its generation is not
the one the entry collects, which happens when software wrote the entry
without writing the object. It is logged as a message would be, with the
message ARRIVE(b, g) from this cluster to itself carrying the entry's epoch.
A release with no effect is logged with SOURCE 0, TAG 8 and ERR_ADDR =
OBJ_BASE + 8b. An OBJ_CMD WRITE or an uncorrectable error on a combined object
answers its kept completer with ERROR, as for a parked arrival, and the kept
completer counts as parked for ``ERR_RECONFIG``.

Software sequence
~~~~~~~~~~~~~~~~~

To configure combined barrier b, software does this in every member cluster,
before any participant of any member arrives:

1. OBJ_CMD WRITE object b as a barrier with count 0 and the number of local
   participants as its limit.
2. Write LINK_CFG[b] with ENABLE = 1 and the group's ROOT, MASK and new EPOCH.

The object is written first, because an OBJ_CMD WRITE of an object whose entry
is enabled aborts the barrier. Every member is configured before anyone
arrives, because an ARRIVE that reaches a root whose entry is not yet enabled
is dropped.

To reconfigure a barrier, or to use it again after an abort:

1. Write LINK_CFG[b] with ENABLE = 0 in every member. This sends no message.
2. Wait until LINK_STATE[b] reads OWED = 0 and LOCAL_OWED = 0 in every
   member. A release or abort operation that the entry handed to the object
   engine before step 1 still runs, and LOCAL_OWED stays 1 until the engine
   has taken it. It can wait there as long as the core response channel
   stalls, because the engine takes a link operation only with room for one
   response.
3. OBJ_CMD WRITE object b in every member. This answers its parked arrivals
   and kept completer with ERROR and starts no abort, because the entry is
   disabled.
4. Configure the barrier as above, with a new epoch.

No participant may arrive between steps 1 and 4, because an object that is
not held acts as a local barrier while its entry is disabled. After an abort,
participants wait in the same way until software has configured the barrier
again. Messages of the old configuration that are still in the fabric are
dropped and logged, as DISABLED while the entry is off and as EPOCH after
step 4. An epoch is used again only when no message of that epoch can still
be in the fabric.

A reset of one ASU loses its part of every combined barrier (see Reset).
Before resetting one ASU alone, software runs steps 1 to 3 in every member
of each barrier the ASU belongs to, and after the reset it configures them
again. The other way is to reset every ASU of the group together and then
configure with a new epoch, which drops whatever the fabric still holds.

As an example, barrier 3 joins clusters 0 and 2 with root 0. In cluster 0
eight cores meet at it. In cluster 2 two DMA channels ring it once per frame,
and nothing parks there. Software writes in each cluster:

=======  ===================================  ==============================================
Cluster  Object 3 (OBJ_CMD WRITE)             LINK_CFG[3] (offset 0x20C)
=======  ===================================  ==============================================
0        barrier, count 0, limit 8            0x0001_0501 (ENABLE, ROOT 0, MASK 0b0101,
                                              EPOCH 1)
2        barrier, count 0, limit 2            0x0001_0501
=======  ===================================  ==============================================

One frame then runs like this:

1. In cluster 0 seven cores arrive and park, and the eighth completes the
   local count. Object 3 becomes held with the eighth core kept, and the
   ARRIVED field of LINK_STATE[3] becomes 0b0001.
2. In cluster 2 the second doorbell completes the local count. Object 3
   becomes held, and ARRIVE(3, 0) leaves on ``link_out_o`` as 0x0462.
3. Cluster 0 accepts it. ARRIVED now equals MASK, so the entry moves to
   generation 1, and RELEASE(3, 0) leaves as 0x3062. The release of object 3
   answers the seven parked cores and the kept one with OK and data 0.
4. Cluster 2 accepts the RELEASE and releases object 3, which has nothing
   parked. If both channels have already rung for the next frame, the count
   is at the limit, so the object stays held and ARRIVE(3, 1) leaves at once
   as 0x0463.

Latency
~~~~~~~

Three figures bound a combined barrier. All assume the link output free
(``link_out_ready_i`` high and nothing else owed) and no other traffic on the
object engine.

* At a member that is not the root, the ARRIVE is valid on ``link_out_o`` at
  most 4 cycles after the object engine's operation on the arrival that
  completes the local generation. That operation is inside the block, so the
  cycles from the core request or doorbell beat to the engine come on top
  when the figure is taken at the ports.
* At the root, the first RELEASE is valid on ``link_out_o`` at most 4 cycles
  after the cycle in which the ARRIVE that completes the mask is accepted. The
  other RELEASEs follow one per cycle while the fabric takes them.
* At a member that is not the root, the response to the first woken arrival
  is valid on the core response channel at most 10 cycles after the cycle in
  which the RELEASE is accepted, with that channel otherwise idle. Later
  wakes of the list follow one per cycle.

Software domains
----------------

The ASU can be shared by software of several safety levels, for example a
safety partition beside quality-managed tasks under a hypervisor. A manager,
the software that owns APB, puts every request source, every AXI ID and every
object into one of four domains (0 to 3) and caps what each domain may hold of
the tracker, the waiter pool and the exact monitors. A core or doorbell
operation may then only touch objects of its own domain, and a domain that
floods the block gets RETRY from its own caps instead of taking the entries
that another domain was given. The block does not decide which domain may use
which memory address. That protection stays in the cores and the fabric, and
far atomics and monitor arms are not checked against any object.

After reset every source, AXI ID and object is in domain 0 and every cap is
the whole resource, so software that never writes the domain registers sees
the block as it was before domains were added, with one visible difference.
IRQ_STATUS bits [7:4] were reserved and read 0, and they now read the
threshold bits of the four domains (THRESHOLD_d is bit 4 + d, see
Interrupts). With a threshold pending on an object of domain 0, IRQ_STATUS
therefore reads 0x12 where it read 0x02. The 1.0 specification listed only
bits [1:0] of IRQ_STATUS and did not say what the others read, so software
that tests ERROR and THRESHOLD by their own bits is not affected.

Maps
~~~~

SRC_DOMAIN0 and SRC_DOMAIN1 give the domain of each of the 32 request sources,
and DMA_DOMAIN that of each of the 16 AXI IDs (see Configuration registers). A
core request takes the domain of its source in its decode cycle, the same
cycle in which its quota is checked (see Source quota). A burst takes the
domain of its ID in the cycle its AW or AR is accepted, and every beat of the
burst keeps it. From then on the domain travels with the request, into the
object engine, into its tracker entry and into its monitor. A remap therefore
changes only requests decoded or bursts accepted after the write, and every
charge below is returned to the domain it was taken from.

Objects
~~~~~~~

Every object record holds a domain. OBJ_CMD WRITE sets it from
OBJ_MODE.DOMAIN, and OBJ_CMD READ loads it there, so a read and write-back
keeps it. The sweep after reset writes domain 0.

A core object operation or a doorbell beat on an object of another domain
fails with ``ERR_DOMAIN`` and changes nothing:

====================================  ==================================================
Operation of another domain           Outcome
====================================  ==================================================
core object operation (any object     ERROR, data 0
opcode, READ included)
doorbell write beat                   not applied, its burst answers SLVERR. The other
                                      beats of the burst still take effect.
doorbell read beat                    SLVERR, data 0. The other beats are not affected.
====================================  ==================================================

The engine checks an operation in this order, and the first failing check
decides: uncorrectable error, then domain, then an off object, then the checks of
the object's mode. An operation of another domain on an off object therefore
gets ``ERR_DOMAIN``, and an object index of ``NumObjects`` or more is refused
before the engine as before (``ERR_OBJ_OFF``, or a failed beat). OBJ_CMD from
APB, the release and abort operations of the cluster link and the
continuation passes of a post are not checked, because they belong to the
manager or to an operation that was checked already. READ and doorbell read
data carry no domain, because only the object's own domain can read it.

An OBJ_CMD WRITE whose domain differs from the object's moves the object to
that domain. It is a reconfiguration like any other write: parked waiters get
ERROR (logged once with ``ERR_RECONFIG``), and the object's THRESH_PEND bit is
cleared, so no threshold line stays high for an object its domain no longer
owns. A write that keeps the domain leaves THRESH_PEND as it is.

An uncorrectable error rewrites the record as off and keeps its domain bits as they
were read. The owner's later operations then get ``ERR_OBJ_OFF`` and those of
other domains ``ERR_DOMAIN``, and the error log names the object, so the
manager can write it again. If the bit in error was a domain bit, the object
keeps the wrong domain until it is written.

A domain error is not logged in ERR_INFO, ERR_ADDR and ERR_COUNT, and it does
not set IRQ_STATUS.ERROR, so that an aggressor cannot hide a victim's error
behind its own. It adds one to DOMAIN_VIOLATION of the domain that made the
operation (not the object's), which saturates at 0xFFFF, and sets
IRQ_STATUS.DOMAIN, which drives ``irq_error_o`` while IRQ_ENABLE.DOMAIN is
set. A doorbell beat that fails a domain check is not logged with
``ERR_DOORBELL`` either.

Caps
~~~~

DOMAIN_LIMIT of each domain holds three caps, and DOMAIN_USE shows what the
domain holds now. Each charge is counted where the entry is allocated, and
each count is exact at that point, also for back-to-back requests of one
domain, so a domain never holds more than its cap.

=============  ==============================  ================================  ==============================
Resource       Charged when                    Returned when                     At the cap
=============  ==============================  ================================  ==============================
tracker entry  a memory request (atomic, CAS   the entry retires, when its       RETRY, not logged. The channel
               pair or arm) that passed the    operation has been executed       does not stall for it.
               decode checks, the quota and    (its response may still wait in
               the cap is handed to the        the block)
               tracker
pool entry     a TAKE, WAIT or core ARRIVE     the entry is free again: the      RETRY, not counted, as for a
               parks                           walker has turned it into its     full pool
                                               wake, OK or ERROR, which then
                                               waits outside the pool
exact monitor  an arm takes an exact monitor   the monitor is free again: its    the arm takes its source's
               (at the head of its line,       arm was answered at once, or its  overflow slot, and RETRY if
               before its value is read)       wake or TIMEOUT has been handed   that is busy
                                               to the response queue
=============  ==============================  ================================  ==============================

A charge returns only when its entry is free, never when a barrier release or
a flush marks a whole list for waking. Entries still draining behind a held
response channel count against their domain, so DOMAIN_USE always equals what
the domain occupies. The kept completer of a combined barrier takes no pool
entry and no charge.

Caps above the size of their resource (64 pool entries, ``NumMonitors``
monitors, 32 tracker entries) are read back as written and act as the size.
A tracker cap of 32 or more is no cap: the request is handed to the tracker
when an entry is free, and a full tracker stalls the request channel as it did
before domains existed. With a tracker cap below 32, a request of a domain at
its cap is answered RETRY whether or not the tracker is full, and a request
below its cap waits for a free entry. A request is checked against the cap
in its decode cycle, as against the quota, and a request that then waits for a
free entry is not checked again. An entry that retires in that decode cycle
makes room from the next cycle. The tracker cap applies beside the source
QUOTA, and a request must pass both.

A cap lowered below what the domain holds takes nothing back. The domain gets
no new charge of that kind until its use has fallen below the new cap, except
a request that already waits for a tracker entry after its decode check.

The manager gives each domain its cap by keeping the caps of all four domains
at or below the size of each resource in sum. Caps that add up to more let one
domain take entries that another expected, which then gets RETRY from the full
pool, the overflow slot or a stalled channel below its own cap.

A barrier needs a pool cap of at least its limit less one, plus the arrivals
of the next generation that can park while the old list is still being woken.
With less, its domain gets RETRY until the list has drained, and a cap below
the limit less one leaves the barrier unable to release.

The overflow filter is shared by all domains, so a write to a line whose hash
collides with an overflow arm of another domain wakes that arm spuriously.
Spurious wakes are allowed. A domain that must not see them keeps its arms in
exact monitors, with a monitor cap that covers them.

Example
~~~~~~~

A safety domain (1) owns sources 0 to 3, AXI ID 0 and objects 0 to 7. Domain
0 keeps everything else. The manager gives domain 1 a quarter of each
resource and domain 0 the rest:

==================  ===========  ===============================================
Register            Value        Meaning
==================  ===========  ===============================================
SRC_DOMAIN0         0x0000_0055  sources 0 to 3 in domain 1
DMA_DOMAIN          0x0000_0001  AXI ID 0 in domain 1
DOMAIN_LIMIT[0]     0x0018_1830  48 pool entries, 24 monitors, 24 tracker entries
DOMAIN_LIMIT[1]     0x0008_0810  16 pool entries, 8 monitors, 8 tracker entries
DOMAIN_LIMIT[2, 3]  0            nothing
==================  ===========  ===============================================

Objects 0 to 7 are written with OBJ_MODE.DOMAIN = 1. A core of domain 0 that
posts to object 3 then gets ERROR, DOMAIN_VIOLATION[0] reads 1, and object 3
is unchanged.

Configuration registers
-----------------------

The APB4 port has a 12-bit byte address and 32-bit registers. Offsets are the
``Reg*`` constants of ``asu_pkg`` and the defines of ``sw/asu_regs.h``. A write
changes only the bytes whose PSTRB bit is set. PPROT is ignored. PREADY is
high in the access phase of every transfer whose setup phase comes after the
internal reset is released (see Reset), except an OBJ_CMD write, which is
held until the object engine has done it, and an access to LINK_CFG or
LINK_STATE, which has wait states (below). An unmapped offset reads 0 and
answers PSLVERR, and so does a write to a read-only register.

======  ==============  =======  ===========  =================================================
Offset  Register        Access   Reset        Fields
======  ==============  =======  ===========  =================================================
0x000   ID              RO       0x41535510   identification
0x004   CONFIG          RO       see fields   [7:0] NumTrackers, [15:8] NumWaiters,
                                              [23:16] NumMonitors, [27:24] log2 NumObjects,
                                              [31:28] log2 NumOwnedLines
0x008   CTRL            RW       0            [0] FLUSH: write 1 to release every held line,
                                              reads 1 while the flush runs
0x00C   STATUS          RO                    [0] IDLE, [1] FLUSH_BUSY, [2] INIT_BUSY
0x010   MEM_BASE_LO     RW       0            [31:6] memory window base bits 31:6
0x014   MEM_BASE_HI     RW       0            [7:0] base bits 39:32
0x018   MEM_MASK_LO     RW       0            [31:6] mask bits 31:6
0x01C   MEM_MASK_HI     RW       0            [7:0] mask bits 39:32
0x020   OBJ_BASE_LO     RW       0xFFFFF800   [31:11] object window base bits 31:11
0x024   OBJ_BASE_HI     RW       0xFF         [7:0] base bits 39:32
0x028   QUOTA           RW       4            [5:0] atomic-path requests per source,
                                              values above 32 act as 32
0x02C   TICK_DIV        RW       64           [15:0] monitor tick period in cycles, 0 stops it
0x030   ECC_INJECT      RW       0            [0] ARM: the next record the object engine writes
                                              gets the flips below; clears after that write.
                                              [1] USE_A, [2] USE_B, [14:8] BIT_A,
                                              [22:16] BIT_B (see Record protection)
0x034   CLUSTER_ID      RO       strap        [1:0] ``cluster_id_i``
0x040   ERR_INFO        RW1C     0            [0] VALID (write 1 clears), [7:4] CODE,
                                              [12:8] SOURCE, [21:16] TAG
0x044   ERR_ADDR_LO     RO       0            address bits 31:0 of the captured error
0x048   ERR_ADDR_HI     RO       0            [7:0] address bits 39:32
0x04C   ERR_COUNT       RW       0            [15:0] errors logged, saturating; a write with any
                                              byte enabled clears it
0x050   IRQ_STATUS      mixed    0            [0] ERROR (RW1C), [1] THRESHOLD (RO),
                                              [2] DOMAIN (RW1C), [3] CORRECTED (RW1C),
                                              [7:4] THRESHOLD of domains 0 to 3 (RO)
0x054   IRQ_ENABLE      RW       0            [0] ERROR, [1] THRESHOLD of domain 0,
                                              [2] DOMAIN, [5:3] THRESHOLD of domains 1 to 3,
                                              [6] CORRECTED
0x060   OBJ_INDEX       RW       0            [7:0] object selected for OBJ_CMD
0x064   OBJ_MODE        RW       0            [2:0] mode; [4] generation, [5] waiters
                                              parked and [6] HELD (RO, loaded by READ);
                                              [9:8] DOMAIN
0x068   OBJ_COUNT       RW       0            count
0x06C   OBJ_LIMIT       RW       0            limit
0x070   OBJ_THRESHOLD   RW       0            threshold
0x074   OBJ_CMD         WO                    1 READ the selected object into OBJ_MODE to
                                              OBJ_THRESHOLD and OBJ_RING, 2 WRITE it from
                                              them; reads 0 without PSLVERR
0x078   OBJ_RING        RW       0            [15:0] HEAD of a ring; [31:16] TAIL (RO,
                                              loaded by READ)
0x080   SRC_DOMAIN0     RW       0            bits 2s + 1 and 2s: domain of source s,
                                              s = 0 to 15
0x084   SRC_DOMAIN1     RW       0            bits 2s - 31 and 2s - 32: domain of source s,
                                              s = 16 to 31
0x088   DMA_DOMAIN      RW       0            bits 2i + 1 and 2i: domain of AXI ID i,
                                              i = 0 to 15
0x090   DOMAIN\_        RW       see below    [6:0] POOL, [13:8] MONITOR, [21:16] TRACKER:
+ 4d    LIMIT[d]                              caps of domain d, d = 0 to 3
0x0A0   DOMAIN_USE[d]   RO       0            [6:0] POOL, [13:8] MONITOR, [21:16] TRACKER:
+ 4d                                          pool entries, exact monitors and tracker
                                              entries held by domain d
0x0B0   DOMAIN\_        RW       0            [15:0] domain errors made by domain d,
+ 4d    VIOLATION[d]                          saturating; a write with any byte enabled
                                              clears it
0x0C0   ECC_COUNT       RW       0            [15:0] corrected errors, saturating; a write
                                              with any byte enabled clears it
0x0C4   ECC_LAST        RO       0            [7:0] object of the last corrected error
0x0C8   SCRUB           mixed    0            [0] ENABLE, [1] PENDING (RO), [15:8] INTERVAL
                                              in monitor ticks, 0 acts as 1, [23:16] NEXT
                                              (RO), the object the next scrub reads
0x100   THRESH_PEND[k]  RW1C     0            bit i: object 32k + i crossed its threshold,
+ 4k                                          k = 0 to NumObjects / 32 - 1 (7, or 1 in
                                              the reduced build, whose k = 2 to 7 are
                                              unmapped)
0x200   LINK_CFG[b]     RW       0            [0] ENABLE, [5:4] ROOT, [11:8] MASK,
+ 4b                                          [19:16] EPOCH of combined barrier b,
                                              b = 0 to 15
0x240   LINK_STATE[b]   RO       0            [0] GENERATION, [7:4] ARRIVED, [11:8] OWED,
+ 4b                                          [12] OWED_ABORT, [13] LOCAL_OWED,
                                              [14] LOCAL_ABORT, [15] LOCAL_GENERATION
======  ==============  =======  ===========  =================================================

STATUS.IDLE is 1 when no request is in flight on the atomic path, no line is
held, no home message waits to be sent, no object operation, doorbell burst or
wake is in progress, no first 64-bit CAS beat waits for its second, no
response is queued, no combined-barrier message or object operation is owed
and the link output register is empty. Parked waiters, kept completers, held
barriers and armed monitors do not count, because they may wait
indefinitely. A fabric that holds ``link_out_ready_i`` low keeps STATUS.IDLE
at 0 while a message waits. To compare
memory with the home after traffic, software sets CTRL.FLUSH and waits for
STATUS.IDLE.

Software changes MEM_BASE, MEM_MASK, OBJ_BASE and QUOTA only while no core
request or DMA burst is offered and STATUS.IDLE is 1. A change under traffic
applies to requests decoded after the write, and ERR_ADDR of an object error
is then built from the OBJ_BASE current when the error is logged.

ERR_INFO holds the first error logged since VALID was last cleared, and
ERR_ADDR its request address. Clearing VALID leaves CODE, SOURCE, TAG and
ERR_ADDR as they were until the next capture. Every logged error increments
ERR_COUNT and sets IRQ_STATUS.ERROR. When several units log in one cycle,
each error counts and the capture takes one of them.

An OBJ_CMD WRITE answers PSLVERR and changes nothing when the mode is credit
or barrier with a limit of 0, credit with a count above the limit, barrier
with a count at or above the limit, or flag with a count above 1. A barrier
releases when its count reaches the limit, so no arrival could release one
written at or past it. For a ring it answers PSLVERR when OBJ_LIMIT is 0 or
above 65,535, when OBJ_COUNT is above OBJ_LIMIT, or when OBJ_RING.HEAD is not
below OBJ_LIMIT. A mode of 5, 6 or 7 answers PSLVERR too. OBJ_RING is ignored
when the mode is not ring, and the record keeps no head then. Any
command value other than 1 and 2 answers PSLVERR, and so does a command while
OBJ_INDEX is ``NumObjects`` or more (OBJ_INDEX keeps 8 bits in every build).

An OBJ_CMD READ loads OBJ_MODE, OBJ_COUNT, OBJ_LIMIT, OBJ_THRESHOLD and
OBJ_RING from the record. For a ring OBJ_LIMIT is its size and OBJ_RING holds
its head and tail. For every other mode OBJ_RING reads 0 after the READ.
Writes to OBJ_RING[31:16] are ignored without PSLVERR, as are the read-only
bits of OBJ_MODE.

OBJ_CMD READ also loads OBJ_MODE.DOMAIN from the record, and OBJ_CMD WRITE
gives the record that domain (see Software domains). The domain registers
can be written at any time. SRC_DOMAIN, DMA_DOMAIN and DOMAIN_LIMIT read back
as written. DOMAIN_LIMIT resets to the whole of each resource: POOL 64,
MONITOR ``NumMonitors`` and TRACKER 32, which is 0x0020_2040 in the full
build and 0x0020_0840 in the reduced build. DOMAIN_USE is read-only, and a
write to it answers PSLVERR. DOMAIN_VIOLATION counts as ERR_COUNT does: a
domain error in the cycle of a clearing write is counted after the clear.

The monitor tick is a pulse every TICK_DIV cycles. The first comes TICK_DIV
cycles after reset or after a write to TICK_DIV, so a write restarts the
count, and TICK_DIV = 1 gives a tick in every cycle.

LINK_CFG[b] and LINK_STATE[b] are the entry of combined barrier b (see
Combined barriers). A read of either has one wait state and returns the entry
as it stands in the first access cycle. A LINK_CFG write has at least two wait
states. Its write cycle is the first access cycle in which the entry owes no
part of an abort: ABORT messages (LINK_STATE.OWED not 0 with OWED_ABORT = 1)
or an abort operation that the object engine has not yet taken (LOCAL_OWED = 1
with LOCAL_ABORT = 1). The entry is written once, at the clock edge that ends
the write cycle. The cycle after the write cycle is one more wait state, and
PREADY rises in the cycle after that, two cycles after the write cycle, with
PSLVERR valid. With nothing owed, for example, the first access cycle is the
write cycle and PREADY is high in the third. A write clears the entry's state,
so the wait keeps an abort from being cleared before every ABORT has entered
the link output register and the local arrivals have been answered. It lasts
as long as the fabric holds the link output or the core response channel
holds the engine. The bytes not enabled by PSTRB keep the value the entry has
in the write cycle, so an abort that disabled the entry after the setup phase
stays in force unless the write sets ENABLE itself. The write is checked on
the value it leaves. It answers PSLVERR and changes nothing when that value
has ENABLE = 1 and a MASK without the ROOT bit or without this cluster's bit.
An abort of the entry in the write cycle or later acts on the written value.
Unused bits read 0 and are ignored on write. LINK_STATE reads the entry's
state as it stands:

================  ===============================================================
Field             Meaning
================  ===============================================================
GENERATION        at the root the generation being collected, at any other member
                  the generation of the last local completion
ARRIVED           members counted for the generation being collected (root only)
OWED              one bit per destination cluster owed a message that has not yet
                  entered the link output register
OWED_ABORT        the entry has been disabled by an abort that started here or by an
                  ABORT received at the root, and the owed messages are ABORTs.
                  Otherwise 0, and they are ARRIVEs at a member or RELEASEs at the
                  root.
LOCAL_OWED        an operation is owed to the object or has been handed to the object
                  engine, until the engine takes it
LOCAL_ABORT       the operation shown by LOCAL_OWED is an abort, otherwise a release.
                  While LOCAL_OWED is 0, the entry has been disabled by a received
                  ABORT.
LOCAL_GENERATION  the generation that the release shown by LOCAL_OWED names, and 0
                  while LOCAL_OWED shows an abort operation handed over before a
                  write. Otherwise the generation of the last release that the entry
                  has owed, or 0 when it has owed none.
================  ===============================================================

A reset or a LINK_CFG write sets every field to 0, except that LOCAL_OWED,
LOCAL_ABORT and LOCAL_GENERATION show an operation handed to the engine
before the write until the engine takes it. When the entry owes an operation
while another that it handed over before a write or an abort still waits,
LOCAL_ABORT and LOCAL_GENERATION show the owed one. An enabled entry
therefore reads OWED_ABORT = 0, and LOCAL_ABORT = 0 unless LOCAL_OWED shows
an abort operation handed over before the write that enabled it.

A disabled entry changes only as its owed messages leave and its owed
operation is taken. Messages and local events that reach it leave its fields
as they are, so after an abort every other field keeps the value the abort
left until the next LINK_CFG write. GENERATION, ARRIVED and LOCAL_GENERATION
then show where the barrier stood, and OWED_ABORT and LOCAL_ABORT show how the
abort reached this cluster:

===================================================  ==========  ===========
Abort                                                OWED_ABORT  LOCAL_ABORT
===================================================  ==========  ===========
started here (uncorrectable error or OBJ_CMD WRITE)  1           0
ABORT received at the root                           1           1
ABORT received at any other member                   0           1
===================================================  ==========  ===========

For example, cluster 0 is the root of a group of four clusters and has counted
itself and cluster 1 for the first generation when cluster 2 aborts. When
every ABORT has left and every abort operation has been taken, LINK_STATE of
the barrier reads 0x5030 at the root (ARRIVED 0b0011, OWED_ABORT 1,
LOCAL_ABORT 1), 0x1000 in cluster 2 and 0x4000 in clusters 1 and 3.

Error codes
~~~~~~~~~~~

ERR_INFO.CODE takes these values (``err_code_e``). Code 0 is never logged.

=====  ==============  ===================================================================
Code   Name            Logged for
=====  ==============  ===================================================================
0x1    ERR_ADDR        an address outside both windows
0x2    ERR_ALIGN       a misaligned address, or an object operation that is not SIZE_64
0x3    ERR_OPCODE      an opcode not in the table
0x4    ERR_WINDOW      an object opcode in the memory window, or the reverse
0x5    ERR_CAS_BEAT    a broken 64-bit compare-and-swap pair
0x6    ERR_ABORT       a combined barrier aborted in this cluster
0x7    ERR_OBJ_OFF     an operation on an off object or on an index of NumObjects or more
0x8    ERR_OBJ_MODE    an operation not allowed in the object's mode
0x9    ERR_OBJ_LIMIT   a post past the limit, or past a ring's size
0xA    ERR_OBJ_AMOUNT  a take of 0 or above the limit, or above a ring's size
0xB    ERR_ECC         an uncorrectable error in an object record (ERR_PARITY before ECC)
0xC    ERR_RECONFIG    an OBJ_CMD WRITE that found waiters parked or a completer kept
0xD    ERR_DOORBELL    a failed doorbell beat or a refused burst
0xE    ERR_HELD        a core arrival on a held combined barrier
0xF    ERR_LINK        a dropped link message, or a release of a combined barrier with no
                       effect
=====  ==============  ===================================================================

A domain error is called ``ERR_DOMAIN`` (0x10 in ``err_code_e``) inside the
block. It is never logged (see Software domains), so CODE keeps four bits.

Interrupts
~~~~~~~~~~

``irq_error_o`` is high while IRQ_STATUS.ERROR and IRQ_ENABLE.ERROR are both
set, IRQ_STATUS.DOMAIN and IRQ_ENABLE.DOMAIN are both set, or
IRQ_STATUS.CORRECTED and IRQ_ENABLE.CORRECTED are both set. The error line
belongs to the manager.

``irq_threshold_o`` has one line per domain, so that each domain's software
handles the thresholds of its own objects. The block keeps, beside every
THRESH_PEND bit, the domain of the object when its threshold was crossed.
IRQ_STATUS.THRESHOLD_d (bit 4 + d) is set while any pending bit kept with
domain d is set, and line d is high while that bit and the threshold enable
of domain d (IRQ_ENABLE[1] for domain 0, IRQ_ENABLE[2 + d] for domains 1 to
3) are both set. IRQ_STATUS.THRESHOLD stays the OR of every pending bit. With
every object in domain 0, line 0 is the threshold interrupt as it was before
domains existed and lines 1 to 3 stay low, while IRQ_STATUS.THRESHOLD_0 is set
beside THRESHOLD (0x12 with one threshold pending and no error). An OBJ_CMD WRITE that moves an
object to another domain clears its pending bit. A crossing by an operation
that the engine ran before that write is cleared with it, and one after it is
kept with the new domain.

Every interrupt output is a registered level.

Reset
-----

While ``rst_ni`` is low no port accepts a transfer, and every ready output
and every valid output is low. A message offered on ``link_out_o`` when
``rst_ni`` falls is withdrawn and lost. The synchronizer releases the internal
reset at the second rising clock edge after ``rst_ni`` rises, and
``core_req_ready_o``, ``home_rsp_ready_o``, ``home_notice_ready_o`` and
``link_in_ready_o`` rise just after the third edge. The first transfer on
those ports can therefore happen at the fourth rising edge, and
``home_rsp_ready_o``, ``home_notice_ready_o`` and ``link_in_ready_o`` are high
in every cycle from then on. The AXI readies stay low until the object sweep
has ended (STATUS.INIT_BUSY), and PREADY answers an APB access only. PREADY
stays low until the internal reset is released and can first be high just
after the third edge, so the first APB access ends at the fourth rising edge
at the earliest. An access whose setup phase is the first cycle after
``rst_ni`` rises therefore has two wait states and takes effect normally. A
request presented from the first cycle after ``rst_ni`` rises is accepted at
the fourth edge and answered normally. ``link_out_valid_o`` stays low until a
message is owed, which needs an enabled link entry. In simulation, ``rst_ni`` must fall once
(or the clock must run) before the outputs are meaningful, because an
asynchronous reset that is low from time zero has no edge to act on.

A reset loses every request in flight, every parked request, every armed
monitor and every owned word without an answer. The home must therefore be
reset with the ASU, or software sets CTRL.FLUSH and waits for STATUS.IDLE
before it resets the ASU alone. After reset every object is off with an empty
waiter list in domain 0 (see the sweep above), and the registers hold their
reset values, which put every source and AXI ID in domain 0. The patrol scrub
is off, ECC_COUNT and ECC_LAST read 0 and no injection is armed.

A reset also loses the cluster's part of every combined barrier. Every link
entry comes back disabled with epoch 0 and nothing owed, and the messages and
object operations it owed are gone. The sweep turns every object off, which
drops held states, and kept completers are lost without an answer like
parked requests. The other clusters of the group are not told. Their parked
arrivals stay parked, and what they send to the reset ASU is dropped: ARRIVE
and RELEASE as DISABLED, an ABORT of another epoch as EPOCH, and an ABORT of
epoch 0 without a log. Software avoids this with the sequence in Combined
barriers (Software sequence).

Where requests meet
-------------------

=================================================  ===============================================
Requests that meet                                 Outcome
=================================================  ===============================================
atomics and arms on one line                       arrival order at the request port
two 32-bit atomics on the two halves of one word   arrival order, each sees the other's result
atomics on different lines                         free order
a caching core's store and ASU atomics on a line   the home's ownership order; every ASU epoch is
                                                   whole (see the home port)
object operations on one object from one port      arrival order
object operations on one object from two ports     order of the object engine's arbitration, free
a post and the wakes it causes                     one operation for the object
waiters of one object                              first in, first out
takes on one ring                                  slots in grant order, contiguous and each
                                                   handed out once per lap
an arm and a notice for its line                   a notice in or after the cycle the arm reads
                                                   its value wakes it (at once or later)
responses                                          arrival order per line after decode, list order
                                                   for the OK wakes of one object, otherwise free
                                                   (see Responses)
AXI B and R                                        AW order and AR order
an ARRIVE and the root's own completion of one     both count, and when they complete the mask the
combined barrier in one cycle                      release follows
a release operation and an arrival on one object   object engine order, free. An arrival before the
                                                   release meets the held barrier, one after it
                                                   counts for the new generation.
the answer to a kept completer and the wakes of    free order
its released list
an abort and a completion or release of its        the abort wins for what has not been done. An
barrier                                            owed ARRIVE or RELEASE still in the link table
                                                   is replaced by an ABORT or dropped, a
                                                   completion that reaches a disabled entry is
                                                   ignored, and an owed release not yet presented
                                                   to the object engine is replaced or cancelled.
                                                   A message already in the link output register
                                                   still leaves, and a release operation already
                                                   presented to the engine still runs. Where the
                                                   abort was received, the abort operation
                                                   follows it. Where the abort started, that
                                                   release finds no held barrier and logs
                                                   NO_EFFECT, unless an arrival has completed the
                                                   rewritten object (two rows below).
an arrival and an ABORT received for its barrier   object engine order, free. An arrival before
                                                   the abort operation is handled as on the
                                                   combined barrier, and if it parks or is kept,
                                                   the abort operation answers it ERROR. One
                                                   after it finds the object off. No arrival is
                                                   released with OK.
an arrival and the OBJ_CMD WRITE that starts an    free whether the arrival still sees the entry
abort                                              enabled. If it does and completes the count of
                                                   the rewritten object, that object stays held,
                                                   with its completer kept, until software writes
                                                   it again.
two clusters aborting one barrier at once          every cluster aborts and logs ``ERR_ABORT``
                                                   once. An ABORT that finds its entry disabled
                                                   with the same epoch is ignored.
an OBJ_CMD WRITE or an uncorrectable error while   the released arrivals are answered OK exactly
a released list is still being walked              once. The flush answers with ERROR only
                                                   arrivals that parked after the release, and a
                                                   kept completer of the next generation.
a message and a LINK_CFG write of its entry        a message accepted in the cycle that writes the
                                                   entry (the write cycle, two cycles before
                                                   PREADY rises) is judged against the written
                                                   entry. One accepted in the cycle before may be
                                                   judged against either, and what it did to the
                                                   old state is cleared by the write, except ABORT
                                                   messages that it made owed, which the write
                                                   waits for.
a remap of a source or AXI ID and its requests     a request keeps the domain of its decode cycle,
in flight                                          a burst that of its AW or AR; charges return to
                                                   that domain
an OBJ_CMD WRITE that moves an object and          object engine order: an operation before the
operations on it                                   write is checked against the old domain, one
                                                   after it against the new
a cap written while its domain holds entries       applies to every later check at a park or a
                                                   monitor allocation, and to every request decoded
                                                   after the write; nothing is taken back
a domain error and a clearing write of its         the clear comes first and the error is counted
DOMAIN_VIOLATION in one cycle                      after it
two APB masters                                    not supported; APB has one master
=================================================  ===============================================
