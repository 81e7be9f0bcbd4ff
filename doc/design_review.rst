Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported only faults they could show. Rows R-13 to R-16 are cases added to
the plan after that review. Each row gives the failing case, its severity, the fix that
went into the plan or the specification, and the test or run that covers
it. The last column says whether that test or run exists and passes today
(``make test`` or ``make model``).

Severity: critical means memory corruption, a lost wake or a hang. High means
a wrong result or a missed target in a normal case. Medium means a timing or
area risk. Recorded means a reading of the requirements rather than a fault.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 27 20 10

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-1
     - A core holds line L writable. A core arms on L, the ASU reads it
       through READ and arms. The core stores in its own cache, no notice is
       raised and the arm is never woken.
     - critical
     - Before answering READ the home downgrades any writable copy to shared,
       so the next store needs a grant and raises a notice.
     - ``make model`` (home_msg, no lost wake); top test
       ``mon_dr1_dirty_copy``
     - passes
   * - DR-2
     - The home grants L and recalls it at once. Blocking issue before the
       head runs deadlocks, and answering at once livelocks.
     - critical
     - Each GRANT lets the operation that asked for it complete before the
       recall is honoured. Its response place is reserved before ACQUIRE.
     - ``make model`` (both models); top test ``dr2_recall_after_grant``;
       own unit test ``dr2_recall``
     - passes
   * - DR-3
     - The ASU evicts L while the home recalls it. The ASU acquires L again
       and the stale recall waits on the acquiring slot for a grant the home
       holds back.
     - critical
     - GRANT, READ_DATA and RECALL share one ordered channel. A recall for an
       absent or acquiring line is stale and answered at once without data.
     - ``make model`` (home_msg, both crossing orders); top test
       ``dr3_release_crossing``; own unit tests ``dr3_early``, ``dr3_late``
     - passes
   * - DR-4
     - Two takes park on a credit object. A post of one pops the first, and
       the walker follows its next pointer and wakes the second as well.
     - critical
     - Segments carry head and tail pointers, and a single pop is a segment
       of one entry.
     - top test ``obj_dr4_single_pop``; object engine unit test
       ``single_pop``
     - passes
   * - DR-5
     - An AMO on word 0 issues, then an AMO on word 1 of the same line
       releases the line with the old word 0, and the first result is lost.
     - high
     - A word switch waits until nothing is in flight on the slot, then
       releases the written-back word.
     - ``make model`` (home_pipe); top test ``words_per_line``; own unit test
       ``word_switch``
     - passes
   * - DR-6
     - The ASU holds word 0 of L. An arm on word 3 is compared with word 0.
     - high
     - Compare-read only when the slot holds the arm's word, otherwise release
       the line and READ through the home.
     - ``make model`` (home_msg); top test ``mon_dr6_other_word``
     - passes
   * - DR-7
     - A notice clears filter bit b while another source allocates an
       overflow slot with hash b in the same cycle. Its bit ends clear and its
       next notice wakes nothing.
     - critical
     - The wake takes every slot whose hash is b at the time of the wake, and
       an allocation in the cycle of the clear sets the bit again.
     - top tests ``mon_dr7_clear_cycle``, ``mon_hash_collision`` and
       ``mon_overflow``, and an assertion in ``asu_mon`` that every live
       overflow slot has its filter bit set
     - passes. ``mon_dr7_clear_cycle`` reaches the clear cycle with two
       overflow arms on one line, and ``mon_hash_collision`` with arms on
       different lines of one hash.
   * - DR-8
     - A take above the limit parks at the head for ever and fills the pool.
       A barrier with limit zero never releases.
     - high
     - A take of zero or above the limit is ERROR. A credit or barrier limit
       of zero is refused at configuration.
     - top tests ``obj_dr8_amount`` and ``obj_errors``; object engine unit
       test ``take_amount``
     - passes
   * - DR-9
     - The next head's slot lookup is registered before issue, so a chain
       issues every third cycle.
     - high
     - The successor inherits the slot index and is chosen in its
       predecessor's issue cycle.
     - top test ``perf_hot_counter`` (eight cores, one counter, 10,000
       operations); tracker unit test ``hot_line``
     - passes, 2.000 cycles per retire
   * - DR-10
     - The object compute stage holds the bypass, a 64-to-1 amount mux, an
       add and the pop gating, about 2.1 ns.
     - medium
     - The head waiter's amount and next pointer are read in the registered
       read stage.
     - ``make synth`` timing of the object engine
     - passes. The first full run missed by 100 ps on the bypass select and
       the head lookup in the registered read stage. The bypass select is now
       a flop set at the grant, and the lookup is done for both candidate
       heads. The worst path is now outside the engine.
   * - DR-11
     - A barrier that releases seven cores wakes the last one at about cycle
       13.
     - recorded
     - The 10-cycle figure applies to the first waiter of an event with the
       unit otherwise idle. Later waiters follow at one per cycle.
     - top tests ``obj_wake_latency`` and ``dma_wake_latency``
     - passes. First waiter 6 cycles from a core post, 7 from a doorbell
       beat, later waiters of a barrier at one per cycle, takes freed by one
       post at one per two cycles.
   * - DR-12
     - The reduced pnr instance is still over 40,000 cells and the platform
       has no 64-deep 128-bit macro.
     - recorded
     - The reduced build keeps fakeram_256x128 with its top address bits
       tied. Because it still has 126,542 cells at Release 1.0 and 144,879
       in this tree (``make synth SYNTH_BUILD=reduced``), ``make pnr`` lays
       out the full build unit by unit instead, with port budgets derived
       from synthesis, and the README states each piece's cells and run
       time.
     - ``make synth`` of both builds; ``make pnr`` of every piece;
       ``make gls`` on the full netlist
     - passed at Release 1.0, where ``make pnr`` met every check on all nine
       pieces at both corners and ``make gls`` passed ``gls_smoke`` and the
       reset check on the full netlist. ``make synth`` runs both builds of
       this tree. With this tree's budgets and the hold budget at the
       outputs of ``asu_top``, ``make pnr`` met every check on all ten
       pieces at both corners. ``make gls`` passed on
       this tree's netlist: ``gls_smoke`` with a corrected and an
       uncorrectable error, ``link_member`` and the reset check with all 20
       control outputs known.
   * - R-13
     - Object records survive reset while the waiter pool is cleared. A
       stale record pops a pool entry that now belongs to another object.
     - critical
     - After reset the engine writes every record as off with an empty list.
       Core object operations get RETRY, the doorbell port waits and OBJ_CMD
       waits until the sweep ends (STATUS.INIT_BUSY).
     - top tests ``obj_reset_sweep`` and ``obj_first_cycle`` with random
       initial RAM contents; object engine unit test ``reset_sweep``
     - passes
   * - R-14
     - Fixed doorbell priority keeps core and APB operations off the object
       engine while DMA channels retry failing posts, so nothing frees the
       ring and the shared request channel stalls.
     - high
     - At most four doorbell or continuation operations in a row while a core
       or APB operation waits, then one of those, alternating.
     - top test ``dma_core_progress``; object engine unit test
       ``doorbell_starvation``
     - passes
   * - R-15
     - A second post slips between a post and its continuation pass, sees a
       bypassed count and is refused at the limit, so credits are lost.
     - high
     - A post and all its continuations are one operation for the object.
       Other operations on that object wait until the last continuation.
     - top tests ``obj_back_to_back_posts`` and ``dma_doorbell_wakes``;
       object engine unit test ``post_continuation``
     - passes
   * - R-16
     - Whether a new take may pass a parked waiter is not stated. If it may,
       a large take at the head starves.
     - high
     - When waiters are parked, a new TAKE parks at the tail and a TRY_TAKE
       answers FAIL, whatever the count. Written into the interface
       specification and the reference model.
     - top test ``obj_fifo_no_pass``; object engine unit test
       ``fifo_no_pass``
     - passes

