interface il_obj_if;
  import il_pkg::*;

  tag_t                                tag;
  logic                                valid;
  eg_object_t [EG_OBJECTS-1:0]         eg;
  jet_object_t [JET_OBJECTS-1:0]       jet;
  pileup_t                             pileup;

  modport source(
      output tag,
      output valid,
      output eg,
      output jet,
      output pileup
  );

  modport sink(
      input tag,
      input valid,
      input eg,
      input jet,
      input pileup
  );
endinterface
