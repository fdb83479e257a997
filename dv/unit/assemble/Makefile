# lg_assemble unit tests in Verilator
ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/assemble
$(shell mkdir -p $(BUILD))
RTL   := $(ROOT)/rtl
SRC   := $(RTL)/common/lg_fifo.v $(RTL)/common/lg_rr_arb.v $(RTL)/common/lg_ram_1r1w.v $(RTL)/common/lg_job_ctx.v \
         $(RTL)/lg_assemble_land.v $(RTL)/lg_assemble_window.v $(RTL)/lg_assemble_deliver.v \
         $(RTL)/lg_assemble.v
CHK   := $(ROOT)/dv/checkers/lg_assemble_checker.sv $(ROOT)/dv/checkers/lg_abort_hold.sv \
         $(ROOT)/dv/checkers/lg_job_ctx_chk.sv $(ROOT)/dv/checkers/lg_job_ctx_bind.sv \
         $(ROOT)/dv/checkers/lg_assemble_abort_sva.sv \
         lg_assemble_abort_bind.sv
TESTS := strict relaxed errors corners abort aborts abort_young banks busy busyrate reset rate landrate update \
         early_end early_end_relaxed early_end_abort
SEEDS ?= 1 2

include ../verilator.mk
VFLAGS := $(VERILATE) -I$(RTL) $(ROOT)/syn/lint_waivers.vlt $(ROOT)/syn/lint_waivers_tb.vlt tb_waivers.vlt

.PHONY: build test lint clean

build: $(BUILD)/tb_assemble

test: build
	@pass=0; fail=0; \
	for t in $(TESTS); do for s in $(SEEDS); do \
	    if $(BUILD)/tb_assemble +test=$$t +seed=$$s $(call seed_args,$$s) > $(BUILD)/$$t.$$s.log 2>&1 && grep -q "1 passed" $(BUILD)/$$t.$$s.log; then \
	        pass=$$((pass+1)); echo "PASS $$t seed $$s: $$(grep -h 'rate:\|chunks checked\|reset at\|walks:\|abort:' $(BUILD)/$$t.$$s.log | tr '\n' ' ')"; \
	    else \
	        fail=$$((fail+1)); echo "FAIL $$t seed $$s (log $(BUILD)/$$t.$$s.log)"; grep -m5 'ERROR\|%Error' $(BUILD)/$$t.$$s.log; \
	    fi; \
	done; done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

$(BUILD)/tb_assemble: tb_assemble.sv tb_waivers.vlt $(SRC) $(CHK)
	@mkdir -p $(BUILD)
	$(VFLAGS) --top-module tb_assemble -Mdir $(BUILD)/obj -o $@ $(SRC) $(CHK) tb_assemble.sv

lint:
	verilator --lint-only -Wall -I$(RTL) $(ROOT)/syn/lint_waivers.vlt --top-module lg_assemble $(SRC)
	slang -q -I$(RTL) --top lg_assemble $(SRC) $(CHK)

clean:
	rm -rf $(BUILD)
