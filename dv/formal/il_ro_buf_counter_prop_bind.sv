bind il_ro_buf_regs il_reg_counter_prop #(
    .ADDRESS(il_pkg::REG_RO_ACCEPT_COUNT)
) u_accept_count_prop (
    .clk      (clk),
    .rst      (rst),
    .request  (bus.request && bus.ready),
    .write    (bus.write),
    .address  (bus.address),
    .read_data(bus.read_data),
    .error    (bus.error),
    .step     (accepted),
    .count    (accept_count)
);

bind il_ro_buf_regs il_reg_counter_prop #(
    .ADDRESS(il_pkg::REG_RO_DROP_COUNT)
) u_drop_count_prop (
    .clk      (clk),
    .rst      (rst),
    .request  (bus.request && bus.ready),
    .write    (bus.write),
    .address  (bus.address),
    .read_data(bus.read_data),
    .error    (bus.error),
    .step     (dropped),
    .count    (drop_count)
);

bind il_ro_buf_regs il_reg_counter_prop #(
    .ADDRESS(il_pkg::REG_RO_WINDOW_ERROR_COUNT)
) u_window_error_count_prop (
    .clk      (clk),
    .rst      (rst),
    .request  (bus.request && bus.ready),
    .write    (bus.write),
    .address  (bus.address),
    .read_data(bus.read_data),
    .error    (bus.error),
    .step     (window_error),
    .count    (window_error_count)
);

bind il_ro_buf_regs il_reg_counter_prop #(
    .ADDRESS(il_pkg::REG_RO_THROTTLE_COUNT)
) u_throttle_count_prop (
    .clk      (clk),
    .rst      (rst),
    .request  (bus.request && bus.ready),
    .write    (bus.write),
    .address  (bus.address),
    .read_data(bus.read_data),
    .error    (bus.error),
    .step     (throttle_slot),
    .count    (throttle_count)
);
