# Verilator settings shared by the unit testbenches
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator

# Random initial state: every variable without a reset starts from the run's seed
RANDOM_INIT := --x-assign unique --x-initial unique
# One object per generated file, so that a mutant build compiles again only
# the files its fault changes
VERILATE    := $(VERILATOR) --binary --timing --assert -O2 -Wall $(RANDOM_INIT) -j $(JOBS) \
               --output-groups 0

# Run-time arguments for one seed
seed_args    = +verilator+rand+reset+2 +verilator+seed+$(1)

# Coverage builds (COVERAGE=1) add line, branch and cover-property counters.
# Every run writes its own data file under $(BUILD)/coverage, and the build
# must name its own folder so that it never replaces the normal testbench.
ifeq ($(COVERAGE),1)
ifneq ($(origin BUILD),command line)
$(error COVERAGE=1 needs its own build folder, for example BUILD=$(ROOT)/build/cov/unit/NAME)
endif
COVERAGE_DIR := $(BUILD)/coverage
$(shell mkdir -p $(COVERAGE_DIR))
# Coverage builds compile at -O0, as the top-level testbench does, because
# GCC at its default -Os spends minutes on each large file with the counters
VERILATE    += --coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O0
seed_args   += +verilator+coverage+file+$$(mktemp --tmpdir=$(COVERAGE_DIR) --suffix=.dat run.XXXXXX)
endif
