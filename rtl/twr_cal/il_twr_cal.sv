module il_twr_cal
  import il_pkg::*;
#(
    parameter  int unsigned ROWS  = FULL_ROWS,
    parameter  int unsigned COLS  = FULL_COLS,
    parameter  int unsigned HALO  = FULL_HALO,
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD
) (
    input logic            clk,
    input logic            rst,
          il_cfg_if.unit   cfg,
          il_col_if.sink   column,
          il_twr_if.source tower
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned LINKS_PER_COLUMN = ROWS / TOWERS_PER_WORD;
  localparam int unsigned SUPER_COLS = COLS / 2;
  localparam int unsigned COLUMN_W = $clog2(COLUMNS_PER_WORD * PAYLOAD_WORDS);
  localparam int unsigned GEOM_INDEX_W = $clog2(FULL_GEOM_GROUPS);
  localparam int unsigned LIVE_GROUP = 8;
  localparam int unsigned LIVE_GROUPS = (ROWS + LIVE_GROUP - 1) / LIVE_GROUP;

  // halo and core towers are calibrated alike, HALO is only checked here
  if (2 * HALO >= ROWS || ROWS > FULL_ROWS || COLS > FULL_COLS) begin : g_size_check
    $error("grid of %0d by %0d with halo %0d is not supported", ROWS, COLS, HALO);
  end

  // stage control

  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0] advance;
  tag_t [STAGES-1:0] stage_tag;
  logic [STAGES-1:0][WORD_INDEX_W-1:0] stage_group;
  logic [STAGES-1:0][LINKS-1:0] stage_link_bad;
  logic [STAGES-1:0][LINKS-1:0] stage_link_masked;
  logic outputs_stale;

  assign advance = {stage_valid[STAGES-2:0], column.valid};

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= advance;
    end
  end

  // link status

  logic [LINKS-1:0] link_bad;
  logic [LINKS-1:0] link_masked;

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      link_bad[link] = column.status[link] == LINK_CRC_ERR ||
          column.status[link] == LINK_BCID_ERR || column.status[link] == LINK_DOWN;
      link_masked[link] = column.status[link] == LINK_MASKED;
    end
  end

  // The tag and the link flags change only between crossings, so they load
  // only on a change. They are reset because the enable reads them.
  always_ff @(posedge clk) begin
    if (advance[0]) begin
      stage_group[0] <= column.group;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (advance[stage]) begin
        stage_group[stage] <= stage_group[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_tag <= '0;
      stage_link_bad <= '0;
      stage_link_masked <= '0;
    end else begin
      if (advance[0] && column.tag != stage_tag[0]) begin
        stage_tag[0] <= column.tag;
      end
      if (advance[0] && link_bad != stage_link_bad[0]) begin
        stage_link_bad[0] <= link_bad;
      end
      if (advance[0] && link_masked != stage_link_masked[0]) begin
        stage_link_masked[0] <= link_masked;
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        if (advance[stage] && stage_tag[stage-1] != stage_tag[stage]) begin
          stage_tag[stage] <= stage_tag[stage-1];
        end
        if (advance[stage] && stage_link_bad[stage-1] != stage_link_bad[stage]) begin
          stage_link_bad[stage] <= stage_link_bad[stage-1];
        end
        if (advance[stage] && stage_link_masked[stage-1] != stage_link_masked[stage]) begin
          stage_link_masked[stage] <= stage_link_masked[stage-1];
        end
      end
    end
  end

  // settings of the crossing in each reading stage

  logic scale_epoch;
  logic class_epoch;

  assign scale_epoch = column.tag.epoch;
  assign class_epoch = stage_tag[0].epoch;

  // grid position of the three columns, at the input and in the last stage

  function automatic logic [COLUMN_W-1:0] grid_column(input logic [WORD_INDEX_W-1:0] group,
                                                      input logic [COLUMN_W-1:0] lane);
    return COLUMN_W'(COLUMNS_PER_WORD) * COLUMN_W'(group) + lane;
  endfunction

  logic [COLUMNS_PER_WORD-1:0] in_grid;
  logic [COLUMNS_PER_WORD-1:0] last_in_grid;
  logic [COLUMNS_PER_WORD-1:0][COLUMN_W-2:0] last_super_col;

  always_comb begin
    for (int lane = 0; lane < COLUMNS_PER_WORD; lane++) begin
      logic [COLUMN_W-1:0] last_col;
      last_col = grid_column(stage_group[STAGES-2], COLUMN_W'(lane));
      in_grid[lane] = grid_column(column.group, COLUMN_W'(lane)) < COLUMN_W'(COLS);
      last_in_grid[lane] = last_col < COLUMN_W'(COLS);
      last_super_col[lane] = last_col[COLUMN_W-1:1];
    end
  end

  // class of a tower that is not live
  // It depends on the settings only, so it is found once for all towers, in
  // the last stage and from the bank of the crossing there.
  logic last_epoch;
  logic [CLASS_CODES-1:0] zero_electron_hit;
  logic [CLASS_CODES-1:0] zero_quiet_hit;
  logic zero_below_bound;
  logic zero_electron_any;
  tower_class_t zero_electron_class;
  tower_class_t zero_fallback_class;
  tower_class_t zero_class;

  assign last_epoch = stage_tag[STAGES-2].epoch;

  always_comb begin
    for (int code_index = 0; code_index < CLASS_CODES; code_index++) begin
      zero_electron_hit[code_index] = cfg.bank[last_epoch].class_electron[code_index] &&
          cfg.bank[last_epoch].class_threshold[code_index] == '0;
      zero_quiet_hit[code_index] = !cfg.bank[last_epoch].class_electron[code_index] &&
          cfg.bank[last_epoch].class_threshold[code_index] != '0;
    end
    zero_below_bound = cfg.bank[last_epoch].quiet_bound != '0;
  end

  il_twr_cal_class u_zero_class (
      .electron_hit  (zero_electron_hit),
      .quiet_hit     (zero_quiet_hit),
      .below_bound   (zero_below_bound),
      .electron_any  (zero_electron_any),
      .electron_class(zero_electron_class),
      .fallback_class(zero_fallback_class)
  );

  assign zero_class = zero_electron_any ? zero_electron_class : zero_fallback_class;

  // live flags
  // A group of eight rows loads only when one of its flags is set or was set.

  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0] live;
  logic [STAGES-2:0][COLUMNS_PER_WORD-1:0][ROWS-1:0] live_source;
  logic [STAGES-2:0][COLUMNS_PER_WORD-1:0][ROWS-1:0] stage_live;
  logic [STAGES-2:0][COLUMNS_PER_WORD-1:0][LIVE_GROUPS-1:0] live_load;

  always_comb begin
    live_source[0] = live;
    for (int stage = 1; stage < STAGES - 1; stage++) begin
      live_source[stage] = stage_live[stage-1];
    end

    live_load = '0;
    for (int stage = 0; stage < STAGES - 1; stage++) begin
      for (int lane = 0; lane < COLUMNS_PER_WORD; lane++) begin
        for (int row = 0; row < ROWS; row++) begin
          if (live_source[stage][lane][row] || stage_live[stage][lane][row]) begin
            live_load[stage][lane][row/LIVE_GROUP] = advance[stage];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_live <= '0;
    end else begin
      for (int stage = 0; stage < STAGES - 1; stage++) begin
        for (int lane = 0; lane < COLUMNS_PER_WORD; lane++) begin
          for (int row = 0; row < ROWS; row++) begin
            if (live_load[stage][lane][row/LIVE_GROUP]) begin
              stage_live[stage][lane][row] <= live_source[stage][lane][row];
            end
          end
        end
      end
    end
  end

  // towers

  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0] class_nonzero_next;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0] et_nonzero_next;

  for (genvar lane = 0; lane < COLUMNS_PER_WORD; lane++) begin : g_lane
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam int unsigned LINK = lane * LINKS_PER_COLUMN + row / TOWERS_PER_WORD;
      localparam int unsigned GEOM_BASE = SUPER_COLS * (row / 2);

      logic geom_masked;
      tower_class_t idle_class;

      // bad, masked and out-of-grid towers are never live, and their class is
      // forced in the last stage from the link flags that travel with the beat
      assign live[lane][row] = column.nonzero[lane][row] && in_grid[lane] && !link_bad[LINK]
          && !link_masked[LINK];

      always_comb begin
        geom_masked = last_in_grid[lane] && cfg.bank[last_epoch].geom_mask[
            GEOM_INDEX_W'(GEOM_BASE) + GEOM_INDEX_W'(last_super_col[lane])];
        idle_class = zero_class;
        if (last_in_grid[lane] && stage_link_bad[STAGES-2][LINK]) idle_class = CLASS_HADRONIC;
        if (!last_in_grid[lane] || stage_link_masked[STAGES-2][LINK] || geom_masked) begin
          idle_class = CLASS_QUIET;
        end
      end

      il_twr_cal_tower u_tower (
          .clk               (clk),
          .rst               (rst),
          .advance           (advance),
          .code              (column.code[lane][row]),
          .live              (live[lane][row]),
          .live_1            (stage_live[0][lane][row]),
          .live_2            (stage_live[1][lane][row]),
          .live_3            (stage_live[2][lane][row]),
          .em_factor         (cfg.bank[scale_epoch].em_factor[row]),
          .had_factor        (cfg.bank[scale_epoch].had_factor[row]),
          .band_edge         (cfg.bank[class_epoch].band_edge),
          .ratio_cut         (cfg.bank[class_epoch].ratio_cut),
          .class_threshold   (cfg.bank[class_epoch].class_threshold),
          .class_electron    (cfg.bank[class_epoch].class_electron),
          .quiet_bound       (cfg.bank[class_epoch].quiet_bound),
          .idle_class        (idle_class),
          .geom_masked       (geom_masked),
          .outputs_stale     (outputs_stale),
          .eg_class          (tower.eg_class[lane][row]),
          .eg_et             (tower.eg_et[lane][row]),
          .eg_saturated      (tower.eg_saturated[lane][row]),
          .eg_nonzero        (tower.eg_nonzero[lane][row]),
          .tower_et          (tower.tower_et[lane][row]),
          .tower_saturated   (tower.tower_saturated[lane][row]),
          .tower_nonzero     (tower.tower_nonzero[lane][row]),
          .class_nonzero_next(class_nonzero_next[lane][row]),
          .et_nonzero_next   (et_nonzero_next[lane][row])
      );
    end
  end

  // the outputs load in full once after reset, later only where they change
  always_ff @(posedge clk) begin
    if (rst) begin
      outputs_stale <= 1'b1;
    end else if (advance[STAGES-1]) begin
      outputs_stale <= 1'b0;
    end
  end

  // column flags

  always_ff @(posedge clk) begin
    if (advance[STAGES-1]) begin
      for (int lane = 0; lane < COLUMNS_PER_WORD; lane++) begin
        tower.column_eg_quiet[lane] <= !(|class_nonzero_next[lane]);
        tower.column_et_zero[lane]  <= !(|et_nonzero_next[lane]);
      end
    end
  end

  assign tower.valid = stage_valid[STAGES-1];
  assign tower.tag = stage_tag[STAGES-1];
  assign tower.group = stage_group[STAGES-1];
  assign tower.link_bad = stage_link_bad[STAGES-1];
  assign tower.link_masked = stage_link_masked[STAGES-1];

endmodule
