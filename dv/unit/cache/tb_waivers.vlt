`verilator_config
// Waivers for Verilator -Wall on the lg_cache unit testbench, each with its reason

// The tracker, landing and memory models keep their bookkeeping in blocking
// assignments inside clocked blocks and read it back in the same block
lint_off -rule BLKSEQ -file "*tb_cache.sv"

// Rows, keys, sets and cycles are int and longint in the models and are
// compared with port fields of their own widths
lint_off -rule WIDTHEXPAND -file "*tb_cache.sv"
lint_off -rule WIDTHTRUNC -file "*tb_cache.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_cache.sv" -match "Bits of *"

// Stimulus signals and counters start from their declarations
lint_off -rule PROCASSINIT -file "*tb_cache.sv"

// The tracker model clears the orphan and no-fill bits in its clocked block,
// and the abort and invalidation tests set them at a clock edge from the
// test process
lint_off -rule MULTIDRIVEN -file "*tb_cache.sv" -match "*'tb_cache.entry_orphan'*"
lint_off -rule MULTIDRIVEN -file "*tb_cache.sv" -match "*'tb_cache.entry_nofill'*"
