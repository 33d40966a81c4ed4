interface il_col_if #(
    parameter int unsigned ROWS  = il_pkg::FULL_ROWS,
    parameter int unsigned LINKS = il_pkg::FULL_LINKS
);
  import il_pkg::*;

  tag_t                                                       tag;
  logic                                                       valid;
  logic [WORD_INDEX_W-1:0]                                    group;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][TOWER_CODE_W-1:0]    code;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0]                      nonzero;
  link_status_e [LINKS-1:0]                                   status;

  modport source(
      output tag,
      output valid,
      output group,
      output code,
      output nonzero,
      output status
  );

  modport sink(
      input tag,
      input valid,
      input group,
      input code,
      input nonzero,
      input status
  );
endinterface
