package il_ctl_pkg;
  import il_pkg::*;

  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  localparam int unsigned COUNTER_W = 32;
  typedef logic [COUNTER_W-1:0] counter_t;

  // register words
  localparam word_addr_t WORD_ID = word_addr_t'(REG_ID >> 2);
  localparam word_addr_t WORD_CTRL = word_addr_t'(REG_CTRL >> 2);
  localparam word_addr_t WORD_STATUS = word_addr_t'(REG_STATUS >> 2);
  localparam word_addr_t WORD_IRQ_STATUS = word_addr_t'(REG_IRQ_STATUS >> 2);
  localparam word_addr_t WORD_IRQ_ENABLE = word_addr_t'(REG_IRQ_ENABLE >> 2);
  localparam word_addr_t WORD_BCID = word_addr_t'(REG_BCID >> 2);
  localparam word_addr_t WORD_SLOT_INDEX = word_addr_t'(REG_SLOT_INDEX >> 2);
  localparam word_addr_t WORD_CZ_IGNORED_COUNT = word_addr_t'(REG_CZ_IGNORED_COUNT >> 2);
  localparam word_addr_t WORD_DEFER_COUNT = word_addr_t'(REG_DEFER_COUNT >> 2);
  localparam word_addr_t WORD_COMMIT_COUNT = word_addr_t'(REG_COMMIT_COUNT >> 2);
  localparam word_addr_t WORD_REFUSED_COUNT = word_addr_t'(REG_REFUSED_COUNT >> 2);
  localparam word_addr_t WORD_SCRATCH = word_addr_t'(REG_SCRATCH >> 2);
  localparam word_addr_t WORD_CLASS_BASE = word_addr_t'(REG_CLASS_BASE >> 2);
  localparam word_addr_t WORD_QUIET_BOUND = word_addr_t'(REG_QUIET_BOUND >> 2);
  localparam word_addr_t WORD_BAND_EDGE_BASE = word_addr_t'(REG_BAND_EDGE_BASE >> 2);
  localparam word_addr_t WORD_RATIO_CUT_BASE = word_addr_t'(REG_RATIO_CUT_BASE >> 2);
  localparam word_addr_t WORD_PLANE_CTRL = word_addr_t'(REG_PLANE_CTRL >> 2);
  localparam word_addr_t WORD_JET_SEED = word_addr_t'(REG_JET_SEED >> 2);
  localparam word_addr_t WORD_SUM_THRESHOLD = word_addr_t'(REG_SUM_THRESHOLD >> 2);
  localparam word_addr_t WORD_READOUT = word_addr_t'(REG_READOUT >> 2);
  localparam word_addr_t WORD_LINK_MASK_BASE = word_addr_t'(REG_LINK_MASK_BASE >> 2);
  localparam word_addr_t WORD_GEOM_MASK_BASE = word_addr_t'(REG_GEOM_MASK_BASE >> 2);
  localparam word_addr_t WORD_PILEUP_CTRL = word_addr_t'(REG_PILEUP_CTRL >> 2);
  localparam word_addr_t WORD_PILEUP_FALLBACK = word_addr_t'(REG_PILEUP_FALLBACK >> 2);
  localparam word_addr_t WORD_ROW_FACTOR_BASE = word_addr_t'(REG_ROW_FACTOR_BASE >> 2);
  localparam word_addr_t WORD_COL_FACTOR_BASE = word_addr_t'(REG_COL_FACTOR_BASE >> 2);

  // shadow register counts and field positions
  localparam int unsigned LINK_MASK_WORDS = (FULL_LINKS + APB_DATA_W - 1) / APB_DATA_W;
  localparam int unsigned GEOM_MASK_WORDS = (FULL_GEOM_GROUPS + APB_DATA_W - 1) / APB_DATA_W;
  localparam int unsigned CLASS_ELECTRON_BIT = 16;
  localparam int unsigned PLANE_SELFCHECK_BIT = 8;
  localparam int unsigned PLANE_THRESHOLD_LSB = 16;
  localparam int unsigned READOUT_WINDOW_LSB = 16;
  localparam int unsigned HAD_FACTOR_LSB = 16;
  localparam int unsigned SIN_FACTOR_LSB = 16;
  localparam int unsigned PILEUP_ENABLE_BIT = 0;
  localparam int unsigned PILEUP_MIN_COUNT_LSB = 8;
  localparam int unsigned PILEUP_QUIET_LSB = 16;

  // reset values
  localparam int unsigned CLASS_THRESHOLD_STEP = 16;
  localparam int unsigned QUIET_BOUND_RESET = 8;
  localparam int unsigned BAND_EDGE_STEP = 64;
  localparam int unsigned RATIO_CUT_RESET = 64;
  localparam int unsigned SELFCHECK_THRESHOLD_RESET = 1;
  localparam int unsigned JET_SEED_RESET = 32;
  localparam int unsigned FACTOR_RESET = 1023;
  localparam int unsigned READOUT_LATENCY_RESET = 100;
  localparam int unsigned READOUT_WINDOW_RESET = 1;
  localparam int unsigned PILEUP_MIN_COUNT_RESET = 1;
  localparam int unsigned PILEUP_QUIET_RESET = 16;

  function automatic cfg_t cfg_reset_value();
    cfg_t value;
    value = '0;
    for (int c = 0; c < CLASS_CODES; c++) begin
      value.class_threshold[c] = ET_W'(CLASS_THRESHOLD_STEP * (c + 1));
      value.class_electron[c]  = 1'b1;
    end
    value.quiet_bound = ET_W'(QUIET_BOUND_RESET);
    for (int i = 0; i < BAND_EDGES; i++) begin
      value.band_edge[i] = ET_W'(BAND_EDGE_STEP * (i + 1));
    end
    for (int b = 0; b < BANDS; b++) begin
      value.ratio_cut[b] = RATIO_W'(RATIO_CUT_RESET);
    end
    value.plane_enable = '1;
    value.selfcheck_threshold = CLASS_W'(SELFCHECK_THRESHOLD_RESET);
    value.jet_seed = SUPER_ET_W'(JET_SEED_RESET);
    value.pileup_min_count = QUIET_COUNT_W'(PILEUP_MIN_COUNT_RESET);
    value.pileup_quiet = ET_W'(PILEUP_QUIET_RESET);
    for (int row = 0; row < FULL_ROWS; row++) begin
      value.em_factor[row]  = FACTOR_W'(FACTOR_RESET);
      value.had_factor[row] = FACTOR_W'(FACTOR_RESET);
    end
    value.readout_latency = LATENCY_W'(READOUT_LATENCY_RESET);
    value.readout_window  = WINDOW_W'(READOUT_WINDOW_RESET);
    return value;
  endfunction

  localparam cfg_t CFG_RESET = cfg_reset_value();

  function automatic counter_t count_next(input counter_t value, input logic clear,
                                          input logic increment);
    if (clear) begin
      return counter_t'(increment);
    end
    if (increment && value != '1) begin
      return value + 1'b1;
    end
    return value;
  endfunction

endpackage
