module il_twr_cal_tower_chk
  import il_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic [             3:0] advance,
    input logic                    live,
    input logic                    live_1,
    input logic                    live_2,
    input logic                    live_3,
    input logic                    outputs_stale,
    input logic                    output_load,
    input logic                    held_nonzero,
    input logic [        ET_W-1:0] em_1,
    input logic [        ET_W-1:0] had_1,
    input logic                    em_saturated_1,
    input logic                    had_saturated_1,
    input logic [        ET_W-1:0] em_2,
    input logic [        ET_W-1:0] had_2,
    input logic [  TOWER_ET_W-1:0] sum_2,
    input logic [     RATIO_W-1:0] ratio_2,
    input logic                    em_saturated_2,
    input logic                    had_saturated_2,
    input logic [ET_W+RATIO_W-1:0] ratio_product_3,
    input logic [        ET_W-1:0] em_3,
    input logic [        ET_W-1:0] had_3,
    input logic [  TOWER_ET_W-1:0] sum_3,
    input logic                    em_saturated_3,
    input logic                    had_saturated_3,
    input logic [     CLASS_W-1:0] eg_class,
    input logic [        ET_W-1:0] eg_et,
    input logic                    eg_saturated,
    input logic                    eg_nonzero,
    input logic [  TOWER_ET_W-1:0] tower_et,
    input logic                    tower_saturated,
    input logic                    tower_nonzero
);

  // energy registers of a stage load only with a live tower
  logic [2:0] load;
  logic [2*ET_W+1:0] stage_1_data;
  logic [2*ET_W+TOWER_ET_W+RATIO_W+1:0] stage_2_data;
  logic [3*ET_W+TOWER_ET_W+RATIO_W+1:0] stage_3_data;
  logic [2*ET_W+1:0] last_stage_1;
  logic [2*ET_W+TOWER_ET_W+RATIO_W+1:0] last_stage_2;
  logic [3*ET_W+TOWER_ET_W+RATIO_W+1:0] last_stage_3;

  assign load[0] = advance[0] && live;
  assign load[1] = advance[1] && live_1;
  assign load[2] = advance[2] && live_2;

  assign stage_1_data = {em_1, had_1, em_saturated_1, had_saturated_1};
  assign stage_2_data = {em_2, had_2, sum_2, ratio_2, em_saturated_2, had_saturated_2};
  assign stage_3_data = {ratio_product_3, em_3, had_3, sum_3, em_saturated_3, had_saturated_3};

  always_ff @(posedge clk) begin
    last_stage_1 <= stage_1_data;
    last_stage_2 <= stage_2_data;
    last_stage_3 <= stage_3_data;
  end

  stage_1_hold :
  assert property (@(posedge clk) disable iff (rst) !load[0] |=> stage_1_data == last_stage_1)
  else $error("stage 1 energy registers changed without a live tower");

  stage_2_hold :
  assert property (@(posedge clk) disable iff (rst) !load[1] |=> stage_2_data == last_stage_2)
  else $error("stage 2 energy registers changed without a live tower");

  stage_3_hold :
  assert property (@(posedge clk) disable iff (rst) !load[2] |=> stage_3_data == last_stage_3)
  else $error("stage 3 energy registers changed without a live tower");

  // outputs load with a live tower, then once more to clear, or on a change of class
  logic [CLASS_W+ET_W+TOWER_ET_W+3:0] outputs;
  logic [CLASS_W+ET_W+TOWER_ET_W+3:0] last_outputs;

  assign outputs = {
    eg_class, eg_et, eg_saturated, eg_nonzero, tower_et, tower_saturated, tower_nonzero
  };

  always_ff @(posedge clk) begin
    last_outputs <= outputs;
  end

  outputs_follow_live :
  assert property (@(posedge clk) disable iff (rst) advance[3] && live_3 |-> output_load)
  else $error("outputs of a live tower did not load");

  outputs_hold :
  assert property (@(posedge clk) disable iff (rst) !output_load |=> outputs == last_outputs)
  else $error("tower outputs changed without a load");

  outputs_clean :
  assert property (@(posedge clk) disable iff (rst) !outputs_stale && !held_nonzero |->
      eg_et == '0 && tower_et == '0)
  else $error("ET held at %0d and %0d behind clear flags", eg_et, tower_et);

endmodule

bind il_twr_cal_tower il_twr_cal_tower_chk u_tower_chk (
    .clk            (clk),
    .rst            (rst),
    .advance        (advance),
    .live           (live),
    .live_1         (live_1),
    .live_2         (live_2),
    .live_3         (live_3),
    .outputs_stale  (outputs_stale),
    .output_load    (output_load),
    .held_nonzero   (held_nonzero),
    .em_1           (em_1),
    .had_1          (had_1),
    .em_saturated_1 (em_saturated_1),
    .had_saturated_1(had_saturated_1),
    .em_2           (em_2),
    .had_2          (had_2),
    .sum_2          (sum_2),
    .ratio_2        (ratio_2),
    .em_saturated_2 (em_saturated_2),
    .had_saturated_2(had_saturated_2),
    .ratio_product_3(ratio_product_3),
    .em_3           (em_3),
    .had_3          (had_3),
    .sum_3          (sum_3),
    .em_saturated_3 (em_saturated_3),
    .had_saturated_3(had_saturated_3),
    .eg_class       (eg_class),
    .eg_et          (eg_et),
    .eg_saturated   (eg_saturated),
    .eg_nonzero     (eg_nonzero),
    .tower_et       (tower_et),
    .tower_saturated(tower_saturated),
    .tower_nonzero  (tower_nonzero)
);
