# Yeppoon-ASU

Yeppoon-ASU is a far-atomics and synchronization unit for the cluster home
node of an automotive imaging-radar processor. One instance sits beside each
cluster's directory home and owns the atomics and synchronization of that
home's slice of shared SRAM. Cores send RISC-V AMOs and compare-and-swap to
the home instead of bouncing a hot line between their caches. Credit, flag and
barrier objects are fed by DMA doorbells, blocking takes and barrier arrivals
sleep in a waiter pool, and a core can wait on an address until it is written.

The design is hand-written SystemVerilog for one 533 MHz clock on ASAP7.

```
 core request --> asu_ingress --+--> asu_tracker <--> asu_own <--> home port
                                |       |    ^          ^         (req, rel, rsp)
                                |       v    |          |
                                |     asu_alu ----------+  slot word and write-back
                                |       |  compare result, internal notice
                                |       v
                                |     asu_mon <------------------- home notice
                                |
 AXI4 doorbells -> asu_dma -----+--> asu_sobj <--> asu_wait
 APB4 ----------> asu_csr ------+      (SRAM)
                                         ^
 link in  ----> asu_link <---------------+  release, abort / completion, abort trigger
 link out <----
 asu_ingress, asu_alu, asu_sobj, asu_wait, asu_mon --> asu_resp --> core response
```

## Status

Release 1.0 of the block was signed off with every check of the requirements,
including `make pnr` of every piece and `make gls` (its layout is recorded
below). This tree adds the first feature
after it, barriers combined across clusters: the cluster link ports, the new
unit `asu_link`, held barriers and kept completers in the object engine, and
the link registers. The feature is in the RTL and passes its unit, top-level
and four-cluster tests, its formal proofs, the protocol model, `make synth`
and `make gls`, where a member round passes through the link ports of the
netlist. All ten layout pieces of this tree met every check of `make pnr`
(Layout), `asu_sobj` in its second run. The run time of `.ci/run` is
above the half hour aimed at (Known issues). The same
tree also carries a clean-up
of the 1.0 RTL (FIFO fill outputs in place of repeated counters, one shared
one-hot encoder, whole-word names, one label convention).

## Features

- RISC-V AMOs (SWAP, ADD, XOR, AND, OR, MIN, MAX, MINU, MAXU) on 32 and 64
  bits, 32-bit CAS in one beat and 64-bit CAS in two beats, executed at the
  home in arrival order per line.
- 32 requests in flight in per-line chains, with slot inheritance so that a
  hot counter retires one operation every two cycles.
- A home agent that holds up to 8 lines exclusively and stores one 8-byte
  word of each, with recall, stale-recall and word-switch handling that was
  model-checked with rumur before it was trusted.
- A shared two-stage 64-bit ALU with same-word forwarding.
- 256 credit, flag and barrier objects in one SRAM macro with parity, one
  operation every two cycles with a bypass for back-to-back operations on one
  object, thresholds with an interrupt, and configuration through APB.
- A 64-entry waiter pool with first-in, first-out lists per object. Blocking
  takes, flag waits and barrier arrivals park there and are answered by their
  wake. A full pool answers RETRY.
- An AXI4 doorbell port with 64-bit data and 4-bit IDs, INCR and FIXED bursts
  of up to 256 beats and several bursts outstanding. Each write is answered
  after all its beats are applied, with SLVERR when one failed.
- Wait on address: 32 exact monitors, one overflow slot per source behind a
  1,024-bit hashed filter, and 8-bit timeouts on a shared tick.
- Per-source quota with RETRY, decode and object errors with an error log and
  an interrupt, and responses in the order they became ready.
- Barriers combined across up to four clusters: objects 0 to 15 can join a
  barrier group over the cluster link. Each cluster counts its own cores and
  doorbells, sends one ARRIVE to the root cluster, and wakes its arrivals on
  the root's RELEASE. Generations, 4-bit epochs and an ABORT message keep a
  group safe through fast members, reconfiguration and parity errors.
- A C register header in `sw/asu_regs.h`.

The ports, opcodes, registers and ordering rules are specified in
`doc/interface.rst`. The design is explained in `doc/architecture.rst`, the
plan's review in `doc/design_review.rst` and the tests in
`doc/verification.rst`.

