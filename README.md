# Yeppoon-ASU

Yeppoon-ASU is a far-atomics and synchronization unit for the cluster home
node of an automotive imaging-radar processor. One instance sits beside each
cluster's directory home and owns the atomics and synchronization of that
home's slice of shared SRAM. Cores send RISC-V AMOs and compare-and-swap to
the home instead of bouncing a hot line between their caches. Credit, flag and
barrier objects are fed by DMA doorbells, blocking takes and barrier arrivals
sleep in a waiter pool, and a core can wait on an address until it is written.
Ring objects hand out slot indices of DMA ring buffers with their credits.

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
including `make pnr` of every piece and `make gls`. Three features have been
added since. Barriers combined across clusters came first, with the cluster
link ports and the unit `asu_link`, and ring objects second. This tree adds
software domains: sources, AXI IDs and objects belong to one of four domains,
an operation may only touch objects of its own domain, and each domain has
caps on tracker entries, waiter pool entries and exact monitors. It also
registers the link's answer to a LINK_CFG write, so that the register block
takes PREADY and PSLVERR from a flop, and the register block is split into
`asu_csr`, `asu_csr_obj`, `asu_csr_domain` and `asu_csr_link`.

Software domains are specified, built in every unit they touch, and tested by
unit benches, formal proofs and top-level tests (Tests and sign-off checks).
Their closure is not finished. `make synth` was run on the tree before
domains, new mutant rows have not been drawn on the domain changes, and the
layout and gate-level runs of the domain changes have not been made (Known
issues).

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
- 256 credit, flag, barrier and ring objects in one SRAM macro with parity,
  one operation every two cycles with a bypass for back-to-back operations on
  one object, thresholds with an interrupt, and configuration through APB.
- Ring objects of 1 to 65,535 slots: a TAKE of n slots is answered with the
  index of its first slot, posts fill slots at the tail, and slots go out in
  order, each once per lap, also to takes that parked.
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
- Software domains: a manager puts every request source, AXI ID and object
  into one of four domains. Core and doorbell operations on an object of
  another domain fail without changing it and are counted per domain, each
  domain gets RETRY at its own caps on tracker entries, pool entries and
  exact monitors, and each domain has its own threshold interrupt line. At
  the reset values the block behaves as it did before domains existed.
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
| ring objects, eight cores posting and taking on one ring, 10,000 operations | one operation every 2 cycles, as for credit | 2.000 cycles per operation | `make test` (perf_ring_rate) |
| ring wake latency, accepted core post and doorbell beat to the first woken take's response | at most 10 cycles | 6 (core post), 7 (doorbell beat) | `make test` (ring_wake_latency) |
| later takes freed by one post on a ring | none set | 1 per 2 cycles, core and doorbell post | `make test` (ring_wake_latency) |
| combined barrier at a member, accepted RELEASE to the first woken arrival's response | at most 10 cycles | 8 | `make test` (link_budgets) |
| combined barrier at the root, last ARRIVE accepted to the first RELEASE valid | at most 4 cycles | 2 | `make test` (link_budgets) |
| combined barrier, object engine taking the completing arrival at its core or doorbell port to ARRIVE valid | at most 4 cycles | 3 | `make test` (link_budgets) |
| combined barrier, completing core request or doorbell beat accepted at the block's ports to ARRIVE valid | none set | 5 | `make test` (link_budgets) |
| standard-cell area, full instance | at most 40,000 um2 plus the macro | 21,270 um2 and one fakeram_256x128 (1,376 um2) | `make synth` |
| cells, full instance | none set | 158,040 | `make synth` |
| cells, reduced build (64 objects, 8 monitors) | none set | 139,422, 18,694 um2, on the tree before domains and before the registered LINK_CFG answer | `make synth SYNTH_BUILD=reduced` |
| worst setup slack at 533 MHz, slow corner, after synthesis | 0 ps or more | +292 ps full. The reduced build was not synthesized on this tree (+213 ps on the tree before domains) | `make synth` |
| layout of every piece at 533 MHz, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack | not run on this tree's domain changes (Layout, Known issues) | `make pnr`, `make pnr-report` |
| gate-level simulation of the full instance's netlist | one top-level test passes, every control output known after reset from X | not run on this tree. On the tree before domains `gls_smoke` (491 responses, ring post, take and READ included) and `link_member` passed, all 20 control outputs known | `make gls` |
| longest wait of a core operation or OBJ_CMD at the object engine behind a doorbell flood of another domain, beyond an idle engine | 9 cycles alone, 19 with both waiting (specified bound) | 9 alone, 15 (core beside an OBJ_CMD) and 18 (OBJ_CMD beside a core operation) | `make test BENCH=sobj` (domain_flood) |

