# lg_queue unit testbench in Verilator
ROOT   := $(abspath ../../..)
BUILD  ?= $(ROOT)/build/queue
$(shell mkdir -p $(BUILD))
SEED   ?= 1

RTL    := $(ROOT)/rtl/common/lg_rr_arb.v $(ROOT)/rtl/common/lg_wrr_arb.v \
          $(ROOT)/rtl/common/lg_fifo.v $(ROOT)/rtl/common/lg_ram_1r1w.v $(ROOT)/rtl/common/lg_job_ctx.v \
          $(ROOT)/rtl/lg_queue_fetch.v $(ROOT)/rtl/lg_queue_admit.v \
          $(ROOT)/rtl/lg_queue_jobs.v $(ROOT)/rtl/lg_queue_cmpl.v $(ROOT)/rtl/lg_queue.v
TB     := $(ROOT)/dv/checkers/lg_ujob_chk.sv $(ROOT)/dv/checkers/lg_wrr_arb_formal_sva.sv \
          $(ROOT)/dv/checkers/lg_job_ctx_chk.sv $(ROOT)/dv/checkers/lg_job_ctx_bind.sv \
          lg_queue_chk.sv tb_queue.sv

include ../verilator.mk
VFLAGS := $(VERILATE) -Wall lint_waivers.vlt \
          -I$(ROOT)/rtl --top-module tb_queue -Mdir $(BUILD)/obj

.PHONY: build test lint clean

build: $(BUILD)/obj/Vtb_queue

# An assertion stops the run before the summary, so print one for it
test: build
	@$(BUILD)/obj/Vtb_queue $(call seed_args,$(SEED)) > $(BUILD)/test.log 2>&1; \
	    status=$$?; grep -v '^- ' $(BUILD)/test.log; \
	    if [ $$status -ne 0 ] && ! grep -q ' passed, ' $(BUILD)/test.log; then \
	        echo "$$(grep -c '^PASS' $(BUILD)/test.log) passed, 1 failed"; fi; \
	    exit $$status

$(BUILD)/obj/Vtb_queue: $(RTL) $(TB) lint_waivers.vlt
	mkdir -p $(BUILD)
	$(VFLAGS) $(RTL) $(TB) > $(BUILD)/build.log 2>&1 || (tail -40 $(BUILD)/build.log; exit 1)

lint:
	verilator --lint-only -Wall -I$(ROOT)/rtl --top-module lg_queue $(ROOT)/syn/lint_waivers.vlt $(RTL)
	slang -q -I$(ROOT)/rtl --top lg_queue $(RTL)

clean:
	rm -rf $(BUILD)
