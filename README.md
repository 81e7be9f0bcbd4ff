# Yeppoon-ASU

Yeppoon-ASU is a far-atomics and synchronization unit for the cluster home
node of an automotive imaging-radar processor. One instance sits beside each
cluster's directory home and owns the atomics of that home's slice of shared
SRAM. Cores send RISC-V AMOs and compare-and-swap to the home instead of
bouncing a hot line between their caches, and the ASU keeps the line for as
long as the traffic lasts.

The design is hand-written SystemVerilog for one 533 MHz clock on ASAP7.
This release contains the far-atomic path. The sync objects, the waiter pool,
the wait-on-address monitors and the AXI4 doorbell port are specified but not
built yet (see the known issues).

```
 core request --> asu_ingress --+--> asu_tracker <--> asu_own <--> home port
                                |       |    ^          ^         (req, rel, rsp, notice)
                                |       v    |          |
                                |     asu_alu ----------+  slot word and write-back
                                |       |
 APB4 ----------> asu_csr       |       v
 (config, errors, irq)          +---> asu_resp --> core response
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
- Per-source quota with RETRY, decode errors with an error log and an
  interrupt, age-ordered responses.
- APB4 registers for the windows, quota, flush and idle status, and the error
  log. A C register header is in `sw/asu_regs.h`.

The ports, opcodes, registers and ordering rules are specified in
`doc/interface.rst`. The design is explained in `doc/architecture.rst`, the
plan's review in `doc/design_review.rst` and the tests in
`doc/verification.rst`.

## Using it

The tools are Verilator 5.052, slang, Yosys with `read_slang`, rumur (Debian
package, installed by `make model` when missing) and the OpenROAD flow in
`$FLOW_HOME` for synthesis.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `lint/` |
| `make test` | builds every testbench and runs every test of `dv/tb/tests.list` and `dv/unit/*/tests.list` |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make synth` | ASAP7 synthesis of the full instance, area and setup slack at 533 MHz |
| `make model` | rumur runs the two home-port protocol models |
| `make mutants` | runs the mutant table of `dv/mutants/` |

CI runs `bash .ci/run`, which installs what is missing and runs `make lint
elab test mutants`. On 8 cores it took 8.5 minutes, most of it in the mutant
builds. `make test BENCH=top TEST=amo_random` runs one bench or test.

The RTL file list is `rtl/asu_top.f`. The RAM wrapper instantiates the ASAP7
macro `fakeram_256x128`, whose simulation model is in `dv/models/`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| hot counter, eight cores on one 64-bit counter, 10,000 AMOADDs | at most 2 cycles per retire | 2.000 | `make test` (perf_hot_counter) |
| atomics to distinct lines, 24-cycle home | at most 4 cycles per operation | 3.875 | `make test` (perf_distinct_lines) |
| wake latency, post or notice to response | at most 10 cycles | not measured, no wake path yet | |
| standard-cell area, full instance | at most 40,000 um2 plus the macro | 9,091 um2, 63,475 cells, no macro instantiated yet | `make synth` |
| worst setup slack at 533 MHz, slow corner, after synthesis | 0 ps or more | +395 ps | `make synth` |
| protocol models | no error | home_msg 1.8 million states, home_pipe 133,000 states, no error | `make model` |
| unit and top-level tests | all pass | 122 pass, 1 known issue (below) | `make test` |
| mutants of the atomic-path units | every one killed, at most two waived | 16 killed, 1 proved equivalent by eqy, 1 waived | `make mutants` |

The synthesis figures are before placement, with ideal clocks and an
unbuffered reset tree. The worst path runs from the home response port
through the recall line compare into the tracker's slot registers.

## Known issues

- The object engine, waiter pool, monitor unit and doorbell port are not
  built. OP_ARM and every object opcode are answered ERROR with code
  ERR_UNSUPPORTED, the AXI4 doorbell port never raises a ready or valid,
  STATUS.INIT_BUSY reads 0, an OBJ_CMD write answers PSLVERR, the THRESH_PEND
  registers never set and `irq_threshold_o` stays low.
- Home notices are accepted and dropped, because no monitor can be armed.
  READ and READ_DATA are never used.
- The wake-latency target is not measured, because there is no wake path yet.
- `make pnr` does not exist yet, and no layout, gate-level simulation from X
  or reduced pnr configuration has been run.
- The coverage and formal targets do not exist yet. Only 18 of the 30
  mutants are drawn, for the atomic-path units. Mutant M17 is waived because
  the THRESH_PEND bits it touches cannot be set until the object engine
  exists.
- The tracker test `hot_lines_fair` fails and is listed as a known issue
  (xfail). It asks that four hot lines each issue within 8 cycles of being
  ready, and the round robin over entries gives up to 10. The specification
  sets no such bound.
- The home agent has about 2,000 flops and the tracker about 6,900, against
  850 and 6,300 in the plan's estimate. The area is still far below the
  target.
- Our simulation model of `fakeram_256x128` returns X as read data after a
  write cycle, which is stricter than the macro promises.
