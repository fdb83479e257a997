# lg_assemble abort progress with 4 jobs (queues 0 and 1), lanes 0 and 1 and
# windows of 8 slots. Queue 0 is aborted once at a free time, and the bmc task
# checks the bound for every abort time up to its depth less the bound.
# bmc: bound 40 cycles, depth 64.
# cover: an abort that meets both lanes busy, depth 32.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 64
cover: mode cover
cover: depth 32

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . --top lg_assemble_abort_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_assemble_land.v lg_assemble_window.v lg_assemble_deliver.v lg_assemble.v lg_assemble_abort_formal.sv
prep -flatten -top lg_assemble_abort_formal
opt_clean
setundef -zero
memory_map
opt -fast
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
