# lg_index abort progress with 4 jobs (queues 0 and 1), 2 staging entries,
# 2 lanes and 8 blocks, bags of up to 3 indices. Queue 0 is aborted once at a
# free time, and the task checks its 12-cycle bound for every abort time
# from cycle 1 to 14 (depth 28). The index and weight RAMs are cut, so
# their read data is free.
# cover: an abort that meets a lane with a read out, depth 20.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . --top lg_index_abort_formal lg_rr_arb.v lg_ram_1r1w.v lg_index_stage.v lg_index_lane.v lg_index_issue.v lg_index_blocks.v lg_index_frame.v lg_index.v lg_index_abort_formal.sv
prep -top lg_index_abort_formal
cutpoint w:u_dut.u_blocks.u_idx_ram.rd_data w:u_dut.u_blocks.u_wgt_ram.rd_data
setundef -zero
flatten
memory_map
opt -fast
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/lg_index_stage.v
../../rtl/lg_index_lane.v
../../rtl/lg_index_issue.v
../../rtl/lg_index_blocks.v
../../rtl/lg_index_frame.v
../../rtl/lg_index.v
lg_index_abort_formal.sv
