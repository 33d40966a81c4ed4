module il_eg_find
  import il_pkg::*;
#(
    parameter int unsigned ROWS   = FULL_ROWS,
    parameter int unsigned COLS   = FULL_COLS,
    parameter int unsigned HALO   = FULL_HALO,
    parameter int unsigned PLANES = FULL_PLANES
) (
    input logic           clk,
    input logic           rst,
          il_cfg_if.unit  cfg,
          il_twr_if.sink  tower,
          il_eg_if.source region
);

  localparam int unsigned CORE = ROWS - 2 * HALO;
  localparam int unsigned REGION_ROWS = CORE / 2;
  localparam int unsigned REGION_COLS = (COLS - 2 * HALO) / 2;
  localparam int unsigned SLOTS = COLUMNS_PER_WORD;
  localparam int unsigned COLUMNS = SLOTS + 1;
  localparam int unsigned ENGINES = SLOTS;
  localparam int unsigned WINDOW_COLS = 2 * COLUMNS_PER_WORD;
  localparam int unsigned WINDOW_ROWS = CORE + 4;
  localparam int unsigned SUM_ROWS = CORE + 2;
  localparam int unsigned TEMPLATE_ROWS = CORE + 1;
  localparam int unsigned GROUPS = PAYLOAD_WORDS;

  // group in which the right template column of a region column is evaluated
  function automatic int unsigned region_group(int unsigned column);
    return (HALO + 2 * column + 3) / 3;
  endfunction

  // position of the left template column among the four held at that group
  function automatic int unsigned region_engine(int unsigned column);
    return HALO + 2 * column + 3 - 3 * region_group(column);
  endfunction

  // first group at which column k can leave at group + k
  function automatic int unsigned first_emit_group();
    int lead;
    lead = 0;
    for (int column = 0; column < REGION_COLS; column++) begin
      if (int'(region_group(column)) - column > lead) begin
        lead = int'(region_group(column)) - column;
      end
    end
    return lead;
  endfunction

  // slots whose template column lies in the core, per group
  function automatic logic [GROUPS-1:0][SLOTS-1:0] slot_table();
    logic [GROUPS-1:0][SLOTS-1:0] used;
    for (int group = 0; group < GROUPS; group++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        int column;
        column = 3 * group - 2 + slot;
        used[group][slot] = column >= int'(HALO) && column <= int'(COLS - HALO - 1);
      end
    end
    return used;
  endfunction

  localparam int unsigned EMIT_GROUP = first_emit_group();
  localparam logic [GROUPS-1:0][SLOTS-1:0] SLOT_USED = slot_table();

  // window, template, region and beat registers
  localparam int unsigned STAGES = 4;
  localparam int unsigned LAST_GROUP = region_group(REGION_COLS - 1);
  localparam int unsigned BEAT_DELAY = EMIT_GROUP + REGION_COLS - 1 + STAGES - LAST_GROUP;

  // group 0 is on the tower stream at t(N) + 24, the last beat is due by t(N) + 40
  localparam int unsigned TOWER_CYCLE = 24;
  localparam int unsigned LAST_BEAT_BUDGET = 40;

  if (HALO < 2 || CORE < 2 || CORE % 2 != 0 || COLS - 2 * HALO != CORE) begin : g_geometry
    $error("il_eg_find needs a square even core and a halo of at least two towers");
  end
  if (REGION_COLS > PHASES || PLANES > FULL_PLANES) begin : g_size
    $error("il_eg_find supports at most nine region columns and six planes");
  end
  if (TOWER_CYCLE + LAST_GROUP + BEAT_DELAY > LAST_BEAT_BUDGET) begin : g_budget
    $error("il_eg_find last region beat is later than the latency budget");
  end

  // stage valids and tags
  logic                    column_valid;
  logic [WORD_INDEX_W-1:0] column_group;
  tag_t                    column_tag;
  logic                    template_valid;
  logic [WORD_INDEX_W-1:0] template_group;
  tag_t                    template_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      column_valid   <= 1'b0;
      template_valid <= 1'b0;
      column_group   <= '0;
      column_tag     <= '0;
      template_group <= '0;
      template_tag   <= '0;
    end else begin
      column_valid   <= tower.valid;
      template_valid <= column_valid;
      if (tower.valid) begin
        column_group <= tower.group;
        column_tag   <= tower.tag;
      end
      if (column_valid) begin
        template_group <= column_group;
        template_tag   <= column_tag;
      end
    end
  end

  // six-column window, the three new columns on top of the three before
  logic [WINDOW_COLS-1:0][WINDOW_ROWS-1:0][CLASS_W-1:0] window_class;
  logic [WINDOW_COLS-1:0] window_quiet;
  logic [WINDOW_COLS-1:1][SUM_ROWS-1:0][ET_W-1:0] window_et;
  logic [WINDOW_COLS-1:1][SUM_ROWS-1:0] window_saturated;
  logic [WINDOW_COLS-1:1][SUM_ROWS-1:0] window_nonzero;

  always_ff @(posedge clk) begin
    if (rst) begin
      window_quiet   <= '1;
      window_nonzero <= '0;
    end else if (tower.valid) begin
      for (int col = 0; col < SLOTS; col++) begin
        window_quiet[col] <= window_quiet[col+SLOTS];
        window_quiet[col+SLOTS] <= tower.column_eg_quiet[col];
      end
      for (int col = 1; col < SLOTS; col++) begin
        window_nonzero[col] <= window_nonzero[col+SLOTS];
      end
      for (int col = 0; col < SLOTS; col++) begin
        for (int row = 0; row < SUM_ROWS; row++) begin
          window_nonzero[col+SLOTS][row] <= tower.eg_nonzero[col][HALO-1+row];
        end
      end
    end
  end

  // The data behind the quiet and nonzero flags is reset as well. Synthesis folds
  // the flags into the comparators and adders, where a start-up X can otherwise
  // meet its own inverse and stay X in a gate-level simulation.
  always_ff @(posedge clk) begin
    if (rst) begin
      window_class     <= '0;
      window_et        <= '0;
      window_saturated <= '0;
    end else if (tower.valid) begin
      for (int col = 0; col < SLOTS; col++) begin
        if (!window_quiet[col+SLOTS]) begin
          window_class[col] <= window_class[col+SLOTS];
        end
        if (!tower.column_eg_quiet[col]) begin
          for (int row = 0; row < WINDOW_ROWS; row++) begin
            window_class[col+SLOTS][row] <= tower.eg_class[col][HALO-2+row];
          end
        end
      end

      for (int col = 1; col < SLOTS; col++) begin
        for (int row = 0; row < SUM_ROWS; row++) begin
          if (window_nonzero[col+SLOTS][row]) begin
            window_et[col][row] <= window_et[col+SLOTS][row];
            window_saturated[col][row] <= window_saturated[col+SLOTS][row];
          end
        end
      end
      for (int col = 0; col < SLOTS; col++) begin
        for (int row = 0; row < SUM_ROWS; row++) begin
          if (tower.eg_nonzero[col][HALO-1+row]) begin
            window_et[col+SLOTS][row] <= tower.eg_et[col][HALO-1+row];
            window_saturated[col+SLOTS][row] <= tower.eg_saturated[col][HALO-1+row];
          end
        end
      end
    end
  end

  logic [WINDOW_COLS-1:0][WINDOW_ROWS-1:0][CLASS_W-1:0] class_code;
  logic [SLOTS-1:0] load_slot;
  logic [SLOTS-1:0] active_slot;
  logic [SLOTS-1:0] slot_quiet;
  logic [SLOTS-1:0][CORE-1:0] tower_zero;

  always_comb begin
    for (int col = 0; col < WINDOW_COLS; col++) begin
      class_code[col] = window_quiet[col] ? '0 : window_class[col];
    end
    // a template whose inner 2x2 is all class 0 never fires, whatever the threshold
    for (int slot = 0; slot < SLOTS; slot++) begin
      load_slot[slot]   = column_valid & SLOT_USED[column_group][slot];
      active_slot[slot] = !(window_quiet[slot+1] & window_quiet[slot+2]);
      slot_quiet[slot]  = window_quiet[slot+1];
      for (int row = 0; row < CORE; row++) begin
        tower_zero[slot][row] = class_code[slot+1][row+2] == CLASS_QUIET;
      end
    end
  end

  // plane settings of the crossing in each stage
  logic column_selfcheck;
  logic [CLASS_W-1:0] column_selfcheck_threshold;
  logic [PLANES-1:0] column_plane_enable;
  logic template_selfcheck;
  logic [CLASS_W-1:0] template_selfcheck_threshold;
  logic [PLANES-1:0][CLASS_W-1:0] column_threshold;
  logic [PLANES-1:0] column_enable;
  logic [PLANES-1:0][CLASS_W-1:0] template_threshold;

  assign column_selfcheck = cfg.bank[column_tag.epoch].selfcheck;
  assign column_selfcheck_threshold = cfg.bank[column_tag.epoch].selfcheck_threshold;
  assign column_plane_enable = cfg.bank[column_tag.epoch].plane_enable[PLANES-1:0];
  assign template_selfcheck = cfg.bank[template_tag.epoch].selfcheck;
  assign template_selfcheck_threshold = cfg.bank[template_tag.epoch].selfcheck_threshold;

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      column_threshold[plane] = column_selfcheck ? column_selfcheck_threshold : CLASS_W'(plane + 1);
      column_enable[plane] = column_selfcheck | column_plane_enable[plane];
      template_threshold[plane] = template_selfcheck ? template_selfcheck_threshold :
          CLASS_W'(plane + 1);
    end
  end

  // template columns
  logic [PLANES-1:0][COLUMNS-1:0][CORE:1] plane_b1;
  logic [PLANES-1:0][COLUMNS-1:0][CORE-1:0] plane_c1;
  logic [COLUMNS-1:0][TEMPLATE_ROWS-1:0][CLUSTER_ET_W-1:0] sum;
  logic [COLUMNS-1:0][TEMPLATE_ROWS-1:0] sum_saturated;
  logic [COLUMNS-1:0][CORE-1:0] zero;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
    il_eg_find_plane #(
        .CORE(CORE)
    ) u_plane (
        .clk        (clk),
        .rst        (rst),
        .advance    (column_valid),
        .class_code (class_code),
        .threshold  (column_threshold[plane]),
        .enable     (column_enable[plane]),
        .load_slot  (load_slot),
        .active_slot(active_slot),
        .assign_b1  (plane_b1[plane]),
        .assign_c1  (plane_c1[plane])
    );
  end

  il_eg_find_column #(
      .CORE(CORE)
  ) u_column (
      .clk          (clk),
      .rst          (rst),
      .advance      (column_valid),
      .load_slot    (load_slot),
      .em_et        (window_et[WINDOW_COLS-2:1]),
      .em_saturated (window_saturated[WINDOW_COLS-2:1]),
      .em_nonzero   (window_nonzero[WINDOW_COLS-2:1]),
      .column_quiet (slot_quiet),
      .tower_zero   (tower_zero),
      .sum          (sum),
      .sum_saturated(sum_saturated),
      .zero         (zero)
  );

  // region columns, one engine per position of the left template column
  logic [ENGINES-1:0][REGION_ROWS-1:0][REGION_CODE_W-1:0] engine_code;
  logic [ENGINES-1:0][REGION_ROWS-1:0][CLUSTER_ET_W-1:0] engine_et;
  logic [ENGINES-1:0][REGION_ROWS-1:0] engine_saturated;
  logic [ENGINES-1:0][REGION_ROWS-1:0] engine_quiet;
  logic [ENGINES-1:0][REGION_ROWS-1:0] engine_candidate;
  logic [ENGINES-1:0][PLANES-1:0][REGION_ROWS-1:0] engine_flag;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    logic [PLANES-1:0][  CORE:1] left_b1;
    logic [PLANES-1:0][CORE-1:0] left_c1;
    logic [PLANES-1:0][  CORE:1] right_b1;
    logic [PLANES-1:0][CORE-1:0] right_c1;

    always_comb begin
      for (int plane = 0; plane < PLANES; plane++) begin
        left_b1[plane]  = plane_b1[plane][engine];
        left_c1[plane]  = plane_c1[plane][engine];
        right_b1[plane] = plane_b1[plane][engine+1];
        right_c1[plane] = plane_c1[plane][engine+1];
      end
    end

    il_eg_find_region #(
        .CORE  (CORE),
        .PLANES(PLANES)
    ) u_region (
        .left_b1            (left_b1),
        .left_c1            (left_c1),
        .right_b1           (right_b1),
        .right_c1           (right_c1),
        .left_sum           (sum[engine]),
        .left_sum_saturated (sum_saturated[engine]),
        .right_sum          (sum[engine+1]),
        .right_sum_saturated(sum_saturated[engine+1]),
        .left_zero          (zero[engine]),
        .right_zero         (zero[engine+1]),
        .threshold          (template_threshold),
        .code               (engine_code[engine]),
        .cluster_et         (engine_et[engine]),
        .saturated          (engine_saturated[engine]),
        .quiet              (engine_quiet[engine]),
        .candidate          (engine_candidate[engine]),
        .plane_flag         (engine_flag[engine])
    );
  end

  // region columns wait here for their beat
  logic [REGION_COLS-1:0][REGION_ROWS-1:0][REGION_CODE_W-1:0] held_code;
  logic [REGION_COLS-1:0][REGION_ROWS-1:0][CLUSTER_ET_W-1:0] held_et;
  logic [REGION_COLS-1:0][REGION_ROWS-1:0] held_saturated;
  logic [REGION_COLS-1:0][REGION_ROWS-1:0] held_quiet;
  logic [REGION_COLS-1:0][REGION_ROWS-1:0] held_candidate;
  logic [REGION_COLS-1:0][PLANES-1:0][REGION_ROWS-1:0] held_flag;

  for (genvar region_col = 0; region_col < REGION_COLS; region_col++) begin : g_hold
    localparam int unsigned GROUP = region_group(region_col);
    localparam int unsigned ENGINE = region_engine(region_col);

    logic ready;

    assign ready = template_valid && template_group == WORD_INDEX_W'(GROUP);

    always_ff @(posedge clk) begin
      if (rst) begin
        held_candidate[region_col] <= '0;
      end else if (ready) begin
        held_candidate[region_col] <= engine_candidate[ENGINE];
      end
    end

    always_ff @(posedge clk) begin
      if (ready) begin
        held_code[region_col]  <= engine_code[ENGINE];
        held_quiet[region_col] <= engine_quiet[ENGINE];
        held_flag[region_col]  <= engine_flag[ENGINE];
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        held_et[region_col] <= '0;
        held_saturated[region_col] <= '0;
      end else begin
        for (int row = 0; row < REGION_ROWS; row++) begin
          if (ready && engine_candidate[ENGINE][row]) begin
            held_et[region_col][row] <= engine_et[ENGINE][row];
            held_saturated[region_col][row] <= engine_saturated[ENGINE][row];
          end
        end
      end
    end
  end

  // one beat per region column from group EMIT_GROUP on
  logic                      emit_valid;
  logic [REGION_INDEX_W-1:0] emit_col;
  tag_t                      emit_tag;
  logic                      emit_start;

  assign emit_start = template_valid && template_group == WORD_INDEX_W'(EMIT_GROUP);

  always_ff @(posedge clk) begin
    if (rst) begin
      emit_valid <= 1'b0;
      emit_col   <= '0;
    end else if (emit_start) begin
      emit_valid <= 1'b1;
      emit_col   <= '0;
    end else if (emit_valid) begin
      emit_valid <= emit_col != REGION_INDEX_W'(REGION_COLS - 1);
      emit_col   <= emit_col + 1'b1;
    end
    if (emit_start) begin
      emit_tag <= template_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      region.valid <= 1'b0;
    end else begin
      region.valid <= emit_valid;
    end
    if (emit_valid) begin
      region.tag <= emit_tag;
      region.region_col <= emit_col;
      region.code <= held_code[emit_col];
      region.quiet <= held_quiet[emit_col];
      region.plane_flag <= held_flag[emit_col];
      for (int row = 0; row < REGION_ROWS; row++) begin
        region.cluster_et[row] <= held_candidate[emit_col][row] ? held_et[emit_col][row] : '0;
        region.saturated[row]  <= held_candidate[emit_col][row] & held_saturated[emit_col][row];
      end
    end
  end

endmodule
