`verilator_config
// Waivers for Verilator -Wall on the update unit testbench, each with its reason

// The port models keep slots, jobs, responses and addresses in int and
// longint and compare them with port fields of their own widths
lint_off -rule WIDTHEXPAND -file "*tb_update_ctl.sv"
lint_off -rule WIDTHTRUNC -file "*tb_update_ctl.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_update_ctl.sv" -match "Bits of *variable are not used*"
lint_off -rule UNUSEDSIGNAL -file "*tb_update_ctl.sv" -match "Bits of signal are not used*"

// The clock and reset start low by their declarations, and one block each
// drives them afterwards
lint_off -rule PROCASSINIT -file "*tb_update_ctl.sv" -match "*'clk'*"
lint_off -rule PROCASSINIT -file "*tb_update_ctl.sv" -match "*'rst_n'*"
