`verilator_config
// Waivers for Verilator -Wall on the lg_track unit testbench, each with its reason

// The cache, landing and walk models keep their bookkeeping in blocking
// assignments inside clocked blocks and read it back in the same block
lint_off -rule BLKSEQ -file "*tb_track.sv"

// Entries, keys, rows and cycles are int and longint in the models and are
// compared with port fields of their own widths
lint_off -rule WIDTHEXPAND -file "*tb_track.sv"
lint_off -rule WIDTHTRUNC -file "*tb_track.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_track.sv" -match "Bits of *"

// The no-fill flags are for lg_cache, which this testbench replaces with a
// plain fetch model
lint_off -rule UNUSEDSIGNAL -file "*tb_track.sv" -match "*'entry_nofill'*"

// The context checker takes the context width for its binds but checks only
// slot numbers
lint_off -rule UNUSEDPARAM -file "*lg_job_ctx_chk.sv" -match "*'WIDTH'*"

// The clock, cycle count and case counters start from their declarations
lint_off -rule PROCASSINIT -file "*tb_track.sv"


// The progress checker's bounds live in a package of the checker's own file,
// so that a test can set them
lint_off -rule DECLFILENAME -file "*lg_track_progress_sva.sv" -match "*lg_track_progress_pkg*"
