`verilator_config
// Waivers for Verilator -Wall, each with its reason

// Every unit takes the full job-slot record and reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*/rtl/*" -match "*job_info*"
