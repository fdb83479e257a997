# lg_reduce unit test: chunk streams with softfloatpy results, run in Verilator
SHELL   := /bin/bash
ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/reduce
$(shell mkdir -p $(BUILD))
PYTHON  ?= python3
VFLAGS  := --binary --timing --assert -O2 -Wno-fatal -j 8 -I$(ROOT)/rtl -y $(ROOT)/rtl/common
RTL     := $(ROOT)/rtl/lg_reduce_lane.v $(ROOT)/rtl/lg_reduce_readout.v $(ROOT)/rtl/lg_reduce.v
COMMON  := $(wildcard $(ROOT)/rtl/common/*.v)
CHECKERS := $(ROOT)/dv/checkers/lg_reduce_chk.sv

.PHONY: test vectors clean

test: $(BUILD)/tb_reduce $(BUILD)/scenarios.txt
	@pass=0; fail=0; \
	for s in $$(cat $(BUILD)/scenarios.txt); do \
	    if $(BUILD)/tb_reduce +verilator+seed+1 +verilator+rand+reset+2 +name=$$s \
	        +scn=$(BUILD)/$$s.scn +exp=$(BUILD)/$$s.exp > $(BUILD)/$$s.log 2>&1; then \
	        pass=$$((pass + 1)); grep -E "^(rate|PASS)" $(BUILD)/$$s.log; \
	    else \
	        fail=$$((fail + 1)); grep -E "^(ERROR|FAIL)" $(BUILD)/$$s.log | head -n 12; echo "FAIL $$s"; \
	    fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

vectors: $(BUILD)/scenarios.txt

$(BUILD)/scenarios.txt: gen_reduce.py
	@mkdir -p $(BUILD)
	$(PYTHON) gen_reduce.py $(BUILD)

$(BUILD)/tb_reduce: tb_reduce.sv $(CHECKERS) $(RTL) $(COMMON)
	@mkdir -p $(BUILD)
	verilator $(VFLAGS) --top-module tb_reduce -Mdir $(BUILD)/obj -o $@ $(RTL) $(CHECKERS) tb_reduce.sv

clean:
	rm -rf $(BUILD)
