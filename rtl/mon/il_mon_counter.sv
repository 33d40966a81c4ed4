module il_mon_counter
  import il_pkg::*;
#(
    parameter int unsigned STEP_W = 1
) (
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   clear,
    input  logic [     STEP_W-1:0] step,
    output logic [MON_COUNT_W-1:0] count
);

  logic [MON_COUNT_W-1:0] base;
  logic [  MON_COUNT_W:0] sum;

  // a clearing write and a step in one cycle leave the step
  assign base = clear ? '0 : count;
  assign sum  = {1'b0, base} + (MON_COUNT_W + 1)'(step);

  always_ff @(posedge clk) begin
    if (rst) begin
      count <= '0;
    end else if (clear || step != '0) begin
      count <= sum[MON_COUNT_W] ? '1 : sum[MON_COUNT_W-1:0];
    end
  end

endmodule
