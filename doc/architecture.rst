Yeppoon-ASU architecture
========================

One ASU sits beside each cluster's directory home node and owns the atomics
and synchronization of that home's slice of shared SRAM. Without it, a
counter shared by eight DSP cores bounces between their caches and every
waiting core polls a hot line. With it, the cores send the operation to the
home, the ASU holds the line for as long as the traffic lasts, and waiting
cores sleep until their response arrives.

The block runs on one clock (533 MHz, 1.876 ns) with one active-low
asynchronous reset that is synchronized in ``asu_top``. The ports and the
behaviour seen there are specified in the interface specification
(``doc/interface.rst``). This document explains how the inside works.

Block diagram
-------------

::

   core request --> asu_ingress --+--> asu_tracker <--> asu_own <--> home port
                                  |       |    ^          ^           (req, rel, rsp)
                                  |       v    |          | slot word read
                                  |     asu_alu ----------+ and write-back
                                  |       | compare result, internal notice
                                  |       v
                                  |     asu_mon <-------------------- home notice
                                  |
   AXI4 doorbells -> asu_dma -----+--> asu_sobj <--> asu_wait
   APB4 ----------> asu_csr ------+      (SRAM)
                       |                 ^    | completion,
                       | link entries    |    | abort trigger
                       |   release, abort|    v
                       +-------------> asu_link ------------------> link out
   link in ------------------------------^
   asu_ingress, asu_alu, asu_sobj, asu_wait, asu_mon --> asu_resp --> core response

The block has the eleven units of the diagram. Far atomics and monitor arms
share the tracker, the home agent and the ALU. Object operations from the
cores, the doorbell port and the registers share the object engine and its
waiter pool. All answers leave through ``asu_resp``. ``asu_link``, added for
barriers combined across clusters, keeps the link table and the cluster link
ports and sends its release and abort operations to the object engine.

Far-atomic path
---------------

An atomic takes this route through the block:

1. ``asu_ingress`` decodes the beat, checks windows, opcode, size and
   alignment, joins the two beats of a 64-bit CAS and checks the source's
   quota. A bad request is answered at once through its own response queue.
2. ``asu_tracker`` allocates one of 32 entries and links it behind the tail
   of its line's chain, so each line has exactly one chain in arrival order.
3. The chain's head reserves a place in the ALU response queue and, if it
   holds no slot for its line, looks the line up in ``asu_own``.
4. ``asu_own`` answers the lookup in the same cycle. On a miss it takes a
   free slot, or evicts the least recently used idle slot, and sends ACQUIRE
   in the next cycle. The home answers with GRANT and the word value.
5. Once the slot is owned, the head issues into ``asu_alu``. In that issue
   cycle its successor becomes head and inherits the slot, so no lookup stands
   between two operations of one chain.
6. The ALU reads the slot word, computes in two stages, writes the new word
   back to the slot, and pushes the old value into ``asu_resp``. The tracker
   entry is freed and the source's quota count drops.

Lines stay owned after use. A later atomic on the same line and word finds
the slot and issues without any home traffic. This is what makes the hot
counter cheap.

Chains and slot inheritance
~~~~~~~~~~~~~~~~~~~~~~~~~~~

On allocation the new line is compared with every valid chain tail in
parallel. A match links the new entry behind the tail. If the tail has
already issued, the new entry is head at once and takes the tail's slot.
When a head issues, its successor becomes head and inherits the slot index in
the same cycle. The successor may issue two cycles later, because the ALU
forwards its stage-two result to stage one for the same slot. Operations on
different slots issue back to back.

With eight cores hitting one counter and a quota of four entries each, all 32
entries sit in one chain, and one operation issues and retires every two
cycles.

Operand table
~~~~~~~~~~~~~

An entry keeps one 64-bit value, and a 32-bit CAS fits both its compare and
its new value there. A 64-bit CAS needs a second 64-bit value for the
compare, and an arm needs a place for the word that READ returns. These go to
an operand table of eight places beside the entries. A request takes its
place at allocation and gives it back when its entry retires.

While all eight places are taken, the tracker accepts no request at all,
including an atomic that needs no place. The ready to ingress is the AND of
two registers (a free entry and a free operand place) and never looks at the
request that ingress presents in the same cycle. Decoding the request there
would put a path from the ingress beat register through the tracker and back
to the core request ready, and in the tracker's layout piece that path
missed setup by 9 ps. The cost is latency for plain atomics only while eight
64-bit CAS or arms are in flight, so the hot counter and distinct-line
figures are unchanged.

The tracker RTL is split over four modules. ``asu_tracker`` holds the entry
table, the chains, the hand-over and the issue select. ``asu_tracker_lookup``
picks the head that looks up its line or allocates its monitor, and keeps the
response credits. ``asu_tracker_operand`` is the operand table. The fourth,
``asu_tracker_check``, exists only in simulation and checks arrival order, the
chains and the issue wait bound. The small pick, select and mux modules
(``asu_priority_pick``, ``asu_rr_pick``, ``asu_onehot_mux``) are shared
helpers.

Home agent
~~~~~~~~~~

``asu_own`` keeps eight slots. Each holds a line address, the index and value
of the one word in use, a state (free, acquiring, owned) and a few flags. A
slot is busy while a tracker head holds it or an operation on it is in the
ALU. Only idle slots are evicted. When a lookup finds every slot busy, the
least recently granted slot is marked for release after its current
operation, so no line waits forever.

Recalls follow one rule that keeps the home port free of deadlock and
livelock: after each GRANT, exactly one operation may issue on the slot
before a recall (or a forced release or flush) stops further issue. The slot
then waits for the write-back and answers RECALL_ACK with the final word. A
recall that finds no slot for its line, or a slot still acquiring, crossed a
RELEASE and is answered at once without data.

An atomic on another word of an owned line waits until nothing is in flight
on the slot, then releases the line with its word and acquires it again for
the new word in the same slot.

ALU
~~~

