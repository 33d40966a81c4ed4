module il_mon_hot_prop
  import il_pkg::*;
#(
    parameter int unsigned TOWERS = FULL_CORE * FULL_CORE
) (
    input logic                                      clk,
    input logic                                      rst,
    input logic                                      hot_write,
    input logic [      TOWERS-1:0]                   hot_map,
    input logic                                      hot_event,
    input logic [      TOWERS-1:0]                   count_step,
    input logic [      TOWERS-1:0][HOT_WINDOW_W-1:0] count,
    input logic                                      column_valid,
    input logic [HOT_WINDOW_W-1:0]                   window,
    input logic [HOT_WINDOW_W-1:0]                   window_count,
    input logic                                      window_end,
    input logic                                      counting,
    input logic                                      update_due
);

  logic              live_q;
  logic              hot_write_q;
  logic              hot_event_q;
  logic [TOWERS-1:0] hot_map_q;
  logic [TOWERS-1:0] risen;
  logic [TOWERS-1:0] wrapping;
  logic [TOWERS-1:0] not_cleared;
  logic [TOWERS-1:0] above_window;

  always_ff @(posedge clk) begin
    live_q      <= !rst;
    hot_write_q <= hot_write;
    hot_event_q <= hot_event;
    hot_map_q   <= hot_map;
  end

  // hot map and activity counts
  assign risen = hot_map & ~hot_map_q;

  hot_cause_with_new_tower :
  assert property (@(posedge clk) disable iff (rst) !live_q || hot_event_q == (risen != '0))
  else $error("hot-tower cause %0d, towers that became hot 0x%0x", hot_event_q, risen);

  hot_write_keeps_map :
  assert property (@(posedge clk) disable iff (rst) !(live_q && hot_write_q) || hot_map == hot_map_q)
  else $error("HOT_MAP changed with a HOT_CTRL write");

  for (genvar tower = 0; tower < TOWERS; tower++) begin : g_tower
    assign wrapping[tower] = count_step[tower] && count[tower] == '1;
    assign not_cleared[tower] = count[tower] != '0;
    assign above_window[tower] = count[tower] > window_count;
  end

  hot_count_never_wraps :
  assert property (@(posedge clk) disable iff (rst) wrapping == '0)
  else $error("activity count steps past its maximum, towers 0x%0x", wrapping);

  hot_write_clears_counts :
  assert property (@(posedge clk) disable iff (rst) !(live_q && hot_write_q) || not_cleared == '0)
  else $error("activity counts not cleared by a HOT_CTRL write");

  // The window count never passes WINDOW, and every count stays below it, so
  // the counts cannot wrap. These four hold the induction for the one above.
  hot_count_within_window :
  assert property (@(posedge clk) disable iff (rst) above_window == '0)
  else
    $error("activity count above the window count %0d, towers 0x%0x", window_count, above_window);

  hot_window_count_bounded :
  assert property (@(posedge clk) disable iff (rst) window_count <= window)
  else $error("window count %0d above WINDOW %0d", window_count, window);

  hot_full_window_ends :
  assert property (@(posedge clk) disable iff (rst)
      !(window != '0 && window_count == window) || (window_end && counting))
  else $error("window count reached WINDOW without a window end");

  hot_window_end_pending :
  assert property (@(posedge clk) disable iff (rst) !window_end || column_valid || update_due)
  else $error("window end left without its map update");

endmodule
