Yeppoon-ASU verification
========================

The top-level testbench (``tb_top`` in ``dv/tb``) drives the real ``asu_top``
through all of its ports and checks every response, every home message and
the final memory against one transaction-level reference model. The bench
and the model were written from the interface specification and the port
list only. Every expected value comes from the model or from values the test
computes itself, never from the design.

The bench is module-based SystemVerilog run by Verilator with ``--timing``.
Bus-functional models are clocked processes fed from queues, and the tests
are tasks that fill those queues, set knobs and wait for the model to report
that everything is answered.

Bench structure
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Contents
   * - ``tb_pkg.sv``
     - Shared bench state (knobs, requester queues, statistics, cover
       counters), the random request generator and the reference model
       class ``asu_ref_model``.
   * - ``tb_core.sv``
     - One requester. Instances 0 to 7 are the core models, instance 8 is
       the directed requester used by the tests.
   * - ``tb_req_arbiter.sv``
     - Round-robin merge of the nine requesters onto the one request channel.
   * - ``tb_home.sv``
     - Directory home node with two caching cores.
   * - ``tb_apb_master.sv``
     - APB4 requester with ``read`` and ``write`` tasks.
   * - ``tb_axi_master.sv``
     - AXI4 requester with write and read bursts on any ID.
   * - ``tb_top.sv``
     - The design, the models, port monitors, reset checks, the watchdog and
       the helper tasks of the tests.
   * - ``tb_tests.svh``
     - The tests, included into ``tb_top``.

Core models and the request channel
-----------------------------------

Each core model draws atomics from the test's operation weights (the nine
AMOs and CAS, 32 or 64 bits) on addresses from the test's pool, or on a fresh
line for every request in the distinct-lines measurement. Operands mix random
values with the sign boundaries, 0, all ones and small numbers, and 32-bit
operands carry random upper bits that the design must ignore. About two in
three CAS requests use the last value the core saw at that word, so both CAS
outcomes occur. A core keeps at most ``max_outstanding`` requests, uses its
own four sources (core ``i`` sends as ``i``, ``i + 8``, ``i + 16`` and
``i + 24``) or only source ``i``, and never reuses a source and tag before
the answer. A request answered RETRY is sent again with the same source and
tag after a random delay.

The arbiter keeps a beat on the channel until it is taken, so valid and the
payload stay stable. The first beat of a 64-bit CAS keeps the channel for its
requester until the second beat has been transferred, even across idle
cycles. The directed requester can send raw beats, which is how the tests
break CAS pairs on purpose.

The response channel has its own ready, drawn each cycle from
``rsp_ready_pct`` or held low by ``rsp_stall``. It never looks at the request
channel.

Home model
----------

The home keeps the memory of the slice, 8 bytes a word, filled on first use
from a hash of the seed and the address. For every line it keeps a directory
entry: shared and modified bits for each of the two caching cores, whether
the ASU holds the line and which word, whether an ACQUIRE is waiting, and
whether a recall is open. Work on one line is served in order from a queue,
and each item waits until it is due:

* ACQUIRE: write back and invalidate the cores' copies, then GRANT with the
  current word and a NOTICE. A GRANT waits while a recall of the line is open.
* READ: downgrade a modified copy to shared, then READ_DATA without a notice.
* Core store: recall the line if the ASU holds it, take the line modified
  (with a NOTICE when write permission is granted) and write a random value
  into one word.
* Core load and eviction: shared copy, or write-back and drop.

Every write-back raises a NOTICE. A RELEASE of a line that is being recalled
is taken as the recall's data, and the RECALL_ACK without data that follows
closes the recall.

The home checks the ASU's side of the protocol as it goes. It reports an
ACQUIRE for a line the ASU holds or is acquiring, an ACQUIRE id reused before
its GRANT, a RELEASE of a line the ASU does not hold, a RELEASE or
RECALL_ACK with another word than the one granted, a RECALL_ACK without a
recall, a RECALL_ACK with data after the line came back by RELEASE, and a
RECALL_ACK without data while the ASU still holds the line. After every
change it asserts a single writer per line: at most one of the ASU and the
cores may write, and nobody else holds a copy beside the writer. An ACQUIRE
or READ for a line that the ASU still holds is an error, also while a recall
of it is open.

