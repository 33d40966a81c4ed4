module il_obj_sort
  import il_pkg::*;
#(
    parameter int unsigned REGION_ROWS = 8,
    // sizes the region interface at the top, no plane flag is read here
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned PLANES = FULL_PLANES
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic            clk,
    input logic            rst,
          il_eg_if.sink    region,
          il_jet_if.sink      jet,
          il_pileup_if.sink   pileup,
          il_obj_if.source    objects
);

  // sort entries: key (valid, ET, inverted index) on top, so a lower index wins a tie
  typedef struct packed {
    logic                      valid;
    logic [CLUSTER_ET_W-1:0]   et;
    logic [REGION_INDEX_W-1:0] rank;
    logic [REGION_CODE_W-1:0]  code;
    logic                      saturated;
  } eg_entry_t;

  typedef struct packed {
    logic                   valid;
    logic [WINDOW_ET_W-1:0] et;
    logic [JET_INDEX_W-1:0] rank;
    logic                   saturated;
    logic                   excluded;
  } jet_entry_t;

  localparam int unsigned EG_KEY_W = 1 + CLUSTER_ET_W + REGION_INDEX_W;
  localparam int unsigned JET_KEY_W = 1 + WINDOW_ET_W + JET_INDEX_W;

  // both streams carry one region or jet column per beat, CORE/2 beats per crossing
  localparam int unsigned BEATS = REGION_ROWS;

  // candidates
  eg_entry_t  [REGION_ROWS-1:0] eg_in;
  jet_entry_t [REGION_ROWS-1:0] jet_in;

  always_comb begin
    for (int unsigned row = 0; row < REGION_ROWS; row++) begin
      eg_in[row] = '0;
      if (region.code[row] != REGION_QUIET && region.code[row] != REGION_NEITHER) begin
        eg_in[row].valid = 1'b1;
        eg_in[row].et = region.cluster_et[row];
        eg_in[row].rank = ~(REGION_INDEX_W'(REGION_ROWS * row) + region.region_col);
        eg_in[row].code = region.code[row];
        eg_in[row].saturated = region.saturated[row];
      end

      jet_in[row] = '0;
      if (jet.is_jet[row]) begin
        jet_in[row].valid = 1'b1;
        jet_in[row].et = jet.et[row];
        jet_in[row].rank = ~(JET_INDEX_W'(REGION_ROWS * row) + jet.jet_col);
        jet_in[row].saturated = jet.saturated[row];
        jet_in[row].excluded = jet.excluded[row];
      end
    end
  end

  // selection per stream
  logic                         pair;
  logic                         eg_ready;
  logic                         jet_ready;
  tag_t                         eg_tag;
  // only the slot index is read here, the bound checker compares the whole tag of every pair
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                         jet_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  eg_entry_t  [ EG_OBJECTS-1:0] eg_list;
  jet_entry_t [JET_OBJECTS-1:0] jet_list;

  il_obj_sort_list #(
      .WIDTH($bits(eg_entry_t)),
      .KEY_W(EG_KEY_W),
      .GROUP(REGION_ROWS),
      .KEEP (EG_OBJECTS),
      .BEATS(BEATS)
  ) u_eg_list (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (region.valid),
      .in_tag     (region.tag),
      .in_column  (region.region_col),
      .in_entries (eg_in),
      .out_take   (pair),
      .out_valid  (eg_ready),
      .out_tag    (eg_tag),
      .out_entries(eg_list)
  );

  il_obj_sort_list #(
      .WIDTH($bits(jet_entry_t)),
      .KEY_W(JET_KEY_W),
      .GROUP(REGION_ROWS),
      .KEEP (JET_OBJECTS),
      .BEATS(BEATS)
  ) u_jet_list (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (jet.valid),
      .in_tag     (jet.tag),
      .in_column  (jet.jet_col),
      .in_entries (jet_in),
      .out_take   (pair),
      .out_valid  (jet_ready),
      .out_tag    (jet_tag),
      .out_entries(jet_list)
  );

  // cycles from the later of the two last beats to the objects beat: group sort, two merge
  // stages per list, two final merge stages, the held list and the objects register
  localparam int unsigned GROUP_LOG = $clog2(REGION_ROWS);
  localparam int unsigned SORT_STAGES = (GROUP_LOG * (GROUP_LOG + 1) / 2 + 1) / 2;
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned OUTPUT_LATENCY = SORT_STAGES + 5;
  /* verilator lint_on UNUSEDPARAM */

  // both lists of a crossing are paired in arrival order
  assign pair = eg_ready && jet_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      objects.valid <= 1'b0;
    end else begin
      objects.valid <= pair;
    end
  end

  always_ff @(posedge clk) begin
    if (pair) begin
      objects.tag <= eg_tag;
    end
  end

  // pile-up estimates, one held per slot index parity
  localparam int unsigned HELD = 2;

  logic    [HELD-1:0]                   held_valid;
  logic    [HELD-1:0][SLOT_INDEX_W-1:0] held_slot;
  pileup_t [HELD-1:0]                   held_estimate;
  logic                                 arrival_index;
  logic                                 arrival_live;
  logic                                 selected;
  logic                                 pileup_used;
  logic    [ WINDOW_ET_W-1:0]           pileup_value;

  // An all-zero estimate is what a crossing with subtraction disabled sends. It is not
  // held, so such a crossing passes the sorted jets exactly as without subtraction.
  assign arrival_index = pileup.tag.slot[0];
  assign arrival_live  = pileup.valid && pileup.tag.valid && pileup.estimate != '0;

  assign selected      = jet_tag.slot[0];
  assign pileup_used   = held_valid[selected] && held_slot[selected] == jet_tag.slot;
  assign pileup_value  = WINDOW_ET_W'(held_estimate[selected].pileup);

  always_ff @(posedge clk) begin
    if (rst) begin
      held_valid <= '0;
    end else begin
      if (pair && pileup_used) begin
        held_valid[selected] <= 1'b0;
      end
      if (pileup.valid) begin
        held_valid[arrival_index] <= arrival_live;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrival_live) begin
      held_slot[arrival_index] <= pileup.tag.slot;
      held_estimate[arrival_index] <= pileup.estimate;
    end
  end

  // subtraction and drop
  logic [JET_OBJECTS-1:0]                  jet_keep;
  logic [JET_OBJECTS-1:0][WINDOW_ET_W-1:0] jet_et;

  always_comb begin
    for (int unsigned slot = 0; slot < JET_OBJECTS; slot++) begin
      if (pileup_used) begin
        jet_keep[slot] = jet_list[slot].valid && jet_list[slot].et > pileup_value;
        jet_et[slot]   = jet_list[slot].et - pileup_value;
      end else begin
        jet_keep[slot] = jet_list[slot].valid;
        jet_et[slot]   = jet_list[slot].et;
      end
    end
  end

  // an object slot loads only with an object or to clear a held one, and reads zero after reset
  logic [ EG_OBJECTS-1:0] eg_load;
  logic [JET_OBJECTS-1:0] jet_load;
  logic                   pileup_load;

  always_comb begin
    for (int unsigned slot = 0; slot < EG_OBJECTS; slot++) begin
      eg_load[slot] = pair && (eg_list[slot].valid || objects.eg[slot].valid);
    end
    for (int unsigned slot = 0; slot < JET_OBJECTS; slot++) begin
      jet_load[slot] = pair && (jet_keep[slot] || objects.jet[slot].valid);
    end
  end

  assign pileup_load = pair && (pileup_used || objects.pileup != '0);

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < EG_OBJECTS; slot++) begin
      if (rst) begin
        objects.eg[slot] <= '0;
      end else if (eg_load[slot]) begin
        objects.eg[slot] <= '0;
        if (eg_list[slot].valid) begin
          objects.eg[slot].valid <= 1'b1;
          objects.eg[slot].code <= eg_list[slot].code;
          objects.eg[slot].region <= ~eg_list[slot].rank;
          objects.eg[slot].saturated <= eg_list[slot].saturated;
          objects.eg[slot].et <= eg_list[slot].et;
        end
      end
    end
    for (int unsigned slot = 0; slot < JET_OBJECTS; slot++) begin
      if (rst) begin
        objects.jet[slot] <= '0;
      end else if (jet_load[slot]) begin
        objects.jet[slot] <= '0;
        if (jet_keep[slot]) begin
          objects.jet[slot].valid <= 1'b1;
          objects.jet[slot].excluded <= jet_list[slot].excluded;
          objects.jet[slot].position <= ~jet_list[slot].rank;
          objects.jet[slot].saturated <= jet_list[slot].saturated;
          objects.jet[slot].et <= jet_et[slot];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      objects.pileup <= '0;
    end else if (pileup_load) begin
      objects.pileup <= pileup_used ? held_estimate[selected] : '0;
    end
  end

endmodule
