# lg_reduce unit test: chunk streams with softfloatpy results, run in Verilator
SHELL   := /bin/bash
ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/reduce
$(shell mkdir -p $(BUILD))
PYTHON  ?= python3
include ../verilator.mk
VFLAGS  := $(VERILATE) -I$(ROOT)/rtl -y $(ROOT)/rtl/common $(ROOT)/syn/lint_waivers.vlt $(ROOT)/syn/lint_waivers_tb.vlt tb_waivers.vlt
RTL     := $(ROOT)/rtl/lg_reduce_lane.v $(ROOT)/rtl/lg_reduce_readout.v $(ROOT)/rtl/lg_reduce.v
COMMON  := $(wildcard $(ROOT)/rtl/common/*.v)
CHECKERS := $(ROOT)/dv/checkers/lg_reduce_chk.sv $(ROOT)/dv/checkers/lg_abort_hold.sv \
            $(ROOT)/dv/checkers/lg_job_ctx_chk.sv $(ROOT)/dv/checkers/lg_job_ctx_bind.sv \
            $(ROOT)/dv/checkers/lg_reduce_abort_sva.sv

.PHONY: build test vectors clean

build: $(BUILD)/tb_reduce $(BUILD)/scenarios.txt

test: build
	@pass=0; fail=0; \
	for s in $$(cat $(BUILD)/scenarios.txt); do \
	    if $(BUILD)/tb_reduce $(call seed_args,1) +name=$$s \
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

$(BUILD)/tb_reduce: tb_reduce.sv tb_waivers.vlt $(CHECKERS) $(RTL) $(COMMON)
	@mkdir -p $(BUILD)
	$(VFLAGS) --top-module tb_reduce -Mdir $(BUILD)/obj -o $@ $(RTL) $(CHECKERS) tb_reduce.sv

clean:
	rm -rf $(BUILD)
