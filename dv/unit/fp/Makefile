# FP32 unit tests: vectors from softfloatpy and ml_dtypes, run in Verilator
ROOT    := $(abspath ../../..)
RTL     := $(ROOT)/rtl/common
BUILD   ?= $(ROOT)/build/fp
$(shell mkdir -p $(BUILD))
PYTHON  ?= python3
COUNT   ?= 100000
LONG    ?= 1000000

include ../verilator.mk
VFLAGS  := $(VERILATE) tb_waivers.vlt
LINT    := verilator --lint-only -Wall

FP_SRC  := $(RTL)/lg_fp_lzc.v
PIPE    := $(FP_SRC) $(RTL)/lg_fp_add_pipe.v $(RTL)/lg_fp_mul_pipe.v $(RTL)/lg_fp_add.v $(RTL)/lg_fp_mul.v
COMB    := $(FP_SRC) $(RTL)/lg_fp_max.v $(RTL)/lg_fp_bf16_to_fp32.v $(RTL)/lg_fp_fp16_to_fp32.v \
           $(RTL)/lg_fp_e4m3_to_fp32.v $(RTL)/lg_fp_fp32_to_bf16.v $(RTL)/lg_fp_fp32_to_fp16.v
ITER    := $(FP_SRC) $(RTL)/lg_fp_round.v $(RTL)/lg_fp_recip.v $(RTL)/lg_fp_div.v $(RTL)/lg_fp_sqrt.v
CONVERT := $(FP_SRC) $(RTL)/lg_skid.v $(RTL)/lg_fp_add_pipe.v $(RTL)/lg_fp_mul_pipe.v \
           $(RTL)/lg_fp_bf16_to_fp32.v $(RTL)/lg_fp_fp16_to_fp32.v $(RTL)/lg_fp_e4m3_to_fp32.v \
           $(RTL)/lg_fp_uint8_to_fp32.v $(ROOT)/rtl/lg_convert.v
CHUNKS  ?= 20000
LONG_CHUNKS ?= 200000
UNITS   := $(filter-out $(FP_SRC),$(sort $(wildcard $(RTL)/lg_fp_*.v)))
GEN     := $(PYTHON) gen_vectors.py
RUN     := $(call seed_args,1)

.PHONY: build test test-long lint vectors vectors-long clean

build: $(BUILD)/tb_add $(BUILD)/tb_mul $(BUILD)/tb_add_pipe $(BUILD)/tb_mul_pipe $(BUILD)/tb_comb \
       $(BUILD)/tb_recip $(BUILD)/tb_div $(BUILD)/tb_sqrt $(BUILD)/tb_convert vectors

test: build
	$(BUILD)/tb_add $(RUN) +vectors=$(BUILD)/add.vec
	$(BUILD)/tb_mul $(RUN) +vectors=$(BUILD)/mul.vec
	$(BUILD)/tb_add_pipe $(RUN) +vectors=$(BUILD)/add.vec
	$(BUILD)/tb_mul_pipe $(RUN) +vectors=$(BUILD)/mul.vec
	$(BUILD)/tb_comb $(RUN) +unit=max +vectors=$(BUILD)/max.vec
	$(BUILD)/tb_comb $(RUN) +unit=to_bf16 +vectors=$(BUILD)/to_bf16.vec
	$(BUILD)/tb_comb $(RUN) +unit=to_fp16 +vectors=$(BUILD)/to_fp16.vec
	$(BUILD)/tb_comb $(RUN) +unit=bf16 +vectors=$(BUILD)/bf16.vec
	$(BUILD)/tb_comb $(RUN) +unit=fp16 +vectors=$(BUILD)/fp16.vec
	$(BUILD)/tb_comb $(RUN) +unit=e4m3 +vectors=$(BUILD)/e4m3.vec
	$(BUILD)/tb_recip $(RUN) +vectors=$(BUILD)/recip.vec
	$(BUILD)/tb_div $(RUN) +vectors=$(BUILD)/div.vec
	$(BUILD)/tb_sqrt $(RUN) +vectors=$(BUILD)/sqrt.vec
	$(BUILD)/tb_convert $(RUN) +vectors=$(BUILD)/convert.vec

test-long: $(BUILD)/tb_add $(BUILD)/tb_mul $(BUILD)/tb_comb $(BUILD)/tb_div $(BUILD)/tb_sqrt \
           $(BUILD)/tb_convert vectors-long
	$(BUILD)/tb_add $(RUN) +vectors=$(BUILD)/add_long.vec
	$(BUILD)/tb_mul $(RUN) +vectors=$(BUILD)/mul_long.vec
	$(BUILD)/tb_comb $(RUN) +unit=max +vectors=$(BUILD)/max_long.vec
	$(BUILD)/tb_comb $(RUN) +unit=to_bf16 +vectors=$(BUILD)/to_bf16_long.vec
	$(BUILD)/tb_div $(RUN) +vectors=$(BUILD)/div_long.vec
	$(BUILD)/tb_sqrt $(RUN) +vectors=$(BUILD)/sqrt_long.vec
	$(BUILD)/tb_convert $(RUN) +vectors=$(BUILD)/convert_long.vec