In every test and every cycle the home also checks the request order of the
port. No ACQUIRE or READ may be valid for a line while a RELEASE, or a
RECALL_ACK with data, of the same line is valid on the release channel,
accepted or not. The request can therefore go out in the cycle after that
handshake at the earliest.

The home runs in one of two modes.

* Random: the latency from ACQUIRE to GRANT is drawn per request, and the
  request and release channels are ready on a random share of cycles.
* Fixed: both channels are always ready and a GRANT is transferred exactly
  24 cycles after its ACQUIRE when the line is uncontended (ACQUIRE taken at
  edge ``E``, GRANT taken at edge ``E + 24``). The distinct-lines
  measurement checks that every GRANT of the run took exactly 24 cycles.

Four hooks force the cases of the design review and of the protocol model:

* Recall after grant: a core store is placed ahead of the line's queue due
  0 to 3 cycles after a GRANT, so the RECALL is transferred 1 to 4 cycles
  after the GRANT.
* Crossing: when a RELEASE appears on the release channel, the home decides a
  recall of that line before it takes the RELEASE. The RECALL goes out 1 to 4
  cycles later and the RELEASE is taken 1 to 4 cycles later, so both orders
  and the same cycle occur. In this mode every message on the release
  channel is seen for one cycle before it is taken.
* Forced recall: a test names a line and a cycle, and a core store on that
  line is placed ahead of its queue at that cycle.
* Recall on release: when the RELEASE of a chosen line first shows on the
  release channel, the home decides a recall of it and places a core store
  ahead of the line's queue. The RECALL goes out a chosen number of cycles
  later.

Two knobs slow the channels down. ``rel_hold_cycles`` keeps the release
channel not ready for the first N cycles of every message on it, and
``req_stall`` keeps the request channel not ready.

Reference model
---------------

``asu_ref_model`` takes every transferred request beat and every transferred
response, in that order within one cycle.

**Decode.** A request is checked in the order of the specification: opcode,
windows, window against opcode, alignment, then CAS pairing. OP_ARM and
object opcodes that pass are answered ERROR with ``ERR_UNSUPPORTED`` until
their units exist (``monitors_built`` and ``objects_built``). A 64-bit CAS is
joined before it is checked. A first beat followed by anything else is
answered ERROR with its own first failing check, or ``ERR_CAS_BEAT``, and the
other beat is handled alone. A second beat alone is ``ERR_CAS_BEAT``. Every
refused request is expected as ERROR with data 0 and is logged in the
model's error list, which the error tests compare with ERR_INFO, ERR_ADDR and
ERR_COUNT.

**Quota.** For each source the model keeps two counts of requests between
acceptance and the transfer of their response: those surely holding a place
and those that may. The count seen by a request is taken at the accepting
edge, without a response of that source transferred at the same edge. A
request with fewer than QUOTA counted must not get RETRY. A request that
waits in ingress behind a full tracker is decoded later, so RETRY is only
certain when the count stays at QUOTA until the next transfer on the request
channel, and OK is an error only then. QUOTA 0 refuses every memory request
and values above 32 act as 32. The directed quota test checks its own cases
exactly.

**Order.** Requests accepted on one line are kept in arrival order. An OK
answer must not overtake an earlier request of its line unless that one is
still going to be refused with RETRY, and it then must be.

**Values.** The home records every ownership epoch of the ASU on a line: the
word and the value carried by the GRANT, and the value returned by the
RELEASE or RECALL_ACK that ends it. Core stores fall between epochs. The
atomics of a line, in arrival order, must be explained by these epochs. For
every line the model keeps a small set of candidates, each an epoch and the
value reached in it. An answer is accepted when some candidate's value gives
that answer under the operation (old value returned, 32-bit values sign
extended, the other half of the word untouched), and the candidates move on
with the new value. A candidate may pass to the next epoch without an
operation only when its value equals the value the epoch returned, and it
then starts from the next GRANT value. More than one candidate survives only
while an operation leaves the value unchanged, such as an AND with all ones
at the end of an epoch.

