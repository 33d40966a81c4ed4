module il_esum_chk
  import il_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned HALO = FULL_HALO
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           tower_valid,
    input tag_t                           tower_tag,
    input logic        [WORD_INDEX_W-1:0] tower_group,
    input logic                           sum_valid,
    input tag_t                           sum_tag,
    input logic        [  TOTAL_ET_W-1:0] total_et,
    input logic signed [   MISSING_W-1:0] missing_x,
    input logic signed [   MISSING_W-1:0] missing_y,
    input logic                           saturated
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned CORE = ROWS - 2 * HALO;
  localparam int unsigned FIRST_GROUP = HALO / COLUMNS_PER_WORD;
  localparam int unsigned LAST_GROUP = (HALO + CORE - 1) / COLUMNS_PER_WORD;
  localparam longint TOTAL_MAX = longint'(CORE) * CORE * (2 * ET_SATURATED);
  // one rounded column is at most C * 2048 / 1024, plus one for the rounding
  localparam longint MISSING_MAX = 2 * longint'(CORE) * (longint'(CORE) * (2 * ET_SATURATED) + 1);

  // input order

  logic previous_valid;
  tag_t previous_tag;
  logic [WORD_INDEX_W-1:0] previous_group;
  logic seen_first;

  always_ff @(posedge clk) begin
    if (rst) begin
      previous_valid <= 1'b0;
      seen_first <= 1'b0;
    end else if (tower_valid) begin
      previous_valid <= 1'b1;
      previous_tag   <= tower_tag;
      previous_group <= tower_group;
      if (tower_group == WORD_INDEX_W'(FIRST_GROUP)) seen_first <= 1'b1;
      if (tower_group == WORD_INDEX_W'(LAST_GROUP)) seen_first <= 1'b0;
    end
  end

  input_group_order :
  assert property (@(posedge clk) disable iff (rst)
      tower_valid && previous_valid && tower_group != '0 |->
      tower_group == previous_group + 1'b1 && tower_tag == previous_tag)
  else
    $error(
        "tower group %0d does not follow group %0d of its crossing", tower_group, previous_group
    );

  // one sum beat per complete crossing, a fixed time after its last core group

  logic [LATENCY-1:0] expect_sum;
  tag_t [LATENCY-1:0] expect_tag;
  logic last_core_beat;

  assign last_core_beat = tower_valid && tower_group == WORD_INDEX_W'(LAST_GROUP) &&
      (FIRST_GROUP == LAST_GROUP || seen_first);

  always_ff @(posedge clk) begin
    if (rst) begin
      expect_sum <= '0;
    end else begin
      expect_sum <= {expect_sum[LATENCY-2:0], last_core_beat};
    end
    expect_tag <= {expect_tag[LATENCY-2:0], tower_tag};
  end

  sum_latency :
  assert property (@(posedge clk) disable iff (rst) sum_valid == expect_sum[LATENCY-1])
  else $error("sum beat not %0d cycles after the last core group", LATENCY);

  sum_tag_matches :
  assert property (@(posedge clk) disable iff (rst) sum_valid |-> sum_tag == expect_tag[LATENCY-1])
  else $error("sum beat carries another crossing's tag");

  sum_range :
  assert property (@(posedge clk) disable iff (rst) sum_valid |->
      longint'(total_et) <= TOTAL_MAX && longint'(missing_x) <= MISSING_MAX &&
      longint'(missing_x) >= -MISSING_MAX && longint'(missing_y) <= MISSING_MAX &&
      longint'(missing_y) >= -MISSING_MAX && !$isunknown(
      {total_et, missing_x, missing_y, saturated}
  ))
  else $error("sum out of range or unknown");

endmodule

bind il_esum il_esum_chk #(
    .ROWS(ROWS),
    .HALO(HALO)
) u_esum_chk (
    .clk        (clk),
    .rst        (rst),
    .tower_valid(tower.valid),
    .tower_tag  (tower.tag),
    .tower_group(tower.group),
    .sum_valid  (sum.valid),
    .sum_tag    (sum.tag),
    .total_et   (sum.total_et),
    .missing_x  (sum.missing_x),
    .missing_y  (sum.missing_y),
    .saturated  (sum.saturated)
);
