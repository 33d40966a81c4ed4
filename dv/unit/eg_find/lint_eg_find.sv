module lint_eg_find
  import il_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned HALO = FULL_HALO,
    parameter int unsigned PLANES = FULL_PLANES,
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD,
    localparam int unsigned CORE = ROWS - 2 * HALO,
    localparam int unsigned REGION_ROWS = CORE / 2
) (
    input  logic                                                           clk,
    input  logic                                                           rst,
    input  cfg_t [                 1:0]                                    bank,
    input  tag_t                                                           tower_tag,
    input  logic                                                           tower_valid,
    input  logic [    WORD_INDEX_W-1:0]                                    tower_group,
    input  logic [COLUMNS_PER_WORD-1:0][         ROWS-1:0][   CLASS_W-1:0] eg_class,
    input  logic [COLUMNS_PER_WORD-1:0][         ROWS-1:0][      ET_W-1:0] eg_et,
    input  logic [COLUMNS_PER_WORD-1:0][         ROWS-1:0]                 eg_saturated,
    input  logic [COLUMNS_PER_WORD-1:0][         ROWS-1:0]                 eg_nonzero,
    input  logic [COLUMNS_PER_WORD-1:0][         ROWS-1:0][TOWER_ET_W-1:0] tower_et,
    input  logic [COLUMNS_PER_WORD-1:0][         ROWS-1:0]                 tower_saturated,
    input  logic [COLUMNS_PER_WORD-1:0][         ROWS-1:0]                 tower_nonzero,
    input  logic [COLUMNS_PER_WORD-1:0]                                    column_eg_quiet,
    input  logic [COLUMNS_PER_WORD-1:0]                                    column_et_zero,
    input  logic [           LINKS-1:0]                                    link_bad,
    output tag_t                                                           region_tag,
    output logic                                                           region_valid,
    output logic [  REGION_INDEX_W-1:0]                                    region_col,
    output logic [     REGION_ROWS-1:0][REGION_CODE_W-1:0]                 code,
    output logic [     REGION_ROWS-1:0][ CLUSTER_ET_W-1:0]                 cluster_et,
    output logic [     REGION_ROWS-1:0]                                    saturated,
    output logic [     REGION_ROWS-1:0]                                    quiet,
    output logic [          PLANES-1:0][  REGION_ROWS-1:0]                 plane_flag
);

  // interfaces sized as in the top
  il_cfg_if cfg ();
  il_twr_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) tower ();
  il_eg_if #(
      .REGION_ROWS(REGION_ROWS),
      .PLANES     (PLANES)
  ) region ();

  assign cfg.bank = bank;
  assign tower.tag = tower_tag;
  assign tower.valid = tower_valid;
  assign tower.group = tower_group;
  assign tower.eg_class = eg_class;
  assign tower.eg_et = eg_et;
  assign tower.eg_saturated = eg_saturated;
  assign tower.eg_nonzero = eg_nonzero;
  assign tower.tower_et = tower_et;
  assign tower.tower_saturated = tower_saturated;
  assign tower.tower_nonzero = tower_nonzero;
  assign tower.column_eg_quiet = column_eg_quiet;
  assign tower.column_et_zero = column_et_zero;
  assign tower.link_bad = link_bad;

  il_eg_find #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .HALO  (HALO),
      .PLANES(PLANES)
  ) u_eg_find (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg.unit),
      .tower (tower.sink),
      .region(region.source)
  );

  assign region_tag = region.tag;
  assign region_valid = region.valid;
  assign region_col = region.region_col;
  assign code = region.code;
  assign cluster_et = region.cluster_et;
  assign saturated = region.saturated;
  assign quiet = region.quiet;
  assign plane_flag = region.plane_flag;

endmodule