## Using it

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, ccache (Debian package, optional, installed by CI) for the bench
compiles, rumur (Debian package, installed by `make model` when missing), Icarus
Verilog 13 for the gate-level reset check and the OpenROAD flow in
`$FLOW_HOME` for synthesis and layout.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, waivers in `lint/` |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of `dv/formal/` |
| `make test` | builds every testbench and runs every test of `dv/tb/tests.list`, `dv/reduced/tests.list` (the top testbench on the reduced build), `dv/group/tests.list` (four instances on one link fabric) and `dv/unit/*/tests.list` |
| `make coverage` | runs every test of the top testbench and the unit benches with line and cover-point coverage and checks the figures (`BENCH=` names other benches) |
| `make mutants` | runs the mutant table of `dv/mutants/` |
| `make synth` | ASAP7 synthesis, area per unit and setup slack at 533 MHz (`SYNTH_BUILD=reduced` for the reduced build) |
| `make budgets` | writes the port budgets of the layout pieces, `syn/budgets.tcl`, from the netlist of `make synth` |
| `make pnr` | lays out every unit as a piece of its own, in turn, and checks each (`UNIT=<piece>` for one, `make pnr-report UNIT=<piece>` to check a finished run again) |
| `make gls` | runs `gls_smoke` and `link_member` on the netlist of `make synth` in Verilator and checks in Icarus that every control output is known after a reset from X |
| `make model` | rumur runs the two home-port protocol models and the cluster link model |

CI runs `bash .ci/run`, which installs what is missing and runs `make lint
elab formal test coverage mutants`. `make test` and `make mutants` compile
the benches through ccache when it is installed, with the cache in
`build/ccache`, so a mutant build compiles only the C++ files that its fault
changed. `make test BENCH=top TEST=amo_random` runs one bench or test. The four-cluster bench is `dv/group` (`BENCH=group`).

`make test` and `make coverage` build the top-level benches first and run the
tests of every built bench longest first, by the seconds in
`dv/test_times.txt`, which `make test SAVE_TIMES=1` writes from its own run.
A build starts only while the compile memory of the builds running stays
within 20 GB (see Running the tests in `doc/verification.rst`).

The RTL file list is `rtl/asu_top.f`. The RAM wrapper instantiates the ASAP7
macro `fakeram_256x128`, whose simulation model is in `dv/models/`. The define
`ASU_REDUCED` selects the reduced build of 64 objects and 8 monitors, which
keeps the same macro.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| hot counter, eight cores on one 64-bit counter, 10,000 AMOADDs | at most 2 cycles per retire | 2.000 | `make test` (perf_hot_counter) |
| atomics to distinct lines, 24-cycle home | at most 4 cycles per operation | 3.875 | `make test` (perf_distinct_lines) |
| wake latency, accepted core post to the parked take's response | at most 10 cycles | 6 | `make test` (obj_wake_latency) |
| wake latency, accepted doorbell beat to the parked take's response | at most 10 cycles | 7 | `make test` (dma_wake_latency) |
| wake latency, accepted write notice to the arm's response | at most 10 cycles | 6, exact monitor and overflow slot | `make test` (mon_wake_latency) |
| later wakes of one event | none set | 1 per cycle for a released list, 1 per 2 cycles for takes freed by one post | `make test` (obj_wake_latency) |
| combined barrier at a member, accepted RELEASE to the first woken arrival's response | at most 10 cycles | 8 | `make test` (link_budgets) |
| combined barrier at the root, last ARRIVE accepted to the first RELEASE valid | at most 4 cycles | 2 | `make test` (link_budgets) |
| combined barrier, completing arrival to ARRIVE valid | at most 4 cycles from the object engine's operation | 5 from the accepted core request or doorbell beat, 2 from the engine's completion report in the link unit bench | `make test` (link_budgets, link/budgets) |
| standard-cell area, full instance | at most 40,000 um2 plus the macro | 19,789 um2 and one fakeram_256x128 (1,376 um2) | `make synth` |
| cells, full instance | none set | 146,498 | `make synth` |
| cells, reduced build (64 objects, 8 monitors) | none set | 134,598, 18,072 um2 | `make synth SYNTH_BUILD=reduced` |
| worst setup slack at 533 MHz, slow corner, after synthesis | 0 ps or more | +362 ps full, +178 ps reduced | `make synth` |
| layout of every piece at 533 MHz, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack | all 10 pieces met every check (Layout), `asu_sobj` in its second run | `make pnr` |
| gate-level simulation of the full instance's netlist | one top-level test passes, every control output known after reset from X | `gls_smoke` and `link_member` pass, all 20 control outputs known | `make gls` |

