# lg_output abort reachability with 4 jobs (queues 0 and 1) on lanes 0 and 1:
# queue 0's abort meets its lanes, its results and work of queue 1, depth 24.
# The bounded progress check is in lg_output_abort_full.sby.
[tasks]
cover

[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -I . --top lg_output_abort_formal lg_fifo.v lg_rr_arb.v lg_skid.v lg_ram_1r1w.v lg_fp_fp32_to_bf16.v lg_output_addr.v lg_output_pack.v lg_output_rec.v lg_output_resp.v lg_output_stream.v lg_output_write.v lg_output.v lg_output_abort_formal.sv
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
../../rtl/common/lg_fp_fp32_to_bf16.v
../../rtl/lg_output_addr.v
../../rtl/lg_output_pack.v
../../rtl/lg_output_rec.v
../../rtl/lg_output_resp.v
../../rtl/lg_output_stream.v
../../rtl/lg_output_write.v
../../rtl/lg_output.v
lg_output_abort_formal.sv
