module il_mon_counter_prop
  import il_pkg::*;
#(
    parameter int unsigned STEP_W = 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   clear,
    input logic [     STEP_W-1:0] step,
    input logic [MON_COUNT_W-1:0] count
);

  localparam logic [MON_COUNT_W-1:0] FULL = '1;

  // the cycle before, which the count must follow from
  logic                   live_q;
  logic                   clear_q;
  logic [     STEP_W-1:0] step_q;
  logic [MON_COUNT_W-1:0] count_q;
  logic [  MON_COUNT_W:0] sum;
  logic [MON_COUNT_W-1:0] expected;

  always_ff @(posedge clk) begin
    live_q  <= !rst;
    clear_q <= clear;
    step_q  <= step;
    count_q <= count;
  end

  assign sum = {1'b0, count_q} + (MON_COUNT_W + 1)'(step_q);
  assign expected = sum[MON_COUNT_W] ? FULL : sum[MON_COUNT_W-1:0];

  // counting
  count_held :
  assert property (@(posedge clk) disable iff (rst)
      !(live_q && !clear_q && step_q == '0) || count == count_q)
  else $error("counter moved from %0d to %0d without a step", count_q, count);

  count_steps :
  assert property (@(posedge clk) disable iff (rst) !(live_q && !clear_q) || count == expected)
  else $error("counter %0d stepped by %0d reads %0d", count_q, step_q, count);

  count_stops_at_max :
  assert property (@(posedge clk) disable iff (rst)
      !(live_q && !clear_q && count_q == FULL) || count == FULL)
  else $error("counter left 0x%08x without a clear", count_q);

  count_never_wraps :
  assert property (@(posedge clk) disable iff (rst) !(live_q && !clear_q) || count >= count_q)
  else $error("counter fell from %0d to %0d without a clear", count_q, count);

  // a clearing write and a step in one cycle leave the step
  clear_keeps_step :
  assert property (@(posedge clk) disable iff (rst)
      !(live_q && clear_q) || count == MON_COUNT_W'(step_q))
  else $error("counter cleared with step %0d reads %0d", step_q, count);

endmodule
