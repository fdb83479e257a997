`verilator_config
// Waivers for Verilator -Wall on the FP unit testbenches, each with its reason

// The pipeline and converter models keep their bookkeeping in blocking
// assignments inside clocked blocks and read it back in the same block
lint_off -rule BLKSEQ -file "*tb_fp_pipe.sv"
lint_off -rule BLKSEQ -file "*tb_convert.sv"

// Counts and cycles are longint, and vector fields are int as read from the files
lint_off -rule WIDTHEXPAND -file "*tb_fp_pipe.sv"
lint_off -rule WIDTHEXPAND -file "*tb_fp_iter.sv"
lint_off -rule WIDTHEXPAND -file "*tb_convert.sv"
lint_off -rule WIDTHTRUNC -file "*tb_convert.sv"

// The counters in the initial blocks are set once by their declarations
lint_off -rule IMPLICITSTATIC -file "*tb_fp_*.sv"
lint_off -rule PROCASSINIT -file "*tb_fp_*.sv"
lint_off -rule PROCASSINIT -file "*tb_convert.sv"

// The reset step drives cycles through cycle_once and has no use for its
// moved flag
lint_off -rule UNUSEDSIGNAL -file "*tb_fp_pipe.sv" -match "*'moved'*"

// Both operands are driven for every unit, and the reciprocal and square
// root read only a part of in_a
lint_off -rule UNUSEDSIGNAL -file "*tb_fp_iter.sv" -match "*'in_a'*"
lint_off -rule UNUSEDSIGNAL -file "*tb_fp_iter.sv" -match "*'in_b'*"