Combined barriers
-----------------

The plan of barriers combined across clusters, the first feature after
Release 1.0, was reviewed before its design began, against the requirements
and the plan. Its rows follow the numbering of the plan's review.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 27 20 10

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-13
     - Root 0, members {0, 2}. Two DMA channels meet cluster 2's limit of 2
       and ring again for the next frame before the release. The second
       would reach the limit while held, gets SLVERR and is dropped, so the
       next frame never completes and cluster 0 hangs.
     - critical
     - A held count may reach the limit. The RELEASE operation then clears
       it, stays held and reports the new generation complete at once. Only
       an arrival past that is refused.
     - ``make model`` (link, held count at the limit); top test
       ``link_doorbell_member``; group test ``doorbell_only_member``; object
       engine unit test ``combined_doorbell_frames``
     - passes
   * - DR-14
     - Cluster 1's ARRIVE(3, generation 0) waits in the fabric while
       software reconfigures barrier 3. It is then counted by the fresh
       entry, and cluster 0 is released before any participant of cluster 1
       arrived.
     - critical
     - Every entry has a 4-bit epoch written with it, every message carries
       the sender's epoch, and a receiver drops and logs a message with
       another epoch.
     - ``make model`` (link, epoch check); top test ``link_epoch``; group
       test ``old_epoch``
     - passes
   * - DR-15
     - Cluster 1's object is reconfigured with cores parked, which resets
       its generation. Cluster 1's next ARRIVE is dropped by the root for its
       generation, and the eight cores parked in cluster 0 are never
       answered.
     - high
     - An ABORT message. A parity error or OBJ_CMD WRITE on an object whose
       entry is enabled disables the entry and aborts the barrier through the
       root, which turns every member's object off and answers every parked
       arrival with ERROR.
     - ``make model`` (link, every parked arrival answered after an abort);
       top tests ``link_abort``, ``link_abort_trigger`` and
       ``link_abort_race``; group tests ``abort_cmd_member``,
       ``abort_cmd_root``, ``abort_parity_member`` and
       ``abort_parity_root``
     - passes
   * - DR-16
     - Cluster 1, limit 8. The pool holds seven parked arrivals and 57 takes
       whose credits come only after this barrier. The eighth core would
       complete the local count but gets RETRY, and nothing frees an entry.
     - high
     - The core arrival that completes the local count takes no pool entry.
       Its source and tag are kept per combined object and answered by the
       RELEASE operation, or with ERROR by an abort.
     - top test ``link_pool_full``; group test ``full_pool``; object engine
       unit test ``combined_pool_full``
     - passes
   * - DR-17
     - A RELEASE detaches eight arrivals, the response channel stalls after
       two wakes and OBJ_CMD flushes the object. If detach left them parked,
       six would be answered twice.
     - high
     - None needed. Detach marks every parked entry of the object as waking
       in the same cycle, and a flush takes parked entries only. The
       assertion ``DetachWakesAll_A`` checks it.
     - top test ``link_walk_reconfigure``; group test ``walk_reconfigure``;
       object engine unit test ``combined_walk_flush``
     - passes

