module il_eg_find_column
  import il_pkg::*;
#(
    parameter int unsigned CORE = FULL_CORE,
    localparam int unsigned SLOTS = COLUMNS_PER_WORD,
    localparam int unsigned WINDOW_COLS = 2 * COLUMNS_PER_WORD,
    localparam int unsigned SUM_ROWS = CORE + 2,
    localparam int unsigned TEMPLATE_ROWS = CORE + 1,
    localparam int unsigned COLUMNS = SLOTS + 1
) (
    input  logic                                                        clk,
    input  logic                                                        rst,
    input  logic                                                        advance,
    input  logic [      SLOTS-1:0]                                      load_slot,
    input  logic [WINDOW_COLS-2:1][     SUM_ROWS-1:0][        ET_W-1:0] em_et,
    input  logic [WINDOW_COLS-2:1][     SUM_ROWS-1:0]                   em_saturated,
    input  logic [WINDOW_COLS-2:1][     SUM_ROWS-1:0]                   em_nonzero,
    input  logic [      SLOTS-1:0]                                      column_quiet,
    input  logic [      SLOTS-1:0][         CORE-1:0]                   tower_zero,
    output logic [    COLUMNS-1:0][TEMPLATE_ROWS-1:0][CLUSTER_ET_W-1:0] sum,
    output logic [    COLUMNS-1:0][TEMPLATE_ROWS-1:0]                   sum_saturated,
    output logic [    COLUMNS-1:0][         CORE-1:0]                   zero
);

  logic [SLOTS-1:0][TEMPLATE_ROWS-1:0][CLUSTER_ET_W-1:0] next_sum;
  logic [SLOTS-1:0][TEMPLATE_ROWS-1:0] next_saturated;
  logic [SLOTS-1:0][TEMPLATE_ROWS-1:0] next_live;

  logic [SLOTS-1:0][TEMPLATE_ROWS-1:0][CLUSTER_ET_W-1:0] slot_sum;
  logic [SLOTS-1:0][TEMPLATE_ROWS-1:0] slot_saturated;
  logic [SLOTS-1:0][TEMPLATE_ROWS-1:0] slot_live;
  logic [SLOTS-1:0][CORE-1:0] slot_zero;
  logic [SLOTS-1:0] slot_quiet;
  logic [TEMPLATE_ROWS-1:0][CLUSTER_ET_W-1:0] carry_sum;
  logic [TEMPLATE_ROWS-1:0] carry_saturated;
  logic [TEMPLATE_ROWS-1:0] carry_live;
  logic [CORE-1:0] carry_zero;
  logic carry_quiet;

  // inner 2x2 em sums, one per template position for every plane
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int row = 0; row < TEMPLATE_ROWS; row++) begin
        logic [3:0][ET_W-1:0] et;
        logic [3:0] saturated;
        logic [3:0] nonzero;
        for (int tower = 0; tower < 4; tower++) begin
          nonzero[tower] = em_nonzero[slot+1+tower%2][row+tower/2];
          et[tower] = nonzero[tower] ? em_et[slot+1+tower%2][row+tower/2] : '0;
          saturated[tower] = nonzero[tower] & em_saturated[slot+1+tower%2][row+tower/2];
        end
        next_sum[slot][row] = (CLUSTER_ET_W'(et[0]) + CLUSTER_ET_W'(et[1])) +
            (CLUSTER_ET_W'(et[2]) + CLUSTER_ET_W'(et[3]));
        next_saturated[slot][row] = |saturated;
        next_live[slot][row] = load_slot[slot] & (|nonzero);
      end
    end
  end

  // sums and quiet bits, held where the towers are zero or quiet
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_live   <= '0;
      slot_quiet  <= '1;
      carry_live  <= '0;
      carry_quiet <= 1'b1;
    end else if (advance) begin
      slot_live   <= next_live;
      slot_quiet  <= column_quiet;
      carry_live  <= slot_live[SLOTS-1];
      carry_quiet <= slot_quiet[SLOTS-1];
    end
  end

  // held sums are reset so that no start-up X reaches the region selection
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_sum        <= '0;
      slot_saturated  <= '0;
      slot_zero       <= '0;
      carry_sum       <= '0;
      carry_saturated <= '0;
      carry_zero      <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int row = 0; row < TEMPLATE_ROWS; row++) begin
          if (advance && next_live[slot][row]) begin
            slot_sum[slot][row] <= next_sum[slot][row];
            slot_saturated[slot][row] <= next_saturated[slot][row];
          end
        end
        if (advance && load_slot[slot] && !column_quiet[slot]) begin
          slot_zero[slot] <= tower_zero[slot];
        end
      end
      for (int row = 0; row < TEMPLATE_ROWS; row++) begin
        if (advance && slot_live[SLOTS-1][row]) begin
          carry_sum[row] <= slot_sum[SLOTS-1][row];
          carry_saturated[row] <= slot_saturated[SLOTS-1][row];
        end
      end
      if (advance && !slot_quiet[SLOTS-1]) begin
        carry_zero <= slot_zero[SLOTS-1];
      end
    end
  end

  // column 0 is the last slot of the previous group
  always_comb begin
    for (int row = 0; row < TEMPLATE_ROWS; row++) begin
      sum[0][row] = carry_live[row] ? carry_sum[row] : '0;
      sum_saturated[0][row] = carry_live[row] & carry_saturated[row];
      for (int slot = 0; slot < SLOTS; slot++) begin
        sum[slot+1][row] = slot_live[slot][row] ? slot_sum[slot][row] : '0;
        sum_saturated[slot+1][row] = slot_live[slot][row] & slot_saturated[slot][row];
      end
    end
    zero[0] = carry_quiet ? '1 : carry_zero;
    for (int slot = 0; slot < SLOTS; slot++) begin
      zero[slot+1] = slot_quiet[slot] ? '1 : slot_zero[slot];
    end
  end

endmodule
