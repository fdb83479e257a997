# lg_cache unit tests in Verilator
ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/cache/unit
$(shell mkdir -p $(BUILD))
RTL   := $(ROOT)/rtl
SRC   := $(RTL)/common/lg_fifo.v $(RTL)/common/lg_drop_fifo.v $(RTL)/common/lg_ram_sp.v $(RTL)/common/lg_ram_1r1w.v \
         $(RTL)/lg_cache_fill.v $(RTL)/lg_cache_data.v $(RTL)/lg_cache.v
TESTS := skew same_set span r24 inv_range inv_race define uinv fill_uinv slverr orphan orphan_queue pass backlog hot_rate refill
SEEDS ?= 1 2

CHK   := $(ROOT)/dv/checkers/lg_cache_chk.sv $(ROOT)/dv/checkers/lg_cache_bind.sv $(ROOT)/dv/checkers/lg_drop_fifo_chk.sv
# Coverage builds also count the cache cover points of the verification plan
ifeq ($(COVERAGE),1)
CHK   += $(ROOT)/dv/checkers/lg_cover_cache_chk.sv $(ROOT)/dv/checkers/lg_cover_cache_bind.sv
endif

include ../verilator.mk
VFLAGS := $(VERILATE) -I$(RTL) $(ROOT)/syn/lint_waivers.vlt $(ROOT)/syn/lint_waivers_tb.vlt tb_waivers.vlt

.PHONY: build test lint clean

build: $(BUILD)/tb_cache

test: build
	@pass=0; fail=0; \
	for t in $(TESTS); do for s in $(SEEDS); do \
	    if $(BUILD)/tb_cache +test=$$t +seed=$$s $(call seed_args,$$s) > $(BUILD)/$$t.$$s.log 2>&1 && grep -q "^1 passed" $(BUILD)/$$t.$$s.log; then \
	        pass=$$((pass+1)); echo "PASS $$t seed $$s: $$(grep -h '^checks\|^rate\|^hit rate\|^fill queue' $(BUILD)/$$t.$$s.log | tr '\n' ' ')"; \
	    else \
	        fail=$$((fail+1)); echo "FAIL $$t seed $$s (log $(BUILD)/$$t.$$s.log)"; grep -m5 'ERROR\|Assertion' $(BUILD)/$$t.$$s.log; \
	    fi; \
	done; done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

$(BUILD)/tb_cache: tb_cache.sv tb_waivers.vlt $(SRC) $(CHK)
	@mkdir -p $(BUILD)
	$(VFLAGS) --top-module tb_cache -Mdir $(BUILD)/obj -o $@ $(SRC) $(CHK) tb_cache.sv

lint:
	verilator --lint-only -Wall -I$(RTL) --top-module lg_cache $(SRC)
	slang -q -I$(RTL) --top lg_cache $(SRC)

clean:
	rm -rf $(BUILD)
