# M30: lg_queue_jobs sets aborted_reg of a freed slot
read_slang -I rtl --top lg_queue_jobs_miter rtl/common/lg_rr_arb.v rtl/common/lg_wrr_arb.v rtl/common/lg_fifo.v rtl/common/lg_job_ctx.v rtl/lg_queue_jobs.v rtl/lg_queue_cmpl.v build/mutants-eqy/M30/lg_queue_jobs.v dv/mutants/eqy/lg_queue_jobs_miter.sv
prep -top lg_queue_jobs_miter
hierarchy -smtcheck -top lg_queue_jobs_miter

# Model preparation as sby does it for smtbmc
memory_nordff
memory_map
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
write_smt2 -wires build/mutants-eqy/M30/miter.smt2
