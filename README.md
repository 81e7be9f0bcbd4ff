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
including `make pnr` of every piece and `make gls`. Four features have been
added since: barriers combined across clusters (with the cluster link ports
and the unit `asu_link`), ring objects, software domains, and, in this tree,
ECC in place of parity on the object records.

ECC replaces the two parity bits of each object record with a SECDED code of
8 check bits over the record's 116 data bits. A record read with one flipped
bit is corrected in the registered read stage, which holds the operation for
one cycle, and the operation completes as if nothing had happened. Only a
double error takes the old parity path. Corrections are counted and
reported, ECC_INJECT can place one or two flips on any bit of the word, and
a patrol scrub walks the objects through the command port. The object
engine's read stage, SRAM side and response queue now sit in modules of their
own, and the new registers in `asu_csr_ecc`.

ECC is specified (`doc/interface.rst`, Record protection), built in the
object engine and the register block, and checked by the encoder and decoder
unit bench and proofs, the object engine's proofs with an injection at every
write, the unit benches of the object engine and the registers, the
top-level ECC tests (every codeword bit, every kind of operation, the
design-review cases DR-26 to DR-31, the scrub under load and the scenarios
with random single errors) and new mutant rows. Synthesis, layout and the
gate-level runs of this tree are given below, with what did not close under
Known issues.

This tree also shares one one-hot mux, one priority pick and one round-robin
pick among the tracker, the monitor unit and the link, registers the LINK_CFG
request of the register block so that it leaves from a flop, and adds `make
feedthrough`, which lists the combinational paths through each layout piece.
`make test` now builds each bench once for both the tests and `make
coverage`, and the mutant builds take their unchanged objects from the
compiler cache, so the whole `.ci/run` fits in 80 minutes on two cores.

The layout constraints now hold the outputs of `asu_top` to the cluster's
boundary rule at every corner, so an output must not change before 50 ps
after the clock edge, as the block assumes of its neighbours at its inputs.
Every layout piece was laid out again with this rule, and `make pnr-report`
shows the worst hold slack at those outputs (Layout).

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
- 256 credit, flag, barrier and ring objects in one SRAM macro with a SECDED
  code that corrects a single flipped bit and a patrol scrub,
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
  an interrupt, and responses in arrival order per line and OK wakes in list
  order per object.
- Software domains: a manager puts every request source, AXI ID and object
  into one of four domains. Core and doorbell operations on an object of
  another domain fail without changing it and are counted per domain, each
  domain gets RETRY at its own caps on tracker entries, pool entries and
  exact monitors, and each domain has its own threshold interrupt line. At
  the reset values the block behaves as it did before domains existed,
  except that IRQ_STATUS bits [7:4] show the threshold bits of the domains.
- Barriers combined across up to four clusters: objects 0 to 15 can join a
  barrier group over the cluster link. Each cluster counts its own cores and
  doorbells, sends one ARRIVE to the root cluster, and wakes its arrivals on
  the root's RELEASE. Generations, 4-bit epochs and an ABORT message keep a
  group safe through fast members, reconfiguration and uncorrectable errors.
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
| `make coverage` | checks line and cover-point coverage of every test of the top testbench and the unit benches, taking the builds and data of `make test` in the same build folder while they match its sources and lists (`BENCH=` names other benches) |
| `make mutants` | runs the mutant table of `dv/mutants/` |
| `make synth` | ASAP7 synthesis, area per unit and setup slack at 533 MHz (`SYNTH_BUILD=reduced` for the reduced build) |
| `make budgets` | writes the port budgets of the layout pieces, `syn/budgets.tcl`, from the netlist of `make synth` |
| `make feedthrough` | lists every combinational path from an input to an output of a layout piece in the netlist of `make synth`, with its delay |
| `make pnr` | lays out every unit as a piece of its own, in turn, and checks each (`UNIT=<piece>` for one, `make pnr-report UNIT=<piece>` to check a finished run again) |
| `make gls` | runs `gls_smoke` and `link_member` on the netlist of `make synth` in Verilator and checks in Icarus that every control output is known after a reset from X |
| `make model` | rumur runs the two home-port protocol models and the cluster link model |