The latencies are counted as for the 1.0 wake figures, from the cycle of the
accepting handshake to the cycle before the response is seen valid. The
synthesis figures are before placement, with ideal clocks and an unbuffered
reset tree. The units keep their hierarchy in synthesis. The first
`make synth SYNTH_BUILD=reduced` of this tree missed setup by 11.7 ps on the
path that a LINK_CFG write takes from the link table's read port through the
merge of its bytes back into the table. The read port selected its entry
through a chain of compares, and it now selects through an indexed mux, which
left the slack above. The units whose RTL did not change (`asu_own`,
`asu_alu`, `asu_resp`) come out a few hundred cells apart from one synthesis
of a tree to the next. `make synth` of the tree with the registered LINK_CFG
answer but without domains gave 20,398 um2, 151,489 cells and +350 ps, and
`syn/budgets.tcl` was written from that netlist by `make budgets`.

Standard cells per unit, full instance (`make synth`):

| Unit | Cells | Area (um2) |
|---|---|---|
| asu_tracker | 33,763 | 4,755 |
| asu_mon | 29,375 | 4,023 |
| asu_wait | 27,322 | 3,592 |
| asu_own | 15,117 | 2,043 |
| asu_csr | 12,103 | 1,573 |
| asu_sobj | 10,049 | 1,370 |
| asu_resp | 9,125 | 1,290 |
| asu_link | 9,059 | 1,023 |
| asu_alu | 4,409 | 543 |
| asu_ingress | 4,064 | 544 |
| asu_dma | 3,646 | 513 |

### Tests and sign-off checks

On this tree, `make lint` and `make elab` passed in a `.ci/run` on a clean
clone with an empty HOME, but that run shared the machine with layout and
simulation jobs, so many of its 60 proofs ran into the time-out of 600 s
that `make formal` then had, and it had not finished its other steps when this
tree was put together. `make formal` now allows 1,200 s per proof. The new unit tests and proofs of software domains passed when run
bench by bench and proof by proof (`make test BENCH=<unit>`, `sby` by hand).
The tests, proofs, coverage, mutants, lint and elaboration below passed in one
`.ci/run` on a clean clone of the tree before domains with an empty HOME, on
an otherwise idle machine with eight cores, in 1,312 s:

| Step | Seconds |
|---|---|
| `make lint` | 28 |
| `make elab` | 9 |
| `make formal` | 200 |
| `make test` | 431 |
| `make coverage` | 307 |
| `make mutants` | 337 |

In that run `make coverage` ran the 377 tests and 1 known issue of the top
testbench and the unit benches.

| Check | Result | Make target |
|---|---|---|
| unit and top-level tests (top bench 173 runs on the full build and 37 on the reduced build, four-cluster bench 16, unit benches of tracker 33, home agent 23, ALU 8, responses 5, ingress 13, registers 32, object engine 64 and cluster link 27) | 430 pass and 1 known issue (below) | `make test` |
| formal proofs | 53 of 53 pass, depths in `dv/formal/README.rst` | `make formal` |
| mutants, one-line faults in the table of `dv/mutants/` | 53 rows, none surviving and none waived: 49 killed, and M04, M26, M38 and M42 proved equivalent by eqy | `make mutants` |
| line and branch coverage, every `ASU_COVER` point | at least 90 % in every file (the lowest, `asu_tracker`, 98.8 % of lines and 98.1 % of branches): 99.8 % of lines, 99.7 % of branches, 160 of 160 cover points, and one cover point excluded with its reason in `dv/coverage/exclusions.txt`. `make coverage` runs the top testbench and the unit benches. The reduced and four-cluster benches were not run with coverage | `make coverage` |
| lint and elaboration, full and reduced build | clean | `make lint`, `make elab` |
| protocol models | no error: home_msg 1,817,532 states, home_pipe 133,267 states, link 4,549,714 states | `make model` |
| gate-level simulation of the full instance's netlist | `gls_smoke` and `link_member` pass, every one of the 20 control outputs known after reset from X (Layout) | `make gls` |

