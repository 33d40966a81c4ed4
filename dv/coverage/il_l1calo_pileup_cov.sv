module il_l1calo_pileup_cov
  import il_pkg::*;
#(
    parameter int unsigned JET_ROWS = 8
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          jet_valid,
    input logic        [            1:0] jet_slot,
    input logic        [JET_INDEX_W-1:0] jet_col,
    input logic        [   JET_ROWS-1:0] is_jet,
    input logic                          pileup_valid,
    input logic                          pileup_fallback,
    input logic        [   PILEUP_W-1:0] pileup,
    input logic                          objects_valid,
    input logic        [            1:0] objects_slot,
    input logic                          objects_epoch,
    input jet_object_t [JET_OBJECTS-1:0] objects_jet,
    input logic        [            1:0] bank_enable
);

  // nine times 4094, the largest S of a quiet super-tower
  localparam int unsigned PILEUP_LARGEST = 36846;
  localparam int unsigned COUNT_W = $clog2(JET_OBJECTS + 1);

  // jets found per crossing, up to the length of the list
  logic [COUNT_W-1:0] found_q           [4];
  logic [COUNT_W-1:0] found_before;
  logic [COUNT_W-1:0] found_next;
  logic [COUNT_W-1:0] reported;
  logic               excluded_reported;

  always_comb begin
    found_before = jet_col == '0 ? '0 : found_q[jet_slot];
    found_next   = found_before;
    for (int row = 0; row < JET_ROWS; row++) begin
      if (is_jet[row] && found_next < COUNT_W'(JET_OBJECTS)) begin
        found_next = found_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (jet_valid) begin
      found_q[jet_slot] <= found_next;
    end
  end

  // jets reported per crossing
  always_comb begin
    reported = '0;
    excluded_reported = 1'b0;
    for (int k = 0; k < JET_OBJECTS; k++) begin
      if (objects_jet[k].valid) begin
        reported = reported + 1'b1;
        excluded_reported = excluded_reported || objects_jet[k].excluded;
      end
    end
  end

  pileup_fallback_used: cover property (@(posedge clk) disable iff (rst)
      pileup_valid && pileup_fallback);
  pileup_largest_estimate: cover property (@(posedge clk) disable iff (rst)
      pileup_valid && !pileup_fallback && pileup == PILEUP_W'(PILEUP_LARGEST));
  pileup_jet_dropped: cover property (@(posedge clk) disable iff (rst)
      objects_valid && bank_enable[objects_epoch] && reported < found_q[objects_slot]);
  pileup_excluded_jet: cover property (@(posedge clk) disable iff (rst)
      objects_valid && excluded_reported);

endmodule

bind il_l1calo il_l1calo_pileup_cov #(
    .JET_ROWS(CORE / 2)
) u_pileup_cov (
    .clk            (clk),
    .rst            (rst),
    .jet_valid      (jet.valid),
    .jet_slot       (jet.tag.slot[1:0]),
    .jet_col        (jet.jet_col),
    .is_jet         (jet.is_jet),
    .pileup_valid   (pileup.valid),
    .pileup_fallback(pileup.estimate.fallback),
    .pileup         (pileup.estimate.pileup),
    .objects_valid  (objects.valid),
    .objects_slot   (objects.tag.slot[1:0]),
    .objects_epoch  (objects.tag.epoch),
    .objects_jet    (objects.jet),
    .bank_enable    ({cfg.bank[1].pileup_enable, cfg.bank[0].pileup_enable})
);
