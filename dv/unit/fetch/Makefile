# lg_fetch unit tests in Verilator
ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/fetch
$(shell mkdir -p $(BUILD))
RTL   := $(ROOT)/rtl
SRC   := $(RTL)/common/lg_fifo.v $(RTL)/common/lg_rr_arb.v $(RTL)/common/lg_ram_1r1w.v \
         $(RTL)/common/lg_lowest.v $(RTL)/lg_fetch_port.v $(RTL)/lg_fetch.v
CHK   := $(ROOT)/dv/checkers/lg_fetch_checker.sv $(ROOT)/dv/checkers/lg_fifo_formal_sva.sv \
         $(ROOT)/dv/checkers/lg_rr_arb_formal_sva.sv $(ROOT)/dv/checkers/lg_fetch_port_formal_sva.sv \
         $(ROOT)/dv/checkers/lg_fetch_port_progress_sva.sv
TESTS := random corners huge cap errors reset orphan progress geometry stream_reserve abort_first orphan_stages
SEEDS ?= 1 2

include ../verilator.mk
VFLAGS := $(VERILATE) -I$(RTL) $(ROOT)/syn/lint_waivers.vlt $(ROOT)/syn/lint_waivers_tb.vlt tb_waivers.vlt

.PHONY: build test lint clean

build: $(BUILD)/tb_fetch

test: build
	@pass=0; fail=0; \
	for t in $(TESTS); do for s in $(SEEDS); do \
	    if $(BUILD)/tb_fetch +test=$$t +seed=$$s $(call seed_args,$$s) > $(BUILD)/$$t.$$s.log 2>&1 && grep -q "1 passed" $(BUILD)/$$t.$$s.log; then \
	        pass=$$((pass+1)); echo "PASS $$t seed $$s: $$(grep -h 'rows (\|reset at\|^orphans\|^progress\|^geometry\|^stream_reserve\|^abort_first\|^orphan_stages' $(BUILD)/$$t.$$s.log | tr '\n' ' ')"; \
	    else \
	        fail=$$((fail+1)); echo "FAIL $$t seed $$s (log $(BUILD)/$$t.$$s.log)"; grep -m5 'ERROR\|%Error' $(BUILD)/$$t.$$s.log; \
	    fi; \
	done; done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

$(BUILD)/tb_fetch: tb_fetch.sv tb_waivers.vlt $(SRC) $(CHK)
	@mkdir -p $(BUILD)
	$(VFLAGS) --top-module tb_fetch -Mdir $(BUILD)/obj -o $@ $(SRC) $(CHK) tb_fetch.sv

lint:
	verilator --lint-only -Wall -I$(RTL) --top-module lg_fetch $(SRC)
	slang -q -I$(RTL) --top lg_fetch $(SRC) $(CHK)

clean:
	rm -rf $(BUILD)
