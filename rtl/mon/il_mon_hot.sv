module il_mon_hot
  import il_pkg::*;
#(
    parameter  int unsigned ROWS    = FULL_ROWS,
    parameter  int unsigned COLS    = FULL_COLS,
    parameter  int unsigned HALO    = FULL_HALO,
    localparam int unsigned CORE    = ROWS - 2 * HALO,
    localparam int unsigned INDEX_W = 4
) (
    input  logic                                  clk,
    input  logic                                  rst,
    input  logic                                  column_valid,
    input  logic [    WORD_INDEX_W-1:0]           column_group,
    input  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0] column_nonzero,
    input  logic                                  write,
    input  logic [         INDEX_W-1:0]           word,
    input  logic [      APB_DATA_W-1:0]           write_data,
    input  logic [    APB_DATA_W/8-1:0]           strobe,
    output logic [      APB_DATA_W-1:0]           read_data,
    output logic                                  hot_event
);

  localparam int unsigned TOWERS = CORE * CORE;
  localparam int unsigned MAP_WORDS = FULL_CORE * FULL_CORE / APB_DATA_W;
  localparam int unsigned COUNT_W = HOT_WINDOW_W;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned PART_W = $clog2(CORE + 1);
  localparam int unsigned OCCUPANCY_W = $clog2(TOWERS + 1);
  localparam logic [WORD_INDEX_W-1:0] LAST_CORE_GROUP =
      WORD_INDEX_W'((COLS - HALO - 1) / COLUMNS_PER_WORD);
  localparam logic [INDEX_W-1:0] WORD_HOT_CTRL = '0;
  localparam logic [INDEX_W-1:0] WORD_HOT_MAP = INDEX_W'((int'(REG_HOT_MAP_BASE) - int'(REG_HOT_CTRL)) / 4);
  localparam logic [INDEX_W-1:0] WORD_OCCUPANCY = INDEX_W'((int'(REG_OCCUPANCY) - int'(REG_HOT_CTRL)) / 4);
  localparam logic [COUNT_W-1:0] WINDOW_RESET = 16'h1000;
  localparam logic [COUNT_W-1:0] THRESHOLD_RESET = 16'h0800;
  localparam int unsigned THRESHOLD_LSB = 16;

  logic [COUNT_W-1:0] window;
  logic [COUNT_W-1:0] threshold;
  logic [APB_DATA_W-1:0] control_value;
  logic [APB_DATA_W-1:0] control_merged;
  logic control_write;

  logic release_now;
  logic counting;
  logic counting_now;
  logic [COUNT_W-1:0] window_count;
  logic [COUNT_W-1:0] window_next;
  logic window_end;
  logic window_end_now;
  logic update_due;
  logic update;
  logic clear_counts;

  logic [TOWERS-1:0] count_step;
  logic [TOWERS-1:0][COUNT_W-1:0] count;
  logic [TOWERS-1:0] hot_next;
  logic [TOWERS-1:0] hot_map;

  logic [COLUMNS_PER_WORD-1:0][CORE-1:0] column_hot;
  logic [COLUMNS_PER_WORD-1:0] column_in_core;
  logic [COLUMNS_PER_WORD-1:0][PART_W-1:0] part;
  logic [COLUMNS_PER_WORD-1:0][PART_W-1:0] part_q;
  logic part_live;
  logic part_valid;
  logic part_first;
  logic part_last;
  logic [OCCUPANCY_W-1:0] part_sum;
  logic [OCCUPANCY_W-1:0] occupancy_sum;
  logic [OCCUPANCY_W-1:0] occupancy_acc;
  logic occupancy_live;
  logic [OCCUPANCY_W-1:0] occupancy;

  // control register
  assign control_write = write && word == WORD_HOT_CTRL;
  assign control_value = {threshold, window};

  for (genvar lane = 0; lane < APB_DATA_W / 8; lane++) begin : g_lane
    assign control_merged[8*lane+:8] = strobe[lane] ?
        write_data[8*lane+:8] : control_value[8*lane+:8];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      window <= WINDOW_RESET;
      threshold <= THRESHOLD_RESET;
    end else if (control_write) begin
      window <= control_merged[COUNT_W-1:0];
      threshold <= control_merged[THRESHOLD_LSB+:COUNT_W];
    end
  end

  // window of released crossings
  assign release_now = column_valid && column_group == '0;
  assign counting_now = release_now ? window != '0 : counting;
  assign window_next = window_count + COUNT_W'(1);
  assign window_end_now = release_now ? window != '0 && window_next == window : window_end;

  // a write to HOT_CTRL in the cycle of a map update wins and restarts the window
  assign update = update_due && !control_write;
  assign clear_counts = control_write || update;

  always_ff @(posedge clk) begin
    if (rst) begin
      counting <= 1'b0;
      window_count <= '0;
      window_end <= 1'b0;
      update_due <= 1'b0;
    end else if (clear_counts) begin
      counting <= 1'b0;
      window_count <= '0;
      window_end <= 1'b0;
      update_due <= 1'b0;
    end else begin
      update_due <= column_valid && column_group == LAST_CORE_GROUP
          && counting_now && window_end_now;
      if (release_now) begin
        counting   <= window != '0;
        window_end <= window_end_now;
        if (window != '0) begin
          window_count <= window_next;
        end
      end
    end
  end

  // activity counts
  // The counters of a column take their clock from a gate of their own, open
  // only when the column has a nonzero tower to count or the counts clear,
  // so that the gates synthesis inserts for single counters see no clock in
  // the other cycles.
  logic [CORE-1:0] column_clock_enable;
  logic [CORE-1:0] column_clk;

  for (genvar col = 0; col < CORE; col++) begin : g_column
    localparam int unsigned POSITION = (HALO + col) % COLUMNS_PER_WORD;
    localparam logic [WORD_INDEX_W-1:0] GROUP = WORD_INDEX_W'((HALO + col) / COLUMNS_PER_WORD);

    assign column_clock_enable[col] = rst || clear_counts || (column_valid && column_group == GROUP
        && counting_now && column_nonzero[POSITION][HALO+:CORE] != '0);

    il_clock_gate u_column_gate (
        .clk        (clk),
        .enable     (column_clock_enable[col]),
        .test_enable(1'b0),
        .gated_clk  (column_clk[col])
    );
  end

  // The high bytes of a column load together on a carry out of any of its
  // low bytes. A step then clocks eight flip-flops, and the column needs one
  // more clock gate instead of one per tower.
  logic [TOWERS-1:0] carry;
  logic [  CORE-1:0] column_carry;

  always_comb begin
    column_carry = '0;
    for (int tower = 0; tower < TOWERS; tower++) begin
      column_carry[tower%CORE] = column_carry[tower%CORE] | carry[tower];
    end
  end

  for (genvar tower = 0; tower < TOWERS; tower++) begin : g_tower
    localparam int unsigned ROW = HALO + tower / CORE;
    localparam int unsigned COL = HALO + tower % CORE;
    localparam logic [WORD_INDEX_W-1:0] GROUP = WORD_INDEX_W'(COL / COLUMNS_PER_WORD);
    localparam int unsigned POSITION = COL % COLUMNS_PER_WORD;

    assign count_step[tower] = column_valid && column_group == GROUP && counting_now
        && column_nonzero[POSITION][ROW];

    logic [BYTE_W-1:0] count_low;
    logic [COUNT_W-BYTE_W-1:0] count_high;

    assign carry[tower] = count_step[tower] && count_low == '1;

    always_ff @(posedge column_clk[tower%CORE]) begin
      if (rst || clear_counts) begin
        count_low <= '0;
      end else if (count_step[tower]) begin
        count_low <= count_low + BYTE_W'(1);
      end
    end

    always_ff @(posedge column_clk[tower%CORE]) begin
      if (rst || clear_counts) begin
        count_high <= '0;
      end else if (column_carry[tower%CORE]) begin
        count_high <= count_high + (COUNT_W - BYTE_W)'(carry[tower]);
      end
    end

    assign count[tower] = {count_high, count_low};

    assign hot_next[tower] = threshold != '0 && count[tower] >= threshold;
  end

  // map update
  always_ff @(posedge clk) begin
    if (rst) begin
      hot_map <= '0;
    end else if (update) begin
      hot_map <= hot_next;
    end
  end

  assign hot_event = update && (hot_next & ~hot_map) != '0;

  // occupancy, hot towers of the map in force left out
  always_comb begin
    column_hot = '0;
    column_in_core = '0;
    for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
      for (int group = 0; group < PAYLOAD_WORDS; group++) begin
        if (column_group == WORD_INDEX_W'(group)
            && COLUMNS_PER_WORD * group + position >= HALO
            && COLUMNS_PER_WORD * group + position < COLS - HALO) begin
          column_in_core[position] = 1'b1;
          for (int row = 0; row < CORE; row++) begin
            column_hot[position][row] = hot_map[CORE*row+COLUMNS_PER_WORD*group+position-HALO];
          end
        end
      end
    end
  end

  always_comb begin
    for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
      part[position] = '0;
      for (int row = 0; row < CORE; row++) begin
        part[position] = part[position] + PART_W'(column_in_core[position]
            && column_nonzero[position][HALO+row] && !column_hot[position][row]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      part_valid <= 1'b0;
      part_first <= 1'b0;
      part_last  <= 1'b0;
      part_live  <= 1'b0;
    end else begin
      part_valid <= column_valid;
      if (column_valid) begin
        part_first <= column_group == '0;
        part_last  <= column_group == LAST_CORE_GROUP;
        part_live  <= part != '0;
      end
    end
  end

  // column counts load only to store or clear a nonzero count
  always_ff @(posedge clk) begin
    if (rst) begin
      part_q <= '0;
    end else if (column_valid && (part != '0 || part_live)) begin
      part_q <= part;
    end
  end

  always_comb begin
    part_sum = '0;
    for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
      part_sum = part_sum + OCCUPANCY_W'(part_q[position]);
    end
  end

  assign occupancy_sum = (part_first || !occupancy_live ? '0 : occupancy_acc) + part_sum;

  // the running sum loads only with a nonzero beat, occupancy_live says
  // whether it holds a part of the running crossing
  always_ff @(posedge clk) begin
    if (rst) begin
      occupancy_acc <= '0;
    end else if (part_valid && part_live) begin
      occupancy_acc <= occupancy_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      occupancy_live <= 1'b0;
      occupancy <= '0;
    end else if (part_valid) begin
      occupancy_live <= (!part_first && occupancy_live) || part_live;
      if (part_last) begin
        occupancy <= occupancy_sum;
      end
    end
  end

  // register read
  always_comb begin
    read_data = '0;
    if (word == WORD_HOT_CTRL) begin
      read_data = control_value;
    end else if (word == WORD_OCCUPANCY) begin
      read_data = APB_DATA_W'(occupancy);
    end
    for (int map_word = 0; map_word < MAP_WORDS; map_word++) begin
      if (word == WORD_HOT_MAP + INDEX_W'(map_word)) begin
        for (int bit_index = 0; bit_index < APB_DATA_W; bit_index++) begin
          if (APB_DATA_W * map_word + bit_index < TOWERS) begin
            read_data[bit_index] = hot_map[APB_DATA_W*map_word+bit_index];
          end
        end
      end
    end
  end

endmodule
