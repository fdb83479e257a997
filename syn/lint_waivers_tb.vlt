`verilator_config
// Waivers for Verilator -Wall on the top-level testbench, each with its reason.
// They name files under dv/ only, so no engine warning is waived here.

// The memory, host and sink models and the checkers keep their own
// bookkeeping in blocking assignments inside clocked blocks and read it back
// in the same block; none of it is synthesized
lint_off -rule BLKSEQ -file "*/dv/tb/*"
lint_off -rule BLKSEQ -file "*/dv/checkers/*"

// Every model refreshes the watchdog's last_activity when its port moves,
// and only the watchdog reads it
lint_off -rule MULTIDRIVENPROC -file "*/dv/tb/*" -match "*'last_activity'*"

// The memory models take no notice of the burst size, type, cache and
// protection fields; the AXI checkers bound inside the engine check them
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_top.sv" -match "*_arsize'*"
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_top.sv" -match "*_arburst'*"
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_top.sv" -match "*_arcache'*"
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_top.sv" -match "*_arprot'*"
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_top.sv" -match "*_awsize'*"
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_top.sv" -match "*_awburst'*"
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_top.sv" -match "*_awcache'*"
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_top.sv" -match "*_awprot'*"

// The host tasks take int arguments, as the firmware calls do, and write only
// the bits of the register field or descriptor byte they fill; a register
// read returns 32 bits of which a wait may test a few
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_host.sv" -match "Bits of function variable are not used*"

// Ring indices are int arithmetic masked to 16 bits, and byte offsets are
// reduced modulo the line width before they index a beat
lint_off -rule WIDTHEXPAND -file "*/dv/tb/tb_host.sv"
lint_off -rule WIDTHTRUNC -file "*/dv/tb/tb_host.sv"
lint_off -rule WIDTHTRUNC -file "*/dv/tb/tb_pkg.sv"

// The clock starts low by its declaration and one always block toggles it
lint_off -rule PROCASSINIT -file "*/dv/tb/tb_top.sv" -match "*'clk'*"

// The register map is listed whole, though no test reads the ID register
lint_off -rule UNUSEDPARAM -file "*/dv/tb/tb_host.sv" -match "*'RegId'*"

// The AXI4-Lite checker is bound to the whole bus and checks handshakes and
// responses, not addresses or data
lint_off -rule UNUSEDSIGNAL -file "*/dv/checkers/lg_axil_chk.sv"

// The invariant checker keys stream packets by job tag and bag (TUSER bits 71
// to 8), which are unique across queues, so it leaves the queue byte unread
lint_off -rule UNUSEDSIGNAL -file "*/dv/checkers/lg_top_inv_chk.sv" -match "*'tuser'*"

// Loop indices of int width are compared with job numbers
lint_off -rule WIDTHEXPAND -file "*/dv/checkers/lg_output_chk.sv"

// The script runner discards the result of each table command, which
// table_command has already written to the dump for the checker
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_host.sv" -match "*'result'*"

// The abort status polls read without delays and leave the read response
// unchecked, as before they shared axil_read
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/tb_host.sv" -match "*'poll_resp'*"

// The update checker sees whole write addresses but checks only the page
// offset bits that decide a 4 KB split
lint_off -rule UNUSEDSIGNAL -file "*/dv/checkers/lg_update_chk.sv" -match "*'uw_addr'*"

// The admission cover points read only the opcode, bounds mode, pool mode
// and row format of the admitted record
lint_off -rule UNUSEDSIGNAL -file "*/dv/checkers/lg_cover_chk.sv" -match "*'jctx_info'*"
