# lg_index unit testbench (Verilator)
ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/index
$(shell mkdir -p $(BUILD))
OBJ   := $(BUILD)/obj
SIM   := $(OBJ)/Vtb_index

RTL := $(ROOT)/rtl/common/lg_rr_arb.v \
       $(ROOT)/rtl/common/lg_ram_1r1w.v \
       $(ROOT)/rtl/common/lg_job_ctx.v \
       $(ROOT)/rtl/lg_index_stage.v \
       $(ROOT)/rtl/lg_index_lane.v \
       $(ROOT)/rtl/lg_index_issue.v \
       $(ROOT)/rtl/lg_index_blocks.v \
       $(ROOT)/rtl/lg_index_frame.v \
       $(ROOT)/rtl/lg_index.v

TB := tb_index.sv tb_index_tests.svh lg_index_checker.sv
CHECKERS := $(ROOT)/dv/checkers/lg_abort_hold.sv $(ROOT)/dv/checkers/lg_index_abort_sva.sv \
            $(ROOT)/dv/checkers/lg_job_ctx_chk.sv $(ROOT)/dv/checkers/lg_job_ctx_bind.sv

TESTS := basic edge_bags long_bags idx_width oob_clamp oob_skip oob_error oob_error_lane \
         read_errors malformed span staging_one staging_many pause_share pause_give_back \
         window_limit rate lane_stop lane_stop_slow queue_order abort abort_busy abort_streaming \
         abort_together abort_bank abort_lookup_stall abort_bank_wait reset slot_reuse
RANDOM_SEEDS := 1 2 3 4 5 6 7 8

include ../verilator.mk

.PHONY: test build lint clean

build: $(SIM)

$(SIM): $(RTL) $(TB) $(CHECKERS) lint_waivers.vlt
	mkdir -p $(OBJ)
	$(VERILATE) -Wall lint_waivers.vlt \
		-I$(ROOT)/rtl -I$(CURDIR) --top-module tb_index \
		-Mdir $(OBJ) -o Vtb_index $(RTL) lg_index_checker.sv $(CHECKERS) tb_index.sv > $(BUILD)/build.log 2>&1 \
		|| (tail -40 $(BUILD)/build.log; exit 1)

lint:
	verilator --lint-only -Wall $(ROOT)/syn/lint_waivers.vlt -I$(ROOT)/rtl --top-module lg_index $(RTL)
	slang -q -I$(ROOT)/rtl --top lg_index $(RTL)

test: build
	@pass=0; fail=0; \
	for t in $(TESTS); do \
		if $(SIM) +TEST=$$t +SEED=1 $(call seed_args,1) > $(BUILD)/$$t.log 2>&1 && grep -q '^PASS' $(BUILD)/$$t.log; then \
			pass=$$((pass+1)); grep '^PASS' $(BUILD)/$$t.log; \
		else \
			fail=$$((fail+1)); echo "FAIL $$t (see $(BUILD)/$$t.log)"; grep -m5 'ERROR' $(BUILD)/$$t.log; \
		fi; \
	done; \
	for s in $(RANDOM_SEEDS); do \
		if $(SIM) +TEST=random +SEED=$$s $(call seed_args,$$s) > $(BUILD)/random_$$s.log 2>&1 && grep -q '^PASS' $(BUILD)/random_$$s.log; then \
			pass=$$((pass+1)); grep '^PASS' $(BUILD)/random_$$s.log; \
		else \
			fail=$$((fail+1)); echo "FAIL random seed $$s (see $(BUILD)/random_$$s.log)"; grep -m5 'ERROR' $(BUILD)/random_$$s.log; \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

clean:
	rm -rf $(BUILD)
