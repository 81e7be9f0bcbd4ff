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
     - APB4 requester with ``read`` and ``write`` tasks, and the functions
       ``issue`` and ``take_result`` for a caller that waits on its own.
   * - ``tb_axi_master.sv``
     - DMA master with sixteen channels on one AXI4 port (see Doorbell port).
   * - ``tb_model_obj.svh``, ``tb_obj_types.svh``
     - Objects and waiters in the reference model.
   * - ``tb_model_dma.svh``
     - Burst decode and expected B and R of the doorbell port.
   * - ``tb_model_mon.svh``
     - Monitor arms in the reference model.
   * - ``tb_link.sv``
     - Cluster link model. It plays the other clusters' ASUs: it presents
       the messages a test queues on the link input and takes the link output
       with optional backpressure.
   * - ``tb_model_link.svh``
     - Link table entries of combined barriers in the reference model.
   * - ``tb_model_domain.svh``
     - Source and AXI ID maps, caps, bounds of each domain's use and domain
       errors, and the DOMAIN and THRESHOLD flags in the reference model.
   * - ``tb_model_ecc.svh``
     - Outcomes of ECC_INJECT, the corrections counted and the CORRECTED
       flag in the reference model (see Record protection).
   * - ``tb_top.sv``
     - The design, the models, port monitors, the tag and reset checks, the
       watchdog and the helper tasks of the tests.
   * - ``tb_tests.svh``, ``tb_tests_obj.svh``, ``tb_tests_dma.svh``,
       ``tb_tests_mon.svh``, ``tb_tests_link.svh``, ``tb_tests_ring.svh``,
       ``tb_tests_ring_cases.svh``, ``tb_tests_domain.svh``,
       ``tb_tests_partition.svh``, ``tb_tests_ecc.svh``,
       ``tb_tests_ecc_perf.svh``, ``tb_tests_ecc_scenarios.svh``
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

In every test the bench also checks the tag rule of the specification at the
port. A source and tag is open from the transfer of its request to the
transfer of its response, and a request beat with an open source and tag
fails the test. The second beat of a 64-bit CAS belongs to its first beat,
also when it breaks the pair with another address or size, so it is not
taken as a reuse.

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
windows, window against opcode, alignment, then CAS pairing. Arms and object
operations that pass go to their own parts of the model (below). A 64-bit CAS is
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

Objects and waiters, doorbells and monitor arms have their own parts of the
same model, described in their sections below.

Reset and port checks
---------------------

The bench resets the ASU and the home together. ``rst_ni`` falls and rises
between clock edges. While it is low, and at the first three rising edges after
it rises, every ready and valid output of the design must be low. At the fourth
edge ``core_req_ready_o``, ``home_rsp_ready_o``, ``home_notice_ready_o`` and
``link_in_ready_o`` must be high, and the last three stay high in every cycle
from then on. ``link_out_valid_o`` is among the outputs that must be low up to
then. The doorbell readies are not checked there, because they stay low until
the object sweep ends (``dma_reset_mid_burst`` checks them through the sweep).
A fault fails the test, in every test and at every reset, and a fault in the
reset window or at the fourth edge is also counted as ``reset_port_fault``. The
first edge of a run is not checked, because from random initial state the
synchronized reset may be low from time zero and acts only at that edge.

``asu_top`` checks the same rule from the inside with three assertions
(``PortQuietInReset_A``, ``ReadyAfterReset_A`` and ``HomeReadyHigh_A``, the
last of which includes ``link_in_ready_o``), which run in every top-level
simulation.

A cycle watchdog ends a test with ``TEST FAILED`` after 2,000,000 cycles
(``+watchdog=<cycles>`` changes it), and also when requests are outstanding
and neither channel has moved for 20,000 cycles while nothing is stalled on
purpose.

Running the tests
-----------------

``make test`` builds each bench once and runs every line of its
``tests.list``. One test can be run by hand from the build folder::

    build/top/obj/Vtb_top +test=amo_random +seed=7 +verilator+seed+7 +verilator+rand+reset+2

``+trace`` prints every transfer on the core request and response channels,
and every link message accepted or offered. ``+cluster=<n>`` sets the cluster
id strap (0 by default), which the link tests use to run as each of the four
clusters.
At the end each test prints its cover counts (``COVER <name> <count>``), a
summary of the responses and the home's traffic, and ``TEST PASSED`` or
``TEST FAILED``.

The top testbench and the unit benches are built with line and cover-point
coverage in ``make test`` too, so a run by hand also writes ``coverage.dat``
into the current folder (``+verilator+coverage+file+<file>`` names another).
Each test of these benches leaves its data in
``build/<bench>/data/<test>.<seed>.dat``. After ``make test``, ``make
coverage`` in the same build folder takes these builds and data and only
merges and checks them. On an empty build folder it builds and runs
everything itself.

A build or a data file is reused only while it provably belongs to the same
sources. When a bench has built, the runner writes ``build/<bench>/stamp``,
a SHA-256 hash over the Verilator and make commands without their job
counts, the g++ version and the contents of every file that the build read.
These are the files in Verilator's dependency list (``V<top>__ver.d``, which
holds the sources, the nested file lists and ``verilator_bin`` itself), the
files of the bench folder except ``tests.list``, and ``sw/``. The next run
hashes the same again. On a match it prints ``kept the build of <bench>,
same command and inputs``, and otherwise it builds the bench again and
deletes the data of the old build. A build during which one of its files
changed gets no stamp, so the next run builds it again.

Beside each data file a ``.run`` record holds the build's hash, a hash of
``dv/tests`` (the files that tests read at run time), the test's name,
seed, plusargs and xfail mark, and its result. ``make coverage`` takes a test's data and
result only when its record matches, runs the test again otherwise, and
prints how many results it kept. It merges exactly the data files of the
tests now listed, so a test removed from a list no longer counts, and it
fails when a listed test left no data, for example because an assertion
stopped it or it ran past its timeout. A test marked xfail that failed
without data is left out with a note. The data of a failed test still
counts, and both targets report the failure.

The C++ compiles of ``make test``, ``make coverage`` and ``make mutants`` go
through ccache when it is installed, with the cache in ``build/ccache``. CI
installs it. Every build has Verilator group the generated C++ the same way
(``--output-groups 16``), whatever its job count, and a mutant build uses
the Verilator command of ``make test``, with coverage where ``make test`` has
it. A mutant build therefore takes every object that its fault left
unchanged from the cache that ``make test`` filled, and compiles only the
rest. Verilator numbers its temporaries across the whole model, so a fault
that changes how many it needs also changes the model's header, and that
bench is compiled in full. The cache serves an object only for an exact
match of the compiler's input and options, so it changes the build time and
no result. Without ccache the benches build as before, only slower, and the
three targets print a note.

For example, with the cache of ``make test`` a mutant of the register bench
took 14 to 16 s of CPU time, build and test, and one of the top bench
(``top:dma_bursts``) 121 s, of which Verilator took 104 s. Each fault changes
the RTL that Verilator reads, so every mutant is verilated on its own.
``make mutants`` prints the wall and CPU seconds of each mutant and keeps the
logs of its copy in ``build/mutants/<id>``, but not its build.

The benches are compiled without C++ optimization (``SIM_OPT=-O0``), because
g++ takes very long to optimize the large coroutines of a timing testbench.
At ``-O1`` three of the four groups of the top bench's C++ took over 400 s of
CPU time each, and the fourth, which holds the largest coroutine, had not
finished after 45 minutes. Verilator runs with ``-fno-gate``, because its
gate optimization took 87 of the 94 CPU seconds that the register bench took
to verilate, and every build and mutant of that bench paid them. Verilator
notes that this may cause ordering problems, which concern clocks derived
through logic. Every bench has one clock, toggled by an ``always`` block.

``make test`` builds every bench and runs every line of each ``tests.list``.
The lists hold these runs:

==========  ===========================  ====
Bench       List                         Runs
==========  ===========================  ====
top         ``dv/tb/tests.list``         227
reduced     ``dv/reduced/tests.list``    43
group       ``dv/group/tests.list``      16
tracker     ``dv/unit/tracker``          35
own         ``dv/unit/own``              23
alu         ``dv/unit/alu``              8
resp        ``dv/unit/resp``             5
ingress     ``dv/unit/ingress``          20
csr         ``dv/unit/csr``              48
sobj        ``dv/unit/sobj``             87
ecc         ``dv/unit/ecc``              6
link        ``dv/unit/link``             27
mon         ``dv/unit/mon``              12
all                                      557
==========  ===========================  ====

One run, ``hot_lines_fair`` of the tracker bench, is a known failure and is
marked xfail. The README gives the record of the last whole ``make test``. Where this document quotes a figure of this
tree, it names the test and the make target that printed it.

The runner shares the cores that ``nproc`` reports among builds and tests. A
build holds half of them for a top-level bench (``top``, ``reduced`` and
``group``) and one for a unit bench, or all of them when it is the only
build, and a test holds one. Work starts by the longest chain that it begins:
a test by its seconds in ``dv/test_times.txt`` (10 s for a test that has no
row there), a build by its own seconds (120 s without a row) plus those of
its bench's longest test. The four-cluster bench takes longest to build and
has the longest tests, so it builds first, and its ``frame`` test starts as
soon as it is built. ``make test SAVE_TIMES=1`` writes the times of its run
into that table and keeps the rows it did not run. The table sets only the
order, and a stale time costs wall time, never a result.

A build starts only when its peak compile memory fits. The runner counts a
build's largest compile at ``-O0`` and 1 GB for each of its other jobs. The
largest compile is taken as 3.5 GB for the top, reduced and four-cluster
benches, 2.5 GB for the register bench, 2 GB for the ingress bench and 1 GB
for the others. The largest seen were 2.5 GB, for the top bench with
coverage and the reduced bench without, and the kernel once ended a compile
of the reduced bench at 3.3 GB while a synthesis run held most of the
memory. The builds running together must fit within 20 GB, which leaves room
for the tests on a 24 GB machine. The machine's free memory
(``MemAvailable``) must also hold the new build beside what the builds
started in the last minute may still take, so a build waits while a layout
holds the memory. A build that does not fit runs with fewer jobs or waits,
and one that has waited 15 minutes with no other build of ours running
starts anyway. ``make mutants`` counts its builds, two jobs each, the same
way. The runner starts the C++ make itself after Verilator has ended,
because Verilator holds the memory of its model (1.2 GB for the top bench)
for as long as a make that it started runs.

The link unit bench runs each clock cycle of its model and checks in one
process of its own, and ``step()`` only hands the cycle over to it. Because
the simulator inlines a task at every call, the same code in ``step()`` itself
put hundreds of copies of the cycle into one coroutine of 1.3 million lines,
which took about 6 GB and ten minutes to compile alone. With the cycle in its
own process the link bench built in 25 s at three jobs, no process of the
build or the tests took more than 0.6 GB, and every test that had run before
printed the same lines as before.

Reduced build
~~~~~~~~~~~~~

The reduced build (``ASU_REDUCED``, 64 objects and 8 exact monitors) is
shipped beside the full one and synthesized by ``make synth
SYNTH_BUILD=reduced``, so it has a bench of its own in ``dv/reduced``. It
compiles the top testbench with the define set and runs
``dv/reduced/tests.list``. The testbench and the reference model take their
sizes from ``asu_pkg`` (``NumObjects``, ``NumMonitors``), so the same tests
apply to both builds, and a test that depends on the sizes checks the reduced
ones when the define is set. These tests reach the reduced limits:

==================  ===========================================================
Test                Reduced sizes it checks
==================  ===========================================================
obj_errors          every object opcode at a random index from 64 to 255 gets
                    ``ERR_OBJ_OFF`` unless it is misaligned (``ERR_ALIGN``),
                    and OBJ_CMD WRITE with OBJ_INDEX 64 answers PSLVERR
obj_threshold_irq   the two THRESH_PEND registers of 64 objects, while the six
                    unmapped ones read 0, answer PSLVERR and clear no bit
dma_refused         write and read beats past the last object fail with SLVERR
                    whatever their strobes, and each is logged
dma_corners         read bursts at the end of the window, past the last object
mon_overflow        all 8 exact monitors busy while every source takes its
                    overflow slot
mon_retry_full      all 8 exact monitors and the overflow slot of a source
                    busy, so its next arm gets RETRY
mon_hash_collision  all 8 exact monitors busy while overflow arms on
                    colliding lines are woken together
apb_registers       CONFIG reports 8 monitors and log2 NumObjects = 6
dom_registers       DOMAIN_LIMIT resets to 0x0020_0840, whose monitor cap is
                    the 8 exact monitors
dom_core_errors     object indexes 64 and 65 get ``ERR_OBJ_OFF`` before any
                    domain check and count no domain error
==================  ===========================================================

The list holds 43 tests on fixed seeds: object operations and errors, the
full waiter pool, doorbell bursts, a frame scenario, one seed of the ring
frame scenario, monitor arms, register corners, resets, short random mixes,
six tests of combined barriers that run as other clusters than on the full
build, and six tests of software domains. The 30 tests of release 1.0 took about a minute of simulation on
one core. The atomic path has the same
sizes in both builds, so its long random, throughput and decode tests run on
the full build only. Every other test of release 1.0 in ``dv/tb/tests.list``
passed once on the reduced build, but only the listed ones run in ``make
test``. The directed ring tests and ``read_layout`` also passed once on the
reduced build.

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
       misalignment, and the order of the checks when several fail. Object
       opcodes on objects that are off get ``ERR_OBJ_OFF``, and a 32-bit arm
       at offset 2 gets ``ERR_ALIGN``. The object window wins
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
   * - ``reset_all_ports``
     - Three resets, one of them a single cycle long, while random atomics,
       monitor arms, parked takes and slow doorbell write and read bursts are
       in flight, with an atomic held on the request channel through each.
       The held atomic is answered and nothing from before the reset is, the
       registers read their reset values, INIT_BUSY is set and both objects
       are off after the sweep. Then every port is used again, and memory is
       compared after a flush.
     - reset under traffic, ports in reset
     - none
   * - ``flush_idle``
     - STATUS after reset, IDLE low with 8 lines held, CTRL.FLUSH and
       FLUSH_BUSY while a slow release channel keeps the flush visible, all
       lines returned, a ninth line evicting one, and four flushes in the
       middle of traffic.
     - flush and idle
     - none
   * - ``apb_registers``
     - Reset values of every register, writable fields whole and by byte
       (the three mode bits of OBJ_MODE and OBJ_RING.HEAD among them),
       read-only registers refusing writes, unmapped offsets reading 0 with
       PSLVERR, OBJ_CMD refused, THRESH_PEND reading 0, write-one-to-clear
       bits, no wait states.
     - registers
     - none
   * - ``csr_spec_corners``
     - OBJ_CMD reads 0 with OKAY and no wait states, during the sweep and
       after commands. OBJ_RING.TAIL and the read-only bits of OBJ_MODE
       ignore writes without PSLVERR, and a mode of 6 is kept until a
       command. A credit object written with a head past its limit is
       accepted and reads OBJ_RING as 0, and a ring's READ loads its head and
       tail. ERR_COUNT keeps its count after a write with PSTRB 0
       and clears on a write with any byte enabled. STATUS.IDLE reads 0 while
       the first beat of a 64-bit CAS waits for its second, for a good pair
       (IDLE again after a flush) and for a misaligned one (IDLE again after
       its one ERROR).
     - registers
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
   * - ``gls_smoke``
     - Every unit in one short run, also run on the netlist by ``make gls``.
       Eight cores send 60 random atomics each on 6 lines of 2 words while
       the directed port posts, tries and takes on a credit object (one take
       parks until a post covers it), posts 3 to a ring of 4 from slot 2 so
       that the post wraps, takes 2 of them and reads the ring back, a
       three-beat FIXED doorbell burst wakes two parked takes, an AXI read
       returns the object, and an arm on a line of its own waits until a
       home notice wakes it. A READ of an object moved to domain 1 then
       fails with a domain error, and a TAKE is refused at a pool cap of 0.
       Last, a single flip at a random codeword bit is corrected under a
       TRY_TAKE (ECC_COUNT, ECC_LAST and CORRECTED checked), and ECC_INJECT
       with ARM alone makes a record uncorrectable, so a READ and the TAKE
       parked on it get ERROR. About 1,700 cycles without the record
       errors.
     - gate-level sign-off
     - ``response_ok_<op>_<size>`` for all 20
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
alignment.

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
     - ``mon_dr1_dirty_copy``
     - passes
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
     - ``mon_dr6_other_word``
     - passes
   * - C-M1
     - A pending monitor that ignores a notice arriving ahead of READ_DATA
       loses a wake.
     - ``mon_notice_in_read_cycle``
     - passes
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

``perf_ring_rate`` measures the rate of a ring object in the same way. Its
result is given with the other ring figures under Ring tests.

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
     - port active in the reset window, or a ready low at the fourth edge
       (see above)
   * - ``link_in_accepted``, ``link_out_message``
     - link message taken at the link input, new message in the link output
   * - ``link_out_backpressure``
     - link output valid while the link model is not ready
   * - ``link_out_stalled``
     - stretch of link output held in the traffic of ``link_random`` and
       ``link_doorbell_refused``
   * - ``link_root_group``, ``link_member_group``,
       ``link_doorbell_only_group``
     - group of ``link_random`` rooted here, rooted elsewhere, or met by
       doorbells only
   * - ``link_doorbell_refused``
     - doorbell arrival on a held barrier answered SLVERR, and sent again
       (``link_random``, ``link_doorbell_refused``)
   * - ``link_stale_dropped_by_cfg``, ``link_stale_cancelled_by_abort``
     - RELEASE operation of ``link_stale_owed`` still owed in the link table
       when a LINK_CFG write or an abort detached it
   * - ``link_drop_DROP_NO_EFFECT``
     - RELEASE operation without effect logged in ``link_drops``
   * - ``link_reset_with_message_held``
     - reset of ``link_reset`` with a message held in the link output
   * - ``link_walk_reconfigured``, ``link_walk_late_arrivals_flushed``
     - round of ``link_walk_reconfigure``, and one in which the next
       generation's arrivals were flushed by the rewrite
   * - ``ring_frame_grant_wraps``, ``ring_frame_big_wrap``,
       ``ring_frame_multi_slot``
     - grant in ``ring_frame`` whose slots wrap on a small ring or on the
       ring of 65,535, and a grant of several slots
   * - ``ring_frame_try_take_fail``, ``ring_frame_full``
     - try-take answered FAIL in ``ring_frame``, and a channel that found
       its ring without a free slot
   * - ``ring_frame_post_past_size``, ``ring_frame_refused``
     - doorbell post of more than the ring's size, and a core operation that
       the ring must refuse, in ``ring_frame``
   * - ``ring_frame_post_pair``, ``ring_frame_post_narrow``,
       ``ring_frame_cmd_read``
     - ring post sent as a FIXED pair of beats or as one 4-byte beat, and an
       OBJ_CMD READ of a running ring
   * - ``ring_reset_with_open_requests``
     - reset of ``ring_reset`` with a doorbell burst still open

Objects and waiters in the reference model
------------------------------------------

