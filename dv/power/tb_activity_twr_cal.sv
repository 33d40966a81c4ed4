module tb_activity_twr_cal
  import il_pkg::*;
#(
    parameter int unsigned LINKS = 36
) (
    input logic       clk,
    input logic       rst,
    input logic [3:0] tag_load,
    input logic [3:0] group_load,
    input logic [3:0] bad_load,
    input logic [2:0] masked_load,
    input logic       flags_load
);

  // stage valid flags are below eight
  localparam int unsigned UNGATED = 4;
  localparam int unsigned TAG_W = $bits(tag_t);

  longint unsigned cycles = 0;
  int unsigned clocked;

  always_comb begin
    clocked = UNGATED;
    clocked += $countones(tag_load) * TAG_W;
    clocked += $countones(group_load) * WORD_INDEX_W;
    clocked += $countones(bad_load) * LINKS;
    clocked += $countones(masked_load) * LINKS;
    clocked += flags_load ? 2 * COLUMNS_PER_WORD + 1 : 0;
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
    .LINKS(LINKS)
) u_activity (
    .clk        (clk),
    .rst        (rst),
    .tag_load   (advance),
    .group_load (advance),
    .bad_load   (advance),
    .masked_load(advance[2:0]),
    .flags_load (advance[3])
);
`endif