CI runs `bash .ci/run`, which installs what is missing and runs `make lint
elab formal test coverage mutants`, and prints the load average as each step
starts and the seconds of each step. `make test` builds the top testbench and the
unit benches with coverage and keeps each test's data, so `make coverage`
after it builds and runs only what changed in between and then merges and
checks the data. A build or a test's data is reused only while a hash of its
command, compiler and every file it read still matches, and the runner says
what it kept. `make test`, `make coverage` and `make mutants` compile the
benches through ccache when it is installed, with the cache in
`build/ccache`, so a mutant build compiles only the C++ files that its fault
changed. `make test BENCH=top TEST=amo_random` runs one bench or test. The
four-cluster bench is `dv/group` (`BENCH=group`).

`make test` and `make coverage` share the cores that `nproc` reports among
builds and tests and start the longest chain of work first, by the seconds
in `dv/test_times.txt`, which `make test SAVE_TIMES=1` writes from its own
run. A build starts only while the compile memory of the builds running
stays within 20 GB and the machine has that much memory available (see
Running the tests in `doc/verification.rst`).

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
| operations on distinct objects, each meeting a planted single error, 256 posts from eight cores | none set (error-free rate one operation every 2 cycles) | 3.000 cycles per operation with a correction each, 2.000 clean, between the 10th and 90th percent of responses | `make test` (perf_ecc_rate) |
| wake latency, post whose record needs a correction to the parked take's response | at most 10 cycles | 7 (core post), 8 (doorbell beat), one more than clean | `make test` (ecc_wake_latency) |
| standard-cell area, full instance | at most 40,000 um2 plus the macro | 21,596 um2 and one fakeram_256x128 (1,376 um2) | `make synth` |
| cells, full instance | none set | 160,723 | `make synth` |
| cells, reduced build (64 objects, 8 monitors) | none set | 144,879, 19,419 um2 | `make synth SYNTH_BUILD=reduced` |
| worst setup slack at 533 MHz, slow corner, after synthesis | 0 ps or more | +190.6 ps full, +172.0 ps reduced | `make synth` |
| layout of every piece at 533 MHz, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack | all ten pieces laid out with this tree's RTL and constraints, every one meeting every check, the hold of the outputs of `asu_top` included (Layout) | `make pnr`, `make pnr-report` |
| gate-level simulation of the full instance's netlist | one top-level test passes, every control output known after reset from X | `gls_smoke` (499 responses, a corrected and an uncorrectable record among them) and `link_member` pass, all 20 control outputs known after reset from X | `make gls` |
| longest wait of a core operation or OBJ_CMD at the object engine behind a doorbell flood of another domain, beyond an idle engine | 9 cycles alone, 19 with both waiting (specified bound) | 9 alone, 15 (core beside an OBJ_CMD) and 18 (OBJ_CMD beside a core operation) | `make test BENCH=sobj` (domain_flood) |
| the same waits at the block's ports behind 256-beat doorbell reads of another domain, beyond the same test's idle-engine figures | 9 cycles alone, 19 with both waiting | 4 (core operation alone), 10 (core beside an OBJ_CMD), 5 (OBJ_CMD wait states) | `make test BENCH=top TEST=dom_dr22_long_bursts` |

The latencies are counted from the cycle of the
accepting handshake to the cycle before the response is seen valid. The
synthesis figures are before placement, with ideal clocks and an unbuffered
reset tree. The units keep their hierarchy in synthesis. The first
`make synth` with ECC missed setup by 51.4 ps in the object engine's read
stage, where the hold flag selected the whole record and the head-waiter
lookup and synthesis built a chain of 15 buffers on it. The record and head
muxes now take their selects from flops of their own, which left the slack
above, and the worst path is still that one, from the new select flop
through the head lookup into the decision. The units whose RTL did not
change come out a few hundred cells apart from one synthesis of a tree to
the next. `syn/budgets.tcl` was written by `make budgets` from the netlist
of this tree.

Standard cells per unit, full instance (`make synth`):

| Unit | Cells | Area (um2) |
|---|---|---|
| asu_tracker | 33,763 | 4,755 |
| asu_mon | 29,318 | 4,020 |
| asu_wait | 27,317 | 3,593 |
| asu_own | 15,304 | 2,049 |
| asu_csr | 12,723 | 1,645 |
| asu_sobj | 12,115 | 1,627 |
| asu_resp | 9,125 | 1,290 |
| asu_link | 8,903 | 1,016 |
| asu_alu | 4,409 | 543 |
| asu_ingress | 4,064 | 544 |
| asu_dma | 3,674 | 515 |

