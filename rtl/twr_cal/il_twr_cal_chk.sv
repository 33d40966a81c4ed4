module il_twr_cal_chk
  import il_pkg::*;
#(
    parameter int unsigned ROWS  = FULL_ROWS,
    parameter int unsigned COLS  = FULL_COLS,
    parameter int unsigned LINKS = FULL_LINKS
) (
    input logic                                                          clk,
    input logic                                                          rst,
    input logic                                                          column_valid,
    input tag_t                                                          column_tag,
    input logic         [    WORD_INDEX_W-1:0]                           column_group,
    input link_status_e [           LINKS-1:0]                           column_status,
    input logic                                                          tower_valid,
    input tag_t                                                          tower_tag,
    input logic         [    WORD_INDEX_W-1:0]                           tower_group,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0][   CLASS_W-1:0] eg_class,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0][      ET_W-1:0] eg_et,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0]                 eg_saturated,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0]                 eg_nonzero,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0][TOWER_ET_W-1:0] tower_et,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0]                 tower_saturated,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0]                 tower_nonzero,
    input logic         [COLUMNS_PER_WORD-1:0]                           column_eg_quiet,
    input logic         [COLUMNS_PER_WORD-1:0]                           column_et_zero,
    input logic         [           LINKS-1:0]                           link_bad,
    input logic         [           LINKS-1:0]                           link_masked
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned LINKS_PER_COLUMN = ROWS / TOWERS_PER_WORD;
  localparam logic [TOWER_ET_W-1:0] TOWER_ET_MAX = TOWER_ET_W'(2 * ET_SATURATED);

  // expected beats, LATENCY cycles behind the input

  logic [LATENCY-1:0] expect_valid;
  tag_t [LATENCY-1:0] expect_tag;
  logic [LATENCY-1:0][WORD_INDEX_W-1:0] expect_group;
  logic [LATENCY-1:0][LINKS-1:0] expect_bad;
  logic [LATENCY-1:0][LINKS-1:0] expect_masked;
  logic [LINKS-1:0] status_bad;
  logic [LINKS-1:0] status_masked;
  logic [LINKS-1:0] status_known;

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      status_bad[link] = column_status[link] inside {LINK_CRC_ERR, LINK_BCID_ERR, LINK_DOWN};
      status_masked[link] = column_status[link] == LINK_MASKED;
      status_known[link] = column_status[link] inside {LINK_GOOD, LINK_CRC_ERR, LINK_BCID_ERR,
          LINK_DOWN, LINK_MASKED};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[LATENCY-2:0], column_valid};
    end
    expect_tag   <= {expect_tag[LATENCY-2:0], column_tag};
    expect_group <= {expect_group[LATENCY-2:0], column_group};
    expect_bad   <= {expect_bad[LATENCY-2:0], status_bad};
    expect_masked <= {expect_masked[LATENCY-2:0], status_masked};
  end

  fixed_latency :
  assert property (@(posedge clk) disable iff (rst) tower_valid == expect_valid[LATENCY-1])
  else $error("tower beat not %0d cycles after its column beat", LATENCY);

  beat_follows_input :
  assert property (@(posedge clk) disable iff (rst) tower_valid |->
      tower_tag == expect_tag[LATENCY-1] && tower_group == expect_group[LATENCY-1] &&
      link_bad == expect_bad[LATENCY-1] && link_masked == expect_masked[LATENCY-1])
  else $error("tower beat tag, group or link flags differ from the column beat");

  // input order

  logic previous_valid;
  tag_t previous_tag;
  logic [WORD_INDEX_W-1:0] previous_group;

  always_ff @(posedge clk) begin
    if (rst) begin
      previous_valid <= 1'b0;
    end else if (column_valid) begin
      previous_valid <= 1'b1;
      previous_tag   <= column_tag;
      previous_group <= column_group;
    end
  end

  input_tagged :
  assert property (@(posedge clk) disable iff (rst) column_valid |-> column_tag.valid)
  else $error("column beat of a crossing without a valid tag");

  input_group_order :
  assert property (@(posedge clk) disable iff (rst)
      column_valid && previous_valid && column_group != '0 |->
      column_group == previous_group + 1'b1 && column_tag == previous_tag)
  else
    $error(
        "column group %0d does not follow group %0d of its crossing", column_group, previous_group
    );

  status_legal :
  assert property (@(posedge clk) disable iff (rst) column_valid |-> !$isunknown(
      column_status
  ) && &status_known)
  else $error("illegal link status on a column beat");

  // output invariants

  for (genvar lane = 0; lane < COLUMNS_PER_WORD; lane++) begin : g_lane
    logic [ROWS-1:0] class_set;

    for (genvar row = 0; row < ROWS; row++) begin : g_class
      assign class_set[row] = eg_class[lane][row] != CLASS_QUIET;
    end

    column_quiet_flag :
    assert property (@(posedge clk) disable iff (rst) tower_valid |->
        column_eg_quiet[lane] == !(|class_set))
    else $error("column_eg_quiet of lane %0d disagrees with its towers", lane);

    column_zero_flag :
    assert property (@(posedge clk) disable iff (rst) tower_valid |->
        column_et_zero[lane] == !(|tower_nonzero[lane]))
    else $error("column_et_zero of lane %0d disagrees with its towers", lane);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam int unsigned LINK = lane * LINKS_PER_COLUMN + row / TOWERS_PER_WORD;

      eg_et_flag :
      assert property (@(posedge clk) disable iff (rst) tower_valid |->
          eg_nonzero[lane][row] == (eg_et[lane][row] != '0))
      else $error("eg_nonzero disagrees with the e/gamma ET at lane %0d row %0d", lane, row);

      et_flag :
      assert property (@(posedge clk) disable iff (rst) tower_valid |->
          tower_nonzero[lane][row] == (tower_et[lane][row] != '0))
      else $error("tower_nonzero disagrees with the tower ET at lane %0d row %0d", lane, row);

      et_range :
      assert property (@(posedge clk) disable iff (rst) tower_valid |->
          TOWER_ET_W'(eg_et[lane][row]) <= tower_et[lane][row] &&
          tower_et[lane][row] <= TOWER_ET_MAX)
      else $error("ET out of range at lane %0d row %0d", lane, row);

      saturation_value :
      assert property (@(posedge clk) disable iff (rst) tower_valid |->
          (!eg_saturated[lane][row] || eg_et[lane][row] == ET_SATURATED) &&
          (!tower_saturated[lane][row] || tower_et[lane][row] >= TOWER_ET_W'(ET_SATURATED)))
      else $error("saturation flag without a saturated ET at lane %0d row %0d", lane, row);

      bad_link_tower :
      assert property (@(posedge clk) disable iff (rst) tower_valid && link_bad[LINK] |->
          tower_et[lane][row] == '0 && eg_et[lane][row] == '0 && !tower_saturated[lane][row] &&
          !eg_saturated[lane][row] && eg_class[lane][row] inside {CLASS_QUIET, CLASS_HADRONIC})
      else $error("tower of bad link %0d carries energy or a class other than 0 or 7", LINK);

      outside_grid :
      assert property (@(posedge clk) disable iff (rst)
          tower_valid && COLUMNS_PER_WORD * tower_group + lane >= COLS |->
          tower_et[lane][row] == '0 && eg_et[lane][row] == '0 && eg_class[lane][row] == CLASS_QUIET &&
          !tower_saturated[lane][row] && !eg_saturated[lane][row])
      else $error("tower outside the grid is not zero at lane %0d row %0d", lane, row);
    end
  end

endmodule

bind il_twr_cal il_twr_cal_chk #(
    .ROWS (ROWS),
    .COLS (COLS),
    .LINKS(LINKS)
) u_twr_cal_chk (
    .clk            (clk),
    .rst            (rst),
    .column_valid   (column.valid),
    .column_tag     (column.tag),
    .column_group   (column.group),
    .column_status  (column.status),
    .tower_valid    (tower.valid),
    .tower_tag      (tower.tag),
    .tower_group    (tower.group),
    .eg_class       (tower.eg_class),
    .eg_et          (tower.eg_et),
    .eg_saturated   (tower.eg_saturated),
    .eg_nonzero     (tower.eg_nonzero),
    .tower_et       (tower.tower_et),
    .tower_saturated(tower.tower_saturated),
    .tower_nonzero  (tower.tower_nonzero),
    .column_eg_quiet(tower.column_eg_quiet),
    .column_et_zero (tower.column_et_zero),
    .link_bad       (tower.link_bad),
    .link_masked    (tower.link_masked)
);