The latencies are counted as for the 1.0 wake figures, from the cycle of the
accepting handshake to the cycle before the response is seen valid. The
synthesis figures are before placement, with ideal clocks and an unbuffered
reset tree. The units keep their hierarchy in synthesis.

Standard cells per unit, full instance (`make synth`):

| Unit | Cells | Area (um2) |
|---|---|---|
| asu_tracker | 33,297 | 4,707 |
| asu_mon | 28,812 | 3,962 |
| asu_wait | 26,681 | 3,453 |
| asu_own | 15,415 | 2,070 |
| asu_resp | 9,164 | 1,295 |
| asu_sobj | 8,632 | 1,175 |
| asu_link | 7,495 | 866 |
| asu_csr | 5,150 | 689 |
| asu_alu | 4,639 | 568 |
| asu_ingress | 3,810 | 514 |
| asu_dma | 3,395 | 490 |

### Tests and sign-off checks

The tests, proofs, coverage, mutants, lint and elaboration below passed in one
`.ci/run` on a clean clone of this tree with an empty HOME, in 2,508 s on
eight cores (lint 58 s, elab 23 s, formal 578 s, test 598 s, coverage 574 s,
mutants 677 s). The test step ran on an otherwise idle machine. The global
route of the second `asu_sobj` layout (Layout) ran beside the formal step, and
its detailed route beside the coverage and mutant steps, so those three steps
took longer than they would alone. In that run `make coverage` ran the 330
tests and 1 known issue of the top testbench and the unit benches.

| Check | Result | Make target |
|---|---|---|
| unit and top-level tests (top bench 149 runs on the full build and 36 on the reduced build, four-cluster bench 14, unit benches of tracker 33, home agent 23, ALU 8, responses 5, ingress 13, registers 25, object engine 50 and cluster link 25) | 380 pass and 1 known issue (below) | `make test` |
| formal proofs | 51 of 51 pass, depths in `dv/formal/README.rst` | `make formal` |
| mutants, one-line faults in the table of `dv/mutants/` | 42 rows, none surviving and none waived: 38 killed, and M04, M26, M38 and M42 proved equivalent by eqy | `make mutants` |
| line and branch coverage, every `ASU_COVER` point | at least 90 % in every file: 99.8 % of lines, 99.7 % of branches, 146 of 146 cover points, and one cover point excluded with its reason in `dv/coverage/exclusions.txt`. `make coverage` runs the top testbench and the unit benches. Data of the four-cluster bench from an earlier run on the same RTL, merged in, left the report the same. The reduced bench was not run with coverage | `make coverage` |
| lint and elaboration, full and reduced build | clean | `make lint`, `make elab` |
| protocol models | no error: home_msg 1,817,532 states, home_pipe 133,267 states, link 4,549,714 states | `make model` |
| gate-level simulation of the full instance's netlist | `gls_smoke` and `link_member` pass, every one of the 20 control outputs known after reset from X (Layout) | `make gls` |

### Layout

The full instance has 146,498 cells after `make synth`, and the reduced build
134,598. Both are far above the 40,000 cells up to which the specification has
`make pnr` take a whole instance, and above what the flow routes here in a few
hours. So `make pnr` lays the block out unit by unit, at the shipped sizes of
the full build, from the one `syn/config.mk` and the one
`syn/constraints.sdc`. `asu_sobj` carries its waiter pool and the macro. The
port budgets (`syn/budgets.tcl`, written by `make budgets` from the netlist of
`make synth`) give every signal between two units a boundary time that both
units meet, so the assembled block fits the period when every piece does.
`doc/architecture.rst` (Layout) gives the rule. Each row is one
`make pnr UNIT=<piece>` on this tree, with the sign-off figures that
`syn/pnr_report.py` reads from the routed piece, timed against this tree's SDC
and budget file.

