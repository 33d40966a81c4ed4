module il_esum_eqy
  import il_pkg::*;
#(
    localparam int unsigned TAG_W = $bits(tag_t),
    localparam int unsigned TOWER_W = TAG_W + 1 + WORD_INDEX_W +
        COLUMNS_PER_WORD * FULL_ROWS * (CLASS_W + ET_W + TOWER_ET_W + 4) +
        2 * COLUMNS_PER_WORD + FULL_LINKS,
    localparam int unsigned SUM_W = TAG_W + 1 + TOTAL_ET_W + 2 * MISSING_W + 1
) (
    input  logic                    clk,
    input  logic                    rst,
    input  cfg_t [1:0]              cfg_bank,
    input  logic [1:0][TOWER_W-1:0] tower_bits,
    output logic [1:0][  SUM_W-1:0] sum_bits
);

  // full build and the reduced build of rtl/build_formal.f, side by side
  for (genvar size = 0; size < 2; size++) begin : g_size
    localparam int unsigned ROWS = size == 0 ? FULL_ROWS : 6;
    localparam int unsigned COLS = size == 0 ? FULL_COLS : 6;
    localparam int unsigned HALO = size == 0 ? FULL_HALO : 2;
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD;
    localparam int unsigned SIZE_TOWER_W = TAG_W + 1 + WORD_INDEX_W +
        COLUMNS_PER_WORD * ROWS * (CLASS_W + ET_W + TOWER_ET_W + 4) + 2 * COLUMNS_PER_WORD + LINKS;

    il_cfg_if cfg ();
    il_twr_if #(
        .ROWS (ROWS),
        .LINKS(LINKS)
    ) tower ();
    il_sum_if sum ();

    assign cfg.bank = cfg_bank;
    assign {tower.tag, tower.valid, tower.group, tower.eg_class, tower.eg_et, tower.eg_saturated,
            tower.eg_nonzero, tower.tower_et, tower.tower_saturated, tower.tower_nonzero,
            tower.column_eg_quiet, tower.column_et_zero, tower.link_bad} =
        tower_bits[size][SIZE_TOWER_W-1:0];
    assign sum_bits[size] = {
      sum.tag, sum.valid, sum.total_et, sum.missing_x, sum.missing_y, sum.saturated
    };

    il_esum #(
        .ROWS(ROWS),
        .COLS(COLS),
        .HALO(HALO)
    ) u_esum (
        .clk  (clk),
        .rst  (rst),
        .cfg  (cfg.unit),
        .tower(tower.sink),
        .sum  (sum.source)
    );
  end

endmodule
