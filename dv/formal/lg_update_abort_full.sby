# lg_update_ctl abort progress with 4 jobs (queues 0 and 1), eight slots,
# four contexts and jobs of up to 3 one-beat indices. Each job is admitted by
# a context write and keeps its fields until the unit reports it done. The
# data half is cut and its outputs are free. Queue 0 is aborted once at a
# free time, and bmc checks the bound for every abort up to cycle depth - 30.
# Memory and tracker answers come within 4 cycles and ready signals within 2.
# bmc: bound 28 cycles, depth 50, so aborts in cycles 1 to 20, about 10
# minutes. A slot is busy in step 19 at the earliest, so only the last two
# abort times meet a slot. Step 50 (an abort in cycle 21) ran for over 17
# minutes without a verdict.
# cover: aborts that meet a slot (step 19), a slot with its lookup out and a
# context (step 21), a slot in its write (step 24), a hazard still held 4
# cycles later (step 25), and a trace still alive 40 cycles after the abort
# (step 42). About 12 minutes.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 50
cover: mode cover
cover: depth 44

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -I . -G ABORT_BOUND=28 --top lg_update_abort_formal lg_fifo.v lg_skid.v lg_rr_arb.v lg_ram_1r1w.v lg_job_ctx.v lg_update_index.v lg_update_jobs.v lg_update_write.v lg_update_slots.v lg_update_ctl.v lg_update_abort_formal.sv
cover: read_slang -I . -G ABORT_BOUND=40 --top lg_update_abort_formal lg_fifo.v lg_skid.v lg_rr_arb.v lg_ram_1r1w.v lg_job_ctx.v lg_update_index.v lg_update_jobs.v lg_update_write.v lg_update_slots.v lg_update_ctl.v lg_update_abort_formal.sv
prep -top lg_update_abort_formal
setundef -zero
flatten
memory_map
opt -fast
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fifo.v
../../rtl/common/lg_skid.v
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/common/lg_job_ctx.v
../../rtl/lg_update_index.v
../../rtl/lg_update_jobs.v
../../rtl/lg_update_write.v
../../rtl/lg_update_slots.v
../../rtl/lg_update_ctl.v
lg_update_abort_formal.sv