| Piece | Cells | Area (um2) | Utilization | Nets routed / unrouted | Router DRC | WC setup WNS / TNS (ps) | WC hold WNS / TNS (ps) | BC setup WNS / TNS (ps) | BC hold WNS / TNS (ps) | Flow (min) | Checks |
|---|---|---|---|---|---|---|---|---|---|---|---|
| asu_tracker | 33,017 | 4,852 | 52 % | 33,068 / 0 | 0 | +15.1 / 0.0 | +42.2 / 0.0 | +87.0 / 0.0 | +22.8 / 0.0 | 135 | met |
| asu_mon | 29,637 | 4,106 | 52 % | 29,560 / 0 | 0 | +95.9 / 0.0 | +52.4 / 0.0 | +218.3 / 0.0 | +19.6 / 0.0 | 111 | met |
| asu_sobj | 30,088 | 4,362 | 52 % | 30,255 / 0 | 0 | +27.1 / 0.0 | +61.3 / 0.0 | +121.1 / 0.0 | +17.3 / 0.0 | 68 | met |
| asu_own | 16,096 | 2,195 | 51 % | 16,230 / 0 | 0 | +49.1 / 0.0 | +45.1 / 0.0 | +163.1 / 0.0 | +20.9 / 0.0 | 109 | met |
| asu_resp | 9,354 | 1,359 | 53 % | 9,658 / 0 | 0 | +72.2 / 0.0 | +44.2 / 0.0 | +160.4 / 0.0 | +19.7 / 0.0 | 35 | met |
| asu_csr | 6,306 | 783 | 57 % | 6,744 / 0 | 0 | +17.9 / 0.0 | +43.6 / 0.0 | +110.9 / 0.0 | +17.9 / 0.0 | 40 | met |
| asu_alu | 5,399 | 629 | 58 % | 6,087 / 0 | 0 | +59.0 / 0.0 | +30.4 / 0.0 | +117.1 / 0.0 | +16.6 / 0.0 | 39 | met |
| asu_ingress | 4,232 | 540 | 56 % | 4,469 / 0 | 0 | +102.5 / 0.0 | +37.1 / 0.0 | +191.9 / 0.0 | +18.8 / 0.0 | 31 | met |
| asu_dma | 3,796 | 524 | 54 % | 4,021 / 0 | 0 | +109.2 / 0.0 | +33.0 / 0.0 | +199.9 / 0.0 | +18.6 / 0.0 | 23 | met |
| asu_link | 7,886 | 894 | 52 % | 7,934 / 0 | 0 | +24.2 / 0.0 | +41.1 / 0.0 | +133.5 / 0.0 | +20.1 / 0.0 | 50 | met |

The first `asu_sobj` run (71 min) missed hold at BC by 0.6 ps (TNS -1.0 ps) on
two write-data pins of the macro, whose hold time is 50 ps, where the repair
had left 20 ps on its wire estimate. The second run, in the row above, took
the first run's clock tree and ran global routing, with the repair at the 40
ps hold margin that `syn/config.mk` now gives `asu_sobj`, detailed routing and
the rest of the flow. Its flow time, 68 min, counts only those steps and not
two stops while `.ci/run` had the machine. A whole `make pnr UNIT=sobj` would
also repair the clock tree stage with 40 ps, and has not been run. The
`asu_ingress` flow was ended by the
kernel's out-of-memory killer in detailed routing and started again from its
global route. Its flow time is the sum of both starts. The flow times were
taken with two or three pieces and simulations side by side on eight cores.
The ASAP7 slow corner is WC and the fast one BC. Cells and area count
standard cells without fill and tap cells. `asu_alu` changed only in an
assertion, but it was laid out again because the routed result of Release 1.0
was not kept for `make pnr-report`.

`make gls` on this tree's netlist passed `gls_smoke` (488 responses, 237
grants and releases, one arm woken by a notice) and `link_member` with
cluster id 2 (35 responses, eight ARRIVEs sent and eight RELEASEs taken
through the link ports), and all 20 control outputs of the netlist were known
in reset and for 200 idle cycles after it.

