`verilator_config
// Waivers for Verilator -Wall, each with its reason

// Gradient rows are 4-byte aligned, so the low offset bits are zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_update_data.v" -match "*'sd_start_grad_offset'*"
// The update arithmetic treats every chunk of a row alike, so the first-chunk flag is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_update_data.v" -match "*'cv_first'*"

// The context's reset, read valids and job_valid feed only its bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lg_job_ctx.v" -match "*'rst_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lg_job_ctx.v" -match "*'rd_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lg_job_ctx.v" -match "*'job_valid'*"

// The admitted record's valid, opcode, generation and bag count stay inside
// lg_queue, and builds without lg_update or lg_cache leave their slices unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'jctx_info'*"
