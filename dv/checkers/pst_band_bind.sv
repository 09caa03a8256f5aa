// Checker of pst_band on every instance
bind pst_band pst_band_checker #(
    .ARRAY_ROWS    (ARRAY_ROWS),
    .ARRAY_COLS    (ARRAY_COLS),
    .KERNEL_SAMPLES(KERNEL_SAMPLES),
    .KERNEL_LINES  (KERNEL_LINES),
    .SEARCH_RAMS   (SEARCH_RAMS),
    .REF_RAMS      (REF_RAMS),
    .LINE_WORDS    (LINE_WORDS)
) u_pst_band_checker (.*);