Ring objects
------------

The plan of ring objects, the second feature after Release 1.0, was reviewed
before its design began, against the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 27 20 10

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-18
     - Ring of 4, empty. A take of 3 parks, a post of 2 does not cover it,
       and a fresh take of 1 is granted slot 0 past it. As long as one-slot
       takes keep pace with the posts, the take of 3 never runs and slots go
       out of order.
     - high
     - As for credit objects, a take is granted at once only when no waiter
       is parked. Otherwise it parks at the tail, and a try-take answers FAIL
       whenever a waiter is parked.
     - top test ``ring_dr18``; object engine unit test ``ring_fresh_take``
     - passes
   * - DR-19
     - A post of 4 frees four one-slot takes. If each continuation pass
       waited for the compute stage of the pass before it, the takes would be
       answered four cycles apart.
     - recorded
     - None needed. A continuation pass goes into the next read slot, as for
       credit objects, so the freed takes wake one every two cycles.
     - top test ``ring_wake_latency``, which reports the first and the later
       wakes of one post
     - passes
   * - DR-20
     - READ cannot carry count, head, tail and size in 64 bits with the
       positions that the 1.0 modes use.
     - medium
     - READ and doorbell reads keep the 1.0 layout, add the third mode bit
       in ``data[37]`` and a ring's head in ``data[63:48]``. OBJ_CMD READ
       loads count, size, head and tail into registers.
     - top test ``read_layout`` (every mode, core READ and doorbell read)
     - passes
   * - DR-21
     - Ring of 4, head 3 and count 1. Software rewrites the object to raise
       its threshold, head returns to 0, and every later grant runs one slot
       ahead of its data without an error.
     - high
     - OBJ_CMD WRITE takes head from OBJ_RING.HEAD, which OBJ_CMD READ loads,
       and refuses a head that is not below the size. A read and write-back
       keeps the ring's position.
     - top test ``ring_dr21``; register bench tests of OBJ_RING
     - passes


Software domains
----------------

