// Cache cover points, bound in the top-level and cache unit coverage builds
bind lg_cache lg_cover_cache_chk u_cover_cache_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .look             (s2_look),
    .found            (found),
    .hit              (hit),
    .fill             (fill),
    .fill_result      (val_valid),
    .fill_ok          (val_ok),
    .sweep_busy       (sweep_busy),
    .update_invalidate(s2_uinv),
    .lookup_set       (s2_set_reg),
    .fill_set         (val_set)
);
