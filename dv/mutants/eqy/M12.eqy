# M12 against the unchanged lg_convert, both at two lanes
[gold]
read_verilog -I {gold} {gold}/common/lg_fp_lzc.v {gold}/common/lg_fp_bf16_to_fp32.v {gold}/common/lg_fp_fp16_to_fp32.v {gold}/common/lg_fp_e4m3_to_fp32.v {gold}/common/lg_fp_uint8_to_fp32.v {gold}/common/lg_fp_mul_pipe.v {gold}/common/lg_fp_add_pipe.v {gold}/common/lg_skid.v {gold}/lg_convert.v
prep -flatten -top lg_convert
delete -port lg_convert/dl_ready

[gate]
read_verilog -I {gate} {gate}/common/lg_fp_lzc.v {gate}/common/lg_fp_bf16_to_fp32.v {gate}/common/lg_fp_fp16_to_fp32.v {gate}/common/lg_fp_e4m3_to_fp32.v {gate}/common/lg_fp_uint8_to_fp32.v {gate}/common/lg_fp_mul_pipe.v {gate}/common/lg_fp_add_pipe.v {gate}/common/lg_skid.v {gate}/lg_convert.v
prep -flatten -top lg_convert
delete -port lg_convert/dl_ready

# The stage 0 registers differ while valid_pipe_reg[0] is clear, so they stay
# unmatched together with the valid bits and the take. PDR must then find the
# invariant that they agree whenever the valid bit is set. dl_ready comes from
# unchanged lines, and as a matched port it would cut the take from the
# advance, so it is left out of the comparison.
[match *]
nodefault
gold-nomatch value_reg
gate-nomatch value_reg
gold-nomatch code_reg
gate-nomatch code_reg
gold-nomatch bias_pipe_reg
gate-nomatch bias_pipe_reg
gold-nomatch side_pipe_reg
gate-nomatch side_pipe_reg
gold-nomatch valid_pipe_reg
gate-nomatch valid_pipe_reg
gold-match *_reg
gold-match g_widen*
gold-nomatch dl_take
gate-nomatch dl_take
gold-nomatch dl_ready
gate-nomatch dl_ready
gold-match dl_*
gold-match cv_*

[strategy pdr]
use sby
engine abc pdr
depth 10
