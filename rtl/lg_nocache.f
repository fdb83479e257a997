+define+LG_HAS_CACHE=0
-f rtl/lg_core.f
rtl/lg_update_grad.v
rtl/lg_update_alu.v
rtl/lg_update_fold.v
rtl/lg_update_sum.v
rtl/lg_update_step.v
rtl/lg_update_pack.v
rtl/lg_update_data.v
rtl/lg_update_index.v
rtl/lg_update_jobs.v
rtl/lg_update_write.v
rtl/lg_update_slots.v
rtl/lg_update_ctl.v
rtl/lg_update.v
