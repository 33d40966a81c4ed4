module il_jet_find_eqy
  import il_pkg::*;
#(
    localparam int unsigned TAG_W = $bits(tag_t),
    localparam int unsigned TOWER_W = TAG_W + 1 + WORD_INDEX_W +
        COLUMNS_PER_WORD * FULL_ROWS * (CLASS_W + ET_W + TOWER_ET_W + 4) +
        2 * COLUMNS_PER_WORD + 2 * FULL_LINKS,
    localparam int unsigned JET_W = TAG_W + 1 + JET_INDEX_W + FULL_CORE / 2 * (WINDOW_ET_W + 3),
    localparam int unsigned PILEUP_BITS = TAG_W + 1 + $bits(pileup_t)
) (
    input  logic                    clk,
    input  logic                    rst,
    input  cfg_t [1:0]              cfg_bank,
    input  logic [1:0][TOWER_W-1:0] tower_bits,
    output logic [1:0][  JET_W-1:0] jet_bits,
    output logic [1:0][PILEUP_BITS-1:0] pileup_bits
);

  // full build and the reduced build of rtl/build_formal.f, side by side
  for (genvar size = 0; size < 2; size++) begin : g_size
    localparam int unsigned ROWS = size == 0 ? FULL_ROWS : 6;
    localparam int unsigned COLS = size == 0 ? FULL_COLS : 6;
    localparam int unsigned HALO = size == 0 ? FULL_HALO : 2;
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD;
    localparam int unsigned JET_ROWS = (ROWS - 2 * HALO) / 2;
    localparam int unsigned SIZE_TOWER_W = TAG_W + 1 + WORD_INDEX_W +
        COLUMNS_PER_WORD * ROWS * (CLASS_W + ET_W + TOWER_ET_W + 4) + 2 * COLUMNS_PER_WORD +
        2 * LINKS;
    localparam int unsigned SIZE_JET_W = TAG_W + 1 + JET_INDEX_W + JET_ROWS * (WINDOW_ET_W + 3);

    il_cfg_if cfg ();
    il_twr_if #(
        .ROWS (ROWS),
        .LINKS(LINKS)
    ) tower ();
    il_jet_if #(.JET_ROWS(JET_ROWS)) jet ();
    il_pileup_if pileup ();

    assign cfg.bank = cfg_bank;
    assign {tower.tag, tower.valid, tower.group, tower.eg_class, tower.eg_et, tower.eg_saturated,
            tower.eg_nonzero, tower.tower_et, tower.tower_saturated, tower.tower_nonzero,
            tower.column_eg_quiet, tower.column_et_zero, tower.link_bad, tower.link_masked} =
        tower_bits[size][SIZE_TOWER_W-1:0];
    assign jet_bits[size][SIZE_JET_W-1:0] = {
      jet.tag, jet.valid, jet.jet_col, jet.is_jet, jet.et, jet.saturated, jet.excluded
    };
    assign pileup_bits[size] = {pileup.tag, pileup.valid, pileup.estimate};

    if (SIZE_JET_W < JET_W) begin : g_pad
      assign jet_bits[size][JET_W-1:SIZE_JET_W] = '0;
    end

    il_jet_find #(
        .ROWS(ROWS),
        .COLS(COLS),
        .HALO(HALO)
    ) u_jet_find (
        .clk   (clk),
        .rst   (rst),
        .cfg   (cfg.unit),
        .tower (tower.sink),
        .jet   (jet.source),
        .pileup(pileup.source)
    );
  end

endmodule
