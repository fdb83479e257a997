`verilator_config
// Waivers for Verilator -Wall on the lg_reduce unit testbench, each with its reason

// The chunk and readout models keep their bookkeeping in blocking
// assignments inside clocked blocks and read it back in the same block
lint_off -rule BLKSEQ -file "*tb_reduce.sv"

// Lanes, groups, bags and positions are int and longint in the tasks, as in
// the vectors, and only the bits of the field they fill are used
lint_off -rule WIDTHEXPAND -file "*tb_reduce.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_reduce.sv" -match "Bits of *"

// The clock, cycle count and rate counters start from their declarations
lint_off -rule PROCASSINIT -file "*tb_reduce.sv"
// The abort check keeps its switch in a package of its own file
lint_off -rule DECLFILENAME -file "*lg_reduce_abort_sva.sv" -match "*lg_reduce_abort_pkg*"
