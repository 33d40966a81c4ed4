interface il_eg_if #(
    parameter int unsigned REGION_ROWS = 8,
    parameter int unsigned PLANES      = il_pkg::FULL_PLANES
);
  import il_pkg::*;

  tag_t                                              tag;
  logic                                              valid;
  logic [REGION_INDEX_W-1:0]                         region_col;
  logic [REGION_ROWS-1:0][REGION_CODE_W-1:0]         code;
  logic [REGION_ROWS-1:0][CLUSTER_ET_W-1:0]          cluster_et;
  logic [REGION_ROWS-1:0]                            saturated;
  logic [REGION_ROWS-1:0]                            quiet;
  logic [PLANES-1:0][REGION_ROWS-1:0]                plane_flag;

  modport source(
      output tag,
      output valid,
      output region_col,
      output code,
      output cluster_et,
      output saturated,
      output quiet,
      output plane_flag
  );

  modport sink(
      input tag,
      input valid,
      input region_col,
      input code,
      input cluster_et,
      input saturated,
      input quiet,
      input plane_flag
  );
endinterface
