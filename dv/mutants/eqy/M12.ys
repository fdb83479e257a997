# M12: lg_convert loads its stage 0 registers on every advance
read_slang -I rtl --top lg_convert_miter rtl/common/lg_fp_lzc.v rtl/common/lg_fp_bf16_to_fp32.v rtl/common/lg_fp_fp16_to_fp32.v rtl/common/lg_fp_e4m3_to_fp32.v rtl/common/lg_fp_uint8_to_fp32.v rtl/common/lg_fp_mul_pipe.v rtl/common/lg_fp_add_pipe.v rtl/common/lg_skid.v rtl/lg_convert.v build/mutants-eqy/M12/lg_convert.v dv/mutants/eqy/lg_convert_miter.sv
prep -top lg_convert_miter

# Partial products become one uninterpreted function
read_verilog dv/mutants/eqy/lg_uf_mul.v
techmap -map dv/mutants/eqy/lg_uf_mul_map.v t:$mul
hierarchy -smtcheck -top lg_convert_miter
select -assert-none t:$mul
select -assert-count 256 t:lg_uf_mul_24x12

# Model preparation as sby does it for smtbmc
memory_nordff
async2sync
chformal -assume -early
opt_clean
formalff -setundef -clk2ff -ff2anyinit -hierarchy
chformal -live -fair -cover -remove
opt_clean
check -assert
setundef -undriven -anyseq
opt -fast
formalff -assume
dffunmap
write_smt2 -wires -tpl dv/mutants/eqy/lg_uf_mul.tpl build/mutants-eqy/M12/miter.smt2