### Layout

The full instance has 151,340 cells after `make synth`, and the reduced build
139,422. Both are far above the 40,000 cells up to which the specification has
`make pnr` take a whole instance, and above what the flow routes here in a few
hours. So `make pnr` lays the block out unit by unit, at the shipped sizes of
the full build, from the one `syn/config.mk` and the one
`syn/constraints.sdc`. `asu_sobj` carries its waiter pool and the macro. The
port budgets (`syn/budgets.tcl`, written by `make budgets` from the netlist of
`make synth`) give every signal between two units a boundary time that both
units meet, so the assembled block fits the period when every piece does.
`doc/architecture.rst` (Layout) gives the rule.

The rows below are the layout of the ring-object tree, the tree before the
registered LINK_CFG answer and software domains, timed against that tree's
budget file. No piece of this tree has been laid out (Known issues), and the
sentences below about "this tree" speak of the ring-object tree.

Each row below is one `make pnr UNIT=<piece>`, with the sign-off figures that
`make pnr-report` (`syn/pnr_report.py`) reads from the routed piece, timed
against this tree's SDC and budget file. The RTL of `asu_sobj`, `asu_csr` and
`asu_link` changed in this tree, and so did the netlist of `asu_csr` and
`asu_link` after the last change of the LINK_CFG write. Those three were laid
out from the RTL of this tree, `asu_sobj` from scratch. The other pieces have
the RTL of the tree before it. `asu_dma` was laid out on this tree with an
earlier budget file, and `asu_ingress`, `asu_resp` and `asu_alu` from the
tree before it with its budget file, and each was then checked by
`make pnr-report` against this tree's budget file. `asu_own`, laid out in the
same way, missed setup at WC by 41.2 ps against this tree's file on the
feedthrough from `flush_i` to `flush_busy_o`, whose window the new budgets
narrowed to 130 ps, and was laid out again with this tree's budget file,
which is the row below.

| Piece | Cells | Area (um2) | Utilization | Nets routed / unrouted | Router DRC | WC setup WNS / TNS (ps) | WC hold WNS / TNS (ps) | BC setup WNS / TNS (ps) | BC hold WNS / TNS (ps) | Flow (min) | Checks |
|---|---|---|---|---|---|---|---|---|---|---|---|
| asu_sobj | 31,705 | 4,581 | 52 % | 31,845 / 0 | 0 | +51.0 / 0.0 | +80.3 / 0.0 | +135.3 / 0.0 | +42.1 / 0.0 | 20 | met |
| asu_csr | 6,819 | 846 | 57 % | 7,287 / 0 | 0 | -14.1 / -14.1 | +48.0 / 0.0 | +55.8 / 0.0 | +21.3 / 0.0 | 18 | setup missed at WC |
| asu_link | 9,431 | 1,057 | 52 % | 9,490 / 0 | 0 | +1.5 / 0.0 | +43.4 / 0.0 | +113.7 / 0.0 | +19.2 / 0.0 | 25 | met |
| asu_dma | 3,782 | 522 | 54 % | 4,006 / 0 | 0 | +127.1 / 0.0 | +37.9 / 0.0 | +219.6 / 0.0 | +18.9 / 0.0 | 7 | met |
| asu_ingress | 4,232 | 540 | 56 % | 4,469 / 0 | 0 | +102.5 / 0.0 | +37.1 / 0.0 | +191.9 / 0.0 | +18.8 / 0.0 | 6 | met |
| asu_resp | 9,354 | 1,359 | 53 % | 9,658 / 0 | 0 | +62.2 / 0.0 | +44.2 / 0.0 | +150.4 / 0.0 | +19.7 / 0.0 | 24 | met |
| asu_alu | 5,399 | 629 | 58 % | 6,087 / 0 | 0 | +39.0 / 0.0 | +30.4 / 0.0 | +117.1 / 0.0 | +16.6 / 0.0 | 10 | met |
| asu_own | 16,088 | 2,195 | 51 % | 16,219 / 0 | 0 | +25.9 / 0.0 | +43.7 / 0.0 | +80.3 / 0.0 | +19.7 / 0.0 | 32 | met |
| asu_mon | 29,593 | 4,109 | 52 % | 29,517 / 0 | 0 | +103.1 / 0.0 | +30.0 / 0.0 | +194.7 / 0.0 | +21.7 / 0.0 | 30 | met |