### Tests and sign-off checks

A `.ci/run` on a clean clone of this tree (commit 6c91858, whose later
commits change only this README) with an empty HOME, on eight otherwise idle
cores, passed every step in 1,508 s (25 minutes):

| Step | Seconds |
|---|---|
| `make lint` | 26 |
| `make elab` | 9 |
| `make formal` | 237 |
| `make test` | 752 |
| `make coverage` | 5 |
| `make mutants` | 475 |

`make coverage` takes the builds and the data of `make test` and only merges
and checks them. Each mutant build takes the objects that its fault left
unchanged from the compiler cache that `make test` filled. Restricted to two
cores (`taskset -c 0,1 bash .ci/run`, so that `nproc` reports 2), a run of
this tree before the saturating run of `ecc_count_saturation` joined the list
took 4,798 s beside layouts on the other six cores.

Results of this tree:

| Check | Result | Make target |
|---|---|---|
| unit and top-level tests (top bench 227 runs on the full build and 43 on the reduced build, four-cluster bench 16, unit benches of tracker 35, home agent 23, ALU 8, responses 5, ingress 20, registers 48, object engine 87, ECC codec 6, cluster link 27 and monitors 12) | 556 pass and 1 known issue (below) in the run above | `make test` |
| formal proofs | 65 of 65 pass, depths in `dv/formal/README.rst` | `make formal` |
| mutants, one-line faults in the table of `dv/mutants/` | 67 rows, none surviving and none waived: 61 killed, and M04, M26, M38, M64, M68 and M77 proved equivalent by eqy | `make mutants` |
| line and branch coverage, every `ASU_COVER` point | at least 90 % in every file (the lowest, `asu_tracker`, 98.7 % of lines and 98.1 % of branches): 99.8 % of lines, 99.8 % of branches, 220 of 220 cover points hit, and one cover point excluded with its reason in `dv/coverage/exclusions.txt`. `make coverage` takes the top testbench and the unit benches (498 runs). The reduced and four-cluster benches are not run with coverage | `make coverage` |
| lint and elaboration, full and reduced build | clean | `make lint`, `make elab` |
| protocol models | no error: home_msg 1,817,532 states, home_pipe 133,267 states, link 4,549,714 states, on the tree before domains (domains and ECC change no message of the home port or the link) | `make model` |
| gate-level simulation of the full instance's netlist | `gls_smoke` (with a corrected and an uncorrectable error) and `link_member` pass, every one of the 20 control outputs known after reset from X (Layout) | `make gls` |

### Layout

The full instance has 160,723 cells after `make synth`, and the reduced build
144,879. Both are far above the 40,000 cells up to which the specification has
`make pnr` take a whole instance, and above what the flow routes here in a few
hours. So `make pnr` lays the block out unit by unit, at the shipped sizes of
the full build, from the one `syn/config.mk` and the one
`syn/constraints.sdc`. `asu_sobj` carries its waiter pool and the macro. The
port budgets (`syn/budgets.tcl`, written by `make budgets` from the netlist of
`make synth`) give every signal between two units a boundary time that both
units meet, so the assembled block fits the period when every piece does.
`doc/architecture.rst` (Layout) gives the rule.

The rows below are the layouts of this tree, with the sign-off figures that
`make pnr-report` (`syn/pnr_report.py`) reads from each routed piece. Eight
pieces were laid out with `make pnr UNIT=<piece>` at commit 091acbc,
`asu_sobj` at commit 4cff6ef, which differs from it only in documents, and
`asu_tracker` at commit 1c1d94f, whose RTL and constraints for the tracker
are the same. `make pnr-report` checked each routed piece against the SDC
and budget file of commit 9c8d313, which are those of this tree. The column
for the outputs of `asu_top` gives the worst hold slack at BC of the piece
outputs that are outputs of `asu_top`, each of which has a hold path.
`asu_tracker`, `asu_alu` and `asu_sobj` drive none.

