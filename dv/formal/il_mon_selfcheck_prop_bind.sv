bind il_mon_rate il_mon_selfcheck_prop #(
    .PLANES(PLANES)
) u_selfcheck_prop (
    .clk             (clk),
    .rst             (rst),
    .mismatch_set    (mismatch_set),
    .selfcheck_clear (selfcheck_clear),
    .selfcheck_status(selfcheck_status),
    .selfcheck_event (selfcheck_event)
);
