# Hogchoker-BPU

TOP            = hc_bpu_top
FILELIST       = rtl/hc_bpu.f
MACRO_FILELIST = rtl/hc_bpu_macros.f
ITP_TOP        = hc_itp_top
ITP_FILELIST   = rtl/hc_itp.f
INCLUDE        = rtl/include

require = $(if $(shell command -v $(1) 2>/dev/null),,$(error $(1) is not on PATH))

# Lint
# Verilator runs without --top-module so that modules not yet reached from
# the top are linted too. Any such module shows up as MULTITOP.
VERILATOR_LINT = verilator --lint-only -Wall -I$(INCLUDE) lint/verilator.vlt

# slang unused-signal checks are off because they can only be waived per file.
# Verilator's UNUSED checks cover the same ground with per-signal waivers.
# arith-op-mismatch is off because it flags every part-select base of the form
# index * WIDTH with an integer localparam, which is plain Verilog-2005.
SLANG_LINT = slang -q -Weverything -Werror -Wno-unused -Wno-arith-op-mismatch \
             -I$(INCLUDE)

# Elaboration
# Yosys keeps the behavioral RAMs as memory cells and never maps them here, so
# the default build is read as it ships and the whole run takes seconds.
ELAB_CHECKS = proc; \
              check -assert; \
              flatten; \
              opt_clean; \
              check -assert; \
              select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr

# Layout builds
# pnr.mk lays several units out on their own at reduced sizes. make lint and
# make elab check each of them as the flow reads it, with the defines and
# parameters that syn/pnr_params.sh takes from pnr.mk, plus SYNTHESIS, which
# the flow defines itself. Like the flow, elab blackboxes the macros.
# slang and the flow skip a -G name that the top does not have, so a misspelt
# name in pnr.mk would lay out the default size. Verilator stops on one, and
# that fails lint.
PNR_BUILDS = bash syn/pnr_params.sh
MACROS = $(basename $(notdir $(filter %.v,$(shell cat $(MACRO_FILELIST)))))

.PHONY: help lint elab test ci

help:
	@echo "make lint   Verilator -Wall and slang on the default and macro builds of the BPU and the indirect-target predictor and on each unit at its layout size"
	@echo "make elab   Yosys elaboration of the default builds of the BPU and the indirect-target predictor and of each unit at its layout size, fails on latches, loops, undriven or multiply driven nets"
	@echo "make test   model self-test, trace replay, unit testbenches and top-level tests, the last with coverage"
	@echo "make coverage RTL line, branch and toggle coverage and the cover points of the top-level run, report in build/coverage/report.txt"
	@echo "make ci     lint, elab, gates-rtl, test, formal, coverage and mutants, as run in CI"
	@echo "make mutants one-line RTL faults against their tests, fails on a survivor not proved or waived"
	@echo "make formal SymbiYosys proofs in formal/, fails on any failed, unknown or timed-out task"
	@echo "make synth  ORFS synthesis on ASAP7 and slow-corner timing of the BPU and the predictor, reports in build/syn and build/syn_itp"
	@echo "make gates-rtl the gate-level testbenches of the BPU and the predictor on the RTL in Icarus, four-state, logs in build/gates_rtl"
	@echo "make gates  Icarus tests of the synthesized netlists of the BPU and the predictor from unknown state, logs in build/gates"
	@echo "make gates-top top-level tests with the synthesized netlists of the BPU and the predictor beside the RTL, logs in build/gates_top"
	@echo "make pnr    gates, then ORFS place and route of every unit and of the predictor, summary in build/pnr/summary.txt"

lint: $(FILELIST) $(ITP_FILELIST) $(MACRO_FILELIST)
	$(call require,verilator)
	$(call require,slang)
	$(VERILATOR_LINT) -f $(FILELIST)
	$(VERILATOR_LINT) +define+HC_ASAP7 -f $(FILELIST) -f $(MACRO_FILELIST)
	$(SLANG_LINT) --top $(TOP) -f $(FILELIST)
	$(SLANG_LINT) --top $(TOP) -DHC_ASAP7 -f $(FILELIST) -f $(MACRO_FILELIST)
	$(VERILATOR_LINT) -f $(ITP_FILELIST)
	$(VERILATOR_LINT) +define+HC_ASAP7 -f $(ITP_FILELIST) -f $(MACRO_FILELIST)
	$(SLANG_LINT) --top $(ITP_TOP) -f $(ITP_FILELIST)
	$(SLANG_LINT) --top $(ITP_TOP) -DHC_ASAP7 -f $(ITP_FILELIST) -f $(MACRO_FILELIST)
	@builds=$$($(PNR_BUILDS)) || exit 1; \
	echo "$$builds" | while read -r unit args; do \
	  echo "lint: $$unit $$args"; \
	  $(VERILATOR_LINT) -DSYNTHESIS $$args --top-module $$unit -f $(FILELIST) -f $(MACRO_FILELIST) || exit 1; \
	  $(SLANG_LINT) -DSYNTHESIS $$args --top $$unit -f $(FILELIST) -f $(MACRO_FILELIST) || exit 1; \
	done