`asu_mon`, whose RTL has not changed, was laid out from the tree before this
one with this tree's budget file. `asu_tracker` was not laid out on this tree,
and its routed result of the tree before it is not kept on this machine, so
`make pnr-report` could not check it against this tree's budget file (Known
issues).

`asu_sobj` was laid out twice. The first run, from scratch (82 min, with one
restart of its detailed route from its global route after the kernel's
out-of-memory killer ended it beside other layouts), missed setup at WC by
1.6 ps (TNS -3.3 ps) on an inner path from the compute stage's record
register to the amount registers of the waiter pool, where the extracted
route took about 17 ps off the slack that the repair had left. `syn/config.mk`
now asks the repair of `asu_sobj` for 30 ps of setup margin. The second run,
in the row above, took the first run's clock tree and ran global routing with
that margin, detailed routing and the rest of the flow, so its flow time
counts only those steps. A whole `make pnr UNIT=sobj` from scratch with the
30 ps margin has not been run. Both runs used the budget file of an earlier
synthesis of this tree and were checked against this tree's file.

`asu_csr` misses setup at WC by 14.1 ps on the path from
`link_cfg_write_refused_i` to its PSLVERR register, a few gates inside the
piece, for which the budget file leaves it about 120 ps. This is the second
layout of `asu_csr` on this tree. The first, with the LINK_CFG merge and the
abort wait inside `asu_csr` and the link table's read port in the path, missed
by 93.9 ps, and that path was moved into the link entries in the RTL
(`doc/architecture.rst`, Layout). Both misses are in the known issues.

The ASAP7 slow corner is WC and the fast one BC. Cells and area count
standard cells without fill and tap cells. The flow times were taken with two
to four layouts and the simulations of this work side by side on eight cores.

`make gls` on the netlist of this tree's `make synth` passed `gls_smoke` (491
responses, 242 grants and releases, a ring post of 3, a take of 2 granted at
its slot and a ring READ among them) and `link_member` with cluster id 2 (35
responses through the link ports), and all 20 control outputs of the netlist
were known in reset and for 200 idle cycles after it.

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
- The full instance has 151,340 cells after synthesis, more than twice the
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
- The four-cluster bench carries atomics and monitor arms in `mixed` only,
  without caching-core stores on its atomic lines, full monitors, quota
  pressure or a reset under that traffic, which are tested on one instance.
  Only the four ASUs send link messages there, so it reaches few of the drop
  reasons. Those are tested on one instance with a scripted peer group
  (`link_drops`, `link_epoch`).
- `sobj-kept` checks that an answer comes at most once and before idle, not
  its value.
- `make pnr` of `asu_csr` misses setup at WC by 14.1 ps on the path from
  the link's refusal answer to its PSLVERR register, in its second layout on
  this tree (the first missed by 93.9 ps on the LINK_CFG write path that the
  RTL then moved into the link entries). Every other check is met. The second
  `asu_sobj` layout met every check after resuming from the first run's clock
  tree with a larger setup margin, and a whole run from scratch with that
  margin has not been done.
