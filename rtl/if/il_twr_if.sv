interface il_twr_if #(
    parameter int unsigned ROWS  = il_pkg::FULL_ROWS,
    parameter int unsigned LINKS = il_pkg::FULL_LINKS
);
  import il_pkg::*;

  tag_t                                                   tag;
  logic                                                   valid;
  logic [WORD_INDEX_W-1:0]                                group;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][CLASS_W-1:0]     eg_class;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][ET_W-1:0]        eg_et;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0]                  eg_saturated;
  // eg_et is nonzero
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0]                  eg_nonzero;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][TOWER_ET_W-1:0]  tower_et;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0]                  tower_saturated;
  // tower_et is nonzero
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0]                  tower_nonzero;
  // every eg_class of the column is 0
  logic [COLUMNS_PER_WORD-1:0]                            column_eg_quiet;
  // every tower_et of the column is 0
  logic [COLUMNS_PER_WORD-1:0]                            column_et_zero;
  logic [LINKS-1:0]                                       link_bad;
  logic [LINKS-1:0]                                       link_masked;

  modport source(
      output tag,
      output valid,
      output group,
      output eg_class,
      output eg_et,
      output eg_saturated,
      output eg_nonzero,
      output tower_et,
      output tower_saturated,
      output tower_nonzero,
      output column_eg_quiet,
      output column_et_zero,
      output link_bad,
      output link_masked
  );

  modport sink(
      input tag,
      input valid,
      input group,
      input eg_class,
      input eg_et,
      input eg_saturated,
      input eg_nonzero,
      input tower_et,
      input tower_saturated,
      input tower_nonzero,
      input column_eg_quiet,
      input column_et_zero,
      input link_bad,
      input link_masked
  );
endinterface
