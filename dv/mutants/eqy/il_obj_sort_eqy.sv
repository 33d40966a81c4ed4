module il_obj_sort_eqy
  import il_pkg::*;
#(
    localparam int unsigned TAG_W = $bits(tag_t),
    localparam int unsigned FULL_REGION_ROWS = FULL_CORE / 2,
    localparam int unsigned REGION_W = TAG_W + 1 + REGION_INDEX_W +
        FULL_REGION_ROWS * (REGION_CODE_W + CLUSTER_ET_W + 2 + FULL_PLANES),
    localparam int unsigned JET_W = TAG_W + 1 + JET_INDEX_W + FULL_REGION_ROWS * (WINDOW_ET_W + 3),
    localparam int unsigned PILEUP_W = TAG_W + 1 + $bits(pileup_t),
    localparam int unsigned EG_OBJECT_W = $bits(eg_object_t),
    localparam int unsigned JET_OBJECT_W = $bits(jet_object_t),
    localparam int unsigned OBJECTS_W = TAG_W + 1 + EG_OBJECTS * EG_OBJECT_W +
        JET_OBJECTS * JET_OBJECT_W + $bits(pileup_t)
) (
    input  logic                      clk,
    input  logic                      rst,
    input  logic [1:0][ REGION_W-1:0] region_bits,
    input  logic [1:0][    JET_W-1:0] jet_bits,
    input  logic [1:0][ PILEUP_W-1:0] pileup_bits,
    output logic [1:0][OBJECTS_W-1:0] objects_bits
);

  // full build and the reduced build of rtl/build_formal.f, side by side
  for (genvar size = 0; size < 2; size++) begin : g_size
    localparam int unsigned REGION_ROWS = size == 0 ? FULL_REGION_ROWS : 1;
    localparam int unsigned PLANES = size == 0 ? FULL_PLANES : 2;
    localparam int unsigned SIZE_REGION_W = TAG_W + 1 + REGION_INDEX_W +
        REGION_ROWS * (REGION_CODE_W + CLUSTER_ET_W + 2 + PLANES);
    localparam int unsigned SIZE_JET_W = TAG_W + 1 + JET_INDEX_W + REGION_ROWS * (WINDOW_ET_W + 3);

    il_eg_if #(
        .REGION_ROWS(REGION_ROWS),
        .PLANES     (PLANES)
    ) region ();
    il_jet_if #(.JET_ROWS(REGION_ROWS)) jet ();
    il_pileup_if pileup ();
    il_obj_if objects ();

    assign {region.tag, region.valid, region.region_col, region.code, region.cluster_et,
            region.saturated, region.quiet, region.plane_flag} =
        region_bits[size][SIZE_REGION_W-1:0];
    assign {jet.tag, jet.valid, jet.jet_col, jet.is_jet, jet.et, jet.saturated, jet.excluded} =
        jet_bits[size][SIZE_JET_W-1:0];
    assign {pileup.tag, pileup.valid, pileup.estimate} = pileup_bits[size];
    assign objects_bits[size] = {
      objects.tag, objects.valid, objects.eg, objects.jet, objects.pileup
    };

    il_obj_sort #(
        .REGION_ROWS(REGION_ROWS),
        .PLANES     (PLANES)
    ) u_obj_sort (
        .clk    (clk),
        .rst    (rst),
        .region (region.sink),
        .jet    (jet.sink),
        .pileup (pileup.sink),
        .objects(objects.source)
    );
  end

endmodule
