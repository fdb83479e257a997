`verilator_config
// Waivers for Verilator -Wall, each with its reason

// Every unit takes the full job-slot record and reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*/rtl/*" -match "*job_info*"

// Gradient rows are 4-byte aligned, so the low offset bits are zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_update_data.v" -match "*'sd_start_grad_offset'*"
// The update arithmetic treats every chunk of a row alike, so the first-chunk flag is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_update_data.v" -match "*'cv_first'*"
// A starting update slot reads only its own fields of the job-slot record
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_update_data.v" -match "*'start_job_info'*"
