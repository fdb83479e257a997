`verilator_config
// Waivers for Verilator -Wall on the lg_index unit testbench, each with its reason

// The stream memory, lane and bag models keep their bookkeeping in blocking
// assignments inside clocked blocks and read it back in the same block
lint_off -rule BLKSEQ -file "*tb_index.sv"

// Job, lane and queue numbers are int, as in the descriptors, and select
// arrays of 8 lanes or 32 job slots, so only their low bits are read
lint_off -rule UNUSEDSIGNAL -file "*tb_index*" -match "Bits of *"

// The context checker takes the context's WIDTH with its other parameters
// so that one bind fits every instance, and has no use for it
lint_off -rule UNUSEDPARAM -file "*lg_job_ctx_chk.sv" -match "*'WIDTH'*"
