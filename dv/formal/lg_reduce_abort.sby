# lg_reduce abort progress, lanes 0 and 1 in use (queues 0 and 1), rows of
# one or two lane groups. Queue 0 is aborted once at a free time, and the
# bound is checked for every abort time up to the depth less the bound.
[tasks]
bmc
cover
probe

[options]
bmc: mode bmc
bmc: depth 72
probe: mode bmc
probe: depth 64
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
probe: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -I . -G ABORT_BOUND=56 -G RECIPROCAL=0 --top lg_reduce_abort_formal lg_fp_lzc.v lg_fp_mul_pipe.v lg_fp_mul.v lg_fp_add_pipe.v lg_fp_add.v lg_fp_max.v lg_fp_recip.v lg_rr_arb.v lg_ram_1r1w.v lg_reduce_lane.v lg_reduce_readout.v lg_reduce.v lg_reduce_abort_formal.sv
probe: read_slang -I . -G ABORT_BOUND=56 -G RECIPROCAL=0 --top lg_reduce_abort_formal lg_fp_lzc.v lg_fp_mul_pipe.v lg_fp_mul.v lg_fp_add_pipe.v lg_fp_add.v lg_fp_max.v lg_fp_recip.v lg_rr_arb.v lg_ram_1r1w.v lg_reduce_lane.v lg_reduce_readout.v lg_reduce.v lg_reduce_abort_formal.sv
cover: read_slang -I . -G ABORT_BOUND=96 --top lg_reduce_abort_formal lg_fp_lzc.v lg_fp_mul_pipe.v lg_fp_mul.v lg_fp_add_pipe.v lg_fp_add.v lg_fp_max.v lg_fp_recip.v lg_rr_arb.v lg_ram_1r1w.v lg_reduce_lane.v lg_reduce_readout.v lg_reduce.v lg_reduce_abort_formal.sv
prep -top lg_reduce_abort_formal
setundef -zero
flatten
memory_map
opt -fast
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fp_lzc.v
../../rtl/common/lg_fp_mul_pipe.v
../../rtl/common/lg_fp_mul.v
../../rtl/common/lg_fp_add_pipe.v
../../rtl/common/lg_fp_add.v
../../rtl/common/lg_fp_max.v
../../rtl/common/lg_fp_recip.v
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/lg_reduce_lane.v
../../rtl/lg_reduce_readout.v
../../rtl/lg_reduce.v
lg_reduce_abort_formal.sv
