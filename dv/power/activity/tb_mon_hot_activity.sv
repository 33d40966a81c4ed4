`ifdef IL_ACTIVITY
module tb_mon_hot_activity
  import il_pkg::*;
#(
    parameter int unsigned TOWERS = FULL_CORE * FULL_CORE,
    parameter int unsigned OCCUPANCY_W = $clog2(TOWERS + 1),
    parameter int unsigned PART_W = $clog2(FULL_CORE + 1)
) (
    input logic              clk,
    input logic              rst,
    input logic              control_write,
    input logic              clear_counts,
    input logic              release_now,
    input logic              window_nonzero,
    input logic [TOWERS-1:0] count_step,
    input logic [TOWERS-1:0][HOT_WINDOW_W-1:0] count,
    input logic              part_nonzero,
    input logic              part_live,
    input logic              update,
    input logic              column_valid,
    input logic              part_valid,
    input logic              part_last
);

  int unsigned loaded;

  // flip-flops whose load enable is high, by register group
  always_comb begin
    loaded = 2;
    if (control_write) loaded += 2 * HOT_WINDOW_W;
    if (clear_counts) loaded += HOT_WINDOW_W + 2 + TOWERS * HOT_WINDOW_W;
    else begin
      if (release_now) loaded += 2 + (window_nonzero ? HOT_WINDOW_W : 0);
      for (int unsigned tower = 0; tower < TOWERS; tower++) begin
        if (count_step[tower]) loaded += count[tower][7:0] == '1 ? HOT_WINDOW_W : 8;
      end
    end
    if (update) loaded += TOWERS;
    if (column_valid) loaded += 3;
    if (column_valid && (part_nonzero || part_live)) loaded += COLUMNS_PER_WORD * PART_W;
    if (part_valid) loaded += 1;
    if (part_valid && part_live) loaded += OCCUPANCY_W;
    if (part_valid && part_last) loaded += OCCUPANCY_W;
  end

  tb_activity_count #(
      .NAME("il_mon_hot")
  ) u_count (
      .clk   (clk),
      .rst   (rst),
      .loaded(loaded)
  );

endmodule

bind il_mon_hot tb_mon_hot_activity #(
    .TOWERS     (TOWERS),
    .OCCUPANCY_W(OCCUPANCY_W),
    .PART_W     (PART_W)
) u_activity (
    .clk           (clk),
    .rst           (rst),
    .control_write (control_write),
    .clear_counts  (clear_counts),
    .release_now   (release_now),
    .window_nonzero(window != '0),
    .count_step    (count_step),
    .count         (count),
    .part_nonzero  (part != '0),
    .part_live     (part_live),
    .update        (update),
    .column_valid  (column_valid),
    .part_valid    (part_valid),
    .part_last     (part_last)
);
`endif