| Piece | Cells | Area (um2) | Utilization | Nets routed / unrouted | Router DRC | WC setup WNS / TNS (ps) | WC hold WNS / TNS (ps) | BC setup WNS / TNS (ps) | BC hold WNS / TNS (ps) | BC hold WNS at `asu_top` outputs (ps) | Flow (min) | Checks |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| asu_ingress | 4,890 | 606 | 56 % | 5,216 / 0 | 0 | +96.4 / 0.0 | +39.0 / 0.0 | +184.1 / 0.0 | +18.6 / 0.0 | +27.5 (1 output) | 21 | met |
| asu_own | 16,204 | 2,202 | 52 % | 16,340 / 0 | 0 | +34.9 / 0.0 | +46.1 / 0.0 | +96.0 / 0.0 | +16.9 / 0.0 | +16.9 (149 outputs) | 49 | met |
| asu_resp | 9,373 | 1,358 | 53 % | 9,684 / 0 | 0 | +60.5 / 0.0 | +43.9 / 0.0 | +133.8 / 0.0 | +19.0 / 0.0 | +22.5 (79 outputs) | 51 | met |
| asu_csr | 14,381 | 1,784 | 55 % | 14,900 / 0 | 0 | +14.5 / 0.0 | +34.6 / 0.0 | +96.3 / 0.0 | +18.6 / 0.0 | +20.1 (39 outputs) | 62 | met |
| asu_dma | 4,035 | 548 | 55 % | 4,289 / 0 | 0 | +135.5 / 0.0 | +39.5 / 0.0 | +223.4 / 0.0 | +19.9 / 0.0 | +24.5 (82 outputs) | 11 | met |
| asu_link | 9,661 | 1,092 | 53 % | 9,719 / 0 | 0 | +36.3 / 0.0 | +45.3 / 0.0 | +112.0 / 0.0 | +21.5 / 0.0 | +21.5 (17 outputs) | 48 | met |
| asu_mon | 29,985 | 4,145 | 52 % | 29,939 / 0 | 0 | +63.9 / 0.0 | +41.6 / 0.0 | +200.3 / 0.0 | +24.6 / 0.0 | +25.3 (1 output) | 44+73 | met |
| asu_tracker | 33,872 | 4,948 | 52 % | 33,927 / 0 | 0 | +13.3 / 0.0 | +39.7 / 0.0 | +86.8 / 0.0 | +24.0 / 0.0 | none | 43+53 | met |
| asu_alu | 5,385 | 626 | 57 % | 6,075 / 0 | 0 | +57.9 / 0.0 | +30.8 / 0.0 | +115.4 / 0.0 | +19.4 / 0.0 | none | 12 | met |
| asu_sobj | 34,131 | 4,946 | 52 % | 34,298 / 0 | 0 | +34.2 / 0.0 | +74.5 / 0.0 | +125.1 / 0.0 | +31.2 / 0.0 | none | 119 | met |

The detailed routes of `asu_tracker` and `asu_mon` were each killed for
memory beside other layouts and resumed from global route, and their flow
time is the sum of both parts. After that the large routes ran one at a
time, and the flow times include the pauses.

The ASAP7 slow corner is WC and the fast one BC. Cells and area count
standard cells without fill and tap cells. Up to five layouts shared eight
cores.

`make gls` on the netlist of this tree's `make synth` passed. All 20 control
outputs of the netlist were known in reset and for 200 idle cycles after it.
`gls_smoke` passed with 499 responses (495 OK, one RETRY at a pool cap of 0
and three ERROR: a domain error, a READ that met an uncorrectable record and
the TAKE parked on that object), 242 grants and releases and one arm woken by a
notice, after a planted single error was corrected with ECC_COUNT reading 1
and ECC_LAST naming its object. `link_member` passed with cluster id 2 and
35 responses through the link ports. The first netlist build of the
testbench was killed by the kernel for memory beside three layouts. The
second, with `GLS_JOBS=1`, took 15 minutes beside two layouts and needed
6.4 GB for its largest compile.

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

- Hold between two layout pieces has no margin for a difference in clock
  arrival between units (`doc/architecture.rst`, Layout). On their own trees
  the pieces' first registers see the edge at BC between 77 ps (`asu_link`)
  and 150 ps (`asu_tracker`) after the clock port, after global routing, and
  no run checks the assembled tree.
