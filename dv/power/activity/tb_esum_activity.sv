`ifdef IL_ACTIVITY
module tb_esum_activity
  import il_pkg::*;
(
    input logic                        clk,
    input logic                        rst,
    input logic                        tower_valid,
    input logic [COLUMNS_PER_WORD-1:0] live_in,
    input logic                        valid_1,
    input logic [COLUMNS_PER_WORD-1:0] live_1,
    input logic                        valid_2,
    input logic [COLUMNS_PER_WORD-1:0] live_2,
    input logic                        valid_3,
    input logic [COLUMNS_PER_WORD-1:0] live_3,
    input logic                        core_beat,
    input logic                        emit
);

  localparam int unsigned LANES = COLUMNS_PER_WORD;
  localparam int unsigned STAGE_W = $bits(tag_t) + WORD_INDEX_W + LANES;
  localparam int unsigned PART_W = 4 * (TOWER_ET_W + 2);
  localparam int unsigned PRODUCT_W = COLUMN_SUM_W + 1 + TRIG_W;
  localparam int unsigned SUMS_W = TOTAL_ET_W + 2 * MISSING_W;

  int unsigned loaded;

  // flip-flops whose load enable is high, by stage
  always_comb begin
    loaded = 5;
    if (tower_valid) loaded += STAGE_W + LANES + $countones(live_in) * PART_W;
    if (valid_1) loaded += STAGE_W + LANES + $countones(live_1) * (COLUMN_SUM_W + 2 * TRIG_W);
    if (valid_2) loaded += STAGE_W + 1 + $countones(live_2) * 2 * PRODUCT_W;
    if (valid_2 && live_2 != '0) loaded += COLUMN_SUM_W + $clog2(LANES + 1);
    if (valid_3 && core_beat) loaded += 2;
    if (valid_3 && core_beat && live_3 != '0) loaded += SUMS_W;
    if (emit) loaded += $bits(tag_t) + SUMS_W + 1;
  end

  tb_activity_count #(
      .NAME("il_esum")
  ) u_count (
      .clk   (clk),
      .rst   (rst),
      .loaded(loaded)
  );

endmodule

bind il_esum tb_esum_activity u_activity (
    .clk        (clk),
    .rst        (rst),
    .tower_valid(tower.valid),
    .live_in    (live_in),
    .valid_1    (valid_1),
    .live_1     (live_1),
    .valid_2    (valid_2),
    .live_2     (live_2),
    .valid_3    (valid_3),
    .live_3     (live_3),
    .core_beat  (core_beat),
    .emit       (emit)
);
`endif
