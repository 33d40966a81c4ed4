module il_ctl_slot_cov (
    input logic clk,
    input logic rst,
    input logic zero_ignored,
    input logic zero_accepted,
    input logic restart_accepted,
    input logic draining,
    input logic stop,
    input logic slot_end,
    input logic bcid_last
);

  crossing_zero_taken: cover property (@(posedge clk) disable iff (rst) zero_accepted);
  crossing_zero_ignored: cover property (@(posedge clk) disable iff (rst) zero_ignored);
  restart_taken: cover property (@(posedge clk) disable iff (rst) restart_accepted);
  restart_drained: cover property (@(posedge clk) disable iff (rst) draining && stop);
  crossing_number_wrap: cover property (@(posedge clk) disable iff (rst) slot_end && bcid_last);

endmodule

module il_ctl_commit_cov (
    input logic clk,
    input logic rst,
    input logic defer,
    input logic deferred,
    input logic commit_running,
    input logic commit_stopped
);

  commit_at_resync: cover property (@(posedge clk) disable iff (rst) commit_running && !deferred);
  commit_deferred: cover property (@(posedge clk) disable iff (rst) defer);
  deferred_commit_taken: cover property (@(posedge clk) disable iff (rst) commit_running && deferred);
  commit_while_stopped: cover property (@(posedge clk) disable iff (rst) commit_stopped);

endmodule

bind il_ctl_slot il_ctl_slot_cov u_slot_cov (
    .clk             (clk),
    .rst             (rst),
    .zero_ignored    (zero_ignored),
    .zero_accepted   (zero_accepted),
    .restart_accepted(restart_accepted),
    .draining        (draining_q),
    .stop            (stop),
    .slot_end        (slot_end),
    .bcid_last       (&bcid_q)
);

bind il_ctl_commit il_ctl_commit_cov u_commit_cov (
    .clk           (clk),
    .rst           (rst),
    .defer         (defer),
    .deferred      (deferred_q),
    .commit_running(commit_running),
    .commit_stopped(commit_stopped)
);