The ALU has two stages so that no stage holds more than one 32-bit add.
Stage one computes the low half of the add, the low compares and the low half
of the CAS match. Stage two finishes the high half and selects the result.
Every write-back also produces an internal notice for its line, because
writes to a line the ASU owns are invisible to the home.

Responses and credits
~~~~~~~~~~~~~~~~~~~~~

Each producer has its own short response queue in ``asu_resp``. The ALU's
queue has ``AluRspDepth`` (12) places, and the tracker keeps a credit counter
for it. A head takes its credit before it looks up its line, so an ACQUIRE is
never sent for an operation that could not complete. Responses leave in the
order in which they entered these queues, and an answer that waits in ingress
for a place counts its age only from its entry.

Monitor arms
------------

An arm travels in the tracker chain of its line as an entry of kind arm, so
it keeps its place among the atomics around it. When it becomes head, the
lookup stage offers it to ``asu_mon`` instead of ``asu_own``, and its monitor
(or the source's overflow slot) is allocated as pending before anything reads
the word. An arm that gets no monitor issues to the ALU without a slot and is
answered RETRY.

An allocated arm then looks its line up. ``asu_own`` hands it the slot when
the slot holds the arm's word, marks a slot that holds another word of the
line for a forced release (DR-6), and otherwise sends READ with the tracker
entry as its id once no release of the line is waiting. READ_DATA is written
into the arm's operand place, and the arm issues with that value in place of the slot word,
so both cases meet the same compare in ALU stage two. There the ALU resolves
the monitor. An arm whose value differs, or whose monitor was hit while
pending, is answered OK with the value. Otherwise it is armed, its response
place goes back to the tracker, its source's quota charge ends and the entry
retires. A compare-read writes its slot back unchanged and raises no notice.
Allocation costs an arm at the head of a chain two cycles more than an atomic.

``asu_mon`` keeps 32 exact monitors and one overflow slot per source in
flops. An exact monitor holds its line, source, tag, timeout and state. An
overflow slot holds only its tag, timeout, state and a 10-bit hash of its
line, and its allocation sets that bit of the 1,024-bit filter. The hash
XOR-folds the 34-bit line address in 10-bit pieces
(``line[9:0] ^ line[19:10] ^ line[29:20] ^ line[33:30]``), so 1,024
neighbouring lines never share a bit. Both notice ports (home and ALU) are
registered, compared with every live monitor and looked up in the filter, and
the results are registered again before they are applied. A pending monitor
is then marked hit and an armed one gets a wake. A filter lookup clears its
bit and takes every live slot with that hash, and an allocation in the same
cycle sets the bit again (DR-7). The ALU's resolution sees a hit that is
recorded or about to be applied, and a match still in the compare stage
reaches the monitor after it is armed, so no notice is lost in between. At
arming the timeout becomes a deadline on a shared 8-bit tick count. Wakes
leave through a round-robin pick and an output register at one per cycle,
four cycles after the notice.

Objects and waiters
-------------------

The object engine keeps one record per object in ``fakeram_256x128`` (domain,
held bit, mode, generation, count, limit, threshold, list head and tail),
protected by eight check bits of a SECDED code (Record protection below). Every
operation reads its record and writes it back, and the single port alternates
read and write slots, so one operation completes every two cycles. In the grant
cycle the arbiter picks a source and the SRAM read starts. In the registered
read stage the record comes from the SRAM, or from the write stage when the
operation ahead wrote the same object (the bypass). The SRAM word is checked
there, the head waiter's amount and next pointer are read from the pool, and
the adder operands are chosen (DR-10). The compute stage forms ``count + inc``,
``count + inc - sub`` and ``limit - count - inc``, each as a carry-save layer
and one carry-propagate adder, and issues at most one list command to the pool.
The write stage writes the record and drives the event outputs.

A request is taken from its port at the end of the registered read stage.
An operation that finds its object still owing a continuation pass is not
taken, and its port offers it again. A pass whose head waiter fits is
followed in the very next read slot by a continuation pass for its object,
so the takes freed by one post wake one every two cycles. When the arbiter
cannot grant it at once, the pass waits in a four-entry queue, and requests
for an object in that queue are held at the grant stage. A post and the takes
it frees are therefore one operation for the object (R-15).

A post owes that pass whenever two or more waiters are listed and the count
plus the amount covers the head, also when the post itself fails past the
limit or grants the head and leaves too little for the next waiter. Such a
pass usually finds nothing to do. It must still run, because the record that
the post wrote may be uncorrectable (ECC_INJECT with ARM alone makes it so),
and then the pass has to log ERR_ECC, turn the object off and answer the
waiters with ERROR.

The arbiter serves continuation passes first, then doorbells, then core and
APB operations. After four continuation or doorbell grants in a row while a
core or APB operation waits, it serves one of those, alternating between
core and APB (R-14). Room in the core response queue, the segment queue and
the continuation queue is checked at the grant, counting the operation in the
compute stage, so nothing stalls inside the pipeline. After reset a sweep
writes every record as an all-zero word, which is an off record and a valid
codeword, one every two cycles, and the readies stay low until it ends
(R-13).

The waiter pool holds 64 entries in flops (source, tag, object, amount, next
pointer, state free, parked, waking or flushed). An append takes the lowest
free entry, chosen one cycle ahead. A pop marks the head waking and queues a
segment of one entry (DR-4). A detach marks every parked entry of the object
waking by compare and queues one segment from head to tail, so arrivals of
the next generation start an empty list. A flush marks every parked entry of
the object flushed by compare, which does not trust the list pointers. The
walker loads one wake per cycle into its output register, following next
pointers from the segment head and stopping at its tail, and frees each entry
as it loads it. Flushed entries are woken with ERROR, lowest index first, in
cycles in which no segment waits.

Inside ``asu_sobj`` the arbiter (``asu_sobj_arb``), the registered read
stage with its record check and hold register (``asu_sobj_read``), the
decision of that stage (``asu_sobj_decode``), the compute stage
(``asu_sobj_exec``), the continuation queue with its holds at the grant
(``asu_sobj_cont``), the core response queue with the kept completers
(``asu_sobj_completer``) and the SRAM side with the reset sweep, the encoder
and the injection (``asu_sobj_ram``) are modules of their own.
``asu_sobj_check`` is a simulation model of the credit, the owed passes and
the park order, and is left out of synthesis. The waiter pool is
``asu_wait``.

Record protection
~~~~~~~~~~~~~~~~~

Each record is one 128-bit word. Bits 115:0 hold the record's data, bits
123:116 the eight check bits of a Hsiao SECDED code over those 116 bits, and
bits 127:124 are written 0 and never checked. The layout and the check matrix
are given in the interface specification (Record protection). Every column of
the matrix has an odd weight (3, 5 or 7 for a data bit, 1 for a check bit), so
two flipped bits always give a syndrome of even weight, which names no bit.
Each check bit is the XOR of 59 or 60 data bits. The matrix is a constant
table. ``doc/ecc_matrix.py`` writes it into ``asu_ecc_pkg`` (``EccColumn``),
into the table that the interface specification includes, and into the case
file of the codec's unit bench, and ``make lint`` fails when one of the three
differs from what the script writes. The encoder (``asu_ecc_enc``) and the
decoder (``asu_ecc_dec``) take the data width as a parameter. The proof-only
builds of the engine have fewer data bits and use the first columns of the same
table.

The write stage encodes the record from its own flops. ``asu_sobj_ram``
forms the word from the 116 data bits of the write-stage record and the
check bits of ``asu_ecc_enc``, with the unused bits 0, and the sweep after
reset writes all-zero words, which are codewords. Every operation writes its
record back, so any operation rewrites its word with fresh check bits, and a
corrected error is scrubbed by the operation that found it.

The registered read stage (``asu_sobj_read``) runs the decoder on the SRAM
word beside the decode, as it ran the parity check before. The decoder
encodes the stored data again, XORs the result with the stored check bits
and compares the syndrome with every column. The syndrome gives one of three
outcomes:

* Zero. The decode result goes to the compute stage as it always did.
* A column of a data bit, or a single check bit. The word is corrected. The
  read stage does not pass the operation on in that cycle. It loads the
  corrected data into a 116-bit hold register and keeps the operation, and in
  the next cycle it decodes the operation again from that register, with the
  head waiter looked up from the corrected head. The operation then completes
  exactly as it would have without the error, one cycle later.
* Anything else. The record is uncorrectable, and the decode chooses the
  uncorrectable action described below.

The port grants nothing while the read stage holds an operation, so the hold
costs the held operation one cycle and shifts every later slot by one. For
example, a doorbell beat granted in cycle g whose record has a flipped count
bit is checked in g + 1, decoded again from the hold register in g + 2 and
computed in g + 3, and the next operation, which would have been granted in
g + 2, is granted in g + 3. The hold register and the bypassed record are
muxed first, both from flops, so the SRAM data passes one mux level on its
way into the decode, as before. The two muxes of the record and the head
have select flops of their own, loaded with the hold and bypass flags, so
that the hold flag drives only a few gates. In the first synthesis of ECC the
hold flag drove the whole record and the head lookup, and the buffer chain on
that net left the read stage 51 ps short of the period. The correction itself (syndrome to bit to
XOR) feeds only the hold register, and the hold register loads whenever the
first read cycle of an operation is not a bypass, so its enable comes from
flops too. A load that no hold follows is harmless, because the register is
read only in the hold cycle. The decode of a word that will be held sees
uncorrected data, so the decode's assertions skip that cycle. The second
head-waiter lookup of the pool, which serves the bypassed record, serves the
hold register too.

Whether an operation is taken from its port is still decided in its first
read cycle. A squash (an object that owes a continuation pass, or a core
operation behind an owed completer's answer) depends on the bypass select
and on the operation in the write stage, never on the syndrome. The port
readies are therefore as fast as before, and the hold is only ever entered by
an operation that has been taken. ``HoldFromSram_A``, ``HoldOneCycle_A`` and
``OperationsKept_A`` in ``asu_sobj_read`` check that a hold follows only an
accepted SRAM read, lasts one cycle and neither loses nor doubles an
operation.

A record taken from the write stage by the bypass is newer than the SRAM
word and clean by construction, so it is not checked and never held. If the
hold register loaded the SRAM correction for a bypassed operation, a take
right behind a post would decode the count from before the post and lose the
post (DR-26). The injection (below) flips bits only in the word written
to the SRAM, so the record in the write stage carries it only as a mask.
``asu_sobj_ram`` classifies that mask as the decoder would classify the
word when the injection enters the write stage with its operation. Flips of
unused bits count for nothing, two flips of the same bit cancel, one
codeword bit is a correction and two distinct codeword bits are
uncorrectable. A bypassed operation with a corrected class is reported as a
correction without the extra cycle. With an uncorrectable class it takes the
uncorrectable path with the domain bits of the mask applied to the record,
exactly as the SRAM path would keep them (DR-30).

An uncorrectable record takes the path that a parity error took in release
1.0. A core operation is answered ERROR and a doorbell beat fails its
burst. The error is logged as ERR_ECC with the operation's source and tag (0
for a doorbell beat, a command, a scrub and a continuation pass). The record
is written off with the domain bits as stored, flipped ones included, the
object's waiters are flushed with ERROR, a kept completer is answered ERROR
in the same operation (DR-29), and for an object below 16 the write stage
reports an abort trigger to the link. An OBJ_CMD WRITE decodes
as a write whatever the class, so it replaces an uncorrectable record
without an error and reports a move, which clears the object's THRESH_PEND
bit. The domain compare, the mode checks and everything else of an
operation see only corrected data.

The patrol scrub lives in the register block. ``asu_csr_ecc`` counts monitor
ticks while SCRUB.ENABLE is set and makes a scrub pending at every
INTERVAL-th tick, for the object in SCRUB.NEXT. A scrub that falls due while
one is pending is dropped, so NEXT never skips an object. The pending scrub
is offered on the engine's command port whenever no OBJ_CMD holds it, and
``asu_sobj_arb`` turns it into a scrub operation in the OBJ_CMD's place of
the rotation. A scrub therefore gets the OBJ_CMD's wait bound under any
doorbell flood (DR-27). The port stays with the scrub until its done, and
when a scrub ends with both an OBJ_CMD and a new scrub waiting, the OBJ_CMD
goes first, so an OBJ_CMD waits behind at most one scrub. In the engine a
scrub reads the record, makes no mode, limit or domain check and writes the
record back unchanged, which clears a single error and counts it. An
uncorrectable record takes the path above and is logged with source and tag
0. A scrub answers nobody, so scrubbing an off object or another domain's
object logs nothing (DR-28). It meets the continuation rule and the bypass
like any other operation.

``asu_csr_ecc`` also holds ECC_INJECT, ECC_COUNT, ECC_LAST and the CORRECTED
bits of IRQ_STATUS and IRQ_ENABLE, which ``asu_csr`` decodes and routes to
it (see Configuration registers in the interface specification for the
fields). It resolves ECC_INJECT into two bit positions of the word, and
with USE_A and USE_B both 0 these are check bits 0 and 1, so ARM alone gives
an uncorrectable error where PARITY_INJECT gave a parity error in release
1.0, at the same offset. ARM clears when the engine reports that the
injected word was written (``inject_done_o``). The injection enters the
write stage with the operation that is in the compute stage while ARM is
set, so it lands on the next record written after the arming write, whatever
operation writes it. The write stage reports each correction with its object
(``corrected_valid_o``), and the register block counts it, saturating at
0xFFFF, keeps the object in ECC_LAST and sets CORRECTED.

The encoder is eight XOR trees of 59 or 60 inputs from the write-stage
flops, about as deep as the two parity trees it replaced. By our count the
syndrome adds one XOR level to the old parity check on the SRAM output, and
the class adds a compare of the 8-bit syndrome with 124 columns. The design
review put the cost at about 3,000 cells and 200 flops (DR-31). ``make
synth`` of the ECC tree gave 160,723 cells, 2,683 more than the tree before
it, and ``asu_sobj`` grew from 10,049 to 12,115 cells.

Doorbell port
-------------

``asu_dma`` has a two-entry address queue per direction that decodes each
burst on acceptance (window, size and burst type), and the head of the queue
is walked one beat at a time. A registered slot arbiter gives the next cycle
to the write or the read half, alternating when both can go, and the write
slot is the W ready itself. It is granted only when the two-entry engine
request queue has room, so a beat taken on W is never held back or dropped.
A write beat is classified as it arrives: sent to the engine, ignored (low
strobes clear), failed and logged here (partial strobe, index past
``NumObjects``, past the window end), or dropped with its refused burst.

A four-entry table keeps each write burst from its first beat until its B
leaves, with the count of its doorbells still at the engine and its response,
so B leaves in AW order once the count reaches zero. Engine results come back
in issue order, and a small ticket queue steers each one to its burst or to
the read half. The engine result has no ready, so a read beat is issued only
while the two-entry R queue has room for it, counting the reads in flight.

Ring objects
------------

A DMA ring used to need two objects' worth of work from a consumer: a TAKE
on a credit object, and then an AMOADD on a head counter to learn which slot
it got. That is two round trips, and two consumers can get their slots in the
opposite order to their credits. A ring object is a fifth mode (``MODE_RING``,
4) of an ordinary object that does both in one operation. It needs no unit of
its own, only wider fields in the object engine, the register block and the
package.

A ring of size S keeps count (filled slots) and head (the oldest filled slot)
and derives tail as (head + count) mod S. S is at most 65,535, so the limit
word only needs its low half for the size, and we keep head in its high half.
The third mode bit came from the record's reserved bits, so the record stays
within the data bits of its code (Record protection).

A ring behaves as a credit object whose grants also carry slot indices. The
decode in the registered read stage treats it as credit for POST, TAKE,
TRY_TAKE, continuation passes and doorbell writes, with the size as the bound
of the limit and amount checks. It also forms tail and head - S there, from
the record it already holds. The compute stage then adds the granted amount
to head and to head - S beside the count's sums and picks the one that is in
range. Head is below S and a granted amount is at most S, so one conditional
subtract is always enough, and the stage keeps the depth of one 32-bit add
and compare.

Every pop on a ring carries the head of that moment into the waiter pool,
where the single-entry segment holds it until the walker turns it into the
wake, with the slot index in ``data[63:48]``. Parked takes are granted one per
pass in list order, as for credit, and each pass moves head on by the
waiter's amount, so one post hands out a contiguous run of slots.

As an example, take a ring of 4 slots served by one DMA channel and two
cores. Software writes object 9 with OBJ_MODE = 4, OBJ_LIMIT = 4, OBJ_COUNT =
0 and OBJ_RING.HEAD = 0. Core A sends TAKE 1 and core B TAKE 2, and both park
because the ring is empty. The DMA channel fills slot 0 and rings the
doorbell with 1. The post's pass wakes A with slot 0 and moves head to 1.
B's take of 2 does not fit, so B waits. The channel fills slots 1 and 2 and
posts 2, which wakes B with slot 1 (it owns slots 1 and 2), and head moves to
3. Next lap, a TAKE 2 after a post of 2 gets slot 3 and owns slots 3 and 0.
Software that wants to change the threshold mid-lap reads the object with
OBJ_CMD READ, which loads head and tail into OBJ_RING, changes OBJ_THRESHOLD
and writes it back, and the ring carries on at slot 3.

Combined barriers
-----------------

A combined barrier counts in two levels (see Combined barriers in the
interface specification). The object engine counts each cluster's own
participants on an ordinary barrier record, and ``asu_link`` counts member
clusters at the root. The two units meet at three narrow points. The engine
reports a local completion or an abort trigger to the link, the link owes the
engine a release or an abort operation, and the link's ``combined_o`` vector
tells the engine which of objects 0 to 15 are combined.

The link never waits. It accepts a message from the fabric in every cycle,
and the message only sets bits in the link table. Whatever the link has to
send, to the fabric or to the engine, stays in the table as owed bits until
there is room. An owed message costs one bit until it is sent, so the table
cannot overflow however long the fabric holds the output, and no chain of
waiting can form between ASUs through the fabric.

Link table
~~~~~~~~~~

``asu_link`` keeps 16 entries of 24 bits in flops, each in an
``asu_link_entry``:

================  ====  ==============================================================
Field             Bits  Use
================  ====  ==============================================================
enable            1     configuration from LINK_CFG
root              2     configuration from LINK_CFG
mask              4     configuration from LINK_CFG
epoch             4     configuration from LINK_CFG
generation        1     at the root the generation being collected, at another member
                        the generation of the last local completion
arrived           4     members counted so far (root only)
owed              4     one bit per destination owed a message
owed_abort        1     the owed messages are ABORTs
local_owed        1     an operation on the object is owed
local_abort       1     the owed operation is an abort, otherwise a release
local_generation  1     the generation the owed release names
================  ====  ==============================================================

A LINK_CFG write reaches the table as a request from flops in the register
block, with the written fields and a keep mask for the bytes whose strobe was
clear. The addressed entry merges the kept fields from its own configuration,
refuses a value without the root or this cluster, and holds the request while
it still owes ABORTs or an abort operation, because the write clears its
state. The entry is written at the edge that takes the request, and the
answer (done, with refused where that applies) comes from flops in the next
cycle. The register block drives the request straight from its flop, so it is
still up in the answer cycle and falls in the cycle after. The link ignores it
while its own answer flop is set, so the entry is not written twice and an
abort that lands in the answer cycle acts on the written value. The register
block ends the APB transfer in the cycle after the answer, two cycles after
the write.

An entry applies the updates of one cycle in a fixed order: the register
write, the hand-offs to the output and operation registers, the engine's
event and then the received message. Each is judged against the state that
the one before left. A LINK_CFG write and a message in one cycle therefore
meet the written entry, and when the root's own completion and the last
ARRIVE come in one cycle, both count and the second completes the mask.

The generation of a RELEASE is not stored. The root sends the inverse of the
generation it now collects. That is safe because the entry cannot flip again
before every member, the slow one included, has arrived for the next
generation, and the slow one cannot before it has had its RELEASE.

Owed messages
~~~~~~~~~~~~~

One output register drives ``link_out_o``. A round-robin pick
(``asu_rr_pick``) over the entries that owe something chooses the entry,
and a priority encoder takes its lowest owed destination. The message is built
from the entry (the kind from owed_abort and from whether this cluster is the
root, then the entry's epoch and generation) and loaded at the same edge that
clears its owed bit. Every message carries the epoch, so that a receiver drops
one left over from an earlier configuration (DR-14). The register reloads in
the cycle its message is taken, so a fabric that keeps ready high takes one
message per cycle. An entry offers nothing in a cycle in which it is written,
so a message is never built from a configuration that the write replaces.

Owed operations
~~~~~~~~~~~~~~~

Owed releases and aborts go to the object engine through one operation
register, picked round robin in the same way, one operation at a time. An
operation stays attached to its entry until the engine takes it, and the
entry's local_owed clears then. A register write, an abort or a new release
of the entry in the meantime detaches it. The detached operation still runs,
because a valid request is never withdrawn, but its acceptance no longer
clears what the entry owes by then. This is how an abort that meets a
release already presented lets the release run first and then presents the
abort.

``combined_o`` is high while an entry is enabled and also while it owes its
object an operation. After an abort has disabled the entry, the object thus
stays combined until the engine takes the abort operation, and an arrival in
that window parks or is counted instead of releasing the list as a local
barrier would. Without this rule, an arrival between the received ABORT and
the abort operation could complete the local count and release the parked
arrivals with OK, although the barrier has failed in another cluster
(DR-15).

Input checks and logging
~~~~~~~~~~~~~~~~~~~~~~~~

A message taken from ``link_in_i`` is registered and checked against its entry
in the next cycle. The check is a 16-to-1 select of the entry, compares of 2-
and 4-bit fields and a 4-bit mask update, and registering the message first
keeps the wires from the fabric out of that path. Kind and destination are
checked before the entry is selected, and the entry then applies the checks in
the order of the interface specification.

The link has two error ports, which ``asu_top`` connects as error sources 3
and 4 of ``asu_csr``. Port 0 logs what a received message caused (every drop,
and an accepted ABORT), and port 1 what an engine event caused (an abort
trigger, and a root completion of another generation). At most one message
and one event reach the table per cycle, so each port has at most one log per
cycle, and an assertion checks this. Logs are registered before they leave,
and the ERR_ABORT address is formed at the output from the barrier index and
a copy of OBJ_BASE that the link registers every cycle, so that no path runs
from the register block through the link back into the error log.

Object engine
~~~~~~~~~~~~~

The record's held bit is one of its reserved bits, so it travels with the
record through the bypass and every operation sees it in pipeline order. The
held rules apply to every held record. Only a barrier record of an object
below 16 whose ``combined_o`` bit is set starts a new held generation. While
a record is held, doorbell arrivals count on up to the limit, and a release
that finds the count at the limit clears it, keeps the record held and
reports the next generation complete at once. A member whose participants
are all doorbells therefore never loses its next frame (DR-13).

The core arrival that completes a local count is kept in flops, a valid bit,
a 5-bit source and a 6-bit tag for each of the 16 combined objects, rather
than in the waiter pool. Its own parked peers may hold the last pool entries
for the whole remote round trip, and a completer that needed an entry could
then never complete the barrier (DR-16). The kept completer is answered
through the engine's response queue, with OK by the release, or with ERROR by
an abort operation, an OBJ_CMD WRITE or an uncorrectable record.

Link operations enter the arbiter through a port of their own with the
highest priority, ahead of continuation passes and doorbells. There is at
most one per barrier and generation, so they cannot starve anyone. A link
operation is granted only with room in the core response queue for the kept
completer's answer. A release detaches the whole list as one segment with
OK, as a local barrier release does, and the walker wakes it. Detach marks
every parked entry of the object as waking in the same cycle, so a flush by
object index while the list is still being walked never finds them (DR-17).
An abort operation writes the record off and flushes the object's waiters
with ERROR.

The write stage registers at most one event per operation for the link: a
completion (barrier index and generation), or an abort trigger for an
OBJ_CMD WRITE or an uncorrectable record of an object below 16. The link
ignores a trigger for a disabled entry, and events are never back-pressured.

Combined-barrier budgets
~~~~~~~~~~~~~~~~~~~~~~~~

==================================  ======  ===============================================
Budget                              Target  How the design meets it
==================================  ======  ===============================================
completing arrival's compute stage  4       event register in the write stage 1, entry
to ARRIVE valid on ``link_out_o``           update 1, output register 1, so 3
last ARRIVE accepted to first       4       input register 1, entry update and flip 1,
RELEASE valid                               output register 1, so 3
RELEASE accepted at a member to     10      input register 1, entry update 1, operation
first wake valid on the core                register 1, then as for a doorbell operation
response port                               SRAM read 1, registered read 1, compute and
                                            detach 1, segment and walker 1, response
                                            queue 1, output 1, so 9
==================================  ======  ===============================================

These are counts of the design's stages. The member's figure leaves one
cycle for the object engine's port, which alternates read and write slots.
The link table is 384 flops, its message, operation and log registers add
about 100, and the kept completers add 192 in the engine.

Software domains
----------------

Domains let software of several safety levels share one ASU. The manager
(the software that owns APB) puts sources, AXI IDs and objects into four
domains and caps what each domain may hold of the tracker, the waiter pool
and the exact monitors. We built it so that no pipeline stage gets deeper.
Every new decision is a compare of flops at the point where the resource is
allocated or the record is read.

====================  ===============================================================
Where                 What the domain does there
====================  ===============================================================
``asu_csr_domain``    source and AXI-ID maps, caps, use view, violation counts and
                      the domain tags beside THRESH_PEND
``asu_ingress``       looks the source's domain up in the decode stage beside the
                      quota, charges tracker entries and answers RETRY at the cap
``asu_tracker``       keeps the domain per entry and hands it back at retire
``asu_dma``           takes the AXI ID's domain when AW or AR is accepted
``asu_sobj``          compares the operation's domain with the corrected
                      record's in the registered read stage
``asu_wait``          keeps the domain per pool entry and charges pool entries
``asu_mon``           keeps the domain per exact monitor and charges monitors
``asu_csr``           the OBJ_MODE domain field (in ``asu_csr_obj``), IRQ_STATUS.DOMAIN
                      and one threshold line per domain
====================  ===============================================================

The domain of a record uses two of its reserved bits, so the record's data
grew from 114 to 116 bits, which the code's eight check bits still cover in
one 128-bit word. An uncorrectable record keeps its domain bits as stored, so
the object normally stays with its owner, turned off. A flipped domain bit
among the two flips moves it to another domain, and the manager then assigns
it again (DR-30).

Each charge is counted where the resource is allocated and returned only when
the entry is physically free again. A barrier release or a flush marks a
whole list for waking at once, but its entries go back to the pool one per
cycle as the walker hands their wakes on, and only then does their domain get
its charge back. The monitor unit can free two exact monitors in one cycle,
one at a resolution and one at a wake pick, and returns both charges then.
Counting at the detach instead would let a domain park a second list while
the first still drains, and take entries that another domain was promised
(DR-23). So DOMAIN_USE always equals what a
domain occupies, which the assertions of each unit and of ``asu_top`` check.

A tracker cap of 32 or more is no cap. At the reset values every domain may
then fill the tracker, and a full tracker stalls the request channel exactly
as before domains existed, instead of answering RETRY (DR-24).

Domain errors do not take the first-error record. An aggressor that pokes a
victim's objects would otherwise hide the victim's own uncorrectable error
behind its domain errors. They go to a saturating count per domain and the
IRQ_STATUS.DOMAIN bit instead.

Setting up two domains
~~~~~~~~~~~~~~~~~~~~~~

As an example, take a cluster where the radar safety monitor runs on cores 6
and 7 (sources 6 and 7) and one DMA channel (AXI ID 15), with a frame barrier
and a ring of its own (objects 200 and 201). Everything else stays in domain
0. Right after reset every domain may use the whole of each resource, so the
manager first splits the resources and then moves the sources, the channel
and the objects:

1. DOMAIN_LIMIT[0] = 0x0018_1C38 (56 pool entries, 28 monitors, 24 tracker
   entries) and DOMAIN_LIMIT[1] = 0x0008_0408 (8, 4 and 8). DOMAIN_LIMIT[2]
   and [3] = 0, so the caps add up to the size of each resource.
2. SRC_DOMAIN0 = 0x0000_5000 (sources 6 and 7 in domain 1) and DMA_DOMAIN =
   0x4000_0000 (AXI ID 15 in domain 1).
3. OBJ_CMD WRITE of objects 200 and 201 with OBJ_MODE.DOMAIN = 1, the barrier
   with limit 2 and the ring with its size.
4. IRQ_ENABLE[3] = 1, so that ``irq_threshold_o[1]`` tells the safety cores
   about their own thresholds, and IRQ_ENABLE[2] = 1, so that the manager
   hears of domain errors on ``irq_error_o``.

If a task in domain 0 now posts to object 201 by mistake, it gets ERROR, the
ring is untouched, DOMAIN_VIOLATION[0] reads 1 and ``irq_error_o`` rises. If
domain 0 parks 56 takes, its next take gets RETRY, while a safety core can
still park at its barrier or on its ring, because 8 pool entries stay theirs.

Budgets
-------

=============================  ===============================================
Target                         How the design meets it
=============================  ===============================================
hot counter, 1 retire per 2    slot inheritance in the issue cycle and
cycles                         forwarding two cycles apart
distinct lines, 1 per 4        eight slots held about 30 cycles each with a
cycles with a 24-cycle home    24-cycle home, ACQUIRE the cycle after the miss
wake within 10 cycles          six cycles from a core post and seven from a
                               doorbell beat to the wake at the port, six
                               from a notice (``make test``)
area under 40,000 um2          21,596 um2 of standard cells and one
                               fakeram_256x128 of 1,376 um2 in the full
                               instance (``make synth``)
533 MHz                        one 32-bit add per stage, registered SRAM
                               output, registered CAM compares, +190.6 ps
                               of WC setup slack after synthesis in the full
                               instance (``make synth``) and +172.0 ps in the
                               reduced build (``make synth
                               SYNTH_BUILD=reduced``)
=============================  ===============================================

Layout
------

The full instance synthesizes to 160,723 cells (``make synth``) and the
reduced build of 64 objects and 8 monitors to 144,879 cells and 19,419 um2
(``make synth SYNTH_BUILD=reduced``). The two are close because the tracker,
the waiter pool and the filter keep their sizes in both. Both are far above
the 40,000 cells up to which the specification has ``make pnr`` take a whole
instance, and above what the flow routes in a few hours here. So ``make pnr``
lays the block out unit by unit at the shipped sizes, with the one
``syn/config.mk`` and the one ``syn/constraints.sdc``. Each unit is a piece of
its own, and ``asu_sobj`` carries its waiter pool and the object table macro.
The reset synchronizer and the AND of the idle flags stay in ``asu_top`` and
belong to no piece.

A piece sees the rest of the block only through the delays on its ports, so
we give every signal that crosses a unit boundary one boundary time t. The
unit that drives the signal must deliver it by t, so its output delay is the
period minus t. Every unit that receives it may assume it arrives at t, so
its input delay is t. A path that runs through several units is then cut
into segments, each of which fits its own window, and the whole path fits
the period as long as every piece meets its own timing.

We take t from the synthesized full instance. ``make budgets`` reads the
netlist of ``make synth`` with the units kept as modules, and for each
boundary signal takes two figures at its driver: the latest arrival a and the
longest delay q still to come, which is the period T less the earliest
required time. The worst path through the driver is a + q long, and t = T a /
(a + q) cuts it where the driver's share of the period falls. Every unit on
that path gets its synthesized delay stretched by T / (a + q), so a unit that
only passes a handshake through (the arm allocation answer of ``asu_mon``,
say) keeps a margin as well. A first version split the slack of each
boundary in half, which gives such a unit exactly its synthesized delay and
nothing for layout.

Where the signal comes from a port of ``asu_top``, that port's input budget
is already fixed, so t is a and the receiving unit keeps all the slack. Where
the signal goes to a port of ``asu_top``, t is the required time for the same
reason. A signal that is constant in the assembled block gets 0, because it
has settled before any edge. Such signals are common: the register block ties
off the unused fields of its configuration bus, which the other units still
see as inputs, so their piece would otherwise time paths that never switch.
A signal that nothing timed observes gets half the period, or its arrival
if that is later. Such a signal still has an arrival at its driver, which
tells it from a constant (the tracker's issue word bits, which the ALU
ignores, are an example). The reset gets a tenth of the period in every
piece, because it comes from one flop and each piece buffers its own reset
tree. The times are written to
``syn/budgets.tcl``, which is generated and committed.

The rule stretches the synthesized delay of each segment, but it reserves
nothing for the input and output buffers that the flow places at the ports of
a piece, about 60 ps at WC for one crossing. A unit that passes a signal
through a few gates between two ports, or closes a path a few gates after its
input, can therefore miss in layout although the whole path has slack. We met
this on the LINK_CFG write. With the merge of the unstrobed bytes and the wait
for an owed abort in the register block, the write ran from the link table's
read port through ``asu_csr`` back into the table. The register block now
sends the written fields, a keep mask and the request from flops, and each
link entry merges, checks and holds its own write, so no part of the path
crosses a piece twice. The refusal answer then still left ``asu_link`` from the
merge and check of the entry and closed into the PSLVERR register of
``asu_csr`` a few gates after its input, where the layout missed by 14 ps.
``asu_link`` now registers its answer, and ``asu_csr`` takes PREADY and
PSLVERR from that flop at the cost of one more wait state on a LINK_CFG
write. The third layout of ``asu_csr``, with the registered answer, missed
setup at WC by 9.1 ps on the feedthrough from ``link_cfg_write_done_i`` to
``link_cfg_write_o`` (``make pnr UNIT=asu_csr``). There the register block
masked its request with the answer, and the port buffers and one gate did not
fit the window that the budget left the feedthrough. The request now comes
straight from its flop and the link ignores it in the answer cycle (Link
table), which leaves the APB timing as it was.

For hold, every unit assumes that its inputs may change right at the clock
edge and promises the same of its outputs, so the minimum input and output
delays between units are zero. The ports of ``asu_top`` follow the boundary
rule of the cluster instead. The blocks around the ASU change their outputs
no earlier than 50 ps after the edge, and they count on the ASU for the same
50 ps, so ``asu_top`` has a minimum input delay of 50 ps and a minimum output
delay of -50 ps, which fails any output that changes earlier. A piece output
that is an output of ``asu_top`` takes the same -50 ps, and the flow adds the
hold buffers it needs in that piece (a valid flop of ``asu_resp`` driving
``core_rsp_valid_o``, say). A piece input that is an input of ``asu_top``
keeps the stricter zero. In a piece these delays count from the clock at its
first register, as all its port delays do (below), so the edge of the boundary
rule is the edge as the ASU's flops see it. ``make budgets`` lists these ports
per unit in ``syn/budgets.tcl`` beside the boundary times, and
``make pnr-report`` gives the worst hold slack at them at each corner.

Pieces are timed with propagated clocks, and a clock edge reaches the flops
of a small piece about 75 ps after the clock port at the fast corner and
150 ps at the slow one. The port delays therefore count from the clock pin
of the piece's first register, not from the clock port. In the assembled
block the unit at the other end hangs on the same tree, so it launches and
captures with about that latency too. Counted from the clock port instead,
every input of the first trial run needed the whole tree latency in hold
buffers, and the flow gave up. The rule assumes that the assembled tree
reaches every unit with about the same latency, within the skew of one
piece. Note that hold between two pieces has no margin for more. The driving
piece promises only that its output changes after the edge at its own first
register, and the receiving piece assumes the edge at its own, so a receiving
unit whose flops see the edge later than the driver's loses that difference
from its hold slack.

The flow repairs setup and hold on its estimate of the wires after global
routing, which the extracted wires of the routed piece miss by a few ps. We
ask the repair for 15 ps of setup margin and 20 ps of hold margin
(``syn/config.mk``), so that the routed piece still meets both. ``asu_sobj``
asks for 30 ps and 40 ps, because its route took about 17 ps of setup slack
off the compute stage and 20 ps of hold slack off the macro's write-data
pins. The sign-off run of ``make pnr-report`` times the routed piece against
the SDC and the budget file of the tree it runs from, not the copy that the
flow kept, so a piece laid out before the budgets were generated again is
checked against the current ones.

Paths through a piece
~~~~~~~~~~~~~~~~~~~~~

``make feedthrough`` (``syn/feedthrough.tcl``) lists every combinational path
from an input to an output of a piece in the netlist of ``make synth``, with
the delay inside the piece on the worst path between the two ports. A short
path of this kind is what missed on the LINK_CFG write. Its window is about
its synthesized delay, and layout adds a port buffer at each end, so a
feedthrough of one or two gates leaves the flow nothing to repair with. Long
ones get a share of the period that the buffers hardly dent.

We removed the short ones that land in another piece's logic where that took
a small change. The LINK_CFG request leaves ``asu_csr`` from its flop (Link
table), and ``asu_link`` forms the ERR_ABORT address from its own copy of
OBJ_BASE (Input checks and logging), so OBJ_BASE no longer runs through the
link into the error log of ``asu_csr``. The paths below remain. The delays
are those of ``make feedthrough`` on this tree at the slow corner before
placement.

.. list-table::
   :header-rows: 1
   :widths: 10 25 22 43

   * - Piece
     - From
     - To
     - Reason
   * - ``asu_own``
     - ``lookup_*``, ``issue_*``, ``slot_held_i``, ``home_rsp_*``,
       ``home_req_ready_i``, ``home_rel_ready_i``, ``flush_i``
     - ``lookup_ack_o``, ``lookup_slot_o``, ``lookup_read_o``,
       ``slot_clear_o``
     - The home agent answers a tracker lookup in the cycle it is asked,
       which the hot-counter rate needs. These paths take 150 to 700 ps
       inside the piece.
   * - ``asu_own``
     - ``flush_i``
     - ``flush_busy_o``
     - One OR gate (48 ps) from the register block's flush pulse back to its
       status bit. Removing it needs ``asu_csr`` to count its own pulse as
       busy, so that ``asu_own`` can report busy from its flop alone.
   * - ``asu_mon``
     - ``alloc_i``, ``dom_cfg_i``
     - ``alloc_ok_o``, ``alloc_handle_o``
     - The arm allocation is answered in the cycle the tracker asks
       (330 to 410 ps).
   * - ``asu_mon``
     - ``resolve_valid_i``, ``resolve_handle_i``
     - ``resolve_hit_o``
     - The ALU's compare result is resolved in the cycle it arrives
       (640 ps).
   * - ``asu_ingress``
     - ``cfg_i``, ``dom_cfg_i``
     - ``trk_valid_o``, ``trk_req_o``, ``sobj_valid_o``, ``sobj_req_o``,
       ``core_req_ready_o``
     - The request decode compares against the configuration, which changes
       only with a register write (280 to 520 ps).
   * - ``asu_ingress``
     - ``trk_ready_i``, ``sobj_ready_i``, ``rsp_ready_i``, ``init_busy_i``
     - ``core_req_ready_o``
     - The core port's ready ends at a port of ``asu_top``, not in another
       piece (140 to 250 ps).
   * - ``asu_ingress``
     - ``init_busy_i``
     - ``sobj_valid_o``
     - Two gates (90 ps) between the object engine's sweep flag and its own
       request input. A registered flag would answer RETRY for one more
       cycle after the sweep, and a check in the engine would change
       ``asu_sobj``.
   * - ``asu_tracker``
     - ``done_valid_i``, ``done_entry_i``
     - ``free_valid_o``, ``free_domain_o``
     - The domain charge goes back to ingress on the edge that retires the
       entry, which the tracker-use check of ``asu_top`` (TrackerUse_A)
       relies on. One buffer (44 ps) on the valid, the entry's domain
       through a 32-way mux (500 ps).
   * - ``asu_resp``
     - ``core_rsp_ready_i``
     - ``alu_sent_o``
     - The source's quota comes back on the edge its ALU response leaves.
       One gate (73 ps) after a port of ``asu_top``, whose input budget is
       fixed. A registered release would hold a source at its quota for one
       more cycle.
   * - ``asu_link``
     - ``reg_index_i``
     - ``reg_cfg_o``, ``reg_state_o``
     - The read port of LINK_CFG and LINK_STATE, a 16-way mux (370 to
       390 ps). A register here would add a wait state to every read.
