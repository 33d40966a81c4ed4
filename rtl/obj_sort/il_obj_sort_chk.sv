module il_obj_sort_chk
  import il_pkg::*;
#(
    localparam int unsigned JET_ENTRY_W = 1 + WINDOW_ET_W + JET_INDEX_W + 2,
    parameter int unsigned BEATS = 8,
    parameter int unsigned OUTPUT_LATENCY = 8
) (
    input logic                             clk,
    input logic                             rst,
    input logic                             region_valid,
    input logic        [REGION_INDEX_W-1:0] region_col,
    input tag_t                             region_tag,
    input logic                             jet_valid,
    input logic        [   JET_INDEX_W-1:0] jet_col,
    input tag_t                             jet_tag,
    input logic                             pair,
    input tag_t                             eg_pair_tag,
    input tag_t                             jet_pair_tag,
    input logic        [   JET_OBJECTS-1:0][JET_ENTRY_W-1:0] jet_pair_list,
    input logic                             pileup_valid,
    input tag_t                             pileup_tag,
    input logic                             pileup_held,
    input logic        [  SLOT_INDEX_W-1:0] pileup_held_slot,
    input logic                             pileup_used,
    input logic                             objects_valid,
    input tag_t                             objects_tag,
    input eg_object_t  [    EG_OBJECTS-1:0] objects_eg,
    input jet_object_t [   JET_OBJECTS-1:0] objects_jet,
    input pileup_t                          objects_pileup
);

  // the jet sort entry of il_obj_sort, bit for bit
  typedef struct packed {
    logic                   valid;
    logic [WINDOW_ET_W-1:0] et;
    logic [JET_INDEX_W-1:0] rank;
    logic                   saturated;
    logic                   excluded;
  } jet_entry_t;

  // last beats of each stream, in order, with their cycle; the reduced build finishes a crossing
  // every cycle, so the queue covers the output latency and then some
  localparam int unsigned DEPTH = 16;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [31:0] cycle;
    tag_t        tag;
  } finish_t;

  logic    [       31:0] cycle;
  finish_t               eg_finish    [DEPTH];
  finish_t               jet_finish   [DEPTH];
  logic    [COUNT_W-1:0] eg_count;
  logic    [COUNT_W-1:0] jet_count;
  logic                  eg_last;
  logic                  jet_last;
  logic                  both_waiting;
  logic    [       31:0] due;
  logic                  pair_due;

  assign eg_last = region_valid && region_col == REGION_INDEX_W'(BEATS - 1);
  assign jet_last = jet_valid && jet_col == JET_INDEX_W'(BEATS - 1);
  assign both_waiting = eg_count != '0 && jet_count != '0;
  assign due = (eg_finish[0].cycle > jet_finish[0].cycle ? eg_finish[0].cycle :
      jet_finish[0].cycle) + OUTPUT_LATENCY;
  assign pair_due = both_waiting && cycle == due;

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= '0;
      eg_count <= '0;
      jet_count <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      eg_count <= eg_count + COUNT_W'(eg_last) - COUNT_W'(objects_valid && eg_count != '0);
      jet_count <= jet_count + COUNT_W'(jet_last) - COUNT_W'(objects_valid && jet_count != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (objects_valid) begin
      for (int unsigned slot = 0; slot + 1 < DEPTH; slot++) begin
        eg_finish[slot]  <= eg_finish[slot+1];
        jet_finish[slot] <= jet_finish[slot+1];
      end
    end
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (eg_last && COUNT_W'(slot) == eg_count - COUNT_W'(objects_valid && eg_count != '0)) begin
        eg_finish[slot] <= '{cycle: cycle, tag: region_tag};
      end
      if (jet_last && COUNT_W'(slot) == jet_count - COUNT_W'(objects_valid && jet_count != '0))
      begin
        jet_finish[slot] <= '{cycle: cycle, tag: jet_tag};
      end
    end
  end

  finish_room :
  assert property (@(posedge clk) disable iff (rst)
      eg_count < COUNT_W'(DEPTH) && jet_count < COUNT_W'(DEPTH))
  else $error("more than %0d crossings waiting for their objects", DEPTH - 1);

  // one objects beat per crossing at a fixed latency
  objects_on_time :
  assert property (@(posedge clk) disable iff (rst) pair_due |-> objects_valid)
  else $error("objects beat missing %0d cycles after the last beats", OUTPUT_LATENCY);

  objects_expected :
  assert property (@(posedge clk) disable iff (rst) objects_valid |-> pair_due)
  else $error("objects beat without a crossing due");

  objects_tag_match :
  assert property (@(posedge clk) disable iff (rst)
      objects_valid |-> objects_tag == eg_finish[0].tag && objects_tag == jet_finish[0].tag)
  else $error("objects tag does not match the crossing of both streams");

  pair_tags_match :
  assert property (@(posedge clk) disable iff (rst) pair |-> eg_pair_tag == jet_pair_tag)
  else $error("held e/gamma and jet lists belong to different crossings");

  logic valid_unknown;
  logic objects_unknown;
  assign valid_unknown   = $isunknown(objects_valid);
  assign objects_unknown = $isunknown({objects_tag, objects_eg, objects_jet, objects_pileup});

  objects_known :
  assert property (@(posedge clk) disable iff (rst)
      !valid_unknown && (!objects_valid || !objects_unknown))
  else $error("objects beat has unknown bits");

  // pile-up estimate of the paired crossing
  pileup_tag_match :
  assert property (@(posedge clk) disable iff (rst)
      pair && pileup_held |-> pileup_held_slot == jet_pair_tag.slot)
  else $error("pile-up estimate of slot %0d held at the pair of slot %0d", pileup_held_slot,
              jet_pair_tag.slot);

  pileup_known :
  assert property (@(posedge clk) disable iff (rst)
      !$isunknown(pileup_valid) && (!pileup_valid || !$isunknown(pileup_tag)))
  else $error("pile-up estimate with unknown valid or tag");

  // subtraction against the list taken at the pair
  jet_entry_t [JET_OBJECTS-1:0] paired_list;
  logic                         paired_used;

  always_ff @(posedge clk) begin
    if (pair) begin
      paired_list <= jet_pair_list;
      paired_used <= pileup_used;
    end
  end

  pileup_unused_zero :
  assert property (@(posedge clk) disable iff (rst)
      objects_valid && !paired_used |-> objects_pileup == '0)
  else $error("pile-up fields set for a crossing without its estimate");

  // sorted by key, then by index, valid entries first, empty entries zero
  for (genvar slot = 0; slot < EG_OBJECTS; slot++) begin : g_eg
    eg_empty_zero :
    assert property (@(posedge clk) disable iff (rst)
        objects_valid && !objects_eg[slot].valid |-> objects_eg[slot] == '0)
    else $error("e/gamma object %0d is empty but not zero", slot);

    eg_code :
    assert property (@(posedge clk) disable iff (rst)
        objects_valid && objects_eg[slot].valid |->
        objects_eg[slot].code != REGION_QUIET && objects_eg[slot].code != REGION_NEITHER)
    else $error("e/gamma object %0d has code %0d", slot, objects_eg[slot].code);

    if (slot + 1 < EG_OBJECTS) begin : g_order
      eg_order :
      assert property (@(posedge clk) disable iff (rst)
          objects_valid && objects_eg[slot+1].valid |-> objects_eg[slot].valid &&
          (objects_eg[slot].et > objects_eg[slot+1].et ||
          (objects_eg[slot].et == objects_eg[slot+1].et &&
          objects_eg[slot].region < objects_eg[slot+1].region)))
      else $error("e/gamma objects %0d and %0d out of order", slot, slot + 1);
    end
  end

  for (genvar slot = 0; slot < JET_OBJECTS; slot++) begin : g_jet
    jet_empty_zero :
    assert property (@(posedge clk) disable iff (rst)
        objects_valid && !objects_jet[slot].valid |-> objects_jet[slot] == '0)
    else $error("jet object %0d is empty but not zero", slot);

    jet_not_above_window :
    assert property (@(posedge clk) disable iff (rst)
        objects_valid && objects_jet[slot].valid |-> paired_list[slot].valid &&
        objects_jet[slot].et <= paired_list[slot].et &&
        objects_jet[slot].et == paired_list[slot].et - WINDOW_ET_W'(objects_pileup.pileup) &&
        objects_jet[slot].position == ~paired_list[slot].rank &&
        objects_jet[slot].saturated == paired_list[slot].saturated &&
        objects_jet[slot].excluded == paired_list[slot].excluded)
    else $error("jet object %0d is not its window less the pile-up", slot);

    jet_dropped_at_pileup :
    assert property (@(posedge clk) disable iff (rst)
        objects_valid && paired_list[slot].valid && !objects_jet[slot].valid |->
        paired_used && paired_list[slot].et <= WINDOW_ET_W'(objects_pileup.pileup))
    else $error("jet object %0d dropped above the pile-up", slot);

    if (slot + 1 < JET_OBJECTS) begin : g_order
      jet_order :
      assert property (@(posedge clk) disable iff (rst)
          objects_valid && objects_jet[slot+1].valid |-> objects_jet[slot].valid &&
          (objects_jet[slot].et > objects_jet[slot+1].et ||
          (objects_jet[slot].et == objects_jet[slot+1].et &&
          objects_jet[slot].position < objects_jet[slot+1].position)))
      else $error("jet objects %0d and %0d out of order", slot, slot + 1);
    end
  end

endmodule

bind il_obj_sort il_obj_sort_chk #(
    .BEATS         (BEATS),
    .OUTPUT_LATENCY(OUTPUT_LATENCY)
) u_obj_sort_chk (
    .clk          (clk),
    .rst          (rst),
    .region_valid (region.valid),
    .region_col   (region.region_col),
    .region_tag   (region.tag),
    .jet_valid    (jet.valid),
    .jet_col      (jet.jet_col),
    .jet_tag      (jet.tag),
    .pair         (pair),
    .eg_pair_tag  (eg_tag),
    .jet_pair_tag (jet_tag),
    .jet_pair_list(jet_list),
    .pileup_valid (pileup.valid),
    .pileup_tag   (pileup.tag),
    .pileup_held  (held_valid[selected]),
    .pileup_held_slot(held_slot[selected]),
    .pileup_used  (pileup_used),
    .objects_valid(objects.valid),
    .objects_tag  (objects.tag),
    .objects_eg   (objects.eg),
    .objects_jet  (objects.jet),
    .objects_pileup(objects.pileup)
);
