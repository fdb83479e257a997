`verilator_config
// Waivers for Verilator -Wall on the lg_regs and lg_reconf unit testbench, each with its reason

// Tasks take int arguments, as the firmware calls do, and a register read
// returns 32 bits of which a check tests the fields it names
lint_off -rule UNUSEDSIGNAL -file "*tb_regs*" -match "Bits of function variable are not used*"

// The abort broadcast's active mask is checked by lg_reconf_chk, bound inside
// lg_reconf, so the testbench leaves its own copy unread
lint_off -rule UNUSEDSIGNAL -file "*tb_regs.sv" -match "*'abort_active'*"
