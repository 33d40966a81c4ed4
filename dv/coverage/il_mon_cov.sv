module il_mon_cov (
    input logic clk,
    input logic rst,
    input logic link_error,
    input logic selfcheck_event,
    input logic hot_event,
    input logic spy_done,
    input logic injected,
    input logic pattern_refused
);

  link_error_released: cover property (@(posedge clk) disable iff (rst) link_error);
  selfcheck_mismatch: cover property (@(posedge clk) disable iff (rst) selfcheck_event);
  hot_tower_update: cover property (@(posedge clk) disable iff (rst) hot_event);
  spy_capture_done: cover property (@(posedge clk) disable iff (rst) spy_done);
  injected_crossing: cover property (@(posedge clk) disable iff (rst) injected);
  pattern_write_refused: cover property (@(posedge clk) disable iff (rst) pattern_refused);

endmodule

bind il_mon il_mon_cov u_mon_cov (
    .clk            (clk),
    .rst            (rst),
    .link_error     (u_link.link_error),
    .selfcheck_event(u_rate.selfcheck_event),
    .hot_event      (u_hot.hot_event),
    .spy_done       (u_spy.done_event),
    .injected       (u_inject.injected_now),
    .pattern_refused(bus.write && target == TARGET_PATTERN && refuse)
);
