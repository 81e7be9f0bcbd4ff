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
eqy, rumur (Debian package, installed by `make model` when missing) and the
OpenROAD flow in `$FLOW_HOME` for synthesis.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, waivers in `lint/` |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of `dv/formal/` |
| `make test` | builds every testbench and runs every test of `dv/tb/tests.list`, `dv/reduced/tests.list` (the top testbench on the reduced build) and `dv/unit/*/tests.list` |
| `make coverage` | runs every test with line and cover-point coverage and checks the figures |
| `make mutants` | runs the mutant table of `dv/mutants/` |
| `make synth` | ASAP7 synthesis, area per unit and setup slack at 533 MHz (`SYNTH_BUILD=reduced` for the reduced build) |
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
| standard-cell area, full instance | at most 40,000 um2 plus the macro | 18,791 um2 and one fakeram_256x128 (1,376 um2) | `make synth` |
| cells, full instance | none set | 138,697 | `make synth` |
| cells, reduced build (64 objects, 8 monitors) | none set | 126,290, 17,044 um2 | `make synth SYNTH_BUILD=reduced` |
| worst setup slack at 533 MHz, slow corner, after synthesis | 0 ps or more | +330 ps full, +362 ps reduced | `make synth` |
| protocol models | no error | home_msg 1.8 million states, home_pipe 133,000 states, no error | `make model` |

The synthesis figures are before placement, with ideal clocks and an
unbuffered reset tree. The units keep their hierarchy in synthesis. The worst
path of the full instance runs from the home response port through the recall
line compare into the tracker's slot registers.

Standard cells per unit, full instance (`make synth`):

| Unit | Cells | Area (um2) |
|---|---|---|
| asu_tracker | 33,118 | 4,690 |
| asu_mon | 29,381 | 4,007 |
| asu_wait | 26,463 | 3,436 |
| asu_own | 17,123 | 2,192 |
| asu_resp | 9,216 | 1,295 |
| asu_sobj | 7,218 | 985 |
| asu_csr | 4,537 | 638 |
| asu_alu | 4,258 | 530 |
| asu_ingress | 3,967 | 527 |
| asu_dma | 3,409 | 490 |

Tests and sign-off checks (each run on the final tree):

| Check | Result | Make target |
|---|---|---|
| unit and top-level tests (top bench 102 tests on the full build and 25 on the reduced build, unit benches of tracker, home agent, ALU, responses, ingress, registers and object engine) | 259 pass, 1 known issue (below) | `make test` |
| formal proofs | 23 of 23 pass: FIFO and the response arbiter's flow unbounded, the rest bounded (doorbell port depth 12 to 14, response order 10, waiter pool 9 to 16, home agent ownership 11 to 19) | `make formal` |
| mutants, 30 one-line faults across the units | every one killed, at most two waived: 28 killed, M04 and M26 proved equivalent by eqy, none waived | `make mutants` |
| line and branch coverage, every `ASU_COVER` point | at least 90 % each: 99.4 % of lines, 98.8 % of branches, 94 of 94 cover points; one cover point excluded with its reason in `dv/coverage/exclusions.txt` | `make coverage` |
| lint and elaboration, full and reduced build | clean | `make lint`, `make elab` |

## Known issues

- `make pnr` does not exist yet, so no layout, no post-layout timing at the
  slow and fast corners and no gate-level simulation from X have been run.
  The reduced build has 126,290 cells, far above the 40,000 cells up to
  which the flow runs the full instance.
- The doorbell port's cover point `PendingFull_C` (four doorbells at the
  object engine at once) is excluded from coverage. Behind the real engine at
  most three can be out, because the engine accepts one operation every two
  cycles and answers a doorbell two cycles later. The saturation test
  `dma_saturate` never reached it, and the formal cover `dma-cover` reaches it
  against a free engine.
- Most formal proofs are bounded (depths in `dv/formal/README.rst`). The
  waiter pool is proved with four entries and the response order with a
  3-deep ALU queue, and the shipped sizes only to depth 9.
- The tracker test `hot_lines_fair` fails and is listed as a known issue
  (xfail). It asks that four hot lines each issue within 8 cycles of being
  ready, and the round robin over entries gives up to 10. The specification
  sets no such bound.
- A post that fails past its limit while two or more waiters are parked is
  followed by a continuation pass, which the specification lets
  PARITY_INJECT reveal. The reference model does not follow that pass, so no
  test arms PARITY_INJECT before such a post.
- The object model cuts its search of possible orders when many operations
  on one object are open at once, and it then prints a note. `dma_saturate`
  keeps its traffic within what the model can follow (no zero posts, at most
  three write bursts open per shared object), and no listed test cuts it.
- The object engine's unit testbench accepts ERR_PARITY, ERR_DOORBELL or both
  for a doorbell beat that meets a parity error. The specification asks for
  ERR_PARITY once, which the top-level test `dma_parity` checks.
- The filter hash is not visible at the ports, so the top-level tests reach
  the DR-7 clear cycle with two overflow arms on one line. Collisions of
  different lines are met only by chance.
- The full instance has 138,697 cells after synthesis, more than twice the
  plan's estimate of about 60,000. The tracker, the monitor unit and the
  waiter pool are the largest units. The area is still below half of the
  target.
- Our simulation model of `fakeram_256x128` returns X as read data after a
  write cycle, which is stricter than the macro promises.
