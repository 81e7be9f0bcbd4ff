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
 asu_ingress, asu_alu, asu_sobj, asu_wait, asu_mon --> asu_resp --> core response
```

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
- A C register header in `sw/asu_regs.h`.

The ports, opcodes, registers and ordering rules are specified in
`doc/interface.rst`. The design is explained in `doc/architecture.rst`, the
plan's review in `doc/design_review.rst` and the tests in
`doc/verification.rst`.

## Using it

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, rumur (Debian package, installed by `make model` when missing), Icarus
Verilog 13 for the gate-level reset check and the OpenROAD flow in
`$FLOW_HOME` for synthesis and layout.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, waivers in `lint/` |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of `dv/formal/` |
| `make test` | builds every testbench and runs every test of `dv/tb/tests.list`, `dv/reduced/tests.list` (the top testbench on the reduced build) and `dv/unit/*/tests.list` |
| `make coverage` | runs every test with line and cover-point coverage and checks the figures |
| `make mutants` | runs the mutant table of `dv/mutants/` |
| `make synth` | ASAP7 synthesis, area per unit and setup slack at 533 MHz (`SYNTH_BUILD=reduced` for the reduced build) |
| `make budgets` | writes the port budgets of the layout pieces, `syn/budgets.tcl`, from the netlist of `make synth` |
| `make pnr` | lays out every unit as a piece of its own, in turn, and checks each (`UNIT=<piece>` for one, `make pnr-report UNIT=<piece>` to check a finished run again) |
| `make gls` | runs `gls_smoke` on the netlist of `make synth` in Verilator and checks in Icarus that every control output is known after a reset from X |
| `make model` | rumur runs the two home-port protocol models |

CI runs `bash .ci/run`, which installs what is missing and runs `make lint
elab formal test coverage mutants`. `make test BENCH=top TEST=amo_random` runs one
bench or test.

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
| standard-cell area, full instance | at most 40,000 um2 plus the macro | 18,721 um2 and one fakeram_256x128 (1,376 um2) | `make synth` |
| cells, full instance | none set | 137,526 | `make synth` |
| cells, reduced build (64 objects, 8 monitors) | none set | 126,207, 17,077 um2 | `make synth SYNTH_BUILD=reduced` |
| worst setup slack at 533 MHz, slow corner, after synthesis | 0 ps or more | +312 ps full, +305 ps reduced | `make synth` |
| layout of every piece at 533 MHz, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack | 4 of 9 pieces met, 2 missed, 3 not finished (below) | `make pnr` |
| gate-level simulation of the full instance's netlist | one top-level test passes, every control output known after reset from X | reset from X: every one of 18 control outputs known on this tree's netlist. `gls_smoke` passed on the netlist of an earlier tree, before the R channel and tracker ready changes, and its run on this tree's netlist was stopped to free memory | `make gls` |
| protocol models | no error | home_msg 1.8 million states, home_pipe 133,000 states, no error | `make model` |

The synthesis figures are before placement, with ideal clocks and an
unbuffered reset tree. The units keep their hierarchy in synthesis. The worst
path of the full instance runs inside the tracker, from its issue rows into
its slot registers, and the worst of the reduced build from the home response
port through the recall line compare into the same registers.

Standard cells per unit, full instance (`make synth`):

| Unit | Cells | Area (um2) |
|---|---|---|
| asu_tracker | 33,329 | 4,709 |
| asu_mon | 28,463 | 3,922 |
| asu_wait | 26,435 | 3,438 |
| asu_own | 16,714 | 2,191 |
| asu_resp | 9,216 | 1,295 |
| asu_sobj | 7,059 | 970 |
| asu_csr | 4,440 | 627 |
| asu_alu | 4,414 | 544 |
| asu_ingress | 3,967 | 527 |
| asu_dma | 3,482 | 496 |

### Layout

The full instance has 137,526 cells and the reduced build 126,207 after
`make synth`. Both are far above the 40,000 cells up to which the
specification has `make pnr` take a whole instance, and above what the flow
routes here in a few hours. So `make pnr` lays the block out unit by unit, at
the shipped sizes of the full build, from the one `syn/config.mk` and the one
`syn/constraints.sdc`. `asu_sobj` carries its waiter pool and the macro. The
port budgets (`syn/budgets.tcl`, written by `make budgets`) give every signal
between two units a boundary time that both units meet, so the assembled
block fits the period when every piece does. `doc/architecture.rst`
(Layout) gives the rule. Each row is one `make pnr UNIT=<piece>`, with the
sign-off figures that `syn/pnr_report.py` reads from the routed piece.

| Piece | Cells | Area (um2) | Utilization | Nets routed / unrouted | Router DRC | WC setup WNS / TNS (ps) | WC hold WNS / TNS (ps) | BC setup WNS / TNS (ps) | BC hold WNS / TNS (ps) | Flow (min) | Checks |
|---|---|---|---|---|---|---|---|---|---|---|---|
| asu_alu | 5,238 | 618 | 57 % | 5,926 / 0 | 0 | +36.4 / 0.0 | +2.8 / 0.0 | +127.1 / 0.0 | +0.2 / 0.0 | 44 | met |
| asu_dma | 3,783 | 524 | 55 % | 4,006 / 0 | 0 | +108.4 / 0.0 | +15.8 / 0.0 | +182.3 / 0.0 | +4.8 / 0.0 | 32 | met |
| asu_ingress | 4,209 | 537 | 55 % | 4,445 / 0 | 0 | +90.6 / 0.0 | +7.4 / 0.0 | +195.7 / 0.0 | +1.2 / 0.0 | 47 | met |
| asu_resp | 8,970 | 1,334 | 53 % | 9,280 / 0 | 0 | +69.2 / 0.0 | +12.1 / 0.0 | +156.6 / 0.0 | +4.4 / 0.0 | 19 | met |
| asu_csr | 5,519 | 707 | 57 % | 5,820 / 0 | 0 | +18.3 / 0.0 | -7.7 / -27.4 | +117.4 / 0.0 | -2.8 / -7.1 | 62 | missed |
| asu_tracker | first run: `alloc_ready_o` missed setup by 8.6 ps at WC after global routing, on a path from `alloc_req_i`; the RTL now takes that ready from registers, and the piece has not been laid out again | | | | | | | | | | missed |
| asu_mon | stopped in detailed routing when the machine ran out of memory | | | | | | | | | | not finished |
| asu_sobj | stopped in detailed routing when the machine ran out of memory | | | | | | | | | | not finished |
| asu_own | stopped in detailed routing when the machine ran out of memory | | | | | | | | | | not finished |

The flow times were taken with up to six pieces and the simulations side by
side on eight cores, so a piece alone runs faster (`asu_resp` ran with one
other piece). The ASAP7 slow corner is
WC and the fast one BC. Cells and area count standard cells without fill and
tap cells. `asu_csr` misses hold on the reset removal check of a few
error-log flops, where the reset buffer is faster than the skew between the
piece's reference flop and those flops. The pieces were laid out on this
tree's logic. Later changes to those units added only assertions and
proof-only parameters, and `asu_tracker` has changed since its run.

Tests and sign-off checks, from `.ci/run` on a clean clone of this tree with
an empty HOME (all documentation commits aside). That run found M05 and M21
with their lines moved by new code. Their line numbers were updated and both
were run again:

| Check | Result | Make target |
|---|---|---|
| unit and top-level tests (top bench 110 tests on the full build and 27 on the reduced build, unit benches of tracker, home agent, ALU, responses, ingress, registers and object engine) | 269 pass, 1 known issue (below) | `make test` |
| formal proofs | 43 of 43 pass: the FIFO, the response arbiter's flow, the tracker's issue bound and the ingress quota unbounded, the rest bounded (doorbell port depth 12 to 14, response order 10, waiter pool 9 to 16, home agent 11 to 19, tracker 14 and 16, ingress 9, monitor unit 12 to 14, object engine 15 to 20) | `make formal` |
| mutants, 30 one-line faults across the units | every one killed, at most two waived: 28 killed, M04 and M26 proved equivalent by eqy, none waived | `make mutants` |
| line and branch coverage, every `ASU_COVER` point | at least 90 % each: 99.3 % of lines, 98.8 % of branches, 94 of 94 cover points; one cover point excluded with its reason in `dv/coverage/exclusions.txt` | `make coverage` |
| lint and elaboration, full and reduced build | clean | `make lint`, `make elab` |

## Known issues

- Layout is not complete. Of the nine pieces that `make pnr` lays out,
  `asu_alu`, `asu_dma`, `asu_ingress` and `asu_resp` met every check. `asu_csr` misses
  hold by 7.7 ps at WC and 2.8 ps at BC on reset removal checks (first
  attempt). The first run of `asu_tracker` missed setup by 8.6 ps on
  `alloc_ready_o`, which the RTL has fixed since, and the piece has not been
  run again. `asu_mon`, `asu_sobj` and `asu_own` did not finish, because the
  machine ran out of memory with several pieces and the test builds side by
  side.
- `asu_alu`, `asu_dma` and `asu_csr` were laid out with the budget file as it
  stood before signals that are constant in the assembled block got a
  boundary time of 0. They had half the period then, which is stricter on
  those inputs only. `asu_ingress` and `asu_resp` ran with the current file. The budgets
  come from `make synth` of the tree before the R channel and tracker ready
  changes, and `make budgets` has not been run again since.
- A continuation pass that a post asks for can be lost when the post fails or
  leaves no credit and its follow-up slot goes to another port (the
  arbiter's streak of four doorbells or passes). Normal traffic cannot see
  it, because such a pass finds nothing to do, but with PARITY_INJECT armed
  the waiters then stay parked until the next operation on the object, which
  is answered ERROR and logged with its own source and tag. The
  specification asks for the pass. No test reaches this case.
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
- The full instance has 137,526 cells after synthesis, more than twice the
  plan's estimate of about 60,000. The tracker, the monitor unit and the
  waiter pool are the largest units. The area is still below half of the
  target.
- `make gls` has not passed as a whole on this tree's netlist: its reset
  check passes, and `gls_smoke` passed only on the netlist of an earlier tree
  (see the results table).
- Our simulation model of `fakeram_256x128` returns X as read data after a
  write cycle, which is stricter than the macro promises.
