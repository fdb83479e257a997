# Lagos-EGR build and test entry points
SHELL     := /bin/bash
BUILD     := build
BUILDS    := default nocache noupdate minimal
JOBS      ?= $(shell nproc)
SLANG     ?= slang
YOSYS     ?= yosys

# COVERAGE=1 makes lint and test use the coverage builds under build/cov/,
# which add line, branch and cover-point counters and the cover checkers
COVERAGE  ?= 0
COV_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage)

.PHONY: all lint lint-format elab test test-long coverage coverage-check model formal formal-full mutants mutants-ci mutants-eqy mutants-draw synth port-bits pnr gate-reset gate-test clean

all: lint elab test

# Verilator -Wall and slang on each shipped build
lint: lint-format $(addprefix lint-,$(BUILDS))

# Verible formatting of every RTL file, with the settings in syn/
lint-format:
	@status=0; for file in rtl/*.v rtl/*.vh rtl/common/*.v; do \
	    verible-verilog-format --flagfile=syn/verible_format.flags --verify "$$file" >/dev/null 2>&1 \
	        || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

# The Verilator half is the -Wall build of the build's top-level testbench,
# which make test then reuses (waivers in syn/lint_waivers*.vlt). With
# COVERAGE=1 it lints the coverage build that make test COVERAGE=1 runs.
lint-%:
	$(SLANG) -q -Werror --top lg_top -f rtl/lg_$*.f
	python3 dv/tests/run_tests.py --build $* --lint --jobs $(JOBS) $(COV_FLAGS)

# Yosys elaboration: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang --top lg_top -f rtl/lg_$*.f; tcl syn/elab_check.tcl" 

# Unit and top-level tests for CI. With COVERAGE=1 the same tests run on the
# coverage builds, each leaving its data for make coverage-check, and a
# simulation may take twice as long.
test:
	python3 dv/run_suite.py --set ci --jobs $(JOBS) $(if $(COV_FLAGS),--coverage --timeout 7200)

# The full set's measurements take up to an hour each, so an entry may take
# four hours here
test-long:
	python3 dv/run_suite.py --set long --jobs $(JOBS) --timeout 14400

# The CI sets on the coverage builds, then the check below. The table is
# printed even when a test fails.
coverage:
	@status=0; $(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	python3 dv/coverage/report.py || status=1; exit $$status

# Merge the data of the last make test COVERAGE=1 and check it: 90 % of the
# RTL's lines and branches and every cover point hit. Data missing for any
# run of the CI sets fails it.
coverage-check:
	python3 dv/coverage/report.py

# Murphi models of the tracker protocol, outside CI
model:
	JOBS=$(JOBS) bash dv/model/run.sh

# SymbiYosys proofs at small sizes, two tasks at a time (FORMAL_JOBS)
formal:
	bash dv/formal/run.sh

# Full-size bounded runs and unbounded attempts, outside CI. Several of them
# take 10 to 12 minutes alone, so each gets 30 minutes here.
formal-full:
	FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-1800} bash dv/formal/run.sh --full

# Deliberate one-line faults, each run against the test that should catch it,
# and the proofs of the rows marked equivalent
mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS) --timeout 3600

# The whole table, each row ending as the table says
mutants-ci:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS) --check --timeout 3600

# The equivalence proofs alone
mutants-eqy:
	python3 dv/mutants/run_eqy.py --jobs $(JOBS) --timeout 1800

mutants-draw:
	python3 dv/mutants/draw_mutants.py

# Synthesis and layout on ASAP7, outside CI. make synth times the whole
# engine, or the modules named in SYNTH_TOPS (for example lg_track).
synth:
	bash syn/run_synth.sh $(SYNTH_TOPS)

# Input and output port bits of lg_top and each unit, from the elaborated
# default build alone, in under a minute
port-bits:
	YOSYS=$(YOSYS) bash syn/port_bits.sh $(BUILD)/ports/port_bits.txt

# Every module of syn/pnr_units.txt, then the layout summary
pnr:
	bash syn/run_pnr.sh; status=$$?; bash syn/pnr_report.sh || status=1; exit $$status

# Gate-level runs of the synthesized netlists in Icarus, outside CI. The
# netlists are read from NETLIST_DIR as make synth leaves them. GATE_UNIT
# names one unit to check alone from reset, and GATE_MIX names units whose
# netlists run inside the RTL of the rest (see dv/gate/run.sh). gate-test
# runs the reset check first. gate-reset starts every flop from X, and
# gate-test from random values (GATE_INIT=x starts it from X), because a
# netlist from X can hold a reset counter at X (verification plan, Gate
# level).
NETLIST_DIR ?= $(BUILD)/pnr
GATE_CASE   ?= gate_gather_update
GATE_INIT   ?= random

# gate-reset also lists every netlist flop still X at the end of reset by RTL
# register, once the self-test has shown that this list catches a missing reset
gate-reset:
	python3 dv/gate/flop_check_selftest.py
	NETLIST_DIR=$(NETLIST_DIR) GATE_UNIT=$(GATE_UNIT) GATE_MIX="$(GATE_MIX)" GATE_INIT=x bash dv/gate/run.sh reset

gate-test:
	NETLIST_DIR=$(NETLIST_DIR) GATE_MIX="$(GATE_MIX)" GATE_INIT=$(GATE_INIT) bash dv/gate/run.sh case $(GATE_CASE)

clean:
	rm -rf $(BUILD)