For example, a GRANT of word 0 carries 5, two ADD 1 answer 5 and 6, and the
RECALL_ACK returns 7. A core then stores 20, and the next GRANT carries 20.
An ADD 1 answered 7 fails, because no epoch can reach 7 again, and an
answer 20 passes. A returned 8 would have failed at the end of the test,
because the epoch's operations reach 7.

**End of test.** After the traffic, the test sets CTRL.FLUSH and waits for
STATUS.IDLE with FLUSH_BUSY clear. Every request must be answered, no line
may still be held, every line's last epoch must be explained by its
operations, and the home's memory, with the cores' copies written back, must
equal the model's image word for word.

The model is meant to grow: monitors, objects and waiters will get their own
state in the class, and the decode flags then send arms and object opcodes to
it instead of expecting ERROR.

Reset and port checks
---------------------

The bench resets the ASU and the home together. ``rst_ni`` falls and rises
between clock edges. While it is low, and at the first three rising edges
after it rises, every ready and valid output of the design must be low.
``home_rsp_ready_o`` and ``home_notice_ready_o`` must be high from the fourth
edge on, in every cycle, in every test. The checks inside the reset window,
and the ready check at the fourth edge, report an error in the reset tests
and are only counted (``reset_port_fault``) in the other tests, so that one
reset fault does not hide every other result. The first edge of a run is not
checked, because from random initial state the synchronized reset may be low
from time zero and acts only at that edge.

A cycle watchdog ends a test with ``TEST FAILED`` after 2,000,000 cycles
(``+watchdog=<cycles>`` changes it), and also when requests are outstanding
and neither channel has moved for 20,000 cycles while nothing is stalled on
purpose.

Running the tests
-----------------

``make test`` builds the bench once and runs every line of
``dv/tb/tests.list``. One test can be run by hand from the build folder::

    build/top/obj/Vtb_top +test=amo_random +seed=7 +verilator+seed+7 +verilator+rand+reset+2

