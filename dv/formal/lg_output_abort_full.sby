# lg_output abort progress with 4 jobs (queues 0 and 1) on lanes 0 and 1.
# Queue 0 is aborted once at a free time, and the task checks a bound of 48
# cycles for every abort time up to cycle 16 (depth 64). It is kept out of
# make formal because abc bmc3 has not decided its first checked step (50)
# within 6 minutes.
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 64

[engines]
bmc: abc bmc3

[script]
bmc: read_slang -I . -G ABORT_BOUND=48 --top lg_output_abort_formal lg_fifo.v lg_rr_arb.v lg_skid.v lg_ram_1r1w.v lg_fp_fp32_to_bf16.v lg_output_addr.v lg_output_pack.v lg_output_rec.v lg_output_resp.v lg_output_stream.v lg_output_write.v lg_output.v lg_output_abort_formal.sv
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
