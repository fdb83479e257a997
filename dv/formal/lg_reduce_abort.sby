# lg_reduce abort progress with 4 jobs (queues 0 and 1) and rows of one
# readout group. Queue 0 is aborted once at a free time, and each task checks
# its bound for every abort time up to its depth less the bound.
# bmc: lanes 0 and 1, row counts 0 and 1, bound 40 cycles, depth 56.
# mean: lane 0 alone, row counts 0 to 3 (MEAN waits for the reciprocal),
# bound 56 cycles, depth 72.
# cover: an abort that meets work in flight, depth 32.
[tasks]
bmc
mean
cover

[options]
bmc: mode bmc
bmc: depth 56
mean: mode bmc
mean: depth 72
cover: mode cover
cover: depth 32

[engines]
bmc: abc bmc3
mean: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -I . -G ABORT_BOUND=40 -G RECIPROCAL=0 --top lg_reduce_abort_formal lg_fp_lzc.v lg_fp_mul_pipe.v lg_fp_mul.v lg_fp_add_pipe.v lg_fp_add.v lg_fp_max.v lg_fp_recip.v lg_rr_arb.v lg_ram_1r1w.v lg_job_ctx.v lg_reduce_lane.v lg_reduce_readout.v lg_reduce.v lg_reduce_abort_formal.sv
mean: read_slang -I . -G ABORT_BOUND=56 -G USED_LANES=1 --top lg_reduce_abort_formal lg_fp_lzc.v lg_fp_mul_pipe.v lg_fp_mul.v lg_fp_add_pipe.v lg_fp_add.v lg_fp_max.v lg_fp_recip.v lg_rr_arb.v lg_ram_1r1w.v lg_job_ctx.v lg_reduce_lane.v lg_reduce_readout.v lg_reduce.v lg_reduce_abort_formal.sv
cover: read_slang -I . --top lg_reduce_abort_formal lg_fp_lzc.v lg_fp_mul_pipe.v lg_fp_mul.v lg_fp_add_pipe.v lg_fp_add.v lg_fp_max.v lg_fp_recip.v lg_rr_arb.v lg_ram_1r1w.v lg_job_ctx.v lg_reduce_lane.v lg_reduce_readout.v lg_reduce.v lg_reduce_abort_formal.sv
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
../../rtl/common/lg_job_ctx.v
../../rtl/lg_reduce_lane.v
../../rtl/lg_reduce_readout.v
../../rtl/lg_reduce.v
lg_reduce_abort_formal.sv