``+trace`` prints every transfer on the core request and response channels.
At the end each test prints its cover counts (``COVER <name> <count>``), a
summary of the responses and the home's traffic, and ``TEST PASSED`` or
``TEST FAILED``.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 20 46 14 20

   * - Test
     - What it does and checks
     - Review row or case
     - Cover points required
   * - ``amo_random``
     - Eight cores, every operation and size, CAS32 and CAS64. Each seed draws
       its own mix: 2 to 24 lines of 1 to 4 words, home latency up to 60
       cycles, home readiness 30 to 100 %, core stores up to 6 %, response
       readiness 30 to 100 %, 2 to 8 requests per core, one or four sources
       per core. 12,000 atomics per seed.
     - ordering, values, quota
     - ``response_ok_<op>_<size>`` for all 20
   * - ``amo_hot_line``
     - Every core on one 8-byte word, all operations, 12,000 atomics. Both
       halves of the word are hit by 32-bit operations.
     - hot line, two halves of a word
     - ``response_ok_<op>_<size>`` for all 20
   * - ``amo_distinct_lines``
     - 64 lines of one word each, so lines are evicted all the time.
     - eviction
     - ``home_release`` 8
   * - ``words_per_line``
     - Back-to-back atomics on two words of one line, then on both halves of
       a word, from two sources. Then random traffic on 3 lines of all 8
       words.
     - DR-5
     - ``home_word_switch``
   * - ``home_core_stores``
     - The caching cores load, store and evict the lines the ASU works on, at
       15 % of cycles.
     - recall, core stores between epochs
     - ``home_recall_ack_data`` 10, ``home_core_store`` 10
   * - ``recall_in_flight``
     - The ASU holds a line, four atomics arrive on it, and a core store
       forces a recall 1 to 12 cycles later, 48 times.
     - recall with an atomic in the ALU
     - ``recall_with_line_busy``
   * - ``dr2_recall_after_grant``
     - With the response channel stalled, one atomic is sent and its GRANT is
       recalled 1, 2, 3 or 4 cycles later. The RECALL_ACK must come while the
       channel is still stalled and must carry the incremented word. Then
       every GRANT of a hot line is recalled at once, for each offset.
       Every epoch must change its word.
     - DR-2
     - ``home_recall_after_grant_<0..3>`` 4 each
   * - ``dr3_release_crossing``
     - Every voluntary RELEASE is crossed by a recall, in all 16 orders of
       the RECALL and the RELEASE, with word switches and evictions that make
       the ASU acquire the line again at once.
     - DR-3
     - ``home_crossing_forced`` 10, ``home_release_crossed_recall`` 10,
       ``home_recall_ack_stale`` 10, ``home_acquire_during_recall``, all
       ``home_crossing_recall_delay_<d>_hold_<h>``
   * - ``decode_errors``
     - Each decode error alone, with its ERR_INFO code, source and tag,
       ERR_ADDR and ERR_COUNT: bad opcodes, no window, window against opcode,
       misalignment, and the order of the checks when several fail. Arms and
       every object opcode get ``ERR_UNSUPPORTED``. The object window wins
       inside the memory window. The first error stays captured, writing 0
       to VALID keeps it, writing 1 clears it. IRQ_STATUS.ERROR,
       IRQ_ENABLE and ``irq_error_o``. ERR_COUNT saturates at 65,535 after
       67,584 errors and any write clears it.
     - decode and error log
     - ``error_<code>``
   * - ``cas_pairs``
     - CAS64 and CAS32 that match and that do not, a second beat several
       cycles after the first, and broken pairs: a first beat followed by an
       atomic, by a second beat with another tag, address, source or size,
       by another whole pair, a lone second beat, and a misaligned pair that
       gets one ERROR. Then random traffic with CAS weighted up.
     - CAS pairing
     - ``response_ok_CAS_64`` 100
   * - ``quota_retry``
     - With GRANTs held back, the fifth and sixth request of a source get
       RETRY at once and the first four complete. QUOTA 1, QUOTA 0, QUOTA 40
       acting as 32, a RETRY that frees nothing, answers waiting on a stalled
       response channel still counting, and a third request swept 0 to 15
       cycles after two others. RETRY is not logged. Then random traffic
       over QUOTA 2.
     - quota
     - ``response_retry`` 50
   * - ``rsp_backpressure``
     - Response readiness 15 % with full stalls of 100 to 400 cycles.
     - no answer lost under backpressure
     - ``response_backpressure`` 1000, ``request_stalled`` 100
   * - ``reset_mid_traffic``
     - Four resets of the ASU and the home under traffic with registers
       changed, one of them one cycle long, with a request held on the
       channel through reset. Registers read their reset values after each,
       the held request is answered, and traffic afterwards checks out.
     - reset under traffic, ports in reset
     - none
   * - ``reset_first_cycle``
     - A request and a NOTICE waiting through reset must be taken at the
       fourth edge after ``rst_ni`` rises, and an APB read of ID started then
       completes without wait states.
     - first cycle after reset
     - none
   * - ``flush_idle``
     - STATUS after reset, IDLE low with 8 lines held, CTRL.FLUSH and
       FLUSH_BUSY while a slow release channel keeps the flush visible, all
       lines returned, a ninth line evicting one, and four flushes in the
       middle of traffic.
     - flush and idle
     - none
   * - ``apb_registers``
     - Reset values of every register, writable fields whole and by byte,
       read-only registers refusing writes, unmapped offsets reading 0 with
       PSLVERR, OBJ_CMD refused, THRESH_PEND reading 0, write-one-to-clear
       bits, no wait states.
     - registers
     - none
   * - ``axi_closed``
     - A write and a read burst wait on the doorbell port while atomics run.
       The port takes and answers nothing.
     - doorbell port not built
     - none
   * - ``perf_hot_counter``
     - Eight cores, one 64-bit counter, AMOADD 1, 10,000 operations, four
       in flight per core, response channel always ready, fixed home.
     - DR-9, hot counter target
     - ``METRIC hot_counter_cycles_per_op``
   * - ``perf_distinct_lines``
     - Eight cores, every atomic on a line not used before, four in flight
       per core, response channel always ready, 24-cycle home, 4,000
       operations.
     - distinct lines target
     - ``METRIC distinct_lines_cycles_per_op``
   * - ``dr2_recall_before``
     - Two AMOADDs (1, 2) on one word of a line not held, response channel
       stalled, recalled 1 to 4 cycles after the GRANT, three times per
       offset. The RECALL_ACK must come while the channel is stalled, after
       exactly one GRANT, and carry the GRANT value plus 1, or plus 3 when
       the second atomic issued before the recall blocked the slot.
     - DR-2, C-DR2a, C-DR2b
     - ``home_recall_after_grant_<0..3>`` 3 each
   * - ``dr2_recall_in_alu``
     - One AMOADD 1 on a line not held, recalled 1 to 9 cycles after its
       GRANT, twice per offset, response channel ready. Exactly one GRANT,
       and the RECALL_ACK carries the GRANT value plus 1.
     - DR-2, recall of an owned line with an AMO in the ALU
     - ``home_recall_after_grant_<0..8>`` 2 each
   * - ``dr2_recall_after_writeback``
     - Three AMOADDs (1, 2, 4) on one word back to back, recalled 1 to 15
       cycles after the GRANT. The RECALL_ACK must carry the GRANT value
       plus 1, 3 or 7, and the model checks that the atomics left over
       start from the core's store.
     - DR-2, C-P1
     - ``recall_after_1_of_3``, ``recall_after_3_of_3``
   * - ``dr3_release_first``
     - The line is made least recently used of eight and evicted by a
       ninth. Its RELEASE is held 5 cycles and a recall arrives meanwhile.
       One RECALL_ACK without data, after the RELEASE. Run again with the
       request channel stalled until that ack is taken. The line is then
       acquired again.
     - DR-3, C-M3, C-M4
     - ``home_recall_on_release`` 2, ``home_release_crossed_recall`` 2
   * - ``dr3_reacquire``
     - As ``dr3_release_first`` with a 3-cycle hold, and an atomic on the
       evicted line sent as its RELEASE appears. The RECALL is swept 1 to 8
       cycles after the RELEASE shows, so it reaches a slot that is
       acquiring the line again.
     - DR-3, C-DR3
     - ``home_recall_on_release`` 8, ``home_acquire_during_recall``
   * - ``dr3_give_up_same_cycle``
     - A core store on an owned line, swept 0 to 14 cycles after the request
       that gives the slot up, for an eviction, a word switch and a forced
       release (eight lines busy with an AMOADD each and a ninth line
       behind them, the store on the line granted first). Every RECALL gets
       one RECALL_ACK, with data or stale.
     - DR-3, C-P5
     - ``give_up_<kind>_ack_stale``, ``give_up_<kind>_ack_data``,
       ``home_recall_at_release_0``
   * - ``dr3_home_same_cycle``
     - Eviction with the release channel always ready, core store swept 0
       to 14 cycles after the ninth line's request.
     - DR-3, C-P9
     - ``home_release_taken_as_recall_sent``, ``home_recall_ack_stale``
   * - ``request_after_release``
     - AMOADD on word 0, AMOSWAP on word 1, AMOADD on word 0, on 12 lines,
       every release-channel message held 6 cycles.
     - C-M2
     - ``home_word_switch`` 12, ``home_release_held``
   * - ``request_after_ack``
     - Two AMOADDs on one word, recalled 1 to 4 cycles after the GRANT,
       every release-channel message held 6 cycles, so the second atomic
       acquires the line again behind the held RECALL_ACK.
     - C-P10
     - ``request_after_ack_reacquired``
   * - ``word_switch_in_flight``
     - AMOADD 5 on word 0, AMOSWAP on word 1, AMOADD 7 on word 0, back to
       back on 16 lines. The switch RELEASE returns word 0 as the GRANT
       value plus 5.
     - DR-5, C-DR5, C-P7
     - ``home_word_switch`` 16
   * - ``lookup_at_give_up``
     - AMOADD on word 0 and word 1 of one line, a core store swept 6 to 22
       cycles after them. Every RECALL gets one RECALL_ACK.
     - C-P4
     - ``home_word_switch``, ``home_recall_ack_data``
   * - ``release_in_wb_cycle``
     - Eight lines held with an AMOADD in flight on each, a ninth line sent
       0 to 8 cycles later. Then an eviction 0 to 6 cycles behind an atomic
       on the least recently used line. The model checks every returned
       word.
     - C-P6
     - none
   * - ``tail_selected``
     - Eight cores on one word, AMOADD 1 at one request per cycle, four in
       flight per core, response channel ready 60 % of cycles, 200
       operations.
     - C-P2
     - none
   * - ``issued_tail``
     - AMOADD on word 1, then 0 to 6 cycles after its GRANT an AMOADD on
       word 0 and another one a cycle later. Answers in arrival order.
     - C-P3
     - ``home_word_switch``

