-f rtl/lg_core.f
rtl/lg_cache.v
rtl/lg_update_data.v
rtl/lg_update.v
