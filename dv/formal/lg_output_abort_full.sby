# lg_output abort progress with 4 jobs (queues 0 and 1) on lanes 0 and 1,
# each job admitted at a free time by one context write, with queue 0
# aborted once at a free time. The tasks run outside make formal because
# each takes longer than its share of the CI run.
# bmc: a bound of 48 cycles for every abort time up to cycle 16, depth 64.
# With the context write, abc bmc3 passed steps 0 to 41 on the earlier
# lg_output (not run since) and was stopped in
# step 42 at the 40-minute limit, before step 50, the first at which the
# bound is checked.
# bmc_small: the same check with the memory and the sink always ready, open
# lanes of queue 0 done 2 cycles after the abort, a bound of 32 cycles and
# depth 40. abc bmc3 passed steps 0 to 33 in 2 minutes and then stayed in
# step 34, the first at which the bound is checked, until the 40-minute
# limit. With the abort kept out of cycles 1 and 2 it passed steps 0 to 35
# and did not decide step 36. On the earlier lg_output, whose write port
# took records in turn with result and update bursts, that run found an
# abort in cycle 3 still holding the queue in step 36.
# cover: the abort meets lanes of both queues (step 4), a result of queue 0
# waiting for its response (step 8) and work still held 16 cycles after it
# (step 19), depth 24, 5 minutes on the earlier lg_output (not run since).
[tasks]
bmc
bmc_small
cover

[options]
bmc: mode bmc
bmc: depth 64
bmc_small: mode bmc
bmc_small: depth 40
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
bmc_small: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -I . -G ABORT_BOUND=48 --top lg_output_abort_formal lg_fifo.v lg_rr_arb.v lg_skid.v lg_ram_1r1w.v lg_job_ctx.v lg_fp_fp32_to_bf16.v lg_output_addr.v lg_output_pack.v lg_output_rec.v lg_output_resp.v lg_output_stream.v lg_output_write.v lg_output.v lg_output_abort_formal.sv
bmc_small: read_slang -I . -G ABORT_BOUND=32 -G MEM_BOUND=1 -G SINK_BOUND=1 -G DONE_BOUND=2 --top lg_output_abort_formal lg_fifo.v lg_rr_arb.v lg_skid.v lg_ram_1r1w.v lg_job_ctx.v lg_fp_fp32_to_bf16.v lg_output_addr.v lg_output_pack.v lg_output_rec.v lg_output_resp.v lg_output_stream.v lg_output_write.v lg_output.v lg_output_abort_formal.sv
cover: read_slang -I . --top lg_output_abort_formal lg_fifo.v lg_rr_arb.v lg_skid.v lg_ram_1r1w.v lg_job_ctx.v lg_fp_fp32_to_bf16.v lg_output_addr.v lg_output_pack.v lg_output_rec.v lg_output_resp.v lg_output_stream.v lg_output_write.v lg_output.v lg_output_abort_formal.sv
prep -top lg_output_abort_formal
setundef -zero
flatten
opt_clean
peepopt
opt -fast
memory_map
opt -fast
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq
opt_clean -purge

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fifo.v
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_skid.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/common/lg_job_ctx.v
../../rtl/common/lg_fp_fp32_to_bf16.v
../../rtl/lg_output_addr.v
../../rtl/lg_output_pack.v
../../rtl/lg_output_rec.v
../../rtl/lg_output_resp.v
../../rtl/lg_output_stream.v
../../rtl/lg_output_write.v
../../rtl/lg_output.v
lg_output_abort_formal.sv
