# lg_update_data unit tests in Verilator, with cases from gen_update.py
ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/update/unit
$(shell mkdir -p $(BUILD))
RTL   := $(ROOT)/rtl
SRC   := $(RTL)/common/lg_rr_arb.v $(RTL)/common/lg_ram_1r1w.v $(RTL)/common/lg_job_ctx.v $(RTL)/common/lg_fp_lzc.v $(RTL)/common/lg_fp_add_pipe.v \
         $(RTL)/common/lg_fp_mul_pipe.v $(RTL)/common/lg_fp_recip.v $(RTL)/common/lg_fp_round.v \
         $(RTL)/common/lg_fp_sqrt.v $(RTL)/common/lg_fp_div.v $(RTL)/common/lg_fp_fp32_to_bf16.v \
         $(RTL)/common/lg_fp_fp32_to_fp16.v $(RTL)/lg_update_grad.v $(RTL)/lg_update_alu.v \
         $(RTL)/lg_update_fold.v $(RTL)/lg_update_sum.v $(RTL)/lg_update_step.v $(RTL)/lg_update_pack.v $(RTL)/lg_update_data.v
CHK   := $(ROOT)/dv/checkers/lg_update_data_chk.sv $(ROOT)/dv/checkers/lg_update_sum_chk.sv \
         $(ROOT)/dv/checkers/lg_job_ctx_chk.sv $(ROOT)/dv/checkers/lg_job_ctx_bind.sv
SEEDS ?= 1 2 3
PYTHON ?= python3

include ../verilator.mk
VFLAGS := $(VERILATE) -I$(RTL) $(ROOT)/syn/lint_waivers.vlt $(ROOT)/syn/lint_waivers_tb.vlt tb_waivers.vlt

.PHONY: build test lint clean

build: $(BUILD)/tb_update

test: build
	@pass=0; fail=0; \
	for s in $(SEEDS); do \
	    $(PYTHON) gen_update.py --seed $$s --out $(BUILD)/cases.$$s.txt || exit 1; \
	    if $(BUILD)/tb_update +seed=$$s $(call seed_args,$$s) +vectors=$(BUILD)/cases.$$s.txt > $(BUILD)/update.$$s.log 2>&1 \
	        && grep -q "^1 passed" $(BUILD)/update.$$s.log; then \
	        pass=$$((pass+1)); echo "PASS seed $$s: $$(grep -h '^checks' $(BUILD)/update.$$s.log)"; \
	    else \
	        fail=$$((fail+1)); echo "FAIL seed $$s (log $(BUILD)/update.$$s.log)"; \
	        grep -m5 "ERROR\|Error\|error" $(BUILD)/update.$$s.log; \
	    fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

$(BUILD)/tb_update: tb_update.sv tb_waivers.vlt $(SRC) $(CHK)
	$(VFLAGS) --top-module tb_update -Mdir $(BUILD)/obj -o $@ $(SRC) $(CHK) tb_update.sv

lint:
	verilator --lint-only -Wall -I$(RTL) $(ROOT)/syn/lint_waivers.vlt --top-module lg_update_data $(SRC)
	slang -q -Werror -I$(RTL) --top lg_update_data $(SRC)

clean:
	rm -rf $(BUILD)
