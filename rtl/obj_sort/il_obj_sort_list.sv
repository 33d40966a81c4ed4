module il_obj_sort_list
  import il_pkg::*;
#(
    parameter int unsigned WIDTH = 25,
    parameter int unsigned KEY_W = 21,
    parameter int unsigned GROUP = 8,
    parameter int unsigned KEEP  = EG_OBJECTS,
    parameter int unsigned BEATS = 8
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic                              in_valid,
    input  tag_t                              in_tag,
    input  logic [JET_INDEX_W-1:0]            in_column,
    input  logic [      GROUP-1:0][WIDTH-1:0] in_entries,
    input  logic                              out_take,
    output logic                              out_valid,
    output tag_t                              out_tag,
    output logic [       KEEP-1:0][WIDTH-1:0] out_entries
);

  localparam int unsigned GROUP_SIZE = 2 ** $clog2(GROUP);
  localparam int unsigned LIST_SIZE = 2 ** $clog2(KEEP);
  localparam int unsigned SORT_LAYERS = $clog2(GROUP_SIZE) * ($clog2(GROUP_SIZE) + 1) / 2;
  localparam int unsigned SORT_STAGES = (SORT_LAYERS + 1) / 2;
  localparam int unsigned OTHER_COUNT = BEATS > 1 ? KEEP : 0;

  typedef logic [WIDTH-1:0] entry_t;
  typedef entry_t [GROUP_SIZE-1:0] group_t;
  typedef entry_t [LIST_SIZE-1:0] list_t;
  typedef entry_t [KEEP-1:0] kept_t;

  // the key sits in the top bits, and an empty entry is all zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic above(entry_t first, entry_t second);
    return first[WIDTH-1-:KEY_W] > second[WIDTH-1-:KEY_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic filled(entry_t entry);
    return entry[WIDTH-1];
  endfunction

  // bitonic sort: layer to (block, distance)
  function automatic int unsigned sort_block(int unsigned layer);
    int unsigned count = 0;
    int unsigned result = 2;
    for (int unsigned block = 2; block <= GROUP_SIZE; block *= 2) begin
      for (int unsigned distance = block / 2; distance >= 1; distance /= 2) begin
        if (count == layer) begin
          result = block;
        end
        count++;
      end
    end
    return result;
  endfunction

  function automatic int unsigned sort_distance(int unsigned layer);
    int unsigned count = 0;
    int unsigned result = 1;
    for (int unsigned block = 2; block <= GROUP_SIZE; block *= 2) begin
      for (int unsigned distance = block / 2; distance >= 1; distance /= 2) begin
        if (count == layer) begin
          result = distance;
        end
        count++;
      end
    end
    return result;
  endfunction

  // blocks alternate direction until the last, which runs high to low
  function automatic group_t sort_layer(group_t entries, int unsigned block, int unsigned distance);
    group_t result = entries;
    logic   swap;
    for (int unsigned low = 0; low < GROUP_SIZE; low++) begin
      if ((low & distance) == 0) begin
        if ((low & block) == 0) begin
          swap = above(entries[low+distance], entries[low]);
        end else begin
          swap = above(entries[low], entries[low+distance]);
        end
        if (swap) begin
          result[low] = entries[low+distance];
          result[low+distance] = entries[low];
        end
      end
    end
    return result;
  endfunction

  // two sorted lists fold into one layer of three-entry nodes when every node pair holds a pad
  function automatic bit foldable(int unsigned upper_count, int unsigned lower_count);
    bit result = 1'b1;
    for (int unsigned low = 0; low < LIST_SIZE / 2; low++) begin
      if (low + LIST_SIZE / 2 < upper_count && LIST_SIZE - 1 - low < lower_count) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  // first merge layer: a half-cleaner, or the half-cleaner folded with the first bitonic layer
  function automatic list_t merge_first(list_t upper, list_t lower, int unsigned upper_count,
                                        bit folded);
    list_t result;
    entry_t upper_high, upper_low, lower_high, lower_low;
    if (folded) begin
      for (int unsigned low = 0; low < LIST_SIZE / 2; low++) begin
        upper_high  = upper[low];
        upper_low   = upper[low+LIST_SIZE/2];
        lower_high  = lower[LIST_SIZE/2-1-low];
        lower_low   = lower[LIST_SIZE-1-low];
        result[low] = above(lower_high, upper_high) ? lower_high : upper_high;
        if (low + LIST_SIZE / 2 >= upper_count) begin
          result[low+LIST_SIZE/2] = above(upper_high, lower_high) ? lower_high :
              above(upper_high, lower_low) ? upper_high : lower_low;
        end else begin
          result[low+LIST_SIZE/2] = above(lower_high, upper_high) ? upper_high :
              above(lower_high, upper_low) ? lower_high : upper_low;
        end
      end
    end else begin
      for (int unsigned low = 0; low < LIST_SIZE; low++) begin
        result[low] = above(lower[LIST_SIZE-1-low], upper[low]) ? lower[LIST_SIZE-1-low] :
            upper[low];
      end
    end
    return result;
  endfunction

  function automatic list_t merge_layer(list_t entries, int unsigned distance);
    list_t result = entries;
    for (int unsigned low = 0; low < LIST_SIZE; low++) begin
      if ((low & distance) == 0 && above(entries[low+distance], entries[low])) begin
        result[low] = entries[low+distance];
        result[low+distance] = entries[low];
      end
    end
    return result;
  endfunction

  // merge layers after the first: distance of layer step
  function automatic int unsigned merge_distance(bit folded, int unsigned step);
    return folded ? LIST_SIZE >> (step + 2) : LIST_SIZE >> (step + 1);
  endfunction

  function automatic list_t merge_rest(list_t entries, bit folded, int unsigned first_step,
                                       int unsigned last_step);
    list_t result = entries;
    for (int unsigned step = first_step; step <= last_step; step++) begin
      if (merge_distance(folded, step) != 0) begin
        result = merge_layer(result, merge_distance(folded, step));
      end
    end
    return result;
  endfunction

  localparam bit RUN_FOLDED = foldable(KEEP, GROUP);
  localparam bit FINAL_FOLDED = foldable(KEEP, OTHER_COUNT);

  if (GROUP_SIZE > LIST_SIZE || LIST_SIZE > (RUN_FOLDED ? 16 : 8) ||
      LIST_SIZE > (FINAL_FOLDED ? 16 : 8)) begin : g_depth_error
    $error("merge of %0d into %0d needs more than four layers", GROUP, KEEP);
  end

  // group sort, two layers per stage
  localparam logic [JET_INDEX_W-1:0] LAST_COLUMN = JET_INDEX_W'(BEATS - 1);

  group_t                   sort_entries[SORT_STAGES+1];
  logic                     sort_valid  [SORT_STAGES+1];
  logic                     sort_live   [SORT_STAGES+1];
  tag_t                     sort_tag    [SORT_STAGES+1];
  logic   [JET_INDEX_W-1:0] sort_column [SORT_STAGES+1];

  always_comb begin
    sort_entries[0] = '0;
    for (int unsigned slot = 0; slot < GROUP; slot++) begin
      sort_entries[0][slot] = in_entries[slot];
    end
  end

  // the group holds a candidate
  always_comb begin
    sort_live[0] = 1'b0;
    for (int unsigned slot = 0; slot < GROUP_SIZE; slot++) begin
      sort_live[0] = sort_live[0] || filled(sort_entries[0][slot]);
    end
  end

  assign sort_valid[0]  = in_valid;
  assign sort_tag[0]    = in_tag;
  assign sort_column[0] = in_column;

  for (genvar stage = 0; stage < SORT_STAGES; stage++) begin : g_sort
    localparam int unsigned FIRST = 2 * stage;

    group_t layered;

    always_comb begin
      layered = sort_layer(sort_entries[stage], sort_block(FIRST), sort_distance(FIRST));
      if (FIRST + 1 < SORT_LAYERS) begin
        layered = sort_layer(layered, sort_block(FIRST + 1), sort_distance(FIRST + 1));
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        sort_valid[stage+1] <= 1'b0;
      end else begin
        sort_valid[stage+1] <= sort_valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (sort_valid[stage]) begin
        sort_live[stage+1]   <= sort_live[stage];
        sort_column[stage+1] <= sort_column[stage];
      end
      if (sort_valid[stage] && sort_column[stage] == LAST_COLUMN) begin
        sort_tag[stage+1] <= sort_tag[stage];
      end
    end

    // An entry loads only to take a candidate or to clear a held one, so an empty
    // entry stays all zero. The reset sets that up, because the networks compare it.
    logic [GROUP_SIZE-1:0] load;

    always_comb begin
      for (int unsigned slot = 0; slot < GROUP_SIZE; slot++) begin
        load[slot] = sort_valid[stage] &&
            (filled(layered[slot]) || filled(sort_entries[stage+1][slot]));
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned slot = 0; slot < GROUP_SIZE; slot++) begin
        if (rst) begin
          sort_entries[stage+1][slot] <= '0;
        end else if (load[slot]) begin
          sort_entries[stage+1][slot] <= layered[slot];
        end
      end
    end
  end

  // running lists, even and odd columns alternate so that each list has two cycles per update
  kept_t                   running       [2];
  list_t                   running_start;
  list_t                   group_padded;
  list_t                   run_first;
  logic                    run_list;
  logic                    run_start;
  logic                    run_change;
  logic  [JET_INDEX_W-1:0] run_column;

  assign run_column = sort_column[SORT_STAGES];
  assign run_list   = BEATS > 1 ? run_column[0] : 1'b0;
  assign run_start  = run_column <= JET_INDEX_W'(1);

  // a group without a candidate leaves its list as it is, unless the list starts afresh
  assign run_change = sort_valid[SORT_STAGES] && (sort_live[SORT_STAGES] || run_start);

  always_comb begin
    running_start = '0;
    group_padded  = '0;
    if (!run_start) begin
      for (int unsigned slot = 0; slot < KEEP; slot++) begin
        running_start[slot] = running[run_list][slot];
      end
    end
    for (int unsigned slot = 0; slot < GROUP_SIZE; slot++) begin
      group_padded[slot] = sort_entries[SORT_STAGES][slot];
    end
    run_first =
        merge_rest(merge_first(running_start, group_padded, KEEP, RUN_FOLDED), RUN_FOLDED, 0, 0);
  end

  logic  run_valid;
  logic  run_write;
  logic  run_last;
  logic  run_target;
  tag_t  run_tag;
  list_t run_partial;
  // entries past KEEP only complete the network and are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  list_t run_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (rst) begin
      run_valid <= 1'b0;
    end else begin
      run_valid <= sort_valid[SORT_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (sort_valid[SORT_STAGES]) begin
      run_write  <= run_change;
      run_target <= run_list;
      run_last   <= run_column == JET_INDEX_W'(BEATS - 1);
    end
    if (sort_valid[SORT_STAGES] && run_column == LAST_COLUMN) begin
      run_tag <= sort_tag[SORT_STAGES];
    end
  end

  logic [LIST_SIZE-1:0] run_load;

  always_comb begin
    for (int unsigned slot = 0; slot < LIST_SIZE; slot++) begin
      run_load[slot] = run_change && (filled(run_first[slot]) || filled(run_partial[slot]));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < LIST_SIZE; slot++) begin
      if (rst) begin
        run_partial[slot] <= '0;
      end else if (run_load[slot]) begin
        run_partial[slot] <= run_first[slot];
      end
    end
  end

  assign run_merged = merge_rest(run_partial, RUN_FOLDED, 1, 2);

  logic [1:0][KEEP-1:0] running_load;

  always_comb begin
    for (int unsigned list = 0; list < 2; list++) begin
      for (int unsigned slot = 0; slot < KEEP; slot++) begin
        running_load[list][slot] = run_valid && run_write && run_target == list[0] &&
            (filled(run_merged[slot]) || filled(running[list][slot]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned list = 0; list < 2; list++) begin
      for (int unsigned slot = 0; slot < KEEP; slot++) begin
        if (rst) begin
          running[list][slot] <= '0;
        end else if (running_load[list][slot]) begin
          running[list][slot] <= run_merged[slot];
        end
      end
    end
  end

  // final merge of the two running lists
  logic final_valid;
  tag_t final_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      final_valid <= 1'b0;
    end else begin
      final_valid <= run_valid && run_last;
    end
  end

  always_ff @(posedge clk) begin
    if (run_valid && run_last) begin
      final_tag <= run_tag;
    end
  end

  list_t final_upper;
  list_t final_lower;
  list_t final_first;

  always_comb begin
    final_upper = '0;
    final_lower = '0;
    for (int unsigned slot = 0; slot < KEEP; slot++) begin
      final_upper[slot] = running[0][slot];
      if (BEATS > 1) begin
        final_lower[slot] = running[1][slot];
      end
    end
    final_first =
        merge_rest(merge_first(final_upper, final_lower, KEEP, FINAL_FOLDED), FINAL_FOLDED, 0, 0);
  end

  logic  result_load;
  tag_t  result_tag;
  list_t result_partial;
  /* verilator lint_off UNUSEDSIGNAL */
  list_t result_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (rst) begin
      result_load <= 1'b0;
    end else begin
      result_load <= final_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid) begin
      result_tag <= final_tag;
    end
  end

  logic [LIST_SIZE-1:0] partial_load;

  always_comb begin
    for (int unsigned slot = 0; slot < LIST_SIZE; slot++) begin
      partial_load[slot] = final_valid &&
          (filled(final_first[slot]) || filled(result_partial[slot]));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < LIST_SIZE; slot++) begin
      if (rst) begin
        result_partial[slot] <= '0;
      end else if (partial_load[slot]) begin
        result_partial[slot] <= final_first[slot];
      end
    end
  end

  assign result_merged = merge_rest(result_partial, FINAL_FOLDED, 1, 2);

  // finished list, held until taken
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= result_load || (out_valid && !out_take);
    end
  end

  always_ff @(posedge clk) begin
    if (result_load) begin
      out_tag <= result_tag;
    end
  end

  logic [KEEP-1:0] out_load;

  always_comb begin
    for (int unsigned slot = 0; slot < KEEP; slot++) begin
      out_load[slot] = result_load && (filled(result_merged[slot]) || filled(out_entries[slot]));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < KEEP; slot++) begin
      if (rst) begin
        out_entries[slot] <= '0;
      end else if (out_load[slot]) begin
        out_entries[slot] <= result_merged[slot];
      end
    end
  end

endmodule