Protocol model cases
--------------------

The rumur models of the home port (``dv/model``) produced counterexamples
when one fix or timing rule was switched off, and named the crossings that
the top-level bench must reach. Each case has its own directed test on a
fixed seed. Where the crossing depends on the design's latency, which the
bench cannot see at the ports, the test sweeps the stimulus over every
alignment. Three cases need the monitor unit and wait for it.

.. list-table::
   :header-rows: 1
   :widths: 14 44 22 20

   * - Case
     - What it shows
     - Test
     - Status
   * - C-DR1
     - A READ that does not downgrade a dirty core copy loses a wake, because
       the core stores again silently.
     - T-DR1
     - not written yet, waits for the monitor unit
   * - C-DR2a
     - A recall answered before the granted operation has issued makes the
       head acquire again forever.
     - ``dr2_recall_before``
     - passes
   * - C-DR2b
     - A recall that blocks the head and waits for it deadlocks.
     - ``dr2_recall_before``
     - passes
   * - T-DR2-in-alu
     - A recall that lands while the granted AMO is in the ALU is answered
       after its write-back with the new word.
     - ``dr2_recall_in_alu``
     - passes
   * - C-DR3
     - A stale recall held on a slot that is acquiring the line again
       deadlocks the line.
     - ``dr3_reacquire``
     - passes
   * - C-DR5
     - A word switch with the AMO in flight releases the old word.
     - ``word_switch_in_flight``
     - passes
   * - C-DR6
     - An arm compare-reads the held word instead of its own.
     - T-DR6
     - not written yet, waits for the monitor unit
   * - C-M1
     - A pending monitor that ignores a notice arriving ahead of READ_DATA
       loses a wake.
     - T-notice-before-data
     - not written yet, waits for the monitor unit
   * - C-M2
     - An ACQUIRE served ahead of the waiting RELEASE asks for a line the
       ASU still owns.
     - ``request_after_release``
     - passes
   * - C-M3
     - A home that refuses the release channel while its recall is open
       deadlocks.
     - ``dr3_release_first``
     - passes
   * - C-M4
     - A stale ack taken ahead of the RELEASE looks like an owner answering
       without data.
     - ``dr3_release_first``
     - passes
   * - C-P1
     - A ``slot_ready`` taken from the current flags lets a waiting entry
       issue in the cycle the slot is given up.
     - ``dr2_recall_after_writeback``
     - passes
   * - C-P2
     - A request linked behind a tail that is being selected never becomes
       head.
     - ``tail_selected``
     - passes
   * - C-P3
     - An issued tail that stays tail leaves two chains on one line.
     - ``issued_tail``
     - passes
   * - C-P4
     - A lookup acknowledged in a give-up cycle holds a slot that is gone.
     - ``lookup_at_give_up``
     - passes
   * - C-P5
     - A recall that reaches a slot in its give-up cycle is lost.
     - ``dr3_give_up_same_cycle``
     - passes
   * - C-P6
     - A release in the write-back cycle carries the word from before the
       write-back.
     - ``release_in_wb_cycle``
     - passes
   * - C-P7
     - As C-DR5, at cycle level.
     - ``word_switch_in_flight``
     - passes
   * - C-P8
     - A successor selected one cycle behind takes a stale operand.
     - ``perf_hot_counter``
     - passes
   * - C-P9
     - A home that counts only releases taken after the recall cycle
       expects data from a stale ack.
     - ``dr3_home_same_cycle``
     - passes
   * - C-P10
     - An ACQUIRE sent while the RECALL_ACK with data waits asks for a line
       the home still gives to the ASU.
     - ``request_after_ack``
     - passes

