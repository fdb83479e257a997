`verilator_config
// Waivers for Verilator -Wall on the lg_update_data unit testbench, each with its reason

// Slots, beats and words are int in the vector reader and are compared with
// port fields of their own widths
lint_off -rule WIDTHEXPAND -file "*tb_update.sv"
lint_off -rule WIDTHTRUNC -file "*tb_update.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_update.sv" -match "Bits of *"

// The clock starts low by its declaration and one block toggles it
lint_off -rule PROCASSINIT -file "*tb_update.sv" -match "*'clk'*"
