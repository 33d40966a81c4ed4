module il_eg_find_chk
  import il_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned HALO = FULL_HALO,
    parameter int unsigned PLANES = FULL_PLANES,
    parameter int unsigned LAST_GROUP = 7,
    parameter int unsigned BEAT_DELAY = 6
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
  localparam logic [REGION_INDEX_W-1:0] LAST_COL = REGION_INDEX_W'(REGION_COLS - 1);
  localparam logic [WORD_INDEX_W-1:0] FINAL_GROUP = WORD_INDEX_W'(PAYLOAD_WORDS - 1);

  // quiet and nonzero flags promise zeros, the window relies on them
  logic tower_flags_hold;

  always_comb begin
    tower_flags_hold = 1'b1;
    for (int col = 0; col < COLUMNS_PER_WORD; col++) begin
      for (int row = 0; row < ROWS; row++) begin
        if (tower.column_eg_quiet[col] && tower.eg_class[col][row] != CLASS_QUIET) begin
          tower_flags_hold = 1'b0;
        end
        if (!tower.eg_nonzero[col][row] &&
            (tower.eg_et[col][row] != '0 || tower.eg_saturated[col][row])) begin
          tower_flags_hold = 1'b0;
        end
      end
    end
  end

  // beat contents
  logic beat_exclusive;
  logic beat_disabled_quiet;
  logic beat_codes_hold;
  logic beat_selfcheck;
  logic [FULL_PLANES-1:0] beat_enable;

  assign beat_selfcheck = cfg.bank[region.tag.epoch].selfcheck;
  assign beat_enable = cfg.bank[region.tag.epoch].plane_enable;

  always_comb begin
    beat_exclusive = 1'b1;
    beat_disabled_quiet = 1'b1;
    beat_codes_hold = 1'b1;
    for (int row = 0; row < REGION_ROWS; row++) begin
      logic [PLANES-1:0] flags;
      for (int plane = 0; plane < PLANES; plane++) begin
        flags[plane] = region.plane_flag[plane][row];
        if (flags[plane] && !beat_selfcheck && !beat_enable[plane]) begin
          beat_disabled_quiet = 1'b0;
        end
      end
      if (!$onehot0(flags)) begin
        beat_exclusive = 1'b0;
      end
      if (flags == '0 &&
          region.code[row] != (region.quiet[row] ? REGION_QUIET : REGION_NEITHER)) begin
        beat_codes_hold = 1'b0;
      end
      if ((region.code[row] == REGION_QUIET || region.code[row] == REGION_NEITHER) &&
          (region.cluster_et[row] != '0 || region.saturated[row])) begin
        beat_codes_hold = 1'b0;
      end
    end
  end

  // input stream
  tower_flags :
  assert property (@(posedge clk) disable iff (rst) tower.valid |-> tower_flags_hold)
  else $error("quiet or nonzero flag contradicts the tower data");

  tower_tag_valid :
  assert property (@(posedge clk) disable iff (rst) tower.valid |-> tower.tag.valid)
  else $error("tower group of a crossing without a valid tag");

  tower_groups_consecutive :
  assert property (@(posedge clk) disable iff (rst)
      tower.valid && tower.group != FINAL_GROUP |=>
      tower.valid && tower.group == $past(
      tower.group
  ) + 1'b1 && tower.tag == $past(
      tower.tag
  ))
  else $error("tower groups of a crossing are not consecutive");

  tower_crossing_gap :
  assert property (@(posedge clk) disable iff (rst)
      tower.valid && tower.group == FINAL_GROUP |=> !tower.valid)
  else $error("tower stream starts a crossing right after group 7");

  // region beats
  region_col_range :
  assert property (@(posedge clk) disable iff (rst) region.valid |-> region.region_col <= LAST_COL)
  else $error("region column %0d out of range", region.region_col);

  region_col_order :
  assert property (@(posedge clk) disable iff (rst)
      region.valid && region.region_col != '0 |->
      $past(
      region.valid
  ) && $past(
      region.region_col
  ) + 1'b1 == region.region_col && $past(
      region.tag
  ) == region.tag)
  else $error("region column %0d does not follow its predecessor", region.region_col);

  region_col_count :
  assert property (@(posedge clk) disable iff (rst)
      region.valid && region.region_col != LAST_COL |=>
      region.valid && region.region_col == $past(
      region.region_col
  ) + 1'b1)
  else $error("crossing ended before its last region column");

  region_latency :
  assert property (@(posedge clk) disable iff (rst)
      tower.valid && tower.group == WORD_INDEX_W'(LAST_GROUP) |->
      ##BEAT_DELAY region.valid && region.region_col == LAST_COL)
  else $error("last region column not %0d cycles after group %0d", BEAT_DELAY, LAST_GROUP);

  region_latency_source :
  assert property (@(posedge clk) disable iff (rst)
      region.valid && region.region_col == LAST_COL |->
      $past(
      tower.valid && tower.group == WORD_INDEX_W'(LAST_GROUP), BEAT_DELAY
  ) && $past(
      tower.tag, BEAT_DELAY
  ) == region.tag)
  else $error("last region column without its input group %0d cycles earlier", BEAT_DELAY);

  region_known :
  assert property (@(posedge clk) disable iff (rst) region.valid |-> !$isunknown(
      {
        region.tag,
        region.region_col,
        region.code,
        region.cluster_et,
        region.saturated,
        region.quiet,
        region.plane_flag
      }
  ))
  else $error("region beat has unknown bits");

  // plane rules
  plane_exclusive :
  assert property (@(posedge clk) disable iff (rst)
      region.valid && !beat_selfcheck |-> beat_exclusive)
  else $error("two planes flag one region in column %0d", region.region_col);

  plane_disabled_quiet :
  assert property (@(posedge clk) disable iff (rst) region.valid |-> beat_disabled_quiet)
  else $error("disabled plane flags a region in column %0d", region.region_col);

  region_codes :
  assert property (@(posedge clk) disable iff (rst) region.valid |-> beat_codes_hold)
  else $error("region code, quiet flag and cluster ET disagree in column %0d", region.region_col);

endmodule

bind il_eg_find il_eg_find_chk #(
    .ROWS      (ROWS),
    .COLS      (COLS),
    .HALO      (HALO),
    .PLANES    (PLANES),
    .LAST_GROUP(LAST_GROUP),
    .BEAT_DELAY(BEAT_DELAY)
) u_eg_find_chk (
    .clk   (clk),
    .rst   (rst),
    .cfg   (cfg),
    .tower (tower),
    .region(region)
);