Note that the statuses describe the ports only. Where a test needs a
crossing inside the design (a recall in the cycle an operation issues, a
lookup in a give-up cycle), the sweep makes it very likely but the bench
cannot confirm it was reached, so those rows pass on values and on the
absence of a hang.

Throughput measurements
-----------------------

Both measurements count cycles between OK responses over the steady part of
the run, from the response at 10 % of the operations to the one at 90 %, and
divide by the number of operations between them. The final value of the
counter and every answer are still checked by the model.

=================================  =================  ========
Metric                             Unit               Target
=================================  =================  ========
``hot_counter_cycles_per_op``      cycles/operation   <= 2.0
``distinct_lines_cycles_per_op``   cycles/operation   <= 4.0
=================================  =================  ========

Cover points
------------

The bench counts these events and prints them at the end of every test. The
test plan names the ones a test must reach.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Event
   * - ``request_<op>_<size>``
     - request beat transferred
   * - ``response_ok_<op>_<size>``
     - OK answer of a memory atomic
   * - ``response_retry``
     - RETRY answer
   * - ``response_error``
     - ERROR answer
   * - ``response_backpressure``
     - response valid while the bench is not ready
   * - ``request_stalled``
     - request valid while the design is not ready
   * - ``error_<code>``
     - decode error checked in ERR_INFO
   * - ``home_release``
     - RELEASE taken
   * - ``home_word_switch``
     - ACQUIRE of the line just released, for another word
   * - ``home_recall_sent``
     - RECALL transferred
   * - ``recall_with_line_busy``
     - RECALL while requests on the line are unanswered
   * - ``home_recall_ack_data``
     - RECALL_ACK with data
   * - ``home_recall_ack_stale``
     - RECALL_ACK without data
   * - ``home_release_crossed_recall``
     - RELEASE taken as the data of an open recall
   * - ``home_acquire_during_recall``
     - ACQUIRE while a recall of the line is open
   * - ``home_request_<k>_after_handback``
     - request taken k edges after the RELEASE or RECALL_ACK with data of
       its line
   * - ``home_recall_on_release``
     - recall-on-release hook fired
   * - ``home_recall_at_release_<d>``
     - RECALL transferred d edges after the first cycle of a RELEASE of its
       line (negative when before)
   * - ``home_release_taken_as_recall_sent``
     - RELEASE taken at the edge that transfers the RECALL of its line
   * - ``home_release_held``
     - cycle of a release-channel message held by ``rel_hold_cycles``
   * - ``home_recall_after_grant_<k>``
     - recall hook fired, RECALL k + 1 cycles after the GRANT
   * - ``home_crossing_forced``
     - crossing hook fired
   * - ``home_crossing_recall_delay_<d>_hold_<h>``
     - RECALL sent d and RELEASE taken h cycles after the decision
   * - ``home_core_store``
     - caching core store
   * - ``recall_before_both_issued``
     - RECALL_ACK of ``dr2_recall_before`` after both atomics
   * - ``recall_after_<n>_of_3``
     - RECALL_ACK of ``dr2_recall_after_writeback`` after n of the three
       atomics
   * - ``give_up_<kind>_ack_stale``, ``give_up_<kind>_ack_data``
     - RECALL_ACK in ``dr3_give_up_same_cycle``, kind 0 eviction, 1 word
       switch, 2 forced release
   * - ``request_after_ack_reacquired``
     - second atomic of ``request_after_ack`` took a second GRANT
   * - ``home_read``
     - READ taken
   * - ``home_read_downgrade``
     - modified copy downgraded for a READ
   * - ``reset_under_traffic``
     - reset with traffic in flight
   * - ``reset_port_fault``
     - port active in the reset window (see above)

