`verilator_config
// Waivers for Verilator -Wall on the lg_fetch unit testbench, each with its reason

// The client, port and memory models keep their bookkeeping in blocking
// assignments inside clocked blocks and read it back in the same block
lint_off -rule BLKSEQ -file "*tb_fetch.sv"

// Entries, IDs, beats and addresses are int and longint in the models and are
// compared with port fields of their own widths
lint_off -rule WIDTHEXPAND -file "*tb_fetch.sv"
lint_off -rule WIDTHTRUNC -file "*tb_fetch.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_fetch.sv" -match "Bits of *"

// Stream requests all carry queue 0, and their busy bits are not checked here
lint_off -rule UNUSEDSIGNAL -file "*tb_fetch.sv" -match "*'fetch_q_busy'*"

// The clock and the reset counters start from their declarations
lint_off -rule PROCASSINIT -file "*tb_fetch.sv"


// The progress checker's bounds live in a package of the checker's own file,
// so that a test can set them
lint_off -rule DECLFILENAME -file "*lg_fetch_port_progress_sva.sv" -match "*lg_fetch_port_progress_pkg*"

// The drop checker of lg_fetch sits beside the port checker in the checker's file
lint_off -rule DECLFILENAME -file "*lg_fetch_checker.sv" -match "*lg_fetch_drop_checker*"