- The saturating run of `ecc_count_saturation` (seed 969, 65,540
  corrections) is the longest run of the top bench, about 180 s on a loaded
  machine. It writes ECC_INJECT every two cycles, which only works on the
  cycle parity where no write lands while ARM is still set, so it first
  tries both parities with the block's own count. It also assumes that the
  doorbell stream never stalls, and a stall would show only as a count
  mismatch.
- The codec's unit bench reads its check matrix from a case file that
  `doc/ecc_matrix.py` writes together with the RTL table, so a wrong column
  would be wrong in both. The codec proofs do not depend on the table: they
  show for the table as built that every single flip is corrected and every
  double flip is uncorrectable.
- `make feedthrough` still lists 53 port pairs of combinational paths through
  the layout pieces. Each that stays is named with its reason in
  `doc/architecture.rst` (Paths through a piece). Four more could be removed
  at the cost of a cycle each: the tracker's free output after a done, the
  home agent's flush busy, the ingress sweep flag and the response block's
  ready into the quota release.
- Whether a second doorbell beat took the bypass cannot be seen at the AXI
  port, so the doorbell pairs of `ecc_positions_bypass` check results only.
- The object engine's proofs now allow an injection at every record write,
  but of one fixed bit (the lowest count bit), never an uncorrectable pair,
  and never a scrub. With the hold inside them, `sobj-order` runs to depth 18
  (was 20) and `sobj-atomic` to 15 (was 16), where a response passing a
  continuation pass is out of reach (`PostPassed_A` checks it in
  simulation). The codec proofs cover every position of the code.
- In the first cycle of a held operation the decode sees the uncorrected
  record, so the decode's own assertions skip that cycle.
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
- The full instance has 160,723 cells after synthesis, more than twice the
  early estimate of about 60,000. The tracker, the monitor unit and the
  waiter pool are the largest units. The area is 54 % of the target.
- Our simulation model of `fakeram_256x128` returns X as read data after a
  write cycle, which is stricter than the macro promises.
- A post whose follow-up pass loses its slot for want of segment room is
  reached only by the object engine's unit bench (`parity_pass_segments`).
  The `asu_sobj` proofs never make a record uncorrectable, and without that
  such a pass finds nothing to do, so the proofs cannot see a lost pass.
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
- The port budget rule (`syn/budget.tcl`) reserves nothing for the input and
  output buffers that the flow places at the ports of a piece, so a piece
  that closes a path a few gates after an input, or passes a signal through a
  few gates, gets a window that layout can miss. This caused the
  misses of three earlier `asu_csr` layouts (93.9, 14.1 and 9.1 ps) and the
  41.2 ps miss of an `asu_own` layout against the budgets
  of the tree with the registered LINK_CFG answer (`flush_i` to
  `flush_busy_o`). A floor per crossing in the
  rule would need every piece checked again.
- The partitioned scenario `dom_partition` runs 4 to 6 frames per seed, not
  8 to 12, to keep each seed near a minute. Its three seeds passed in the
  `.ci/run` above, in 31 to 43 s each.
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
- Four RTL files are past the split guide of about 600 lines of logic,
  counted as lines that are neither blank nor only a comment:
  `asu_csr.sv` (656, which grew by the instance of `asu_csr_ecc`; moving the
  error log out would bring it under), `asu_tracker.sv` (613), `asu_sobj.sv`
  (610, down from 712 after its read stage, SRAM side and response queue
  moved out) and `asu_mon.sv` (609).
- The domain proofs run at small sizes. `wait-domain` (depth 14, 4 pool
  entries), `mon-domain` (depth 12, 4 monitors) and `sobj-domain` (depth 20,
  a single-bit injection allowed at every write, every cap at the whole
  pool) are bounded, and
  `ingress-domain` (two sources) and `tracker-domain` (four entries) are
  unbounded.
  Lowering a cap below use with a full 32-entry tracker is checked in
  simulation only.
- Requests that wait at a full tracker after their decode check are not
  checked against a tracker cap lowered in the meantime (specified).
- The monitor unit bench accepts OK or TIMEOUT for a notice that reaches the
  port from two cycles before a deadline tick up to that tick's cycle, as the
  specification allows. The proof `mon-timeout` is stricter and allows
  either only in the first of those cycles.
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
