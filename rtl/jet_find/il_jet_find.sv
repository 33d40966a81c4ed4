module il_jet_find
  import il_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned HALO = FULL_HALO,
    localparam int unsigned JET_ROWS = (ROWS - 2 * HALO) / 2,
    localparam int unsigned JET_COLS = (COLS - 2 * HALO) / 2
) (
    input logic               clk,
    input logic               rst,
          il_cfg_if.unit      cfg,
          il_twr_if.sink      tower,
          il_jet_if.source    jet,
          il_pileup_if.source pileup
);

  // the core super-towers and one ring of halo around them are kept
  localparam int unsigned FIRST_ROW = HALO / 2 - 1;
  localparam int unsigned FIRST_COL = HALO / 2 - 1;
  localparam int unsigned KEPT_ROWS = JET_ROWS + 2;
  localparam int unsigned KEPT_COLS = JET_COLS + 2;
  localparam int unsigned PAIR_W = TOWER_ET_W + 1;
  localparam int unsigned STEP_W = $clog2(JET_COLS + 1);

  // group whose beat completes super-tower column
  function automatic int unsigned load_group(int unsigned column);
    return (2 * column + 1) / COLUMNS_PER_WORD;
  endfunction

  // window step s reads kept column s + 1, so it may start once every column is loaded in time
  function automatic int unsigned first_step_group();
    int unsigned earliest = load_group(FIRST_COL);
    for (int unsigned step = 0; step <= JET_COLS; step++) begin
      if (load_group(FIRST_COL + step + 1) > earliest + step) begin
        earliest = load_group(FIRST_COL + step + 1) - step;
      end
    end
    return earliest;
  endfunction

  localparam int unsigned START_GROUP = first_step_group();

  // cycles from the beat of group 0 to the beat of jet column 0, read by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned FIRST_BEAT_DELAY = START_GROUP + 4;
  /* verilator lint_on UNUSEDPARAM */

  if (HALO < 2 || HALO % 2 != 0 || ROWS % 2 != 0 || COLS % 2 != 0) begin : g_geometry_error
    $error("il_jet_find needs even rows, columns and halo, with a halo of at least 2");
  end

  if (JET_COLS + 1 > PHASES) begin : g_rate_error
    $error("il_jet_find needs %0d window steps per crossing, more than one slot", JET_COLS + 1);
  end

  // towers in use
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0] tower_live;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0] tower_hot;

  always_comb begin
    for (int unsigned column = 0; column < COLUMNS_PER_WORD; column++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        tower_live[column][row] = tower.tower_nonzero[column][row] && !tower.column_et_zero[column];
        tower_hot[column][row] = tower_live[column][row] && tower.tower_saturated[column][row];
      end
    end
  end

  // row pairs of each column in the beat
  logic [COLUMNS_PER_WORD-1:0][KEPT_ROWS-1:0][PAIR_W-1:0] pair_et;
  logic [COLUMNS_PER_WORD-1:0][KEPT_ROWS-1:0]             pair_live;
  logic [COLUMNS_PER_WORD-1:0][KEPT_ROWS-1:0]             pair_saturated;

  always_comb begin
    for (int unsigned column = 0; column < COLUMNS_PER_WORD; column++) begin
      for (int unsigned row = 0; row < KEPT_ROWS; row++) begin
        pair_et[column][row] = '0;
        for (int unsigned half = 0; half < 2; half++) begin
          if (tower_live[column][2*(FIRST_ROW+row)+half]) begin
            pair_et[column][row] += PAIR_W'(tower.tower_et[column][2*(FIRST_ROW+row)+half]);
          end
        end
        pair_live[column][row] = tower_live[column][2*(FIRST_ROW+row)] ||
            tower_live[column][2*(FIRST_ROW+row)+1];
        pair_saturated[column][row] = tower_hot[column][2*(FIRST_ROW+row)] ||
            tower_hot[column][2*(FIRST_ROW+row)+1];
      end
    end
  end

  // last column of a beat, first half of a super-tower that the next beat completes
  logic [KEPT_ROWS-1:0][PAIR_W-1:0] held_et;
  logic [KEPT_ROWS-1:0]             held_live;
  logic [KEPT_ROWS-1:0]             held_saturated;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_live <= '0;
    end else if (tower.valid) begin
      held_live <= pair_live[2];
    end
  end

  // the data behind a live flag is reset too, so no start-up X reaches the adders
  always_ff @(posedge clk) begin
    if (rst) begin
      held_et <= '0;
      held_saturated <= '0;
    end else begin
      for (int unsigned row = 0; row < KEPT_ROWS; row++) begin
        if (tower.valid && pair_live[2][row]) begin
          held_et[row] <= pair_et[2][row];
          held_saturated[row] <= pair_saturated[2][row];
        end
      end
    end
  end

  // super-tower sums of a beat, by super-tower column modulo 3
  logic [2:0][KEPT_ROWS-1:0][SUPER_ET_W-1:0] beat_et;
  logic [2:0][KEPT_ROWS-1:0]                 beat_live;
  logic [2:0][KEPT_ROWS-1:0]                 beat_saturated;

  always_comb begin
    for (int unsigned row = 0; row < KEPT_ROWS; row++) begin
      beat_et[0][row] = SUPER_ET_W'(pair_et[0][row]) + SUPER_ET_W'(pair_et[1][row]);
      beat_live[0][row] = pair_live[0][row] || pair_live[1][row];
      beat_saturated[0][row] = pair_saturated[0][row] || pair_saturated[1][row];

      beat_et[1][row] = (held_live[row] ? SUPER_ET_W'(held_et[row]) : '0) +
          SUPER_ET_W'(pair_et[0][row]);
      beat_live[1][row] = held_live[row] || pair_live[0][row];
      beat_saturated[1][row] = (held_live[row] && held_saturated[row]) || pair_saturated[0][row];

      beat_et[2][row] = SUPER_ET_W'(pair_et[1][row]) + SUPER_ET_W'(pair_et[2][row]);
      beat_live[2][row] = pair_live[1][row] || pair_live[2][row];
      beat_saturated[2][row] = pair_saturated[1][row] || pair_saturated[2][row];
    end
  end

  // kept super-towers
  logic [KEPT_COLS-1:0][KEPT_ROWS-1:0][SUPER_ET_W-1:0] kept_et;
  logic [KEPT_COLS-1:0][KEPT_ROWS-1:0]                 kept_live;
  logic [KEPT_COLS-1:0][KEPT_ROWS-1:0]                 kept_saturated;

  for (genvar column = 0; column < KEPT_COLS; column++) begin : g_kept
    localparam int unsigned SUPER_COL = FIRST_COL + column;
    localparam int unsigned KIND = SUPER_COL % 3;

    logic load;
    assign load = tower.valid && tower.group == WORD_INDEX_W'(load_group(SUPER_COL));

    always_ff @(posedge clk) begin
      if (rst) begin
        kept_live[column] <= '0;
      end else if (load) begin
        kept_live[column] <= beat_live[KIND];
      end
    end

    // a live super-tower is cleared by the next crossing, so the step
    // multiplexer reads no stale sums from quiet columns
    always_ff @(posedge clk) begin
      for (int unsigned row = 0; row < KEPT_ROWS; row++) begin
        if (load && (beat_live[KIND][row] || kept_live[column][row])) begin
          kept_et[column][row] <= beat_et[KIND][row];
          kept_saturated[column][row] <= beat_saturated[KIND][row];
        end
      end
    end
  end

  // window steps
  logic              start;
  logic              step_active;
  logic [STEP_W-1:0] step;
  tag_t              step_tag;

  assign start = tower.valid && tower.group == WORD_INDEX_W'(START_GROUP);

  always_ff @(posedge clk) begin
    if (rst) begin
      step_active <= 1'b0;
      step <= '0;
    end else if (start) begin
      step_active <= 1'b1;
      step <= '0;
    end else if (step_active) begin
      step_active <= step != STEP_W'(JET_COLS);
      step <= step + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      step_tag <= tower.tag;
    end
  end

  // column entering the window
  logic [KEPT_ROWS-1:0][SUPER_ET_W-1:0] next_et;
  logic [KEPT_ROWS-1:0]                 next_live;
  logic [KEPT_ROWS-1:0]                 next_saturated;

  always_comb begin
    next_et = '0;
    next_live = '0;
    next_saturated = '0;
    for (int unsigned column = 1; column < KEPT_COLS; column++) begin
      if (step == STEP_W'(column - 1)) begin
        next_et = kept_et[column];
        next_live = kept_live[column];
        next_saturated = kept_saturated[column];
      end
    end
  end

  // window of three super-tower columns, centre in column 1
  logic [2:0][KEPT_ROWS-1:0][SUPER_ET_W-1:0] window_et;
  logic [2:0][KEPT_ROWS-1:0]                 window_live;
  logic [2:0][KEPT_ROWS-1:0]                 window_saturated;
  logic [2:0][KEPT_ROWS-1:0][SUPER_ET_W-1:0] shift_et;
  logic [2:0][KEPT_ROWS-1:0]                 shift_live;
  logic [2:0][KEPT_ROWS-1:0]                 shift_saturated;

  always_comb begin
    shift_et[0] = window_et[1];
    shift_live[0] = window_live[1];
    shift_saturated[0] = window_saturated[1];
    if (step == '0) begin
      shift_et[1] = kept_et[0];
      shift_live[1] = kept_live[0];
      shift_saturated[1] = kept_saturated[0];
    end else begin
      shift_et[1] = window_et[2];
      shift_live[1] = window_live[2];
      shift_saturated[1] = window_saturated[2];
    end
    shift_et[2] = next_et;
    shift_live[2] = next_live;
    shift_saturated[2] = next_saturated;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      window_live <= '0;
    end else if (step_active) begin
      window_live <= shift_live;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      window_et <= '0;
      window_saturated <= '0;
    end else begin
      for (int unsigned column = 0; column < 3; column++) begin
        for (int unsigned row = 0; row < KEPT_ROWS; row++) begin
          if (step_active && shift_live[column][row]) begin
            window_et[column][row] <= shift_et[column][row];
            window_saturated[column][row] <= shift_saturated[column][row];
          end
        end
      end
    end
  end

  logic                   window_valid;
  logic [JET_INDEX_W-1:0] window_col;
  tag_t                   window_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      window_valid <= 1'b0;
    end else begin
      window_valid <= step_active && step != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step_active && step != '0) begin
      window_col <= JET_INDEX_W'(step - 1'b1);
      window_tag <= step_tag;
    end
  end

  // local maximum and window sum
  logic [SUPER_ET_W-1:0] seed;
  assign seed = cfg.bank[window_tag.epoch].jet_seed;

  logic [JET_ROWS-1:0]                  found;
  logic [JET_ROWS-1:0][WINDOW_ET_W-1:0] found_et;
  logic [JET_ROWS-1:0]                  found_saturated;

  for (genvar row = 0; row < JET_ROWS; row++) begin : g_row
    logic [2:0][2:0][SUPER_ET_W-1:0] around;
    logic [2:0] hot;
    logic [SUPER_ET_W-1:0] centre;
    logic earlier_lower;
    logic later_not_higher;

    always_comb begin
      for (int unsigned column = 0; column < 3; column++) begin
        for (int unsigned offset = 0; offset < 3; offset++) begin
          around[column][offset] = window_live[column][row+offset] ?
              window_et[column][row+offset] : '0;
        end
        hot[column] = |(window_live[column][row+:3] & window_saturated[column][row+:3]);
      end
    end

    assign found_et[row] = WINDOW_ET_W'(around[0][0]) + WINDOW_ET_W'(around[0][1]) +
        WINDOW_ET_W'(around[0][2]) + WINDOW_ET_W'(around[1][0]) + WINDOW_ET_W'(around[1][1]) +
        WINDOW_ET_W'(around[1][2]) + WINDOW_ET_W'(around[2][0]) + WINDOW_ET_W'(around[2][1]) +
        WINDOW_ET_W'(around[2][2]);
    assign found_saturated[row] = |hot;

    // earlier neighbours must be strictly lower, so a plateau gives its first position only
    assign centre = around[1][1];
    assign earlier_lower = centre > around[0][0] && centre > around[1][0] && centre > around[2][0] &&
        centre > around[0][1];
    assign later_not_higher = centre >= around[2][1] && centre >= around[0][2] &&
        centre >= around[1][2] && centre >= around[2][2];
    assign found[row] = centre >= seed && earlier_lower && later_not_higher;
  end

  // jet beat, ET and saturation are loaded for jets only
  always_ff @(posedge clk) begin
    if (rst) begin
      jet.valid <= 1'b0;
    end else begin
      jet.valid <= window_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (window_valid) begin
      jet.jet_col <= window_col;
      jet.tag <= window_tag;
      jet.is_jet <= found;
    end
  end

  // read behind is_jet by the sort
  always_ff @(posedge clk) begin
    if (rst) begin
      jet.et <= '0;
      jet.saturated <= '0;
    end else begin
      for (int unsigned row = 0; row < JET_ROWS; row++) begin
        if (window_valid && found[row]) begin
          jet.et[row] <= found_et[row];
          jet.saturated[row] <= found_saturated[row];
        end
      end
    end
  end

  // links of each kept row pair, with subtraction enabled for the crossing
  logic [KEPT_ROWS-1:0] pair_excluded;
  logic [KEPT_ROWS-1:0] step_excluded;
  logic [ JET_ROWS-1:0] window_excluded;
  logic [ JET_ROWS-1:0] span_excluded;
  logic                 start_enable;

  assign start_enable = cfg.bank[tower.tag.epoch].pileup_enable;

  always_comb begin
    for (int unsigned row = 0; row < KEPT_ROWS; row++) begin
      pair_excluded[row] = 1'b0;
      for (int unsigned position = 0; position < COLUMNS_PER_WORD; position++) begin
        pair_excluded[row] |= tower.link_bad[ROWS/2*position+FIRST_ROW+row] ||
            tower.link_masked[ROWS/2*position+FIRST_ROW+row];
      end
    end
  end

  // a window spans six tower columns and so all three links of each of its row pairs
  always_comb begin
    for (int unsigned row = 0; row < JET_ROWS; row++) begin
      span_excluded[row] = |step_excluded[row+:3];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      step_excluded <= '0;
    end else if (start && (start_enable || step_excluded != '0)) begin
      step_excluded <= start_enable ? pair_excluded : '0;
    end
  end

  // the next crossing may start before the last window of this one
  always_ff @(posedge clk) begin
    if (rst) begin
      window_excluded <= '0;
    end else if (step_active && step == STEP_W'(1) &&
                 (step_excluded != '0 || window_excluded != '0)) begin
      window_excluded <= span_excluded;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      jet.excluded <= '0;
    end else begin
      for (int unsigned row = 0; row < JET_ROWS; row++) begin
        if (window_valid && found[row]) begin
          jet.excluded[row] <= window_excluded[row];
        end
      end
    end
  end

  // Pile-up estimate, six cycles after the last beat inside the grid: t(N) + 37 in the
  // full build and t(N) + 31 in the reduced build, whose sort pairs its lists at t(N) + 34.
  localparam int unsigned PILEUP_DELAY = 6;
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned PILEUP_GROUP = (COLS - 1) / COLUMNS_PER_WORD;
  /* verilator lint_on UNUSEDPARAM */

  il_jet_find_pileup #(
      .ROWS (ROWS),
      .COLS (COLS),
      .DELAY(PILEUP_DELAY)
  ) u_pileup (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg),
      .tower (tower),
      .pileup(pileup)
  );

endmodule