# Yosys 0.69 with slang died once by SIGSEGV in make elab on a tree that then
# passed 55 runs in a row, so a Yosys run killed by a signal is started once
# more, with a message. A second such death, or any other error, fails.
ELAB_YOSYS = elab_yosys() { \
	  TMPDIR=/tmp yosys -q -p "$$1"; status=$$?; \
	  if [ $$status -gt 128 ]; then \
	    echo "elab: yosys died by signal $$((status - 128)), running it once more"; \
	    TMPDIR=/tmp yosys -q -p "$$1"; status=$$?; \
	  fi; \
	  return $$status; \
	}

elab: $(FILELIST) $(ITP_FILELIST) $(MACRO_FILELIST)
	$(call require,yosys)
	@$(ELAB_YOSYS); \
	elab_yosys "read_slang -I$(INCLUDE) -f $(FILELIST) --top $(TOP); \
	  hierarchy -check -top $(TOP); $(ELAB_CHECKS)" || exit 1; \
	echo "elab: $(ITP_TOP)"; \
	elab_yosys "read_slang -I$(INCLUDE) -f $(ITP_FILELIST) --top $(ITP_TOP); \
	  hierarchy -check -top $(ITP_TOP); $(ELAB_CHECKS)" || exit 1; \
	builds=$$($(PNR_BUILDS)) || exit 1; \
	echo "$$builds" | while read -r unit args; do \
	  echo "elab: $$unit $$args"; \
	  elab_yosys "read_slang -I$(INCLUDE) -DSYNTHESIS $$args -f $(FILELIST) -f $(MACRO_FILELIST) \
	    $(addprefix --blackboxed-module ,$(MACROS)) --top $$unit; \
	    hierarchy -check -top $$unit; $(ELAB_CHECKS)" || exit 1; \
	done

# Tests
# Every script prints its own 'N passed, N failed' line and exits non-zero on
# any failure. The scripts run side by side, and test collects the totals so
# that one line closes the run. The top-level tests take longest, so they
# start right after the short trace check, ahead of the other scripts.
JOBS ?= $(shell nproc)

TEST_SCRIPTS = dv/run_tests.sh \
               dv/model/run_selftest.sh \
               dv/unit/ghr/run.sh \
               dv/unit/ftq/run.sh \
               dv/unit/upd/run.sh \
               dv/unit/updt/run.sh \
               dv/unit/itpupd/run.sh

test:
	$(call require,verilator)
	$(call require,g++)
	$(call require,python3)
	@bash scripts/run_all.sh $(JOBS) dv/scripts/build_traces.sh:--check $(TEST_SCRIPTS)

# Mutants
# Every mutant is built and tested in its own copy under build/mutants.
MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants
mutants:
	$(call require,verilator)
	$(call require,python3)
	$(call require,sby)
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) --timeout 900

# Coverage
# The top-level tests of make test run on a coverage build in build/coverage.
# The script merges the data of that run when its manifest matches the tree
# and the whole test list, and otherwise runs the tests again itself.
.PHONY: coverage
coverage:
	$(call require,verilator)
	$(call require,verilator_coverage)
	$(call require,python3)
	python3 scripts/coverage.py

