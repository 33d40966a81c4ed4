interface il_slot_if;
  import il_pkg::*;

  logic                   running;
  logic [PHASE_W-1:0]     phase;
  logic                   slot_start;
  tag_t                   tag;
  logic                   crossing_zero;
  logic                   resync;
  logic                   accept;
  logic                   test_pulse;
  logic                   commit;

  modport ctl(
      output running,
      output phase,
      output slot_start,
      output tag,
      output crossing_zero,
      output resync,
      output accept,
      output test_pulse,
      output commit
  );

  modport unit(
      input running,
      input phase,
      input slot_start,
      input tag,
      input crossing_zero,
      input resync,
      input accept,
      input test_pulse,
      input commit
  );
endinterface
