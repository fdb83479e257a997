`verilator_config
// Without lg_cache and lg_update, the nets that only those units read are left unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'cinv_table'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'cinv_slot_mask'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'cinv_first'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'cinv_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'ujob_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'jctx_update'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'ujob_job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'su_req_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'rq_table'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'rq_gen_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'rq_fill'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'lc_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uw_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uw_done_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uw_done_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uinv_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uinv_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uinv_table'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uinv_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uinv_row'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'ue_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'ue_done_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'ue_done_resp'*"
