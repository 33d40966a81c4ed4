module il_twr_cal_class
  import il_pkg::*;
(
    input  logic         [CLASS_CODES-1:0] electron_hit,
    input  logic         [CLASS_CODES-1:0] quiet_hit,
    input  logic                           below_bound,
    output logic                           electron_any,
    output tower_class_t                   electron_class,
    output tower_class_t                   fallback_class
);

  always_comb begin
    electron_any   = |electron_hit;

    electron_class = CLASS_QUIET;
    for (int code_index = 0; code_index < CLASS_CODES; code_index++) begin
      if (electron_hit[code_index]) electron_class = CLASS_W'(code_index + 1);
    end

    fallback_class = CLASS_HADRONIC;
    for (int code_index = CLASS_CODES - 1; code_index >= 0; code_index--) begin
      if (quiet_hit[code_index]) fallback_class = CLASS_W'(code_index + 1);
    end
    if (below_bound) fallback_class = CLASS_QUIET;
  end

endmodule
