+define+LG_HAS_UPDATE=0
-f rtl/lg_core.f
rtl/lg_cache_fill.v
rtl/lg_cache_data.v
rtl/lg_cache.v
