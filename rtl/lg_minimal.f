+define+LG_HAS_CACHE=0
+define+LG_HAS_UPDATE=0
-f rtl/lg_core.f