### Layout of Release 1.0

The layout below was made on the Release 1.0 tree and is kept as that
release's record, timed against the SDC and budget file of that tree. At
Release 1.0 the full instance had 136,606 cells and the reduced build 126,542
after `make synth`.

| Piece | Cells | Area (um2) | Utilization | Nets routed / unrouted | Router DRC | WC setup WNS / TNS (ps) | WC hold WNS / TNS (ps) | BC setup WNS / TNS (ps) | BC hold WNS / TNS (ps) | Flow (min) | Checks |
|---|---|---|---|---|---|---|---|---|---|---|---|
| asu_tracker | 33,089 | 4,853 | 52 % | 33,151 / 0 | 0 | +12.5 / 0.0 | +46.5 / 0.0 | +93.3 / 0.0 | +25.9 / 0.0 | 97 | met |
| asu_mon | 28,554 | 4,042 | 52 % | 28,482 / 0 | 0 | +57.9 / 0.0 | +55.8 / 0.0 | +208.0 / 0.0 | +23.1 / 0.0 | 93 | met |
| asu_sobj | 28,115 | 4,091 | 51 % | 28,262 / 0 | 0 | +122.3 / 0.0 | +30.5 / 0.0 | +215.9 / 0.0 | +20.2 / 0.0 | 63 | met |
| asu_own | 15,966 | 2,200 | 52 % | 16,096 / 0 | 0 | +42.0 / 0.0 | +33.6 / 0.0 | +139.6 / 0.0 | +20.5 / 0.0 | 51 | met |
| asu_resp | 9,038 | 1,340 | 53 % | 9,343 / 0 | 0 | +63.1 / 0.0 | +47.8 / 0.0 | +150.8 / 0.0 | +21.6 / 0.0 | 21 | met |
| asu_csr | 5,627 | 714 | 57 % | 5,925 / 0 | 0 | +24.3 / 0.0 | +41.0 / 0.0 | +111.0 / 0.0 | +18.3 / 0.0 | 17 | met |
| asu_alu | 5,413 | 628 | 58 % | 6,101 / 0 | 0 | +33.3 / 0.0 | +33.9 / 0.0 | +116.8 / 0.0 | +18.8 / 0.0 | 13 | met |
| asu_ingress | 4,237 | 539 | 56 % | 4,474 / 0 | 0 | +88.2 / 0.0 | +34.4 / 0.0 | +204.0 / 0.0 | +18.2 / 0.0 | 8 | met |
| asu_dma | 3,802 | 528 | 54 % | 4,024 / 0 | 0 | +73.1 / 0.0 | +40.2 / 0.0 | +219.0 / 0.0 | +19.8 / 0.0 | 10 | met |

At Release 1.0, `make gls` passed `gls_smoke` on the full instance's netlist
(488 responses, 233 grants and releases, one arm woken by a notice), and all
18 control outputs of that netlist were known in reset and for 200 idle
cycles after it.

For Release 1.0, `make synth`, `make gls` and `make pnr` ran on trees whose
RTL differed from the release tree only in comments and simulation-only
checks. The layout of `asu_mon` ran from an earlier tree and budget file with
the same synthesized netlist, and its routed layout met the release's budgets
in the row above. The flow times were taken with two to four pieces side by side on
eight cores. The ASAP7 slow corner is WC and the fast one BC. Cells and area
count standard cells without fill and tap cells.

The flow repairs timing on its estimate of the wires after global routing,
and the extracted wires of the routed piece differ by a few ps. The first
`asu_csr` run missed hold by 7.7 ps on reset removal checks for that reason,
so `syn/config.mk` now asks the repair for 20 ps of hold margin and 15 ps of
setup margin. The first `asu_tracker` run missed setup on `alloc_ready_o`,
which the RTL now takes from registers. A second run of the tracker stopped
after global routing had shown 134 ps of negative slack at `issue_o` bits that
the budget file had wrongly treated as constants: the ALU ignores them, and
`syn/budget.tcl` took a signal with no timed load for a tie. It now gives such
a signal half the period, and the budgets were generated again.

## Known issues

