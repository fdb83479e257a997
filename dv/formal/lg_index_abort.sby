# lg_index abort progress with 4 jobs (queues 0 and 1), 2 staging entries,
# 2 lanes and 8 blocks, bags of up to 3 indices. Jobs are admitted at free
# times, and queue 0 is aborted once at a free time, after which its slots
# may retire and take new jobs. The bmc tasks check the 15-cycle bound for
# every abort time from cycle 1 to 14 (depth 31) and that job contexts are
# read only at slots that hold a job. The index and weight RAMs are cut, so
# their read data is free.
# cover: an abort that meets a lane with a read out, depth 20.
# The _entry3 tasks run the same harness with 3-bit staging entry numbers in
# the stream-read tags (ENTRY_W of 3).
[tasks]
bmc check
cover reach
bmc_entry3 check entry3
cover_entry3 reach entry3

[options]
check: mode bmc
check: depth 31
reach: mode cover
reach: depth 20

[engines]
check: abc bmc3
reach: smtbmc yices

[script]
~entry3: read_slang -I . --top lg_index_abort_formal lg_rr_arb.v lg_ram_1r1w.v lg_job_ctx.v lg_index_stage.v lg_index_lane.v lg_index_issue.v lg_index_blocks.v lg_index_frame.v lg_index.v lg_index_abort_formal.sv
entry3: read_slang -I . --top lg_index_abort_formal -G ENTRY_W=3 lg_rr_arb.v lg_ram_1r1w.v lg_job_ctx.v lg_index_stage.v lg_index_lane.v lg_index_issue.v lg_index_blocks.v lg_index_frame.v lg_index.v lg_index_abort_formal.sv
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
../../rtl/common/lg_job_ctx.v
../../rtl/lg_index_stage.v
../../rtl/lg_index_lane.v
../../rtl/lg_index_issue.v
../../rtl/lg_index_blocks.v
../../rtl/lg_index_frame.v
../../rtl/lg_index.v
lg_index_abort_formal.sv
