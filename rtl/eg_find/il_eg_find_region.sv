module il_eg_find_region
  import il_pkg::*;
#(
    parameter int unsigned CORE = FULL_CORE,
    parameter int unsigned PLANES = FULL_PLANES,
    localparam int unsigned REGION_ROWS = CORE / 2,
    localparam int unsigned TEMPLATE_ROWS = CORE + 1,
    localparam int unsigned TEMPLATES = 6
) (
    input  logic [       PLANES-1:0][           CORE:1] left_b1,
    input  logic [       PLANES-1:0][         CORE-1:0] left_c1,
    input  logic [       PLANES-1:0][           CORE:1] right_b1,
    input  logic [       PLANES-1:0][         CORE-1:0] right_c1,
    input  logic [TEMPLATE_ROWS-1:0][ CLUSTER_ET_W-1:0] left_sum,
    input  logic [TEMPLATE_ROWS-1:0]                    left_sum_saturated,
    input  logic [TEMPLATE_ROWS-1:0][ CLUSTER_ET_W-1:0] right_sum,
    input  logic [TEMPLATE_ROWS-1:0]                    right_sum_saturated,
    input  logic [         CORE-1:0]                    left_zero,
    input  logic [         CORE-1:0]                    right_zero,
    input  logic [       PLANES-1:0][      CLASS_W-1:0] threshold,
    output logic [  REGION_ROWS-1:0][REGION_CODE_W-1:0] code,
    output logic [  REGION_ROWS-1:0][ CLUSTER_ET_W-1:0] cluster_et,
    output logic [  REGION_ROWS-1:0]                    saturated,
    output logic [  REGION_ROWS-1:0]                    quiet,
    output logic [  REGION_ROWS-1:0]                    candidate,
    output logic [       PLANES-1:0][  REGION_ROWS-1:0] plane_flag
);

  always_comb begin
    for (int region_row = 0; region_row < REGION_ROWS; region_row++) begin
      int unsigned top;
      logic [PLANES-1:0][TEMPLATES-1:0] hit;
      logic [PLANES-1:0][TEMPLATES-1:0] first;
      logic [PLANES-1:0] flag;
      logic [PLANES-1:0] winner;
      logic [TEMPLATES-1:0] chosen;
      logic [TEMPLATES-1:0][CLUSTER_ET_W-1:0] template_sum;
      logic [TEMPLATES-1:0] template_saturated;
      logic [CLASS_W-1:0] winning_threshold;
      logic higher;

      top = 2 * region_row;

      // the six templates in priority order: three in the left column, then three in the right
      for (int plane = 0; plane < PLANES; plane++) begin
        hit[plane] = {
          right_b1[plane][top+2],
          right_b1[plane][top+1] | right_c1[plane][top+1],
          right_c1[plane][top],
          left_b1[plane][top+2],
          left_b1[plane][top+1] | left_c1[plane][top+1],
          left_c1[plane][top]
        };
        first[plane] = hit[plane] & (~hit[plane] + 1'b1);
        flag[plane] = |hit[plane];
      end
      template_sum = {
        right_sum[top+2],
        right_sum[top+1],
        right_sum[top],
        left_sum[top+2],
        left_sum[top+1],
        left_sum[top]
      };
      template_saturated = {
        right_sum_saturated[top+2],
        right_sum_saturated[top+1],
        right_sum_saturated[top],
        left_sum_saturated[top+2],
        left_sum_saturated[top+1],
        left_sum_saturated[top]
      };

      // highest plane with a flag wins
      higher = 1'b0;
      for (int plane = PLANES - 1; plane >= 0; plane--) begin
        winner[plane] = flag[plane] & !higher;
        higher = higher | flag[plane];
      end

      chosen = '0;
      winning_threshold = '0;
      for (int plane = 0; plane < PLANES; plane++) begin
        chosen = chosen | (winner[plane] ? first[plane] : '0);
        winning_threshold = winning_threshold | (winner[plane] ? threshold[plane] : '0);
      end

      cluster_et[region_row] = '0;
      saturated[region_row]  = 1'b0;
      for (int index = 0; index < TEMPLATES; index++) begin
        cluster_et[region_row] = cluster_et[region_row] | (chosen[index] ? template_sum[index] : '0);
        saturated[region_row] = saturated[region_row] | (chosen[index] & template_saturated[index]);
      end

      quiet[region_row] = left_zero[top] & left_zero[top+1] & right_zero[top] & right_zero[top+1];
      if (higher) begin
        code[region_row] = winning_threshold;
      end else if (quiet[region_row]) begin
        code[region_row] = REGION_QUIET;
      end else begin
        code[region_row] = REGION_NEITHER;
      end

      // a self-check threshold of 0 or 7 gives a flag without a candidate
      candidate[region_row] = higher && winning_threshold != REGION_QUIET &&
          winning_threshold != REGION_NEITHER;

      for (int plane = 0; plane < PLANES; plane++) begin
        plane_flag[plane][region_row] = flag[plane];
      end
    end
  end

endmodule
