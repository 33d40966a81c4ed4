bind il_ctl il_reg_counter_prop #(
    .ADDRESS(il_pkg::REG_CZ_IGNORED_COUNT)
) u_cz_ignored_count_prop (
    .clk      (clk),
    .rst      (rst),
    .request  (psel && penable && pready),
    .write    (pwrite),
    .address  (paddr),
    .read_data(prdata),
    .error    (pslverr),
    .step     (zero_ignored),
    .count    (u_regs.zero_ignored_count_q)
);

bind il_ctl il_reg_counter_prop #(
    .ADDRESS(il_pkg::REG_DEFER_COUNT)
) u_defer_count_prop (
    .clk      (clk),
    .rst      (rst),
    .request  (psel && penable && pready),
    .write    (pwrite),
    .address  (paddr),
    .read_data(prdata),
    .error    (pslverr),
    .step     (defer),
    .count    (u_regs.defer_count_q)
);

bind il_ctl il_reg_counter_prop #(
    .ADDRESS(il_pkg::REG_COMMIT_COUNT)
) u_commit_count_prop (
    .clk      (clk),
    .rst      (rst),
    .request  (psel && penable && pready),
    .write    (pwrite),
    .address  (paddr),
    .read_data(prdata),
    .error    (pslverr),
    .step     (commit),
    .count    (u_regs.commit_count_q)
);

bind il_ctl il_reg_counter_prop #(
    .ADDRESS(il_pkg::REG_REFUSED_COUNT)
) u_refused_count_prop (
    .clk      (clk),
    .rst      (rst),
    .request  (psel && penable && pready),
    .write    (pwrite),
    .address  (paddr),
    .read_data(prdata),
    .error    (pslverr),
    .step     (refuse),
    .count    (u_regs.refused_count_q)
);
