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
