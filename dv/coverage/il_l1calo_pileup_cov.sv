// The cover files are read ahead of il_pkg, so the ports are plain vectors and
// the bind takes the fields apart.
module il_l1calo_pileup_cov #(
    parameter int unsigned JET_ROWS = 8,
    parameter int unsigned JET_OBJECTS = 8,
    parameter int unsigned INDEX_W = 6,
    parameter int unsigned PILEUP_W = 16
) (
    input logic clk,
    input logic rst,
    input logic jet_valid,
    input logic [1:0] jet_slot,
    input logic [INDEX_W-1:0] jet_col,
    input logic [JET_ROWS-1:0] is_jet,
    input logic pileup_valid,
    input logic pileup_fallback,
    input logic [PILEUP_W-1:0] pileup,
    input logic objects_valid,
    input logic [1:0] objects_slot,
    input logic objects_epoch,
    input logic [JET_OBJECTS-1:0] reported_jets,
    input logic [JET_OBJECTS-1:0] excluded_jets,
    input logic [1:0] bank_enable
);

  // every quiet S at 4094 with Nq of 118 or 119, where the rounding of R(n) is largest
  localparam int unsigned PILEUP_LARGEST = 36850;
  localparam int unsigned COUNT_W = $clog2(JET_OBJECTS + 1);

  // jets found per crossing, up to the length of the list
  logic [COUNT_W-1:0] found_q[4];
  logic [COUNT_W-1:0] found_before;
  logic [COUNT_W-1:0] found_next;
  logic [COUNT_W-1:0] reported;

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
    for (int k = 0; k < JET_OBJECTS; k++) begin
      reported = reported + COUNT_W'(reported_jets[k]);
    end
  end

  pileup_fallback_used: cover property (@(posedge clk) disable iff (rst)
      pileup_valid && pileup_fallback);
  pileup_largest_estimate: cover property (@(posedge clk) disable iff (rst)
      pileup_valid && !pileup_fallback && pileup == PILEUP_W'(PILEUP_LARGEST));
  pileup_jet_dropped: cover property (@(posedge clk) disable iff (rst)
      objects_valid && bank_enable[objects_epoch] && reported < found_q[objects_slot]);
  pileup_excluded_jet: cover property (@(posedge clk) disable iff (rst)
      objects_valid && |(reported_jets & excluded_jets));

endmodule

bind il_l1calo il_l1calo_pileup_cov #(
    .JET_ROWS(CORE / 2),
    .JET_OBJECTS(il_pkg::JET_OBJECTS),
    .INDEX_W(il_pkg::JET_INDEX_W),
    .PILEUP_W(il_pkg::PILEUP_W)
) u_pileup_cov (
    .clk(clk),
    .rst(rst),
    .jet_valid(jet.valid),
    .jet_slot(jet.tag.slot[1:0]),
    .jet_col(jet.jet_col),
    .is_jet(jet.is_jet),
    .pileup_valid(pileup.valid),
    .pileup_fallback(pileup.estimate.fallback),
    .pileup(pileup.estimate.pileup),
    .objects_valid(objects.valid),
    .objects_slot(objects.tag.slot[1:0]),
    .objects_epoch(objects.tag.epoch),
    .reported_jets({
      objects.jet[7].valid,
      objects.jet[6].valid,
      objects.jet[5].valid,
      objects.jet[4].valid,
      objects.jet[3].valid,
      objects.jet[2].valid,
      objects.jet[1].valid,
      objects.jet[0].valid
    }),
    .excluded_jets({
      objects.jet[7].excluded,
      objects.jet[6].excluded,
      objects.jet[5].excluded,
      objects.jet[4].excluded,
      objects.jet[3].excluded,
      objects.jet[2].excluded,
      objects.jet[1].excluded,
      objects.jet[0].excluded
    }),
    .bank_enable({cfg.bank[1].pileup_enable, cfg.bank[0].pileup_enable})
);
