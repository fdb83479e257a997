`verilator_config
// Without lg_cache, the nets that only the cache reads are left unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'cinv_table'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'cinv_slot_mask'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'cinv_first'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'cinv_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'rq_table'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'rq_gen_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'rq_fill'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'lc_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uinv_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uinv_table'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uinv_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uinv_row'*"