# Formal
# Each .sby file runs all of its tasks in build/formal. sby exits non-zero on a
# failed, unknown, timed-out or broken task, and that stops the target.
FORMAL_JOBS = $(patsubst formal/%.sby,formal-%,$(wildcard formal/*.sby))

.PHONY: formal $(FORMAL_JOBS)
formal: $(FORMAL_JOBS)

$(FORMAL_JOBS): formal-%:
	$(call require,sby)
	$(call require,yosys)
	@mkdir -p build/formal
	cd formal && TMPDIR=/tmp sby -f --prefix $(CURDIR)/build/formal/$* $*.sby

# The short checks go first. Tests and proofs then share the cores, coverage
# merges the data that the top-level tests left, and the mutants, which use
# every core on their own, come last. Verilator builds go
# through ccache where it is installed, in a cache under build/, so that the
# mutant copies recompile only the C++ that their fault changed.
CI_CACHE = $(if $(shell command -v ccache 2>/dev/null),OBJCACHE=ccache CCACHE_DIR=$(CURDIR)/build/ccache \
           CCACHE_BASEDIR=$(CURDIR) CCACHE_NOHASHDIR=1)

ci:
	$(MAKE) -j$(JOBS) lint elab gates-rtl
	$(CI_CACHE) $(MAKE) -j$(JOBS) test formal
	$(CI_CACHE) $(MAKE) coverage
	$(MAKE) mutants

# Synthesis
# Needs FLOW_HOME pointing at the OpenROAD flow scripts. SYNTH_TOPS picks the
# tops, which run one after another, and their run times are in the sign-off
# document, section Synthesis.
SYNTH_TOPS ?= $(ITP_TOP) $(TOP)

.PHONY: synth
synth:
	$(call require,yosys)
	$(call require,openroad)
	$(call require,python3)
	bash syn/synth.sh $(SYNTH_TOPS)

# Gate level on the RTL
# The testbenches of make gates, with their unknown idle payloads, run on the
# RTL and the macro models in Icarus. Verilator is two-state, so this is the
# only CI check that sees X on the ports. Both testbenches run, and either
# failure fails the target.
.PHONY: gates-rtl
gates-rtl:
	$(call require,iverilog)
	$(call require,vvp)
	@mkdir -p build/gates_rtl
	iverilog -g2005 -DSYNTHESIS -DHC_ASAP7 -s tb_gates -o build/gates_rtl/tb_gates.vvp \
	  -f $(FILELIST) -f $(MACRO_FILELIST) dv/gates/tb_gates.v
	iverilog -g2005 -DSYNTHESIS -DHC_ASAP7 -s tb_gates_itp -o build/gates_rtl/tb_gates_itp.vvp \
	  -f $(ITP_FILELIST) -f $(MACRO_FILELIST) dv/gates/tb_gates_itp.v
	@status=0; \
	for bench in tb_gates:sim tb_gates_itp:itp_sim; do \
	  log=build/gates_rtl/$${bench#*:}.log; \
	  timeout 600 vvp -n build/gates_rtl/$${bench%:*}.vvp > $$log; \
	  result=$$?; tail -n 3 $$log; \
	  if [ $$result -ne 0 ] || grep -q '^FAIL' $$log || ! grep -q '^PASS' $$log; then \
	    echo "gates-rtl: failed, see $$log" >&2; status=1; fi; \
	done; \
	exit $$status

# Gate level and layout
# Both need FLOW_HOME, and pnr takes hours. GATES_TOPS picks the tops that
# gates synthesizes and tests one after another, and a failure of either
# fails the target. pnr runs the units and the predictor (hc_itp_top) one
# after another, each with its own work folder under build/pnr, and HC_UNITS
# picks a subset. NUM_CORES sets the threads of each OpenROAD step.
GATES_TOPS ?= $(ITP_TOP) $(TOP)

.PHONY: gates pnr
gates:
	$(call require,yosys)
	$(call require,openroad)
	$(call require,iverilog)
	$(call require,vvp)
	bash syn/gates.sh $(GATES_TOPS)

# Verilator builds the testbench with the netlists of build/syn and
# build/syn_itp, or with those that HC_NETLIST and HC_ITP_NETLIST name, each
# as a second instance compared port by port with its RTL. HC_GATES picks
# them (bpu, itp, or both by default).
.PHONY: gates-top
gates-top:
	$(call require,verilator)
	$(call require,g++)
	$(call require,perl)
	bash syn/gates_top.sh

# The units are laid out even when the gate-level test fails, and either
# failure fails the target.
pnr:
	$(call require,yosys)
	$(call require,openroad)
	$(call require,iverilog)
	$(call require,vvp)
	$(call require,python3)
	@status=0; \
	bash syn/gates.sh || status=1; \
	bash syn/pnr.sh || status=1; \
	exit $$status
