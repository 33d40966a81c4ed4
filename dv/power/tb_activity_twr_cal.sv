module tb_activity_twr_cal
  import il_pkg::*;
#(
    parameter int unsigned LINKS = 36,
    parameter int unsigned LIVE_GROUPS = 9,
    parameter int unsigned LIVE_ROWS = 8
) (
    input logic       clk,
    input logic       rst,
    input logic [3:0] tag_load,
    input logic [3:0] bad_load,
    input logic [2:0] masked_load,
    input logic       flags_load,
    input logic [3*LIVE_GROUPS-1:0] live_load
);

  // stage valid flags, stale flag and the first three group registers are below eight
  localparam int unsigned UNGATED = 4 + 1 + 3 * WORD_INDEX_W;
  localparam int unsigned TAG_W = $bits(tag_t);

  longint unsigned cycles = 0;
  int unsigned clocked;

  always_comb begin
    clocked = UNGATED;
    clocked += $countones(tag_load) * TAG_W;
    clocked += $countones(bad_load) * LINKS;
    clocked += $countones(masked_load) * LINKS;
    clocked += flags_load ? 2 * COLUMNS_PER_WORD + WORD_INDEX_W : 0;
    clocked += $countones(live_load) * LIVE_ROWS;
  end

  always @(posedge clk) begin
    if (!rst) begin
      cycles++;
      tb_activity_pkg::twr_cal_clocked += longint'(clocked);
    end
  end

  final begin
    if (cycles != 0) begin
      $display("activity il_twr_cal: %0d cycles, %0.1f flip-flops clocked per cycle", cycles,
               real'(tb_activity_pkg::twr_cal_clocked) / real'(cycles));
    end
  end

endmodule

`ifdef IL_ACTIVITY
bind il_twr_cal tb_activity_twr_cal #(
    .LINKS(LINKS),
    .LIVE_GROUPS(COLUMNS_PER_WORD * LIVE_GROUPS),
    .LIVE_ROWS(LIVE_GROUP < ROWS ? LIVE_GROUP : ROWS)
) u_activity (
    .clk        (clk),
    .rst        (rst),
    .tag_load({
      advance[3] && stage_tag[2] != stage_tag[3],
      advance[2] && stage_tag[1] != stage_tag[2],
      advance[1] && stage_tag[0] != stage_tag[1],
      advance[0] && column.tag != stage_tag[0]
    }),
    .bad_load({
      advance[3] && stage_link_bad[2] != stage_link_bad[3],
      advance[2] && stage_link_bad[1] != stage_link_bad[2],
      advance[1] && stage_link_bad[0] != stage_link_bad[1],
      advance[0] && link_bad != stage_link_bad[0]
    }),
    .masked_load({
      advance[2] && stage_link_masked[1] != stage_link_masked[2],
      advance[1] && stage_link_masked[0] != stage_link_masked[1],
      advance[0] && link_masked != stage_link_masked[0]
    }),
    .flags_load(advance[3]),
    .live_load(live_load)
);
`endif
