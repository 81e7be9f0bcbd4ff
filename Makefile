# Yeppoon-ASU build and sign-off targets

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:

BUILD    ?= build
NPROC    := $(shell nproc)
TOP      := asu_top
FILELIST := rtl/asu_top.f

# The macro's simulation model resolves the RAM wrapper wherever the RTL is elaborated
MACRO       := fakeram_256x128
MACRO_MODEL := dv/models/$(MACRO).sv

# Shipped builds, each with its top-level parameters (NAME=VALUE) and macros (NAME)
BUILDS          := full reduced
PARAMS_full     :=
DEFINES_full    :=
PARAMS_reduced  :=
DEFINES_reduced := ASU_REDUCED

build_options = $(addprefix -G,$(PARAMS_$(1))) $(addprefix -D,$(DEFINES_$(1)))

LINT_WAIVERS := lint/verilator.vlt
SLANG_OPTS   := lint/slang.f

SIM_OPT ?= -O0

MODELS        := $(basename $(notdir $(wildcard dv/model/*.m)))
MODEL_TIMEOUT ?= 300

# Synthesis takes one shipped build, the full one unless SYNTH_BUILD names another
SYNTH_BUILD ?= full
FLOW_CONFIG := $(CURDIR)/syn/config.mk
FLOW_WORK   := $(abspath $(BUILD))/synth-$(SYNTH_BUILD)
FLOW_RUN    := $(FLOW_WORK)/results/asap7/$(TOP)/base
FLOW_REPORT := $(FLOW_WORK)/reports/asap7/$(TOP)/base
FLOW        := env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(FLOW_CONFIG) WORK_HOME=$(FLOW_WORK) NUM_CORES=$(NPROC) \
  VERILOG_DEFINES="$(addprefix -D,$(DEFINES_$(SYNTH_BUILD)))"

need = command -v $(1) >/dev/null 2>&1 || { echo "error: $(1) not found on PATH" >&2; exit 1; }
need_file = test -f $(1) || { echo "error: $(1) is missing" >&2; exit 1; }

LINT_TARGETS  := $(addprefix lint-,$(BUILDS))
MODEL_TARGETS := $(addprefix model-,$(MODELS))

.PHONY: all lint lint-waivers lint-ecc-table $(LINT_TARGETS) test coverage elab $(ELAB_TARGETS) synth budgets feedthrough pnr pnr-report mutants formal model rumur $(MODEL_TARGETS) clean

all: lint test elab

# Lint

lint: $(LINT_TARGETS) lint-ecc-table
	@echo "lint: builds $(BUILDS) have no unwaived warning"

# The check matrix and its copies must be what the generator writes
lint-ecc-table:
	@$(call need,python3)
	python3 doc/ecc_matrix.py --check

# A waiver is a lint_off, -Wno- or --suppress line. Its reason is a comment on the same
# line or directly above its group of waivers.
lint-waivers:
	@$(call need_file,$(LINT_WAIVERS))
	@$(call need_file,$(SLANG_OPTS))
	@awk 'FNR == 1 { reason = 0 } \
	     /^[ \t]*$$/ { reason = 0; next } \
	     /^[ \t]*(\/\/|#)/ { reason = 1; next } \
	     /lint_off|^[ \t]*-Wno-|^[ \t]*--suppress/ && !reason && !/\/\// { \
	       printf "%s:%d: waiver without a reason\n", FILENAME, FNR; bad = 1 } \
	     END { exit bad }' $(LINT_WAIVERS) $(SLANG_OPTS)

# The assertion macros use the reset in disable iff, which Verilator counts as a
# synchronous use (SYNCASYNCNET). We check that rule in a second pass with the
# assertions compiled out.
$(LINT_TARGETS): lint-%: lint-waivers
	@$(call need,verilator)
	@$(call need,slang)
	@$(call need_file,$(MACRO_MODEL))
	@mkdir -p $(BUILD)/lint
	@echo "lint $*: verilator -Wall"
	@verilator --lint-only -Wall -Wno-SYNCASYNCNET $(LINT_WAIVERS) -f $(FILELIST) $(MACRO_MODEL) \
	  --top-module $(TOP) $(call build_options,$*) 2>&1 | tee $(BUILD)/lint/verilator-$*.log
	@echo "lint $*: verilator SYNCASYNCNET without assertions"
	@verilator --lint-only -Wno-lint -Wno-style -Wwarn-SYNCASYNCNET -DSYNTHESIS $(LINT_WAIVERS) \
	  -f $(FILELIST) $(MACRO_MODEL) --top-module $(TOP) $(call build_options,$*) \
	  2>&1 | tee $(BUILD)/lint/verilator-reset-$*.log
	@echo "lint $*: slang"
	@slang -f $(SLANG_OPTS) -f $(FILELIST) $(MACRO_MODEL) --top $(TOP) $(call build_options,$*) \
	  2>&1 | tee $(BUILD)/lint/slang-$*.log
	@grep -q '^Build succeeded: 0 errors, 0 warnings$$' $(BUILD)/lint/slang-$*.log || \
	  { echo "error: slang did not report a clean build of $*" >&2; exit 1; }

# Simulation

# make test, make coverage and make mutants compile the benches through ccache when it is
# installed, with the cache in the build folder, so a mutant build compiles only the C++
# files that its fault changed. Without ccache they build as before, only slower.
# Verilator builds the fast and the slow precompiled header with the same command,
# and GCC writes a different file each time, so every object gets a cache namespace
# of its own ($@ in Verilator's makefile). With one shared entry the objects built
# on the other header would always miss.
CCACHE := $(shell command -v ccache 2>/dev/null)

test coverage mutants: export OBJCACHE = $(if $(CCACHE),env CCACHE_NAMESPACE=$$@ ccache)
test coverage mutants: export CCACHE_DIR = $(abspath $(BUILD))/ccache

no_cache_note = test -n "$(CCACHE)" || echo "note: ccache not found, benches build without a compiler cache"

# The top and unit benches are built with coverage in make test as well, and each test
# leaves its data beside its bench's build. make coverage in the same build folder then
# builds and runs only what changed since. The reduced and four-cluster benches run the
# same RTL as the top bench, so they are measured only when BENCH names them.
COVERAGE_BUILD   := $(BUILD)/coverage
COVERAGE_EXCLUDE := reduced,group

run_tests = python3 dv/run_tests.py --build $(BUILD) -j $(NPROC) --opt=$(SIM_OPT) --coverage

test:
	@$(call need,python3)
	@$(call need,verilator)
	@$(no_cache_note)
	$(run_tests) --coverage-exclude $(COVERAGE_EXCLUDE)$(if $(BENCH), --bench $(BENCH))$(if $(TEST), --test $(TEST))$(if $(SAVE_TIMES), --save-times)

# A failing test is reported by make test, and its data still counts here. A test that
# left no data fails the coverage run, unless it is marked xfail and failed.
coverage:
	@$(call need,python3)
	@$(call need,verilator)
	@$(call need,verilator_coverage)
	@$(no_cache_note)
	@mkdir -p $(COVERAGE_BUILD)
	@rm -f $(COVERAGE_BUILD)/data.txt $(COVERAGE_BUILD)/merged.dat
	@status=0; $(run_tests) --reuse --data-list $(COVERAGE_BUILD)/data.txt \
	  $(if $(BENCH),--bench $(BENCH),--exclude $(COVERAGE_EXCLUDE))$(if $(TEST), --test $(TEST)) || status=$$?; \
	  test $$status -eq 0 || echo "coverage: some tests failed, see make test"
	@test -s $(COVERAGE_BUILD)/data.txt || { echo "error: no test was run for coverage" >&2; exit 1; }
	@missing=$$(while read -r data; do test -s "$$data" || echo "$$data"; done < $(COVERAGE_BUILD)/data.txt); \
	  test -z "$$missing" || { echo "error: no coverage data in" $$missing >&2; exit 1; }
	@verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $$(cat $(COVERAGE_BUILD)/data.txt)
	@verilator_coverage --annotate $(COVERAGE_BUILD)/annotated --annotate-min 1 \
	  $(COVERAGE_BUILD)/merged.dat >/dev/null
	@echo "coverage: annotated sources in $(COVERAGE_BUILD)/annotated"
	python3 dv/coverage/report.py $(COVERAGE_BUILD)/merged.dat

# Elaboration checks

ELAB_LATCHES := t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr t:$$_DLATCH_* t:$$_DLATCHSR_* t:$$_SR_*

elab_script = \
  read_slang --top $(TOP) -f $(FILELIST) $(MACRO_MODEL) --blackboxed-module $(MACRO) \
    $(call build_options,$(1)); \
  hierarchy -check -top $(TOP); \
  proc; \
  flatten; \
  select -assert-none $(ELAB_LATCHES); \
  check -assert; \
  tee -q -o $(BUILD)/elab/stat-$(1).txt stat

ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

elab: $(ELAB_TARGETS)

# read_slang turns a latch inferred in always_comb into a feedback loop, which
# check -assert reports as a logic loop.
$(ELAB_TARGETS): elab-%:
	@$(call need,yosys)
	@$(call need_file,$(MACRO_MODEL))
	@mkdir -p $(BUILD)/elab
	@TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys-$*.log -p '$(call elab_script,$*)' >/dev/null || \
	  { grep -E -i -A4 'warning|error' $(BUILD)/elab/yosys-$*.log >&2; \
	    echo "error: elaboration checks of $* failed, see $(BUILD)/elab/yosys-$*.log" >&2; exit 1; }
	@cells=$$(awk '/ cells$$/ && NF == 2 { print $$1; exit }' $(BUILD)/elab/stat-$*.txt); \
	  test -n "$$cells" || { echo "error: no cell count in $(BUILD)/elab/stat-$*.txt" >&2; exit 1; }; \
	  echo "elab $*: $(TOP) read by read_slang from $(FILELIST), $(MACRO) as a black box"; \
	  echo "elab $*: hierarchy complete, processes lowered, flattened to $$cells cells"; \
	  echo 'elab $*: no latch cell ($(ELAB_LATCHES))'; \
	  echo "elab $*: no logic loop, undriven net or input, or multiply driven net (check -assert)"

# Synthesis on ASAP7, outside CI

synth:
	@$(call need,yosys)
	@$(call need,openroad)
	@$(call need,sta)
	@$(call need,python3)
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "error: FLOW_HOME does not point at the OpenROAD flow" >&2; exit 1; }
	@mkdir -p $(FLOW_WORK)
	rm -f $(FLOW_RUN)/1_* $(FLOW_REPORT)/synth_* $(FLOW_WORK)/timing.rpt $(FLOW_WORK)/summary.txt
	TMPDIR=/tmp $(FLOW) synth 2>&1 | tee $(FLOW_WORK)/flow.log
	@libs=$$($(FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: *//p'); \
	  test -n "$$libs" || { echo "error: the flow reported no LIB_FILES" >&2; exit 1; }; \
	  LIB_FILES="$$libs" NETLIST=$(FLOW_RUN)/1_2_yosys.v SDC_FILE=syn/constraints.sdc TOP=$(TOP) \
	  sta -no_init -no_splash -exit syn/timing.tcl > $(FLOW_WORK)/timing.rpt 2>&1 || \
	  { tail -n 20 $(FLOW_WORK)/timing.rpt >&2; echo "error: timing run failed" >&2; exit 1; }
	@macro_lib=$$($(FLOW) -s print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS: *//p'); \
	  python3 syn/synth_report.py $(FLOW_REPORT)/synth_stat.txt $(FLOW_WORK)/timing.rpt $$macro_lib \
	  | tee $(FLOW_WORK)/summary.txt

# Port budgets of the layout pieces, from the netlist of make synth (full build)

BUDGETS     := syn/budgets.tcl
SYNTH_FULL  := $(abspath $(BUILD))/synth-full
SYNTH_NETLIST := $(SYNTH_FULL)/results/asap7/$(TOP)/base/1_2_yosys.v

budgets:
	@$(call need,sta)
	@$(call need_file,$(SYNTH_NETLIST))
	@libs=$$($(FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: *//p'); \
	  test -n "$$libs" || { echo "error: the flow reported no LIB_FILES" >&2; exit 1; }; \
	  LIB_FILES="$$libs" NETLIST=$(SYNTH_NETLIST) SDC_FILE=syn/constraints.sdc BUDGETS=$(BUDGETS).new \
	  sta -no_init -no_splash -exit syn/budget.tcl > $(SYNTH_FULL)/budget.log 2>&1 || \
	  { tail -n 20 $(SYNTH_FULL)/budget.log >&2; echo "error: budget run failed" >&2; exit 1; }
	@mv $(BUDGETS).new $(BUDGETS)
	@echo "budgets: $(BUDGETS) written from $(SYNTH_NETLIST)"

FEEDTHROUGH := $(SYNTH_FULL)/feedthrough.txt

feedthrough:
	@$(call need,sta)
	@$(call need_file,$(SYNTH_NETLIST))
	@mkdir -p $(SYNTH_FULL)
	@libs=$$($(FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: *//p'); \
	  test -n "$$libs" || { echo "error: the flow reported no LIB_FILES" >&2; exit 1; }; \
	  LIB_FILES="$$libs" NETLIST=$(SYNTH_NETLIST) SDC_FILE=syn/constraints.sdc FEEDTHROUGH=$(FEEDTHROUGH).new \
	  sta -no_init -no_splash -exit syn/feedthrough.tcl > $(SYNTH_FULL)/feedthrough.log 2>&1 || \
	  { tail -n 20 $(SYNTH_FULL)/feedthrough.log >&2; echo "error: feedthrough run failed" >&2; exit 1; }
	@grep -q '^$(words $(PIECES)) pieces, ' $(FEEDTHROUGH).new || \
	  { echo "error: the feedthrough table does not cover the $(words $(PIECES)) pieces" >&2; exit 1; }
	@mv $(FEEDTHROUGH).new $(FEEDTHROUGH)
	@echo "feedthrough: paths of $(SYNTH_NETLIST), also in $(FEEDTHROUGH)"
	@cat $(FEEDTHROUGH)

# Layout on ASAP7, outside CI. The whole instance is far above the cell count
# the flow lays out, so each unit is a piece of its own (asu_sobj with its
# waiter pool and the macro). make pnr UNIT=<piece> runs one piece.

PIECES    := tracker mon sobj own resp csr alu ingress dma link
PNR_CORES ?= $(NPROC)
PNR_RUN   := $(or $(UNIT),$(PIECES))

pnr_flow = TMPDIR=/tmp env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(FLOW_CONFIG) WORK_HOME=$$work UNIT=$$piece NUM_CORES=$(PNR_CORES)

pnr:
	@$(call need,yosys)
	@$(call need,openroad)
	@$(call need,python3)
	@$(call need_file,$(BUDGETS))
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "error: FLOW_HOME does not point at the OpenROAD flow" >&2; exit 1; }
	@$(if $(filter-out $(PIECES),$(PNR_RUN)),echo "error: UNIT must be one of $(PIECES)" >&2; exit 1)
	@status=0; for piece in $(PNR_RUN); do \
	  work=$(abspath $(BUILD))/pnr-$$piece; \
	  rm -rf $$work; mkdir -p $$work; \
	  echo "pnr $$piece: flow log in $$work/flow.log"; \
	  start=$$SECONDS; \
	  if ! $(pnr_flow) > $$work/flow.log 2>&1; then \
	    echo "error: flow of $$piece failed, see $$work/flow.log" >&2; status=1; continue; fi; \
	  echo "pnr $$piece: flow finished in $$(( (SECONDS - start) / 60 )) min"; \
	  $(MAKE) --no-print-directory pnr-report UNIT=$$piece || status=1; \
	done; \
	exit $$status

# Sign-off figures of a piece whose flow has finished
pnr-report:
	@test -n "$(UNIT)" || { echo "error: pnr-report needs UNIT" >&2; exit 1; }
	@work=$(abspath $(BUILD))/pnr-$(UNIT); piece=$(UNIT); \
	  $(pnr_flow) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff \
	    > $$work/signoff.log 2>&1 || \
	    { tail -n 20 $$work/signoff.log >&2; echo "error: sign-off run of $(UNIT) failed" >&2; exit 1; }; \
	  python3 syn/pnr_report.py $(UNIT) $$work | tee $$work/summary.txt

# Gate-level simulation of the synthesized full instance, outside CI. The cell
# models are read where the flow keeps them.

GLS_WORK    := $(BUILD)/gls
GLS_STDCELL  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    = $(sort $(wildcard $(GLS_STDCELL)/*RVT*.v)) $(GLS_STDCELL)/empty.v
GLS_FLOPS   := dv/models/asap7_flops.v
GLS_TESTS   ?= gls_smoke link_member
GLS_JOBS    ?= 4
GLS_TIMEOUT ?= 7200

.PHONY: gls gls-netlist gls-reset gls-test

gls: gls-netlist
	@status=0; \
	  $(MAKE) --no-print-directory gls-reset || status=1; \
	  $(MAKE) --no-print-directory gls-test || status=1; \
	  exit $$status

gls-netlist:
	@test -f $(SYNTH_NETLIST) || \
	  { echo "error: no netlist at $(SYNTH_NETLIST), run make synth BUILD=$(BUILD) first" >&2; exit 1; }
	@test -n "$(FLOW_HOME)" && test -f $(GLS_STDCELL)/empty.v || \
	  { echo "error: FLOW_HOME does not point at the OpenROAD flow with the ASAP7 cell models" >&2; exit 1; }

# Every flop starts at X in Icarus, the inputs stay idle
gls-reset: gls-netlist
	@$(call need,iverilog)
	@$(call need,vvp)
	@mkdir -p $(GLS_WORK)
	@echo "gls reset: Icarus from X, log in $(GLS_WORK)/reset.log"
	@iverilog -g2012 -s tb_gls_reset -Irtl -o $(GLS_WORK)/tb_gls_reset.vvp rtl/asu_pkg.sv \
	  $(MACRO_MODEL) $(GLS_CELLS) $(SYNTH_NETLIST) dv/gls/tb_gls_reset.sv > $(GLS_WORK)/iverilog.log 2>&1 || \
	  { grep -v 'ifnone with an edge' $(GLS_WORK)/iverilog.log | tail -n 20 >&2; \
	    echo "error: Icarus did not compile the netlist" >&2; exit 1; }
	@status=0; timeout $(GLS_TIMEOUT) vvp -n $(GLS_WORK)/tb_gls_reset.vvp > $(GLS_WORK)/reset.log 2>&1 || status=$$?; \
	  grep -E '^(unknown|PASS|FAIL)' $(GLS_WORK)/reset.log || true; \
	  errors=$$(grep -c '^ERROR' $(GLS_WORK)/reset.log || true); \
	  if [ $$status -ne 0 ]; then echo "error: vvp ended with status $$status" >&2; exit 1; fi; \
	  if [ $$errors -ne 0 ]; then grep -m 1 '^ERROR' $(GLS_WORK)/reset.log >&2; \
	    echo "error: $$errors errors from the models, see $(GLS_WORK)/reset.log" >&2; exit 1; fi; \
	  grep -q '^PASS' $(GLS_WORK)/reset.log || { echo "error: the reset check did not pass" >&2; exit 1; }

# Top-level tests with the netlist in place of the RTL asu_top, each with the seed and
# plusargs of its first line in the tests list. Verilator takes the platform's
# combinational cells and our models of the flops.
gls-test: gls-netlist
	@test -n "$(strip $(GLS_TESTS))" || { echo "error: GLS_TESTS names no test" >&2; exit 1; }
	@$(call need,verilator)
	@$(call need_file,$(GLS_FLOPS))
	@mkdir -p $(GLS_WORK)
	@grep -v '^-f rtl/' dv/tb/files.f > $(GLS_WORK)/tb.f
	@echo "gls test: building tb_top on the netlist, log in $(GLS_WORK)/build.log"
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --x-assign unique --x-initial unique --timescale 1ps/1ps -Irtl rtl/asu_pkg.sv \
	  $(filter-out %_SEQ_RVT_TT_220101.v,$(GLS_CELLS)) $(GLS_FLOPS) \
	  $(SYNTH_NETLIST) -f $(GLS_WORK)/tb.f --top-module tb_top --Mdir $(GLS_WORK)/obj -j $(GLS_JOBS) \
	  -MAKEFLAGS "OPT_FAST=$(SIM_OPT) OPT_SLOW=$(SIM_OPT) OPT_GLOBAL=$(SIM_OPT)" \
	  > $(GLS_WORK)/build.log 2>&1 || \
	  { grep '%Error' $(GLS_WORK)/build.log | head -n 20 >&2; \
	    echo "error: tb_top did not build on the netlist" >&2; exit 1; }
	@status=0; for test in $(GLS_TESTS); do \
	  run=$$(awk -v test=$$test '$$1 == test { $$1 = ""; sub(/^ +/, ""); sub(/ xfail/, ""); print; exit }' \
	    dv/tb/tests.list); \
	  if [ -z "$$run" ]; then echo "error: $$test is not in dv/tb/tests.list" >&2; status=1; continue; fi; \
	  read -r seed plusargs <<< "$$run"; \
	  log=$(GLS_WORK)/$$test.log; \
	  echo "gls test: $$test seed $$seed$${plusargs:+ $$plusargs}, log in $$log"; \
	  start=$$SECONDS; result=0; \
	  timeout $(GLS_TIMEOUT) $(GLS_WORK)/obj/Vtb_top +test=$$test +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 $$plusargs > $$log 2>&1 || result=$$?; \
	  grep -E '^(responses|arms|TEST)' $$log || true; \
	  if [ $$result -ne 0 ]; then echo "error: $$test ended with status $$result" >&2; status=1; \
	  elif grep -q -E '%Error|%Fatal|Assertion failed|TEST FAILED' $$log || ! grep -q 'TEST PASSED' $$log; then \
	    echo "error: $$test failed on the netlist" >&2; status=1; \
	  else echo "gls test: $$test passed in $$((SECONDS - start)) s"; fi; \
	done; \
	exit $$status

# Mutants: deliberate test bugs applied to copies of the tree

mutants:
	@$(call need,python3)
	@$(call need,verilator)
	@$(call need,eqy)
	@$(no_cache_note)
	python3 dv/mutants/run.py --work $(BUILD)/mutants -j $(NPROC) --opt=$(SIM_OPT) \
	  --coverage-exclude $(COVERAGE_EXCLUDE)

# Formal proofs. Every task of every dv/formal/*.sby is one proof, and a proof
# passes only when SymbiYosys reports PASS before the timeout. At most one proof
# per core runs at a time, so the timeout measures a proof and not the crowd.
# The proofs start longest first, by the seconds in FORMAL_TIMES, so that a long
# proof does not start last and set the wall time alone. A proof missing from
# that file starts first. Each run writes its own times to $(BUILD)/formal/times.txt
# in the same form.

# The domain fields made the object engine's proofs larger, and sobj-order took
# about 1,400 s beside other jobs, so a proof may take up to 20 minutes.
FORMAL_TIMEOUT ?= 1200
FORMAL_TIMES   := dv/formal/times.txt

formal:
	@$(call need,sby)
	@$(call need,yosys)
	@$(call need_file,$(FORMAL_TIMES))
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.result
	@for file in dv/formal/*.sby; do \
	  name=$$(basename $$file .sby); \
	  tasks=$$(sby --dumptasks $$file); \
	  for task in $${tasks:-default}; do \
	    if [ -n "$$tasks" ]; then echo "$$name-$$task $$file $$task"; else echo "$$name $$file"; fi; \
	  done; \
	done > $(BUILD)/formal/proofs.txt
	@awk '/^#/ { next } FILENAME == ARGV[1] { seconds[$$1] = $$2; next } \
	  { print (($$1 in seconds) ? seconds[$$1] : 1000000), $$0 }' \
	  $(FORMAL_TIMES) $(BUILD)/formal/proofs.txt | sort -s -k1,1nr | cut -d ' ' -f 2- \
	  > $(BUILD)/formal/order.txt
	@while read -r proof file task <&3; do \
	  cfg=$$(sby --dumpcfg $$file $$task); \
	  mode=$$(awk '$$1 == "mode" { print $$2 }' <<< "$$cfg"); \
	  depth=$$(awk '$$1 == "depth" { print "depth " $$2 }' <<< "$$cfg"); \
	  if [ "$$mode" = prove ]; then depth="unbounded$${depth:+, induction $$depth}"; fi; \
	  log=$(abspath $(BUILD))/formal/$$proof.log; \
	  while [ $$(jobs -rp | wc -l) -ge $(NPROC) ]; do wait -n || true; done; \
	  ( start=$$SECONDS; \
	    (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(BUILD))/formal/$$proof \
	      $$(basename $$file) $$task) > $$log 2>&1 || true; \
	    if grep -q 'DONE (PASS' $$log; then result=PASS; else result=FAIL; fi; \
	    echo "formal $$proof: $$mode, $${depth:-unbounded}, $$result in $$((SECONDS - start)) s" \
	      > $(BUILD)/formal/$$proof.result ) 3<&- & \
	done 3< $(BUILD)/formal/order.txt; \
	wait
	@status=0; \
	echo "# Seconds per proof of make formal, NPROC=$(NPROC)" > $(BUILD)/formal/times.txt; \
	while read -r proof file task; do \
	  result=$(BUILD)/formal/$$proof.result; \
	  if [ -f $$result ]; then \
	    cat $$result; \
	    echo "$$proof $$(sed 's/.* in \([0-9]*\) s$$/\1/' $$result)" >> $(BUILD)/formal/times.txt; \
	  else echo "formal $$proof: no result"; status=1; fi; \
	  grep -q ', PASS in' $$result 2>/dev/null || status=1; \
	done < $(BUILD)/formal/proofs.txt; \
	test -s $(BUILD)/formal/proofs.txt || { echo "error: no proof found" >&2; status=1; }; \
	exit $$status

# Protocol models, outside CI

model: $(MODEL_TARGETS)
	@test -n "$(MODELS)" || { echo "error: no model found in dv/model" >&2; exit 1; }
	@echo "model: $(MODELS) found no error"

rumur:
	@command -v rumur >/dev/null 2>&1 || \
	  { apt-get update && DEBIAN_FRONTEND=noninteractive apt-get install -y rumur; }
	@$(call need,rumur)
	@$(call need,cc)

$(MODEL_TARGETS): model-%: rumur
	@mkdir -p $(BUILD)/model
	rumur --output $(BUILD)/model/$*.c dv/model/$*.m
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	@status=0; timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* >$(BUILD)/model/$*.log 2>&1 || status=$$?; \
	  tail -n 12 $(BUILD)/model/$*.log; \
	  if [ $$status -eq 124 ]; then echo "error: model $* ran past $(MODEL_TIMEOUT) s" >&2; exit 1; fi; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/model/$*.log; then \
	    echo "error: model $* failed, see $(BUILD)/model/$*.log" >&2; exit 1; fi

clean:
	rm -rf $(BUILD)