lint:
	verilator --lint-only -Wall -I$(ROOT)/rtl --top-module lg_convert $(CONVERT)
	slang -q -Werror -I$(ROOT)/rtl --top lg_convert $(CONVERT)
	@for f in $(UNITS); do \
	    m=$$(basename $$f .v); \
	    $(LINT) --top-module $$m $(UNITS) $(FP_SRC) || exit 1; \
	    slang -q -Werror --top $$m $(UNITS) $(FP_SRC) || exit 1; \
	done

# Vectors
vectors: $(BUILD)/add.vec $(BUILD)/mul.vec $(BUILD)/max.vec $(BUILD)/to_bf16.vec $(BUILD)/to_fp16.vec \
         $(BUILD)/bf16.vec $(BUILD)/fp16.vec $(BUILD)/e4m3.vec $(BUILD)/recip.vec $(BUILD)/div.vec \
         $(BUILD)/sqrt.vec $(BUILD)/convert.vec

vectors-long: $(BUILD)/add_long.vec $(BUILD)/mul_long.vec $(BUILD)/max_long.vec \
              $(BUILD)/to_bf16_long.vec $(BUILD)/div_long.vec $(BUILD)/sqrt_long.vec \
              $(BUILD)/convert_long.vec

$(BUILD)/convert.vec: gen_convert.py gen_vectors.py
	$(PYTHON) gen_convert.py $@ --count $(CHUNKS) --seed 1

$(BUILD)/convert_long.vec: gen_convert.py gen_vectors.py
	$(PYTHON) gen_convert.py $@ --count $(LONG_CHUNKS) --seed 2

$(BUILD)/%_long.vec: gen_vectors.py
	$(GEN) $* $@ --count $(LONG) --seed 2

$(BUILD)/%.vec: gen_vectors.py
	$(GEN) $* $@ --count $(COUNT) --seed 1

# Testbenches
$(BUILD)/tb_add: tb_fp_pipe.sv tb_waivers.vlt $(PIPE)
	$(VFLAGS) -GOP=0 --top-module tb_fp_pipe -Mdir $(BUILD)/obj_add -o $@ $(PIPE) $<

$(BUILD)/tb_mul: tb_fp_pipe.sv tb_waivers.vlt $(PIPE)
	$(VFLAGS) -GOP=1 --top-module tb_fp_pipe -Mdir $(BUILD)/obj_mul -o $@ $(PIPE) $<

$(BUILD)/tb_add_pipe: tb_fp_pipe.sv tb_waivers.vlt $(PIPE)
	$(VFLAGS) -GOP=2 --top-module tb_fp_pipe -Mdir $(BUILD)/obj_add_pipe -o $@ $(PIPE) $<

$(BUILD)/tb_mul_pipe: tb_fp_pipe.sv tb_waivers.vlt $(PIPE)
	$(VFLAGS) -GOP=3 --top-module tb_fp_pipe -Mdir $(BUILD)/obj_mul_pipe -o $@ $(PIPE) $<

$(BUILD)/tb_comb: tb_fp_comb.sv tb_waivers.vlt $(COMB)
	$(VFLAGS) --top-module tb_fp_comb -Mdir $(BUILD)/obj_comb -o $@ $(COMB) $<

$(BUILD)/tb_recip: tb_fp_iter.sv tb_waivers.vlt $(ITER)
	$(VFLAGS) -GOP=0 --top-module tb_fp_iter -Mdir $(BUILD)/obj_recip -o $@ $(ITER) $<

$(BUILD)/tb_div: tb_fp_iter.sv tb_waivers.vlt $(ITER)
	$(VFLAGS) -GOP=1 --top-module tb_fp_iter -Mdir $(BUILD)/obj_div -o $@ $(ITER) $<

$(BUILD)/tb_sqrt: tb_fp_iter.sv tb_waivers.vlt $(ITER)
	$(VFLAGS) -GOP=2 --top-module tb_fp_iter -Mdir $(BUILD)/obj_sqrt -o $@ $(ITER) $<

$(BUILD)/tb_convert: tb_convert.sv tb_waivers.vlt $(CONVERT)
	$(VFLAGS) -I$(ROOT)/rtl --top-module tb_convert -Mdir $(BUILD)/obj_convert -o $@ $(CONVERT) $<

clean:
	rm -rf $(BUILD)