The object part of ``asu_ref_model`` lives in ``dv/tb/tb_model_obj.svh``,
with its types in ``dv/tb/tb_obj_types.svh``. For every object it keeps a
set of serializations (``tb_obj_cand``). A serialization holds the record
(mode, generation, count, limit, threshold, a ring's head, THRESH_PEND bit),
the FIFO list of parked waiters, the OK wakes it still owes in list order, the
ERROR wakes of flushes, and the results of applied operations whose answer
has not been seen yet.

Operations are queued per object and per port. The ports are the core
request channel, doorbell writes, doorbell reads, OBJ_CMD and, for objects 0
to 15, the link input (see Combined barriers), and each is applied in its own
order. The engine may order the ports freely, so we do
not pick an order when an operation arrives. A serialization applies queued
operations only when an answer needs them, in every interleaving that keeps
each port's order, and the answer keeps the serializations it fits. A core
answer is the answer itself or a wake. A doorbell beat is forced when vdma
checks its B or R response, and a command when its APB write completes.

For example, a take of 1 is parked on a credit object with count 0, and a
doorbell post of 1 and a core READ arrive together. If READ answers count 0
with the waiters bit set, only the serialization with READ ahead of the post
is kept, and the wake of the take must follow. If READ answers count 0 with
no waiters, the post came first and freed the take.

Two rules keep the set small. Answers of one object's core requests given at
once leave in arrival order, so when a request is answered every earlier
request of the same object that is still unanswered must have parked. The
one exception is a wake. Because answers and wakes wait in queues of their
own, a wake may leave ahead of an earlier request's answer when the response
channel has been not ready in at least one cycle since that request. A
request that would park may get RETRY only when at least ``NumWaiters``
parking requests accepted before it were still unanswered at its
acceptance, and during the reset sweep any core object request may get
RETRY.

Doorbell and command results are decided in the same search. At the B or R
handshake, or when the OBJ_CMD write completes, the model tries to apply the
operation in every serialization at once. Where that would leave more than 16
serializations, because open core requests could fall on either side of it,
the result is kept on the operation and each serialization checks it when it
applies the operation. Every operation that arrives after such a result, at
any port, is applied after it, since the engine had applied it before the
port answered. Before a reset, at the end of a test and when a test reads
the model's error count, the model applies every operation with a kept
result and checks it, and an error that a command or a continuation pass
logged is counted once every serialization has applied it.

For example, a doorbell post answers B OKAY while eight core takes and
try-takes of the same object are unanswered. Forcing the post would keep one
serialization for every place it can take among them, each with its own
answers still to come, so the post is kept with the result "did not fail".
When a try-take answers with the count after the post, only the
serializations that applied the post before it remain, and each of them
checked there that the post did not fail.

The search has no cap. A search past 50,000 orders or serializations fails
the test, and at the end every kept result must have been checked. Each test
prints the largest search and set it needed.

The model also checks that the credits granted to an object never exceed
its configured counts plus everything posted to it, that every parked
waiter is answered exactly once, that OK wakes of one object leave in list
order, and that an OBJ_CMD READ never shows a credit count above the limit,
a barrier count at or above it or a flag count above 1. When the test reads
OBJ_RING, a ring must also show a head below its size and a tail of head
plus count modulo the size, and every other mode 0 in both fields. Engine
errors go to the model's error list when their answer is seen, and
ERR_RECONFIG when every serialization agrees that the command found
waiters. A reset drops every serialization and every open request, so an
answer to a request from before the reset fails as unexpected.

ECC_INJECT is followed per object (see Record protection for the model of
its outcomes). The tests of release 1.0 that spoilt a record with
PARITY_INJECT now write ECC_INJECT with ARM alone, which makes the next
record written uncorrectable. A test that arms it while only one object has
work for the engine calls ``obj_arm_parity``, and the next operation the
model applies to that object writes the bad record. A post to a credit
object or a ring, from a core or a doorbell, is followed by a continuation
pass whenever two or more waiters were parked and the count plus the amount
covered the head's amount, also when the post fails past its limit. The
pass meets the bad record, turns the object off, logs ERR_ECC with source
and tag 0 and flushes the waiters still parked. For a post that succeeded
the first waiter has been granted by then. Without a bad record the pass
after a refused post changes nothing.

The doorbell side of the bench calls the model once per beat that reaches
the engine.

=============================================  ==================================================
Function                                       Use
=============================================  ==================================================
``dbl_write(index, data, cycle)``              at the W handshake, returns a handle
``dbl_write_result(handle)``                   0 applied, 1 may have failed or is
                                               checked later, 2 failed in every
                                               serialization
``dbl_burst_seen(handles, slverr)``            at B, prunes with the response and frees the
                                               handles
``dbl_read(index, cycle)``                     per read beat at the AR handshake
``dbl_read_seen(handle, failed, data)``        at R, checks the beat and frees the handle
``obj_cmd_start`` and ``obj_cmd_done``         around the OBJ_CMD write, with the loaded state
                                               for a READ
=============================================  ==================================================

Ring objects
~~~~~~~~~~~~

A ring is a credit object whose grants carry slot indices. The model runs it
through the credit rules with the size as the limit and keeps its head beside
the count. An answer to a post, take or try-take on a ring carries the
count and, in ``data[63:48]``, the tail before a post or the head before a
take. A woken take gets the head of the pass that grants it, and every grant
moves the head on by its amount. READ adds mode bit 2 and the head to the 1.0
layout. The doorbell side of the model posts to a ring as to a credit object,
and its shadow reads back the head the ring was written with, because only
takes move it.

The serializations already predict every slot. Beside them the model keeps
a slot-order check per ring that looks at the response port only and takes
no part in the search. It holds the slot where the next grant must
start, and it is fed every OK answer of a take or try-take and every OK wake
on the ring as they are seen. A grant that starts at that slot moves it on by
the grant's amount. A grant that starts anywhere else is held in a list,
because a wake may leave after the answer of a later grant, and it joins the
sequence once the grants before it have been seen. At the end of the test
(``flush_and_check``) every list must be empty, which means that every slot
was handed out once, in order and with no gap. An OBJ_CMD WRITE starts a new
sequence at the written head and keeps the old one open for grants that were
given before the write and answered after it. The check also counts each
ring's slots and laps, which ``ring_frame`` compares with its own counts.

For example, a post of 3 to an empty ring of 8 at head 5 frees a parked take
of 1 while the response channel is stalled, and a TRY_TAKE of 2 right behind
it is granted slots 6 and 7. When the try-take's answer leaves first, the
check holds it until the wake with slot 5 has been seen, and the sequence
then stands at slot 0.

Object tests
~~~~~~~~~~~~

The directed tests send from the bench's directed port and check each answer
against the specification as well as the model. The random tests use
``obj_core_driver`` on every core with tags from the shared tag map, a kicker
that posts, sets and arrives from the directed port so that parked requests
keep moving, and a drain that reconfigures objects until nothing is parked.

.. list-table::
   :header-rows: 1
   :widths: 22 50 14 14

   * - Test
     - What it does and checks
     - Review row or case
     - Cover points or metrics
   * - ``obj_ops_credit``, ``obj_ops_flag``, ``obj_ops_barrier``
     - Every opcode in each mode with its response data, parking and
       wakes, the READ format, OBJ_CMD READ, the errors of the other modes,
       counts and limits at 2^32 - 1, every opcode on an off object.
     - object operations
     -
   * - ``obj_errors``
     - ERR_OBJ_OFF, ERR_OBJ_MODE, ERR_OBJ_LIMIT and ERR_OBJ_AMOUNT with
       ERR_INFO, ERR_ADDR and ERR_COUNT. Refused OBJ_CMD writes and command
       values leave the object as it was and log nothing. An off record
       written with a count reads back as written. Indices of
       ``NumObjects`` or more in the reduced build. Decode errors come first.
     - DR-8
     - ``error_<code>``
   * - ``obj_dr8_amount``
     - 72 takes of 0 or above the limit are all refused and never fill the
       pool. A take of exactly the limit parks and is served. Limits of 0
       are refused at configuration.
     - DR-8
     -
   * - ``obj_dr4_single_pop``
     - One credit posted to two parked takes wakes only the first, in three
       rounds.
     - DR-4
     -
   * - ``obj_back_to_back_posts``
     - Limit 2, two takes of 1 parked, two posts of 2 back to back or 1 to 3
       cycles apart. Both posts succeed and the count ends at 2. A TRY_TAKE
       right behind the post answers FAIL with count 0.
     - R-15
     -
   * - ``obj_fifo_no_pass``
     - A take of 4 at the head is never passed by takes or try-takes of 1.
     - R-16
     -
   * - ``obj_post_continuation``
     - One post frees three takes in list order and stops at the fourth.
       Try-takes and reads arrive while the continuation runs.
     - continuation
     -
   * - ``obj_pool_full``
     - 64 waits parked. WAIT, TAKE and ARRIVE get RETRY, the arrival is not
       counted and nothing is logged, while TRY_TAKE, POST and a take served
       at once still work. A release makes room again, and 64 arrivals fill
       the pool a second time.
     - pool full
     -
   * - ``obj_reconfigure_parked``
     - OBJ_CMD WRITE with takes, waits and arrivals parked. Each waiter gets
       ERROR, ERR_RECONFIG is logged once per command that found waiters and
       never otherwise. Then reconfigurations between random core traffic.
     - reconfiguration corner case
     - ``obj_reconfigure_under_traffic`` 3
   * - ``obj_parity_parked``
     - ECC_INJECT with ARM alone (an uncorrectable error) met by a core READ
       (ERR_ECC with its source and tag, waiters flushed, object off), by
       OBJ_CMD READ (zeros, source and tag 0), replaced by OBJ_CMD WRITE
       without an error, and carried by the record of an OBJ_CMD WRITE.
     - uncorrectable record
     -
   * - ``obj_threshold_irq``
     - THRESH_PEND for credit, flag and barrier crossings, only upward,
       counted before the takes a post frees. A threshold of 0 never fires.
       IRQ_STATUS.THRESHOLD and ``irq_threshold_o`` with enable and clear.
     - thresholds
     -
   * - ``obj_random``
     - Eight cores on nine objects of all modes, response backpressure,
       atomics mixed in, operations in the wrong mode and bad amounts. At
       the end ERR_COUNT and THRESH_PEND are compared with the model.
     - ordering, FIFO waiters
     - at least 120 OK wakes
   * - ``obj_random_pool``
     - Up to ten parking requests open per core, more than the pool holds,
       so RETRY comes from a full pool under traffic.
     - pool full
     - RETRY seen
   * - ``obj_reset_sweep``
     - A take parked before reset is never answered. STATUS.INIT_BUSY is set
       after reset, the first OBJ_CMD waits for the sweep, the object of the
       lost take is off and every object but the one configured reads as
       off. Runs with ``+fakeram_random``.
     - R-13
     -
   * - ``obj_first_cycle``
     - An object request presented through reset is taken at the fourth edge
       and answered RETRY, and so is one during the sweep. After the sweep
       the object is served. Runs with ``+fakeram_random``.
     - reset
     -
   * - ``obj_reset_mid_traffic``
     - Three resets under random object traffic with waiters parked, then
       traffic again against a fresh model.
     - reset under traffic
     - ``obj_reset_with_open_requests``
   * - ``obj_wake_latency``
     - From the edge that accepts a POST to the edge that raises the parked
       take's wake (response channel always ready), a barrier of 8 releasing
       7 parked arrivals, and one post freeing four takes.
     - DR-11
     - ``obj_post_to_wake_cycles`` 6, ``obj_release_to_first_wake_cycles``
       6, ``obj_release_wake_spacing_cycles`` 1.0,
       ``obj_continuation_wake_spacing_cycles`` 2.0
   * - ``obj_barrier_fast_core``
     - A fast core arrives again right behind the releasing arrival, or 1 to
       2 cycles later. It parks in the next generation while the old wakes
       leave.
     - fast core corner case
     -
   * - ``obj_cmd_refused``
     - Every OBJ_CMD WRITE the register block refuses, at its boundary and
       one past it. A barrier written at limit - 1 and a flag written at 1
       are accepted, a barrier at or past its limit and a flag at 2 or
       2^32 - 1 are refused, and so are credit counts past the limit and
       limits of 0. The object keeps its record and its parked waiter, as
       OBJ_CMD READ and later operations show, and nothing is logged.
     - configuration registers
     -
   * - ``obj_parity_continuation``
     - ECC_INJECT with ARM alone is armed, then four takes of 1 parked by
       four cores get a post of 4 from a fifth core or from one doorbell
       beat. The post answers OK with count 0 (B OKAY for the beat), the
       first take wakes OK, the other three get ERROR, ERR_ECC is logged
       once with source and tag 0, and the object reads back off. Two more
       rounds park a take of 4 second and post 1, so the pass after the
       first grant finds the next take short and still meets the bad record.
     - uncorrectable record
     -
   * - ``obj_parity_failed_post``
     - Ten rounds per seed on a fresh credit object. Two to six takes (one
       in the first two rounds) park with the head short of the count, then
       a post from a core or one doorbell beat fails past the limit. Without
       an injection the takes stay parked and the object is unchanged. With
       ECC_INJECT armed (ARM alone) the post is ERROR (SLVERR), every take
       gets ERROR, ERR_INFO keeps the post's ERR_OBJ_LIMIT or ERR_DOORBELL,
       ERR_COUNT is 2 with the pass's ERR_ECC, and the object reads back
       off. With one take no pass runs, the take stays parked and the next
       READ meets the bad record with its own source and tag. Seeds 257,
       263 and 269.
     - uncorrectable record
     -
   * - ``obj_parity_chain_lost``
     - A doorbell run posts 1 to three objects and then to X, where two or
       three takes are parked, and ECC_INJECT with ARM alone is armed for the
       write of the post to X. The post fails past the limit (7, and 2^32 - 2
       to check that the sum does not wrap) or grants the head and leaves the
       next take short. Either way the pass that follows must meet the bad
       record. Every take not granted gets ERROR, ERR_ECC is logged with source
       and tag 0, X reads back off and the other objects keep good records. In
       six of the twelve rounds a core READ of the first object waits through
       the run, so it takes the slot after the fourth doorbell and the pass
       must wait. The test first finds, at the ports, the send time at which
       the READ sees only the first post of the run, and with no takes parked
       the arm time at which only X gets the bad record. Seeds 281 and 283.
     - uncorrectable record, R-14
     - ``obj_chain_streak`` 6

Ring tests
~~~~~~~~~~

The ring tests are in ``tb_tests_ring.svh`` (the ring frame scenario and the
measurements) and ``tb_tests_ring_cases.svh`` (the directed cases). The
directed cases keep their own copy of each ring's head and count and check
every answer against it as well as against the model.

.. list-table::
   :header-rows: 1
   :widths: 20 10 52 18

   * - Test
     - Seeds
     - What it shows
     - Review row or case
   * - ``ring_frame``
     - 601, 607, 613
     - Sixteen channels, two to a ring, fill eight rings and ring their
       doorbells, and the eight cores drain them. Four rings of 4 slots make
       at least 1,000 laps each, rings of 1, 3 and 5 slots make 160, and a
       ring of 65,535 slots takes about 2,000 slots in posts of up to 48,
       starting a little before its wrap. Heads and counts start at random.
       The test stamps each slot with a fill number when its channel fills
       it, and a core checks that the slots of its grant hold consecutive
       fills that nobody else holds. Takes are mostly of one slot, otherwise
       of two or three or of the whole ring (up to 64 on the large ring), and
       three in ten are try-takes. Posts go as one beat, one 4-byte beat or
       a FIXED pair. Core READs, doorbell reads, OBJ_CMD READs and refused
       operations run alongside, with response, B, R and W readiness drawn
       per seed. At the end every ring is empty with its head where the posts
       left it (OBJ_CMD READ and one doorbell read burst over all eight), the
       model's slot count equals the cores', and ERR_COUNT matches the
       refused operations.
     - ring frame scenario, DR-20
   * - ``perf_ring_rate``
     - 617
     - Eight cores alternate POST and TAKE of the same 1 to 4 slots on one
       ring of 65,535 kept half full, up to eight in flight per core, 10,000
       operations with the response channel always ready. Nothing parks, and
       every answer must be OK. The rate is counted as for the hot counter,
       and the final head and the model's slot count are checked.
     - ring rate
   * - ``ring_wake_latency``
     - 619
     - On a ring of 8, one parked take woken by a core POST and one by a
       doorbell post, four times each, then four one-slot takes freed by one
       post across the wrap, from each port. Every wake must carry its slot.
     - DR-19, wake latency
   * - ``ring_wrap``
     - 601
     - Rings of 1, 2, 3, 4, 5, 7 and 65,535 slots. Single slots through the
       wrap by TAKE and TRY_TAKE, grants of up to three slots from S - 1, the
       whole ring in one grant, a TRY_TAKE of S + 1 answered FAIL, and a
       parked take woken across the wrap. READ and OBJ_CMD READ after each
       step.
     -
   * - ``ring_post_frees_several``
     - 603
     - A core POST of 6 under takes of 1, 2, 3 and 1 parked from slot 5 of
       8 wakes the first three with slots 5, 6 and 0 in list order and
       leaves the fourth parked until the next post. The same with a
       doorbell post of 4 from slot 6, and a post of 10 that frees takes of
       2, 3 and 4 across the wrap of a ring of 16.
     - continuation
   * - ``ring_behind_parked``
     - 607
     - A take of 3 parked over 2 filled slots. TRY_TAKEs of 0, 1 and 2 answer
       FAIL and a fresh TAKE of 1 parks behind it, and each take is granted
       only after the one ahead, with the slots that follow. Then the same
       behind a take of the whole ring of 6 with 5 filled.
     - R-16, DR-18
   * - ``ring_dr18``
     - 613
     - The case of DR-18 on an empty ring of 4. The take of 3 gets slot 0
       and the fresh take of 1 slot 3 from the second post of 2. With a
       second post of 1 the take of 3 is woken alone and the take of 1 waits
       for the next post.
     - DR-18
   * - ``ring_dr21``
     - 617
     - A ring of 4 at head 3 with count 1 is read by OBJ_CMD READ and written
       back with a new threshold. The next take gets slot 3, the next lap
       follows on, and THRESH_PEND fires at the new threshold. The same
       across the wrap of a ring of 5 (head 4, count 3, tail 2).
     - DR-21
   * - ``ring_errors``
     - 619
     - Posts past the size from a core (one whose sum passes 32 bits) and a
       doorbell, takes of 0, S + 1 and 2^32 - 1, and SET, CLEAR, WAIT and
       ARRIVE, each with ERR_INFO and ERR_COUNT and the ring unchanged. Every
       refused ring WRITE and modes 5 to 7 are written over the ring while a
       take is parked. Nothing is logged, and the take stays parked and is
       later served from where the ring stood. The largest accepted rings
       (full at 65,535 from head 65,534, and full at one slot).
     - DR-8
   * - ``ring_mode_change``
     - 631
     - Ring to credit, credit to ring and ring to ring, each with takes
       parked. Every write flushes them with ERROR and logs ERR_RECONFIG
       once. Credit answers carry no slot afterwards, and a change without
       takes logs nothing.
     - reconfiguration corner case
   * - ``ring_parity``
     - 641
     - Three rings with takes of 2 and 3 parked and ECC_INJECT with ARM
       alone (an uncorrectable error) armed for a post's write. The bad
       record is met by a core TAKE, a doorbell post and an OBJ_CMD READ in
       turn. Both takes get ERROR, ERR_ECC is logged once with the source
       and tag of the operation that met it (0 for the doorbell post and the
       command), and the ring reads back off.
     - uncorrectable record
   * - ``ring_doorbell_burst``
     - 643
     - One INCR burst posts 2 to each of four rings with takes parked, and
       the beat for one ring is past its size. The burst answers SLVERR with
       that beat logged, the other three rings wake their takes with the
       right slots, and the failed ring keeps its take until a later post. A
       read burst over the four rings checks their READ data.
     - corner case
   * - ``ring_reset``
     - 647, 653
     - Three resets under random ring traffic from the cores and two DMA
       channels, with a take parked and a slow FIXED burst of posts open.
       After the sweep every ring is off and nothing from before is
       answered. A ring TAKE presented from the first cycle after a reset of
       1 and of 4 cycles is taken at the fourth edge and answered RETRY, and
       the ring works after the sweep. Then ring traffic again and memory
       compared after a flush.
     - reset under traffic, first cycle after reset
   * - ``read_layout``
     - 659, 661 (cluster 2)
     - READ, 8-byte and 4-byte doorbell reads of credit, flag and barrier
       objects with and without waiters (a barrier in both generations), of
       a held combined barrier and after its release, and of rings with head
       bits in every nibble, each compared bit for bit. The 1.0 modes keep
       ``data[37]`` and ``data[63:48]`` at 0, and an off object answers ERROR
       and SLVERR.
     - DR-20

Every run in the table passes. The three ``ring_frame`` seeds ran 63,000 to
72,000 cycles each, every ring of 4 made 1,000 or 1,001 laps, the ring of
65,535 wrapped once, and 3,900 to 4,260 parked takes were woken per seed.
``ring_frame`` 607 is also in ``dv/reduced/tests.list``.

The latencies run from the edge that takes the post (for a doorbell post,
the later of its AW and W handshakes) to the wake, with the response channel
always ready.

.. list-table::
   :header-rows: 1
   :widths: 40 8 22 30

   * - Metric
     - Seen
     - Target
     - Test
   * - ``ring_cycles_per_op``
     - 2.000
     - at most 2
     - ``perf_ring_rate``
   * - ``ring_post_to_wake_cycles``
     - 6
     - at most 10
     - ``ring_wake_latency``
   * - ``ring_doorbell_to_wake_cycles``
     - 7
     - at most 10
     - ``ring_wake_latency``
   * - ``ring_continuation_wake_spacing_cycles``
     - 2.0
     - at most 2
     - ``ring_wake_latency``
   * - ``ring_doorbell_continuation_wake_spacing_cycles``
     - 2.0
     - at most 2
     - ``ring_wake_latency``

The first wake of a post that frees four takes also came 6 cycles after a
core post and 7 after a doorbell post, as for a credit object, and the
spacing shows that each continuation pass takes the next read slot (DR-19).

Ring checks in the RTL
~~~~~~~~~~~~~~~~~~~~~~

These assertions run in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Assertion
     - Module
     - Rule
   * - ``RingGrantSlot_A``, ``RingPopSlot_A``
     - ``asu_sobj_exec``
     - a grant answered at once and a pop of a parked take start at the head
   * - ``RingHeadStep_A``
     - ``asu_sobj_exec``
     - a grant moves the head on by its amount modulo the size
   * - ``RingHeadMoved_A``, ``RingGrantAboveSize_A``
     - ``asu_sobj_exec``
     - size and head change only on a grant of at most the size, a write, an
       uncorrectable record or a link abort
   * - ``RingGenerationSet_A``, ``SlotOutsideRing_A``
     - ``asu_sobj_exec``
     - a ring's generation stays 0, and only a ring pop carries a slot
   * - ``RingTail_A``
     - ``asu_sobj_decode``
     - the tail formed in the read stage is head plus count modulo the size
   * - ``CommandRingLegal_A``
     - ``asu_sobj_decode``
     - a ring written by OBJ_CMD has a legal size, count and head
   * - ``RingSlotGap_A``, ``RingPassUnchained_A``
     - ``asu_sobj_check``
     - a continuation pass on a ring pops at the slot where the pop before
       it ended
   * - ``RingAboveSize_A``, ``RingHeadPastSize_A``
     - ``asu_sobj``
     - a written ring record has its count at or below its size and its head
       below it
   * - ``SlotOutsidePop_A``, ``SlotInLongSegment_A``
     - ``asu_wait``
     - only a pop, a segment of one entry, carries a slot to its wake

Ring objects added these ``ASU_COVER`` points, which ``make coverage``
requires as it does every other.

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Point
     - Module
     - Event
   * - ``RingHeadWrap_C``, ``RingGrantAcrossWrap_C``
     - ``asu_sobj_exec``
     - a grant that wraps the head, and one whose slots run across the wrap
   * - ``RingPostPops_C``, ``RingContinuation_C``
     - ``asu_sobj_exec``
     - a parked take granted in a post's own pass, and in a continuation
       pass
   * - ``RingPostPastSize_C``
     - ``asu_sobj_exec``
     - a post refused past the size
   * - ``RingTakeZero_C``, ``RingTakeAboveSize_C``
     - ``asu_sobj_exec``
     - a TAKE of 0, and one above the size
   * - ``RingTryTakeFails_C``
     - ``asu_sobj_exec``
     - a TRY_TAKE answered FAIL
   * - ``RingWriteRefused_C``
     - ``asu_csr_obj``
     - an OBJ_CMD WRITE of a ring refused

These tests and proofs cover the review cases of ring objects.

.. list-table::
   :header-rows: 1
   :widths: 8 30 34 28

   * - Case
     - Top-level tests
     - Unit tests
     - Proofs
   * - DR-18
     - ``ring_dr18``, ``ring_behind_parked``
     - ``ring_fresh_take``
     - ``sobj-atomic`` (R-16, rings included), ``sobj-ring_cover``
   * - DR-19
     - ``ring_wake_latency``
     - ``ring_wake_order``
     -
   * - DR-20
     - ``read_layout``, the READs of ``ring_frame``
     - ``ring_basic`` and every READ of the object engine bench,
       ``csr ring_cmd``
     - ``sobj-ports``
   * - DR-21
     - ``ring_dr21``
     - ``ring_commands``, ``csr ring_cmd``, ``csr obj_ring``
     -

What the object checks leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The model does not bound how long an operation may wait at the engine,
  so it accepts any order of open operations from different ports, also
  orders that the arbiter's timing rules out.
* A full pool is checked exactly only in ``obj_pool_full``. In random
  traffic RETRY is allowed whenever enough parking requests could have been
  open, and it is never demanded.
* THRESH_PEND is compared only for objects whose bit is the same in every
  serialization left, and only after traffic stops.
* A burst answered SLVERR is still applied at once in every serialization,
  because the failing beat may be on another object. It therefore does not
  benefit from the kept results, but it counts against the same limit.
* The model takes "the count plus the amount covered the head's amount" as
  an exact sum, and no test posts near 2^32 with waiters parked.
* The slot-order check matches a grant by its first slot only, so it cannot
  tell a grant held back for a lap or more from one of the next lap. The
  serializations still check the slot of every answer.
* Ring traffic runs on rings of 1, 3, 4 and 5 slots in ``ring_frame``, 4 to
  8 in ``ring_reset``, 1 to 7 in the unit bench's ``ring_random`` and 1 to 3
  in the proofs. Larger rings are run only as one ring of 65,535 in
  ``ring_frame`` and ``perf_ring_rate`` (the frame's ring wraps once per seed
  and makes no lap) and in directed tests of 16 and 100 slots.
* In ``ring_frame`` only one channel of a ring posts at a time, because the
  doorbell beats of two channels may reach the engine in either order and
  the fill numbers would no longer follow the slots. In the top bench two
  producers meet on one ring only in the random traffic of ``ring_reset``,
  which the model checks alone. ``ring_frame`` has no reset, and
  ``ring_reset`` covers resets under ring traffic.
* The four-cluster bench runs no rings.

Object engine unit bench
------------------------

The unit bench of ``asu_sobj`` (``tb_sobj`` in ``dv/unit/sobj``) drives the
engine's core, doorbell and command ports and checks every response, wake,
doorbell result, command result, error event, threshold pulse, injection pulse
and corrected-error report against its own model of objects and waiters. The
model and the tests were written from the interface specification (Sync
objects, Doorbell port, Configuration registers, Reset) and the engine's port
list, without the RTL of the engine or the waiter pool.

The model holds every object's mode, generation, count, limit, threshold, head
(for a ring) and parked list, and flags for a record that was written with a
single or an uncorrectable error, with the domain bits an uncorrectable one
keeps. It takes an operation in the cycle the engine accepts it and turns it
into the expected outputs at once: the core response by source and tag, the
wakes of the object, the doorbell result, the command state, the log entries
and the threshold pulses. On a ring the response and the wake carry the slot
that the model's head gives. The order between ports on one object is free, so
the bench gives an object to one port at a time. An object is claimed by a port
when a request for it is presented and stays claimed until every request of
that port on it has an output. A parked core operation has none, so it counts
as done when a later core operation on the same object answers (a READ serves
as a fence) or when the engine is idle. Within one port the acceptance order is
the engine's order for one object, so the model sees the operations in the
order the engine serves them. Only ``port_race`` and ``squash`` let two ports
meet on one object, and there the model takes them in acceptance order and
``port_race`` also accepts the core data of the other order.

The outputs are checked as follows.

* Core responses match by source and tag. Every source and tag is unique
  among the operations not yet answered, and each response must match its
  expectation in status and data.
* OK wakes of one object must leave in list order. ERROR wakes of a flush
  (reconfiguration or uncorrectable record) may leave in any order.
* Doorbell results come one per accepted beat, in acceptance order. Data is
  checked for read beats that did not fail.
* A command done must carry the state read or written.
* Log entries are matched as a set on code, source, tag and address. A
  doorbell beat that meets an uncorrectable record must log ERR_ECC once and
  nothing else.
* Corrected-error reports must name an object on which the model expects a
  correction, one report for each.
* Threshold pulses are counted per object.
* A response or wake must stay valid and unchanged until it is taken, and
  ``idle_o`` must be low while one is queued.
* Every ready output must be low in reset and while ``init_busy_o`` is high.

A test ends when no output is due and the engine has been idle for eight
cycles. A missing output fails the test with a list of what is still due.

The random traffic runs on a few objects at a time so that operations meet
on them. Ready of the response and wake paths is drawn each cycle, commands
configure objects as the register block would let them through (no credit or
barrier with a limit of 0, no credit count above its limit, a barrier count
below its limit and a flag count of 0 or 1), and random commands also
reconfigure objects with waiters parked. To keep the outcome of a park
exact, the random traffic holds at most 56 operations that may park and are
not yet answered, so the 64-entry pool never fills there. The full pool is
tested on its own.

Every operation writes its record back, so the model puts an armed
injection on the object of the next operation it takes, of any kind. It
classifies the injection by the codeword bits it flips, as the specification
does (Record protection), and needs no check matrix. The next operation on
that object counts a single error as a correction and meets two as an
uncorrectable record, whether it reads the word from the SRAM or takes it by
the bypass.

The RAM model takes the plusarg ``+fakeram_random``, which fills the macro
with random data at time 0, so the reset sweep starts from whatever a
powered-up macro holds.

.. list-table::
   :header-rows: 1
   :widths: 22 8 54 16

   * - Test
     - Seeds
     - What it shows
     - Review row
   * - ``credit``
     - 1
     - POST, TAKE and TRY_TAKE with their data, parked takes woken in order,
       limit and amount errors, the full 32-bit range.
     -
   * - ``flag``
     - 1
     - SET, CLEAR and WAIT, SET waking every waiter, doorbell set and clear
       by data bit 0.
     -
   * - ``barrier``
     - 1
     - Arrivals and release with the generation, doorbell arrivals that never
       park, a fast core parking in the next generation while the last one
       is still being woken.
     - corner case
   * - ``errors``
     - 1
     - Every opcode on an off object and in every mode from the core and the
       doorbell port, posts past the limit from both.
     -
   * - ``doorbell``
     - 1
     - Beats at full rate and with gaps over credit, flag and barrier objects
       with waiters parked.
     -
   * - ``commands``
     - 1
     - OBJ_CMD READ and WRITE, the waiters bit, commands under core traffic.
     -
   * - ``pool_full``
     - 1
     - 64 takes parked, then TAKE, WAIT and a core ARRIVE answered RETRY (the
       arrival not counted), one post frees one entry for the next waiter.
     -
   * - ``single_pop``
     - 1
     - Two takes parked, one credit wakes only the first.
     - DR-4
   * - ``take_amount``
     - 1
     - Takes of 0, above the limit and of 2^31 answered ERROR.
     - DR-8
   * - ``reset_sweep``
     - 1, 2
     - From random RAM contents every object reads off after the sweep, a
       reset with takes parked loses them, requests from the first cycle
       after reset wait for the sweep, a post to the old object fails and a
       new waiter stays parked.
     - R-13
   * - ``doorbell_starvation``
     - 1
     - Failing doorbell posts at full rate while core reads and commands
       wait, one at a time and together.
     - R-14
   * - ``post_continuation``
     - 1
     - Limit 2, two takes of 1 parked, two posts of 2 back to back from either
       port, a try-take or a doorbell read right after the post, and eight
       chained posts with the wake path stalled.
     - R-15
   * - ``fifo_no_pass``
     - 1
     - A take of 4 parked with count 2, then takes and try-takes of 1 and
       posts. New takes park behind it and try-takes answer FAIL.
     - R-16
   * - ``reconfigure_parked``
     - 1
     - OBJ_CMD WRITE on credit, flag and barrier objects with waiters parked
       and the wake path closed. Every waiter gets ERROR, ERR_RECONFIG is
       logged once per object.
     - corner case
   * - ``flush_order``
     - 1
     - Flushes by reconfiguration and by an uncorrectable record (ARM alone)
       of a list whose order differs from the pool order answer every
       waiter.
     -
   * - ``flush_behind_walk``
     - 1
     - A flush by an uncorrectable record on one object while a barrier
       release of seven waiters on another is still being walked, 0 to 5
       cycles apart.
     -
   * - ``squash``
     - 1
     - Four doorbells back to back, the last a post that frees three takes,
       with a core READ or a command READ of the same object waiting from
       0 to 5 cycles after the first beat. The READ sees every take woken.
     - R-14, R-15
   * - ``cont_hold``
     - 1, 2
     - 6 or 12 takes parked on each of two objects. A doorbell post frees
       every take of the first, and a core post frees every take of the
       second 0 to 5 cycles later and ends the first chain when its R-14
       turn comes. A try-take, take, READ or post from the core, or a command
       READ, on the first object then waits while its pass is queued and the
       second object chains, and it must see every take of the first post
       done. Fixed rounds come first, then rounds under random backpressure.
     - R-14, R-15, R-16
   * - ``parity_pass_streak``
     - 1
     - A doorbell post that owes a further pass is the fourth doorbell in a
       row while a core READ of another object waits, so the READ gets the
       next slot and the pass goes to the queue. The post fails past the
       limit (count 3, limit 10, takes of 4 and 4, post of 8) or grants the
       head and leaves no credit (count 0, takes of 4, 4 and 1, post of 4).
       Without an injection the pass changes nothing. With ARM alone armed
       for the post's write, the pass meets an uncorrectable record, logs
       ERR_ECC with source and tag 0, turns the object off and answers every
       waiter it has not granted with ERROR.
     - R-15
   * - ``parity_pass_segments``
     - 1
     - A core post that fails past the limit in the same way, with ARM alone
       armed, while the wake path is closed and four posts that
       each release one take leave one place in the segment queue. The pass
       misses its slot for want of segment room and waits in the queue until
       that place is free again.
     - R-15
   * - ``parity_parked``
     - 1
     - An uncorrectable error (ARM alone) injected on the record of the next
       operation, then met by a core operation with waiters parked, by a
       doorbell beat and by a command READ. A READ, a refused POST and a
       doorbell read take the injection too, and a WRITE replaces a bad
       record without an error.
     -
   * - ``thresholds``
     - 1
     - Crossings by posts, sets and arrivals from both ports, an increase
       counted before the takes it frees, a threshold of 0.
     -
   * - ``backpressure``
     - 1, 2
     - Random traffic with the response path, the wake path or both closed
       for 600 cycles.
     -
   * - ``wake_latency``
     - 1
     - Accepted post to the first waiter's wake, from the core and the
       doorbell port, and a barrier releasing seven waiters.
     - DR-11
   * - ``random``
     - 1 to 4
     - Random traffic on all three ports under backpressure, then every
       object reconfigured to answer its waiters.
     -
   * - ``reset_traffic``
     - 1, 2
     - Random traffic with a reset in mid-traffic with waiters parked, five
       times per test.
     -
   * - ``port_race``
     - 1, 2
     - A core READ or POST and a doorbell post on one object in the same
       cycle or up to three cycles apart. The core data may show either
       order and the count must end the same. The engine took them in
       acceptance order in every case seen.
     -
   * - ``ring_basic``
     - 1
     - POST, TAKE and TRY_TAKE on a ring of 4 with their slots, a TRY_TAKE of
       0, the head wrapping to 0 after a lap, and two parked takes woken in
       order by one post.
     -
   * - ``ring_wrap``
     - 1
     - Grants of one and three slots across the wrap of a ring of 5, a
       TRY_TAKE across it, and parked takes of 3 and 2 woken at slots 4 and
       2.
     -
   * - ``ring_wake_order``
     - 1
     - Takes of 1, 2, 1 and 3 parked on a ring of 8, from head 0 and from
       head 6, freed by one post of 7. Contiguous slots in list order, and
       the spacing of the wakes below.
     - DR-19
   * - ``ring_fresh_take``
     - 1
     - The case of DR-18: a take of 3 parked on a ring of 4, a post of 2, a
       fresh take of 1 that parks and a TRY_TAKE that fails. A second post
       of 2 wakes them with slots 0 and 3, and a second post of 1 wakes the
       first alone.
     - DR-18
   * - ``ring_errors``
     - 1
     - Posts past the size (also whose sum passes 32 bits), takes of 0 and
       above the size, TRY_TAKE of 0 and above the size, the flag and
       barrier opcodes, and doorbell posts past the size, with the ring
       unchanged. A post past the size with takes parked frees none.
     -
   * - ``ring_commands``
     - 1
     - OBJ_CMD READ of a ring's head and tail, a read and write-back in the
       middle of a lap that keeps the slot order, other modes that ignore the
       head field, and rings of 1 and of 65,535 at head 65,534.
     - DR-21
   * - ``ring_doorbell``
     - 1
     - Doorbell posts and reads of a ring of 6 from head 5, a take granted
       across the wrap, two takes woken by a doorbell post, and a doorbell
       post past the size.
     -
   * - ``ring_sizes``
     - 1
     - A ring of one slot through several laps, with parked takes and a post
       and a take of 2 refused, and a ring of 65,535 from head 65,533: a post
       of the whole ring, takes across the wrap, a parked take of the whole
       ring and a take of 65,536 refused.
     -
   * - ``ring_parity``
     - 1
     - An uncorrectable error (ARM alone) on a ring with takes parked, the
       bad record met by a core READ, by the continuation pass of a post and
       by a doorbell read. Every parked take gets ERROR and the ring ends
       off.
     -
   * - ``ring_mode_change``
     - 1
     - A ring rewritten as credit and back, each time with takes parked. All
       five takes are answered, three with ERROR by the writes and two woken
       OK on the ring.
     -
   * - ``ring_bypass``
     - 1
     - Back-to-back posts, takes, try-takes and READs on one ring from the
       core port, then doorbell posts and reads. At least 40 operations must
       take the record from the bypass.
     -
   * - ``ring_random``
     - 1 to 3
     - Four rounds of random traffic on all three ports with rings of 1 to
       7 slots at random heads beside the other modes, under random flow
       control and commands.
     -

The metrics count clock edges. A wait is the cycles from a request being
presented to its response, minus the same figure with the engine otherwise
idle. The specification bounds that wait at 9 cycles for a lone core
operation or OBJ_CMD, which may see four doorbell operations of two cycles
each before it, and at 19 cycles when a core operation and a command wait
together, because the other one and four more doorbells can then come first.
``domain_flood`` measures both against these bounds while domain 1 floods
the engine with doorbell reads and posts on its own objects and on an object
of domain 0. ``doorbell_starvation`` is the release 1.0 test of the same
waits behind doorbells of one domain, and it keeps its own looser targets of
10 and 20 cycles. The wake latency target is the block's 10 cycles less 2
for ingress and 2 for the response arbiter. The ring wake spacing is the
largest gap between two wakes of the takes that one post frees.

The results below are what each test printed when it was run alone on this
tree with ``make test BENCH=sobj TEST=<test>``.

=====================  =====================================  ======  ======  ======
Test                   Metric                                 Unit    Target  Result
=====================  =====================================  ======  ======  ======
domain_flood           sobj_core_wait_flood                   cycles  <= 9    9
domain_flood           sobj_cmd_wait_flood                    cycles  <= 9    9
domain_flood           sobj_core_wait_flood_and_cmd           cycles  <= 19   15
domain_flood           sobj_cmd_wait_flood_and_core           cycles  <= 19   18
doorbell_starvation    sobj_core_wait_doorbells               cycles  <= 10   9
doorbell_starvation    sobj_core_wait_doorbells_and_cmd       cycles  <= 20   15
doorbell_starvation    sobj_cmd_wait_doorbells_and_core       cycles  <= 20   18
wake_latency           sobj_wake_latency_core                 cycles  <= 6    3
wake_latency           sobj_wake_latency_doorbell             cycles  <= 6    3
ring_wake_order        sobj_ring_wake_spacing                 cycles  <= 2    2
=====================  =====================================  ======  ======  ======

No unit test makes a command wait the whole 19 cycles, which needs a core
operation granted ahead of it between two full streaks of doorbells. The
top-level test ``ecc_cmd_wait_shared`` reaches it (cover point
``CmdWaitShared_C``), and ``CmdWaitBound_A`` checks the bound in every
simulation.

``dv/unit/sobj/tests.list`` holds 87 runs: those of release 1.0, the ring
tests, the combined-barrier tests under Combined barriers, the domain tests
under Software domains and the ECC tests under Record protection. All the
tests of release 1.0 except ``parity_pass_streak`` and
``parity_pass_segments`` also passed on the reduced build (compiled with
``ASU_REDUCED``). Those two, the ring tests, the domain tests and the ECC
tests have not been run there. Not covered here: races between
ports on one object other than those of ``port_race`` (the claims keep the
ports apart in the random traffic) and RETRY for a full pool under random
traffic.

Register block and ingress unit benches
---------------------------------------

The register block bench (``dv/unit/csr``) has a stub of the object engine
that keeps its own record per object, holds ready low through a sweep after
reset and answers each command after a random delay, sometimes in the cycle
it takes it. The model checks that an OBJ_CMD write holds PREADY low until the
cycle after the engine is done, that the command carries the object window
as it stood, that only READ loads the window back (OBJ_MODE keeps the
generation and waiter bits of the last READ across mode writes and WRITEs),
and that refused commands answer PSLVERR and send nothing. The stub reports
a random head and tail for objects of every mode, so the block must load
OBJ_RING as 0 after a READ of anything but a ring. It also checks the
THRESH_PEND bits (a set wins over a clear in the same cycle), ECC_INJECT.ARM
(a write wins over the engine's clear), STATUS.INIT_BUSY, and ``tick_o`` in
every cycle: the first pulse comes TICK_DIV cycles after reset or after a
TICK_DIV write, then one every TICK_DIV cycles, and none for 0.

The ingress bench sends object operations to a stub with random ready and
checks their fields, that they take no quota, that they stall the channel
while not taken, RETRY without a log entry while ``init_busy_i`` is high, and
ERR_OBJ_OFF for an index past the built objects. Arms go to the tracker with
``KIND_ARM``, ``ALU_CMP_READ`` and a sign-extended 32-bit expected value, and
count against the quota until either release port frees them. A test lands
an allocation and both releases of one source in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seeds
     - What it shows
   * - ``csr obj_cmd``
     - 1, 2
     - READ and WRITE through the handshake, refusals, strobes, the reduced
       build's missing objects, random engine delays, a command during the
       sweep.
   * - ``csr thresholds``
     - 1
     - Pending bits of the first, 32nd and last object, byte clears, set and
       clear in one cycle, the interrupt and its enable.
   * - ``csr parity``
     - 1
     - ECC_INJECT with ARM alone drives the injection, ARM is cleared by the
       engine, and a write in the same cycle wins.
   * - ``csr tick``
     - 1
     - Dividers 1 to 300, 0, and rewrites that restart the count.
   * - ``csr obj_ring``
     - 1
     - OBJ_RING from reset, HEAD written whole and by byte, TAIL loaded by
       READ and kept through writes without PSLVERR, the three mode bits of
       OBJ_MODE beside its read-only bits, and both registers cleared by a
       reset.
   * - ``csr ring_cmd``
     - 1, 2
     - READ of a ring loads its size, count, head and tail, and of every
       other mode OBJ_RING as 0. A read and write-back keeps the head.
       Accepted rings at the bounds of size, count and head reach the engine
       with their head, and other modes pass the head field on as it stands.
       Then 200 ring writes, refused or not, with the engine at random speed.
   * - ``csr ring_refused``
     - 1
     - Every refusal of a ring WRITE and of modes 5 to 7, each with no
       command sent and the window and the object unchanged, the 1.0
       refusals beside a legal head, and the same window accepted once the
       field at fault is fixed.
   * - ``ingress objects``
     - 1
     - Every object opcode, the index range, quota, stalls, the sweep.
   * - ``ingress arms``
     - 1
     - Arm fields, quota, both release ports in one cycle.

The random and reset tests of both benches drive these ports as well. Built by hand with ``ASU_REDUCED``, both
passed on the reduced one before the ring registers and the link register
changes, and the register block bench has not been run there since.

Atomic-path unit benches
------------------------

The tracker, the home agent, the ALU and the response arbiter have unit
benches of their own in ``dv/unit``. Each drives its unit with behavioural
neighbours and checks it against a model written from the far-atomic rules.
``make test`` runs every line of their ``tests.list`` files, and
``make test BENCH=tracker`` runs one bench.

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - Bench
     - Runs
     - What it drives and checks
   * - ``tracker``
     - 35
     - ``asu_tracker`` with a behavioural home agent of eight slots and a
       two-stage ALU. A scoreboard checks issue order per line, lookups, slot
       inheritance, arms with their monitor allocations and READs, the ALU
       response places, and that every request issues and retires once.
   * - ``own``
     - 23
     - ``asu_own`` with behavioural tracker heads and ALU against a directory
       home with caching cores. Recall storms, the DR-2 and DR-3 recall cases,
       stale fills, LRU eviction, word switches, forced release, flush,
       back-pressure, reset and arms.
   * - ``alu``
     - 8
     - ``asu_alu`` against the RISC-V A and Zacas definitions, on random
       traffic, same-slot forwarding, every operation and size on corner
       values, and reset in flight.
   * - ``resp``
     - 5
     - ``asu_resp`` with every producer numbering its responses, so a lost,
       doubled or reordered response shows at once, under stalls and reset.

One run is a known failure and is listed as xfail in
``dv/unit/tracker/tests.list``. ``hot_lines_fair`` asks that each of four hot
lines issues within 8 cycles whenever it has work queued. The round robin
runs over entries, not lines, so a line can wait up to 10 cycles there. The
specification bounds the wait of a ready request at 31 cycles, which the
proof ``tracker-select`` shows without a bound, so the test's figure of 8 is
not a requirement of the block.

Doorbell port
-------------

The doorbell port is driven by ``tb_axi_master``, a DMA master with sixteen
channels on one set of AXI4 channels. A channel is a test process that queues
bursts and waits for their answers. Channels share the 4-bit ID space, so
channel ``c`` mostly uses ID ``c`` and sometimes a random one, and several
bursts may be outstanding on one ID. The master keeps AW and AR requests and
W beats in three queues. W beats follow in AW order but never wait for their
AW, so W often leads. A valid stays up until its transfer, and gaps are drawn
only between transfers. BREADY and RREADY are drawn each cycle from
``b_ready_pct`` and ``r_ready_pct``, and B or R changing while it waits for
ready is an error.

Every burst is decoded when it is queued (``tb_model_dma.svh``, class
``dma_ref_model``, instance ``dma`` in ``tb_pkg``). The decode gives each
beat its address and its fate at the port:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Beat
     - Expected
   * - burst with WRAP or a size other than 2 or 3
     - no beat applied, B or every R beat SLVERR with data 0, logged once
   * - burst starting outside the window (also when WRAP)
     - no beat applied, DECERR, logged once with the start address
   * - ``WSTRB[3:0]`` all zero
     - ignored, does not fail
   * - partial ``WSTRB[3:0]``, index of ``NumObjects`` or more, address past the window end
     - fails at the port, logged with the beat address
   * - ``WSTRB[3:0]`` all ones, or a read beat in range
     - goes to the object engine

A write beat reaches the engine at the edge where both its AW and its W have
been transferred, and the bench hands it to the object model then
(``dbl_write``). A read beat is handed over at its AR (``dbl_read``). The
object model settles each beat against every order of the ports that it still
allows. At B the write must be SLVERR exactly when a beat failed. When a beat
that the port failed itself already explains SLVERR, the engine beats of that
burst are released without a constraint, because SLVERR says nothing more
about them. Each R beat is checked against the model with its RRESP and data.

Tests that let only the doorbell port touch an object declare it known. The
bench then follows the object beat by beat in its own shadow and checks B,
every R value and the final state through OBJ_CMD READ without the object
model. A read is checked against the shadow only when no write to the same
object is in flight, because the port may order a read and a write freely.
For example, in ``dma_mixed_burst`` an INCR burst of eight beats over objects
0 to 7, with object 3 off and object 7 full, must answer SLVERR, log two
errors with object 3's address first, and leave objects 0, 1, 2, 4, 5 and 6
changed as the beats say.

The frame scenario checks its own invariant on top of the model. For every
ring, the credits granted to its core never exceed the posts answered OKAY
plus the posts still in flight, and at the end every ring has exactly the
credits posted taken from it.

Doorbell tests
~~~~~~~~~~~~~~

The tests are in ``tb_tests_dma.svh``. All of them ran and passed on the full
build and, built by hand with ``ASU_REDUCED``, on the reduced build.

.. list-table::
   :header-rows: 1
   :widths: 20 10 52 18

   * - Test
     - Seeds
     - What it shows
     - Review row or case
   * - ``dma_bursts``
     - 173, 179
     - Sixteen channels send random INCR and FIXED bursts of 1 to 16 beats,
       4 and 8 bytes, in phases of writes, reads and both, over credit, flag
       and barrier objects, with B and R backpressure. Most read beats are
       checked against the shadow, and every object is read at the end.
     - AXI order
   * - ``dma_narrow``
     - 181
     - 4-byte INCR bursts ring each object once with the low word, FIXED on a
       low word applies every beat and on a high word none, reads of either
       size return the whole state.
     -
   * - ``dma_strobes``
     - 191
     - Strobes ``ff``, ``00``, ``0f``, ``f0``, ``07``, ``1e``, ``f8``,
       ``8f``, ``01`` one beat each and then in one FIXED burst. The burst is
       SLVERR and its good beats apply. ERR_INFO and ERR_COUNT are checked.
     -
   * - ``dma_refused``
     - 193
     - WRAP, sizes 0, 1 and 4, three starts outside the window, WRAP outside
       the window (DECERR), refused bursts between good ones, beats past the
       window end with ``OBJ_BASE[11] = 0``, and in the reduced build beats
       past ``NumObjects``. Every refused burst is logged once.
     -
   * - ``dma_mixed_burst``
     - 197
     - One burst over objects of every mode with one off and one full
       object. SLVERR, the other beats applied.
     - corner case
   * - ``dma_wake_latency``
     - 199
     - A parked take woken by a doorbell post, eight times, and seven parked
       arrivals released by a doorbell arrival, on an idle response port.
     - DR-11
   * - ``dma_core_progress``
     - 211
     - Sixteen channels post back to back to full rings while one core sends
       try-takes and reads, then also while OBJ_CMD reads run. Latencies are
       compared with the same operations on an idle port.
     - R-14
   * - ``dma_fast_core``
     - 223
     - The core that releases a barrier of 8 arrives again at once while the
       response channel is stalled. It parks in the new generation, the old
       generation is answered with generation 0, and seven doorbell
       arrivals release the fast core with generation 1.
     - corner case
   * - ``dma_reset_mid_burst``
     - 227
     - Reset with long bursts in flight (W ahead of AW in one round, B and R
       stalled in another, a second reset during the sweep in the last). A
       write and a read presented from the first cycle after reset wait for
       the sweep with every doorbell ready low, and are then served. All
       objects read off.
     - reset
   * - ``dma_doorbell_wakes``
     - 229
     - Doorbell set, post and arrival wake parked WAITs, takes and arrivals.
       A post of 4 wakes takes of 1, 2 and 1 and leaves a take of 3 parked.
       Wakes leave in list order, with and without response backpressure.
       Then two doorbell posts of 2 in one burst to an object with limit 2
       and two takes of 1 parked: both apply and both takes wake.
     - DR-4, R-15
   * - ``dma_parity``
     - 233
     - A doorbell post writes an uncorrectable record (ECC_INJECT with ARM
       alone). The next doorbell read or post fails, the parked take is
       answered ERROR, ERR_ECC is logged once and the object reads off.
     -
   * - ``dma_long_bursts``
     - 239
     - Bursts of 256 beats: INCR of 8 and 4 bytes over the window, FIXED on
       one object, reads of both sizes. Objects 16 and up are off, so their
       beats fail, and ERR_COUNT must match the failing beats.
     -
   * - ``dma_corners``
     - 241
     - With ``OBJ_BASE[11] = 0`` and R backpressure, read bursts that mix
       engine beats and beats past the window end queue behind engine reads,
       with WRAP reads and writes between them. Then sixteen channels post
       back to back while eight cores keep four object operations each in
       flight, and every posted credit must arrive.
     -
   * - ``dma_saturate``
     - 251, 257, 263, 271
     - Sixteen channels keep W valid in every cycle with INCR and FIXED
       bursts of up to 32 beats and with reads, while eight cores send object
       operations back to back from four sources each on shared credit, flag
       and barrier objects, and OBJ_CMD reads run. Credits are scarce and
       plentiful in turn, so takes pile up and later posts free many of them.
       One credit beat in five and some core posts carry 0. The stretches run
       at full rate, with B and R ready 40% and responses 50% with stalls, and
       with writes on the shared objects only. The test fails unless a shared
       object had more than three write bursts open at once.
     - saturation
   * - ``frame_scenario``
     - 1, 2, 3
     - Sixteen channels post 1 or 2 credits into eight 4-slot rings, half
       of the time after reading the ring. A post that finds the ring full
       gets SLVERR and is retried. Eight cores take 4 credits a frame with
       blocking takes (some try-takes first), run a stage and meet at a
       barrier of 8. Response, B and R backpressure are drawn per seed. A
       reset hits in frame 2 to 4, the objects are configured again and ten
       frames run to the end. Rings and barrier are read at the end through
       OBJ_CMD and the doorbell port.
     - frame scenario, reset under traffic

In ``dma_saturate`` the port refuses W in about two cycles of three, so the
object engine is the bottleneck. The test still does not reach the cover
point ``PendingFull_C`` of ``asu_dma``, and no other test does. The engine
accepts at most one doorbell operation every two cycles and answers it two
cycles later, so together with the two-entry request queue no more than
three beats are ever outstanding at the engine. The point is therefore
listed in ``dv/coverage/exclusions.txt``. At most four or five write bursts
are open at once on one shared object (seeds 251 to 271), and the object
model then searches at most 347 orders and keeps at most 19 serializations.

Doorbell measurements
~~~~~~~~~~~~~~~~~~~~~

The latencies are counted in clock edges between handshakes, all sampled in
one process of the bench. A doorbell beat counts from the later of its AW and
W handshakes, and a wake until its transfer on a response channel that is
always ready. The bound of R-14 follows from the arbitration rule. A core
operation waits for at most four doorbell or continuation passes of two
cycles and the pass in progress, so it may take 10 cycles more than on an
idle engine. With OBJ_CMD reads waiting as well, one APB pass and four more
doorbell passes may come first, so the margin is 20 cycles. The idle figure
is measured in the same test with the same operations.

.. list-table::
   :header-rows: 1
   :widths: 34 8 36 22

   * - Metric (cycles)
     - Seen
     - Target
     - Test
   * - ``dma_wake_latency``
     - 7
     - at most 10
     - ``dma_wake_latency``
   * - ``dma_barrier_first_wake``
     - 7
     - at most 10
     - ``dma_wake_latency``
   * - ``dma_barrier_last_wake``
     - 13
     - at most 16, one wake per cycle after the first
     - ``dma_wake_latency``
   * - ``dma_core_op_worst_cycles``
     - 15
     - idle (6) plus 10
     - ``dma_core_progress``
   * - ``dma_core_op_worst_with_obj_cmd``
     - 25
     - idle (6) plus 20
     - ``dma_core_progress``
   * - ``dma_obj_cmd_worst_wait_states``
     - 13
     - idle (4) plus 10
     - ``dma_core_progress``

Not covered by the doorbell tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The frame scenario posts single beats, because a multi-beat post that
  answers SLVERR does not tell which beat failed, and the ring invariant needs
  that. Multi-beat posts to full objects run in ``dma_bursts`` and
  ``dma_mixed_burst`` on objects without core traffic.
* Thresholds raised by doorbell beats and the error interrupt are not checked
  here.
* The master never issues an unaligned start address or a size-2 FIXED burst
  whose strobes leave the beat's own lanes.

Monitor arms
------------

The model follows every accepted arm from its acceptance to its answer
(``tb_model_mon.svh``, included in ``asu_ref_model``). For each arm it keeps
the values that the arm's word may have held in that window. They come from
the same records as the atomics: the epoch candidates when the arm is
accepted, every GRANT and returned word, every caching-core store, and the
values that atomics of the line leave. A value left by an atomic that arrived
after the arm is not added, because the arm reads its value ahead of that
atomic.

An answer is checked against these rules.

* OK at once must carry a value from the list, sign-extended for 32 bits. It
  may equal the expected value only when a write to the line fell in the
  window: a NOTICE handshake from 16 cycles before acceptance on, a
  caching-core store, or an atomic of the line that was in flight at
  acceptance. The 16 cycles cover a notice that is still on its way to the
  monitor when the arm allocates.
* OK with data 0 is read as a wake. It needs the expected value in the list,
  because only an arm that found its value equal can be armed. When data 0 is
  also a value of the word, either reading is accepted.
* A wake also needs a write that explains it: a NOTICE, a caching-core store
  or an atomic on the arm's own line, or one of these on another line with
  the same filter hash, from 16 cycles before acceptance on. An atomic still
  in flight on either line counts too. The model computes the hash as the
  interface specification gives it. A wake that nothing explains fails.
* OK at once with the expected value is also accepted after a write to
  another line of the arm's hash, because an overflow arm that is reading its
  value is then answered at once.
* TIMEOUT carries data 0 and needs a timeout other than 0, TICK_DIV other
  than 0 and enough time for ``arg - 1`` ticks, so ``elapsed / TICK_DIV + 1``
  must be at least ``arg - 1``. The check is left out when TICK_DIV changed
  after the arm was accepted.
* RETRY is allowed by the quota rule or when, at some point in the window,
  at least ``NumMonitors + 1`` other arms were outstanding, one of them from
  the same source.
* OK and TIMEOUT must not overtake an atomic of the same line that arrived
  earlier, as for any request of the line.

An arm counts against its source's quota until it is armed, which the bench
cannot see. The quota model therefore counts an arm as one that may hold a
place until its answer, never as one that surely holds one.

Lost wakes
~~~~~~~~~~

The bench cannot see when an arm becomes armed, so the model marks an arm
as settled once it has surely read its value. That is the case when a later
request of its line has been answered, because the line's requests complete
in arrival order, or ``mon_settle_cycles`` after nothing that arrived ahead
of it on the line is left. From then on, every NOTICE handshake for the line,
and every later atomic of the line whose answer shows that it changed its
word, must be followed by the arm's answer within ``mon_wake_bound``
response-ready cycles.

=====================  ==================  ===========================================
Bound                  Value               Reason
=====================  ==================  ===========================================
mon_settle_cycles      80                  directed tests, home latency up to 10
                                           cycles and both home channels always
                                           ready
mon_settle_cycles      120                 fixed 24-cycle home
mon_settle_cycles      6 x latency + 150   ``mon_random``, whose home draws its
                                           latency and readiness per seed
mon_wake_bound         128 ready cycles    a wake leaves within 6 cycles on an idle
                                           port; 32 tracker answers and 40 arms can
                                           be queued ahead of it
mon_timeout_slack      60 / 2000 cycles    ``mon_timeout`` / ``mon_random``: an arm
                                           still unanswered ``(arg + 1) x TICK_DIV``
                                           plus this after acceptance fails
=====================  ==================  ===========================================

An arm that never settles, or whose line is not written after it settled,
is not reached by these bounds, so every test ends with a sweep. It writes each word that still has an arm
through a caching core (evict, then store, so that a notice is always raised)
and requires every arm to be answered. The directed tests also check each arm
exactly: no answer before any write to its line, and an answer within 200
cycles of the write.

The home has two kinds of helpers for these tests. ``core_store``, ``core_load`` and
``core_evict`` queue caching-core work on a line, and ``quiet_downgrade``
leaves out the notice of the write-back that a READ forces. Such a home is
allowed, because the downgrade writes nothing new, and it is the only way to
keep an arm against a dirty copy armed (DR-1).

Monitor tests
~~~~~~~~~~~~~

========================  ====  ================================================  ==========
Test                      Seed  What it shows                                     Review
========================  ====  ================================================  ==========
mon_arm_equal             211   Equal arms (64 bits and both 32-bit halves, line  none
                                not held and word held) stay unanswered with no
                                write, then wake on a store.
mon_arm_differ            223   A one-bit difference is answered OK at once with  none
                                the current value.
mon_arm_sizes             227   Sign extension, the ignored upper operand bits    none
                                of a 32-bit arm, four patterns, held and not
                                held.
mon_wake_home_notice      229   Up to three arms on a line, one on another word,  none
                                woken by one NOTICE.
mon_wake_core_store       233   Wake by a caching-core store to the arm's word    none
                                or another word, also with the line shared.
mon_wake_atomic           239   Wake by an ASU atomic on the same word, the       none
                                other half or another word.
mon_notice_in_read_cycle  241   A NOTICE swept from 12 edges before to 6 after    C-M1
                                READ_DATA, and from 4 before to 10 after the
                                GRANT of an atomic just ahead of the arm; an
                                atomic 0 to 3 cycles behind an arm on a held
                                word.
mon_dr6_other_word        251   The ASU holds word 0 and the arm is on another    DR-6, C-DR6
                                word, equal or different from word 0.
mon_dr1_dirty_copy        257   The arm reads a line a caching core holds dirty,  DR-1, C-DR1
                                and the core or the other core stores again.
mon_overflow              263   Every exact monitor armed, 32 overflow arms in    DR-7
                                six rounds with shared lines, half of the lines
                                noticed. Flush reaches IDLE with all armed.
mon_dr7_clear_cycle       269   96 second overflow arms on the line of an armed   DR-7
                                one, a NOTICE swept from 4 edges before to 12
                                after each, then every arm still waiting woken.
mon_timeout               271   TICK_DIV 1, 5 and 64 with timeouts of 1 to 255,   none
                                TICK_DIV 0, and an arm without timeout.
mon_retry_full            277   RETRY with every monitor and the overflow slot    none
                                busy, freed monitors reused, the quota of an arm
                                held only until it is armed (QUOTA 1).
mon_reset_mid_traffic     281   Three resets with arms armed and an arm held      none
                                through each.
mon_first_cycle           283   An arm presented through reset is taken at the    none
                                fourth edge.
mon_random                293   Arms from sources 8 to 31 beside random atomics,  none
                          307   caching-core stores and notices; the mix is
                                drawn per seed. One arm in five goes on a line
                                that shares the filter hash of a busy or quiet
                                line, and at least 5 wakes by another line of
                                the hash are required.
mon_wake_latency          311   16 exact and 16 overflow wakes on an idle port.   DR-11
mon_wake_backpressure     313   64 monitors woken with the response channel       none
                                stalled 300 to 700 cycles, atomics waiting too.
mon_timeout_meets_wake    317   A NOTICE swept over the cycles of a timeout;      none
                                exactly one answer, and no TIMEOUT more than 16
                                cycles after a notice.
mon_hash_collision        331   Every exact monitor armed, then overflow arms on  DR-7
                                three lines of one hash woken together by a
                                notice, a core store or an ASU atomic on one of
                                them or on a fourth line of the hash, while an
                                arm of another hash stays waiting. An exact
                                monitor stays waiting for a notice to another
                                line of its hash, which wakes the overflow arm
                                there. DR-7 across lines: the first line's
                                notice swept from 4 edges before to 12 after a
                                second overflow arm on another line of the hash,
                                and every arm still armed woken by the next
                                notice on the hash.
========================  ====  ================================================  ==========

The protocol model's counterexamples that waited for the monitor unit are
covered by ``mon_dr1_dirty_copy`` (C-DR1), ``mon_dr6_other_word`` (C-DR6) and
``mon_notice_in_read_cycle`` (C-M1).

==================================  ======  ==========  ========
Metric                              Unit    Target      Measured
==================================  ======  ==========  ========
mon_wake_latency_cycles             cycles  <= 10       6
mon_overflow_wake_latency_cycles    cycles  <= 10       6
==================================  ======  ==========  ========

The latency is counted from the edge that transfers the NOTICE to the edge
that transfers the wake, with the response channel always ready, in
``mon_wake_latency`` (``make test BENCH=top TEST=mon_wake_latency``).

Not covered
~~~~~~~~~~~

* The bench cannot see whether an arm sits in an exact monitor or an overflow
  slot, so the model allows a wake by another line of the hash for every arm.
  ``mon_hash_collision`` checks exact monitors against colliding lines where
  it knows that every exact monitor is busy. Its DR-7 sweep shows that no arm
  is left armed, but the bench cannot confirm that an allocation and a filter
  clear met in one cycle.
* In the GRANT sweep only notices 6 or more edges after the GRANT are
  required to reach the arm. Earlier ones may come before the arm allocates
  its monitor and are covered only by the sweep at the end.
* The checks were tried against a bench fault that drops one home notice in
  ten before the design sees it. ``mon_arm_equal``, ``mon_wake_home_notice``,
  ``mon_wake_core_store``, ``mon_overflow``, ``mon_dr7_clear_cycle``,
  ``mon_wake_backpressure`` and both seeds of ``mon_random`` fail on it with
  lost wakes. The fault is not part of the bench.

Combined barriers
-----------------

A barrier combined across clusters is checked at several levels. The link
protocol between clusters is model-checked by ``link.m`` (``dv/model``).
``asu_link`` has a unit testbench and the proofs of ``dv/formal/link.sby``.
The object engine's held records, kept completers and link operations are
tested in its unit testbench and proved by ``sobj-kept``, and the link
registers are tested in the register block bench. The top testbench runs
one ASU with the test playing the other three clusters, and the four-cluster
testbench runs four ASUs on one link fabric.

Link model and reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_link`` sits on the two link ports of ``tb_top``. A test queues messages,
each with a delay after the one before it, and the model presents them on
the link input one at a time. It takes the link output with a ready drawn
each cycle from ``out_ready_pct``, held low by ``out_stall``, or limited to a
number of transfers by ``out_budget``. It checks that a message on the link
output stays valid and unchanged until it is taken, and it records every
message taken at the input and every new message at the output with its
cycle. Messages queued through a reset are dropped, unless the test keeps
them to present them in the first cycle after it.

The reference model keeps the link table entry of each of objects 0 to 15
inside the serializations of that object (``tb_model_link.svh``), because only
that object's operations, the messages of that barrier and the registers of
that entry touch it. A message taken at the link input is the object's fifth
port, beside the core, doorbell write, doorbell read and OBJ_CMD ports. A
message of the reserved kind or for another cluster is logged at once, because
that check needs no entry. The local operation that an entry owes is a step
that a serialization may take between any two operations. It may already have
been handed to the object engine when a LINK_CFG write or an abort detaches it
from the entry, so a detach keeps both outcomes. A handed operation keeps the
object combined, shows in LOCAL_OWED and still runs on whatever record it
finds. A message that shows on the link output must be the next one that some
order of the open operations makes the entry owe (the lowest owed destination,
with the owed kind, the entry's epoch and the right generation), and only the
serializations that reach it are kept. Errors that an entry logs are counted
per serialization and move to the model's error list once every
serialization has logged them.

LINK_CFG and LINK_STATE accesses meet the messages in the link table, so they
are ordered by cycle. A message taken at the link input two or more cycles
before an access starts comes first, and one taken in the cycle before or
later may fall on either side. A read samples the entry in its first access
cycle, the second after its start. A message seen on the link output
therefore comes after every read started three or more cycles before it, and
may fall on either side of a later one. The place of a LINK_CFG write among
the messages is known only at PREADY, because the write waits while its
entry owes part of an abort. The entry changes two edges before PREADY. A
message taken at the link input at that edge meets the written entry, one
taken an edge earlier may meet either, and older ones come first. A
serialization in which the write lands while the entry owes ABORTs or an
abort operation is dropped, because the block holds the write then. A
LINK_STATE read is compared on every field, also what a disabled entry keeps
after an abort. At a member the local completion reaches the entry a few
cycles after the engine took the arrival. Until the ARRIVE has left, a read
may therefore also show the generation before it with nothing owed.

For example, a member entry has sent its ARRIVE and the test delivers the
RELEASE while a core READ of the object is open. The model keeps both the
serialization in which the release operation ran before the READ (READ sees
the next generation, not held) and the one in which it ran after it (READ
sees HELD), and the READ's answer picks one.

Every link test starts with the object sweep over and the error log clear,
and ends (``link_finish``) with no message or operation owed by any entry
and every request answered. The port and reset checks above apply to the
link ports in every test.

Top-level tests
~~~~~~~~~~~~~~~

The tests are in ``tb_tests_link.svh`` and listed as ``link_*`` in
``dv/tb/tests.list``. The cluster column gives ``+cluster``, and the barrier
index, epoch and, in the random test, the groups are drawn from the seed.

.. list-table::
   :header-rows: 1
   :widths: 20 12 52 16

   * - Test
     - Seeds (cluster)
     - What it shows
     - Review row
   * - ``link_registers``
     - 401 (1), 409 (2)
     - CLUSTER_ID reads the strap and refuses writes. LINK_CFG and LINK_STATE
       read 0 after reset, and the offset past the last LINK_STATE answers
       PSLVERR. LINK_CFG keeps only its fields, and an enable whose mask lacks
       the root or this cluster is refused with PSLVERR, also when the
       offending byte is merged by strobes with the entry's value.
       LINK_STATE is read only. A LINK_CFG write clears the arrived mask, the
       generation and what is owed. No register write sends a message.
     -
   * - ``link_member``
     - 411 (2), 419 (0)
     - Four generations as a member with limit 4. Three core arrivals park,
       the fourth is kept and sends ARRIVE, core READ and OBJ_CMD READ show
       HELD, and the root's RELEASE wakes all four with the generation. A
       doorbell arrival that completes the local count sends ARRIVE and keeps
       no completer. A barrier of limit 1 keeps and answers every arrival.
     -
   * - ``link_member_held``
     - 421 (3)
     - A core arrival on a held barrier gets ERROR with ERR_HELD and is not
       counted. Doorbell arrivals count for the next generation up to the
       limit, and one past it gets SLVERR. The RELEASE then finds the count
       at the limit, completes the next generation at once and its ARRIVE
       follows. A held barrier whose entry is disabled stays held (a RELEASE
       is dropped as DISABLED) until OBJ_CMD rewrites it.
     - DR-13
   * - ``link_doorbell_member``
     - 431 (1)
     - Limit 2 met by two DMA channels for 25 frames. Both channels may ring
       again before the RELEASE, which happened in 11 of the 24 later frames.
       Every beat gets OKAY and the ARRIVE of the next frame follows each
       RELEASE.
     - DR-13
   * - ``link_pool_full``
     - 433 (2)
     - Limit 8. Seven parked arrivals and 57 parked takes fill the pool, so a
       further TAKE gets RETRY. The eighth arrival completes the local count
       without a pool entry and is answered at the RELEASE. Twice.
     - DR-16
   * - ``link_root``
     - 439 (0), 443 (3)
     - Root of all four clusters, 15 generations: members first, the root
       first, and the last ARRIVE 0 to 8 cycles after the local completion.
       RELEASE goes to every member, lowest cluster first, one per cycle.
       Then a group of two, and a group of this cluster alone, which releases
       without a message.
     -
   * - ``link_root_fast_member``
     - 449 (1)
     - A fast member's ARRIVE of the next generation is counted while the
       RELEASE to a slow member is held in the link output, and the next
       generation completes as usual.
     - fast core corner case
   * - ``link_drops``
     - 457 (2), 461 (0)
     - Every drop reason of a received message, each logged once as
       ERR_LINK with the reason in ERR_INFO.TAG and the message in ERR_ADDR,
       and ``irq_error_o`` raised. OWED is reached with the response channel
       stalled, so the first RELEASE operation waits. An ABORT for a disabled
       entry of the same epoch is ignored without a log. RELEASE operations on
       a barrier that is not held and of another generation are logged as
       NO_EFFECT. A local completion of another generation at the root is
       dropped as GENERATION.
     -
   * - ``link_epoch``
     - 463 (1)
     - ARRIVE, RELEASE and ABORT messages of the old epoch, delivered at a
       member and at a root after both were configured again, are dropped as
       EPOCH and change nothing. The new epoch then runs.
     - DR-14
   * - ``link_abort``
     - 467 (3), 469 (0)
     - ABORT received at the root with arrivals parked, a completer kept and
       one member counted. Every arrival gets ERROR, the ABORT goes to every
       other member but the sender, ERR_ABORT is logged once, the entry is
       disabled and the object off. LINK_STATE keeps the arrived mask and
       shows the ABORTs passed on and the abort operation taken. A second
       ABORT is ignored. The same at a member after its ARRIVE, at an idle
       member, and with this member's own ABORT crossing the root's. Both
       entries work after reconfiguration.
     - DR-15
   * - ``link_abort_trigger``
     - 479 (2)
     - OBJ_CMD WRITE and an uncorrectable record (ECC_INJECT with ARM
       alone) on an enabled combined object, at a member and at the root,
       with arrivals parked. Every arrival gets ERROR, ABORT goes to the root
       or to every member, and ERR_RECONFIG or ERR_ECC is logged beside
       ERR_ABORT, and LINK_STATE keeps OWED_ABORT
       after the ABORTs have left. An owed ARRIVE behind a message held in
       the link output is replaced by the ABORT, and STATUS.IDLE is low until
       both have left.
     - DR-15
   * - ``link_release_race``
     - 487 (1)
     - 16 generations with the RELEASE 4 cycles before to 8 cycles after a
       doorbell arrival and a core arrival. The doorbell counts either way,
       and the core arrival is refused while held or parks for the next
       generation. Both outcomes must occur.
     - fast core corner case
   * - ``link_walk_reconfigure``
     - 491 (2)
     - Limit 9, with eight arrivals parked and the completer kept. The
       RELEASE is delivered, the response channel stalls after two or three
       wakes, two arrivals of the next generation park, and OBJ_CMD rewrites
       the object with its entry enabled (an abort) or disabled. Every
       released arrival is answered OK once, and the late arrivals ERROR.
     - DR-17
   * - ``link_abort_race``
     - 571 (2), 577 (0)
     - 16 rounds at the root and at a member, each with an ABORT received 3
       cycles before to 8 cycles after the core or doorbell arrival that
       completes the local count. No arrival is answered OK, the core
       arrival gets ERROR, and the doorbell beat gets OKAY before the abort
       operation or SLVERR after it.
     - DR-15
   * - ``link_reset``
     - 499 (3)
     - Three resets with arrivals parked, an ARRIVE held in the link output,
       messages on their way in and atomics in flight. Afterwards the link
       is quiet, the table reads 0, the object is off and nothing from before
       is answered. Both barriers work again, and memory is compared after a
       flush.
     - reset under traffic
   * - ``link_first_cycle``
     - 503 (1)
     - An ARRIVE or RELEASE and an atomic presented through reset are taken
       at the fourth edge, and the message is dropped as DISABLED. An ABORT
       of epoch 0 presented through reset meets a disabled entry of epoch 0
       and is ignored.
     - first cycle after reset
   * - ``link_stale_release``
     - 587 (2)
     - A member's RELEASE operation waits because core responses stall behind
       six READs of another object, and software then disables the entry.
       LINK_STATE.LOCAL_OWED shows whether the operation had been handed to
       the object engine. A handed one keeps the object held and releases the
       arrivals once responses flow, and one that was not leaves them parked
       until the rewrite answers them ERROR. LOCAL_OWED clears once responses
       flow, and the next epoch runs.
     - software sequence
   * - ``link_stale_after_trigger``
     - 593 (1)
     - The same waiting RELEASE operation across an abort that an OBJ_CMD
       WRITE starts here. ABORT goes to the root, a handed operation then
       finds the rewritten record and is logged as NO_EFFECT, and the next
       epoch runs.
     - software sequence
   * - ``link_stale_owed``
     - 607 (2), 613 (0)
     - Six rounds over four member entries, each held with an arrival
       parked. Core responses stall behind six READs, every RELEASE comes in,
       and software detaches each entry with a LINK_CFG write or with an
       OBJ_CMD WRITE that aborts the barrier. LOCAL_OWED shows which
       operations the engine had been handed. One still owed is dropped by
       the LINK_CFG write, so its arrival stays parked until the rewrite
       answers it ERROR, or cancelled by the abort, so no NO_EFFECT is
       logged. ERR_COUNT is checked exactly, and both kinds of detach must
       find an operation still owed.
     - software sequence
   * - ``link_budgets``
     - 509 (2)
     - Six generations as root and as member on an idle port, for the
       latencies below.
     - budgets
   * - ``link_random``
     - 521 (0), 523 (1), 541 (2), 547 (3), 557 (1)
     - Three to five groups with random roots and masks, limits of 1 to 5
       split between cores and DMA channels, 12 to 31 generations each.
       Scripted peers check every message of this ASU against the protocol
       and answer it. Core READs, LINK_STATE reads, stalls of the link
       output, response, B and R backpressure and background atomics run
       alongside. A refused doorbell arrival is sent again. Memory and
       ERR_COUNT are checked at the end.
     - DR-13
   * - ``link_doorbell_refused``
     - 599 (3), 601 (0)
     - Two DMA channels at limit 2, at a member and at the root, ring two
       frames ahead for six frames. With the next frame at the limit of the
       held barrier, a ring gets SLVERR and ERR_DOORBELL, also when sent
       again before the release, and the count stays. The release completes
       the next frame at once, and the ring sent again counts. Then the
       lanes of ``link_random`` run three groups whose channels ring ahead,
       with slow peers, beside a group of cores and one channel. Every
       refused ring is sent again until it counts, and every generation
       completes.
     - DR-13
   * - ``link_cfg_abort_cmd``
     - 617 (1), 641 (3)
     - A barrier of limit 3 with two arrivals parked here, as a member of
       three clusters and as the root of four with one member counted. An
       OBJ_CMD WRITE aborts it, and a LINK_CFG write of the entry with only
       the EPOCH byte or the two upper bytes enabled (the values they hold,
       or a new epoch) is queued right behind it or follows 0 to 6 cycles
       later, and twice more with the link output held for 40 cycles. Every
       ABORT owed leaves once with the epoch of the other clusters (or the
       new one), every arrival parked here gets ERROR, the entry reads
       disabled, and ERR_COUNT and the model's entry are checked before
       software takes the barrier down.
     - DR-15
   * - ``link_cfg_abort_parity``
     - 619 (2), 643 (0)
     - The same race with an uncorrectable record (ARM alone) as the abort, met
       by a core READ of the barrier, and the write from 2 cycles before the
       READ to 12 cycles after it. The abort must land both before and after
       the write.
     - DR-15
   * - ``link_cfg_abort_received``
     - 631 (0), 647 (2)
     - The same race with an ABORT received from the root at a member, or
       from a member at the root, and the write of the EPOCH byte or the
       upper bytes from 4 cycles before the ABORT to 6 cycles after it. The
       abort must land both before and after the write.
     - DR-15

Link measurements
~~~~~~~~~~~~~~~~~

``link_budgets`` measures on an idle port, with the link output, the
response channel and B always ready. The root figure runs from the edge that
takes the last ARRIVE to the first RELEASE valid, and the member figure from
the edge that takes the RELEASE to the first woken arrival's response valid.
The specification bounds the ARRIVE from the completing arrival's operation,
so the engine figure runs from the handshake at which the object engine's
core or doorbell port takes the completing arrival to ARRIVE valid, the worse
of the two. For this, and to print the timing of the races in the
``link_cfg_abort_*`` tests, the link tests watch the ports of the object
engine instance (``u_sobj``) and nothing inside it. The same arrival timed
from the request or W beat taken at the block's own ports is printed beside
it without a target. The figures below come from ``make test BENCH=top
TEST=link_budgets``.

==============================================  ======  ======  ======
Metric                                          Unit    Target  Result
==============================================  ======  ======  ======
link_root_arrive_to_release_cycles              cycles  <= 4    2
link_member_release_to_wake_cycles              cycles  <= 10   8
link_engine_arrival_to_arrive_cycles            cycles  <= 4    3
link_member_release_to_completer_answer_cycles  cycles          9
link_core_request_to_arrive_cycles              cycles          5
link_doorbell_beat_to_arrive_cycles             cycles          5
==============================================  ======  ======  ======

The core and the doorbell port of the engine both gave 3 cycles.

The ``link_*`` lines of ``dv/tb/tests.list`` hold 40 runs. Every seed of
``link_cfg_abort_cmd`` ran 20 races, and the abort reached the entry first in
all of them, because an OBJ_CMD WRITE ends before the LINK_CFG write behind it
on the one APB port. Every seed of ``link_cfg_abort_parity`` ran 34
races, 12 with the write first, and every seed of ``link_cfg_abort_received``
26, 10 with the write first. In
``link_release_race`` 10 core arrivals were refused while held and 6 parked for
the next generation, and in ``link_abort_race`` 5 doorbell arrivals were
applied before the abort operation and 3 refused after it, over both seeds.
In ``link_doorbell_refused`` 49 rings were refused and sent again in the
directed frames and 269 in the traffic, over both seeds. In
``link_stale_owed`` 36 of the 48 detached RELEASE operations were still owed
(21 dropped by a LINK_CFG write and 15 cancelled by an abort), and in every
round exactly one of the four had been handed to the engine.

Four-cluster testbench
~~~~~~~~~~~~~~~~~~~~~~

``tb_group`` (``dv/group``) runs four full ``asu_top`` instances, with
cluster ids 0 to 3, on one link fabric. Each cluster (``tb_group_cluster``)
has eight core models and a directed port merged round robin onto its
request channel, a home of the top bench, a DMA master with sixteen channels
and an APB master. The cores send the beats that the tests queue. Every test
sends object operations, and ``mixed`` also sends atomics and monitor arms.
As in the top bench, the first beat of a 64-bit CAS keeps the arbiter on its
core until the second beat has been taken.

The fabric (``tb_group_fabric``) takes each cluster's link output and keeps
every message in one pool with a due cycle, drawn from ``delay_min`` to
``delay_max`` cycles after it was taken. For each destination it presents one
due message at a time, picked at random among those due, and holds it until the
link input takes it. Messages to one cluster are therefore delivered once each,
late and out of order. The link output ready is held low for stretches of
``stall_min`` to ``stall_max`` cycles, and a stretch starts in any cycle with a
chance of ``stall_permille`` in a thousand. A test can hold the messages that
match a kind, barrier, source and destination, or every message, and let them
go later. The fabric checks that no cluster sends to itself, that a message on
a link output stays unchanged until it is taken, and the reset rule on both
link ports of every cluster, and it counts the messages delivered out of order.

The group model (``group_model`` in ``tb_group_pkg.sv``) follows each
configuration of a barrier: its root, mask, epoch and local limit in every
member. It counts rounds from the configuration, so round r runs with
generation r mod 2 in every member, and it gives each accepted arrival,
core or doorbell, its round. It checks these rules:

* An arrival answered OK carries its round's generation, every member has
  completed that round locally, and a cluster has no more OK answers in a
  round than its limit. At the end every OK came after the last arrival of
  its round in every member.
* Every link message belongs to an enabled configuration of its epoch, or
  is the one message a LINK_CFG write lets leave with the old epoch. An
  ARRIVE goes from a member to the root with its round's generation, after
  the member completed the round. A RELEASE goes from the root to a member
  with its round's generation, after every member completed the round. An
  ABORT goes to or from the root, with generation 0, and only after the test
  started an abort.
* Credit objects keep the grant invariant, and every request is answered,
  except those in flight at a reset of the group.

Beside the group model, every cluster has its own copy of the top bench's
reference model with its link table, fed with the same requests, answers,
doorbell beats, APB accesses and link messages, so every answer is also
checked as in the top bench. The directed tests also check ERR_COUNT and
ERR_INFO of every cluster against the errors they cause.

The copy of each cluster also learns what that cluster's home port shows. An
ownership epoch opens with a GRANT (with the word of its ACQUIRE) and closes
with the RELEASE or RECALL_ACK with data of the line, and every NOTICE is
passed on in the cycle it is transferred. A store that a test asks of the
home's caching cores is passed on when the home counts it, so a test keeps
at most one such store open per home.

``mixed`` runs two random phases of three or four combined barriers, with
random roots and masks of two to four clusters, 10 to 20 rounds, and at
times a local barrier and a credit object. Beside the barrier arrivals, every
core of every cluster sends far atomics and monitor arms from two sources of
its own, so no request ever meets the quota. Each cluster has its own lines:

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Line
     - Words
     - Use
   * - 0
     - 0, 3
     - 64-bit AMOADD counter and 64-bit CAS counter, shared by the eight cores,
       so requests to the line often switch words
   * - 1
     - 6
     - 32-bit AMOADD counter in the low half and 32-bit CAS counter in the
       upper half, shared by the eight cores
   * - 2, 3
     - all
     - written only by the home's caching cores, for arms woken by a notice
   * - 8 + n
     - 1, 6
     - private to core n, every AMO and CAS at both sizes
   * - 16 + n
     - n
     - written once by the home before the traffic, for arms that time out

In each phase a core sends 24 atomics and 4 arms. An atomic goes to the
64-bit AMOADD counter (30 %), the 32-bit AMOADD counter, the 64-bit CAS
counter or the 32-bit CAS counter (15 % each), or the core's own line
(25 %). A CAS attempt compares with the value that the core saw last and
writes that value plus one. An arm goes to a notice line without timeout
(50 %), to the core's quiet word with a timeout of 1 to 4 ticks (30 %), or to
the 64-bit AMOADD counter with 2 to 4 ticks (20 %), expecting the value that
the core saw there last. In every cluster a caching core stores a random value to a word
of a notice line every 80 to 250 cycles and then evicts the line, so that the
next store raises a notice again. After one store in three a caching core
loads a counter line, which recalls it from the ASU. When its cores are done,
each cluster sets CTRL.FLUSH, so that STATUS.IDLE can be reached at the end
of the phase. The counts keep the test short, because the four-cluster bench
is on the critical path of CI.

On top of the checks of the random phases and of the cluster models, the
test checks the following:

* Every atomic is answered OK exactly once, with a 32-bit value
  sign-extended, and a private atomic returns the value that the test
  computes. The private words read back at the end hold the test's values.
* Sorted by their distance from the counter's initial value, the old values
  of an AMOADD counter each equal the one before plus its amount, so they are
  all different, and the value read back at the end is the initial value plus
  the sum of the amounts. The CASes that wrote returned the initial value plus
  0, 1, 2 and so on, the counter ends at the initial value plus their number,
  and every failed CAS returned a value that the counter held.
* An arm without timeout on a notice line is answered OK, with data 0 (a
  wake) or with a value that its word held since the arm was sent. Once a
  notice of its line has come 300 cycles after the arm was accepted, the arm
  must be answered within 1,000 cycles, or its wake was lost.
* An arm on a quiet word is answered TIMEOUT with data 0, between arg - 1
  ticks (of the reset TICK_DIV of 64 cycles) and arg ticks plus 1,000 cycles
  after its acceptance.
* An arm on the AMOADD counter is answered OK or TIMEOUT, and a value it
  returns is one that the counter held.
* ERR_COUNT stays 0 in every cluster. The test also requires woken arms,
  timed-out arms, both CAS outcomes at both sizes and at least one recall.

The cluster models check the same answers with the rules of the top bench,
with the same settle time and timeout slack for the arms.

.. list-table::
   :header-rows: 1
   :widths: 20 10 54 16

   * - Test
     - Seeds
     - What it shows
     - Review row
   * - ``frame``
     - 1
     - Three phases of five combined barriers with random roots and masks of
       two to four clusters, cores and doorbell channels of every cluster as
       participants (some members met by doorbells only), 70 to 80 rounds
       each, clusters slow at random, fabric delays up to 60 cycles and link
       output stalls up to 150. ERR_COUNT stays 0 in every cluster. At least
       1,000 generations are required, and so are reordered deliveries, an
       arrival before another member's release, a member's next ARRIVE while
       a RELEASE is owed, a doorbell ringing while held and a doorbell-only
       member.
     - frame scenario, DR-13
   * - ``random``
     - 5, 7, 11
     - Two to four phases of two to six combined barriers, local barriers and
       credit objects fed by doorbells, 10 to 40 rounds, with the fabric and
       every ready drawn per seed.
     -
   * - ``doorbell_only_member``
     - 3
     - 80 rounds with a member met by three doorbell channels that ring the
       next round before the release. Then the RELEASE to that member is held
       with its count at the limit, one more ring gets SLVERR, and the held
       RELEASE completes the next round at once.
     - DR-13
   * - ``old_epoch``
     - 13
     - An ARRIVE, a RELEASE and an ABORT of the old epoch held in the fabric
       across a reconfiguration of every member, then delivered. Each is
       dropped as EPOCH and logged, and the new epoch runs.
     - DR-14
   * - ``abort_cmd_member``, ``abort_cmd_root``, ``abort_parity_member``,
       ``abort_parity_root``
     - 17, 19, 23, 29
     - Arrivals parked in every cluster and one member's ARRIVE counted at the
       root, then OBJ_CMD WRITE or an uncorrectable record (ECC_INJECT with ARM
       alone) at a member or at the root. Every parked arrival in every cluster
       gets ERROR, exactly the expected ABORT messages pass, every entry ends
       disabled, every object but the one OBJ_CMD rewrote is off, and ERR_ABORT
       is logged in every cluster. The barrier works again after a
       reconfiguration.
     - DR-15
   * - ``abort_cfg_race_cmd``
     - 47
     - A barrier of limit 3 over all four clusters with two arrivals parked
       in each. An OBJ_CMD WRITE at a member or at the root aborts it, and a
       LINK_CFG write of that cluster's entry with only the EPOCH byte or
       the two upper bytes enabled, putting back the values they hold, is
       queued right behind it or follows 0 to 5 cycles later. Every parked
       arrival in all four clusters gets ERROR, every entry ends disabled,
       and the written entry keeps its root, mask and epoch.
     - DR-15
   * - ``abort_cfg_race_received``
     - 53
     - The same, with the abort started at another member and the ABORT that
       reaches the written cluster held in the fabric and let go from 5
       cycles before the write to 4 cycles after it.
     - DR-15
   * - ``full_pool``
     - 31
     - Seven parked arrivals and 57 parked takes fill the pool of a member and
       then of a root, and the completing arrival is kept and released.
     - DR-16
   * - ``walk_reconfigure``
     - 37
     - A list of eight released at a member while its response channel is
       stalled, with the entries disabled and the objects rewritten under the
       walk. Every arrival is answered OK once.
     - DR-17
   * - ``group_reset``
     - 41
     - A reset of the whole group with messages in the fabric, a core arrival
       and an old message offered in the first cycle after it. The old
       messages are dropped as DISABLED or EPOCH, and a new epoch runs.
     - reset of the link group
   * - ``mixed``
     - 43
     - Two random phases of combined barriers with far atomics and monitor
       arms of every core of every cluster beside them (above). The counters
       follow a serial order, every arm is answered and no wake is lost.
     -

``abort_cfg_race_cmd`` ran 14
races and ``abort_cfg_race_received`` 20, half of them with the root as the
written cluster, and none failed. ``frame`` reached 1,117 generations with
4,336 link messages, 851 of them delivered out of order, and the three
``random`` seeds reached 466 to 561 generations. ``mixed`` ran
12,846 cycles with 136 generations, 689 AMOADDs, 464 CAS attempts (137 of
them wrote), 383 private atomics and 256 arms. Of the arms on notice lines
127 were woken and 10 answered at once, and all 68 arms on quiet words timed
out. The 51 arms on the
AMOADD counter found it moved and were answered at once, except one that
timed out, so a wake by the ASU's own write-back is reached in the top bench
only. The test took 53 s of CPU time in the -O0 build of ``make test``,
against 86 to 111 s for the ``random`` seeds, measured while layout runs
loaded the machine.

Link unit testbench
~~~~~~~~~~~~~~~~~~~

The unit bench of ``asu_link`` (``tb_link`` in ``dv/unit/link``) drives the
unit alone at the shipped 16 entries, with the cluster id taken from the seed
(seed modulo 4). Its reference model of the link table was written from the
specification. One model step is one clock edge: the register write first,
then the output and operation registers take what is owed (round robin over
the entries), then the local event, then the message that the link input
took in the cycle before. After every edge the bench compares link input
ready, the link output, the operation register, both error log ports,
``combined_o`` and ``idle_o`` with the model, and reads LINK_CFG and every
field of LINK_STATE of the watched entry (or of a random one) through the
register port. In reset every output must be low. Each random test draws its
own stall pattern for the link output ready, with 5 to 30 % of single low
cycles and bursts of 5 to 40 low cycles, and fails a run that never held a
message for a single cycle, for a burst and with another message owed behind
it. The operation ready is drawn from a percentage of its own.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Test
     - Seeds
     - What it shows
   * - ``drops``
     - 1, 2
     - Every drop reason, logged once on the message port with the reason and
       the message, a second RELEASE while the first operation is owed, and a
       local completion of another generation at the root, logged on the
       event port.
   * - ``root_collect``
     - 1, 3
     - Four generations each with a group of three and of four clusters. The
       root's completion meets the last ARRIVE in one cycle, every member gets
       its RELEASE, the release operation follows and the generation flips.
   * - ``fast_member``
     - 1, 2
     - A fast member's next ARRIVE counted while the RELEASE to the slow
       member waits behind a held output.
   * - ``abort_root``
     - 1, 4
     - An abort trigger at the root after completion sends ABORT to every
       member and cancels the owed release operation, while the RELEASE
       already in the output register still leaves.
   * - ``abort_member``
     - 1
     - An abort trigger at a member replaces its owed ARRIVE, and no local
       operation follows.
   * - ``abort_received``
     - 1, 2
     - ABORT received at the root (passed on to every member but the sender)
       and at a member, where the RELEASE operation already presented is
       detached and the ABORT operation follows it.
   * - ``abort_ignored``
     - 1
     - ABORT for an entry already disabled with the same epoch, and for an
       entry never written (epoch 0), ignored without a log. A trigger and a
       completion on a disabled entry do nothing.
   * - ``root_abort_owed``
     - 1, 2
     - ABORT from a member reaching the root while RELEASEs are owed behind a
       held output, with the sender's RELEASE still owed, and after one
       RELEASE has left. Every member but the sender gets an ABORT, a
       RELEASE already sent or in the output register still counts, and the
       abort operation follows the release operation.
   * - ``write_clears``
     - 1, 3
     - A register write clears the entry, and an ARRIVE and a completion in
       the cycle of the write are judged against the written entry. The
       message already in the output register leaves with the old epoch, and
       the operation presented before the write still runs.
   * - ``state_kept``
     - 1, 4
     - What LINK_STATE reads once nothing is owed. LOCAL_GENERATION keeps the
       last release after the engine took it, at the root and at a member. An
       abort started at the root, an ABORT received at a member, an abort
       started at a member while its release is presented, and an ABORT from
       the only other member at a root each leave OWED_ABORT, LOCAL_ABORT,
       GENERATION and ARRIVED as the specification's table gives, and
       traffic on the disabled entry changes nothing until a register write
       clears it. A release or an ABORT operation presented before a write
       shows in LOCAL_OWED until the engine takes it, the ABORT operation
       with LOCAL_GENERATION 0.
   * - ``budgets``
     - 1
     - The ARRIVE and RELEASE latencies below.
   * - ``random``
     - 1 to 4
     - 30,000 cycles of protocol-shaped traffic with wrong epochs,
       generations, sources and kinds mixed in, aborts, register writes and
       backpressure on both outputs. Completions, received and triggered
       aborts and detached operations are required.
   * - ``reset_traffic``
     - 1, 2
     - The random traffic with ten resets of 1 to 4 cycles, each followed by
       a message presented in the first cycle after reset.

``dv/unit/link/tests.list`` holds 27 runs. In the four ``random`` seeds
each run had 852 to 975 completions, 26 to 39 fast arrivals, 87 to 97
received and 76 to 104 triggered aborts, and every drop reason.

=============================  ======  ======  ======
Metric                         Unit    Target  Result
=============================  ======  ======  ======
link_complete_to_arrive        cycles  <= 3    2
link_arrive_to_release         cycles  <= 4    3
=============================  ======  ======  ======

The first counts from the edge that takes the local completion to the ARRIVE
valid, with the output free, and the second from the edge that takes the last
ARRIVE at the link input. The bench drives the completion event, which the
object engine registers one cycle after its operation, so its target of 3 is
the specification's 4 cycles from that operation. Both figures come from
``budgets`` (``make test BENCH=link TEST=budgets``). A RELEASE taken at a
member gives its release operation valid 3 cycles later.

Object engine and register block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The object engine bench drives the combined mask and the link operation port as
``asu_link`` would and checks every link event. Its model holds the held bit
and the kept completer of objects 0 to 15. An arrival on a combined barrier
counts up to the limit, where the list is held, the completion is expected as
an event and a completing core arrival is kept. A RELEASE operation of the held
generation releases the list, answers the completer through the response queue
and completes the next generation at once if the count is at the limit. An
ABORT, a rewrite or an uncorrectable record answers the completer with ERROR. A
held record stays combined whatever the mask says.

.. list-table::
   :header-rows: 1
   :widths: 26 8 50 16

   * - Test
     - Seeds
     - What it shows
     - Review row
   * - ``combined_held``
     - 1
     - Held counting, READ, doorbell read and OBJ_CMD READ of a held barrier,
       a core arrival refused while held, doorbells up to the limit
       and one past it refused, a RELEASE that completes the next generation
       at once, a doorbell completion that keeps no completer, limit 1, and a
       barrier that is not combined.
     - DR-13
   * - ``combined_doorbell_frames``
     - 1, 2
     - 40 frames met by doorbells only, with 0 to 3 early doorbells before
       each RELEASE, then 41 doorbells at full rate.
     - DR-13
   * - ``combined_pool_full``
     - 1
     - Seven arrivals and 57 takes fill the pool, the eighth arrival is kept,
       and a TAKE and an arrival on another barrier get RETRY.
     - DR-16
   * - ``combined_release_no_effect``
     - 1
     - RELEASE operations on a barrier that is not held, of another
       generation, on a credit object and on an off object, logged as
       ERR_LINK. A held barrier whose entry is disabled still takes its
       RELEASE. A RELEASE meeting a post with continuation passes owed waits
       for them.
     -
   * - ``combined_abort``
     - 1
     - ABORT of a held barrier (object off, list and completer ERROR, nothing
       logged), of a barrier that is not held, an off object and a credit
       object with takes parked, and an ABORT and two rewrites waiting for
       room in a closed response queue.
     - DR-15
   * - ``combined_reconfigure``
     - 1
     - OBJ_CMD WRITE and an uncorrectable record (ARM alone) met by a core
       operation, a doorbell, a command read and a RELEASE, each with a
       completer kept, answer it ERROR and report the abort trigger.
     - DR-15
   * - ``combined_walk_flush``
     - 1
     - In eight rounds a RELEASE detaches eight arrivals with the wake path
       closed, and a rewrite or a flush by an uncorrectable record follows
       0 to 7 cycles later.
       Every arrival is woken once, OK.
     - DR-17
   * - ``combined_answer_owed``
     - 1, 2
     - The completer's answer waits behind a full response queue, and a core
       arrival completes again right behind the RELEASE.
     -
   * - ``combined_answer_drain``
     - 1
     - Two answers owed behind a closed response queue, with doorbell reads
       in every other slot. Once the core port takes responses again, the
       read ahead of them and both answers leave on consecutive cycles, at
       four skews of the doorbells.
     -
   * - ``combined_wake_latency``
     - 1
     - Accepted RELEASE operation to the first wake, against a local barrier
       released by a doorbell.
     - budgets
   * - ``combined_random``
     - 1 to 3
     - Random port traffic on the 16 objects that can be combined, with the
       mask flipped at random and RELEASE and ABORT operations in between.
     -

These tests make 15 runs. ``sobj_wake_latency_release`` measured 3
cycles against a target of 6, the same as the local barrier.

The link registers are in ``asu_csr_link``, which the register block bench
builds with ``asu_csr``. The bench has a stub of the link table. It checks
CLUSTER_ID, every LINK_CFG field, byte strobe and refusal for every cluster
id, LINK_STATE and OBJ_MODE.HELD, and that only accepted LINK_CFG writes reach
the link, once each. The model expects one wait state on every LINK_CFG and
LINK_STATE read, with the entry taken in the first access cycle. A LINK_CFG
write takes at least two wait states and more while its entry owes ABORTs or
an abort operation, and its unstrobed bytes come from the entry of the cycle
in which it is written. The register block only holds the write request,
with the written fields and a keep mask from flops, until the link answers
done or refused from flops in the cycle after it took the write. The model
expects no request in that cycle and PREADY two cycles after the write cycle,
and the stub would take a request presented again then. The stub stands in
for ``asu_link`` there: it merges the
kept fields from its entry, refuses a value without the root or this
cluster, and holds the request while the entry owes part of an abort. It
lets owed ABORTs and abort operations drain at random and can disable an
entry as an abort does in a chosen cycle of a write. The model checks the
request payload in every access cycle until the write cycle, and PREADY and
PSLVERR as before. The merge, the refusal and the wait inside the entries are
checked by the link unit bench (``write_merge``, ``state_kept``) and the
``link`` proofs.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seeds
     - What it shows
   * - ``csr cluster_id``
     - 1
     - For each cluster id, CLUSTER_ID reads the strap and refuses writes,
       and an enabled LINK_CFG is refused exactly when the mask lacks the root
       or this cluster, over every root and mask.
   * - ``csr link_cfg``
     - 1, 2
     - Full writes of every entry, reserved bits, every strobe pattern with
       merged values refused when they lose the root or this cluster, a read
       right after a write, and an abort of the entry in the access phase of
       a write.
   * - ``csr link_refused``
     - 1, 2
     - The refusal cases for every cluster id: full writes, ENABLE and MASK
       bytes alone, ROOT moved outside the mask, no byte enabled.
   * - ``csr link_state``
     - 1
     - Every bit of LINK_STATE on every entry, writes refused, the state
       cleared by a LINK_CFG write, and a read that samples the state of its
       first access cycle.
   * - ``csr obj_held``
     - 1
     - OBJ_MODE.HELD loaded by READ, read only, kept by mode writes and
       cleared by a WRITE.
   * - ``csr link_abort``
     - 1, 2
     - Partial LINK_CFG writes with an abort of their entry landing before,
       in and after the write cycle, over all 16 strobe patterns. The
       unstrobed bytes come from the entry of the write cycle, the refusal
       is decided on the merged value, and an abort in the write cycle or in
       the cycle after it, while the answer is out, disables what was
       written. An EPOCH write never enables an aborted
       entry again, and a mask refused over the enabled entry is taken once
       the abort has disabled it. Some writes must keep an abort in force
       and some refusals must be lifted by one.
   * - ``csr link_abort_wait``
     - 1
     - 40 writes to entries that owe ABORT messages, an abort operation or
       both. PREADY stays low until they have drained, and only then is the
       entry written and its state cleared.

``error_log`` covers all five log producers, the two of the link
included (a dropped message with its reason in TAG and its bits in
ERR_ADDR_LO, an abort and a held refusal), and ``header`` checks the values
of ``sw/asu_regs.h`` against the package. ``dv/unit/csr/tests.list`` holds
48 runs, the domain tests under Software domains and the ECC tests under
Record protection among them.

Cover points of the RTL
~~~~~~~~~~~~~~~~~~~~~~~

Combined barriers added these ``ASU_COVER`` points, which ``make coverage``
requires to be hit like every other.

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Point
     - Module
     - Event
   * - ``OutHeld_C``, ``OpHeld_C``
     - ``asu_link``
     - link output or operation held while another entry has one to offer
   * - ``OutBackToBack_C``
     - ``asu_link``
     - a message leaves and the next one loads in the same cycle
   * - ``OpDetached_C``, ``AbortAfterPresentedRelease_C``
     - ``asu_link``
     - an operation presented after its entry stopped owing it, and a
       RELEASE operation presented while its entry owes an ABORT operation
   * - ``BothLogPorts_C``
     - ``asu_link``
     - both log ports in one cycle
   * - ``DropFormat_C``, ``DropDisabled_C``, ``DropEpoch_C``,
       ``DropNotRoot_C``, ``DropSource_C``, ``DropCounted_C``,
       ``DropGeneration_C``, ``DropOwed_C``
     - ``asu_link``
     - a received message dropped for that reason
   * - ``AbortReceived_C``, ``AbortTriggered_C``
     - ``asu_link``
     - an ABORT received and applied, and an abort trigger applied
   * - ``CompleteDropped_C``
     - ``asu_link``
     - a local completion dropped at the root
   * - ``WriteMeetsMessage_C``, ``WriteMeetsEvent_C``,
       ``EventMeetsMessage_C``
     - ``asu_link``
     - two of a register write, a local event and a received message on one
       entry in one cycle
   * - ``BothCountInOneCycle_C``, ``CompleteByEvent_C``
     - ``asu_link_entry``
     - the root counts its own completion and the last ARRIVE in one cycle,
       and the root's own completion completes the mask
   * - ``FastArriveCounted_C``
     - ``asu_link_entry``
     - an ARRIVE counted while RELEASE messages are owed
   * - ``TriggerReplacesArrive_C``, ``TriggerCancelsOperation_C``
     - ``asu_link_entry``
     - an abort trigger with an ARRIVE owed, and with a local operation owed
   * - ``AbortReplacesRelease_C``, ``AbortReplacesOwed_C``
     - ``asu_link_entry``
     - a received ABORT with a RELEASE operation owed, and at the root with
       RELEASE messages owed
   * - ``AbortIgnored_C``
     - ``asu_link_entry``
     - an ABORT of the current epoch for a disabled entry
   * - ``LinkFirst_C``
     - ``asu_sobj_arb``
     - a link operation granted while other ports wait
   * - ``CompleteByCore_C``, ``CompleteByDoorbell_C``
     - ``asu_sobj_exec``
     - a local completion by a core arrival (kept) and by a doorbell
   * - ``HeldCoreRefused_C``, ``HeldDoorbellAtLimit_C``,
       ``HeldDoorbellReachesLimit_C``
     - ``asu_sobj_exec``
     - on a held barrier, a core arrival refused, a doorbell refused past the
       limit, and a doorbell that reaches the limit
   * - ``ReleaseWithList_C``, ``ReleaseAtLimit_C``
     - ``asu_sobj_exec``
     - a RELEASE operation that detaches a list, and one that completes the
       next generation at once
   * - ``AbortWithList_C``, ``ReconfigureKept_C``,
       ``UncorrectableKept_C``
     - ``asu_sobj_exec``
     - an ABORT operation with a list and a completer, and a rewrite and an
       uncorrectable record with a completer kept
   * - ``AnswerWaits_C``, ``AnswerBesideCore_C``
     - ``asu_sobj_completer``
     - a completer's answer waiting for a response place, and one pushed
       beside a core operation
   * - ``CoreSquashedForAnswer_C``
     - ``asu_sobj``
     - a core operation turned back because an answer became owed
   * - ``LinkHeldByPass_C``
     - ``asu_sobj``
     - a link operation held while its object has a continuation pass queued
   * - ``ReleaseNoEffect_C``, ``AbortTrigger_C``
     - ``asu_sobj``
     - a RELEASE operation without effect logged, and an abort trigger
       reported to the link
   * - ``Kept_C``, ``AnsweredOk_C``, ``AnsweredError_C``, ``TwoOwed_C``
     - ``asu_sobj_completer``
     - a completer kept, answered OK, answered ERROR, and two answers owed at
       once
   * - ``LinkWriteRefused_C``, ``LinkWritePartial_C``
     - ``asu_csr_link``
     - a LINK_CFG write refused, and one with some byte strobes off
   * - ``LinkWriteOverAbort_C``, ``LinkWriteWaitsForAbort_C``
     - ``asu_csr_link``
     - a write that leaves out the ENABLE byte in the cycle right after an
       abort disabled its entry, and a write held while its entry owes part
       of an abort

Review cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 26 20 24 22

   * - Case
     - Top-level tests
     - Four-cluster tests
     - Unit tests
     - Proofs and models
   * - DR-13
     - ``link_doorbell_member``, ``link_member_held``, the doorbell-only
       groups of ``link_random``
     - ``doorbell_only_member``, ``frame``
     - ``combined_held``, ``combined_doorbell_frames``
     - ``link.m`` with its doorbell-only member (``HELD_COUNT_REACHES_LIMIT``)
   * - DR-14
     - ``link_epoch``, the EPOCH drops of ``link_drops`` and
       ``link_first_cycle``
     - ``old_epoch``, ``group_reset``
     - ``drops``, ``write_clears``
     - ``link-epoch``, ``link.m`` with a reconfiguration while a message is
       in flight (``EPOCH_CHECK``)
   * - DR-15
     - ``link_abort_trigger`` (OBJ_CMD WRITE and uncorrectable record, at a
       member and at the root), ``link_abort``, ``link_abort_race``, and the
       ``link_cfg_abort_*`` tests of an abort meeting a LINK_CFG write
     - ``abort_cmd_member``, ``abort_cmd_root``, ``abort_parity_member``,
       ``abort_parity_root``, ``abort_cfg_race_cmd``,
       ``abort_cfg_race_received``
     - ``abort_root``, ``abort_member``, ``abort_received``,
       ``combined_abort``, ``combined_reconfigure``, ``csr link_abort``,
       ``csr link_abort_wait``
     - ``sobj-kept``, ``link.m`` (``ABORT_MESSAGES``, and every parked
       arrival answered after an abort)
   * - DR-16
     - ``link_pool_full``
     - ``full_pool``
     - ``combined_pool_full``
     - ``sobj-kept``
   * - DR-17
     - ``link_walk_reconfigure``
     - ``walk_reconfigure``
     - ``combined_walk_flush``
     -

What the combined-barrier checks leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* In the four-cluster bench only ``mixed`` sends atomics and monitor arms.
  No caching core stores to a line with atomics there, because the counters'
  exact sums would no longer hold, and the arms never fill the exact
  monitors, so overflow slots and RETRY are not reached. No source meets its
  quota, TICK_DIV keeps its reset value and no reset falls in that traffic.
  The top bench covers these cases on one instance.
* The fabric of the four-cluster bench never drops, duplicates or corrupts a
  message, as the specification requires of it. Its messages come only from
  the four ASUs, so drop reasons other than EPOCH and DISABLED are checked in
  the top bench and the link unit bench only.
* The ARRIVE budget is measured from the object engine's port handshake
  in the top bench and from the local completion event in the link unit
  bench. The four-cluster bench does not time it.
* The scripted peers of ``link_random`` never send a wrong message, so drops
  under random traffic are left to the link unit bench.
* Of the link tests, only the six in ``dv/reduced/tests.list`` run on the
  reduced build.
* In both ``link_stale_*`` tests the RELEASE operation had been handed to the
  object engine before the detach. An operation still owed at the detach is
  reached only by ``link_stale_owed``, which detaches several at once.
* No doorbell arrival was refused in the five ``link_random`` seeds. Its
  doorbell lanes send refused arrivals again in ``link_doorbell_refused``,
  whose channels ring ahead, and refusals are also checked in
  ``link_member_held`` and ``link_abort_race``.

Software domains
----------------

Software domains are checked at three levels. The unit benches of the
register block, the ingress, the tracker and the object engine check the
maps, caps, counters and domain errors of each unit against their own
models. Five proofs cover the domain state of the waiter pool, the monitor
unit, the object engine, the ingress and the tracker. The top testbench
drives the maps and caps through APB and checks the whole block against the
reference model, with 24 runs on the full build and six on the reduced one.
Two more, ``dom_partition_ecc`` and ``dom_dr22_long_bursts_scrub``, add
single errors or the scrub and are listed under Record protection.

Domains in the reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_model_domain.svh`` mirrors every write of SRC_DOMAIN, DMA_DOMAIN,
DOMAIN_LIMIT, DOMAIN_VIOLATION and the DOMAIN bit of IRQ_STATUS. The model
gives a core request the domain of its source and a doorbell beat that of
its AXI ID at acceptance. An object operation of another domain must be
answered ERROR, a write beat fails its burst with SLVERR and a read beat
answers SLVERR with data 0. The object record stays as it was, the error
counts in DOMAIN_VIOLATION of the domain that made it and sets the DOMAIN
bit, and ERR_INFO and ERR_COUNT never see it. An operation that meets an
uncorrectable record is logged with ERR_ECC whatever its domain.

The block gives a charge back when the entry is freed, which can be before
the answer leaves, so the model keeps for each domain an upper bound of what
it holds: memory requests and parks from their acceptance to their answer.
RETRY for a cap is allowed only when the domain may be at that cap, or for a
park when the whole pool may be full and the caps do not keep the domain an
entry. A cap written while requests are open lets those requests get RETRY
from either cap. At points where a test holds its traffic still, DOMAIN_USE
must lie between what the model knows to be held and that bound, and
DOMAIN_VIOLATION and the DOMAIN and THRESHOLD bits must match every order of
the operations that the object model still allows.

Top-level tests
~~~~~~~~~~~~~~~

The tests are in ``tb_tests_domain.svh`` and ``tb_tests_partition.svh``.
Unless a test says otherwise, domain d owns sources 8d to 8d + 7 and AXI IDs
4d to 4d + 3. Every test ends with DOMAIN_USE of every domain back at 0 and
the error log checked against the model.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Seeds
     - What it does and checks
   * - ``dom_registers``
     - 701
     - Reset values of the maps, DOMAIN_LIMIT (0x0020_2040 on the full build,
       0x0020_0840 on the reduced one), DOMAIN_USE, DOMAIN_VIOLATION,
       IRQ_STATUS and IRQ_ENABLE. Maps written whole and by byte, caps
       written above every size keeping their field widths, DOMAIN_USE
       refusing writes with PSLVERR, the new IRQ_ENABLE bits and
       OBJ_MODE.DOMAIN, no wait states. DOMAIN_VIOLATION counts READs from
       three domains and clears on a write with any byte enabled, not
       without one. IRQ_STATUS.DOMAIN is write-one-to-clear and the
       THRESHOLD bits ignore writes.
   * - ``dom_first_cycle``
     - 703
     - SRC_DOMAIN0, DOMAIN_LIMIT[2] and DMA_DOMAIN written in the first cycle
       after reset act at once: a READ by the owning domain passes and one
       by domain 0 fails, and the second park of domain 2 gets RETRY at a
       pool cap of 1.
   * - ``dom_core_errors``
     - 707
     - Every object opcode from domain 0 on a credit, flag, barrier and off
       object of domain 1, and a TAKE of 0 and a POST past the limit from
       domain 2. All answer ERROR, nothing is logged, the objects are
       unchanged and DOMAIN_VIOLATION reads 32 and 2. Atomics are not
       checked against objects. The owner's error on its off object is
       logged, and ``irq_error_o`` follows ERROR and DOMAIN, each with its
       own enable.
   * - ``dom_doorbell_errors``
     - 709
     - INCR, FIXED and 4-byte write bursts of domains 0, 2 and 3 over
       objects of domain 1 fail only their foreign beats and answer SLVERR.
       Read bursts answer SLVERR with data 0 on foreign beats and the state
       on the others. The counts go to the domain of the AXI ID, and a
       remapped ID moves later bursts.
   * - ``dom_tracker_cap``
     - 727
     - Six atomics of domain 1 back to back at a tracker cap of 5: five are
       held at a frozen home and the sixth gets RETRY, as do an arm and a
       64-bit CAS pair. Domain 2 and object operations are not limited, and
       RETRY is not logged. A cap of 0 refuses every memory request of the
       domain, and a cap of 63 is no cap.
   * - ``dom_pool_cap``
     - 733
     - Five TAKEs of domain 1 at a pool cap of 3: three park and two get
       RETRY. An ARRIVE at the cap is refused without being counted, a WAIT
       is refused and a TRY_TAKE is not affected. Domain 2 parks freely, the
       domain parks again up to its cap after a post, and at a cap of 0 a
       TAKE granted at once still passes.
   * - ``dom_monitor_cap``
     - 739
     - Domain 1 at a monitor cap of 2: its third arm takes its source's
       overflow slot and the next one of that source gets RETRY, while
       domain 0 still gets an exact monitor. A wake frees an exact monitor
       for the domain's next arm, and at a cap of 0 every arm goes to the
       overflow slot.
   * - ``dom_cap_lowered``
     - 743
     - Pool and tracker caps lowered from the reset values to 2 under four
       parks and four atomics take nothing back. New requests get RETRY
       until the use has fallen below the cap.
   * - ``dom_remap_in_flight``
     - 751
     - A source remapped with atomics held and a take parked: the charges
       go back to the old domain and later requests belong to the new one.
       Then the same with the response channel held, so the answers wait in
       the block.
   * - ``dom_move_parked``
     - 757
     - OBJ_CMD WRITE moving a credit object with three takes and a barrier
       with two arrivals flushes them with ERROR and logs ERR_RECONFIG. Only
       the new domain is served afterwards, and a READ and write-back or a
       move without waiters keeps the rest as it was.
   * - ``dom_parity``
     - 761
     - An uncorrectable record (ECC_INJECT with ARM alone) on an object of
       domain 1, met by its owner and by another domain. It is logged as
       ERR_ECC, flushes the owner's waiters, turns the object off in its own
       domain and counts no domain error. DR-25: domain errors before and
       after it leave the first-error record to the ERR_ECC.
   * - ``dom_threshold_lines``
     - 769
     - Each domain crosses a threshold of its own object, which sets
       IRQ_STATUS bit 4 + d beside THRESHOLD, and each ``irq_threshold_o``
       line follows its own enable. DR-25: a move clears the pending bit and
       drops the old domain's line, a write that keeps the domain keeps it,
       and a crossing after the move is the new domain's.
   * - ``dom_dr22_flood``
     - 773
     - DR-22: sixteen AXI channels of domain 1 flood its own objects with
       read bursts and FIXED posts while domain 0 sends 200 TRY_TAKEs and
       READs. Each must answer OK or FAIL, and the worst latency must stay
       within 10 cycles of the idle worst
       (``dom_core_op_worst_under_flood``).
   * - ``dom_dr23_flush``
     - 787
     - DR-23: a move flushes a list of 40 takes of domain 1 behind a held
       response channel while domain 1 parks again and domain 2 parks 24
       takes. DOMAIN_USE of domain 1 never passes its cap of 40, and domain 2
       never gets RETRY.
   * - ``dom_dr24_tracker_full``
     - 797
     - DR-24: at the reset caps 64 atomics of sixteen sources with the
       response channel held fill the tracker. The request channel stalls,
       DOMAIN_USE[0] reads 32 and no request gets RETRY.
   * - ``dom_compat``
     - 809, 811
     - Object, monitor and atomic traffic with no domain register written.
       Every use returns to 0 and no domain error is counted.
   * - ``dom_monitor_cap_lowered``
     - 813
     - A monitor cap lowered from 3 in use to 1 keeps every exact arm
       waiting. New arms of the domain take their overflow slot without a
       charge until wakes bring the use below the cap.
   * - ``dom_tracker_two_domains``
     - 817
     - Atomics of domains 0 and 1 interleaved at tracker caps of 3 and 5.
       Each domain is held at its own cap at the same time.
   * - ``dom_remap_axi_in_flight``
     - 829
     - AXI ID 4 is moved from domain 1 to domain 2 and back, each time while
       write and read bursts of that ID have been accepted and still have
       beats to come. Bursts accepted before a remap finish in their old
       domain (posts apply and wake parked takes, reads return the count),
       and bursts accepted after it get SLVERR on the old domain's objects.
       DOMAIN_USE and DOMAIN_VIOLATION are read after each step, nothing is
       logged and the objects are checked by OBJ_CMD READ.
   * - ``dom_dr22_long_bursts``
     - 839
     - Domain 1 keeps several 256-beat FIXED doorbell reads of its own object
       outstanding while domain 0 sends object operations, first alone and
       then beside a loop of OBJ_CMD READs. The longest waits beyond the
       same test's idle-engine figures must stay within 9 cycles alone and
       19 with both waiting. It printed 10 against an idle 6 alone, 16 with
       an OBJ_CMD waiting, and 9 wait states of OBJ_CMD against an idle 4.
   * - ``dom_partition``
     - 821, 823, 827
     - The partitioned scenario below.

``dom_partition`` runs three domains at once, with caps that sum to each
resource (pool 4, 12, 40 and 8, tracker 2, 10, 12 and 8, a quarter of the
monitors each). The victim, domain 1, runs four to six frames on four rings
of 3 to 5 slots. Two AXI channels post to each ring, as single beats, FIXED
pairs or 4-byte beats, and a consumer core takes each frame's six slots,
holds them for a random stage time and meets the others at a frame barrier.
Two victim sources also send atomics on lines of their own. The aggressor,
domain 2, parks takes past its pool cap, sends atomics past its tracker cap
on lines that a caching core holds, arms past its monitor cap, floods its
own objects with doorbell reads and posts, and sends core operations and
doorbell beats on objects it does not own. The light domain, domain 3, sends
an atomic, object operations, an arm and a doorbell post and read now and
then. The test checks that the victim and the light domain never get RETRY,
FAIL or ERROR except a TRY_TAKE that fails, that every ring slot is granted
once, in order and contiguous, and that the aggressor gets RETRY exactly for
its surplus at each cap. At the end DOMAIN_VIOLATION holds exactly the
aggressor's foreign operations, nothing is logged, the victim's quiet
objects are as configured and every use is back at 0.

The reduced list runs ``dom_registers``, ``dom_first_cycle``,
``dom_core_errors``, ``dom_pool_cap``, ``dom_monitor_cap`` and
``dom_threshold_lines``. ``gls_smoke`` also makes one domain error and one
refusal at a pool cap of 0.

Unit tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Test
     - Seeds
     - What it shows
   * - ``csr domain_regs``
     - 1
     - The source and AXI ID maps and the caps read back as written, by
       byte and above each size, DOMAIN_USE as the units report it and read
       only, random values and strobes, and every map and cap back at its
       reset value after a reset.
   * - ``csr domain_violation``
     - 1
     - Each domain counts its own errors and nothing reaches the error log.
       A clear needs any byte enabled and clears only its own domain, an
       error in the cycle of a clear counts after it, and the counter
       saturates at 0xffff.
   * - ``csr domain_irq``
     - 1
     - IRQ_STATUS.DOMAIN drives ``irq_error_o`` only with its enable, is
       cleared by a write of bit 2 with byte 0 strobed, and wins over a clear
       in the same cycle. ERROR and DOMAIN are set only by their own events.
   * - ``csr threshold_domains``
     - 1
     - Each domain's crossing raises its own line with its own enable, a
       clear drops only that domain's line, a crossing takes the domain the
       engine reports, and with every object in domain 0 line 0 behaves as
       the single line of release 1.0.
   * - ``csr domain_move``
     - 1
     - A WRITE that moves an object clears its pending bit and the old
       domain's line, also for a crossing reported with the command's done.
       A WRITE that keeps the domain keeps the bit.
   * - ``csr obj_domain``
     - 1
     - OBJ_MODE.DOMAIN loaded by READ, written by byte beside the read-only
       bits, sent with a WRITE, kept by a read and write-back, and 0 after
       a reset.
   * - ``ingress domain_cap``
     - 1
     - Tracker caps at their edge with requests of one domain back to back,
       a cap of 0, the quota beside a cap of 31, and caps of 32 and above as
       no cap, so a full tracker stalls the channel.
   * - ``ingress domain_lower``
     - 1
     - A cap lowered below use takes nothing back, and a request already
       decoded while it waits for the tracker is not turned away.
   * - ``ingress domain_remap``
     - 1
     - A remap changes only later requests, also while a request waits for
       the tracker or the engine, and charges go back to the domain they were
       taken from.
   * - ``ingress domain_reset_caps``
     - 1
     - At the reset values a full tracker stalls the channel as it did
       without domains.
   * - ``ingress domain_random``
     - 1 to 3
     - Six rounds of random traffic with maps and caps rewritten while it
       runs.
   * - ``tracker domains``
     - 1, 2
     - Every domain holds part of the tracker with atomics and arms, each at
       least four entries at once, and every retired entry gives its own
       domain's charge back.
   * - ``mon`` unit bench, six tests
     - 1, 2
     - See below.
   * - ``sobj domain_errors``
     - 1
     - Every core opcode and both doorbell beats of the three other domains
       on objects of every mode, with and without waiters, fail without
       changing anything or being logged.
   * - ``sobj domain_precedence``
     - 1
     - An uncorrectable record before domain, domain before an off object,
       and domain before the checks of the mode. A foreign operation,
       doorbell read or command READ that meets an uncorrectable record turns
       the object off in its own domain.
   * - ``sobj domain_move``
     - 1
     - A WRITE that moves an object with waiters flushes them and reports
       the move, one in the same domain flushes them without a move, and
       only the new domain is served.
   * - ``sobj domain_commands``
     - 1
     - OBJ_CMD READ loads the domain, a written-back ring keeps its position
       and domain, and the sweep after reset puts every object in domain 0.
   * - ``sobj domain_pool_cap``
     - 1
     - A park at the pool cap gets RETRY while the pool has room and changes
       nothing. Caps of 0 and above the pool, a cap lowered below use, and
       the kept completer of a combined barrier, which takes no entry.
   * - ``sobj domain_pool_drain``
     - 1
     - DR-23: a flushed list of 30 drains behind a held wake channel, its
       entries count for their domain until each wake leaves, and another
       domain parks up to its own cap meanwhile.
   * - ``sobj domain_thresholds``
     - 1
     - Crossings report the domain of the record, also after a move.
   * - ``sobj domain_flood``
     - 1
     - DR-22: the waits of a core operation and an OBJ_CMD behind a doorbell
       flood of another domain (Object engine unit bench). The foreign beats
       on the victim's object leave it unchanged.
   * - ``sobj domain_random``
     - 1 to 3
     - Four rounds of random traffic in four domains, 15 % of it foreign,
       with moves and pool caps that sum to the pool. At least one domain
       error is required.

Proofs
~~~~~~

The domain proofs are part of ``make formal`` and are listed with their
properties in ``dv/formal/README.rst``.

====================  =========  ===================================================
Proof                 Depth      What it shows
====================  =========  ===================================================
``ingress-domain``    unbounded  each domain's tracker count equals the entries it
                                 holds and never passes a cap below 32, and a
                                 request carries its source's domain
``tracker-domain``    unbounded  each entry holds the domain it was allocated for,
                                 and every free and monitor allocation carries it
``wait-domain``       14         each domain's pool use equals its entries, room
                                 follows the acting cap, and the use never passes
                                 the cap of the domain's last append
``mon-domain``        12         each domain's monitor use equals its busy exact
                                 monitors and rises only up to the acting cap
``sobj-domain``       20         a foreign operation writes its record back
                                 unchanged, only OBJ_CMD WRITE changes a domain,
                                 and domain errors come only from foreign
                                 operations
====================  =========  ===================================================

The two unbounded proofs hold by induction. The other three are bounded
like most proofs of the block, and their cover tasks (``ingress-domain_cover``,
``sobj-domain_cover`` and the domain points of ``wait-cover`` and
``mon-cover``) reach the cases at a cap.

Monitor unit bench
~~~~~~~~~~~~~~~~~~

``dv/unit/mon`` drives ``asu_mon`` alone, with random stalls of the response
channel, and checks it every cycle against a reference of its monitors
written from the specification. The reference decides whether an arm gets an
exact monitor, its source's overflow slot or RETRY (by the domain's monitor
cap, a cap above the monitor count acting as that count), whether a
resolution reports a hit, and which response each wake gives. A woken
monitor must leave within 64 cycles in which the output register can load,
every monitor must be free after the drain at the end, and a wake of a line
that was not noticed is accepted only through a shared filter hash.
``mon_use_o`` must equal the exact monitors each domain holds in every cycle.

=================== ==========================================================
Test                What it shows
=================== ==========================================================
``mon_arm_wake``    arms resolved equal and unequal, home and internal
                    notices, a notice in the resolution cycle
``mon_timeout``     timed monitors wake with TIMEOUT at their deadline
``mon_overflow``    every exact monitor busy sends arms to the overflow
                    slot, and RETRY when that slot is busy too
``mon_domain_cap``  arms of one domain back to back up to its cap, the next
                    to its overflow slot while exact monitors are free,
                    charges returned by wake, timeout and unequal
                    resolution, two in one cycle
``mon_cap_lowered`` a cap lowered below use allows no exact allocation of
                    that domain until the use falls below it
``mon_reset``       reset in mid-traffic and an arm in the first cycle after
=================== ==========================================================

Each test also checks at its end that its main cases happened. All 12 runs
of ``dv/unit/mon/tests.list`` passed in ``make test BENCH=mon``.

Record protection
-----------------

ECC on the object records is checked at four levels. The encoder and decoder
are taken alone by a table-driven unit bench and by proofs at the full
width. The object engine's unit bench and the register block bench check the
engine's hold, bypass and scrub and the new registers against their own
models. The ``sobj`` proofs allow a single flipped bit at every record write.
The top testbench injects errors through ECC_INJECT and checks the whole
block against the reference model, which knows the outcomes of the code but
not its matrix.

Codec unit bench
~~~~~~~~~~~~~~~~

``tb_ecc`` in ``dv/unit/ecc`` drives ``asu_ecc_enc`` and ``asu_ecc_dec`` with
one encode and one decode per cycle. It reads the check matrix from
``dv/tests/cases/ecc_matrix.txt``, which ``doc/ecc_matrix.py`` writes beside
the RTL package, and before it judges the design it checks that the table
is a SECDED matrix: the check columns are the unit vectors, every data
column has an odd weight of at least 3, and no two columns are equal. The
expected check bits and syndromes are computed from that table, bit by bit.
The all-zero record must encode to the all-zero word. ``CodewordClean_A``,
``SingleCorrected_A`` and ``DoubleUncorrectable_A`` check every decode.

================  =====  ==============================================================
Test              Seeds  What it shows
================  =====  ==============================================================
``ecc_singles``   1, 2   300 records (all zeros, all ones, two bits set, runs and random
                         values), each decoded clean and with each of the 128 word bits
                         flipped in turn. A codeword bit is corrected with the data
                         given back, and an unused bit is no error.
``ecc_pairs``     1, 2   Every pair of the 128 word bits once, each on a fresh record,
                         then 5,000 random pairs of each kind (data and data, data and
                         check, check and check). Two codeword bits are uncorrectable, a
                         codeword bit beside an unused one is corrected, and two unused
                         bits are no error.
``ecc_random``    1, 2   20,000 words with zero to three flips anywhere in the word. Up
                         to two codeword flips must give the promised outcome. Three may
                         alias a single flip, which must then be corrected as that flip,
                         and 20 triples whose syndrome names no bit must be
                         uncorrectable.
================  =====  ==============================================================

ECC in the reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_model_ecc.svh`` extends the object part of the model. The model never
reads ECC_INJECT. A test that writes it while only one object has work for
the engine tells the model which object's record is written next
(``ecc_arm``), or that the flips are already in a record (``ecc_mark``). The
model classifies the value only by how many codeword bits it flips
(``ecc_inject_class`` in ``tb_pkg``): flips of unused bits alone, or one bit
flipped twice, are nothing, one codeword bit is a correction, and two
distinct codeword bits are uncorrectable. It needs no check matrix. Each
serialization of the object keeps the class of its stored record, and the
next operation that reads the record, from the SRAM or by the bypass, counts
a correction and goes on as without it, or takes the uncorrectable path with
the flipped domain bits applied to the stored domain.

ECC_COUNT, ECC_LAST and IRQ_STATUS.CORRECTED are compared once every
operation sent has reached the engine (``ecc_mismatch``). The count must lie
between the corrections that every serialization has made and those that
some may still make, ECC_LAST must name an object that gave one, and
CORRECTED must match. For a single flip on a record that the test cannot
name, such as the random flips of the scenarios, the count may be one higher
and ECC_LAST any object (``ecc_arm_unknown``). A patrol scrub is an operation
on the OBJ_CMD port that loads nothing (``ecc_scrub_start`` and
``ecc_scrub_done``). The model does not know the extra cycle of a
correction, so the tests that check it count cycles themselves.

Top-level tests
~~~~~~~~~~~~~~~

The tests are in ``tb_tests_ecc.svh`` (directed), ``tb_tests_ecc_perf.svh``
(rate and wake latency) and ``tb_tests_ecc_scenarios.svh`` (the review
cases, the scrub under load and the scenarios with random single errors).
Most plant an error by arming ECC_INJECT and sending a READ, whose write
takes the flips, so the next operation on the object reads them from the
SRAM. The tests of release 1.0 that used PARITY_INJECT now write ECC_INJECT
with ARM alone and are described with their features above.

.. list-table::
   :header-rows: 1
   :widths: 22 12 50 16

   * - Test
     - Seeds
     - What it shows
     - Review row or case
   * - ``ecc_positions``
     - 901
     - Four objects (credit, ring, a barrier in generation 1 and a flag), each
       with two requests parked, so that the list bits and the head and tail
       indices are live. A single flip at each of the 128 word bits in turn
       is met by a READ from the SRAM. Every READ gives the clean value, the
       READ that meets a codeword flip takes exactly one cycle more than a
       clean READ and one that meets an unused bit none, and the record reads
       back unchanged. ECC_COUNT, ECC_LAST and CORRECTED are checked after
       each flip, and ECC_COUNT is 124 at the end.
     - corrected record
   * - ``ecc_positions_bypass``
     - 907, 911
     - 26 fixed positions (field edges, domain, check and unused bits) and
       six random ones, each taken by the bypass. Two READs back to back,
       the DR-26 sequence on a ring of 5 (a POST of 1 writes the flipped
       record and a TAKE of 3 right behind it must see the post's count),
       and at every fourth position two doorbell posts of one FIXED burst
       and two read beats. A bypassed pair takes as many cycles as a clean
       one.
     - DR-26
   * - ``ecc_every_operation``
     - 919, 929
     - A single flip before every kind of operation: a TAKE that parks and
       the POST that frees it, a POST that frees three takes, the same with
       the flip in the post's own write so that its continuation pass meets
       it, TRY_TAKE granted and refused, WAIT that parks, SET, WAIT on a set
       flag, CLEAR, an arrival that releases two, ring TAKE and POST across
       the wrap, READ, doorbell write and read, and OBJ_CMD READ and WRITE
       with a take parked. Every result is as without the flip, and each
       correction is counted once.
     - corrected record
   * - ``ecc_domain_bits``
     - 937
     - A single flip of each domain bit of an object of domain 1, met by the
       owner (corrected, no domain error), by the domain that the flipped
       bits name and by domain 2 (corrected, then refused as foreign), and by
       doorbell posts of an AXI ID of the owner and of domain 0.
       DOMAIN_VIOLATION counts only the foreign operations, and nothing is
       logged.
     - corrected record, domains
   * - ``ecc_two_corrections``
     - 941
     - Two objects corrected back to back in both orders (ECC_LAST names the
       later one), and one object corrected twice in a row, from the SRAM and
       with the second operation on the bypass.
     - corrected record
   * - ``ecc_double_errors``
     - 947, 953
     - Each pair kind (data and data, data and check, check and check)
       before each of 13 operations (TAKE, POST, TRY_TAKE, READ, WAIT, SET,
       ARRIVE, ring TAKE, doorbell write and read, OBJ_CMD READ and WRITE,
       continuation pass) with two or three requests parked. The operation
       gets ERROR with ERR_ECC and its source and tag (0 for a doorbell
       beat, a command and a pass), the waiters are flushed and the object
       is off. OBJ_CMD WRITE replaces the record, logs ERR_RECONFIG for the
       waiters and clears THRESH_PEND. Each kind also on the bypass, flips
       that are no double error (a codeword bit with an unused one, one bit
       twice, two unused bits) on both paths, and a domain bit with another
       bit, which leaves the object off in the domain that the stored bits
       name.
     - uncorrectable record, DR-30
   * - ``ecc_count_saturation``
     - 967, 969 (``+ecc_arms=65540``)
     - Doorbell beats post 0 to one object without a gap while ECC_INJECT is
       written back to back, one write every two cycles, each injection taken
       by one beat's write and corrected by the next. A write that lands
       while ARM is still set is lost, so the test first sends one pair of
       writes on each cycle parity and keeps the parity on which both count.
       ECC_COUNT must equal the corrections exactly at 256, every 8,192,
       0xFFFE and the end (512 corrections for seed 967, 65,540 for seed
       969, which saturates). At saturation four more corrections on two
       objects leave 0xFFFF, set IRQ_STATUS.CORRECTED again after it was
       cleared and move ECC_LAST. After a clear two corrections count 1 and
       2.
     - reporting
   * - ``ecc_clear_in_correction_cycle``
     - 971
     - A clearing write of ECC_COUNT and of IRQ_STATUS.CORRECTED swept over
       24 offsets around a correction, whose cycle the test takes from
       ``irq_error_o``. The write must fall before, in and after that cycle
       at least once, and a correction in the cycle of the clear counts
       after it.
     - reporting
   * - ``ecc_first_cycle``
     - 977
     - Each ECC register written in the first cycle after a reset.
       ECC_INJECT stays armed through the sweep and the first OBJ_CMD WRITE
       takes it, ECC_COUNT clears, ECC_LAST refuses the write, SCRUB with an
       INTERVAL of 1 walks the off records and logs nothing, and
       IRQ_ENABLE.CORRECTED drives ``irq_error_o``.
     - first cycle after reset
   * - ``perf_ecc_rate``
     - 857
     - Eight cores post once to each of the 256 credit objects, first clean,
       then with a single error planted in every record, then again. Nothing
       takes the bypass. ECC_COUNT grows by 256 in the second run and not in
       the third. Metric ``ecc_clean_cycles_per_op`` at most 2.0.
     - rate
   * - ``ecc_wake_latency``
     - 859
     - A parked take freed by a core post and by a doorbell post, clean and
       through a corrected record, with the flip on the list bit, the head,
       the tail, the count, the limit, the threshold, the mode, a domain
       bit, check bits and random bits. Metrics
       ``ecc_post_to_wake_cycles`` and ``ecc_doorbell_to_wake_cycles`` at
       most 10.
     - wake latency
   * - ``ecc_dr26_bypass``
     - 1009, 1013
     - The case of DR-26 on object 7 (a post of 1 at count 3 writes a single
       flip and a take right behind it takes the record by the bypass), then
       13 kinds of mask (a data bit, a domain bit, a check bit, a codeword
       bit with an unused one, unused bits alone, one bit twice, the three
       pair kinds and ARM alone) on both paths. Both paths give the same
       answers, the bypass takes no extra cycle and the SRAM path one for a
       correction.
     - DR-26
   * - ``ecc_dr27_scrub_flood``
     - 1019
     - Sixteen channels post without a break while single flips wait in 15
       objects of every domain, some of them off. With a scrub every 16
       cycles, and then with a core operation stream beside it and a scrub
       every 28 cycles, no scrub is dropped, every planted error is found
       once and no earlier than the scrub can reach it, and the core
       operations wait at most 19 cycles more than on an idle engine.
     - DR-27
   * - ``ecc_dr28_scrub_off``
     - 1021
     - Twenty objects in every domain and mode, the others off, with
       waiters parked. Single and double errors are planted in off records,
       in records of every domain and in parked ones, and two scrub passes
       run. ERR_COUNT counts only the four doubles (source and tag 0), no
       domain error is counted, the singles are corrected, and the double
       under a parked take flushes it while the other waiters are served as
       before.
     - DR-28
   * - ``ecc_dr29_kept_completer``
     - 1031 (cluster 2), 1033 (cluster 0)
     - A member keeps its completer and has sent ARRIVE. A double error is
       found by a core READ, by the RELEASE, by the scrub and by a doorbell
       arrival. The completer and the parked arrivals get ERROR once, ABORT
       goes to the root, ERR_ECC is logged, the root's ABORT is ignored and
       a late RELEASE is dropped. The same at the root.
     - DR-29
   * - ``ecc_dr30_domain_bits``
     - 1039
     - Each domain bit flipped with a data bit, a check bit or the other
       domain bit, read from the SRAM on one object and by the bypass on
       another. Both give the same answers, stored domain and violation
       counts. A single domain flip is corrected with no domain error.
     - DR-30
   * - ``ecc_link_release_single``
     - 1049 (cluster 1), 1051 (cluster 3)
     - Eight generations of a combined barrier at a member, with a single
       flip in the completer's record, in a READ's record or right before
       the RELEASE. Each release completes as without it, and its first wake
       comes at most one cycle later than clean (metric
       ``ecc_release_wake_with_single_error``). The same at the root.
     - corrected record, combined barriers
   * - ``frame_scenario_ecc``, ``ring_frame_ecc``, ``dom_partition_ecc``
     - 1061, 1063; 1069; 1087
     - The frame, ring frame and partitioned scenarios with single flips at
       random codeword bits armed one after another while they run. Every
       check of the scenario must pass. At the end every record is read by
       OBJ_CMD READ, ECC_COUNT must equal the flips taken (at least 10), each
       correction of that sweep must name its object in ECC_LAST, and no
       ERR_ECC may be logged.
     - scenarios
   * - ``dom_dr22_long_bursts_scrub``
     - 1091
     - ``dom_dr22_long_bursts`` with a scrub due at every tick. Core
       operations wait at most 19 cycles more than on an idle engine, and an
       OBJ_CMD at most 38 more, one scrub ahead of it included.
     - DR-22, DR-27
   * - ``ecc_cmd_wait_shared``
     - 1093
     - OBJ_CMDs beside core operations behind a doorbell flood, without
       scrubs, with scrubs due every other cycle and every cycle, and primed
       (an OBJ_CMD READ issued right after another, with one core READ at a
       skew of -2 to 12 cycles). The waits must stay within the bound, and a
       primed command must wait the whole shared bound at least once (cover
       point ``CmdWaitShared_C``). A last phase with scrubs due every cycle
       and no OBJ_CMD measures the scrub spacing beside the core operations,
       which must stay within the idle spacing plus 19 cycles (metric
       ``ecc_scrub_spacing_shared``).
     - R-14, DR-27

Every ECC run of the list passed in ``make test BENCH=top`` with those tests
named, and the design-review and scenario runs also passed with two to four
further seeds each. In ``ecc_dr27_scrub_flood`` a core operation may wait one
cycle more than 19 beyond an idle engine when the scrub ahead of it meets a
planted error, because the specified bound does not count a correction's
cycle (Record protection, Patrol scrub).

Unit tests
~~~~~~~~~~

The object engine bench drives the injection port as ``asu_csr_ecc`` would
(ARM, two bit positions and their enables) and checks every corrected-error
report. Its model is described under Object engine unit bench. The register
block bench drives the engine's injection done and corrected-error inputs
and checks the command port shared with the scrub. Every run of the codec,
object engine and register lists (6, 86 and 48) passed in ``make test
BENCH=ecc,sobj,csr`` on this tree.

.. list-table::
   :header-rows: 1
   :widths: 26 8 50 16

   * - Test
     - Seeds
     - What it shows
     - Review row
   * - ``sobj ecc_sram_single``
     - 1
     - Single flips at 25 positions across every field, read from the SRAM
       by a post that frees two takes, a take and a try-take, a doorbell
       set with a wait parked, a doorbell arrival that releases, a ring take
       and OBJ_CMD READ and WRITE. Each is corrected and reported once on its
       object, a codeword bit beside an unused bit is a single error, and
       nothing is logged.
     -
   * - ``sobj ecc_sram_double``
     - 1
     - Eight pairs of every kind, domain bits among them, with two takes
       parked, met by a core post, a doorbell write, a doorbell read and a
       command READ. The object goes off in the domain bits as stored, all 16
       waiters are flushed and nothing is reported as corrected. Two flips
       of one bit cancel.
     - DR-30
   * - ``sobj ecc_bypass``
     - 1
     - The case of DR-26 on object 7 (a post at count 3 writes a flip of bit
       64 and a take right behind it sees count 4, with the handshakes two
       cycles apart and no later answer). Single flips at seven positions, a
       single flip beside an unused bit and unused bits alone, all on the
       bypass. Double errors with a domain bit keep the flipped bit on the
       bypass as from the SRAM, and a check-bit pair on the bypass turns a
       flag off. At least 12 operations must take the bypass.
     - DR-26, DR-30
   * - ``sobj ecc_hold_timing``
     - 1
     - Four doorbell reads back to back on four objects, the second with a
       corrected word, are taken 2, 3 and 2 cycles apart instead of 2, 2
       and 2, and only the held beat is answered a cycle late. A core READ,
       an OBJ_CMD READ and a scrub are each answered one cycle later than
       clean.
     -
   * - ``sobj ecc_scrub``
     - 1
     - Scrubs of a clean, an off, a corrected (counted once, then clean) and
       an uncorrectable record with two takes parked (flushed, object off),
       of another domain's object with a wait parked, of a combined barrier
       with a kept completer (answered, abort reported), and a scrub that
       carries an armed injection. Only the two uncorrectable records log.
     - DR-28, DR-29
   * - ``sobj ecc_scrub_squash``
     - 1
     - A scrub offered 0 to 5 cycles after a doorbell post that owes
       continuation passes is squashed and offered again, and the post's
       takes all complete first.
     - R-15
   * - ``sobj ecc_commands``
     - 1
     - OBJ_CMD WRITE replaces an uncorrectable record with and without
       waiters, OBJ_CMD READ of an uncorrectable barrier loads the off state,
       and a WRITE over a corrected domain flip moves the object or keeps it
       by the corrected domain.
     -
   * - ``sobj ecc_unused``
     - 1
     - Flips of each unused bit and of pairs of them, met from the SRAM, by a
       doorbell read, by a scrub and by the bypass. Nothing is corrected or
       logged.
     -
   * - ``sobj ecc_last_place``
     - 1
     - With core responses stalled, a corrected core READ leaves one place in
       the response queue. A second READ offered after the first has left the
       compute stage must be granted into that place, and a TRY_TAKE behind
       it must wait until the queue drains.
     -
   * - ``sobj ecc_random``
     - 1 to 3
     - Four rounds of random traffic on all ports with scrubs, rings in the
       last two, and an injection armed at one handshake in ten: mostly one
       codeword bit, otherwise a bit beside an unused one, an unused bit
       alone or two random codeword bits. At least 20 corrections are
       required.
     -
   * - ``csr ecc_regs``
     - 1
     - ECC_INJECT fields by byte, SCRUB's ENABLE and INTERVAL read back while
       PENDING and NEXT take no write, ECC_COUNT cleared only by a write with
       a byte enabled, ECC_LAST read only with PSLVERR on a write, and no
       correction in the error log.
     -
   * - ``csr ecc_inject``
     - 1
     - ARM alone flips check bits 0 and 1. BIT_A and BIT_B do nothing until
       their USE bit is set, one bit through either field, two bits, and one
       bit twice. ARM clears at the done and the fields stay, and a write in
       the cycle of the done wins.
     -
   * - ``csr ecc_first_cycle``
     - 1
     - Each ECC register written in the first cycle after a reset, SCRUB
       enabled at once (the first scrub comes at the first tick), and a reset
       with one scrub pending and one in service, which leaves nothing
       behind.
     - first cycle after reset
   * - ``csr ecc_count``
     - 1
     - Count and last object, two objects back to back, a correction in the
       cycle of the clearing write counted after it, and saturation at
       0xFFFF with one correction per cycle.
     -
   * - ``csr ecc_irq``
     - 1
     - CORRECTED drives ``irq_error_o`` only with its enable, clears by a
       write of 1 with byte 0 enabled and stays set for a correction in the
       cycle of the clear. ERROR, DOMAIN and CORRECTED each set only their
       own bit, and the line is the OR of the enabled ones.
     -
   * - ``csr scrub_cadence``
     - 1
     - One scrub every INTERVAL ticks, INTERVAL 0 acting as 1, none with
       TICK_DIV 0 or ENABLE 0, the count restarted by a write with a byte
       enabled and not by one without, the tick of the write's own cycle not
       counted, and a changed TICK_DIV.
     -
   * - ``csr scrub_pending``
     - 1
     - With the engine taking nothing one scrub stays pending and later ones
       are dropped without moving NEXT. Clearing ENABLE keeps the pending one,
       and with a slow engine no scrub is doubled or skipped.
     -
   * - ``csr scrub_next``
     - 1
     - NEXT walks every object, wraps from the last to 0 and goes back to 0
       at a reset.
     -
   * - ``csr scrub_port``
     - 1, 2
     - Scrubs that fall due during a slow OBJ_CMD wait for its done, an
       OBJ_CMD written while a scrub is in service waits for the scrub's
       done, and one written while a scrub is offered follows it and goes
       ahead of the scrubs that fall due meanwhile. Then random commands
       beside scrubs of random cadence against the model.
     - DR-27

Proofs
~~~~~~

The ``ecc`` proofs take the codec alone at 116 data bits and prove without a
bound that a codeword decodes clean with a zero syndrome and its own data,
that the all-zero record has check bits 0 (``ecc-clean``), that one flip of
any of the 124 codeword bits is corrected (``ecc-single``), and that two
distinct flips are uncorrectable, split by pair kind (``ecc-data_data``,
``ecc-data_check``, ``ecc-check_check``). Every ``sobj`` proof lets the
record written in any cycle carry one flip of the lowest count bit, which
the atomic model sees in the answers, so every SRAM read may be held, and
each proof checks the hold as well as its own properties. The hold is first
reached at cycle 10 (``sobj-cover``). No proof makes a record uncorrectable
or sends a scrub. The depths and the reasons are in ``dv/formal/README.rst``.

Cover points of the RTL
~~~~~~~~~~~~~~~~~~~~~~~

ECC renamed the parity cover points (see Coverage) and added these, which
``make coverage`` requires like every other. In ``make test`` of the object
engine and register benches on this tree every one of them was hit.

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Point
     - Module
     - Event
   * - ``Hold_C``, ``HoldCore_C``, ``HoldDoorbell_C``
     - ``asu_sobj_read``
     - a hold, and one of a core operation and of a doorbell beat
   * - ``BypassCorrected_C``, ``BypassUncorrectable_C``
     - ``asu_sobj_read``
     - a bypassed operation taken with a corrected and with an uncorrectable
       injection
   * - ``BypassAfterHold_C``
     - ``asu_sobj_read``
     - an operation that takes the record of a held operation by the bypass
   * - ``InjectUnused_C``
     - ``asu_sobj_ram``
     - an injection that flips only unused bits
   * - ``ScrubClean_C``, ``ScrubCorrected_C``, ``ScrubUncorrectable_C``
     - ``asu_sobj``
     - a scrub of a clean, a corrected and an uncorrectable record
   * - ``CommandWriteCorrected_C``, ``CommandWriteUncorrectable_C``
     - ``asu_sobj``
     - an OBJ_CMD WRITE over a corrected and over an uncorrectable record
   * - ``ScrubDropped_C``, ``ScrubDueAtTake_C``, ``ScrubTakenAndDone_C``
     - ``asu_csr_ecc``
     - a scrub dropped while one is pending, one falling due as the engine
       takes the last, and one taken and done in the same cycle
   * - ``CommandBehindScrub_C``, ``ScrubBehindCommand_C``
     - ``asu_csr_ecc``
     - an OBJ_CMD waiting behind a scrub, and a scrub behind an OBJ_CMD
   * - ``CountClearAndCorrection_C``, ``CorrectedClearAndSet_C``,
       ``CountSaturated_C``
     - ``asu_csr_ecc``
     - a correction in the cycle of an ECC_COUNT clear and of a CORRECTED
       clear, and one at saturation

What the ECC checks leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ECC_COUNT saturating is checked by ``csr ecc_count`` only. The top-level
  ``ecc_count_saturation`` counts 512 corrections exactly.
* Whether a doorbell beat took the bypass cannot be seen at the AXI port, so
  the doorbell pairs of ``ecc_positions_bypass`` check results only. The
  bypass itself is checked by ``sobj ecc_bypass``.
* Three or more flips reach only the codec bench. ECC_INJECT flips at most two
  bits, so the engine never meets a word that aliases a single error.
* The codec of the proof-only builds, which have fewer data bits, is not
  proved. The ``sobj`` proofs flip one fixed bit and leave uncorrectable
  records and the scrub to the unit bench and the top testbench.
* The codec bench takes its matrix from a file that the same script writes
  beside the RTL package. It checks that the table is a SECDED matrix and
  that the RTL follows it, but a change of the script that kept a SECDED
  matrix would pass.
* No ECC test has been run on the reduced build.

Gate-level simulation
---------------------

``make gls`` simulates the netlist that ``make synth`` writes for the full
instance (``synth-full/results/asap7/asu_top/base/1_2_yosys.v`` in the build
folder). It runs outside CI and fails at once when the netlist or the
OpenROAD flow is missing. The units keep their hierarchy in the netlist, and
the macro ``fakeram_256x128`` stays a black box that takes its model from
``dv/models``.

The functional check builds ``tb_top`` once with Verilator, the netlist in
place of the RTL ``asu_top``, and runs the tests named by ``GLS_TESTS`` on
that build one after the other, each against the reference model as in RTL
simulation. By default these are ``gls_smoke`` and ``link_member``. A test
takes the seed and plusargs of its first line in ``dv/tb/tests.list``, so the
netlist runs what ``make test`` runs on the RTL (``gls_smoke`` seed 331,
``link_member`` seed 411 with ``+cluster=2``). A test fails on a non-zero
exit, a time-out of ``GLS_TIMEOUT`` seconds, an error or failed assertion in
its log, a missing TEST PASSED, or a name that is not in the list. Every test
runs, and the target fails if any of them failed.

The netlist's ports are flat vectors as wide as the packed structs, so the
bench's struct signals connect to them directly. The bench reads only the
ports of the design, except that the link tests also watch the struct ports
of the object engine instance ``u_sobj`` (see Link measurements). Those
references elaborate against the netlist's flat ports, and ``link_member``
passed with them on the netlist of the ring-object tree.

``gls_smoke`` is short enough for a netlist and reaches every unit. The eight
cores send 60 random atomics each while the directed port posts to a credit
object, takes from it with and without parking, posts to a ring of 4 across
its wrap, takes from it and reads it, parks two takes that a three-beat FIXED
doorbell burst wakes, reads the object back through AXI, and arms a monitor
on a line of its own that a home notice wakes. It then reads an object of
another domain, which fails and counts a domain error, and parks a take at a
pool cap of 0, which gets RETRY. Last it plants a single flip, which a
TRY_TAKE meets and which is counted, and an uncorrectable record, which
fails a READ and the take parked on it. The test ends with a flush and the
final memory comparison, and it requires every AMO and CAS at both sizes.
The record errors were added with ECC, and that version of ``gls_smoke`` has
passed at RTL level only, because ``make synth`` and ``make gls`` have not
been run with ECC.

``gls_smoke`` leaves the cluster link idle, so ``link_member`` passes
combined barriers through the link ports of the netlist. The instance is
cluster 2 and a member of a group of three, and the test plays the root and
the third cluster. In each of four generations of a barrier of limit 4, three
core arrivals park, the fourth is kept and the instance sends ARRIVE on
``link_out``. The test answers with RELEASE on ``link_in``, which wakes all
four with the generation. A doorbell arrival that completes the count and
three rounds of a barrier of limit 1 follow, so eight ARRIVEs leave and eight
RELEASEs enter (cover points ``link_out_message`` and ``link_in_accepted``).

The reset check (``dv/gls/tb_gls_reset.sv``) runs the netlist in Icarus
Verilog 13 with no initial values, so every flop and every macro word starts
at X. ``rst_ni`` is low for four clock edges and the inputs then stay idle for
200 cycles, with every valid low and every ready high. At each falling edge,
in reset and after it, the bench samples 20 control outputs: every valid and
ready output (those of the cluster link among them), ``axi_b_o.resp``,
``axi_r_o.resp``, ``axi_r_o.last``, ``apb_o.pready``, ``apb_o.pslverr`` and
both interrupts. It prints PASS, or FAIL with each output that was unknown.
The target also fails when vvp ends with an error or a model reports one.

The cell models are read where the flow keeps them
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``), except for two flops:

.. list-table::
   :header-rows: 1
   :widths: 15 40 45

   * - Simulator
     - Cells
     - Model
   * - Icarus
     - every standard cell
     - platform ``*RVT*.v`` and ``empty.v``
   * - Verilator
     - combinational and tie cells
     - platform ``AO``, ``OA``, ``SIMPLE`` and ``INVBUF`` RVT files, ``empty.v``
   * - Verilator
     - ``DFFHQx4_ASAP7_75t_R``, ``DFFASRHQNx1_ASAP7_75t_R``
     - ``dv/models/asap7_flops.v``
   * - both
     - ``fakeram_256x128``
     - ``dv/models/fakeram_256x128.sv``

The platform's flops are UDP tables. Verilator 5.052 parses them but does not
reliably evaluate them as flops: in a two-flop chain a ``DFFASRHQNx1`` whose D came
through an inverter kept its value, and ``gls_smoke`` on the netlist failed
with wrong atomic results and home protocol errors from the first operations
on. It also ran at about 60 cycles a second. The two behavioural flops match
the platform cells in Icarus over 4,000 random steps of clock, data, reset
and set, and they are the only flop types in the netlist. Every ``DFFASRHQNx1``
has one of RESETN and SETN tied high, so the model leaves out the release of
one while the other is low. With these models the netlist runs about as fast
as the RTL. The Verilator build takes about 8 minutes with 4 jobs (17 on a
loaded machine), and 16 minutes with ``GLS_JOBS=2`` on a machine busy with
three layout runs.

On the netlist of this tree's ``make synth``, ``make gls`` passed. The
reset check found every one of the 20 control outputs known in reset and in
all 200 idle cycles, ``gls_smoke`` passed with 499 responses, among them a
TRY_TAKE through a record corrected from a planted single error and the
READ and the parked TAKE that met an uncorrectable record, and
``link_member`` passed with 35 responses through the link ports. ``make
gls`` on the netlist of ``make synth`` of the tree before ECC passed as
well:

.. list-table::
   :header-rows: 1
   :widths: 35 50 15

   * - Check
     - Result on the netlist of the tree before ECC
     - Make target
   * - ``gls_smoke`` seed 331 on the netlist, Verilator
     - pass (491 responses with one domain error and one RETRY at a pool
       cap of 0, 242 grants and releases, a ring post of 3 and a take of 2
       granted at its slot and a ring READ among them)
     - ``make gls``
   * - ``link_member`` seed 411, cluster 2, on the netlist, Verilator
     - pass (35 responses through the link ports)
     - ``make gls``
   * - reset from X, 20 control outputs, Icarus
     - pass, every output known in reset and in all 200 idle cycles
     - ``make gls``

A first run found ``axi_r_o.resp`` and ``axi_r_o.last`` unknown until the
first read beat, because they came straight from the R queue's entries,
which have no reset. ``asu_dma_read`` now holds them at OKAY and 0 while the
queue is empty. The same run found that Icarus 13 returns 1 for
``$isunknown`` of any concatenation, so the macro model tests each signal on
its own.

Coverage
--------

``make coverage`` builds the top testbench and the unit benches with Verilator
line and cover-property coverage (``--coverage-line --coverage-user``), runs
every listed test with its own data file, merges the files with
``verilator_coverage`` and checks the result with ``dv/coverage/report.py``.
The reduced and four-cluster benches run the same RTL as the top bench and are
left to ``make test``, which saves the longest build and tests of the run.
They can still be run with coverage by name (``make coverage BENCH=group``).
Only the RTL files of ``rtl/asu_top.f`` count, and the testbench is built
without coverage points. A source line is covered when every block and branch
that holds it has run, and every branch point (if, else, case item, arm of a
conditional operator) counts once. Both are merged over instances, parameter
sets and benches. The target fails below 90 % of lines or of branches, when a
file with procedural code has no data, when a record of the data file cannot
be read, and when an ``ASU_COVER`` point of the RTL was never hit. Lines that
cannot be reached are listed in ``dv/coverage/exclusions.txt`` with their
reason, and an entry that matches nothing fails the run. A failing test does
not fail this target (``make test`` does), and its data still counts.

On the release 1.0 tree the run gives 99.4 % of lines, 98.8 % of branches and
95 of 95 cover points over every unit. Combined barriers added the cover
points listed under Combined barriers, and ring objects those listed under
Ring checks in the RTL. On the tree before software domains, ``make
coverage`` in ``.ci/run`` gave 99.8 % of lines, 99.7 % of branches and 160 of
160 cover points, with ``asu_tracker`` lowest at 98.8 % of lines and 98.1 %
of branches. The link unit test ``root_abort_owed`` was added for
``AbortReplacesOwed_C``, which the other unit, link and top-level tests left
unhit there.

The tree before ECC had 201 ``ASU_COVER`` points in the files of
``rtl/asu_top.f``. The first whole ``make coverage`` of that tree was made
before ``dom_monitor_cap_lowered`` and ``dom_tracker_two_domains`` were
added, and it failed because ``CapBelowUse_C`` and ``TrackerTwoDomains_C``
were never hit. Those two tests reach both points (``make coverage
BENCH=top``), and the README gives the later runs. ECC renamed the parity
points (``ParityError_C``, ``ParityInDomain_C``, ``ParityKept_C`` and
``ParityWriteAndDone_C`` became ``Uncorrectable_C``,
``UncorrectableInDomain_C``, ``UncorrectableKept_C`` and
``InjectWriteAndDone_C``) and added 20 (see Record protection), so this tree
has 221. One of them, ``PendingFull_C`` of ``asu_dma``, is excluded with its
reason in ``dv/coverage/exclusions.txt``, so ``make coverage`` requires the
other 220 to be hit. The reduced and four-cluster benches are not run with
coverage.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal``, which are listed
with their mode and depth in ``dv/formal/README.rst``. The FIFO is proved
without a bound against a reference queue. The doorbell port's ordering
properties (W only for an open AW, B once per burst in AW order after its
last beat and after the engine answered every doorbell of the burst, R in AR
order with ARLEN + 1 beats and RLAST on the last, one doorbell per applied
beat) are proved to depths 12 to 14. The same properties are concurrent
assertions in the RTL and run in every simulation.

The response arbiter is proved with a 3-deep ALU queue. Its flow properties
(the response holds until taken, nothing leaves that was not taken, idle
exactly when empty, each ALU credit back once, and a response with A ahead of
it leaving within A + 2 cycles) hold without a bound by induction. Its age
order holds to depth 10, and both sets to depth 9 with the shipped 12-deep
queue. The waiter pool is proved with four entries and two objects to depths
12 to 16 (an entry handed out only when free, every released or flushed
request woken exactly once in list order, every wake within four cycles),
and to depth 9 with the shipped 64 entries. The home agent is proved against
a directory home on three lines to depth 13 and on nine lines, where eviction
happens, to depth 11. No two slots hold one line, no ACQUIRE or READ goes out
for a granted line or past its waiting release, a returned word carries every
write-back, and a recall is answered within ten cycles (to depth 19). In
simulation ``ReadBehindRelease_A`` and ``AcquireBehindRelease_A`` check the rule
on the waiting release at the home request port.

The tracker is proved with four entries on two lines, where chains meet, to
depths 14 and 16: atomics and arms of one line issue and retire in arrival
order, every accepted request is held by exactly one entry and issues and
retires once, each line has one chain, and a successor takes over a slot only
on its own line. The issue bound of 31 waiting cycles is proved without a
bound on the issue select at the shipped width of 32, and at four entries in
the whole tracker. The ingress quota is proved without a bound by induction
(no source holds more than QUOTA entries), and a request over the quota is
answered RETRY and nothing else to depth 9. The monitor unit is proved with
four monitors, two overflow slots and a 16-bit filter to depths 12 to 14: no
lost wake, including a notice in the cycle of the arm's compare-read and the
DR-7 clear cycle, every wake once, allocation only of a free entry, and
TIMEOUT exactly at the deadline tick. The object engine is proved with its
waiter pool at two objects, four waiters and 4-bit counts to depths 15 to 20:
grants never exceed the initial count plus the posts, a post past the limit is
refused, waiters are answered in park order and each once, and R-15 and R-16
hold against an atomic model of the objects. Every record written back may
carry a single flipped bit, so every read from the SRAM may be held for a
correction, and each of these proofs also shows that a hold follows only an
operation taken from the SRAM, lasts one cycle and neither loses nor doubles
an operation. With rings of one to three
slots reachable, ``sobj-ring`` shows to depth 17 that a ring record is
written back with its count at or below its size and its head below it, and
that every ring answer and OK wake carries the slot of the atomic model, so
slots go out in grant order, contiguous and none twice. On barrier objects
with link operations, every core operation is answered at most once, and once
a rewrite or a link abort of its object has been taken after it, it is
answered before the engine is idle (to depth 20). The record code's encoder
and decoder are proved without a bound at the full width of 116 data bits:
a codeword decodes clean, one flipped codeword bit is corrected and two are
uncorrectable. The cluster link is proved
without a bound at two table entries and at the shipped 16: the link input
stays ready out of reset, a root releases only what every member and its own
object completed in the current epoch, nothing from another epoch is counted,
and owed messages and operations leave once and in turn. The proofs of
software domains are described under Software domains.

Apart from the response flow, the FIFO, the tracker's issue bound, the ingress
quota, the cluster link, the record code and the domain proofs
``tracker-domain`` and ``ingress-domain``, these proofs are bounded, because
deeper runs did not finish in the time CI allows. ``make formal`` runs one
proof per core at a time, longest first by the times in
``dv/formal/times.txt``.

The top has no proof of its own. The proofs shrink their units with
proof-only sizes (the ``ASU_FORMAL_*`` defines of ``asu_pkg``), and a build of
``asu_top`` with any of them stops at elaboration, and in simulation at time
zero, so those sizes cannot reach a test, synthesis or layout run of the
block.

Not covered yet
---------------

* An APB access whose setup phase is the first cycle after ``rst_ni`` rises,
  which ends at the fourth edge with two wait states, is not run.
  ``reset_first_cycle`` starts its APB read at the third edge.
* A continuation pass that misses its slot for want of segment room is
  reached only by the unit test ``parity_pass_segments``, not by a top-level
  test or a proof. Losing the slot to a core READ after four doorbells in a
  row is reached by both benches (``parity_pass_streak``,
  ``obj_parity_chain_lost``).
