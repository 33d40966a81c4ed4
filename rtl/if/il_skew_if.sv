interface il_skew_if #(
    parameter int unsigned LINKS = il_pkg::FULL_LINKS
);
  import il_pkg::*;

  // skew of each link for the crossing released with column group 0
  logic [LINKS-1:0][SKEW_W-1:0] skew;

  modport source(output skew);
  modport sink(input skew);
endinterface