The plan of software domains, the third feature after Release 1.0, was
reviewed before its design began, against the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 27 20 10

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-22
     - An aggressor keeps several 256-beat doorbell read bursts on its own
       object outstanding, so a doorbell operation waits at every read slot
       of the object engine, and the plan gave doorbells priority. The
       engine already serves a waiting core or APB operation after four
       doorbell or continuation grants, but nothing stated that bound.
     - high
     - The specification states the bound in grants and cycles (Sync
       objects), and assertions in the engine's arbiter and checker enforce
       it.
     - top tests ``dom_dr22_flood``, ``dom_dr22_long_bursts`` and
       ``dom_partition``; object engine unit test ``domain_flood``
     - all pass. ``dom_dr22_long_bursts`` keeps 256-beat doorbell reads of
       another domain outstanding beside core operations and OBJ_CMD READs
       and checks the waits against the bound.
   * - DR-23
     - Pool caps 40 and 24. Domain 1 has 40 takes parked on an object that
       OBJ_CMD moves, and their ERROR wakes drain behind a held response
       channel. If the charges returned at the flush, domain 1 could park 24
       more and domain 2 would get RETRY at 0 of 24.
     - high
     - A pool charge returns when its entry is free, and a monitor charge
       when the monitor is free, so use equals occupancy and at most one
       charge per unit returns in a cycle. The specification gives the pool
       cap a barrier needs.
     - top test ``dom_dr23_flush``; object engine unit test
       ``domain_pool_drain``; proof ``wait-domain``
     - passes
   * - DR-24
     - The reset caps give domain 0 all 32 tracker entries. With sixteen
       sources at quota 4 and the response channel held the tracker fills,
       and a cap reached would answer RETRY where 1.0 stalled.
     - high
     - A tracker cap of 32 or more is no cap, and a full tracker stalls the
       channel as in 1.0.
     - top test ``dom_dr24_tracker_full``; ingress unit test
       ``domain_reset_caps``
     - passes
   * - DR-25
     - Minor findings: a moved object kept its pending bit with the old
       domain, domain errors took the first-error record and could hide a
       victim's parity error, a parity error moved the object to domain 0,
       and four threshold lines shared one enable.
     - medium
     - OBJ_CMD WRITE that moves an object clears its pending bit. Domain
       errors count per domain and set IRQ_STATUS.DOMAIN. A parity error
       keeps the domain bits. Each line has its own enable.
     - top tests ``dom_threshold_lines``, ``dom_parity``,
       ``dom_core_errors`` and ``dom_move_parked``; register bench tests
       ``domain_move`` and ``threshold_domains``
     - passes

ECC on the object records
-------------------------

The plan of ECC in place of parity, the fourth feature after Release 1.0,
was reviewed before its design began, against the requirements and the
plan.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 27 20 10

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-26
     - A single-flip injection is armed. A post moves object 7 from count 3
       to 4 and writes, and a take on object 7 reads the SRAM in the cycle
       before and takes the post's record by the bypass. Held and loaded
       from the SRAM correction, the take would decode count 3 and lose the
       post. A pair with an unused bit would also be called uncorrectable on
       the bypass.
     - high
     - The bypassed record is newer and clean, so it is never held, and the
       hold register loads from the SRAM only when the bypass is off. A
       bypassed injection is classified from its mask as the decoder would
       classify the word, unused bits counting for nothing.
     - top tests ``ecc_positions_bypass`` and ``ecc_dr26_bypass``; object
       engine unit test ``ecc_bypass``
     - passes
   * - DR-27
     - Sixteen channels post without a break, so the doorbell port asks at
       every slot, and a scrub that takes a slot only when nobody asks never
       runs. A victim's idle objects are then never scrubbed.
     - high
     - The scrub uses the command port, so it has the OBJ_CMD's place in the
       arbiter's rotation and its bound. An OBJ_CMD waits behind at most one
       scrub.
     - top tests ``ecc_dr27_scrub_flood`` and ``dom_dr22_long_bursts_scrub``;
       register bench test ``scrub_port``
     - passes
   * - DR-28
     - Software configures 20 objects and enables the scrub. A scrub made as
       a READ would log ERROR on each of the 236 off objects, take the
       first-error record and raise ERR_COUNT on every pass.
     - medium
     - The scrub makes no mode, limit or domain check and reports only its
       ECC outcome.
     - top test ``ecc_dr28_scrub_off``; object engine unit test ``ecc_scrub``
     - passes
   * - DR-29
     - A member keeps core B as its completer and has sent ARRIVE. A double
       error is found before the RELEASE, the object goes off and the root's
       ABORT is ignored because the entry is already disabled, so B would
       hang.
     - checked
     - The uncorrectable path is the parity path, which answers the kept
       completer with ERROR in the same operation. No change.
     - top test ``ecc_dr29_kept_completer``; object engine unit tests
       ``combined_reconfigure`` (a RELEASE that meets an uncorrectable record
       with a completer kept) and ``ecc_scrub``
     - passes
   * - DR-30
     - Object 5 of domain 1 has two flipped bits, one a domain bit. It goes
       off in domain 0, and domain 1 then gets domain errors instead of
       ERROR for an off object. The bypass kept domain 1, so the two paths
       disagreed.
     - low
     - The stored domain bits are kept as they are, flipped bits included,
       and the bypass applies the injection mask to them. The manager
       reassigns an object after an uncorrectable error.
     - top tests ``ecc_double_errors`` and ``ecc_dr30_domain_bits``; object
       engine unit tests ``ecc_bypass`` and ``ecc_sram_double``
     - passes
   * - DR-31
     - The area estimate left out the scrub state, the injection fields, the
       last object and the status bits.
     - low
     - About 200 flops and 3,000 cells, and the hold register keeps only the
       116 data bits.
     - ``make synth`` and ``make synth SYNTH_BUILD=reduced``
     - 21,596 um2 and 160,723 cells for the full instance, 1,626 um2 and
       12,115 cells in ``asu_sobj`` (README, Measured results)
