# lg_assemble abort progress with 4 jobs (queues 0 and 1), lanes 0 and 1 and
# windows of 8 slots with at most 4 open: an abort of queue 0 that meets work
# of both queues, depth 32. The bounded check is in lg_assemble_abort_full.sby.
# The landing buffer only feeds row data and landed events, which no property
# reads, so its instance is deleted before Yosys builds the model. The job
# descriptor shift is mapped after opt -full, which leaves one wide shifter
# instead of several.
[tasks]
cover

[options]
mode cover
depth 32

[engines]
smtbmc yices

[script]
read_slang -I . --top lg_assemble_abort_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_job_ctx.v lg_assemble_land.v lg_assemble_window.v lg_assemble_deliver.v lg_assemble.v lg_assemble_abort_formal.sv
hierarchy -top lg_assemble_abort_formal
delete t:lg_assemble_land*
prep -flatten -top lg_assemble_abort_formal
opt_clean
setundef -zero
memory_map
opt -full
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fifo.v
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/common/lg_job_ctx.v
../../rtl/lg_assemble_land.v
../../rtl/lg_assemble_window.v
../../rtl/lg_assemble_deliver.v
../../rtl/lg_assemble.v
lg_assemble_abort_formal.sv
