# Whole lg_update unit tests in Verilator, with batches from gen_update_ctl.py
ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/update_ctl/unit
$(shell mkdir -p $(BUILD))
RTL   := $(ROOT)/rtl
SRC   := $(RTL)/common/lg_fifo.v $(RTL)/common/lg_skid.v $(RTL)/common/lg_rr_arb.v \
         $(RTL)/common/lg_ram_1r1w.v $(RTL)/common/lg_job_ctx.v $(RTL)/common/lg_fp_lzc.v $(RTL)/common/lg_fp_add_pipe.v \
         $(RTL)/common/lg_fp_mul_pipe.v $(RTL)/common/lg_fp_recip.v $(RTL)/common/lg_fp_round.v \
         $(RTL)/common/lg_fp_sqrt.v $(RTL)/common/lg_fp_div.v $(RTL)/common/lg_fp_fp32_to_bf16.v \
         $(RTL)/common/lg_fp_fp32_to_fp16.v $(RTL)/lg_update_grad.v $(RTL)/lg_update_alu.v \
         $(RTL)/lg_update_fold.v $(RTL)/lg_update_sum.v $(RTL)/lg_update_step.v $(RTL)/lg_update_pack.v $(RTL)/lg_update_data.v \
         $(RTL)/lg_update_index.v $(RTL)/lg_update_jobs.v $(RTL)/lg_update_write.v \
         $(RTL)/lg_update_slots.v $(RTL)/lg_update_ctl.v $(RTL)/lg_update.v
CHK   := $(ROOT)/dv/checkers/lg_update_chk.sv $(ROOT)/dv/checkers/lg_update_data_chk.sv \
         $(ROOT)/dv/checkers/lg_update_sum_chk.sv $(ROOT)/dv/checkers/lg_abort_hold.sv \
         $(ROOT)/dv/checkers/lg_update_abort_sva.sv abort_bind.sv \
         $(ROOT)/dv/checkers/lg_job_ctx_chk.sv $(ROOT)/dv/checkers/lg_job_ctx_bind.sv
SEEDS ?= 1 2 3
PYTHON ?= python3

include ../verilator.mk
VFLAGS := $(VERILATE) -Wall -I$(RTL) $(ROOT)/syn/lint_waivers.vlt $(ROOT)/syn/lint_waivers_tb.vlt tb_waivers.vlt

.PHONY: build test lint clean

build: $(BUILD)/tb_update_ctl

test: build
	@pass=0; fail=0; \
	for s in $(SEEDS); do \
	    $(PYTHON) gen_update_ctl.py --seed $$s --out $(BUILD)/batches.$$s.txt || exit 1; \
	    if $(BUILD)/tb_update_ctl +seed=$$s $(call seed_args,$$s) +vectors=$(BUILD)/batches.$$s.txt > $(BUILD)/update_ctl.$$s.log 2>&1 \
	        && grep -q "^1 passed" $(BUILD)/update_ctl.$$s.log; then \
	        pass=$$((pass+1)); echo "PASS seed $$s: $$(grep -h '^checks' $(BUILD)/update_ctl.$$s.log)"; \
	    else \
	        fail=$$((fail+1)); echo "FAIL seed $$s (log $(BUILD)/update_ctl.$$s.log)"; \
	        grep -m5 "ERROR\|Error\|error" $(BUILD)/update_ctl.$$s.log; \
	    fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

$(BUILD)/tb_update_ctl: tb_update_ctl.sv tb_waivers.vlt $(SRC) $(CHK)
	$(VFLAGS) --top-module tb_update_ctl -Mdir $(BUILD)/obj -o $@ $(SRC) $(CHK) tb_update_ctl.sv

lint:
	verilator --lint-only -Wall -I$(RTL) $(ROOT)/syn/lint_waivers.vlt --top-module lg_update $(SRC)
	slang -q -Werror -I$(RTL) --top lg_update $(SRC)

clean:
	rm -rf $(BUILD)
