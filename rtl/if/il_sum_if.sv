interface il_sum_if;
  import il_pkg::*;

  tag_t                          tag;
  logic                          valid;
  logic [TOTAL_ET_W-1:0]         total_et;
  logic signed [MISSING_W-1:0]   missing_x;
  logic signed [MISSING_W-1:0]   missing_y;
  logic                          saturated;

  modport source(
      output tag,
      output valid,
      output total_et,
      output missing_x,
      output missing_y,
      output saturated
  );

  modport sink(
      input tag,
      input valid,
      input total_et,
      input missing_x,
      input missing_y,
      input saturated
  );
endinterface
