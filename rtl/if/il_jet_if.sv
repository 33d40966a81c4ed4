interface il_jet_if #(
    parameter int unsigned JET_ROWS = 8
);
  import il_pkg::*;

  tag_t                                        tag;
  logic                                        valid;
  logic [JET_INDEX_W-1:0]                      jet_col;
  logic [JET_ROWS-1:0]                         is_jet;
  logic [JET_ROWS-1:0][WINDOW_ET_W-1:0]        et;
  logic [JET_ROWS-1:0]                         saturated;
  // window holds a super-tower of a bad or masked link, with subtraction on
  logic [JET_ROWS-1:0]                         excluded;

  modport source(
      output tag,
      output valid,
      output jet_col,
      output is_jet,
      output et,
      output saturated,
      output excluded
  );

  modport sink(
      input tag,
      input valid,
      input jet_col,
      input is_jet,
      input et,
      input saturated,
      input excluded
  );
endinterface
