`verilator_config
// Waivers for Verilator -Wall on the lg_assemble unit testbench, each with its reason

// The landing, walk and lane models keep their bookkeeping in blocking
// assignments inside clocked blocks and read it back in the same block
lint_off -rule BLKSEQ -file "*tb_assemble.sv"

// Entries, waiters, keys and addresses are int and longint in the models and
// are compared with port fields of their own widths
lint_off -rule WIDTHEXPAND -file "*tb_assemble.sv"
lint_off -rule WIDTHTRUNC -file "*tb_assemble.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_assemble.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*lg_assemble_checker.sv" -match "Bits of *"

// Every row format draws from the same list of dimensions
lint_off -rule UNUSEDSIGNAL -file "*tb_assemble.sv" -match "*'fmt'*"

// The post-increment in a declaration gets a temporary, which the linter
// reports as undriven
lint_off -rule UNDRIVEN -file "*tb_assemble.sv" -match "*'__Vincrement*"

// The clock, counters and measurement totals start from their declarations
lint_off -rule PROCASSINIT -file "*tb_assemble.sv"
