bind il_mon_counter il_mon_counter_prop #(
    .STEP_W(STEP_W)
) u_counter_prop (
    .clk  (clk),
    .rst  (rst),
    .clear(clear),
    .step (step),
    .count(count)
);
