# lg_assemble abort progress with 4 jobs (queues 0 and 1) and windows of 8
# slots with at most 4 open. Queue 0 is aborted once at a free time, and the
# bmc task checks its bound for every abort time up to its depth less the
# bound.
# bmc: lane 0, bound 24 cycles, depth 29.
# cover: lanes 0 and 1, an abort that meets work of both queues, depth 32.
# The landing buffer only feeds row data and landed events, which no property
# reads, so its instance is deleted before Yosys builds the model. The job
# descriptor shift is mapped after opt -full, which leaves one wide shifter
# instead of several.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 29
cover: mode cover
cover: depth 32

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -I . -G ABORT_BOUND=24 -G USED_LANES=1 --top lg_assemble_abort_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_assemble_land.v lg_assemble_window.v lg_assemble_deliver.v lg_assemble.v lg_assemble_abort_formal.sv
cover: read_slang -I . --top lg_assemble_abort_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_assemble_land.v lg_assemble_window.v lg_assemble_deliver.v lg_assemble.v lg_assemble_abort_formal.sv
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
../../rtl/lg_assemble_land.v
../../rtl/lg_assemble_window.v
../../rtl/lg_assemble_deliver.v
../../rtl/lg_assemble.v
lg_assemble_abort_formal.sv
