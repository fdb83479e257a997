`verilator_config
// Waivers for Verilator -Wall on the lg_queue unit testbench, each with its reason

// The ring, memory and peer models keep their bookkeeping in blocking
// assignments inside clocked blocks and read it back in the same block
lint_off -rule BLKSEQ -file "*tb_queue.sv"

// The job table is the scoreboard of every model process. Each process
// writes only the fields of the events it sees.
lint_off -rule MULTIDRIVENPROC -file "*tb_queue.sv" -match "*'tj'*"

// Tasks take int arguments, as the firmware calls do, and use only the bits
// of the field they fill
lint_off -rule UNUSEDSIGNAL -file "*tb_queue.sv" -match "Bits of function variable are not used*"
