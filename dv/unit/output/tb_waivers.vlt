`verilator_config
// Waivers for Verilator -Wall on the lg_output unit testbench, each with its reason

// The lane, readout, write port and sink models keep their bookkeeping in
// blocking assignments inside clocked blocks and read it back in the same block
lint_off -rule BLKSEQ -file "*tb_output.sv"

// Lanes, groups, jobs and positions are int and longint in the models and are
// compared with port fields of their own widths
lint_off -rule WIDTHEXPAND -file "*tb_output.sv"
lint_off -rule WIDTHTRUNC -file "*tb_output.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_output.sv" -match "Bits of *"

// Every model refreshes the watchdog's last_progress when its port moves, and
// the lane model and the reset step both clear lane_done
lint_off -rule MULTIDRIVENPROC -file "*tb_output.sv" -match "*'last_progress'*"
lint_off -rule MULTIDRIVENPROC -file "*tb_output.sv" -match "*'lane_done'*"

// No update error record is offered (ue_valid stays low), so the port's
// ready and its completions are never read
lint_off -rule UNUSEDSIGNAL -file "*tb_output.sv" -match "*'ue_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*tb_output.sv" -match "*'ue_done_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*tb_output.sv" -match "*'ue_done_resp'*"

// Port signals and counters start from their declarations
lint_off -rule PROCASSINIT -file "*tb_output.sv"
