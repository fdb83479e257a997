# lg_output unit test: bag streams with expected memory and stream images, run in Verilator
SHELL   := /bin/bash
ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/output
$(shell mkdir -p $(BUILD))
PYTHON  ?= python3
include ../verilator.mk
VFLAGS  := $(VERILATE) -I$(ROOT)/rtl -y $(ROOT)/rtl/common $(ROOT)/syn/lint_waivers.vlt $(ROOT)/syn/lint_waivers_tb.vlt tb_waivers.vlt
RTL     := $(ROOT)/rtl/lg_output_addr.v $(ROOT)/rtl/lg_output_pack.v $(ROOT)/rtl/lg_output_rec.v \
           $(ROOT)/rtl/lg_output_resp.v $(ROOT)/rtl/lg_output_stream.v $(ROOT)/rtl/lg_output_write.v \
           $(ROOT)/rtl/lg_output.v $(ROOT)/rtl/common/lg_job_ctx.v
COMMON  := $(wildcard $(ROOT)/rtl/common/*.v)
CHECKERS := $(ROOT)/dv/checkers/lg_output_chk.sv $(ROOT)/dv/checkers/lg_output_stream_chk.sv \
            $(ROOT)/dv/checkers/lg_output_write_chk.sv \
            $(ROOT)/dv/checkers/lg_abort_hold.sv $(ROOT)/dv/checkers/lg_output_abort_sva.sv \
            $(ROOT)/dv/checkers/lg_job_ctx_chk.sv $(ROOT)/dv/checkers/lg_job_ctx_bind.sv

.PHONY: build test vectors clean

build: $(BUILD)/tb_output $(BUILD)/scenarios.txt

test: build
	@pass=0; fail=0; \
	for s in $$(cat $(BUILD)/scenarios.txt); do \
	    if $(BUILD)/tb_output $(call seed_args,1) +name=$$s \
	        +scn=$(BUILD)/$$s.scn +exp=$(BUILD)/$$s.exp > $(BUILD)/$$s.log 2>&1; then \
	        pass=$$((pass + 1)); grep -E "^PASS" $(BUILD)/$$s.log; \
	    else \
	        fail=$$((fail + 1)); grep -E "^(ERROR|FAIL)" $(BUILD)/$$s.log | head -n 12; echo "FAIL $$s"; \
	    fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

vectors: $(BUILD)/scenarios.txt

$(BUILD)/scenarios.txt: gen_output.py
	@mkdir -p $(BUILD)
	$(PYTHON) gen_output.py $(BUILD)

$(BUILD)/tb_output: tb_output.sv tb_waivers.vlt $(CHECKERS) $(RTL) $(COMMON)
	@mkdir -p $(BUILD)
	$(VFLAGS) --top-module tb_output -Mdir $(BUILD)/obj -o $@ $(RTL) $(CHECKERS) tb_output.sv

clean:
	rm -rf $(BUILD)
