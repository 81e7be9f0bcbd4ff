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
   asu_ingress, asu_alu, asu_sobj, asu_wait, asu_mon --> asu_resp --> core response

The far-atomic path (``asu_ingress``, ``asu_tracker``, ``asu_own``,
``asu_alu``, ``asu_resp`` and ``asu_csr``) is built. The object engine
(``asu_sobj``), the waiter pool (``asu_wait``), the monitor unit
(``asu_mon``) and the doorbell port (``asu_dma``) are designed but not built
yet. The README's known-issues list says what the block answers in their
place.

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
order in which they became ready.

Objects, waiters, monitors and doorbells
----------------------------------------

These units are planned as follows.

``asu_sobj`` keeps one 128-bit record per object in one single-port SRAM
macro (fakeram_256x128 on ASAP7) behind ``asu_ram_sp``. An operation is a
read, a registered read stage (parity check and head-waiter lookup), a
compute stage with one 32-bit add and compare, and a write. The port
alternates read and write slots, so one operation completes every two cycles.
Back-to-back operations on one object take the pending record from the
pipeline.

``asu_wait`` holds the 64-entry waiter pool in flops as per-object linked
lists. Released waiters leave as segments with head and tail pointers, and a
walker turns one entry per cycle into a wake response.

``asu_mon`` has 32 exact monitors and one overflow slot per source backed by
a 1,024-bit hashed filter. Notices from the home and internal notices from
the ALU are matched every cycle.

``asu_dma`` turns each AXI4 write beat into one doorbell operation and sends
the B response once every beat of the burst has been applied.

Budgets
-------

=============================  ===============================================
Target                         How the design meets it
=============================  ===============================================
hot counter, 1 retire per 2    slot inheritance in the issue cycle and
cycles                         forwarding two cycles apart
distinct lines, 1 per 4        eight slots held about 30 cycles each with a
cycles with a 24-cycle home    24-cycle home, ACQUIRE the cycle after the miss
wake within 10 cycles          seven cycles on the object path, four from a
                               notice (planned)
area under 40,000 um2          about 19,000 flops in the full instance
533 MHz                        one 32-bit add per stage, registered SRAM
                               output, registered CAM compares
=============================  ===============================================
