interface il_inject_if #(
    parameter int unsigned LINKS = il_pkg::FULL_LINKS
);
  import il_pkg::*;

  logic                            read;
  logic [WORD_INDEX_W-1:0]         row;
  logic [LINKS-1:0][WORD_W-1:0]    pattern;
  logic [LINKS-1:0]                select;

  modport receiver(
      output read,
      output row,
      input  pattern,
      input  select
  );

  modport pattern_source(
      input  read,
      input  row,
      output pattern,
      output select
  );
endinterface
