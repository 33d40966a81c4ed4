module il_reg_counter_prop
  import il_pkg::*;
#(
    parameter logic [APB_ADDR_W-1:0] ADDRESS = REG_RO_ACCEPT_COUNT
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  request,
    input logic                  write,
    // only the word is decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_ADDR_W-1:0] address,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [APB_DATA_W-1:0] read_data,
    input logic                  error,
    input logic                  step,
    input logic [APB_DATA_W-1:0] count
);

  localparam logic [APB_DATA_W-1:0] FULL = '1;

  logic                  access;
  logic                  clear;
  logic                  live_q;
  logic                  clear_q;
  logic                  step_q;
  logic [APB_DATA_W-1:0] count_q;
  logic [APB_DATA_W-1:0] expected;

  // an access is taken in the cycle that answers it, and a write clears
  assign access = request && address[APB_ADDR_W-1:2] == ADDRESS[APB_ADDR_W-1:2];
  assign clear  = access && write;

  // the cycle before, which the count must follow from
  always_ff @(posedge clk) begin
    live_q  <= !rst;
    clear_q <= clear;
    step_q  <= step;
    count_q <= count;
  end

  assign expected = step_q && count_q != FULL ? count_q + 1'b1 : count_q;

  // counting
  count_held :
  assert property (@(posedge clk) disable iff (rst)
      !(live_q && !clear_q && !step_q) || count == count_q)
  else $error("counter 0x%04x moved from %0d to %0d without a step", ADDRESS, count_q, count);

  count_steps :
  assert property (@(posedge clk) disable iff (rst) !(live_q && !clear_q) || count == expected)
  else $error("counter 0x%04x stepped from %0d reads %0d", ADDRESS, count_q, count);

  count_stops_at_max :
  assert property (@(posedge clk) disable iff (rst)
      !(live_q && !clear_q && count_q == FULL) || count == FULL)
  else $error("counter 0x%04x left 0x%08x without a clear", ADDRESS, count_q);

  count_never_wraps :
  assert property (@(posedge clk) disable iff (rst) !(live_q && !clear_q) || count >= count_q)
  else $error("counter 0x%04x fell from %0d to %0d without a clear", ADDRESS, count_q, count);

  // a clearing write and a step in one cycle leave the step
  clear_keeps_step :
  assert property (@(posedge clk) disable iff (rst)
      !(live_q && clear_q) || count == APB_DATA_W'(step_q))
  else $error("counter 0x%04x cleared with step %0d reads %0d", ADDRESS, step_q, count);

  // bus answers
  count_read :
  assert property (@(posedge clk) disable iff (rst)
      !(access && !write) || (!error && read_data == count))
  else $error("counter 0x%04x reads %0d, holds %0d", ADDRESS, read_data, count);

  clear_accepted :
  assert property (@(posedge clk) disable iff (rst) !clear || !error)
  else $error("clearing write to counter 0x%04x refused", ADDRESS);

endmodule
