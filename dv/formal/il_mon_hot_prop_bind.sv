bind il_mon_hot il_mon_hot_prop #(
    .TOWERS(TOWERS)
) u_hot_prop (
    .clk         (clk),
    .rst         (rst),
    .hot_write   (control_write),
    .hot_map     (hot_map),
    .hot_event   (hot_event),
    .count_step  (count_step),
    .count       (count),
    .column_valid(column_valid),
    .window      (window),
    .window_count(window_count),
    .window_end  (window_end),
    .counting    (counting),
    .update_due  (update_due)
);
