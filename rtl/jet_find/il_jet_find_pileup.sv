module il_jet_find_pileup
  import il_pkg::*;
  import il_jet_find_recip_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned DELAY = 6
) (
    input logic               clk,
    input logic               rst,
          il_cfg_if.unit      cfg,
          il_twr_if.sink      tower,
          il_pileup_if.source pileup
);

  localparam int unsigned SUPER_ROWS = ROWS / 2;
  localparam int unsigned SUPER_COLS = COLS / 2;
  localparam int unsigned SUPER_TOWERS = SUPER_ROWS * SUPER_COLS;
  localparam int unsigned SLOT_SUM_W = $clog2(SUPER_ROWS * (2 ** ET_W - 1) + 1);
  localparam int unsigned SLOT_COUNT_W = $clog2(SUPER_ROWS + 1);
  localparam int unsigned LAST_GROUP = (COLS - 1) / COLUMNS_PER_WORD;
  localparam int unsigned FINAL_GROUP = PAYLOAD_WORDS - 1;
  localparam bit LAST_GROUP_HAS_TWO = LAST_GROUP % 2 == 1 &&
      (COLUMNS_PER_WORD * LAST_GROUP + 1) / 2 < SUPER_COLS;

  // bit k of the timing chain is set k + 1 cycles after the last beat in the grid
  localparam int unsigned TABLE_DUE = 2;
  localparam int unsigned PRODUCT_DUE = 3;
  localparam int unsigned RESULT_DUE = DELAY - 2;

  if (SUPER_TOWERS > FULL_GEOM_GROUPS || SUPER_TOWERS >= 2 ** QUIET_COUNT_W) begin : g_size_error
    $error("%0d super-towers, the reciprocal table ends at %0d", SUPER_TOWERS, FULL_GEOM_GROUPS);
  end

  // the table, product and tag registers are next loaded by the crossing one slot later
  if (RESULT_DUE <= PRODUCT_DUE || RESULT_DUE > PHASES + TABLE_DUE) begin : g_delay_error
    $error("estimate delay %0d does not fit the pipeline", DELAY);
  end

  // settings of the crossing in the beat
  logic            beat_enable;
  logic [ET_W-1:0] beat_quiet;
  logic            beat_in_grid;
  logic            beat_used;
  logic            beat_odd;

  assign beat_enable = cfg.bank[tower.tag.epoch].pileup_enable;
  assign beat_quiet = cfg.bank[tower.tag.epoch].pileup_quiet;

  if (LAST_GROUP < FINAL_GROUP) begin : g_short_grid
    assign beat_in_grid = tower.group <= WORD_INDEX_W'(LAST_GROUP);
  end else begin : g_full_grid
    assign beat_in_grid = 1'b1;
  end

  assign beat_used = tower.valid && beat_enable && beat_in_grid;
  assign beat_odd = tower.group[0];

  // towers in use and link exclusion by beat position
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][TOWER_ET_W-1:0] tower_et;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0]                 tower_live;
  logic [COLUMNS_PER_WORD-1:0][SUPER_ROWS-1:0]           link_excluded;

  always_comb begin
    for (int unsigned column = 0; column < COLUMNS_PER_WORD; column++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        tower_live[column][row] = tower.tower_nonzero[column][row] && !tower.column_et_zero[column];
        tower_et[column][row] = tower_live[column][row] ? tower.tower_et[column][row] : '0;
      end
      for (int unsigned row = 0; row < SUPER_ROWS; row++) begin
        link_excluded[column][row] = tower.link_bad[SUPER_ROWS*column+row] ||
            tower.link_masked[SUPER_ROWS*column+row];
      end
    end
  end

  // last column of an even beat, kept as two towers so that each sum below is one add
  logic [ROWS-1:0][TOWER_ET_W-1:0] held_et;
  logic [ROWS-1:0]                 held_live;
  logic                            held_load;

  assign held_load = beat_used && !beat_odd;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_live <= '0;
    end else if (held_load) begin
      held_live <= tower_live[2];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held_et <= '0;
    end else begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (held_load && (tower_live[2][row] || held_live[row])) begin
          held_et[row] <= tower_et[2][row];
        end
      end
    end
  end

  // super-towers completed by the beat: slot 0 is column 3g/2 or (3g - 1)/2, slot 1 is (3g + 1)/2
  logic [1:0][SUPER_ROWS-1:0][SUPER_ET_W-1:0] beat_et;
  logic [1:0][SUPER_ROWS-1:0]                 beat_quiet_flag;
  logic [1:0][SUPER_ROWS-1:0]                 beat_quiet_live;
  logic [1:0][SUPER_ROWS-1:0]                 beat_excluded;
  logic [1:0]                                 slot_in_grid;

  always_comb begin
    slot_in_grid[0] = 1'b1;
    slot_in_grid[1] = beat_odd && (tower.group != WORD_INDEX_W'(LAST_GROUP) || LAST_GROUP_HAS_TWO);
    for (int unsigned row = 0; row < SUPER_ROWS; row++) begin
      beat_et[0][row] = SUPER_ET_W'(tower_et[0][2*row]) + SUPER_ET_W'(tower_et[0][2*row+1]) +
          SUPER_ET_W'(beat_odd ? held_et[2*row] : tower_et[1][2*row]) +
          SUPER_ET_W'(beat_odd ? held_et[2*row+1] : tower_et[1][2*row+1]);
      beat_excluded[0][row] = link_excluded[0][row] ||
          (beat_odd ? link_excluded[2][row] : link_excluded[1][row]);
      beat_et[1][row] = SUPER_ET_W'(tower_et[1][2*row]) + SUPER_ET_W'(tower_et[1][2*row+1]) +
          SUPER_ET_W'(tower_et[2][2*row]) + SUPER_ET_W'(tower_et[2][2*row+1]);
      beat_excluded[1][row] = link_excluded[1][row] || link_excluded[2][row];
      for (int unsigned slot = 0; slot < 2; slot++) begin
        beat_quiet_flag[slot][row] = slot_in_grid[slot] && !beat_excluded[slot][row] &&
            beat_et[slot][row] < SUPER_ET_W'(beat_quiet);
      end
      beat_quiet_live[0][row] = beat_quiet_flag[0][row] && (tower_live[0][2*row] ||
          tower_live[0][2*row+1] || (beat_odd ? held_live[2*row] || held_live[2*row+1] :
          tower_live[1][2*row] || tower_live[1][2*row+1]));
      beat_quiet_live[1][row] = beat_quiet_flag[1][row] && (tower_live[1][2*row] ||
          tower_live[1][2*row+1] || tower_live[2][2*row] || tower_live[2][2*row+1]);
    end
  end

  // quiet super-towers of the beat, a quiet sum is below the 12-bit threshold
  logic                                 quiet_valid;
  logic                                 quiet_first;
  logic [1:0][SUPER_ROWS-1:0]           quiet_flag;
  logic [1:0][SUPER_ROWS-1:0]           quiet_live;
  logic [1:0][SUPER_ROWS-1:0][ET_W-1:0] quiet_et;

  always_ff @(posedge clk) begin
    if (rst) begin
      quiet_valid <= 1'b0;
    end else begin
      quiet_valid <= beat_used;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_used) begin
      quiet_first <= tower.group == '0;
      quiet_flag  <= beat_quiet_flag;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      quiet_live <= '0;
    end else if (beat_used) begin
      quiet_live <= beat_quiet_live;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      quiet_et <= '0;
    end else begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        for (int unsigned row = 0; row < SUPER_ROWS; row++) begin
          if (beat_used && (beat_quiet_live[slot][row] || quiet_live[slot][row])) begin
            quiet_et[slot][row] <= beat_quiet_live[slot][row] ? ET_W'(beat_et[slot][row]) : '0;
          end
        end
      end
    end
  end

  // sum and count of each slot
  logic                                slot_valid;
  logic                                slot_first;
  logic [1:0][  SLOT_SUM_W-1:0]        slot_sum;
  logic [1:0][SLOT_COUNT_W-1:0]        slot_count;
  logic [1:0][  SLOT_SUM_W-1:0]        slot_sum_next;
  logic [1:0][SLOT_COUNT_W-1:0]        slot_count_next;

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      slot_sum_next[slot] = '0;
      slot_count_next[slot] = '0;
      for (int unsigned row = 0; row < SUPER_ROWS; row++) begin
        slot_sum_next[slot] += SLOT_SUM_W'(quiet_et[slot][row]);
        slot_count_next[slot] += SLOT_COUNT_W'(quiet_flag[slot][row]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_valid <= 1'b0;
    end else begin
      slot_valid <= quiet_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (quiet_valid) begin
      slot_first <= quiet_first;
      slot_sum   <= slot_sum_next;
      slot_count <= slot_count_next;
    end
  end

  // crossing totals, restarted by group 0
  logic [  QUIET_SUM_W-1:0] quiet_sum;
  logic [QUIET_COUNT_W-1:0] quiet_count;

  always_ff @(posedge clk) begin
    if (slot_valid) begin
      quiet_sum <= (slot_first ? '0 : quiet_sum) + QUIET_SUM_W'(slot_sum[0]) +
          QUIET_SUM_W'(slot_sum[1]);
      quiet_count <= (slot_first ? '0 : quiet_count) + QUIET_COUNT_W'(slot_count[0]) +
          QUIET_COUNT_W'(slot_count[1]);
    end
  end

  // every crossing gets an estimate, so the tag and the timing run whatever the enable
  logic               final_beat;
  logic [RESULT_DUE:0] due;
  tag_t               final_tag;

  assign final_beat = tower.valid && tower.group == WORD_INDEX_W'(LAST_GROUP);

  always_ff @(posedge clk) begin
    if (rst) begin
      due <= '0;
    end else begin
      due <= {due[RESULT_DUE-1:0], final_beat};
    end
  end

  always_ff @(posedge clk) begin
    if (final_beat) begin
      final_tag <= tower.tag;
    end
  end

  // reciprocal and fallback decision
  logic                     table_enable;
  tag_t                     table_tag;
  logic                     table_fallback;
  logic [  QUIET_SUM_W-1:0] table_sum;
  logic [QUIET_COUNT_W-1:0] table_count;
  logic [ RECIPROCAL_W-1:0] table_reciprocal;
  logic                     final_enable;
  logic [QUIET_COUNT_W-1:0] final_min_count;

  assign final_enable = cfg.bank[final_tag.epoch].pileup_enable;
  assign final_min_count = cfg.bank[final_tag.epoch].pileup_min_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      table_enable <= 1'b0;
    end else if (due[TABLE_DUE]) begin
      table_enable <= final_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (due[TABLE_DUE]) begin
      table_tag <= final_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (due[TABLE_DUE] && final_enable) begin
      table_fallback <= quiet_count == '0 || quiet_count < final_min_count;
      table_sum <= quiet_sum;
      table_count <= quiet_count;
      table_reciprocal <= reciprocal(quiet_count);
    end
  end

  // product, in a stage of its own
  logic [PILEUP_PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    if (due[PRODUCT_DUE] && table_enable) begin
      product <= PILEUP_PRODUCT_W'(table_sum) * PILEUP_PRODUCT_W'(table_reciprocal);
    end
  end

  // rounding and fallback, presented at a fixed cycle
  logic [PILEUP_W-1:0] rounded;
  pileup_t             result;

  assign rounded = PILEUP_W'((product + PILEUP_PRODUCT_W'(2 ** (RECIPROCAL_SHIFT - 1))) >>
      RECIPROCAL_SHIFT);

  always_comb begin
    result = '0;
    if (table_enable) begin
      result.fallback = table_fallback;
      result.quiet_count = table_count;
      if (table_fallback) begin
        result.pileup = cfg.bank[table_tag.epoch].pileup_fallback;
      end else begin
        result.pileup = rounded;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pileup.valid <= 1'b0;
    end else begin
      pileup.valid <= due[RESULT_DUE];
    end
  end

  always_ff @(posedge clk) begin
    if (due[RESULT_DUE]) begin
      pileup.tag <= table_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pileup.estimate <= '0;
    end else if (due[RESULT_DUE] && (table_enable || pileup.estimate != '0)) begin
      pileup.estimate <= result;
    end
  end

endmodule
