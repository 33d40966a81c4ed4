module il_jet_find_chk
  import il_pkg::*;
#(
    parameter int unsigned JET_ROWS = 8,
    parameter int unsigned JET_COLS = 8,
    parameter int unsigned FIRST_BEAT_DELAY = 5,
    parameter int unsigned PILEUP_DELAY = 6,
    parameter int unsigned PILEUP_GROUP = 7,
    parameter int unsigned SUPER_TOWERS = 144
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic                                     tower_valid,
    input logic [WORD_INDEX_W-1:0]                  tower_group,
    input tag_t                                     tower_tag,
    input logic                                     jet_valid,
    input logic [ JET_INDEX_W-1:0]                  jet_col,
    input tag_t                                     jet_tag,
    input logic [    JET_ROWS-1:0]                  is_jet,
    input logic [    JET_ROWS-1:0][WINDOW_ET_W-1:0] jet_et,
    input logic [    JET_ROWS-1:0]                  jet_saturated,
    input logic [    JET_ROWS-1:0]                  jet_excluded,
    input logic                                     pileup_valid,
    input tag_t                                     pileup_tag,
    input pileup_t                                  pileup_estimate,
    input logic [               1:0]                pileup_enable,
    input logic [               1:0][QUIET_COUNT_W-1:0] pileup_min_count,
    input logic [               1:0][PILEUP_W-1:0]  pileup_fallback
);

  // group 0 is presented at t(N) + 24 and the last jet column is due by t(N) + 40
  localparam int unsigned LAST_BEAT_BUDGET = 16;

  if (FIRST_BEAT_DELAY < 2 || FIRST_BEAT_DELAY + JET_COLS - 1 > LAST_BEAT_BUDGET) begin : g_budget
    $error(
        "last jet column %0d cycles after group 0, budget %0d",
        FIRST_BEAT_DELAY + JET_COLS - 1,
        LAST_BEAT_BUDGET
    );
  end

  // group g is presented at t(N) + 24 + g and the estimate is due by t(N) + 37
  localparam int unsigned PILEUP_BUDGET = 13 - PILEUP_GROUP;

  if (PILEUP_DELAY < 2 || PILEUP_DELAY > PILEUP_BUDGET) begin : g_pileup_budget
    $error("estimate %0d cycles after group %0d, budget %0d", PILEUP_DELAY, PILEUP_GROUP,
           PILEUP_BUDGET);
  end

  // group 0 beats in flight
  logic [FIRST_BEAT_DELAY-1:0] started;
  tag_t                        started_tag[FIRST_BEAT_DELAY];

  always_ff @(posedge clk) begin
    if (rst) begin
      started <= '0;
    end else begin
      started <= {started[FIRST_BEAT_DELAY-2:0], tower_valid && tower_group == '0};
    end
  end

  always_ff @(posedge clk) begin
    started_tag[0] <= tower_tag;
    for (int unsigned stage = 1; stage < FIRST_BEAT_DELAY; stage++) begin
      started_tag[stage] <= started_tag[stage-1];
    end
  end

  // output data is not reset, so a window still valid when reset came may load it once more
  logic last_rst;

  always_ff @(posedge clk) begin
    last_rst <= rst;
  end

  // previous beat
  logic                   last_valid;
  logic [JET_INDEX_W-1:0] last_col;
  tag_t                   last_tag;
  logic [   JET_ROWS-1:0] last_is_jet;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= jet_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (jet_valid) begin
      last_col <= jet_col;
      last_tag <= jet_tag;
      last_is_jet <= is_jet;
    end
  end

  // input order
  logic                    last_tower_valid;
  logic [WORD_INDEX_W-1:0] last_tower_group;
  tag_t                    last_tower_tag;
  logic                    tower_follows;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_tower_valid <= 1'b0;
    end else begin
      last_tower_valid <= tower_valid;
    end
    last_tower_group <= tower_group;
    last_tower_tag   <= tower_tag;
  end

  assign tower_follows = last_tower_valid && tower_group == last_tower_group + 1'b1 &&
      tower_tag == last_tower_tag;

  groups_in_order :
  assert property (@(posedge clk) disable iff (rst)
      tower_valid && tower_group != '0 |-> tower_follows)
  else $error("tower group %0d does not follow the previous group of its crossing", tower_group);

  // fixed latency
  first_beat_on_time :
  assert property (@(posedge clk) disable iff (rst)
      started[FIRST_BEAT_DELAY-1] |-> jet_valid && jet_col == '0 &&
      jet_tag == started_tag[FIRST_BEAT_DELAY-1])
  else $error("jet column 0 missing %0d cycles after group 0", FIRST_BEAT_DELAY);

  no_early_beat :
  assert property (@(posedge clk) disable iff (rst)
      jet_valid && jet_col == '0 |-> started[FIRST_BEAT_DELAY-1])
  else $error("jet column 0 without group 0 %0d cycles before", FIRST_BEAT_DELAY);

  // beat order and count
  column_in_range :
  assert property (@(posedge clk) disable iff (rst) jet_valid |-> jet_col < JET_INDEX_W'(JET_COLS))
  else $error("jet column %0d out of range", jet_col);

  column_follows :
  assert property (@(posedge clk) disable iff (rst)
      jet_valid && jet_col != '0 |-> last_valid && jet_col == last_col + 1'b1 && jet_tag == last_tag)
  else $error("jet column %0d does not follow column %0d of its crossing", jet_col, last_col);

  columns_complete :
  assert property (@(posedge clk) disable iff (rst)
      last_valid && last_col != JET_INDEX_W'(JET_COLS - 1) |-> jet_valid)
  else $error("jet beats stop after column %0d", last_col);

  // at most one jet among neighbours, whatever their sums
  logic [JET_ROWS-1:0] jet_above;
  logic [JET_ROWS-1:0] jet_beside;

  always_comb begin
    jet_above  = '0;
    jet_beside = last_is_jet;
    for (int unsigned row = 1; row < JET_ROWS; row++) begin
      jet_above[row] = is_jet[row-1];
      jet_beside[row] |= last_is_jet[row-1];
      jet_beside[row-1] |= last_is_jet[row];
    end
  end

  no_jet_below_jet :
  assert property (@(posedge clk) disable iff (rst) jet_valid |-> (is_jet & jet_above) == '0)
  else $error("vertically adjacent jets in column %0d: %b", jet_col, is_jet);

  no_jet_beside_jet :
  assert property (@(posedge clk) disable iff (rst)
      jet_valid && jet_col != '0 |-> (is_jet & jet_beside) == '0)
  else $error("jets in columns %0d and %0d are neighbours", last_col, jet_col);

  // known values
  valid_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(jet_valid))
  else $error("jet valid unknown");

  logic beat_unknown;
  assign beat_unknown = $isunknown({jet_col, jet_tag, is_jet});

  beat_known :
  assert property (@(posedge clk) disable iff (rst) jet_valid |-> !beat_unknown)
  else $error("jet beat has unknown bits");

  for (genvar row = 0; row < JET_ROWS; row++) begin : g_row
    logic jet_unknown;
    assign jet_unknown = $isunknown({jet_et[row], jet_saturated[row]});

    jet_known :
    assert property (@(posedge clk) disable iff (rst) jet_valid && is_jet[row] |-> !jet_unknown)
    else $error("jet in row %0d has unknown ET or saturation", row);

    // a row loads its ET and saturation on a jet only, and holds them otherwise
    logic jet_load;
    logic [WINDOW_ET_W+1:0] jet_data;
    logic [WINDOW_ET_W+1:0] last_jet_data;

    assign jet_load = jet_valid && is_jet[row];
    assign jet_data = {jet_et[row], jet_saturated[row], jet_excluded[row]};

    always_ff @(posedge clk) begin
      last_jet_data <= jet_data;
    end

    jet_hold :
    assert property (@(posedge clk) disable iff (rst)
        !jet_load && !last_rst |-> jet_data == last_jet_data)
    else $error("ET, saturation or excluded flag of row %0d changed without a jet", row);

    excluded_only_enabled :
    assert property (@(posedge clk) disable iff (rst)
        jet_load && jet_excluded[row] |-> pileup_enable[jet_tag.epoch])
    else $error("jet in row %0d excluded with subtraction disabled", row);
  end

  // final beats in flight
  logic [PILEUP_DELAY-1:0] finished;
  tag_t                    finished_tag[PILEUP_DELAY];

  always_ff @(posedge clk) begin
    if (rst) begin
      finished <= '0;
    end else begin
      finished <= {finished[PILEUP_DELAY-2:0], tower_valid && tower_group == WORD_INDEX_W'(PILEUP_GROUP)};
    end
  end

  always_ff @(posedge clk) begin
    finished_tag[0] <= tower_tag;
    for (int unsigned stage = 1; stage < PILEUP_DELAY; stage++) begin
      finished_tag[stage] <= finished_tag[stage-1];
    end
  end

  // one estimate per crossing, at a fixed cycle, with the tag of its tower and jet beats
  pileup_on_time :
  assert property (@(posedge clk) disable iff (rst)
      finished[PILEUP_DELAY-1] |-> pileup_valid && pileup_tag == finished_tag[PILEUP_DELAY-1])
  else $error("estimate missing %0d cycles after group %0d", PILEUP_DELAY, PILEUP_GROUP);

  no_stray_pileup :
  assert property (@(posedge clk) disable iff (rst) pileup_valid |-> finished[PILEUP_DELAY-1])
  else $error("estimate without group %0d %0d cycles before", PILEUP_GROUP, PILEUP_DELAY);

  pileup_zero_disabled :
  assert property (@(posedge clk) disable iff (rst)
      pileup_valid && !pileup_enable[pileup_tag.epoch] |-> pileup_estimate == '0)
  else $error("estimate %h with subtraction disabled", pileup_estimate);

  count_in_range :
  assert property (@(posedge clk) disable iff (rst)
      pileup_valid |-> pileup_estimate.quiet_count <= QUIET_COUNT_W'(SUPER_TOWERS))
  else $error("quiet count %0d above %0d super-towers", pileup_estimate.quiet_count, SUPER_TOWERS);

  // a minimum count of 0 acts as 1
  logic [QUIET_COUNT_W-1:0] min_count;
  logic                     below_min;

  assign min_count = pileup_min_count[pileup_tag.epoch];
  assign below_min = pileup_estimate.quiet_count == '0 || pileup_estimate.quiet_count < min_count;

  fallback_rule :
  assert property (@(posedge clk) disable iff (rst)
      pileup_valid && pileup_enable[pileup_tag.epoch] |-> pileup_estimate.fallback == below_min &&
      (!below_min || pileup_estimate.pileup == pileup_fallback[pileup_tag.epoch]))
  else $error("fallback %b with %0d quiet super-towers", pileup_estimate.fallback,
              pileup_estimate.quiet_count);

  pileup_valid_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(pileup_valid))
  else $error("estimate valid unknown");

  pileup_known :
  assert property (@(posedge clk) disable iff (rst)
      pileup_valid |-> !$isunknown({pileup_tag, pileup_estimate}))
  else $error("estimate has unknown bits");

endmodule

bind il_jet_find il_jet_find_chk #(
    .JET_ROWS        (JET_ROWS),
    .JET_COLS        (JET_COLS),
    .FIRST_BEAT_DELAY(FIRST_BEAT_DELAY),
    .PILEUP_DELAY    (PILEUP_DELAY),
    .PILEUP_GROUP    (PILEUP_GROUP),
    .SUPER_TOWERS    (ROWS * COLS / 4)
) u_jet_find_chk (
    .clk          (clk),
    .rst          (rst),
    .tower_valid  (tower.valid),
    .tower_group  (tower.group),
    .tower_tag    (tower.tag),
    .jet_valid    (jet.valid),
    .jet_col      (jet.jet_col),
    .jet_tag      (jet.tag),
    .is_jet       (jet.is_jet),
    .jet_et       (jet.et),
    .jet_saturated(jet.saturated),
    .jet_excluded (jet.excluded),
    .pileup_valid (pileup.valid),
    .pileup_tag   (pileup.tag),
    .pileup_estimate(pileup.estimate),
    .pileup_enable({cfg.bank[1].pileup_enable, cfg.bank[0].pileup_enable}),
    .pileup_min_count({cfg.bank[1].pileup_min_count, cfg.bank[0].pileup_min_count}),
    .pileup_fallback({cfg.bank[1].pileup_fallback, cfg.bank[0].pileup_fallback})
);
