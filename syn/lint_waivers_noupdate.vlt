`verilator_config
// Without lg_update, the nets that only the update unit reads are left unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'ujob_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'jctx_update'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'ujob_job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'su_req_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uw_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uw_done_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uw_done_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'uinv_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'ue_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'ue_done_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lg_top.v" -match "*'ue_done_resp'*"
