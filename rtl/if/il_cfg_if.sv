interface il_cfg_if;
  import il_pkg::*;

  cfg_t [1:0] bank;

  modport ctl(output bank);
  modport unit(input bank);
endinterface
