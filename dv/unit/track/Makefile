# lg_track unit tests in Verilator
ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/track/unit
$(shell mkdir -p $(BUILD))
RTL   := $(ROOT)/rtl
SRC   := $(RTL)/common/lg_fifo.v $(RTL)/common/lg_ram_1r1w.v $(RTL)/common/lg_lowest.v $(RTL)/common/lg_job_ctx.v \
         $(RTL)/lg_track_pick.v $(RTL)/lg_track_entries.v $(RTL)/lg_track_ring.v $(RTL)/lg_track_walk.v \
         $(RTL)/lg_track_front.v $(RTL)/lg_track.v
TESTS := random bucket landmerge full512 hazard take_race release_stall abort cancel \
         wait_orphan take_merge back_to_back invalidate watermark rate reset abort_release \
         wait_shared haz_gap landfree hot abort_multi progress inv_pipe cache_ctx \
         orphan_merge_alloc orphan_merge_mark orphan_merge_wait orphan_merge_inv
SEEDS ?= 1 2

CHK   := $(ROOT)/dv/checkers/lg_track_chk.sv $(ROOT)/dv/checkers/lg_track_bind.sv \
         $(ROOT)/dv/checkers/lg_track_formal_sva.sv \
         $(ROOT)/dv/checkers/lg_track_progress_sva.sv $(ROOT)/dv/checkers/lg_fifo_formal_sva.sv \
         $(ROOT)/dv/checkers/lg_job_ctx_chk.sv $(ROOT)/dv/checkers/lg_job_ctx_bind.sv

include ../verilator.mk
VFLAGS := $(VERILATE) -I$(RTL) $(ROOT)/syn/lint_waivers.vlt $(ROOT)/syn/lint_waivers_tb.vlt tb_waivers.vlt

.PHONY: build test lint clean

build: $(BUILD)/tb_track

test: build
	@pass=0; fail=0; \
	for t in $(TESTS); do for s in $(SEEDS); do \
	    if $(BUILD)/tb_track +test=$$t +seed=$$s $(call seed_args,$$s) > $(BUILD)/$$t.$$s.log 2>&1 && grep -q "^1 passed" $(BUILD)/$$t.$$s.log; then \
	        pass=$$((pass+1)); echo "PASS $$t seed $$s: $$(grep -h '^checks\|^rate\|^progress' $(BUILD)/$$t.$$s.log | tr '\n' ' ')"; \
	    else \
	        fail=$$((fail+1)); echo "FAIL $$t seed $$s (log $(BUILD)/$$t.$$s.log)"; grep -m5 ERROR $(BUILD)/$$t.$$s.log; \
	    fi; \
	done; done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

$(BUILD)/tb_track: tb_track.sv tb_waivers.vlt $(SRC) $(CHK)
	@mkdir -p $(BUILD)
	$(VFLAGS) --top-module tb_track -Mdir $(BUILD)/obj -o $@ $(SRC) $(CHK) tb_track.sv

lint:
	verilator --lint-only -Wall -I$(RTL) --top-module lg_track $(SRC)
	slang -q -I$(RTL) --top lg_track $(SRC)

clean:
	rm -rf $(BUILD)