Planned tests for units not built yet
-------------------------------------

These tests are planned with the object engine, the waiter pool, the monitor
unit and the doorbell port. Their rules are already in the interface
specification, and the reference model gets objects, waiters and monitors
with them.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - What it does and checks
     - Review row or case
   * - ``obj_reset_sweep``
     - Park a take on a credit object, reset the block with the home, then
       configure another object, park a take on it and post to the first
       object through the doorbell port. Every object must read as off after
       reset, the post must fail, and the new waiter must stay parked.
       STATUS.INIT_BUSY, RETRY for core object operations and a waiting
       OBJ_CMD are checked during the sweep.
     - R-13
   * - ``obj_doorbell_starvation``
     - Sixteen channels post back to back to credit objects at their limit
       (every beat fails) while a core take and an OBJ_CMD wait. The core
       take and the OBJ_CMD must complete within the arbitration bound.
     - R-14
   * - ``obj_post_continuation``
     - Limit 2, count 0, two takes of 1 parked, then two doorbell posts of 2
       back to back. Both posts succeed, both takes wake and the count ends
       at 2. Repeated with a try-take in place of the second post.
     - R-15
   * - ``obj_fifo_no_pass``
     - A take of 4 parked on a credit object with count 2, then a stream of
       takes and try-takes of 1 and posts of 1. New takes park behind it,
       try-takes answer FAIL, and the take of 4 wakes first.
     - R-16
   * - ``obj_single_pop``
     - Two takes parked, one credit posted. Only the first wakes.
     - DR-4
   * - ``obj_errors``
     - Take of 0 and above the limit, configuration with a credit or barrier
       limit of 0, posts past the limit, operations not allowed in the mode,
       off objects.
     - DR-8
   * - ``barrier_fast_core``
     - A fast core reaches the next generation's barrier before the slow
       cores of the last one are woken. It must park in the new generation.
     - corner case
   * - ``obj_reconfigure_parked``
     - Reconfigure an object through APB with waiters parked. Each completes
       with ERROR, none is lost.
     - corner case
   * - ``doorbell_burst_mixed``
     - A burst whose beats post to several objects, one of them off. The
       other beats take effect and the burst answers SLVERR.
     - corner case
   * - ``arm_notice_same_cycle``
     - A notice in the cycle an arm reads its expected value, swept over the
       cycles around the read. The arm is answered at once or woken, never
       left armed.
     - corner case, C-M1
   * - ``overflow_filter_clear``
     - An overflow allocation in the cycle of a filter hit on the same hash.
     - DR-7
   * - ``wake_latency``
     - Posts and notices with the unit otherwise idle, reporting the first
       and last waiter's latency as METRIC lines (target 10 cycles for the
       first).
     - DR-11

Not covered yet
---------------

* Monitor arms, sync objects, the waiter pool and the doorbell port are not
  built. Their tests are answered ERROR or, for the doorbell port, see a
  closed port. The AXI requester has not yet run against a working port.
* The home answers READ with the DR-1 downgrade, but the ASU sends READ only
  for arms, so DR-1 and DR-6 wait for the monitor unit, and DR-4, DR-7 and
  DR-8 for the object engine, the waiter pool and the monitor unit.
* Notices are sent and their acceptance is checked, but nothing checks their
  effect until monitors exist.
* Coverage of the RTL's lines and branches is not measured by this bench yet.
