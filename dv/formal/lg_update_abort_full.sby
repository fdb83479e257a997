# lg_update_ctl abort progress with 4 jobs (queues 0 and 1), eight slots,
# four contexts and jobs of up to 3 one-beat indices. Each job is admitted by
# a context write and keeps its fields until the unit reports it done. The
# data half is cut and its outputs are free. Queue 0 is aborted once at a
# free time, and the bmc task checks the bound for every abort time up to its
# depth less the bound. Memory and tracker answers come within 4 cycles and
# ready signals within 2.
# bmc: bound 40 cycles, depth 60, about 5 minutes in all.
# cover: an abort that meets a slot, one that meets a slot with its lookup
# out and a job context, and a hazard still held 4 cycles after the abort,
# depth 26. The first two are reached in steps 19 and 21, and the third is
# not reached, so this task fails as it stands.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 26

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . -G ABORT_BOUND=40 --top lg_update_abort_formal lg_fifo.v lg_skid.v lg_rr_arb.v lg_ram_1r1w.v lg_job_ctx.v lg_update_index.v lg_update_jobs.v lg_update_write.v lg_update_slots.v lg_update_ctl.v lg_update_abort_formal.sv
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
