module lint_lnk_rx
  import il_pkg::*;
#(
    parameter  int unsigned ROWS  = FULL_ROWS,
    parameter  int unsigned COLS  = FULL_COLS,
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD
) (
    input  logic                                                              clk,
    input  logic                                                              rst,
    input  logic         [           LINKS-1:0][WORD_W-1:0]                   link_data,
    input  logic         [           LINKS-1:0]                               link_valid,
    input  logic         [           LINKS-1:0]                               link_sof,
    input  logic                                                              running,
    input  logic         [         PHASE_W-1:0]                               phase,
    input  logic                                                              slot_start,
    input  tag_t                                                              tag,
    input  logic                                                              crossing_zero,
    input  logic                                                              resync,
    input  logic                                                              accept,
    input  logic                                                              test_pulse,
    input  logic                                                              commit,
    input  cfg_t         [                 1:0]                               bank,
    input  logic         [           LINKS-1:0][WORD_W-1:0]                   pattern,
    input  logic         [           LINKS-1:0]                               select,
    output logic                                                              read,
    output logic         [    WORD_INDEX_W-1:0]                               row,
    output tag_t                                                              column_tag,
    output logic                                                              column_valid,
    output logic         [    WORD_INDEX_W-1:0]                               column_group,
    output logic         [COLUMNS_PER_WORD-1:0][  ROWS-1:0][TOWER_CODE_W-1:0] column_code,
    output logic         [COLUMNS_PER_WORD-1:0][  ROWS-1:0]                   column_nonzero,
    output link_status_e [           LINKS-1:0]                               column_status,
    output logic         [           LINKS-1:0][SKEW_W-1:0]                   skew
);

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_inject_if #(.LINKS(LINKS)) inject ();
  il_col_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) column ();
  il_skew_if #(.LINKS(LINKS)) link_skew ();

  assign slot.running = running;
  assign slot.phase = phase;
  assign slot.slot_start = slot_start;
  assign slot.tag = tag;
  assign slot.crossing_zero = crossing_zero;
  assign slot.resync = resync;
  assign slot.accept = accept;
  assign slot.test_pulse = test_pulse;
  assign slot.commit = commit;
  assign cfg.bank = bank;
  assign inject.pattern = pattern;
  assign inject.select = select;
  assign read = inject.read;
  assign row = inject.row;
  assign column_tag = column.tag;
  assign column_valid = column.valid;
  assign column_group = column.group;
  assign column_code = column.code;
  assign column_nonzero = column.nonzero;
  assign column_status = column.status;
  assign skew = link_skew.skew;

  il_lnk_rx #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_lnk_rx (
      .clk       (clk),
      .rst       (rst),
      .link_data (link_data),
      .link_valid(link_valid),
      .link_sof  (link_sof),
      .slot      (slot.unit),
      .cfg       (cfg.unit),
      .inject    (inject.receiver),
      .column    (column.source),
      .link_skew (link_skew.source)
  );

endmodule