- The port budget rule (`syn/budget.tcl`) reserves nothing for the input and
  output buffers that the flow places at the ports of a piece, so a piece
  that closes a path a few gates after an input, or passes a signal through a
  few gates, gets a window that layout can miss. This caused the `asu_csr`
  miss above and the 41.2 ps miss of the earlier `asu_own` layout against this
  tree's budgets (`flush_i` to `flush_busy_o`). A floor per crossing in the
  rule would need every piece checked again.
- The closure of software domains is not finished. `make synth` was run on
  the tree before domains (and once more on this tree, see Measured
  results), `make budgets` has not been run on this tree, no mutant rows have
  been drawn on the lines that domains changed, and `make pnr` of the changed
  pieces (`asu_csr`, `asu_ingress`, `asu_tracker`, `asu_mon`, `asu_sobj`,
  `asu_dma`) and `make gls` with a domain error and a cap refusal have not
  been run.
- The partitioned scenario `dom_partition` (three seeds) is marked xfail,
  because it had not run to completion on the final RTL when this tree was
  put together. The other top-level domain tests passed on this tree's RTL,
  run test by test (`dom_registers`, `dom_monitor_cap` and `dom_compat`
  through `make test BENCH=top`).
- The cover point `CmdWaitShared_C` (an OBJ_CMD that waits the whole bound
  shared with a core operation behind doorbells) is excluded from coverage
  because no test reaches it. The unit test `domain_flood` reaches 18 of its
  19 cycles, and `CmdWaitBound_A` checks the bound in every test.
- A pool entry's charge returns when the walker turns the entry into its wake,
  one cycle before the response block takes the wake, so while the response
  channel is held a domain can hold its pool cap in entries plus one wake in
  the pool's output register.
- The threshold tags beside THRESH_PEND are not reset. A tag is only used
  beside its pending bit, which is reset, and this has not been checked from
  X at gate level.
- The read path from the use counters of `asu_ingress`, `asu_sobj` and
  `asu_mon` through the DOMAIN_USE read mux into the APB read register crosses
  three units in one cycle and has not been timed in layout.
- `asu_tracker.sv` has about 615 lines of logic, a little past the split
  guide of about 600.
- The domain proofs are bounded and run at small sizes: `wait-domain` at depth
  14 with 4 pool entries, `sobj-domain` at depth 20 with parity injection off
  and every cap at the whole pool, and the ingress proofs with two sources.
  Lowering a cap below use with a full 32-entry tracker is checked in
  simulation only.
- Requests that wait at a full tracker after their decode check are not
  checked against a tracker cap lowered in the meantime (specified).
- `asu_tracker` has not been laid out since Release 1.0's tree. A
  `make pnr UNIT=tracker` of the ring-object tree and a `make pnr UNIT=sobj`
  from scratch with the 30 ps setup margin were both ended by the kernel's
  out-of-memory killer in detailed routing, while simulation builds of 5 to
  7 GB ran beside them, and a resumed `asu_sobj` route was stopped.
- The link's registered answer to a LINK_CFG write is meant to close the
  `asu_csr` setup miss below, but `asu_csr` has not been laid out with it:
  `make pnr UNIT=csr` of the tree with the registered answer was ended by the
  out-of-memory killer in detailed routing too.
- A LINK_CFG write waits while its entry owes part of an abort, so that a
  write cannot clear ABORTs or an abort operation still owed. That wait lasts
  as long as the fabric holds the link output or the core response channel
  holds the object engine, and APB has one master, so every other register
  access of that cluster waits behind it. This is the specified behaviour.
- The ring slot-order check of the reference model takes every OK take on a
  ring as the next run of slots. A grant whose answer was held back for a
  whole lap of its ring would be taken for a later one and fail the check
  falsely. `ring_frame` cannot reach this, because a slot is filled again
  only after its grant has been seen. The four-cluster bench runs no rings.
- Some crossings are made very likely by a test but cannot be confirmed by
  the bench, and some unit tests have run on one build only. These are listed
  under "Not covered" in `doc/verification.rst`: the internal crossings of the
  protocol-model cases, the same-cycle monitor allocation and filter clear of
  DR-7, and `parity_pass_streak` and `parity_pass_segments`, which have not
  run on the reduced build.
