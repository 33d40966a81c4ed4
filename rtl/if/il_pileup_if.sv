interface il_pileup_if;
  import il_pkg::*;

  tag_t    tag;
  logic    valid;
  pileup_t estimate;

  modport source(
      output tag,
      output valid,
      output estimate
  );

  modport sink(
      input tag,
      input valid,
      input estimate
  );
endinterface
