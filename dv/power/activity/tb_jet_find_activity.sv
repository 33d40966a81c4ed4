`ifdef IL_ACTIVITY
module tb_jet_find_activity
  import il_pkg::*;
#(
    parameter int unsigned KEPT_ROWS = 10,
    parameter int unsigned KEPT_COLS = 10,
    parameter int unsigned FIRST_COL = 1,
    parameter int unsigned JET_ROWS = 8,
    parameter int unsigned STEP_W = 4
) (
    input logic                                clk,
    input logic                                rst,
    input logic                                tower_valid,
    input logic [          WORD_INDEX_W-1:0]   tower_group,
    input logic [          KEPT_ROWS-1:0]      held_load,
    input logic [2:0][KEPT_ROWS-1:0]           kept_load,
    input logic [KEPT_COLS-1:0][KEPT_ROWS-1:0] kept_live,
    input logic                                start,
    input logic                                step_active,
    input logic                                step_nonzero,
    input logic [2:0][KEPT_ROWS-1:0]           window_load,
    input logic                                window_valid,
    input logic [JET_ROWS-1:0]                 found
);

  int unsigned loaded;

  // flip-flops whose load enable is high, by register group
  always_comb begin
    loaded = 2;
    if (tower_valid) loaded += KEPT_ROWS;
    if (tower_valid) loaded += $countones(held_load) * (TOWER_ET_W + 2);
    for (int unsigned column = 0; column < KEPT_COLS; column++) begin
      if (tower_valid && int'(tower_group) == (2 * (FIRST_COL + column) + 1) / COLUMNS_PER_WORD) begin
        loaded += KEPT_ROWS + $countones(kept_load[(FIRST_COL+column)%3] | kept_live[column]) * (SUPER_ET_W + 1);
      end
    end
    if (start || step_active) loaded += STEP_W + 1;
    if (start) loaded += $bits(tag_t);
    if (step_active) loaded += 3 * KEPT_ROWS + $countones(window_load) * (SUPER_ET_W + 1);
    if (step_active && step_nonzero) loaded += JET_INDEX_W + $bits(tag_t);
    if (window_valid) loaded += JET_INDEX_W + $bits(tag_t) + JET_ROWS;
    if (window_valid) loaded += $countones(found) * (WINDOW_ET_W + 1);
  end

  tb_activity_count #(
      .NAME("il_jet_find")
  ) u_count (
      .clk   (clk),
      .rst   (rst),
      .loaded(loaded)
  );

endmodule

bind il_jet_find tb_jet_find_activity #(
    .KEPT_ROWS(KEPT_ROWS),
    .KEPT_COLS(KEPT_COLS),
    .FIRST_COL(FIRST_COL),
    .JET_ROWS (JET_ROWS),
    .STEP_W   (STEP_W)
) u_activity (
    .clk         (clk),
    .rst         (rst),
    .tower_valid (tower.valid),
    .tower_group (tower.group),
    .held_load   (pair_live[2]),
    .kept_load   (beat_live),
    .kept_live   (kept_live),
    .start       (start),
    .step_active (step_active),
    .step_nonzero(step != '0),
    .window_load (shift_live),
    .window_valid(window_valid),
    .found       (found)
);
`endif
