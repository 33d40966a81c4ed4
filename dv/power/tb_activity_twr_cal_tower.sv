module tb_activity_twr_cal_tower
  import il_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic [3:0] load
);

  localparam int unsigned STAGE_1 = 2 * ET_W + 2;
  localparam int unsigned STAGE_2 = 2 * CLASS_CODES + 1 + 2 * ET_W + TOWER_ET_W + RATIO_W + 2;
  localparam int unsigned STAGE_3 = 1 + 2 * CLASS_W + ET_W + RATIO_W + 2 * ET_W + TOWER_ET_W + 2;
  localparam int unsigned OUTPUTS = CLASS_W + ET_W + 2 + TOWER_ET_W + 2;

  int unsigned clocked;

  always_comb begin
    clocked = load[0] ? STAGE_1 : 0;
    clocked += load[1] ? STAGE_2 : 0;
    clocked += load[2] ? STAGE_3 : 0;
    clocked += load[3] ? OUTPUTS : 0;
  end

  always @(posedge clk) begin
    if (!rst) tb_activity_pkg::twr_cal_clocked += longint'(clocked);
  end

endmodule

`ifdef IL_ACTIVITY
bind il_twr_cal_tower tb_activity_twr_cal_tower u_activity (
    .clk      (clk),
    .rst      (rst),
    .load     ({output_load, advance[2] && live_2, advance[1] && live_1, advance[0] && live})
);
`endif
