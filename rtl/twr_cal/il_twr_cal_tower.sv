module il_twr_cal_tower
  import il_pkg::*;
(
    input  logic                                         clk,
    // read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                         rst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [             3:0]              advance,
    input  logic         [TOWER_CODE_W-1:0]              code,
    input  logic                                         live,
    input  logic                                         live_1,
    input  logic                                         live_2,
    input  logic                                         live_3,
    input  logic         [    FACTOR_W-1:0]              em_factor,
    input  logic         [    FACTOR_W-1:0]              had_factor,
    input  logic         [  BAND_EDGES-1:0][   ET_W-1:0] band_edge,
    input  logic         [       BANDS-1:0][RATIO_W-1:0] ratio_cut,
    input  logic         [ CLASS_CODES-1:0][   ET_W-1:0] class_threshold,
    input  logic         [ CLASS_CODES-1:0]              class_electron,
    input  logic         [        ET_W-1:0]              quiet_bound,
    input  tower_class_t                                 idle_class,
    input  logic                                         geom_masked,
    input  logic                                         outputs_stale,
    output tower_class_t                                 eg_class,
    output logic         [        ET_W-1:0]              eg_et,
    output logic                                         eg_saturated,
    output logic                                         eg_nonzero,
    output logic         [  TOWER_ET_W-1:0]              tower_et,
    output logic                                         tower_saturated,
    output logic                                         tower_nonzero,
    output logic                                         class_nonzero_next,
    output logic                                         et_nonzero_next
);

  localparam int unsigned MANT_PRODUCT_W = MANT_W + 1 + FACTOR_W;
  localparam int unsigned SHIFT_W = $clog2(ROUND_SHIFT + 1);
  localparam int unsigned RATIO_PRODUCT_W = ET_W + RATIO_W;
  localparam int unsigned BAND_W = $clog2(BANDS);
  localparam logic [MANT_PRODUCT_W-1:0] ROUND_HALF = MANT_PRODUCT_W'(1 << (ROUND_SHIFT - 1));

  // stage 1: decode and scale

  function automatic logic [ET_W-1:0] scale(input logic [CODE_W-1:0] layer_code,
                                            input logic [FACTOR_W-1:0] factor);
    logic [EXP_W-1:0] exponent;
    logic [MANT_W:0] mantissa;
    logic [SHIFT_W-1:0] shift;
    logic [MANT_PRODUCT_W-1:0] product;
    exponent = layer_code[CODE_W-1-:EXP_W];
    mantissa = {exponent != '0, layer_code[MANT_W-1:0]};
    shift = (exponent == '0) ? '0 : SHIFT_W'(exponent - 1'b1);
    // the rounding half is added at the scale of the mantissa product, so the
    // exponent shift and the final shift by ROUND_SHIFT collapse into one
    product = mantissa * factor + (ROUND_HALF >> shift);
    return ET_W'(product >> (SHIFT_W'(ROUND_SHIFT) - shift));
  endfunction

  logic em_saturated_in;
  logic had_saturated_in;
  logic [ET_W-1:0] em_et_in;
  logic [ET_W-1:0] had_et_in;

  always_comb begin
    em_saturated_in = code[CODE_W-1:0] == CODE_SATURATED;
    had_saturated_in = code[TOWER_CODE_W-1:CODE_W] == CODE_SATURATED;
    em_et_in = em_saturated_in ? ET_SATURATED : scale(code[CODE_W-1:0], em_factor);
    had_et_in = had_saturated_in ? ET_SATURATED : scale(code[TOWER_CODE_W-1:CODE_W], had_factor);
  end

  logic [ET_W-1:0] em_1;
  logic [ET_W-1:0] had_1;
  logic em_saturated_1;
  logic had_saturated_1;

  always_ff @(posedge clk) begin
    if (advance[0] && live) begin
      em_1 <= em_et_in;
      had_1 <= had_et_in;
      em_saturated_1 <= em_saturated_in;
      had_saturated_1 <= had_saturated_in;
    end
    // the layer data is read behind live into adders and comparators, so it holds no start-up X
    if (rst) begin
      em_1 <= '0;
      had_1 <= '0;
      em_saturated_1 <= 1'b0;
      had_saturated_1 <= 1'b0;
    end
  end

  // stage 2: bands, thresholds and tower sum

  logic [ET_W-1:0] em_seen;
  logic [ET_W-1:0] had_seen;
  logic [TOWER_ET_W-1:0] sum_seen;
  logic [BAND_W-1:0] band;
  logic [CLASS_CODES-1:0] electron_hit;
  logic [CLASS_CODES-1:0] quiet_hit;
  logic below_bound;

  always_comb begin
    em_seen = live_1 ? em_1 : '0;
    had_seen = live_1 ? had_1 : '0;
    sum_seen = TOWER_ET_W'(em_seen) + TOWER_ET_W'(had_seen);

    band = '0;
    for (int edge_index = 0; edge_index < BAND_EDGES; edge_index++) begin
      band = band + BAND_W'(em_seen >= band_edge[edge_index]);
    end

    for (int code_index = 0; code_index < CLASS_CODES; code_index++) begin
      electron_hit[code_index] = class_electron[code_index] &&
          em_seen >= class_threshold[code_index];
      quiet_hit[code_index] = !class_electron[code_index] &&
          TOWER_ET_W'(class_threshold[code_index]) > sum_seen;
    end
    below_bound = sum_seen < TOWER_ET_W'(quiet_bound);
  end

  // the class flags of a tower that is not live are never read, so they load
  // with its energies
  logic [CLASS_CODES-1:0] electron_hit_2;
  logic [CLASS_CODES-1:0] quiet_hit_2;
  logic below_bound_2;
  logic [ET_W-1:0] em_2;
  logic [ET_W-1:0] had_2;
  logic [TOWER_ET_W-1:0] sum_2;
  logic [RATIO_W-1:0] ratio_2;
  logic em_saturated_2;
  logic had_saturated_2;

  always_ff @(posedge clk) begin
    if (advance[1] && live_1) begin
      electron_hit_2 <= electron_hit;
      quiet_hit_2 <= quiet_hit;
      below_bound_2 <= below_bound;
      em_2 <= em_1;
      had_2 <= had_1;
      sum_2 <= sum_seen;
      ratio_2 <= ratio_cut[band];
      em_saturated_2 <= em_saturated_1;
      had_saturated_2 <= had_saturated_1;
    end
  end

  // stage 3: ratio product and code priority

  logic electron_any;
  tower_class_t electron_class;
  tower_class_t fallback_class;

  il_twr_cal_class u_class (
      .electron_hit  (electron_hit_2),
      .quiet_hit     (quiet_hit_2),
      .below_bound   (below_bound_2),
      .electron_any  (electron_any),
      .electron_class(electron_class),
      .fallback_class(fallback_class)
  );

  logic electron_any_3;
  tower_class_t electron_class_3;
  tower_class_t fallback_class_3;
  logic [RATIO_PRODUCT_W-1:0] ratio_product_3;
  logic [ET_W-1:0] em_3;
  logic [ET_W-1:0] had_3;
  logic [TOWER_ET_W-1:0] sum_3;
  logic em_saturated_3;
  logic had_saturated_3;

  always_ff @(posedge clk) begin
    if (advance[2] && live_2) begin
      electron_any_3 <= electron_any;
      electron_class_3 <= electron_class;
      fallback_class_3 <= fallback_class;
      ratio_product_3 <= RATIO_PRODUCT_W'(em_2) * RATIO_PRODUCT_W'(ratio_2);
      em_3 <= em_2;
      had_3 <= had_2;
      sum_3 <= sum_2;
      em_saturated_3 <= em_saturated_2;
      had_saturated_3 <= had_saturated_2;
    end
    if (rst) begin
      electron_any_3 <= 1'b0;
      electron_class_3 <= CLASS_QUIET;
      fallback_class_3 <= CLASS_QUIET;
      ratio_product_3 <= '0;
      em_3 <= '0;
      had_3 <= '0;
      sum_3 <= '0;
      em_saturated_3 <= 1'b0;
      had_saturated_3 <= 1'b0;
    end
  end

  // stage 4: ratio cut, overrides and outputs

  logic ratio_pass;
  logic eg_live;
  tower_class_t class_next;
  logic held_nonzero;
  logic output_load;

  always_comb begin
    eg_live = live_3 && !geom_masked;
    ratio_pass = {had_3, RATIO_W'(0)} <= ratio_product_3;

    class_next = idle_class;
    if (eg_live) class_next = (ratio_pass && electron_any_3) ? electron_class_3 : fallback_class_3;

    class_nonzero_next = class_next != CLASS_QUIET;
    et_nonzero_next = live_3 && sum_3 != '0;
  end

  // An output loads only with a live tower, to clear a nonzero value or to
  // follow a change of its idle class. The idle class is compared rather than
  // the class, which keeps the ratio cut out of the clock-gate enable.
  assign held_nonzero = eg_nonzero || eg_saturated || tower_nonzero || tower_saturated;
  assign output_load = advance[3] &&
      (live_3 || held_nonzero || outputs_stale || idle_class != eg_class);

  always_ff @(posedge clk) begin
    if (output_load) begin
      eg_class <= class_next;
      eg_et <= eg_live ? em_3 : '0;
      eg_nonzero <= eg_live && em_3 != '0;
      eg_saturated <= eg_live && em_saturated_3;
      tower_et <= live_3 ? sum_3 : '0;
      tower_nonzero <= et_nonzero_next;
      tower_saturated <= live_3 && (em_saturated_3 || had_saturated_3);
    end
  end

endmodule
