# Register and reconfiguration unit tests in Verilator
ROOT    := $(abspath ../../..)
RTL     := $(ROOT)/rtl
BUILD   ?= $(ROOT)/build/regs
$(shell mkdir -p $(BUILD))
SEED    ?= 1

SRC     := $(RTL)/lg_regs.v $(RTL)/lg_regs_tables.v $(RTL)/lg_reconf.v $(RTL)/common/lg_ram_1r1w.v
TB      := tb_regs.sv lg_regs_chk.sv lg_reconf_chk.sv $(ROOT)/dv/checkers/lg_regs_tables_formal_sva.sv
include ../verilator.mk
VFLAGS  := $(VERILATE) -CFLAGS -O0 -Wall lint_waivers.vlt \
           -I$(RTL) -I. --top-module tb_regs
REDUCED := +define+LG_HAS_CACHE=0 +define+LG_HAS_UPDATE=0 +define+TB_NO_CACHE
LINT    := verilator --lint-only -Wall -I$(RTL)

.PHONY: build test lint clean

build: $(BUILD)/tb_default $(BUILD)/tb_reduced

test: build
	@rm -f $(BUILD)/results.txt
	@$(BUILD)/tb_default +seed=$(SEED) $(call seed_args,$(SEED)) > $(BUILD)/default.log 2>&1; echo "default $$?" >> $(BUILD)/results.txt
	@$(BUILD)/tb_reduced +seed=$(SEED) $(call seed_args,$(SEED)) > $(BUILD)/reduced.log 2>&1; echo "reduced $$?" >> $(BUILD)/results.txt
	@grep -h "^FAIL\|error in\|Assertion\|%Error" $(BUILD)/default.log $(BUILD)/reduced.log || true
	@for log in $(BUILD)/default.log $(BUILD)/reduced.log; do \
	    grep -h " passed, .* failed$$" $$log || echo "0 passed, 1 failed"; \
	done | awk '{p += $$1; f += $$3} END {printf "%d passed, %d failed\n", p, f}'
	@! grep -qv " 0$$" $(BUILD)/results.txt

lint:
	@for m in lg_regs lg_reconf; do \
	    $(LINT) --top-module $$m $(SRC) || exit 1; \
	    $(LINT) --top-module $$m $(REDUCED) $(SRC) || exit 1; \
	    slang -q -I$(RTL) --top $$m $(SRC) || exit 1; \
	    slang -q -I$(RTL) -DLG_HAS_CACHE=0 -DLG_HAS_UPDATE=0 --top $$m $(SRC) || exit 1; \
	done

$(BUILD)/tb_default: $(SRC) $(TB) tb_regs_cases.svh lint_waivers.vlt
	$(VFLAGS) -Mdir $(BUILD)/obj_default -o $@ $(SRC) $(TB)

$(BUILD)/tb_reduced: $(SRC) $(TB) tb_regs_cases.svh lint_waivers.vlt
	$(VFLAGS) $(REDUCED) -Mdir $(BUILD)/obj_reduced -o $@ $(SRC) $(TB)

clean:
	rm -rf $(BUILD)
