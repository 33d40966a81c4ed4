module il_mon
  import il_pkg::*;
#(
    parameter  int unsigned ROWS   = FULL_ROWS,
    parameter  int unsigned COLS   = FULL_COLS,
    parameter  int unsigned HALO   = FULL_HALO,
    parameter  int unsigned PLANES = FULL_PLANES,
    localparam int unsigned LINKS  = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD,
    localparam int unsigned CORE   = ROWS - 2 * HALO
) (
    input logic                                                   clk,
    input logic                                                   rst,
    input logic                       [    LINKS-1:0][WORD_W-1:0] link_data,
    input logic                       [OUT_LINKS-1:0][WORD_W-1:0] obj_data,
          il_slot_if.unit                                         slot,
          il_cfg_if.unit                                          cfg,
          il_col_if.sink                                          column,
          il_skew_if.sink                                         link_skew,
          il_eg_if.sink                                           region,
          il_jet_if.sink                                          jet,
          il_inject_if.pattern_source                             inject,
          il_reg_if.target                                        bus
);

  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned LINK_W = $clog2(FULL_LINKS);
  localparam int unsigned LANE_W = $clog2(SPY_LINKS);
  localparam int unsigned SPY_ROWS = SPY_SLOTS * FRAME_WORDS;
  localparam int unsigned SPY_ROW_W = $clog2(SPY_ROWS);
  localparam int unsigned PATTERN_WORDS = PAYLOAD_WORDS * FULL_LINKS;
  localparam int unsigned PATTERN_OFFSET_W = $clog2(PATTERN_WORDS);
  localparam int unsigned LINK_FIELDS = REG_LINK_STRIDE / 4;
  localparam int unsigned LINK_FIELD_STATUS = LINK_FIELDS - 1;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  localparam word_addr_t LINK_BASE = word_addr_t'(REG_LINK_CRC_COUNT_BASE >> 2);
  localparam word_addr_t RATE_BASE = word_addr_t'(REG_EG_RATE_BASE >> 2);
  localparam word_addr_t JET_RATE_WORD = word_addr_t'(REG_JET_RATE >> 2);
  localparam word_addr_t HOT_BASE = word_addr_t'(REG_HOT_CTRL >> 2);
  localparam word_addr_t HOT_MAP_FIRST = word_addr_t'(REG_HOT_MAP_BASE >> 2);
  localparam word_addr_t HOT_MAP_LAST = word_addr_t'(int'(REG_HOT_MAP_BASE) / 4 + 7);
  localparam word_addr_t OCCUPANCY_WORD = word_addr_t'(REG_OCCUPANCY >> 2);
  localparam word_addr_t SELFCHECK_STATUS_WORD = word_addr_t'(REG_SELFCHECK_STATUS >> 2);
  localparam word_addr_t SELFCHECK_COUNT_WORD = word_addr_t'(REG_SELFCHECK_COUNT >> 2);
  localparam word_addr_t SPY_CTRL_WORD = word_addr_t'(REG_SPY_CTRL >> 2);
  localparam word_addr_t SPY_STATUS_WORD = word_addr_t'(REG_SPY_STATUS >> 2);
  localparam word_addr_t INJECT_CTRL_WORD = word_addr_t'(REG_INJECT_CTRL >> 2);
  localparam word_addr_t INJECT_SELECT_LAST = word_addr_t'(int'(REG_INJECT_SELECT_BASE) / 4 + 1);
  localparam word_addr_t SPY_DATA_BASE = word_addr_t'(REG_SPY_DATA_BASE >> 2);
  localparam word_addr_t PATTERN_BASE = word_addr_t'(REG_PATTERN_BASE >> 2);

  typedef enum logic [3:0] {
    TARGET_NONE,
    TARGET_LINK,
    TARGET_RATE,
    TARGET_HOT,
    TARGET_SELFCHECK,
    TARGET_SPY,
    TARGET_SPY_DATA,
    TARGET_INJECT,
    TARGET_PATTERN
  } target_e;

  // register access
  word_addr_t                                    word_address;
  logic       [         INDEX_W-1:0]             offset;
  logic                                          access_start;
  logic                                          pending;
  target_e                                       target_now;
  logic                                          read_only_now;
  logic       [         INDEX_W-1:0]             index_now;
  logic                                          read_only;
  logic                                          access_write;
  logic       [         INDEX_W-1:0]             index;
  logic       [PATTERN_OFFSET_W-1:0]             pattern_offset;
  logic       [    WORD_INDEX_W-1:0]             pattern_row_now;
  logic       [PATTERN_OFFSET_W-1:0]             pattern_link_now;
  logic       [          LINK_W-1:0]             pattern_link;
  logic       [          LANE_W-1:0]             spy_lane;
  logic                                          spy_data_read;
  logic                                          refuse;
  logic                                          access_error;
  logic                                          write_done;
  logic                                          link_write;
  logic                                          rate_write;
  logic                                          hot_write;
  logic                                          selfcheck_write;
  logic                                          spy_write;
  logic                                          inject_write;
  logic                                          pattern_write;

  // State machine extraction would recode these one-hot, without the load
  // enable that puts them behind a clock gate.
  (* fsm_encoding = "none" *)
  target_e                                       target;
  (* fsm_encoding = "none" *)
  logic       [    WORD_INDEX_W-1:0]             pattern_row;

  // unit read data
  logic       [      APB_DATA_W-1:0]             link_read_data;
  logic       [      APB_DATA_W-1:0]             rate_read_data;
  logic       [      APB_DATA_W-1:0]             hot_read_data;
  logic       [      APB_DATA_W-1:0]             selfcheck_read_data;
  logic       [      APB_DATA_W-1:0]             spy_read_data;
  logic       [       SPY_LINKS-1:0][WORD_W-1:0] spy_data_word;
  logic       [      APB_DATA_W-1:0]             inject_read_data;
  logic       [      APB_DATA_W-1:0]             pattern_read_data;

  // events
  logic                                          link_error;
  logic                                          selfcheck_event;
  logic                                          spy_done_event;
  logic                                          spy_done_q;
  logic                                          hot_event;
  logic                                          spy_write_enable;
  logic       [       SPY_ROW_W-1:0]             spy_write_address;

  // address decode in the first access cycle
  assign word_address = bus.address[APB_ADDR_W-1:2];
  assign offset = INDEX_W'(word_address - LINK_BASE);

  always_comb begin
    pattern_offset  = PATTERN_OFFSET_W'(word_address - PATTERN_BASE);
    pattern_row_now = '0;
    for (int row = 1; row < PAYLOAD_WORDS; row++) begin
      if (pattern_offset >= PATTERN_OFFSET_W'(row * FULL_LINKS)) begin
        pattern_row_now = WORD_INDEX_W'(row);
      end
    end
  end

  // the row multiple is a constant per row, so the link takes one subtraction
  always_comb begin
    pattern_link_now = pattern_offset;
    for (int row = 1; row < PAYLOAD_WORDS; row++) begin
      if (pattern_row_now == WORD_INDEX_W'(row)) begin
        pattern_link_now = pattern_offset - PATTERN_OFFSET_W'(row * FULL_LINKS);
      end
    end
  end

  always_comb begin
    target_now = TARGET_NONE;
    read_only_now = 1'b0;
    index_now = '0;
    if (word_address >= LINK_BASE && word_address < LINK_BASE + word_addr_t'(LINK_FIELDS * LINKS)) begin
      target_now = TARGET_LINK;
      index_now = offset;
      read_only_now = offset[1:0] == 2'(LINK_FIELD_STATUS);
    end else if ((word_address >= RATE_BASE && word_address < RATE_BASE + word_addr_t'(FULL_PLANES))
                 || word_address == JET_RATE_WORD) begin
      target_now = TARGET_RATE;
      index_now  = INDEX_W'(word_address - RATE_BASE);
    end else if (word_address == HOT_BASE) begin
      target_now = TARGET_HOT;
    end else if ((word_address >= HOT_MAP_FIRST && word_address <= HOT_MAP_LAST)
                 || word_address == OCCUPANCY_WORD) begin
      target_now = TARGET_HOT;
      index_now = INDEX_W'(word_address - HOT_BASE);
      read_only_now = 1'b1;
    end else if (word_address == SELFCHECK_STATUS_WORD || word_address == SELFCHECK_COUNT_WORD) begin
      target_now = TARGET_SELFCHECK;
      index_now  = INDEX_W'(word_address - SELFCHECK_STATUS_WORD);
    end else if (word_address == SPY_CTRL_WORD) begin
      target_now = TARGET_SPY;
    end else if (word_address == SPY_STATUS_WORD) begin
      target_now = TARGET_SPY;
      index_now = INDEX_W'(1);
      read_only_now = 1'b1;
    end else if (word_address >= INJECT_CTRL_WORD && word_address <= INJECT_SELECT_LAST) begin
      target_now = TARGET_INJECT;
      index_now  = INDEX_W'(word_address - INJECT_CTRL_WORD);
    end else if (word_address >= SPY_DATA_BASE
                 && word_address < SPY_DATA_BASE + word_addr_t'(SPY_ROWS * SPY_LINKS)) begin
      target_now = TARGET_SPY_DATA;
      index_now = INDEX_W'((word_address - SPY_DATA_BASE) >> LANE_W);
      read_only_now = 1'b1;
    end else if (word_address >= PATTERN_BASE
                 && word_address < PATTERN_BASE + word_addr_t'(PATTERN_WORDS)
                 && pattern_link_now < PATTERN_OFFSET_W'(LINKS)) begin
      target_now = TARGET_PATTERN;
    end
  end

  // Every access answers in its second access cycle from the decode and
  // direction registered in the first. This gives the spy buffer its read
  // cycle and leaves no path from an input port to the answer.
  assign access_start  = bus.request && !pending;
  assign spy_data_read = access_start && target_now == TARGET_SPY_DATA && !bus.write;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= 1'b0;
    end else begin
      pending <= access_start;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      target <= TARGET_NONE;
      read_only <= 1'b0;
      access_write <= 1'b0;
      index <= '0;
      pattern_row <= '0;
      pattern_link <= '0;
      spy_lane <= '0;
    end else if (access_start) begin
      target <= target_now;
      read_only <= read_only_now;
      access_write <= bus.write;
      index <= index_now;
      pattern_row <= pattern_row_now;
      pattern_link <= LINK_W'(pattern_link_now);
      spy_lane <= word_address[LANE_W-1:0];
    end
  end

  assign access_error = target == TARGET_NONE || (access_write && read_only)
      || (access_write && target == TARGET_PATTERN && refuse);
  assign write_done = pending && access_write && !access_error;

  assign link_write = write_done && target == TARGET_LINK;
  assign rate_write = write_done && target == TARGET_RATE;
  assign hot_write = write_done && target == TARGET_HOT;
  assign selfcheck_write = write_done && target == TARGET_SELFCHECK;
  assign spy_write = write_done && target == TARGET_SPY;
  assign inject_write = write_done && target == TARGET_INJECT;
  assign pattern_write = write_done && target == TARGET_PATTERN;

  assign bus.ready = pending;
  assign bus.error = pending && access_error;

  always_comb begin
    bus.read_data = '0;
    if (pending && !access_write && !access_error) begin
      unique case (target)
        TARGET_LINK: bus.read_data = link_read_data;
        TARGET_RATE: bus.read_data = rate_read_data;
        TARGET_HOT: bus.read_data = hot_read_data;
        TARGET_SELFCHECK: bus.read_data = selfcheck_read_data;
        TARGET_SPY: bus.read_data = spy_read_data;
        TARGET_SPY_DATA: bus.read_data = spy_data_word[spy_lane];
        TARGET_INJECT: bus.read_data = inject_read_data;
        TARGET_PATTERN: bus.read_data = pattern_read_data;
        default: bus.read_data = '0;
      endcase
    end
  end

  // The spy done event follows the slot ports in the cycle of the last
  // recorded word, so it is registered before the port. IRQ_STATUS.SPY_DONE
  // is then set at d + 3 for the last word of port cycle d, inside its window.
  always_ff @(posedge clk) begin
    if (rst) begin
      spy_done_q <= 1'b0;
    end else begin
      spy_done_q <= spy_done_event;
    end
  end

  // interrupt causes
  always_comb begin
    bus.irq_event = '0;
    bus.irq_event[IRQ_LINK_ERROR] = link_error;
    bus.irq_event[IRQ_SELFCHECK] = selfcheck_event;
    bus.irq_event[IRQ_SPY_DONE] = spy_done_q;
    bus.irq_event[IRQ_HOT_TOWER] = hot_event;
  end

  // link counters and status
  il_mon_link #(
      .LINKS(LINKS)
  ) u_link (
      .clk          (clk),
      .rst          (rst),
      .column_valid (column.valid),
      .column_group (column.group),
      .column_status(column.status),
      .column_skew  (link_skew.skew),
      .write        (link_write),
      .word         (index),
      .read_data    (link_read_data),
      .link_error   (link_error)
  );

  // rates and self-check
  il_mon_rate #(
      .REGION_ROWS(CORE / 2),
      .PLANES     (PLANES)
  ) u_rate (
      .clk                (clk),
      .rst                (rst),
      .release_valid      (column.valid && column.group == '0),
      .release_parity     (column.tag.slot[0]),
      .region_parity      (region.tag.slot[0]),
      .jet_parity         (jet.tag.slot[0]),
      .region_valid       (region.valid),
      .region_col         (region.region_col),
      .region_flag        (region.plane_flag),
      .region_selfcheck   (cfg.bank[region.tag.epoch].selfcheck),
      .jet_valid          (jet.valid),
      .jet_col            (jet.jet_col),
      .is_jet             (jet.is_jet),
      .rate_write         (rate_write),
      .selfcheck_write    (selfcheck_write),
      .word               (index[3:0]),
      .status_clear       (bus.strobe[0] ? bus.write_data[FULL_PLANES-1:0] : '0),
      .rate_read_data     (rate_read_data),
      .selfcheck_read_data(selfcheck_read_data),
      .selfcheck_event    (selfcheck_event)
  );

  // hot towers and occupancy
  il_mon_hot #(
      .ROWS(ROWS),
      .COLS(COLS),
      .HALO(HALO)
  ) u_hot (
      .clk           (clk),
      .rst           (rst),
      .column_valid  (column.valid),
      .column_group  (column.group),
      .column_nonzero(column.nonzero),
      .write         (hot_write),
      .word          (index[3:0]),
      .write_data    (bus.write_data),
      .strobe        (bus.strobe),
      .read_data     (hot_read_data),
      .hot_event     (hot_event)
  );

  // spy buffer
  il_mon_spy #(
      .LINKS(LINKS)
  ) u_spy (
      .clk          (clk),
      .rst          (rst),
      .running      (slot.running),
      .slot_start   (slot.slot_start),
      .test_pulse   (slot.test_pulse),
      .link_error   (link_error),
      .link_data    (link_data),
      .obj_data     (obj_data),
      .write        (spy_write),
      .word         (index[0]),
      .write_data   (bus.write_data),
      .strobe       (bus.strobe[1:0]),
      .read_data    (spy_read_data),
      .data_read    (spy_data_read),
      .data_row     (index_now),
      .data_word    (spy_data_word),
      .done_event   (spy_done_event),
      .write_enable (spy_write_enable),
      .write_address(spy_write_address)
  );

  // pattern injection
  il_mon_inject #(
      .LINKS(LINKS)
  ) u_inject (
      .clk              (clk),
      .rst              (rst),
      .running          (slot.running),
      .phase            (slot.phase),
      .slot_start       (slot.slot_start),
      .tag_valid        (slot.tag.valid),
      .test_pulse       (slot.test_pulse),
      .pattern_read     (inject.read),
      .pattern_row      (inject.row),
      .pattern          (inject.pattern),
      .select           (inject.select),
      .control_write    (inject_write),
      .control_word     (index[1:0]),
      .pattern_write    (pattern_write),
      .word_row         (pattern_row),
      .word_link        (pattern_link),
      .write_data       (bus.write_data),
      .strobe           (bus.strobe),
      .control_read_data(inject_read_data),
      .pattern_read_data(pattern_read_data),
      .refuse           (refuse)
  );

endmodule