- The doorbell port's cover point `PendingFull_C` (four doorbells at the
  object engine at once) is excluded from coverage. Behind the real engine at
  most three can be out, because the engine accepts one operation every two
  cycles and answers a doorbell two cycles later. The saturation test
  `dma_saturate` never reached it, and the formal cover `dma-cover` reaches it
  against a free engine.
- Most formal proofs are bounded (depths in `dv/formal/README.rst`), and most
  run at small sizes under proof-only defines: the tracker with 4 entries,
  the monitor unit with 4 monitors and 2 overflow slots, the object engine
  with 2 objects and 4 waiters, the waiter pool with 4 entries and the
  response order with a 3-deep ALU queue. The tracker's issue bound is proved
  unbounded at the shipped width only on its select.
- The tracker test `hot_lines_fair` fails and is listed as a known issue
  (xfail). It asks that four hot lines each issue within 8 cycles of being
  ready. The round robin over entries gives up to 10 there, and the
  specification states a bound of 31 cycles of waiting, which the formal
  proof `tracker-select` shows.
- While the tracker's eight operand places are taken (eight 64-bit CAS or
  arms in flight), every request waits at the port, also one that needs no
  place. This keeps the tracker's ready off the request decode, for timing.
- The bench cannot see whether an arm sits in an exact monitor or an
  overflow slot, so random traffic accepts a wake by another line of the
  same hash for every arm. Only `mon_hash_collision` checks that an exact
  monitor ignores a colliding line.
- The full instance has 146,498 cells after synthesis, more than twice the
  plan's estimate of about 60,000. The tracker, the monitor unit and the
  waiter pool are the largest units. The area is still below half of the
  target.
- Our simulation model of `fakeram_256x128` returns X as read data after a
  write cycle, which is stricter than the macro promises.
- A post whose follow-up pass loses its slot for want of segment room is
  reached only by the object engine's unit bench (`parity_pass_segments`).
  The `asu_sobj` proofs keep PARITY_INJECT off, and without it such a pass
  finds nothing to do, so the proofs cannot see a lost pass.
- That the AXI readies stay low until the object sweep has ended is checked
  by `dma_reset_mid_burst` and one assertion in `asu_dma`, not in every test.
- Two counts are kept beside what they repeat, for timing, each with its
  reason beside it and an assertion that they agree: `used_q` in
  `asu_dma_read` (R queue plus reads in flight) and `queue_count_q` in
  `asu_own_release` (its valid bits).
- `.ci/run` takes longer than the half hour aimed at. Its one run on this
  tree took 2,508 s, with a layout run beside its formal, coverage and mutant
  steps (Tests and sign-off checks). The test step alone took 598 s on an
  idle machine, most of it the build of the four-cluster bench (304 s) and
  its `frame` test, which runs over 1,000 generations. CI of the previous
  tree took 2,162 s. This tree leaves the reduced and four-cluster benches
  out of `make coverage`, runs the tests and proofs longest first and builds
  the link unit bench in about a minute instead of ten, but a whole run of it
  on an idle machine has not been timed.
- The four-cluster bench carries atomics and monitor arms in `mixed` only,
  without caching-core stores on its atomic lines, full monitors, quota
  pressure or a reset under that traffic, which are tested on one instance.
  Only the four ASUs send link messages there, so it reaches few of the drop
  reasons. Those are tested on one instance with a scripted peer group
  (`link_drops`, `link_epoch`).
- `sobj-kept` checks that an answer comes at most once and before idle, not
  its value.
- A LINK_CFG write with partial byte strobes keeps the other bytes as they
  were in its setup cycle. An abort that lands between setup and access is
  then undone, and its owed ABORTs are cleared. Software writes the whole
  register, with ENABLE = 0 first, as the specification's sequence does.
- `rtl/asu_csr.sv` has about 680 lines of logic with the link registers,
  past the guide of about 600 for a split.
- Some crossings are made very likely by a test but cannot be confirmed by
  the bench, and some unit tests have run on one build only. These are listed
  under "Not covered" in `doc/verification.rst`: the internal crossings of the
  protocol-model cases, the same-cycle monitor allocation and filter clear of
  DR-7, and `parity_pass_streak` and `parity_pass_segments`, which have not
  run on the reduced build.
