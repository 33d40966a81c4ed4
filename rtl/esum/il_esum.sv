module il_esum
  import il_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned HALO = FULL_HALO
) (
    input logic            clk,
    input logic            rst,
          il_cfg_if.unit   cfg,
          il_twr_if.sink   tower,
          il_sum_if.source sum
);

  localparam int unsigned LANES = COLUMNS_PER_WORD;
  localparam int unsigned CORE = ROWS - 2 * HALO;
  localparam int unsigned PART_ROWS = 4;
  localparam int unsigned PARTS = (CORE + PART_ROWS - 1) / PART_ROWS;
  localparam int unsigned CORE_INDEX_W = $clog2(FULL_CORE);
  localparam int unsigned FIRST_GROUP = HALO / COLUMNS_PER_WORD;
  localparam int unsigned LAST_GROUP = (HALO + CORE - 1) / COLUMNS_PER_WORD;

  if (HALO + CORE > COLS) begin : g_core_check
    $error("core columns %0d to %0d lie outside the %0d grid columns", HALO, HALO + CORE - 1, COLS);
  end

  // core columns of a beat

  function automatic logic [LANES-1:0] core_lanes(input logic [WORD_INDEX_W-1:0] group);
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned grid_col;
      grid_col = COLUMNS_PER_WORD * int'(group) + lane;
      core_lanes[lane] = grid_col >= HALO && grid_col < HALO + CORE;
    end
  endfunction

  function automatic logic [CORE_INDEX_W-1:0] core_index(input logic [WORD_INDEX_W-1:0] group,
                                                         input int lane);
    return CORE_INDEX_W'(COLUMNS_PER_WORD * int'(group) + lane - int'(HALO));
  endfunction

  function automatic logic [PAYLOAD_WORDS-1:0] core_group_set();
    for (int group = 0; group < PAYLOAD_WORDS; group++) begin
      core_group_set[group] = group >= int'(FIRST_GROUP) && group <= int'(LAST_GROUP);
    end
  endfunction

  function automatic logic [LANES-1:0] core_lane_set();
    core_lane_set = '0;
    for (int group = 0; group < PAYLOAD_WORDS; group++) begin
      core_lane_set = core_lane_set | core_lanes(WORD_INDEX_W'(group));
    end
  endfunction

  function automatic int unsigned beat_lane_count();
    beat_lane_count = 0;
    for (int group = 0; group < PAYLOAD_WORDS; group++) begin
      if ($countones(core_lanes(WORD_INDEX_W'(group))) > beat_lane_count) begin
        beat_lane_count = $countones(core_lanes(WORD_INDEX_W'(group)));
      end
    end
  endfunction

  // bits needed by a sum of that many tower ETs
  function automatic int unsigned sum_width(input int unsigned towers);
    return $clog2(longint'(towers) * (2 ** TOWER_ET_W - 1) + 1);
  endfunction

  localparam logic [PAYLOAD_WORDS-1:0] CORE_GROUPS = core_group_set();
  localparam logic [LANES-1:0] CORE_LANES = core_lane_set();
  localparam int unsigned BEAT_LANES = beat_lane_count();

  // sum widths
  localparam int unsigned PART_W = sum_width(PART_ROWS < CORE ? PART_ROWS : CORE);
  localparam int unsigned COLUMN_W = sum_width(CORE);
  localparam int unsigned LANE_TOTAL_W = sum_width(BEAT_LANES * CORE);
  localparam int unsigned PRODUCT_W = COLUMN_W + 1 + TRIG_W;
  localparam int unsigned ROUNDED_W = PRODUCT_W - ROUND_SHIFT;

  if (COLUMN_W > COLUMN_SUM_W) begin : g_column_check
    $error("column sums of %0d rows need %0d bits, more than %0d", CORE, COLUMN_W, COLUMN_SUM_W);
  end

  // stage 1: threshold and first adder level

  logic [LANES-1:0][PARTS-1:0][PART_W-1:0] part_in;
  logic [LANES-1:0] saturated_in;
  logic [LANES-1:0] live_in;
  logic [TOWER_ET_W-1:0] threshold;

  assign threshold = cfg.bank[tower.tag.epoch].sum_threshold;

  // CORE_LANES repeats what core_lanes() gives for every group, as a constant,
  // so that synthesis drops the flags of a lane without core columns
  always_comb begin
    live_in = core_lanes(tower.group) & CORE_LANES & ~tower.column_et_zero;
    for (int lane = 0; lane < LANES; lane++) begin
      saturated_in[lane] = 1'b0;
      for (int part = 0; part < PARTS; part++) begin
        part_in[lane][part] = '0;
        for (int offset = 0; offset < PART_ROWS; offset++) begin
          if (part * PART_ROWS + offset < CORE) begin
            int unsigned row;
            logic contributes;
            row = HALO + part * PART_ROWS + offset;
            contributes = tower.tower_nonzero[lane][row] && tower.tower_et[lane][row] >= threshold;
            if (contributes) begin
              part_in[lane][part] = part_in[lane][part] + PART_W'(tower.tower_et[lane][row]);
              saturated_in[lane]  = saturated_in[lane] | tower.tower_saturated[lane][row];
            end
          end
        end
      end
    end
  end

  logic valid_1;
  tag_t tag_1;
  logic [WORD_INDEX_W-1:0] group_1;
  logic [LANES-1:0] live_1;
  logic [LANES-1:0] saturated_1;
  logic [LANES-1:0][PARTS-1:0][PART_W-1:0] part_1;

  always_ff @(posedge clk) begin
    if (tower.valid) begin
      tag_1 <= tower.tag;
      group_1 <= tower.group;
      live_1 <= live_in;
      saturated_1 <= saturated_in & live_in;
    end
  end

  // stage 2: column sums

  logic [LANES-1:0][COLUMN_W-1:0] column_sum;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      column_sum[lane] = '0;
      for (int part = 0; part < PARTS; part++) begin
        column_sum[lane] = column_sum[lane] + COLUMN_W'(part_1[lane][part]);
      end
    end
  end

  logic valid_2;
  tag_t tag_2;
  logic [WORD_INDEX_W-1:0] group_2;
  logic [LANES-1:0] live_2;
  logic [LANES-1:0] saturated_2;
  logic [LANES-1:0][COLUMN_W-1:0] column_sum_2;

  always_ff @(posedge clk) begin
    if (valid_1) begin
      tag_2 <= tag_1;
      group_2 <= group_1;
      live_2 <= live_1;
      saturated_2 <= saturated_1;
    end
  end

  // stage 3: cos and sin products on the column sums

  logic [LANES-1:0][COLUMN_W-1:0] column_seen;
  logic [LANE_TOTAL_W-1:0] lane_total;

  always_comb begin
    lane_total = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      column_seen[lane] = live_2[lane] ? column_sum_2[lane] : '0;
      lane_total = lane_total + LANE_TOTAL_W'(column_seen[lane]);
    end
  end

  logic valid_3;
  tag_t tag_3;
  logic [WORD_INDEX_W-1:0] group_3;
  logic [LANES-1:0] live_3;
  logic saturated_3;
  logic [LANE_TOTAL_W-1:0] lane_total_3;
  logic signed [LANES-1:0][PRODUCT_W-1:0] product_x_3;
  logic signed [LANES-1:0][PRODUCT_W-1:0] product_y_3;

  always_ff @(posedge clk) begin
    if (valid_2) begin
      tag_3 <= tag_2;
      group_3 <= group_2;
      live_3 <= live_2;
      saturated_3 <= |saturated_2;
    end
    if (rst) begin
      lane_total_3 <= '0;
    end else if (valid_2 && |live_2) begin
      lane_total_3 <= lane_total;
    end
  end

  // lane registers

  // A lane that never carries a core column at this geometry has no
  // registers, because they would never be clocked (lane 1 at 6 by 6).
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    if (CORE_LANES[lane]) begin : g_core
      logic [TRIG_W-1:0] cos_factor_2;
      logic [TRIG_W-1:0] sin_factor_2;

      always_ff @(posedge clk) begin
        if (tower.valid && live_in[lane]) part_1[lane] <= part_in[lane];
      end

      // The factors load with their column sum, so both multiplier operands
      // hold still through quiet columns. Data read behind a live flag or the
      // first beat is reset, so no start-up X reaches the adders.
      always_ff @(posedge clk) begin
        if (rst) begin
          column_sum_2[lane] <= '0;
          cos_factor_2 <= '0;
          sin_factor_2 <= '0;
        end else if (valid_1 && live_1[lane]) begin
          column_sum_2[lane] <= column_sum[lane];
          cos_factor_2 <= cfg.bank[tag_1.epoch].cos_factor[core_index(group_1, lane)];
          sin_factor_2 <= cfg.bank[tag_1.epoch].sin_factor[core_index(group_1, lane)];
        end
      end

      always_ff @(posedge clk) begin
        if (rst) begin
          product_x_3[lane] <= '0;
          product_y_3[lane] <= '0;
        end else if (valid_2 && live_2[lane]) begin
          product_x_3[lane] <= $signed({1'b0, column_sum_2[lane]}) * $signed(cos_factor_2);
          product_y_3[lane] <= $signed({1'b0, column_sum_2[lane]}) * $signed(sin_factor_2);
        end
      end
    end else begin : g_outside
      assign part_1[lane] = '0;
      assign column_sum_2[lane] = '0;
      assign product_x_3[lane] = '0;
      assign product_y_3[lane] = '0;
    end
  end

  // stage 4: rounding and accumulation over the crossing

  // (p + 512) >>> 10 equals (p >>> 10) + p[9], so the rounding bits of the
  // three columns enter the accumulating adder as carry inputs
  function automatic logic signed [MISSING_W-1:0] rounded(
      input logic signed [PRODUCT_W-1:0] product);
    logic signed [ROUNDED_W-1:0] whole;
    whole = product[PRODUCT_W-1:ROUND_SHIFT];
    return MISSING_W'(whole) + MISSING_W'(product[ROUND_SHIFT-1]);
  endfunction

  logic first_beat;
  logic last_beat;
  logic core_beat;
  logic collecting;
  logic emit;
  logic [TOTAL_ET_W-1:0] total_acc;
  logic signed [MISSING_W-1:0] missing_x_acc;
  logic signed [MISSING_W-1:0] missing_y_acc;
  logic saturated_acc;
  logic sums_live;
  logic [TOTAL_ET_W-1:0] total_next;
  logic signed [MISSING_W-1:0] missing_x_next;
  logic signed [MISSING_W-1:0] missing_y_next;
  logic saturated_next;

  always_comb begin
    first_beat = group_3 == WORD_INDEX_W'(FIRST_GROUP);
    last_beat = group_3 == WORD_INDEX_W'(LAST_GROUP);
    core_beat = CORE_GROUPS[group_3];

    total_next = first_beat || !sums_live ? '0 : total_acc;
    missing_x_next = first_beat || !sums_live ? '0 : missing_x_acc;
    missing_y_next = first_beat || !sums_live ? '0 : missing_y_acc;
    saturated_next = (!first_beat && saturated_acc) || saturated_3;
    if (|live_3) total_next = total_next + TOTAL_ET_W'(lane_total_3);
    for (int lane = 0; lane < LANES; lane++) begin
      if (live_3[lane]) begin
        missing_x_next = missing_x_next + rounded(product_x_3[lane]);
        missing_y_next = missing_y_next + rounded(product_y_3[lane]);
      end
    end

    emit = valid_3 && last_beat && (first_beat || collecting);
  end

  // the sums load only with a live column, and sums_live says whether they
  // hold a part of the running crossing
  always_ff @(posedge clk) begin
    if (rst) begin
      total_acc <= '0;
      missing_x_acc <= '0;
      missing_y_acc <= '0;
    end else if (valid_3 && core_beat && |live_3) begin
      total_acc <= total_next;
      missing_x_acc <= missing_x_next;
      missing_y_acc <= missing_y_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sums_live <= 1'b0;
      saturated_acc <= 1'b0;
    end else if (valid_3 && core_beat) begin
      sums_live <= (!first_beat && sums_live) || |live_3;
      saturated_acc <= saturated_next;
    end
  end

  // a crossing is summed only when its first core beat was seen, so a crossing
  // cut by reset never emits a partial sum
  always_ff @(posedge clk) begin
    if (rst) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      collecting <= 1'b0;
      sum.valid <= 1'b0;
    end else begin
      valid_1 <= tower.valid;
      valid_2 <= valid_1;
      valid_3 <= valid_2;
      if (valid_3 && first_beat) collecting <= 1'b1;
      if (valid_3 && last_beat) collecting <= 1'b0;
      sum.valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      sum.tag <= tag_3;
      sum.total_et <= total_next;
      sum.missing_x <= missing_x_next;
      sum.missing_y <= missing_y_next;
      sum.saturated <= saturated_next;
    end
  end

endmodule
