package il_pkg;

  // slot timing
  localparam int unsigned PHASES = 9;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned PAYLOAD_WORDS = 8;
  localparam int unsigned WORD_INDEX_W = 3;
  localparam int unsigned LATENCY_CYCLES = 54;
  localparam int unsigned LATENCY_SLOTS = 6;
  localparam int unsigned MAX_SKEW = 8;
  localparam int unsigned SKEW_W = 4;
  localparam logic [SKEW_W-1:0] SKEW_NONE = 4'hF;
  localparam int unsigned BCID_W = 12;
  localparam int unsigned SLOT_INDEX_W = 16;
  localparam int unsigned COMMIT_DRAIN_SLOTS = 6;
  localparam int unsigned RESTART_DRAIN_SLOTS = 6;

  // full-size geometry
  localparam int unsigned FULL_ROWS = 24;
  localparam int unsigned FULL_COLS = 24;
  localparam int unsigned FULL_HALO = 4;
  localparam int unsigned FULL_LINKS = 36;
  localparam int unsigned FULL_CORE = 16;
  localparam int unsigned FULL_REGIONS = 64;
  localparam int unsigned FULL_GEOM_GROUPS = 144;
  localparam int unsigned FULL_PLANES = 6;
  localparam int unsigned COLUMNS_PER_WORD = 3;
  localparam int unsigned TOWERS_PER_WORD = 2;

  // fast command bits
  localparam int unsigned FAST_CMD_W = 4;
  localparam int unsigned FC_CROSSING_ZERO = 0;
  localparam int unsigned FC_RESYNC = 1;
  localparam int unsigned FC_ACCEPT = 2;
  localparam int unsigned FC_TEST_PULSE = 3;

  // link frame
  localparam int unsigned WORD_W = 32;
  localparam int unsigned FRAME_WORDS = 9;
  localparam int unsigned HDR_CRC_LSB = 0;
  localparam int unsigned HDR_STATUS_LSB = 16;
  localparam int unsigned HDR_BCID_LSB = 20;
  localparam int unsigned CRC_W = 16;
  localparam int unsigned HDR_STATUS_W = 4;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;

  // tower code
  localparam int unsigned CODE_W = 8;
  localparam int unsigned TOWER_CODE_W = 16;
  localparam int unsigned EXP_W = 3;
  localparam int unsigned MANT_W = 5;
  localparam logic [CODE_W-1:0] CODE_SATURATED = 8'hFF;
  localparam int unsigned ENERGY_W = 12;

  // calibrated energies
  localparam int unsigned ET_W = 12;
  localparam int unsigned TOWER_ET_W = 13;
  localparam int unsigned FACTOR_W = 10;
  localparam int unsigned RATIO_W = 8;
  localparam int unsigned BAND_EDGES = 5;
  localparam int unsigned BANDS = 6;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned CLASS_CODES = 6;
  localparam logic [ET_W-1:0] ET_SATURATED = 12'hFFF;

  typedef logic [CLASS_W-1:0] tower_class_t;
  localparam tower_class_t CLASS_QUIET = 3'd0;
  localparam tower_class_t CLASS_HADRONIC = 3'd7;

  // e/gamma
  localparam int unsigned REGION_CODE_W = 3;
  localparam int unsigned CLUSTER_ET_W = 14;
  localparam int unsigned REGION_INDEX_W = 6;
  localparam logic [REGION_CODE_W-1:0] REGION_QUIET = 3'd0;
  localparam logic [REGION_CODE_W-1:0] REGION_NEITHER = 3'd7;

  // jets
  localparam int unsigned SUPER_ET_W = 15;
  localparam int unsigned WINDOW_ET_W = 19;
  localparam int unsigned JET_INDEX_W = 6;

  // pile-up estimate
  localparam int unsigned PILEUP_W = 16;
  localparam int unsigned QUIET_COUNT_W = 8;
  localparam int unsigned QUIET_SUM_W = 20;
  localparam int unsigned RECIPROCAL_W = 20;
  localparam int unsigned PILEUP_PRODUCT_W = 32;
  localparam int unsigned RECIPROCAL_SHIFT = 16;
  localparam int unsigned WINDOW_SUPER_TOWERS = 9;

  // sums
  localparam int unsigned SUM_THRESHOLD_W = 13;
  localparam int unsigned COLUMN_SUM_W = 17;
  localparam int unsigned TOTAL_ET_W = 22;
  localparam int unsigned TRIG_W = 12;
  localparam int unsigned MISSING_W = 25;
  localparam int unsigned ROUND_SHIFT = 10;

  // selection
  localparam int unsigned EG_OBJECTS = 12;
  localparam int unsigned JET_OBJECTS = 8;

  // output fields
  localparam int unsigned OUT_LINKS = 4;
  localparam int unsigned OUT_SUM_W = 20;
  localparam int unsigned OUT_REGION_CODES_PER_WORD = 10;

  // readout
  localparam int unsigned WINDOW_W = 2;
  localparam int unsigned LATENCY_W = 9;
  localparam int unsigned EVENT_NUMBER_W = 24;
  localparam int unsigned AXIS_W = 64;
  localparam int unsigned PIPE_ROWS = 4;
  localparam int unsigned TOWERS_PER_BEAT = 4;
  localparam logic [7:0] EVENT_MARKER = 8'hEB;
  localparam logic [7:0] RECORD_MARKER = 8'hCB;
  localparam int unsigned WINDOW_MIN_AGE = 4;
  localparam int unsigned WINDOW_MARGIN = 32;
  localparam int unsigned RO_COUNT_W = 32;

  // monitoring
  localparam int unsigned MON_COUNT_W = 32;
  localparam int unsigned HOT_WINDOW_W = 16;
  localparam int unsigned SPY_SLOTS = 16;
  localparam int unsigned SPY_LINKS = 4;

  // link status
  typedef enum logic [2:0] {
    LINK_GOOD     = 3'd0,
    LINK_CRC_ERR  = 3'd1,
    LINK_BCID_ERR = 3'd2,
    LINK_DOWN     = 3'd3,
    LINK_MASKED   = 3'd4
  } link_status_e;

  // crossing tag
  typedef struct packed {
    logic                    valid;
    logic [BCID_W-1:0]       bcid;
    logic [SLOT_INDEX_W-1:0] slot;
    logic                    epoch;
  } tag_t;

  // committed settings, sized for the full build
  typedef struct packed {
    logic                                 pileup_enable;
    logic [ET_W-1:0]                      pileup_quiet;
    logic [QUIET_COUNT_W-1:0]             pileup_min_count;
    logic [PILEUP_W-1:0]                  pileup_fallback;
    logic [CLASS_CODES-1:0][ET_W-1:0]     class_threshold;
    logic [CLASS_CODES-1:0]               class_electron;
    logic [ET_W-1:0]                      quiet_bound;
    logic [BAND_EDGES-1:0][ET_W-1:0]      band_edge;
    logic [BANDS-1:0][RATIO_W-1:0]        ratio_cut;
    logic [FULL_PLANES-1:0]               plane_enable;
    logic                                 selfcheck;
    logic [CLASS_W-1:0]                   selfcheck_threshold;
    logic [SUPER_ET_W-1:0]                jet_seed;
    logic [SUM_THRESHOLD_W-1:0]           sum_threshold;
    logic [FULL_ROWS-1:0][FACTOR_W-1:0]   em_factor;
    logic [FULL_ROWS-1:0][FACTOR_W-1:0]   had_factor;
    logic [FULL_CORE-1:0][TRIG_W-1:0]     cos_factor;
    logic [FULL_CORE-1:0][TRIG_W-1:0]     sin_factor;
    logic [FULL_GEOM_GROUPS-1:0]          geom_mask;
    logic [FULL_LINKS-1:0]                link_mask;
    logic [LATENCY_W-1:0]                 readout_latency;
    logic [WINDOW_W-1:0]                  readout_window;
  } cfg_t;

  // sorted objects
  typedef struct packed {
    logic                      valid;
    logic [REGION_CODE_W-1:0]  code;
    logic [REGION_INDEX_W-1:0] region;
    logic                      saturated;
    logic [CLUSTER_ET_W-1:0]   et;
  } eg_object_t;

  typedef struct packed {
    logic                    valid;
    logic                    excluded;
    logic [JET_INDEX_W-1:0]  position;
    logic                    saturated;
    logic [WINDOW_ET_W-1:0]  et;
  } jet_object_t;

  // pile-up of one crossing, as sent in the frame
  typedef struct packed {
    logic                     fallback;
    logic [QUIET_COUNT_W-1:0] quiet_count;
    logic [PILEUP_W-1:0]      pileup;
  } pileup_t;

  // register map, byte addresses
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_BCID = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_INDEX = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_CZ_IGNORED_COUNT = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_DEFER_COUNT = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT_COUNT = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_REFUSED_COUNT = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_SCRATCH = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] REG_CLASS_BASE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_QUIET_BOUND = 16'h0118;
  localparam logic [APB_ADDR_W-1:0] REG_BAND_EDGE_BASE = 16'h0120;
  localparam logic [APB_ADDR_W-1:0] REG_RATIO_CUT_BASE = 16'h0140;
  localparam logic [APB_ADDR_W-1:0] REG_PLANE_CTRL = 16'h0160;
  localparam logic [APB_ADDR_W-1:0] REG_JET_SEED = 16'h0164;
  localparam logic [APB_ADDR_W-1:0] REG_SUM_THRESHOLD = 16'h0168;
  localparam logic [APB_ADDR_W-1:0] REG_READOUT = 16'h016C;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_MASK_BASE = 16'h0170;
  localparam logic [APB_ADDR_W-1:0] REG_GEOM_MASK_BASE = 16'h0180;
  localparam logic [APB_ADDR_W-1:0] REG_PILEUP_CTRL = 16'h01A0;
  localparam logic [APB_ADDR_W-1:0] REG_PILEUP_FALLBACK = 16'h01A4;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_FACTOR_BASE = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] REG_COL_FACTOR_BASE = 16'h0280;
  localparam logic [APB_ADDR_W-1:0] REG_MON_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] REG_MON_LIMIT = 16'h7FFF;
  localparam logic [APB_ADDR_W-1:0] REG_RO_BASE = 16'h8000;
  localparam logic [APB_ADDR_W-1:0] REG_RO_LIMIT = 16'h80FF;
  localparam logic [APB_ADDR_W-1:0] REG_RO_WATERMARK = 16'h8000;
  localparam logic [APB_ADDR_W-1:0] REG_RO_OCCUPANCY = 16'h8004;
  localparam logic [APB_ADDR_W-1:0] REG_RO_ACCEPT_COUNT = 16'h8008;
  localparam logic [APB_ADDR_W-1:0] REG_RO_DROP_COUNT = 16'h800C;
  localparam logic [APB_ADDR_W-1:0] REG_RO_WINDOW_ERROR_COUNT = 16'h8010;
  localparam logic [APB_ADDR_W-1:0] REG_RO_THROTTLE_COUNT = 16'h8014;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_CRC_COUNT_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_BCID_COUNT_BASE = 16'h1004;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_DOWN_COUNT_BASE = 16'h1008;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_STATUS_BASE = 16'h100C;
  localparam int unsigned REG_LINK_STRIDE = 16;
  localparam logic [APB_ADDR_W-1:0] REG_EG_RATE_BASE = 16'h1400;
  localparam logic [APB_ADDR_W-1:0] REG_JET_RATE = 16'h1420;
  localparam logic [APB_ADDR_W-1:0] REG_HOT_CTRL = 16'h1500;
  localparam logic [APB_ADDR_W-1:0] REG_HOT_MAP_BASE = 16'h1504;
  localparam logic [APB_ADDR_W-1:0] REG_OCCUPANCY = 16'h1530;
  localparam logic [APB_ADDR_W-1:0] REG_SELFCHECK_STATUS = 16'h1600;
  localparam logic [APB_ADDR_W-1:0] REG_SELFCHECK_COUNT = 16'h1604;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_CTRL = 16'h1700;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_STATUS = 16'h1704;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT_CTRL = 16'h1800;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT_SELECT_BASE = 16'h1804;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_DATA_BASE = 16'h2000;
  localparam logic [APB_ADDR_W-1:0] REG_PATTERN_BASE = 16'h4000;
  localparam logic [APB_DATA_W-1:0] CHIP_ID = 32'h494C_4331;

  // ctrl register bits
  localparam int unsigned CTRL_COMMIT_REQUEST = 0;
  localparam int unsigned CTRL_RESTART = 1;

  // status register bits
  localparam int unsigned STATUS_RUNNING = 0;
  localparam int unsigned STATUS_DRAINING = 1;
  localparam int unsigned STATUS_WAITING = 2;
  localparam int unsigned STATUS_COMMIT_PENDING = 3;
  localparam int unsigned STATUS_COMMIT_DEFERRED = 4;
  localparam int unsigned STATUS_EPOCH = 5;

  // interrupt bits
  localparam int unsigned IRQ_W = 8;
  localparam int unsigned IRQ_COMMIT_DONE = 0;
  localparam int unsigned IRQ_CZ_IGNORED = 1;
  localparam int unsigned IRQ_LINK_ERROR = 2;
  localparam int unsigned IRQ_SELFCHECK = 3;
  localparam int unsigned IRQ_DERAND_OVERFLOW = 4;
  localparam int unsigned IRQ_WINDOW_ERROR = 5;
  localparam int unsigned IRQ_SPY_DONE = 6;
  localparam int unsigned IRQ_HOT_TOWER = 7;

  // crc-16, polynomial 0x1021, one 32-bit word msb first
  function automatic logic [CRC_W-1:0] crc16_word(input logic [CRC_W-1:0] crc,
                                                  input logic [WORD_W-1:0] word);
    logic [CRC_W-1:0] next;
    next = crc;
    for (int bit_index = WORD_W - 1; bit_index >= 0; bit_index--) begin
      if (next[CRC_W-1] ^ word[bit_index]) begin
        next = {next[CRC_W-2:0], 1'b0} ^ CRC_POLY;
      end else begin
        next = {next[CRC_W-2:0], 1'b0};
      end
    end
    return next;
  endfunction

endpackage
